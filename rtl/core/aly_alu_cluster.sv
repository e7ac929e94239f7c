module aly_alu_cluster
  import aly_pkg::*;
  import aly_alu_pkg::*;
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

  // issue: decode
  alu_op_e                        func;
  alu_ctrl_t                      ctrl;
  logic                           widen_a;
  logic                           wide;
  sew_e                           width;
  logic      [               1:0] a_spread;
  logic      [        LANE_W-1:0] scalar_bcast;
  logic      [  VRF_RD_PORTS-1:0] a_pick;
  logic      [  VRF_RD_PORTS-1:0] b_pick;

  // operand read
  logic                           rd_valid_r;
  logic                           rd_wr_r;
  alu_ctrl_t                      rd_ctrl_r;
  sew_e                           rd_width_r     [LANES];
  logic                           rd_sign_r      [LANES];
  logic      [               1:0] rd_a_spread_r  [LANES];
  logic                           rd_b_narrow_r  [LANES];
  logic      [  VRF_RD_PORTS-1:0] rd_a_pick_r    [LANES];
  logic      [  VRF_RD_PORTS-1:0] rd_b_pick_r    [LANES];
  logic      [         LANES-1:0] rd_b_scalar_r;
  logic      [        LANE_W-1:0] rd_scalar_r;
  vxrm_e                          rd_vxrm_r;
  logic                           rd_vm_r;
  logic      [  MAX_ELEMS_EG-1:0] rd_elem_en_r;
  logic      [  MAX_ELEMS_EG-1:0] rd_mask_bits_r;
  logic      [MAX_ELEMS_LANE-1:0] lane_en        [LANES];
  logic      [MAX_ELEMS_LANE-1:0] lane_mask      [LANES];
  logic      [         TAG_W-1:0] rd_tag_r;
  vrf_dst_t                       rd_dst_r;
  logic                           rd_last_r;
  logic      [          EG_W-1:0] opnd_a;
  logic      [          EG_W-1:0] opnd_b;
  logic      [        LANE_W-1:0] wide_a         [LANES];
  logic      [        LANE_W-1:0] wide_b         [LANES];
  logic      [        LANE_W-1:0] adder_x        [LANES];
  logic      [        LANE_W-1:0] adder_y        [LANES];

  // execute
  logic                           ex_valid_r;
  logic                           ex_wr_r;
  alu_ctrl_t                      ex_ctrl_r      [LANES];
  sew_e                           ex_width_r     [LANES] [2*MAX_ELEMS_LANE];
  vxrm_e                          ex_vxrm_r      [LANES];
  logic                           ex_vm_r        [LANES];
  logic      [        LANE_W-1:0] ex_a_r         [LANES];
  logic      [        LANE_W-1:0] ex_b_r         [LANES];
  logic      [        LANE_W-1:0] ex_x_r         [LANES];
  logic      [        LANE_W-1:0] ex_y_r         [LANES];
  logic      [MAX_ELEMS_LANE-1:0] ex_lane_en_r   [LANES];
  logic      [MAX_ELEMS_LANE-1:0] ex_lane_mask_r [LANES];
  logic      [  MAX_ELEMS_EG-1:0] ex_elem_en_r;
  logic      [         TAG_W-1:0] ex_tag_r;
  vrf_dst_t                       ex_dst_r;
  logic                           ex_last_r;
  logic      [          EG_W-1:0] result;
  logic      [         LANES-1:0] lane_vxsat;
  vrf_wr_t                        wr_nxt;
  vrf_wr_t                        wr_r;

  // op width, spreads and scalar
  always_comb begin
    func = alu_op_e'(i_op.func);
    ctrl = alu_decode(func, i_op.vm);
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
  end

  // the port selects and the width are copied per lane to keep their load small
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      rd_wr_r <= 1'b0;
    end else begin
      rd_valid_r <= i_valid;
      rd_wr_r <= i_valid && i_op.wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      rd_ctrl_r <= ctrl;
      rd_scalar_r <= scalar_bcast;
      rd_vxrm_r <= vxrm_e'(i_op.vxrm);
      rd_vm_r <= i_op.vm;
      for (int unsigned l = 0; l < LANES; l++) begin
        rd_width_r[l]    <= width;
        rd_sign_r[l]     <= ctrl.sign;
        rd_a_spread_r[l] <= a_spread;
        rd_b_narrow_r[l] <= wide;
        rd_a_pick_r[l]   <= a_pick;
        rd_b_pick_r[l]   <= b_pick;
        rd_b_scalar_r[l] <= !(|b_pick);
      end
      rd_elem_en_r <= i_op.elem_en;
      rd_mask_bits_r <= i_op.mask_bits;
      rd_tag_r <= i_op.tag;
      rd_dst_r <= i_op.dst;
      rd_last_r <= i_op.last;
    end
  end

  // operand pick, the scalar stands in for vs1
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      opnd_a[l*LANE_W+:LANE_W] = '0;
      opnd_b[l*LANE_W+:LANE_W] = rd_scalar_r & {LANE_W{rd_b_scalar_r[l]}};
      for (int unsigned p = 0; p < VRF_RD_PORTS; p++) begin
        opnd_a[l*LANE_W+:LANE_W] |= i_rd_data[p][l*LANE_W+:LANE_W] & {LANE_W{rd_a_pick_r[l][p]}};
        opnd_b[l*LANE_W+:LANE_W] |= i_rd_data[p][l*LANE_W+:LANE_W] & {LANE_W{rd_b_pick_r[l][p]}};
      end
    end
  end

  // element enables and mask bits of each lane at the element width
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_en[l]   = '0;
      lane_mask[l] = '0;
      for (int unsigned s = 0; s < NUM_SEWS; s++) begin
        if (rd_width_r[l] == sew_e'(s)) begin
          for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
            lane_en[l][j]   = rd_elem_en_r[l*(MAX_ELEMS_LANE>>s)+j];
            lane_mask[l][j] = rd_mask_bits_r[l*(MAX_ELEMS_LANE>>s)+j];
          end
        end
      end
    end
  end

  // operands widened, and the adder's operands swapped and inverted, ahead of the execute cycle
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      logic [LANE_W-1:0] flip_mask;
      wide_a[l] = alu_extend(opnd_a[l*LANE_W+:LANE_W], rd_width_r[l], rd_a_spread_r[l],
                             rd_sign_r[l]);
      wide_b[l] = alu_extend(opnd_b[l*LANE_W+:LANE_W], rd_width_r[l], {1'b0, rd_b_narrow_r[l]},
                             rd_sign_r[l]);
      for (int unsigned i = 0; i < LANE_W; i++) begin
        flip_mask[i] = rd_ctrl_r.flip &&
            ((i & ((8 << rd_width_r[l]) - 1)) == ((8 << rd_width_r[l]) - 1));
      end
      adder_x[l] = (rd_ctrl_r.swap ? wide_b[l] : wide_a[l]) ^ flip_mask;
      adder_y[l] = (rd_ctrl_r.swap ? wide_a[l] : wide_b[l]) ^ flip_mask ^
          {LANE_W{rd_ctrl_r.invert_y}};
    end
  end

  // controls copied per lane, and the width per byte and per element slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_valid_r <= 1'b0;
      ex_wr_r <= 1'b0;
    end else begin
      ex_valid_r <= rd_valid_r;
      ex_wr_r <= rd_wr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        ex_a_r[l] <= wide_a[l];
        ex_b_r[l] <= wide_b[l];
        ex_x_r[l] <= adder_x[l];
        ex_y_r[l] <= adder_y[l];
        ex_ctrl_r[l] <= rd_ctrl_r;
        for (int unsigned c = 0; c < 2 * MAX_ELEMS_LANE; c++) begin
          ex_width_r[l][c] <= rd_width_r[l];
        end
        ex_vxrm_r[l] <= rd_vxrm_r;
        ex_vm_r[l] <= rd_vm_r;
      end
      ex_lane_en_r <= lane_en;
      ex_lane_mask_r <= lane_mask;
      ex_elem_en_r <= rd_elem_en_r;
      ex_tag_r <= rd_tag_r;
      ex_dst_r <= rd_dst_r;
      ex_last_r <= rd_last_r;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    aly_alu u_alu (
        .i_ctrl     (ex_ctrl_r[l]),
        .i_sew      (ex_width_r[l]),
        .i_vxrm     (ex_vxrm_r[l]),
        .i_vm       (ex_vm_r[l]),
        .i_a        (ex_a_r[l]),
        .i_b        (ex_b_r[l]),
        .i_x        (ex_x_r[l]),
        .i_y        (ex_y_r[l]),
        .i_elem_en  (ex_lane_en_r[l]),
        .i_mask_bits(ex_lane_mask_r[l]),
        .o_result   (result[l*LANE_W+:LANE_W]),
        .o_vxsat    (lane_vxsat[l])
    );
  end

  // write request, all zero when idle so port 0 can OR the fixed pipes
  always_comb begin
    wr_nxt = '0;
    if (ex_wr_r) begin
      wr_nxt.valid = 1'b1;
      wr_nxt.tag = ex_tag_r;
      wr_nxt.dst = ex_dst_r;
      wr_nxt.sew = ex_width_r[0][0];
      wr_nxt.elem_en = ex_elem_en_r;
      wr_nxt.data = result;
      wr_nxt.last = ex_last_r;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr.valid |-> $past(ex_valid_r));
  a_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wr.valid |-> (o_wr == '0));

endmodule
