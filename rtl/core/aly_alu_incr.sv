module aly_alu_incr
  import aly_pkg::*;
(
    input  sew_e                      i_sew[LANE_W/8],
    input  logic [        LANE_W-1:0] i_x,
    input  logic [MAX_ELEMS_LANE-1:0] i_inc,
    output logic [        LANE_W-1:0] o_sum
);

  localparam int unsigned ELEM_IDX_W = $clog2(MAX_ELEMS_LANE);
  localparam int unsigned BYTES = LANE_W / 8;
  localparam int unsigned SLICE_W = 9;
  localparam int unsigned WIDE_W = BYTES * SLICE_W;

  function automatic logic [ELEM_IDX_W-1:0] byte_elem(int unsigned byte_index, sew_e sew);
    return ELEM_IDX_W'(byte_index >> sew);
  endfunction

  logic [WIDE_W-1:0] x_wide;
  logic [WIDE_W-1:0] inc_wide;
  logic [WIDE_W-1:0] sum_wide;

  // gap bits as in the adder, with the increment as the element carry
  always_comb begin
    for (int unsigned b = 0; b < BYTES; b++) begin
      logic start;
      start = (b & ((1 << i_sew[b]) - 1)) == 0;
      x_wide[b*SLICE_W] = start ? i_inc[byte_elem(b, i_sew[b])] : 1'b1;
      inc_wide[b*SLICE_W] = start ? i_inc[byte_elem(b, i_sew[b])] : 1'b0;
      x_wide[b*SLICE_W+1+:8] = i_x[b*8+:8];
      inc_wide[b*SLICE_W+1+:8] = '0;
    end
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

  assign sum_wide = prefix_add(x_wide, inc_wide);

  always_comb begin
    for (int unsigned b = 0; b < BYTES; b++) begin
      o_sum[b*8+:8] = sum_wide[b*SLICE_W+1+:8];
    end
  end

endmodule
