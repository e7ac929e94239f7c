module aly_div
  import aly_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_load,
    input  logic              i_prepare,
    input  logic              i_step,
    input  logic              i_finish,
    input  sew_e              i_load_sew,
    input  logic              i_signed,
    input  logic              i_rem,
    input  logic [LANE_W-1:0] i_dividend,
    input  logic [LANE_W-1:0] i_divisor,
    output logic [LANE_W-1:0] o_result
);

  localparam int unsigned SEWS = 4;

  // element boundary masks
  function automatic logic [LANE_W-1:0] low_bits(sew_e sew);
    logic [LANE_W-1:0] mask;
    mask = '0;
    for (int unsigned p = 0; p < LANE_W; p += 8) begin
      if ((p & ((32'd8 << sew) - 1)) == 0) mask[p] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [LANE_W-1:0] top_bits(sew_e sew);
    logic [LANE_W-1:0] mask;
    mask = '0;
    for (int unsigned p = 7; p < LANE_W; p += 8) begin
      if (((p + 1) & ((32'd8 << sew) - 1)) == 0) mask[p] = 1'b1;
    end
    return mask;
  endfunction

  // elementwise negation: every bit above the lowest set bit of its element flips
  // the lower bits are found by a prefix OR that stops at the element starts, so the depth grows
  // with log2 of the width and not with the width
  function automatic logic [LANE_W-1:0] element_negate(logic [LANE_W-1:0] value,
                                                       logic [LANE_W-1:0] start);
    logic [LANE_W-1:0] any;
    logic [LANE_W-1:0] stop;
    logic [LANE_W-1:0] any_next;
    logic [LANE_W-1:0] stop_next;
    any  = value;
    stop = start;
    for (int unsigned d = 1; d < LANE_W; d = d * 2) begin
      any_next  = any;
      stop_next = stop;
      for (int unsigned i = d; i < LANE_W; i++) begin
        if (!stop[i]) begin
          any_next[i]  = any[i] | any[i-d];
          stop_next[i] = stop[i-d];
        end
      end
      any  = any_next;
      stop = stop_next;
    end
    return value ^ ((any << 1) & ~start);
  endfunction

  // parallel prefix carries, so the depth grows with log2 of the width whatever the mapping
  function automatic logic [LANE_W-1:0] prefix_add(logic [LANE_W-1:0] x, logic [LANE_W-1:0] y);
    logic [LANE_W-1:0] generate_bits;
    logic [LANE_W-1:0] propagate_bits;
    logic [LANE_W-1:0] generate_next;
    logic [LANE_W-1:0] propagate_next;
    generate_bits  = x & y;
    propagate_bits = x ^ y;
    for (int unsigned d = 1; d < LANE_W; d = d * 2) begin
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int unsigned i = d; i < LANE_W; i++) begin
        generate_next[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-d]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-d];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    return x ^ y ^ {generate_bits[LANE_W-2:0], 1'b0};
  endfunction

  logic [  SEWS-1:0] sew_r;
  logic [LANE_W-1:0] lsb_mask_r;
  logic [LANE_W-1:0] start_mask_r;
  logic [LANE_W-1:0] msb_mask_r;
  logic [LANE_W-1:0] carry_in;
  logic [LANE_W-1:0] quo_in;

  logic [LANE_W-1:0] rem_r;
  logic [LANE_W-1:0] quo_r;
  logic [LANE_W-1:0] divisor_r;
  logic [LANE_W-1:0] divisor_neg_r;
  logic [LANE_W-1:0] quo_neg_r;
  logic [LANE_W-1:0] rem_neg_r;
  logic [LANE_W-1:0] result_r;

  logic [LANE_W-1:0] sign_fill     [SEWS];
  logic [LANE_W-1:0] divisor_fill  [SEWS];
  logic [LANE_W-1:0] zero_fill     [SEWS];
  logic [LANE_W-1:0] dividend_sign;
  logic [LANE_W-1:0] divisor_sign;
  logic [LANE_W-1:0] divisor_zero;
  logic [LANE_W-1:0] quo_abs;
  logic [LANE_W-1:0] divisor_abs;

  logic [LANE_W-1:0] carry_in_bits [SEWS];
  logic [LANE_W-1:0] quo_shift_in  [SEWS];
  logic [LANE_W-1:0] take_fill     [SEWS];
  logic [LANE_W-1:0] partial;
  logic [LANE_W-1:0] partial_inv;
  logic [LANE_W-1:0] masked_sum;
  logic [LANE_W-1:0] difference;
  logic [LANE_W-1:0] carry_out;
  logic [LANE_W-1:0] take_top;
  logic [LANE_W-1:0] take;

  logic [LANE_W-1:0] picked;
  logic [LANE_W-1:0] picked_neg;
  logic [LANE_W-1:0] negate;

  // element width, decoded once at load so no step waits for it
  // the negations take their own copy of the element starts to keep the step's load small
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      sew_r <= SEWS'(1) << i_load_sew;
      lsb_mask_r <= low_bits(i_load_sew);
      start_mask_r <= low_bits(i_load_sew);
      msb_mask_r <= top_bits(i_load_sew);
    end
  end

  // per-width wiring: sign and zero fills, shifts across one element
  for (genvar s = 0; s < SEWS; s++) begin : g_sew
    localparam int unsigned N = 8 << s;
    localparam int unsigned ELEMS = LANE_W / N;

    always_comb begin
      for (int unsigned k = 0; k < ELEMS; k++) begin
        sign_fill[s][k*N+:N] = {N{i_dividend[k*N+N-1]}};
        divisor_fill[s][k*N+:N] = {N{i_divisor[k*N+N-1]}};
        zero_fill[s][k*N+:N] = {N{i_divisor[k*N+:N] == '0}};
        carry_in_bits[s][k*N+:N] = N'(quo_r[k*N+N-1]);
        quo_shift_in[s][k*N+:N] = N'(take_top[k*N+N-1]);
        take_fill[s][k*N+:N] = {N{take_top[k*N+N-1]}};
      end
    end
  end

  // load: raw operands and the result signs
  assign dividend_sign = i_signed ? sign_fill[i_load_sew] : '0;
  assign divisor_sign = i_signed ? divisor_fill[i_load_sew] : '0;
  assign divisor_zero = zero_fill[i_load_sew];

  // prepare: magnitudes, a cycle of its own to keep the negation away from the operand select
  assign quo_abs = (element_negate(quo_r, start_mask_r) & rem_neg_r) | (quo_r & ~rem_neg_r);
  assign divisor_abs = (element_negate(
      divisor_r, start_mask_r
  ) & divisor_neg_r) | (divisor_r & ~divisor_neg_r);

  // step: one quotient bit per element, restoring
  assign partial = ((rem_r << 1) & ~lsb_mask_r) | carry_in;
  assign partial_inv = ~partial;
  assign masked_sum = prefix_add(partial_inv & ~msb_mask_r, divisor_r & ~msb_mask_r);
  assign difference = ~(masked_sum ^ ((partial_inv ^ divisor_r) & msb_mask_r));
  assign carry_out = ((partial_inv & divisor_r) | ((partial_inv ^ divisor_r) & masked_sum)) &
      msb_mask_r;
  assign take_top = (rem_r | ~carry_out) & msb_mask_r;

  always_comb begin
    carry_in = '0;
    quo_in = '0;
    take = '0;
    for (int unsigned w = 0; w < SEWS; w++) begin
      carry_in = carry_in | (carry_in_bits[w] & {LANE_W{sew_r[w]}});
      quo_in = quo_in | (quo_shift_in[w] & {LANE_W{sew_r[w]}});
      take = take | (take_fill[w] & {LANE_W{sew_r[w]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      rem_r <= '0;
      quo_r <= i_dividend;
      divisor_r <= i_divisor;
      divisor_neg_r <= divisor_sign;
      quo_neg_r <= (dividend_sign ^ divisor_sign) & ~divisor_zero;
      rem_neg_r <= dividend_sign;
    end else if (i_prepare) begin
      quo_r <= quo_abs;
      divisor_r <= divisor_abs;
    end else if (i_step) begin
      rem_r <= (difference & take) | (partial & ~take);
      quo_r <= ((quo_r << 1) & ~lsb_mask_r) | quo_in;
    end
  end

  // finish: restore the signs
  assign picked = i_rem ? rem_r : quo_r;
  assign negate = i_rem ? rem_neg_r : quo_neg_r;
  assign picked_neg = element_negate(picked, start_mask_r);

  always_ff @(posedge i_clk) begin
    if (i_finish) begin
      result_r <= (picked_neg & negate) | (picked & ~negate);
    end
  end

  assign o_result = result_r;

  a_sew_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_prepare || i_step) |-> $onehot(
      sew_r
  ));
  a_one_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_load, i_prepare, i_step, i_finish}
  ));

endmodule
