module aly_fpu_divsqrt
  import aly_pkg::*;
  import aly_fpu_pkg::*;
#(
    parameter int unsigned MAN_W = 52
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_start,
    input  logic           i_sqrt,
    input  logic           i_is32,
    input  logic    [ 2:0] i_rm,
    input  logic    [63:0] i_a,
    input  logic    [63:0] i_b,
    output logic           o_busy,
    output logic           o_done,
    output fp_res_t        o_res
);

  localparam int unsigned P = MAN_W + 1;
  localparam int unsigned STEPS = P + 2;
  localparam int unsigned REM_W = STEPS + 3;
  localparam int unsigned ROOT_W = 2 * STEPS;
  localparam int unsigned COUNT_W = $clog2(STEPS + 1);
  localparam int BIAS_NATIVE = (MAN_W == 52) ? BIAS64 : BIAS32;

  typedef logic signed [EXP_I_W-1:0] exp_t;

  // load
  // subnormals need no flag of their own, the leading bit says it
  /* verilator lint_off UNUSEDSIGNAL */
  fp_val_t               val_a;
  fp_val_t               val_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [        6:0] lz_a;
  logic    [        6:0] lz_b;
  logic    [      P-1:0] sig_a;
  logic    [      P-1:0] sig_b;
  exp_t                  exp_a;
  logic    [        P:0] radicand;
  exp_t                  exp_fields;
  exp_t                  lz_diff;
  exp_t                  load_exp;
  logic                  special;
  logic    [       63:0] special_value;
  logic    [        4:0] special_flags;

  // iteration
  logic    [COUNT_W-1:0] count_r;
  logic                  sqrt_r;
  logic                  is32_r;
  logic    [        2:0] rm_r;
  logic                  sign_r;
  exp_t                  exp_r;
  logic    [  REM_W-1:0] rem_r;
  logic    [  REM_W-1:0] divisor_r;
  logic    [  STEPS-1:0] quo_r;
  logic    [ ROOT_W-1:0] bits_r;
  logic                  special_r;
  logic    [       63:0] special_value_r;
  logic    [        4:0] special_flags_r;
  logic    [  REM_W-1:0] partial;
  logic    [  REM_W-1:0] trial;
  logic    [    REM_W:0] diff;
  logic    [  REM_W-1:0] rem_nxt;
  logic                  take;

  // finish
  logic                  short_r;
  exp_t                  exp_biased_r;
  exp_t                  exp_lower_r;
  logic    [        6:0] denorm_shift_r;
  logic    [       63:0] denorm_lost_r;
  logic                  exp_below_r;
  logic                  exp_one_r;
  logic                  flush_top_r;
  logic                  flush_low_r;
  logic                  top;
  logic                  denorm;
  logic    [       63:0] denorm_sig;
  logic                  finish_r;
  logic                  round_r;
  logic    [       63:0] quo_sig;
  fp_raw_t               raw;
  fp_raw_t               raw_r;
  fp_res_t               rounded32;
  fp_res_t               rounded64;
  fp_res_t               res_r;

  always_comb begin
    val_a = fp_unpack(i_a, i_is32);
    val_b = fp_unpack(i_b, i_is32);
    lz_a = lead_zeros64({val_a.sig, 11'd0});
    lz_b = lead_zeros64({val_b.sig, 11'd0});
    sig_a = P'(({val_a.sig, 11'd0} << lz_a) >> (64 - P));
    sig_b = P'(({val_b.sig, 11'd0} << lz_b) >> (64 - P));
    exp_a = val_a.exp - exp_t'(lz_a);
    // an odd exponent doubles the radicand, and the halved exponent rounds down
    // the quotient's exponent takes the difference of the fields, which is ready before the
    // leading zeros, and the difference of the counts after them
    radicand = exp_a[0] ? {sig_a, 1'b0} : {1'b0, sig_a};
    exp_fields = val_a.exp - val_b.exp;
    lz_diff = exp_t'(lz_b) - exp_t'(lz_a);
    load_exp = i_sqrt ? (exp_a >>> 1) : (exp_fields + lz_diff);

    special = 1'b1;
    special_value = fp_qnan(i_is32);
    special_flags = '0;
    if (i_sqrt) begin
      if (val_a.nan) begin
        special_flags[FFLAG_NV] = val_a.snan;
      end else if (val_a.zero) begin
        special_value = fp_zero(i_is32, val_a.sign);
      end else if (val_a.sign) begin
        special_flags[FFLAG_NV] = 1'b1;
      end else if (val_a.infinity) begin
        special_value = fp_inf(i_is32, 1'b0);
      end else begin
        special = 1'b0;
      end
    end else begin
      if (val_a.nan || val_b.nan) begin
        special_flags[FFLAG_NV] = val_a.snan || val_b.snan;
      end else if ((val_a.infinity && val_b.infinity) || (val_a.zero && val_b.zero)) begin
        special_flags[FFLAG_NV] = 1'b1;
      end else if (val_a.infinity) begin
        special_value = fp_inf(i_is32, val_a.sign ^ val_b.sign);
      end else if (val_b.infinity) begin
        special_value = fp_zero(i_is32, val_a.sign ^ val_b.sign);
      end else if (val_b.zero) begin
        special_value = fp_inf(i_is32, val_a.sign ^ val_b.sign);
        special_flags[FFLAG_DZ] = 1'b1;
      end else if (val_a.zero) begin
        special_value = fp_zero(i_is32, val_a.sign ^ val_b.sign);
      end else begin
        special = 1'b0;
      end
    end
  end

  // difference with its borrow on top, by a prefix network, because the step has time for
  // no ripple through REM_W bits
  function automatic logic [REM_W:0] minus(logic [REM_W-1:0] x, logic [REM_W-1:0] y);
    logic [REM_W-1:0] g;
    logic [REM_W-1:0] p;
    logic [REM_W-1:0] g_prev;
    logic [REM_W-1:0] p_prev;
    g = x & ~y;
    p = x ^ ~y;
    g[0] = g[0] || p[0];
    for (int unsigned d = 1; d < REM_W; d = d * 2) begin
      g_prev = g;
      p_prev = p;
      for (int unsigned i = d; i < REM_W; i++) begin
        g[i] = g_prev[i] || (p_prev[i] && g_prev[i-d]);
        p[i] = p_prev[i] && p_prev[i-d];
      end
    end
    return {!g[REM_W-1], (x ^ ~y) ^ {g[REM_W-2:0], 1'b1}};
  endfunction

  // one quotient or root bit per cycle
  // the borrow of the one subtraction is the compare, so the step holds a single carry chain
  always_comb begin
    if (sqrt_r) begin
      partial = {rem_r[REM_W-3:0], bits_r[ROOT_W-1-:2]};
      trial   = REM_W'({quo_r, 2'b01});
    end else begin
      partial = rem_r;
      trial   = divisor_r;
    end
    diff = minus(partial, trial);
    take = !diff[REM_W];
    rem_nxt = take ? diff[REM_W-1:0] : partial;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      finish_r <= 1'b0;
      round_r  <= 1'b0;
    end else begin
      if (i_start) begin
        count_r <= (i_is32 || (MAN_W != 52)) ? COUNT_W'(DIV_STEPS32) : COUNT_W'(STEPS);
      end else if (count_r != '0) begin
        count_r <= count_r - 1'b1;
      end
      finish_r <= count_r == COUNT_W'(1);
      round_r  <= finish_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      short_r <= i_is32 || (MAN_W != 52);
      sqrt_r <= i_sqrt;
      is32_r <= i_is32;
      rm_r <= i_rm;
      sign_r <= i_sqrt ? 1'b0 : (val_a.sign ^ val_b.sign);
      exp_r <= load_exp;
      rem_r <= i_sqrt ? '0 : REM_W'(sig_a);
      divisor_r <= REM_W'(sig_b);
      quo_r <= '0;
      bits_r <= {radicand, (ROOT_W - P - 1)'(0)};
      special_r <= special;
      special_value_r <= special_value;
      special_flags_r <= special_flags;
    end else if (count_r != '0) begin
      quo_r <= {quo_r[STEPS-2:0], take};
      if (sqrt_r) begin
        rem_r  <= rem_nxt;
        bits_r <= bits_r << 2;
      end else begin
        rem_r <= rem_nxt << 1;
      end
    end
  end

  // the exponent stays put while the bits are found, so its forms for the finish are
  // registered during the iteration
  always_ff @(posedge i_clk) begin
    exp_biased_r <= exp_r + (is32_r ? exp_t'(BIAS32) : exp_t'(BIAS_NATIVE));
    exp_lower_r <= exp_r + (is32_r ? exp_t'(BIAS32 - 1) : exp_t'(BIAS_NATIVE - 1));
    denorm_shift_r <= 7'(exp_t'(1) - exp_r - (is32_r ? exp_t'(BIAS32) : exp_t'(BIAS_NATIVE)));
    denorm_lost_r <= ~({64{1'b1}} << 7'(exp_t'(1) - exp_r -
                                        (is32_r ? exp_t'(BIAS32) : exp_t'(BIAS_NATIVE))));
    exp_below_r <= exp_r < (is32_r ? exp_t'(1 - BIAS32) : exp_t'(1 - BIAS_NATIVE));
    exp_one_r <= exp_r == (is32_r ? exp_t'(1 - BIAS32) : exp_t'(1 - BIAS_NATIVE));
    flush_top_r <= exp_r < (is32_r ? exp_t'(-64 - BIAS32) : exp_t'(-64 - BIAS_NATIVE));
    flush_low_r <= exp_r < (is32_r ? exp_t'(-63 - BIAS32) : exp_t'(-63 - BIAS_NATIVE));
  end

  // place the quotient, normalize by one place and denormalize below the smallest exponent
  // a quotient one place low would be shifted up and down again, so the denormalizing shift
  // starts from the placed quotient with an amount known before the top bit
  always_comb begin
    quo_sig = short_r ? {quo_r, (64 - STEPS)'(0)} << (STEPS - DIV_STEPS32) :
        {quo_r, (64 - STEPS)'(0)};
    top = quo_sig[63];
    denorm = exp_below_r || (exp_one_r && !top);
    denorm_sig = quo_sig >> denorm_shift_r;
    raw.sign = sign_r;
    raw.sticky = (rem_r != '0) || (sqrt_r && (bits_r != '0));
    raw.exp = top ? exp_biased_r : exp_lower_r;
    raw.sig = top ? quo_sig : (quo_sig << 1);
    if (denorm) begin
      raw.exp = exp_t'(1);
      if (top ? flush_top_r : flush_low_r) begin
        raw.sticky = raw.sticky || (quo_sig != '0);
        raw.sig = '0;
      end else begin
        raw.sticky = raw.sticky || ((quo_sig & denorm_lost_r) != '0);
        raw.sig = denorm_sig;
      end
    end
  end

  // both formats are rounded and the format picks one, to keep its flag off the long path
  always_comb begin
    rounded32 = fp_round(raw_r, rm_r, 1'b1, 1'b0);
    rounded64 = (MAN_W == 52) ? fp_round(raw_r, rm_r, 1'b0, 1'b0) : rounded32;
  end

  always_ff @(posedge i_clk) begin
    if (finish_r) begin
      raw_r <= raw;
    end
    if (round_r) begin
      if (special_r) begin
        res_r.value <= special_value_r;
        res_r.flags <= special_flags_r;
      end else begin
        res_r <= is32_r ? rounded32 : rounded64;
      end
    end
  end

  assign o_busy = i_start || (count_r != '0) || finish_r || round_r;
  assign o_done = round_r;
  assign o_res  = res_r;

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (count_r == '0) && !finish_r);
  a_done_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && (i_is32 || (MAN_W != 52)) |-> ##(DIV_STEPS32 + 2) o_done);

endmodule
