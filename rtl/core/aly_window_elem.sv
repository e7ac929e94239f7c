module aly_window_elem
  import aly_pkg::*;
(
    input  logic [       OPI_W-1:0] i_kidx,
    input  sew_e                    i_wsew,
    input  logic                    i_bits,
    input  logic [        VL_W-1:0] i_evl,
    input  logic [        VL_W-1:0] i_vstart,
    input  logic                    i_vm,
    input  logic [        VLEN-1:0] i_v0,
    output logic [MAX_ELEMS_EG-1:0] o_elem_en,
    output logic [MAX_ELEMS_EG-1:0] o_mask_bits
);

  localparam int unsigned POS_W = 15;
  localparam int unsigned CNT_W = 9;
  localparam int unsigned BITS_PER_EG = EG_W;

  logic [             2:0] count_log2;
  logic [       CNT_W-1:0] count;
  logic [       POS_W-1:0] elem_base;
  logic [       POS_W-1:0] bit_base;
  logic [       CNT_W-1:0] body_end;
  logic [       CNT_W-1:0] body_start;
  logic [       CNT_W-1:0] bits_end;
  logic [       CNT_W-1:0] bits_start;
  logic [MAX_ELEMS_EG-1:0] below_end;
  logic [MAX_ELEMS_EG-1:0] below_start;
  logic [MAX_ELEMS_EG-1:0] in_op;
  logic [MAX_ELEMS_EG-1:0] v0_bits;

  // elements from position base up to limit, clamped to the op
  function automatic logic [CNT_W-1:0] span(logic [VL_W-1:0] limit, logic [POS_W-1:0] base,
                                            logic [CNT_W-1:0] size);
    logic [POS_W-1:0] diff;
    if (POS_W'(limit) <= base) begin
      return '0;
    end
    diff = POS_W'(limit) - base;
    if (diff >= POS_W'(size)) begin
      return size;
    end
    return CNT_W'(diff);
  endfunction

  function automatic logic [MAX_ELEMS_EG-1:0] thermo(logic [CNT_W-1:0] n);
    return MAX_ELEMS_EG'(((MAX_ELEMS_EG + 1)'(1'b1) << n) - (MAX_ELEMS_EG + 1)'(1'b1));
  endfunction

  assign count_log2 = 3'd5 - {1'b0, i_wsew};
  assign count = CNT_W'(1'b1) << count_log2;
  assign elem_base = POS_W'(i_kidx) << count_log2;
  assign bit_base = POS_W'(i_kidx) << $clog2(BITS_PER_EG);

  // body range
  assign body_end = span(i_evl, elem_base, count);
  assign body_start = span(i_vstart, elem_base, count);
  assign below_end = thermo(body_end);
  assign below_start = thermo(body_start);
  assign in_op = thermo(count);

  // mask slice of the op's elements
  always_comb begin
    case (i_wsew)
      SEW8:    v0_bits = i_v0[{i_kidx[3:0], 5'd0}+:32];
      SEW16:   v0_bits = {16'd0, i_v0[{i_kidx[4:0], 4'd0}+:16]};
      SEW32:   v0_bits = {24'd0, i_v0[{i_kidx[5:0], 3'd0}+:8]};
      SEW64:   v0_bits = {28'd0, i_v0[{1'b0, i_kidx[5:0], 2'd0}+:4]};
      default: v0_bits = '0;
    endcase
  end

  // mask-logical ops carry a bit range instead
  assign bits_end   = span(i_evl, bit_base, CNT_W'(BITS_PER_EG));
  assign bits_start = span(i_vstart, bit_base, CNT_W'(BITS_PER_EG));

  always_comb begin
    if (i_bits) begin
      o_elem_en = '0;
      o_elem_en[CNT_W-1:0] = (bits_start > bits_end) ? bits_end : bits_start;
      o_elem_en[2*CNT_W-1:CNT_W] = bits_end;
      o_mask_bits = '0;
    end else begin
      o_elem_en   = below_end & ~below_start & (i_vm ? in_op : v0_bits);
      o_mask_bits = v0_bits & in_op;
    end
  end

endmodule
