module aly_alu_cluster
  import aly_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    // the op record also carries fields for the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  eg_op_t             i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [EG_W-1:0] i_rd_data[VRF_RD_PORTS],
    output vrf_wr_t            o_wr
);

  alu_op_e                       func;
  logic                          widen_a;
  logic                          wide;
  sew_e                          width;
  logic     [               1:0] a_spread;
  logic     [        LANE_W-1:0] scalar_bcast;
  logic     [MAX_ELEMS_LANE-1:0] lane_en      [LANES];
  logic     [MAX_ELEMS_LANE-1:0] lane_mask    [LANES];
  logic     [  VRF_RD_PORTS-1:0] a_pick;
  logic     [  VRF_RD_PORTS-1:0] b_pick;

  logic                          op_valid_r;
  logic                          op_wr_r;
  alu_op_e                       func_r       [LANES];
  sew_e                          width_r      [LANES];
  vxrm_e                         vxrm_r       [LANES];
  logic                          vm_r         [LANES];
  logic     [               1:0] a_spread_r   [LANES];
  logic                          b_narrow_r   [LANES];
  logic     [        LANE_W-1:0] scalar_r;
  logic     [  VRF_RD_PORTS-1:0] a_pick_r     [LANES];
  logic     [  VRF_RD_PORTS-1:0] b_pick_r     [LANES];
  logic     [         LANES-1:0] b_scalar_r;
  logic     [MAX_ELEMS_LANE-1:0] lane_en_r    [LANES];
  logic     [MAX_ELEMS_LANE-1:0] lane_mask_r  [LANES];
  logic     [  MAX_ELEMS_EG-1:0] elem_en_r;
  logic     [         TAG_W-1:0] tag_r;
  vrf_dst_t                      dst_r;
  logic                          last_r;

  logic     [          EG_W-1:0] opnd_a;
  logic     [          EG_W-1:0] opnd_b;
  logic     [          EG_W-1:0] result;
  logic     [         LANES-1:0] lane_vxsat;
  vrf_wr_t                       wr_nxt;
  vrf_wr_t                       wr_r;

  // op width, spreads, scalar and lane enables
  always_comb begin
    func = alu_op_e'(i_op.func);
    widen_a = func inside {ALU_WADDU, ALU_WADD, ALU_WSUBU, ALU_WSUB};
    wide = widen_a || (func inside {ALU_WADDU_W, ALU_WADD_W, ALU_WSUBU_W, ALU_WSUB_W,
                                    ALU_NSRL, ALU_NSRA, ALU_NCLIPU, ALU_NCLIP});
    if (widen_a) begin
      a_spread = 2'd1;
    end else if (func inside {ALU_ZEXT, ALU_SEXT}) begin
      a_spread = i_op.ext_log2;
    end else begin
      a_spread = 2'd0;
    end
    width = (wide && (i_op.sew != SEW64)) ? sew_e'(2'(i_op.sew) + 2'd1) : i_op.sew;

    for (int unsigned p = 0; p < VRF_RD_PORTS; p++) begin
      a_pick[p] = i_op.opa.valid && (i_op.opa.port == 2'(p));
      b_pick[p] = i_op.opb.valid && (i_op.opb.port == 2'(p));
    end

    unique case (i_op.sew)
      SEW8:  scalar_bcast = {8{i_op.scalar[7:0]}};
      SEW16: scalar_bcast = {4{i_op.scalar[15:0]}};
      SEW32: scalar_bcast = {2{i_op.scalar[31:0]}};
      SEW64: scalar_bcast = i_op.scalar;
    endcase

    for (int unsigned l = 0; l < LANES; l++) begin
      lane_en[l]   = '0;
      lane_mask[l] = '0;
      for (int unsigned s = 0; s < 4; s++) begin
        if (width == sew_e'(s)) begin
          for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
            lane_en[l][j]   = i_op.elem_en[l*(MAX_ELEMS_LANE>>s)+j];
            lane_mask[l][j] = i_op.mask_bits[l*(MAX_ELEMS_LANE>>s)+j];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_wr_r <= 1'b0;
    end else begin
      op_valid_r <= i_valid;
      op_wr_r <= i_valid && i_op.wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      scalar_r <= scalar_bcast;
      for (int unsigned l = 0; l < LANES; l++) begin
        func_r[l]     <= func;
        width_r[l]    <= width;
        vxrm_r[l]     <= vxrm_e'(i_op.vxrm);
        vm_r[l]       <= i_op.vm;
        a_spread_r[l] <= a_spread;
        b_narrow_r[l] <= wide;
        a_pick_r[l]   <= a_pick;
        b_pick_r[l]   <= b_pick;
        b_scalar_r[l] <= !(|b_pick);
      end
      lane_en_r <= lane_en;
      lane_mask_r <= lane_mask;
      elem_en_r <= i_op.elem_en;
      tag_r <= i_op.tag;
      dst_r <= i_op.dst;
      last_r <= i_op.last;
    end
  end

  // operand pick, the scalar stands in for vs1
  // the port selects are decoded at issue, and they and the op fields are copied per lane to keep
  // their load small
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      opnd_a[l*LANE_W+:LANE_W] = '0;
      opnd_b[l*LANE_W+:LANE_W] = scalar_r & {LANE_W{b_scalar_r[l]}};
      for (int unsigned p = 0; p < VRF_RD_PORTS; p++) begin
        opnd_a[l*LANE_W+:LANE_W] |= i_rd_data[p][l*LANE_W+:LANE_W] & {LANE_W{a_pick_r[l][p]}};
        opnd_b[l*LANE_W+:LANE_W] |= i_rd_data[p][l*LANE_W+:LANE_W] & {LANE_W{b_pick_r[l][p]}};
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    aly_alu u_alu (
        .i_func     (func_r[l]),
        .i_sew      (width_r[l]),
        .i_vxrm     (vxrm_r[l]),
        .i_vm       (vm_r[l]),
        .i_a_spread (a_spread_r[l]),
        .i_b_narrow (b_narrow_r[l]),
        .i_a        (opnd_a[l*LANE_W+:LANE_W]),
        .i_b        (opnd_b[l*LANE_W+:LANE_W]),
        .i_elem_en  (lane_en_r[l]),
        .i_mask_bits(lane_mask_r[l]),
        .o_result   (result[l*LANE_W+:LANE_W]),
        .o_vxsat    (lane_vxsat[l])
    );
  end

  // write request, all zero when idle so port 0 can OR the fixed pipes
  always_comb begin
    wr_nxt = '0;
    if (op_wr_r) begin
      wr_nxt.valid = 1'b1;
      wr_nxt.tag = tag_r;
      wr_nxt.dst = dst_r;
      wr_nxt.sew = width_r[0];
      wr_nxt.elem_en = elem_en_r;
      wr_nxt.data = result;
      wr_nxt.last = last_r;
      wr_nxt.vxsat = |lane_vxsat;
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

  a_issue_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_op.unit == U_ALU));
  a_opnd_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (!i_op.opa.valid || (i_op.opa.port < 2'(VRF_RD_PORTS)))
                  && (!i_op.opb.valid || (i_op.opb.port < 2'(VRF_RD_PORTS))));
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && i_op.wr) |-> ##LAT_ALU o_wr.valid);
  a_no_spurious_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr.valid |-> $past(op_valid_r));
  a_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wr.valid |-> (o_wr == '0));

endmodule
