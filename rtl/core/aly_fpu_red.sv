module aly_fpu_red
  import aly_pkg::*;
  import aly_fpu_pkg::*;
  import aly_perm_pkg::fp_red_req_t;
  import aly_perm_pkg::fp_red_rsp_t;
  import aly_perm_pkg::LAT_FRED;
  import aly_perm_pkg::prefix_add;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_valid,
    input  fp_red_req_t i_req,
    output logic        o_valid,
    output fp_red_rsp_t o_rsp
);

  // sum window: carry, the larger significand, then guard bits
  localparam int unsigned GUARD_W = 12;
  localparam int unsigned ADD_W = 53 + GUARD_W;
  localparam int unsigned SUM_W = ADD_W + 1;
  localparam int unsigned ALIGN_W = $clog2(ADD_W + 1);
  localparam int unsigned NORM_W = 64 + 7;

  typedef logic signed [EXP_I_W-1:0] exp_t;

  // request stage
  logic                      is32;
  logic        [       63:0] a_chained;
  logic        [       63:0] a_bits;
  logic        [       63:0] b_bits;
  // only the carry of the magnitude compare is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       64:0] compare;
  /* verilator lint_on UNUSEDSIGNAL */
  // only the classes, signs and significands of the unpacked operands are used
  /* verilator lint_off UNUSEDSIGNAL */
  fp_val_t                   val_a;
  fp_val_t                   val_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       62:0] mag_a;
  logic        [       62:0] mag_b;
  logic                      a_ge;
  logic        [       10:0] exp_a;
  logic        [       10:0] exp_b;
  exp_t                      exp_diff;
  logic        [       10:0] distance;
  logic                      special;
  logic        [       63:0] special_value;
  logic        [        4:0] special_flags;

  // stage 1
  logic                      s1_valid_r;
  logic                      s1_is32_r;
  logic        [        2:0] s1_rm_r;
  logic                      s1_a_ge_r;
  logic                      s1_sign_a_r;
  logic                      s1_sign_b_r;
  logic        [       52:0] s1_sig_a_r;
  logic        [       52:0] s1_sig_b_r;
  logic        [       10:0] s1_exp_a_r;
  logic        [       10:0] s1_exp_b_r;
  logic        [       10:0] s1_distance_r;
  logic                      s1_special_r;
  logic        [       63:0] s1_special_value_r;
  logic        [        4:0] s1_special_flags_r;
  logic        [       52:0] big_sig;
  logic        [       52:0] small_sig;
  logic        [ALIGN_W-1:0] align;
  logic        [  ADD_W-1:0] small_ext;
  logic        [  ADD_W-1:0] aligned;
  logic                      lost;

  // stage 2
  logic                      s2_valid_r;
  logic                      s2_is32_r;
  logic        [        2:0] s2_rm_r;
  logic        [  ADD_W-1:0] s2_big_r;
  logic        [  ADD_W-1:0] s2_small_r;
  logic                      s2_sticky_r;
  logic                      s2_sub_r;
  logic                      s2_sign_r;
  logic        [       10:0] s2_exp_r;
  logic                      s2_special_r;
  logic        [       63:0] s2_special_value_r;
  logic        [        4:0] s2_special_flags_r;
  logic        [  SUM_W-1:0] sum;

  // stage 3
  logic                      s3_valid_r;
  logic                      s3_is32_r;
  logic        [        2:0] s3_rm_r;
  logic        [  SUM_W-1:0] s3_sum_r;
  logic                      s3_sticky_r;
  logic                      s3_sub_r;
  logic                      s3_sign_r;
  logic        [       10:0] s3_exp_r;
  logic        [  SUM_W-1:0] s3_floor_r;
  logic                      s3_special_r;
  logic        [       63:0] s3_special_value_r;
  logic        [        4:0] s3_special_flags_r;
  logic        [ NORM_W-1:0] coarse;
  logic        [        2:0] fine;
  logic        [ NORM_W-1:0] fine_shifted;
  exp_t                      norm_exp;
  logic                      norm_sticky;
  fp_raw_t                   raw;

  // stage 4
  logic                      s4_valid_r;
  logic                      s4_is32_r;
  logic        [        2:0] s4_rm_r;
  fp_raw_t                   s4_raw_r;
  logic                      s4_zero_r;
  logic                      s4_zero_sign_r;
  logic                      s4_special_r;
  logic        [       63:0] s4_special_value_r;
  logic        [        4:0] s4_special_flags_r;
  fp_res_t                   rounded32;
  fp_res_t                   rounded64;
  fp_res_t                   rounded;
  fp_red_rsp_t               rsp_nxt;
  logic                      held_r;

  assign compare = prefix_add({1'b0, mag_a}, ~{1'b0, mag_b}, 1'b1);

  // operands in the result format, ordered by magnitude. A chained add takes the held result
  // straight from the response register, so one add follows another every LAT_FRED cycles.
  always_comb begin
    is32      = !i_req.fp64;
    a_chained = i_req.chain ? o_rsp.result : i_req.a;
    a_bits    = is32 ? {32'd0, a_chained[31:0]} : a_chained;
    b_bits    = is32 ? {32'd0, i_req.b[31:0]} : i_req.b;
    val_a     = fp_unpack(a_bits, is32);
    val_b     = fp_unpack(b_bits, is32);
    mag_a     = is32 ? 63'(a_bits[30:0]) : a_bits[62:0];
    mag_b     = is32 ? 63'(b_bits[30:0]) : b_bits[62:0];
    a_ge      = compare[64];
    exp_a = is32 ? 11'(a_bits[30:23]) : a_bits[62:52];
    exp_b = is32 ? 11'(b_bits[30:23]) : b_bits[62:52];
    if (exp_a == '0) begin
      exp_a = 11'd1;
    end
    if (exp_b == '0) begin
      exp_b = 11'd1;
    end

    // equal exponents give no shift, so the exponent compare alone picks the distance
    exp_diff = exp_minus(exp_t'(exp_a), EXP_I_W'(exp_b));
    distance = exp_diff[EXP_I_W-1] ? 11'(exp_minus(exp_t'(exp_b), EXP_I_W'(exp_a))) :
        exp_diff[10:0];
  end

  // the special sums are settled here
  always_comb begin
    special = 1'b1;
    special_flags = '0;
    special_value = fp_qnan(is32);
    special_flags[FFLAG_NV] = val_a.snan || val_b.snan;
    if (val_a.nan || val_b.nan) begin
      special_value = fp_qnan(is32);
    end else if (val_a.infinity && val_b.infinity && (val_a.sign != val_b.sign)) begin
      special_flags[FFLAG_NV] = 1'b1;
    end else if (val_a.infinity) begin
      special_value = fp_inf(is32, val_a.sign);
    end else if (val_b.infinity) begin
      special_value = fp_inf(is32, val_b.sign);
    end else if (val_a.zero && val_b.zero) begin
      special_value =
          fp_zero(is32, (val_a.sign == val_b.sign) ? val_a.sign : (i_req.frm == FRM_RDN));
    end else begin
      special = 1'b0;
    end
  end

  // the response register holds a result that a chained add may take
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r <= 1'b0;
    end else if (s4_valid_r) begin
      held_r <= 1'b1;
    end
  end

  // valid pipe, emptied by a flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      o_valid <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_is32_r <= is32;
      s1_rm_r <= i_req.frm;
      s1_a_ge_r <= a_ge;
      s1_sign_a_r <= val_a.sign;
      s1_sign_b_r <= val_b.sign;
      s1_sig_a_r <= val_a.sig;
      s1_sig_b_r <= val_b.sig;
      s1_exp_a_r <= exp_a;
      s1_exp_b_r <= exp_b;
      s1_distance_r <= distance;
      s1_special_r <= special;
      s1_special_value_r <= special_value;
      s1_special_flags_r <= special_flags;
    end
  end

  // stage 1: swap and align the smaller operand
  always_comb begin
    big_sig = s1_a_ge_r ? s1_sig_a_r : s1_sig_b_r;
    small_sig = s1_a_ge_r ? s1_sig_b_r : s1_sig_a_r;
    small_ext = {small_sig, GUARD_W'(0)};
    align = (s1_distance_r > 11'(ADD_W)) ? ALIGN_W'(ADD_W) : ALIGN_W'(s1_distance_r);
    aligned = small_ext >> align;
    lost = (small_ext & ~({ADD_W{1'b1}} << align)) != '0;
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_is32_r <= s1_is32_r;
      s2_rm_r <= s1_rm_r;
      s2_big_r <= {big_sig, GUARD_W'(0)};
      s2_small_r <= aligned;
      s2_sticky_r <= lost;
      s2_sub_r <= s1_sign_a_r != s1_sign_b_r;
      s2_sign_r <= s1_a_ge_r ? s1_sign_a_r : s1_sign_b_r;
      s2_exp_r <= s1_a_ge_r ? s1_exp_a_r : s1_exp_b_r;
      s2_special_r <= s1_special_r;
      s2_special_value_r <= s1_special_value_r;
      s2_special_flags_r <= s1_special_flags_r;
    end
  end

  // sum by a prefix network
  function automatic logic [SUM_W-1:0] add_prefix(logic [SUM_W-1:0] x, logic [SUM_W-1:0] y,
                                                  logic carry_in);
    logic [SUM_W-1:0] g;
    logic [SUM_W-1:0] p;
    logic [SUM_W-1:0] g_prev;
    logic [SUM_W-1:0] p_prev;
    g = x & y;
    p = x ^ y;
    for (int unsigned d = 1; d < SUM_W; d = d * 2) begin
      g_prev = g;
      p_prev = p;
      for (int unsigned i = d; i < SUM_W; i++) begin
        g[i] = g_prev[i] || (p_prev[i] && g_prev[i-d]);
        p[i] = p_prev[i] && p_prev[i-d];
      end
    end
    return (x ^ y) ^ {g[SUM_W-2:0] | (p[SUM_W-2:0] & {(SUM_W - 1) {carry_in}}), carry_in};
  endfunction

  // stage 2: add or subtract. Bits lost below the window take the borrow, which leaves the
  // difference truncated and the rest in the sticky bit.
  always_comb begin
    sum = add_prefix(
      SUM_W'(s2_big_r),
      s2_sub_r ? ~SUM_W'(s2_small_r) : SUM_W'(s2_small_r),
      s2_sub_r && !s2_sticky_r
    );
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_is32_r <= s2_is32_r;
      s3_rm_r <= s2_rm_r;
      s3_sum_r <= sum;
      s3_sticky_r <= s2_sticky_r;
      s3_sub_r <= s2_sub_r;
      s3_sign_r <= s2_sign_r;
      s3_exp_r <= s2_exp_r;
      s3_floor_r <= {1'b1, (SUM_W - 1)'(0)} >> s2_exp_r;
      s3_special_r <= s2_special_r;
      s3_special_value_r <= s2_special_value_r;
      s3_special_flags_r <= s2_special_flags_r;
    end
  end

  // stage 3: normalize
  aly_fpu_norm #(
      .WIDTH (SUM_W),
      .KEEP_W(NORM_W)
  ) u_norm (
      .i_mag    (s3_sum_r),
      .i_top_exp(exp_t'(s3_exp_r) + exp_t'(1)),
      .i_floor  (s3_floor_r),
      .i_sticky (s3_sticky_r),
      .o_coarse (coarse),
      .o_fine   (fine),
      .o_exp    (norm_exp),
      .o_sticky (norm_sticky)
  );

  always_comb begin
    fine_shifted = coarse << fine;
    raw.sign = s3_sign_r;
    raw.exp = norm_exp;
    raw.sig = fine_shifted[NORM_W-1-:64];
    raw.sticky = norm_sticky || (fine_shifted[NORM_W-65:0] != '0);
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_is32_r <= s3_is32_r;
      s4_rm_r <= s3_rm_r;
      s4_raw_r <= raw;
      s4_zero_r <= (s3_sum_r == '0) && !s3_sticky_r;
      s4_zero_sign_r <= s3_sub_r ? (s3_rm_r == FRM_RDN) : s3_sign_r;
      s4_special_r <= s3_special_r;
      s4_special_value_r <= s3_special_value_r;
      s4_special_flags_r <= s3_special_flags_r;
    end
  end

  // stage 4: round, then the response register. Both formats are rounded and the format
  // picks one at the end, to keep its flag off the long path.
  always_comb begin
    rounded32 = fp_round(s4_raw_r, s4_rm_r, 1'b1, 1'b0);
    rounded64 = fp_round(s4_raw_r, s4_rm_r, 1'b0, 1'b0);
    rounded   = s4_is32_r ? rounded32 : rounded64;
    if (s4_special_r) begin
      rsp_nxt.result = s4_special_value_r;
      rsp_nxt.fflags = s4_special_flags_r;
    end else if (s4_zero_r) begin
      rsp_nxt.result = fp_zero(s4_is32_r, s4_zero_sign_r);
      rsp_nxt.fflags = '0;
    end else begin
      rsp_nxt.result = rounded.value;
      rsp_nxt.fflags = rounded.flags;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      o_rsp <= rsp_nxt;
    end
  end

  a_chain_after_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid && i_req.chain |-> held_r);
  a_one_add_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid && i_req.chain |-> !(s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r));
  a_static_rm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_req.frm <= 3'(FRM_RMM)));
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_flush ##1 !i_flush [*(LAT_FRED - 1)] |=> o_valid);
  a_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, LAT_FRED));
  a_no_borrow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && !s2_special_r |-> (s2_big_r >= s2_small_r));
  a_flush_kills :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_valid);

endmodule
