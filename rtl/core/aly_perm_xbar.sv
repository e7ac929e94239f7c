module aly_perm_xbar
  import aly_pkg::*;
  import aly_perm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic                 i_valid,
    // each engine reads only the op fields of its own instructions
    /* verilator lint_off UNUSEDSIGNAL */
    input  eg_op_t               i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [EG_W-1:0] i_opa,
    input  logic      [EG_W-1:0] i_opb,
    input  logic      [EG_W-1:0] i_opc,
    output logic                 o_push,
    output perm_out_t            o_out
);

  // source group
  logic      [     SRC_EGS-1:0][               EG_W-1:0]      src_r;

  // address stage
  logic                                                       collect;
  logic                                                       emit;
  logic                                                       single;
  logic      [    SRC_EG_W-1:0]                               emit_eg;
  logic      [      ELEM_W-1:0]                               elem_base;
  logic      [  ELEM_IDX_W-1:0]                               vlmax;
  logic      [    ELEM_IDX_W:0]                               beyond_vlmax;
  logic      [  ELEM_IDX_W-1:0]                               position_mask;
  logic      [  ELEM_IDX_W-1:0]                               offset;
  logic                                                       offset_big;
  logic      [MAX_ELEMS_EG-1:0][             ELEM_W-1:0]      elem_src;
  logic      [MAX_ELEMS_EG-1:0]                               elem_zero;
  logic      [MAX_ELEMS_EG-1:0]                               elem_scalar;
  logic      [MAX_ELEMS_EG-1:0]                               elem_skip;
  logic      [    EG_BYTES-1:0][         SRC_ADDR_W-1:0]      byte_addr;
  logic      [    EG_BYTES-1:0]                               byte_zero;
  logic      [    EG_BYTES-1:0]                               byte_scalar;

  // partial select stage
  logic                                                       s1_valid_r;
  logic      [    EG_BYTES-1:0][         SRC_ADDR_W-1:0]      s1_addr_r;
  logic      [    EG_BYTES-1:0]                               s1_zero_r;
  logic      [    EG_BYTES-1:0]                               s1_scalar_r;
  perm_out_t                                                  s1_out_r;
  logic      [            63:0]                               s1_value_r;
  logic      [ XBAR_GROUPS-1:0][           EG_BYTES-1:0][7:0] candidate;

  // final select stage
  logic                                                       s2_valid_r;
  logic      [ XBAR_GROUPS-1:0][           EG_BYTES-1:0][7:0] s2_cand_r;
  logic      [    EG_BYTES-1:0][$clog2(XBAR_GROUPS)-1:0]      s2_group_r;
  logic      [    EG_BYTES-1:0]                               s2_zero_r;
  logic      [    EG_BYTES-1:0]                               s2_scalar_r;
  perm_out_t                                                  s2_out_r;
  logic      [            63:0]                               s2_value_r;

  // An op that carries vs2 and a destination both stores and emits EG idx. Only the slides
  // up can run so, because their destination EG j needs no source EG above j.
  assign collect = i_valid && i_op.opa.valid;
  assign emit = i_valid && i_op.wr;
  assign single = i_op.opa.valid && i_op.wr;

  // collect pass
  always_ff @(posedge i_clk) begin
    if (collect) begin
      src_r[i_op.idx[SRC_EG_W-1:0]] <= i_opa;
    end
  end

  // emit pass: source element of every destination element
  assign emit_eg = single ? SRC_EG_W'(i_op.idx) : SRC_EG_W'(i_op.idx - OPI_W'(lmul_egs(i_op.lmul)));
  assign elem_base = ELEM_W'(emit_eg) << elems_log2(i_op.sew);
  assign vlmax = ELEM_IDX_W'(1'b1) << vlmax_log2(i_op.sew, i_op.lmul);
  // VLMAX is a power of two, so an element at or past it has a bit set under this mask
  assign beyond_vlmax = ~((ELEM_IDX_W + 1)'(vlmax) - (ELEM_IDX_W + 1)'(1'b1));
  assign offset = i_op.scalar[ELEM_IDX_W-1:0];
  assign offset_big = |i_op.scalar[63:ELEM_IDX_W];

  // The EG's first element has its low bits clear, so an element's number is formed without
  // a carry and each element has a single add, with the offset. Elements past the EG's
  // element count are never read.
  assign position_mask = ELEM_IDX_W'((MAX_ELEMS_EG >> i_op.sew) - 1);

  always_comb begin
    for (int unsigned k = 0; k < MAX_ELEMS_EG; k++) begin
      logic [ELEM_IDX_W-1:0] elem;
      logic [  ELEM_IDX_W:0] up;
      logic [  ELEM_IDX_W:0] down;
      logic [          63:0] index;

      elem = ELEM_IDX_W'(elem_base) | (ELEM_IDX_W'(k) & position_mask);
      // a slide up leaves an element below the offset, whose source is negative
      up = (ELEM_IDX_W + 1)'(elem) - (ELEM_IDX_W + 1)'(offset);
      down = (ELEM_IDX_W + 1)'(elem) + (ELEM_IDX_W + 1)'(offset);
      elem_src[k] = '0;
      elem_zero[k] = 1'b0;
      elem_scalar[k] = 1'b0;
      elem_skip[k] = 1'b0;

      // index operand of the gathers
      case (i_op.func)
        8'(PERM_RGATHER_VV): index = eg_elem(i_opb, i_op.sew, EG_ELEM_W'(k));
        8'(PERM_RGATHEREI16): begin
          case (i_op.sew)
            SEW8: index = (k < 16) ? 64'(i_opb[k*16+:16]) : 64'(i_opc[(k%16)*16+:16]);
            SEW16: index = 64'(i_opb[(k%16)*16+:16]);
            SEW32: index = 64'(i_opb[(k/2%4)*64+(k%2)*16+:16]);
            default: index = 64'(i_opb[(k%4)*64+:16]);
          endcase
        end
        default: index = i_op.scalar;
      endcase

      case (i_op.func)
        8'(PERM_SLIDEUP): begin
          elem_skip[k] = offset_big || up[ELEM_IDX_W];
          elem_src[k]  = ELEM_W'(up);
        end
        8'(PERM_SLIDEDOWN): begin
          elem_zero[k] = offset_big || ((down & beyond_vlmax) != '0);
          elem_src[k]  = ELEM_W'(down);
        end
        8'(PERM_SLIDE1UP), 8'(PERM_FSLIDE1UP): begin
          elem_scalar[k] = elem == '0;
          elem_src[k] = ELEM_W'(elem - ELEM_IDX_W'(1'b1));
        end
        8'(PERM_SLIDE1DOWN), 8'(PERM_FSLIDE1DOWN): begin
          elem_scalar[k] = elem == i_op.vl - VL_W'(1'b1);
          elem_src[k] = ELEM_W'(elem + ELEM_IDX_W'(1'b1));
        end
        default: begin
          elem_zero[k] = (|index[63:ELEM_IDX_W]) ||
              ((index[ELEM_IDX_W-1:0] & beyond_vlmax[ELEM_IDX_W-1:0]) != '0);
          elem_src[k]  = index[ELEM_W-1:0];
        end
      endcase
    end
  end

  // element sources spread to bytes
  always_comb begin
    for (int unsigned o = 0; o < EG_BYTES; o++) begin
      logic [EG_ELEM_W-1:0] k;
      logic [          2:0] b;
      k = EG_ELEM_W'(o >> i_op.sew);
      b = 3'(o) & ((3'd1 << i_op.sew) - 3'd1);
      byte_addr[o] = (elem_src[k] << i_op.sew) | SRC_ADDR_W'(b);
      byte_zero[o] = elem_zero[k];
      byte_scalar[o] = elem_scalar[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= emit;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      s1_addr_r <= byte_addr;
      s1_zero_r <= byte_zero;
      s1_scalar_r <= byte_scalar;
      s1_value_r <= i_op.scalar;
      s1_out_r <= '0;
      s1_out_r.wr <= 1'b1;
      s1_out_r.done <= i_op.last;
      s1_out_r.tag <= i_op.tag;
      s1_out_r.dst <= '{eg: i_op.dst.eg, mode: WM_FULL, half: 1'b0, midx: '0, eg_done: 1'b1};
      s1_out_r.sew <= i_op.sew;
      s1_out_r.elem_en <= i_op.elem_en & ~elem_skip;
    end
  end

  // first level: one byte out of each quarter of the group
  always_comb begin
    for (int unsigned g = 0; g < XBAR_GROUPS; g++) begin
      for (int unsigned o = 0; o < EG_BYTES; o++) begin
        logic [GROUP_ADDR_W-1:0] local_addr;
        logic [    SRC_EG_W-1:0] eg;
        local_addr = s1_addr_r[o][GROUP_ADDR_W-1:0];
        eg = SRC_EG_W'(g * (SRC_EGS / XBAR_GROUPS)) + SRC_EG_W'(local_addr >> $clog2(EG_BYTES));
        candidate[g][o] = src_r[eg][local_addr[$clog2(EG_BYTES)-1:0]*8+:8];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_cand_r <= candidate;
      for (int unsigned o = 0; o < EG_BYTES; o++) begin
        s2_group_r[o] <= s1_addr_r[o][SRC_ADDR_W-1:GROUP_ADDR_W];
      end
      s2_zero_r <= s1_zero_r;
      s2_scalar_r <= s1_scalar_r;
      s2_value_r <= s1_value_r;
      s2_out_r <= s1_out_r;
    end
  end

  // second level, zero fill and scalar insertion
  always_comb begin
    o_out = s2_out_r;
    for (int unsigned o = 0; o < EG_BYTES; o++) begin
      logic [2:0] b;
      b = 3'(o) & ((3'd1 << s2_out_r.sew) - 3'd1);
      if (s2_zero_r[o]) begin
        o_out.data[o*8+:8] = 8'd0;
      end else if (s2_scalar_r[o]) begin
        o_out.data[o*8+:8] = s2_value_r[{b, 3'd0}+:8];
      end else begin
        o_out.data[o*8+:8] = s2_cand_r[s2_group_r[o]][o];
      end
    end
  end

  assign o_push = s2_valid_r;

  // assertions
  a_collect_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) collect |-> i_op.idx < OPI_W'(lmul_egs(
      i_op.lmul
  )));
  a_emit_after_collect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit && !single |-> i_op.idx >= OPI_W'(lmul_egs(
      i_op.lmul
  )));
  a_emit_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit && !single |-> i_op.idx < OPI_W'(2 * lmul_egs(
      i_op.lmul
  )));
  a_single_pass_slides_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && single |->
      (i_op.func == 8'(PERM_SLIDEUP)) || (i_op.func == 8'(PERM_SLIDE1UP)) ||
      (i_op.func == 8'(PERM_FSLIDE1UP)));

endmodule
