module aly_fpu_cluster
  import aly_pkg::*;
  import aly_fpu_pkg::*;
  import aly_perm_pkg::fp_red_req_t;
  import aly_perm_pkg::fp_red_rsp_t;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_flush,
    input  logic                i_valid,
    // the op record also carries fields for the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  eg_op_t              i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [ EG_W-1:0] i_rd_data [VRF_RD_PORTS],
    output logic                o_div_busy,
    output logic                o_fma_busy,
    output vrf_wr_t             o_wr,

    // reduction adder for the permutation unit
    input  logic        i_red_valid,
    input  fp_red_req_t i_red_req,
    output logic        o_red_valid,
    output fp_red_rsp_t o_red_rsp
);

  localparam int unsigned PIPE = LAT_FMA - 2;

  function automatic logic is_fma(logic [7:0] func);
    return (func <= 8'(FPU_WNMSAC)) && !fpu_is_div(func);
  endfunction

  // elements are as wide as the widest operand
  function automatic logic is_wide(logic [7:0] func);
    return ((func >= 8'(FPU_WADD)) && (func <= 8'(FPU_WNMSAC))) ||
        ((func >= 8'(FPU_WCVT_XU_F)) && (func <= 8'(FPU_NCVT_ROD_F_F)));
  endfunction

  sew_e                        width;
  logic     [      LANE_W-1:0] scalar_bcast;
  logic     [             1:0] lane_en        [LANES];
  logic     [             1:0] lane_mask      [LANES];

  // operand stage
  logic                        op_valid_r;
  logic                        div_start_r;
  logic                        op_wr_r;
  fpu_op_e                     func_r;
  sew_e                        width_r;
  logic     [             2:0] frm_r;
  logic                        vm_r;
  logic     [      LANE_W-1:0] scalar_r;
  logic     [VRF_RD_PORTS-1:0] a_pick_r       [LANES];
  logic     [VRF_RD_PORTS-1:0] b_pick_r       [LANES];
  logic     [VRF_RD_PORTS-1:0] c_pick_r       [LANES];
  logic     [       LANES-1:0] b_scalar_r;
  logic     [             1:0] lane_en_r      [LANES];
  logic     [             1:0] lane_mask_r    [LANES];
  logic     [MAX_ELEMS_EG-1:0] elem_en_r;
  logic     [       TAG_W-1:0] tag_r;
  vrf_dst_t                    dst_r;
  logic                        last_r;

  logic     [        EG_W-1:0] opnd_a;
  logic     [        EG_W-1:0] opnd_b;
  logic     [        EG_W-1:0] opnd_c;
  logic     [        EG_W-1:0] result;
  logic     [             4:0] lane_fflags    [LANES];
  logic     [        EG_W-1:0] div_result;
  logic     [             4:0] div_fflags     [LANES];
  logic     [       LANES-1:0] div_busy;
  logic     [       LANES-1:0] div_done;
  logic     [             4:0] fflags_any;
  logic     [             4:0] div_fflags_any;

  // write record pipe, one entry per stage after the operand stage
  logic     [        PIPE-1:0] pipe_wr_r;
  logic     [        PIPE-1:0] pipe_valid_r;
  sew_e                        pipe_width_r   [ PIPE];
  logic     [MAX_ELEMS_EG-1:0] pipe_elem_en_r [ PIPE];
  logic     [       TAG_W-1:0] pipe_tag_r     [ PIPE];
  vrf_dst_t                    pipe_dst_r     [ PIPE];
  logic                        pipe_last_r    [ PIPE];

  // divide record
  logic                        div_pending_r;
  logic                        div_write_r;
  logic                        div_wr_r;
  sew_e                        div_width_r;
  logic     [MAX_ELEMS_EG-1:0] div_elem_en_r;
  logic     [       TAG_W-1:0] div_tag_r;
  vrf_dst_t                    div_dst_r;
  logic                        div_last_r;
  logic                        div_issue;
  logic                        pipe_issue;

  vrf_wr_t                     wr_nxt;
  vrf_wr_t                     wr_r;

  // issue stage: element width, scalar and per-lane enables
  always_comb begin
    width = (is_wide(i_op.func) && (i_op.sew != SEW64)) ? sew_e'(2'(i_op.sew) + 2'd1) : i_op.sew;
    scalar_bcast = (i_op.sew == SEW64) ? i_op.scalar : {2{i_op.scalar[31:0]}};
    for (int unsigned l = 0; l < LANES; l++) begin
      if (width == SEW64) begin
        lane_en[l]   = {1'b0, i_op.elem_en[l]};
        lane_mask[l] = {1'b0, i_op.mask_bits[l]};
      end else begin
        lane_en[l]   = i_op.elem_en[2*l+:2];
        lane_mask[l] = i_op.mask_bits[2*l+:2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      div_start_r <= 1'b0;
      op_wr_r <= 1'b0;
    end else begin
      op_valid_r <= i_valid && !fpu_is_div(i_op.func);
      div_start_r <= i_valid && fpu_is_div(i_op.func);
      op_wr_r <= i_valid && i_op.wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      func_r <= fpu_op_e'(i_op.func);
      width_r <= width;
      frm_r <= i_op.frm;
      vm_r <= i_op.vm;
      scalar_r <= scalar_bcast;
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned p = 0; p < VRF_RD_PORTS; p++) begin
          a_pick_r[l][p] <= i_op.opa.valid && (i_op.opa.port == 2'(p));
          b_pick_r[l][p] <= i_op.opb.valid && (i_op.opb.port == 2'(p));
          c_pick_r[l][p] <= i_op.opc.valid && (i_op.opc.port == 2'(p));
        end
        b_scalar_r[l] <= !(i_op.opb.valid && (i_op.opb.port < 2'(VRF_RD_PORTS)));
      end
      lane_en_r <= lane_en;
      lane_mask_r <= lane_mask;
      elem_en_r <= i_op.elem_en;
      tag_r <= i_op.tag;
      dst_r <= i_op.dst;
      last_r <= i_op.last;
    end
  end

  // operand pick by selects decoded at issue, one copy per lane, the scalar standing in for vs1
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      opnd_a[l*LANE_W+:LANE_W] = '0;
      opnd_b[l*LANE_W+:LANE_W] = scalar_r & {LANE_W{b_scalar_r[l]}};
      opnd_c[l*LANE_W+:LANE_W] = '0;
      for (int unsigned p = 0; p < VRF_RD_PORTS; p++) begin
        opnd_a[l*LANE_W+:LANE_W] |= i_rd_data[p][l*LANE_W+:LANE_W] & {LANE_W{a_pick_r[l][p]}};
        opnd_b[l*LANE_W+:LANE_W] |= i_rd_data[p][l*LANE_W+:LANE_W] & {LANE_W{b_pick_r[l][p]}};
        opnd_c[l*LANE_W+:LANE_W] |= i_rd_data[p][l*LANE_W+:LANE_W] & {LANE_W{c_pick_r[l][p]}};
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    aly_fpu u_fpu (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (op_valid_r),
        .i_div_start (div_start_r),
        .i_issue     (i_valid),
        .i_issue_func(fpu_op_e'(i_op.func)),
        .i_issue_sew (i_op.sew),
        .i_func      (func_r),
        .i_rm        (frm_r),
        .i_vm        (vm_r),
        .i_a         (opnd_a[l*LANE_W+:LANE_W]),
        .i_b         (opnd_b[l*LANE_W+:LANE_W]),
        .i_c         (opnd_c[l*LANE_W+:LANE_W]),
        .i_mask      (lane_mask_r[l]),
        .i_en        (lane_en_r[l]),
        .o_result    (result[l*LANE_W+:LANE_W]),
        .o_fflags    (lane_fflags[l]),
        .o_div_busy  (div_busy[l]),
        .o_div_done  (div_done[l]),
        .o_div_result(div_result[l*LANE_W+:LANE_W]),
        .o_div_fflags(div_fflags[l])
    );
  end

  always_comb begin
    fflags_any = '0;
    div_fflags_any = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      fflags_any |= lane_fflags[l];
      div_fflags_any |= div_fflags[l];
    end
  end

  // write record pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_wr_r <= '0;
      pipe_valid_r <= '0;
    end else begin
      pipe_wr_r <= {pipe_wr_r[PIPE-2:0], op_valid_r && op_wr_r};
      pipe_valid_r <= {pipe_valid_r[PIPE-2:0], op_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid_r) begin
      pipe_width_r[0] <= width_r;
      pipe_elem_en_r[0] <= elem_en_r;
      pipe_tag_r[0] <= tag_r;
      pipe_dst_r[0] <= dst_r;
      pipe_last_r[0] <= last_r;
    end
    for (int unsigned s = 1; s < PIPE; s++) begin
      if (pipe_valid_r[s-1]) begin
        pipe_width_r[s] <= pipe_width_r[s-1];
        pipe_elem_en_r[s] <= pipe_elem_en_r[s-1];
        pipe_tag_r[s] <= pipe_tag_r[s-1];
        pipe_dst_r[s] <= pipe_dst_r[s-1];
        pipe_last_r[s] <= pipe_last_r[s-1];
      end
    end
  end

  // divide record, held until its write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_pending_r <= 1'b0;
      div_write_r <= 1'b0;
      div_wr_r <= 1'b0;
    end else begin
      if (div_issue) begin
        div_pending_r <= 1'b1;
      end else if (div_write_r) begin
        div_pending_r <= 1'b0;
      end
      div_write_r <= div_done[0];
      if (div_start_r) begin
        div_wr_r <= op_wr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_start_r) begin
      div_width_r <= width_r;
      div_elem_en_r <= elem_en_r;
      div_tag_r <= tag_r;
      div_dst_r <= dst_r;
      div_last_r <= last_r;
    end
  end

  // write request, all zero when idle so port 0 can OR the fixed pipes
  always_comb begin
    wr_nxt = '0;
    if (pipe_wr_r[PIPE-1]) begin
      wr_nxt.valid = 1'b1;
      wr_nxt.tag = pipe_tag_r[PIPE-1];
      wr_nxt.dst = pipe_dst_r[PIPE-1];
      wr_nxt.sew = pipe_width_r[PIPE-1];
      wr_nxt.elem_en = pipe_elem_en_r[PIPE-1];
      wr_nxt.data = result;
      wr_nxt.last = pipe_last_r[PIPE-1];
      wr_nxt.fflags = fflags_any;
    end else if (div_write_r && div_wr_r) begin
      wr_nxt.valid = 1'b1;
      wr_nxt.tag = div_tag_r;
      wr_nxt.dst = div_dst_r;
      wr_nxt.sew = div_width_r;
      wr_nxt.elem_en = div_elem_en_r;
      wr_nxt.data = div_result;
      wr_nxt.last = div_last_r;
      wr_nxt.fflags = div_fflags_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= '0;
    end else begin
      wr_r <= wr_nxt;
    end
  end

  assign o_wr = wr_r;

  // reductions have their own pipeline and never take a write slot of port 0
  aly_fpu_red u_red (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_red_valid),
      .i_req  (i_red_req),
      .o_valid(o_red_valid),
      .o_rsp  (o_red_rsp)
  );

  // other ops are accepted while the divider runs; the window holds a divide back
  assign o_div_busy = div_pending_r;
  assign o_fma_busy = op_valid_r && is_fma(func_r);

  assign div_issue = i_valid && fpu_is_div(i_op.func);
  assign pipe_issue = i_valid && i_op.wr && !fpu_is_div(i_op.func);

  a_issue_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_op.unit == U_FPU));
  a_opnd_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (!i_op.opa.valid || (i_op.opa.port < 2'(VRF_RD_PORTS)))
                  && (!i_op.opb.valid || (i_op.opb.port < 2'(VRF_RD_PORTS)))
                  && (!i_op.opc.valid || (i_op.opc.port < 2'(VRF_RD_PORTS))));
  a_func_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_op.func <= 8'(FPU_REC7)));
  a_fp_sew :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (i_op.sew != SEW8) && ((i_op.sew != SEW16) || is_wide(
      i_op.func
  )));
  a_div_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_issue |-> !div_pending_r);
  a_div_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (div_done == {LANES{div_done[0]}}) && (div_busy == {LANES{div_busy[0]}}));
  a_div_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_busy[0] |-> div_pending_r);
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pipe_wr_r[PIPE-1] && div_write_r && div_wr_r));
  a_pipe_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_issue |-> ##LAT_FMA o_wr.valid);
  a_div_latency64 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_issue && i_op.wr && (i_op.sew == SEW64) |-> ##LAT_FDIV64 o_wr.valid);
  a_div_latency32 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_issue && i_op.wr && (i_op.sew == SEW32) |-> ##LAT_FDIV32 o_wr.valid);
  a_no_spurious_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pipe_wr_r[PIPE-1] && !(div_write_r && div_wr_r) |=> !o_wr.valid);
  a_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wr.valid |-> (o_wr == '0));

endmodule
