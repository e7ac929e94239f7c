module aly_fpu_cvt
  import aly_pkg::*;
  import aly_fpu_pkg::*;
  import aly_perm_pkg::prefix_add;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid,
    input  logic           i_f2i,
    input  logic           i_i2f,
    input  logic           i_src32,
    input  logic           i_dst32,
    input  logic    [ 1:0] i_int_log2,
    input  logic           i_signed,
    input  logic           i_odd,
    input  logic    [ 2:0] i_rm,
    input  logic    [63:0] i_a,
    output fp_res_t        o_res
);

  typedef logic signed [EXP_I_W-1:0] exp_t;

  typedef enum logic [1:0] {
    KIND_F2I,
    KIND_I2F,
    KIND_F2F
  } kind_e;

  // stage a: unpack, magnitude and leading zeros
  kind_e           kind;
  fp_val_t         value;
  logic    [ 63:0] int_mask;
  logic    [ 63:0] int_value;
  logic            int_negative;
  logic    [ 63:0] int_mag;
  logic    [ 63:0] int_ones;
  logic            int_power;
  logic    [  6:0] int_zeros;
  logic    [  6:0] sig_zeros;
  exp_t            exp_biased;
  logic            special;
  logic    [ 63:0] special_value;
  logic    [  4:0] special_flags;

  // stage b: shifts
  logic            b_valid_r;
  kind_e           b_kind_r;
  // the second stage needs the sign, exponent, fraction and the inf and NaN classes
  /* verilator lint_off UNUSEDSIGNAL */
  fp_val_t         b_value_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [ 63:0] b_int_mag_r;
  logic            b_int_negative_r;
  logic            b_int_power_r;
  logic    [  6:0] b_int_zeros_r;
  logic    [  6:0] b_sig_zeros_r;
  exp_t            b_exp_biased_r;
  exp_t            b_denorm_limit_r;
  exp_t            b_flush_limit_r;
  logic            b_shift_left_r;
  logic            b_too_big_r;
  logic            b_whole_left_r;
  logic            b_whole_none_r;
  logic    [  6:0] b_whole_shift_r;
  logic    [  6:0] b_denorm_shift_r;
  logic            b_dst32_r;
  logic    [  1:0] b_int_log2_r;
  logic            b_signed_r;
  logic            b_odd_r;
  logic    [  2:0] b_rm_r;
  logic            b_special_r;
  logic    [ 63:0] b_special_value_r;
  logic    [  4:0] b_special_flags_r;
  fp_raw_t         raw;
  logic    [ 63:0] sig_full;
  logic            denorm;
  logic            flush;
  logic    [127:0] denorm_wide;
  logic    [ 63:0] whole;
  logic            guard;
  logic            rest;
  logic            too_big;
  logic    [116:0] shifted;
  logic    [ 63:0] int_max;
  logic    [ 63:0] int_limit;

  // stage c: rounding and range
  logic            c_valid_r;
  kind_e           c_kind_r;
  fp_raw_t         c_raw_r;
  logic    [ 63:0] c_whole_r;
  logic            c_guard_r;
  logic            c_rest_r;
  logic            c_too_big_r;
  logic            c_sign_r;
  logic    [ 63:0] c_int_max_r;
  logic    [ 63:0] c_int_limit_r;
  logic            c_dst32_r;
  logic            c_signed_r;
  logic            c_odd_r;
  logic    [  2:0] c_rm_r;
  logic            c_special_r;
  logic    [ 63:0] c_special_value_r;
  logic    [  4:0] c_special_flags_r;
  logic            int_up;
  // the sums drop their carry and the compare keeps only its carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ 64:0] int_rounded;
  logic    [ 64:0] int_negated;
  logic    [ 64:0] int_headroom;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [ 63:0] int_min;
  logic            int_overflow;
  fp_res_t         int_res;
  fp_res_t         res;
  fp_res_t         res_r;

  // two's complement by a tree of ANDs over the bits below, since a carry chain through 64 bits
  // does not fit beside the mask and the count
  function automatic logic [63:0] negate(logic [63:0] word);
    logic [63:0] zeros;
    zeros = ~word;
    for (int unsigned d = 1; d < 64; d = d * 2) begin
      zeros = zeros & ((zeros << d) | ((64'd1 << d) - 64'd1));
    end
    return ~word ^ {zeros[62:0], 1'b1};
  endfunction

  always_comb begin
    kind = i_f2i ? KIND_F2I : (i_i2f ? KIND_I2F : KIND_F2F);
    value = fp_unpack(i_a, i_src32);
    int_mask = 64'hffff_ffff_ffff_ffff >> (7'd64 - (7'd8 << i_int_log2));
    if (i_int_log2 == 2'd3) begin
      int_mask = '1;
    end
    int_value = i_a & int_mask;
    unique case (i_int_log2)
      2'd0: int_negative = i_signed && i_a[7];
      2'd1: int_negative = i_signed && i_a[15];
      2'd2: int_negative = i_signed && i_a[31];
      2'd3: int_negative = i_signed && i_a[63];
    endcase
    int_mag = int_negative ? (negate(int_value) & int_mask) : int_value;

    // the leading zeros are counted on the ones' complement, beside the increment; it has one
    // zero more exactly when the magnitude is a power of two, which is when the complement is a
    // run of ones from bit 0, and the next stage puts that case right
    int_ones = int_negative ? (~int_value & int_mask) : int_value;
    int_power = int_negative && (((int_ones >> 1) & ~int_ones) == '0);
    int_zeros = lead_zeros64(int_ones);
    sig_zeros = lead_zeros64({value.sig, 11'd0});
    exp_biased = value.exp + (i_dst32 ? exp_t'(BIAS32) : exp_t'(BIAS64));

    special = 1'b0;
    special_value = '0;
    special_flags = '0;
    if (kind == KIND_F2F) begin
      special = value.nan || value.infinity || value.zero;
      if (value.nan) begin
        special_value = fp_qnan(i_dst32);
        special_flags[FFLAG_NV] = value.snan;
      end else if (value.infinity) begin
        special_value = fp_inf(i_dst32, value.sign);
      end else begin
        special_value = fp_zero(i_dst32, value.sign);
      end
    end else if (kind == KIND_I2F) begin
      special = int_value == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_valid;
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      b_kind_r <= kind;
      b_value_r <= value;
      b_int_mag_r <= int_mag;
      b_int_negative_r <= int_negative;
      b_int_power_r <= int_power;
      b_int_zeros_r <= int_zeros;
      b_sig_zeros_r <= sig_zeros;
      b_exp_biased_r <= exp_biased;
      b_denorm_limit_r <= exp_biased - exp_t'(1);
      b_flush_limit_r <= exp_biased + exp_t'(64);
      b_shift_left_r <= exp_biased > exp_t'(1);
      b_too_big_r <= value.exp > exp_t'(63);
      b_whole_left_r <= value.exp >= exp_t'(52);
      b_whole_none_r <= (exp_t'(52) - value.exp) > exp_t'(54);
      b_whole_shift_r <= 7'((value.exp >= exp_t'(52)) ? (value.exp - exp_t'(52)) :
                            (exp_t'(52) - value.exp));
      b_denorm_shift_r <= 7'((exp_biased > exp_t'(1)) ? (exp_biased - exp_t'(1)) :
                             (exp_t'(1) - exp_biased));
      b_dst32_r <= i_dst32;
      b_int_log2_r <= i_int_log2;
      b_signed_r <= i_signed;
      b_odd_r <= i_odd;
      b_rm_r <= i_rm;
      b_special_r <= special;
      b_special_value_r <= special_value;
      b_special_flags_r <= special_flags;
    end
  end

  // a result below the smallest normal is shifted right from the unnormalized fraction in one
  // step, by the distance of its biased exponent from 1, instead of normalizing first
  always_comb begin
    sig_full = {b_value_r.sig, 11'd0};
    denorm = exp_t'(b_sig_zeros_r) > b_denorm_limit_r;
    flush = exp_t'(b_sig_zeros_r) > b_flush_limit_r;
    if (b_shift_left_r) begin
      denorm_wide = {sig_full << b_denorm_shift_r, 64'd0};
    end else begin
      denorm_wide = {sig_full, 64'd0} >> b_denorm_shift_r;
    end
  end

  always_comb begin
    raw.sign   = b_value_r.sign;
    raw.sticky = 1'b0;
    if (b_kind_r == KIND_I2F) begin
      raw.sign = b_int_negative_r;
      raw.exp = (b_int_power_r ? exp_t'(64) : exp_t'(63)) - exp_t'(b_int_zeros_r) +
          (b_dst32_r ? exp_t'(BIAS32) : exp_t'(BIAS64));
      raw.sig = b_int_power_r ? {1'b1, 63'd0} : (b_int_mag_r << b_int_zeros_r);
    end else begin
      raw.exp = b_exp_biased_r - exp_t'(b_sig_zeros_r);
      raw.sig = sig_full << b_sig_zeros_r;
      if (denorm) begin
        raw.exp = exp_t'(1);
        if (flush) begin
          raw.sig = '0;
          raw.sticky = sig_full != '0;
        end else begin
          raw.sig = denorm_wide[127:64];
          raw.sticky = denorm_wide[63:0] != '0;
        end
      end
    end

    // integer part with guard and sticky
    too_big = b_too_big_r;
    shifted = '0;
    if (b_whole_left_r) begin
      whole = 64'(b_value_r.sig) << b_whole_shift_r;
      guard = 1'b0;
      rest  = 1'b0;
    end else if (b_whole_none_r) begin
      whole = '0;
      guard = 1'b0;
      rest  = b_value_r.sig != '0;
    end else begin
      shifted = {b_value_r.sig, 64'd0} >> b_whole_shift_r;
      whole = 64'(shifted[116:64]);
      guard = shifted[63];
      rest = shifted[62:0] != '0;
    end
  end

  // integer range, settled a stage ahead of the rounding so the limit compare starts from flops
  always_comb begin
    int_max = 64'hffff_ffff_ffff_ffff >> (7'd64 - (7'd8 << b_int_log2_r));
    if (b_int_log2_r == 2'd3) begin
      int_max = '1;
    end
    if (b_signed_r) begin
      int_max = int_max >> 1;
    end
    if (b_value_r.sign && !b_value_r.nan) begin
      int_limit = b_signed_r ? int_max + 64'd1 : 64'd0;
    end else begin
      int_limit = int_max;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_int_max_r <= int_max;
      c_int_limit_r <= int_limit;
      c_kind_r <= b_kind_r;
      c_raw_r <= raw;
      c_whole_r <= whole;
      c_guard_r <= guard;
      c_rest_r <= rest;
      c_too_big_r <= too_big || b_value_r.infinity || b_value_r.nan;
      c_sign_r <= b_value_r.sign && !b_value_r.nan;
      c_dst32_r <= b_dst32_r;
      c_signed_r <= b_signed_r;
      c_odd_r <= b_odd_r;
      c_rm_r <= b_rm_r;
      c_special_r <= b_special_r;
      c_special_value_r <= b_special_value_r;
      c_special_flags_r <= b_special_flags_r;
    end
  end

  // integer rounding and saturation, by prefix adders
  always_comb begin
    int_up = round_up(c_rm_r, c_sign_r, c_whole_r[0], c_guard_r, c_rest_r);
    int_rounded = prefix_add(c_whole_r, '0, int_up);
    int_negated = prefix_add(~c_whole_r, '0, !int_up);
    int_headroom = prefix_add(c_int_limit_r, ~c_whole_r, 1'b1);
    int_min = c_signed_r ? ~c_int_max_r : '0;
    // the limit and the negation are taken from the value before rounding, beside the add
    int_overflow = c_too_big_r || !int_headroom[64] || (int_up && (c_whole_r == c_int_limit_r));
    int_res.flags = '0;
    if (int_overflow) begin
      int_res.value = c_sign_r ? int_min : c_int_max_r;
      int_res.flags[FFLAG_NV] = 1'b1;
    end else begin
      int_res.value = c_sign_r ? int_negated[63:0] : int_rounded[63:0];
      int_res.flags[FFLAG_NX] = c_guard_r || c_rest_r;
    end

    if (c_special_r) begin
      res.value = c_special_value_r;
      res.flags = c_special_flags_r;
    end else if (c_kind_r == KIND_F2I) begin
      res = int_res;
    end else begin
      res = fp_round(c_raw_r, c_rm_r, c_dst32_r, c_odd_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      res_r <= res;
    end
  end

  assign o_res = res_r;

  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r |-> $past(i_valid, 2));
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(i_f2i && i_i2f));
  a_saturate_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r && !c_special_r && (c_kind_r == KIND_F2I) && int_overflow |-> res.flags == 5'(1 << FFLAG_NV));

endmodule
