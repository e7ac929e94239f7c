module aly_alu_shifter
  import aly_pkg::*;
(
    input  sew_e                      i_sew   [LANE_W/8],
    input  logic [        LANE_W-1:0] i_data,
    input  logic [$clog2(LANE_W)-1:0] i_amount[MAX_ELEMS_LANE],
    input  logic                      i_arith,
    output logic [        LANE_W-1:0] o_left,
    output logic [        LANE_W-1:0] o_right,
    output logic [MAX_ELEMS_LANE-1:0] o_guard,
    output logic [MAX_ELEMS_LANE-1:0] o_sticky
);

  localparam int unsigned ELEM_IDX_W = $clog2(MAX_ELEMS_LANE);
  localparam int unsigned AMOUNT_W = $clog2(LANE_W);
  localparam int unsigned BYTES = LANE_W / 8;

  function automatic logic [ELEM_IDX_W-1:0] bit_elem(int unsigned bit_index, sew_e sew);
    return ELEM_IDX_W'(bit_index >> (32'd3 + 32'(sew)));
  endfunction

  logic [LANE_W-1:0] amount_bit  [  AMOUNT_W];
  logic [LANE_W-1:0] fill;
  logic [LANE_W-1:0] left_stage  [AMOUNT_W+1];
  logic [LANE_W-1:0] right_stage [AMOUNT_W+1];
  logic [LANE_W-1:0] guard_bits;
  logic [LANE_W-1:0] sticky_bits;

  // per-bit copies of the element's amount and fill
  always_comb begin
    for (int unsigned i = 0; i < LANE_W; i++) begin
      int unsigned width;
      logic [ELEM_IDX_W-1:0] elem;
      width = 8 << i_sew[i/8];
      elem  = bit_elem(i, i_sew[i/8]);
      for (int unsigned k = 0; k < AMOUNT_W; k++) begin
        amount_bit[k][i] = i_amount[elem][k];
      end
      fill[i] = i_arith && i_data[AMOUNT_W'(i|(width-1))];
    end
  end

  // log shifter, element edges fill with zero or sign
  always_comb begin
    left_stage[0]  = i_data;
    right_stage[0] = i_data;
    for (int unsigned k = 0; k < AMOUNT_W; k++) begin
      for (int unsigned i = 0; i < LANE_W; i++) begin
        int unsigned width;
        int unsigned pos;
        width = 8 << i_sew[i/8];
        pos   = i & (width - 1);
        if (!amount_bit[k][i]) begin
          left_stage[k+1][i]  = left_stage[k][i];
          right_stage[k+1][i] = right_stage[k][i];
        end else begin
          left_stage[k+1][i] = (pos >= (1 << k)) ? left_stage[k][(i-(1<<k))&(LANE_W-1)] : 1'b0;
          right_stage[k+1][i] = (pos + (1 << k) < width) ?
              right_stage[k][(i+(1<<k))&(LANE_W-1)] : fill[i];
        end
      end
    end
  end

  assign o_left  = left_stage[AMOUNT_W];
  assign o_right = right_stage[AMOUNT_W];

  // last bit shifted out and the bits below it, for rounding
  always_comb begin
    for (int unsigned i = 0; i < LANE_W; i++) begin
      logic [AMOUNT_W:0] distance;
      distance = (AMOUNT_W + 1)'(i & ((8 << i_sew[i/8]) - 1)) + 1'b1;
      guard_bits[i] = i_data[i] && (distance == {1'b0, i_amount[bit_elem(i, i_sew[i/8])]});
      sticky_bits[i] = i_data[i] && (distance < {1'b0, i_amount[bit_elem(i, i_sew[i/8])]});
    end
  end

  always_comb begin
    logic [BYTES-1:0] guard_byte;
    logic [BYTES-1:0] sticky_byte;
    for (int unsigned b = 0; b < BYTES; b++) begin
      guard_byte[b]  = |guard_bits[b*8+:8];
      sticky_byte[b] = |sticky_bits[b*8+:8];
    end
    o_guard  = '0;
    o_sticky = '0;
    for (int unsigned j = 0; j < MAX_ELEMS_LANE; j++) begin
      for (int unsigned b = 0; b < BYTES; b++) begin
        if ((b >> i_sew[j]) == j) begin
          o_guard[j]  = o_guard[j] | guard_byte[b];
          o_sticky[j] = o_sticky[j] | sticky_byte[b];
        end
      end
    end
  end

endmodule
