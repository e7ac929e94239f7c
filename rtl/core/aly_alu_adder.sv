module aly_alu_adder
  import aly_pkg::*;
(
    input  sew_e                      i_sew  [LANE_W/8],
    input  logic [        LANE_W-1:0] i_x,
    input  logic [        LANE_W-1:0] i_y,
    input  logic [MAX_ELEMS_LANE-1:0] i_carry,
    output logic [        LANE_W-1:0] o_sum,
    output logic [MAX_ELEMS_LANE-1:0] o_carry
);

  localparam int unsigned ELEM_IDX_W = $clog2(MAX_ELEMS_LANE);
  localparam int unsigned BYTES = LANE_W / 8;
  localparam int unsigned SLICE_W = 9;
  localparam int unsigned WIDE_W = BYTES * SLICE_W + 1;

  function automatic logic [ELEM_IDX_W-1:0] byte_elem(int unsigned bit_index, sew_e sew);
    return ELEM_IDX_W'(bit_index >> (32'd3 + 32'(sew)));
  endfunction

  logic [WIDE_W-1:0] x_wide;
  logic [WIDE_W-1:0] y_wide;
  logic [WIDE_W-1:0] sum_wide;
  logic [ BYTES-1:0] start;
  logic [ BYTES-1:0] byte_carry_out;

  // one gap bit below every byte kills, injects or passes the carry
  always_comb begin
    for (int unsigned b = 0; b < BYTES; b++) begin
      start[b] = (b & ((1 << i_sew[b]) - 1)) == 0;
      x_wide[b*SLICE_W] = start[b] ? i_carry[byte_elem(b*8, i_sew[b])] : 1'b1;
      y_wide[b*SLICE_W] = start[b] ? i_carry[byte_elem(b*8, i_sew[b])] : 1'b0;
      x_wide[b*SLICE_W+1+:8] = i_x[b*8+:8];
      y_wide[b*SLICE_W+1+:8] = i_y[b*8+:8];
    end
    x_wide[WIDE_W-1] = 1'b0;
    y_wide[WIDE_W-1] = 1'b0;
  end

  // parallel prefix carries, so the depth grows with log2 of the width whatever the mapping
  function automatic logic [WIDE_W-1:0] prefix_add(logic [WIDE_W-1:0] x, logic [WIDE_W-1:0] y);
    logic [WIDE_W-1:0] generate_bits;
    logic [WIDE_W-1:0] propagate_bits;
    logic [WIDE_W-1:0] generate_next;
    logic [WIDE_W-1:0] propagate_next;
    generate_bits  = x & y;
    propagate_bits = x ^ y;
    for (int unsigned d = 1; d < WIDE_W; d = d * 2) begin
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int unsigned i = d; i < WIDE_W; i++) begin
        generate_next[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-d]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-d];
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    return x ^ y ^ {generate_bits[WIDE_W-2:0], 1'b0};
  endfunction

  assign sum_wide = prefix_add(x_wide, y_wide);

  // a start gap sums to the carry out of the element below it
  always_comb begin
    for (int unsigned b = 0; b < BYTES; b++) begin
      o_sum[b*8+:8] = sum_wide[b*SLICE_W+1+:8];
      byte_carry_out[b] = sum_wide[(b+1)*SLICE_W];
    end
    o_carry = '0;
    for (int unsigned b = 0; b < BYTES; b++) begin
      if ((b == BYTES - 1) || start[b+1]) begin
        o_carry[byte_elem(b*8, i_sew[b])] = byte_carry_out[b];
      end
    end
  end

endmodule
