module aly_perm_mask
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

  localparam int unsigned COUNT_W = ELEM_IDX_W;
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_W) + 1;
  localparam int unsigned LANE_POS_W = $clog2(LANE_W);
  localparam int unsigned PREFIX_W = EG_COUNT_W;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [7:0]              func;
    sew_e                    sew;
    logic                    first;
    logic                    last;
    logic [OPI_W-1:0]        idx;
    vrf_dst_t                dst;
    logic [MAX_ELEMS_EG-1:0] elem_en;
  } ctrl_t;

  // operand stage
  logic  [   BIT_IDX_W-1:0]           body_end;
  logic  [        EG_W-1:0]           body;
  logic  [        EG_W-1:0]           active;
  logic  [        EG_W-1:0]           source_bits;
  logic                               seen_now;
  logic                               seen_r;
  logic  [        EG_W-1:0]           before_first;
  logic  [        EG_W-1:0]           through_first;
  logic  [        EG_W-1:0]           set_bits;
  logic  [    MASK_EGS-1:0][EG_W-1:0] mask_r;
  logic  [    MASK_EGS-1:0][EG_W-1:0] mask_now;
  logic  [MAX_ELEMS_EG-1:0]           iota_bits;
  logic  [            63:0]           value;
  ctrl_t                              ctrl;
  logic  [        EG_W-1:0]           data;

  // count stage
  logic                               s1_valid_r;
  ctrl_t                              s1_ctrl_r;
  logic  [        EG_W-1:0]           s1_data_r;
  logic  [            63:0]           s1_value_r;
  logic  [        EG_W-1:0]           s1_data;
  logic  [            63:0]           s1_value;
  logic  [     COUNT_W-1:0]           iota_base_r;

  // result stage
  logic                               s2_valid_r;
  ctrl_t                              s2_ctrl_r;
  logic  [        EG_W-1:0]           s2_data_r;
  logic  [            63:0]           s2_value_r;
  logic  [     COUNT_W-1:0]           pop_r;
  logic  [     COUNT_W-1:0]           pop_nxt;
  logic                               found_r;
  logic  [     COUNT_W-1:0]           where_r;
  logic                               found_nxt;
  logic  [     COUNT_W-1:0]           where_nxt;

  function automatic logic is_func(logic [7:0] func, perm_op_e op);
    return func == 8'(op);
  endfunction

  function automatic logic [EG_W-1:0] put_elem(logic [EG_W-1:0] word, sew_e sew,
                                               logic [EG_ELEM_W-1:0] k, logic [63:0] element);
    logic [EG_W-1:0] result;
    result = word;
    case (sew)
      SEW8: result[{k, 3'd0}+:8] = element[7:0];
      SEW16: result[{k[EG_ELEM_W-2:0], 4'd0}+:16] = element[15:0];
      SEW32: result[{k[EG_ELEM_W-3:0], 5'd0}+:32] = element[31:0];
      SEW64: result[{k[EG_ELEM_W-4:0], 6'd0}+:64] = element;
      default: ;
    endcase
    return result;
  endfunction

  // mask bits in the body of this op, vstart being zero
  always_comb begin
    logic [VL_W:0] rest;
    rest = {1'b0, i_op.vl} - ((VL_W + 1)'(i_op.idx) << $clog2(EG_W));
    if (rest > (VL_W + 1)'(EG_W)) begin
      body_end = BIT_IDX_W'(EG_W);
    end else begin
      body_end = BIT_IDX_W'(rest);
    end
    for (int unsigned x = 0; x < EG_W; x++) begin
      body[x] = BIT_IDX_W'(x) < body_end;
    end
  end

  assign active = i_op.vm ? '1 : i_opb;
  assign source_bits = i_opa & active & body;
  assign seen_now = !i_op.first && seen_r;

  // set-before-first family
  always_comb begin
    logic [EG_W-1:0] seen_through;
    seen_through = or_through(source_bits) | {EG_W{seen_now}};
    before_first = ~seen_through;
    through_first = ~((seen_through << 1) | EG_W'(seen_now));
    set_bits = source_bits & through_first;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      seen_r <= seen_now || (|source_bits);
    end
  end

  // viota reads its mask from the first two ops
  always_comb begin
    logic [VLEN-1:0] mask_bits;
    mask_now = mask_r;
    if (i_op.idx == OPI_W'(1'b0)) begin
      mask_now[0] = i_opa;
    end
    if (i_op.idx == OPI_W'(1'b1)) begin
      mask_now[1] = i_opa;
    end
    mask_bits = {mask_now[1], mask_now[0]};
    iota_bits = MAX_ELEMS_EG'(mask_bits >> (VL_W'(i_op.idx) << elems_log2(i_op.sew)));
    iota_bits = iota_bits & i_op.elem_en;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && is_func(i_op.func, PERM_IOTA) && (i_op.idx < OPI_W'(MASK_EGS))) begin
      mask_r[i_op.idx[0]] <= i_opa;
    end
  end

  // scalar moves
  always_comb begin
    value = eg_elem(i_opa, i_op.sew, '0);
    if (is_func(i_op.func, PERM_MV_X_S)) begin
      case (i_op.sew)
        SEW8: value = {{56{i_opa[7]}}, i_opa[7:0]};
        SEW16: value = {{48{i_opa[15]}}, i_opa[15:0]};
        SEW32: value = {{32{i_opa[31]}}, i_opa[31:0]};
        SEW64: value = i_opa[63:0];
        default: ;
      endcase
    end else if (is_func(i_op.func, PERM_FMV_F_S)) begin
      value = (i_op.sew == SEW32) ? {32'hFFFF_FFFF, i_opa[31:0]} : i_opa[63:0];
    end else if (is_func(i_op.func, PERM_MV_S_X) || is_func(i_op.func, PERM_FMV_S_F)) begin
      value = i_op.scalar;
    end else if (is_func(i_op.func, PERM_ID)) begin
      value = 64'(i_op.idx);
    end
  end

  // operand stage result
  always_comb begin
    ctrl = '{
        tag: i_op.tag,
        func: i_op.func,
        sew: i_op.sew,
        first: i_op.first,
        last: i_op.last,
        idx: i_op.idx,
        dst: i_op.dst,
        elem_en: i_op.elem_en
    };
    ctrl.dst.mode = WM_FULL;
    data = source_bits;
    case (i_op.func)
      8'(PERM_MSBF), 8'(PERM_MSIF), 8'(PERM_MSOF): begin
        if (is_func(i_op.func, PERM_MSBF)) begin
          data = before_first;
        end else if (is_func(i_op.func, PERM_MSIF)) begin
          data = through_first;
        end else begin
          data = set_bits;
        end
        data = (data & active) | (i_opc & ~active);
        ctrl.dst.eg = i_op.dst.eg + EG_IDX_W'(i_op.dst.midx);
        ctrl.dst.mode = WM_BITS;
        ctrl.dst.midx = '0;
        ctrl.elem_en = MAX_ELEMS_EG'({body_end, BIT_IDX_W'(0)});
      end
      8'(PERM_IOTA): data = EG_W'(iota_bits);
      // element 0 is written whenever vstart < vl, which holds for every issued op
      8'(PERM_MV_S_X), 8'(PERM_FMV_S_F): ctrl.elem_en = MAX_ELEMS_EG'(1'b1);
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_ctrl_r  <= ctrl;
      s1_data_r  <= data;
      s1_value_r <= value;
    end
  end

  // count stage: lane population counts, lane first set bits, viota prefix counts
  always_comb begin
    s1_data  = s1_data_r;
    s1_value = s1_value_r;
    case (s1_ctrl_r.func)
      8'(PERM_CPOP): begin
        s1_data = '0;
        for (int unsigned l = 0; l < LANES; l++) begin
          s1_data[l*LANE_COUNT_W+:LANE_COUNT_W] = lane_popcount(s1_data_r[l*LANE_W+:LANE_W]);
        end
      end
      8'(PERM_FIRST): begin
        s1_data = '0;
        for (int unsigned l = 0; l < LANES; l++) begin
          s1_data[l*(LANE_POS_W+1)+:LANE_POS_W+1] = {
            |s1_data_r[l*LANE_W+:LANE_W], lane_first(s1_data_r[l*LANE_W+:LANE_W])
          };
        end
      end
      8'(PERM_IOTA): begin
        logic [MAX_ELEMS_EG-1:0][PREFIX_W-1:0] through;
        through = count_through(s1_data_r[MAX_ELEMS_EG-1:0]);
        s1_data = '0;
        for (int unsigned k = 0; k < MAX_ELEMS_EG; k++) begin
          s1_data[k*PREFIX_W+:PREFIX_W] = through[k] - PREFIX_W'(s1_data_r[k]);
        end
        s1_value = 64'(s1_ctrl_r.first ? '0 : iota_base_r);
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && is_func(s1_ctrl_r.func, PERM_IOTA)) begin
      logic [MAX_ELEMS_EG-1:0][PREFIX_W-1:0] through;
      through = count_through(s1_data_r[MAX_ELEMS_EG-1:0]);
      iota_base_r <= COUNT_W'(s1_value) + COUNT_W'(through[MAX_ELEMS_EG-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_ctrl_r  <= s1_ctrl_r;
      s2_data_r  <= s1_data;
      s2_value_r <= s1_value;
    end
  end

  // result stage: running counts across the ops
  always_comb begin
    logic [COUNT_W-1:0] sum;
    logic               op_found;
    logic [COUNT_W-1:0] op_where;
    sum = '0;
    op_found = 1'b0;
    op_where = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      logic [LANE_POS_W:0] lane;
      sum  = sum + COUNT_W'(s2_data_r[l*LANE_COUNT_W+:LANE_COUNT_W]);
      lane = s2_data_r[l*(LANE_POS_W+1)+:LANE_POS_W+1];
      if (!op_found && lane[LANE_POS_W]) begin
        op_found = 1'b1;
        op_where = COUNT_W'(l * LANE_W) + COUNT_W'(lane[LANE_POS_W-1:0]);
      end
    end
    pop_nxt   = (s2_ctrl_r.first ? '0 : pop_r) + sum;
    found_nxt = !s2_ctrl_r.first && found_r;
    where_nxt = where_r;
    if (!found_nxt && op_found) begin
      found_nxt = 1'b1;
      where_nxt = (COUNT_W'(s2_ctrl_r.idx) << $clog2(EG_W)) + op_where;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      pop_r   <= pop_nxt;
      found_r <= found_nxt;
      where_r <= where_nxt;
    end
  end

  always_comb begin
    logic               writes;
    logic [COUNT_W-1:0] count;
    count = '0;
    o_out = '0;
    o_out.done = s2_ctrl_r.last;
    o_out.tag = s2_ctrl_r.tag;
    o_out.dst = s2_ctrl_r.dst;
    o_out.sew = s2_ctrl_r.sew;
    o_out.elem_en = s2_ctrl_r.elem_en;
    o_out.data = s2_data_r;
    writes = 1'b0;
    case (s2_ctrl_r.func)
      8'(PERM_CPOP): begin
        o_out.scalar_valid = 1'b1;
        o_out.scalar = 64'(pop_nxt);
      end
      8'(PERM_FIRST): begin
        o_out.scalar_valid = 1'b1;
        o_out.scalar = found_nxt ? 64'(where_nxt) : '1;
      end
      8'(PERM_MV_X_S), 8'(PERM_FMV_F_S): begin
        o_out.scalar_valid = 1'b1;
        o_out.scalar = s2_value_r;
      end
      8'(PERM_MSBF), 8'(PERM_MSIF), 8'(PERM_MSOF): writes = 1'b1;
      8'(PERM_IOTA): begin
        writes = 1'b1;
        for (int unsigned k = 0; k < MAX_ELEMS_EG; k++) begin
          count = COUNT_W'(s2_value_r) + COUNT_W'(s2_data_r[k*PREFIX_W+:PREFIX_W]);
          if (k < (MAX_ELEMS_EG >> s2_ctrl_r.sew)) begin
            o_out.data = put_elem(o_out.data, s2_ctrl_r.sew, EG_ELEM_W'(k), 64'(count));
          end
        end
      end
      8'(PERM_ID): begin
        writes = 1'b1;
        for (int unsigned k = 0; k < MAX_ELEMS_EG; k++) begin
          count = (COUNT_W'(s2_value_r) << elems_log2(s2_ctrl_r.sew)) + COUNT_W'(k);
          if (k < (MAX_ELEMS_EG >> s2_ctrl_r.sew)) begin
            o_out.data = put_elem(o_out.data, s2_ctrl_r.sew, EG_ELEM_W'(k), 64'(count));
          end
        end
      end
      8'(PERM_MV_S_X), 8'(PERM_FMV_S_F): begin
        writes = 1'b1;
        o_out.data = EG_W'(s2_value_r);
      end
      default: ;
    endcase
    o_out.wr = writes;
  end

  assign o_push = s2_valid_r && (o_out.wr || o_out.done);

  // assertions
  a_mask_ops_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && (is_func(
      i_op.func, PERM_CPOP
  ) || is_func(
      i_op.func, PERM_FIRST
  )) |-> i_op.idx < OPI_W'(MASK_EGS));
  a_single_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && (is_func(
      i_op.func, PERM_MV_X_S
  ) || is_func(
      i_op.func, PERM_MV_S_X
  )) |-> i_op.first && i_op.last);

endmodule
