module aly_mul_cluster
  import aly_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    // the op record also carries fields for the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  eg_op_t              i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [ EG_W-1:0] i_rd_data[VRF_RD_PORTS],
    output logic                o_div_busy,
    output vrf_wr_t             o_wr
);

  localparam int unsigned DIV_COUNT_W = $clog2(LANE_W + 1);

  function automatic logic is_div(logic [7:0] func);
    return mul_is_div(func);
  endfunction

  function automatic logic is_wide(logic [7:0] func);
    return ((func >= 8'(MUL_WMUL)) && (func <= 8'(MUL_WMULSU))) ||
        ((func >= 8'(MUL_WMACCU)) && (func <= 8'(MUL_WMACCUS)));
  endfunction

  logic                          wide;
  sew_e                          width;
  logic     [        LANE_W-1:0] scalar_bcast;
  logic     [MAX_ELEMS_LANE-1:0] lane_en        [LANES];

  // operand stage
  logic                          mul_valid_r;
  logic                          div_start_r;
  logic                          op_wr_r;
  mul_op_e                       func_r;
  sew_e                          sew_r;
  sew_e                          width_r;
  vxrm_e                         vxrm_r;
  logic     [        LANE_W-1:0] scalar_r;
  logic     [  VRF_RD_PORTS-1:0] a_pick_r       [LANES];
  logic     [  VRF_RD_PORTS-1:0] b_pick_r       [LANES];
  logic     [  VRF_RD_PORTS-1:0] c_pick_r       [LANES];
  logic     [         LANES-1:0] b_scalar_r;
  logic     [MAX_ELEMS_LANE-1:0] lane_en_r      [LANES];
  logic     [  MAX_ELEMS_EG-1:0] elem_en_r;
  logic     [         TAG_W-1:0] tag_r;
  vrf_dst_t                      dst_r;
  logic                          last_r;

  logic     [          EG_W-1:0] opnd_a;
  logic     [          EG_W-1:0] opnd_b;
  logic     [          EG_W-1:0] opnd_c;
  logic     [          EG_W-1:0] mul_x;
  logic     [          EG_W-1:0] mul_y;
  logic     [          EG_W-1:0] addend;

  // multiply pipe
  logic                          s2_valid_r;
  logic                          s2_wr_r;
  sew_e                          s2_width_r;
  logic     [  MAX_ELEMS_EG-1:0] s2_elem_en_r;
  logic     [         TAG_W-1:0] s2_tag_r;
  vrf_dst_t                      s2_dst_r;
  logic                          s2_last_r;
  logic                          s3_wr_r;
  sew_e                          s3_width_r;
  logic     [  MAX_ELEMS_EG-1:0] s3_elem_en_r;
  logic     [         TAG_W-1:0] s3_tag_r;
  vrf_dst_t                      s3_dst_r;
  logic                          s3_last_r;
  logic     [          EG_W-1:0] mul_result;
  logic     [         LANES-1:0] lane_vxsat;

  // divider
  logic     [   DIV_COUNT_W-1:0] div_count_r;
  logic                          div_step;
  logic                          div_busy;
  logic                          div_signed;
  logic                          div_prepare_r;
  logic                          div_finish_r;
  logic                          div_write_r;
  logic                          div_issue;
  logic                          div_wr_pending;
  logic                          mul_issue;
  logic                          div_wr_r;
  sew_e                          div_sew_r;
  logic                          div_rem_r;
  logic     [  MAX_ELEMS_EG-1:0] div_elem_en_r;
  logic     [         TAG_W-1:0] div_tag_r;
  vrf_dst_t                      div_dst_r;
  logic                          div_last_r;
  logic     [          EG_W-1:0] div_result;

  vrf_wr_t                       wr_nxt;
  vrf_wr_t                       wr_r;

  // issue stage: op width, scalar and per-lane enables
  always_comb begin
    wide = is_wide(i_op.func);

    unique case (i_op.sew)
      SEW8: begin
        scalar_bcast = {8{i_op.scalar[7:0]}};
        width = wide ? SEW16 : SEW8;
      end
      SEW16: begin
        scalar_bcast = {4{i_op.scalar[15:0]}};
        width = wide ? SEW32 : SEW16;
      end
      SEW32: begin
        scalar_bcast = {2{i_op.scalar[31:0]}};
        width = wide ? SEW64 : SEW32;
      end
      SEW64: begin
        scalar_bcast = i_op.scalar;
        width = SEW64;
      end
    endcase

    for (int unsigned l = 0; l < LANES; l++) begin
      lane_en[l] = '0;
      for (int unsigned s = 0; s < 4; s++) begin
        if (width == sew_e'(s)) begin
          for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
            lane_en[l][j] = i_op.elem_en[l*(MAX_ELEMS_LANE>>s)+j];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
      div_start_r <= 1'b0;
      op_wr_r <= 1'b0;
    end else begin
      mul_valid_r <= i_valid && !is_div(i_op.func);
      div_start_r <= i_valid && is_div(i_op.func);
      op_wr_r <= i_valid && i_op.wr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      func_r <= mul_op_e'(i_op.func);
      sew_r <= i_op.sew;
      width_r <= width;
      vxrm_r <= vxrm_e'(i_op.vxrm);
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
      elem_en_r <= i_op.elem_en;
      tag_r <= i_op.tag;
      dst_r <= i_op.dst;
      last_r <= i_op.last;
    end
  end

  // operand pick by selects decoded at issue, one copy per lane, the scalar standing in for vs1
  // and vmadd/vnmsub swapping vs2 and vd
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
    mul_x = opnd_b;
    if ((func_r == MUL_MADD) || (func_r == MUL_NMSUB)) begin
      mul_y  = opnd_c;
      addend = opnd_a;
    end else begin
      mul_y  = opnd_a;
      addend = opnd_c;
    end
  end

  // divider sequence: load in the operand cycle, prepare the magnitudes, one step per
  // quotient bit, restore the signs, then write; a load may follow the sign cycle
  assign div_step   = div_count_r != '0;
  assign div_busy   = div_start_r || div_prepare_r || div_step;
  assign div_signed = (func_r == MUL_DIV) || (func_r == MUL_REM);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_prepare_r <= 1'b0;
      div_count_r <= '0;
      div_finish_r <= 1'b0;
      div_write_r <= 1'b0;
      div_wr_r <= 1'b0;
    end else begin
      div_prepare_r <= div_start_r;
      if (div_prepare_r) begin
        div_count_r <= DIV_COUNT_W'(8'd8 << div_sew_r);
      end else if (div_step) begin
        div_count_r <= div_count_r - 1'b1;
      end
      div_finish_r <= div_count_r == DIV_COUNT_W'(1'b1);
      div_write_r  <= div_finish_r;
      if (div_start_r) begin
        div_wr_r <= op_wr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_start_r) begin
      div_sew_r <= sew_r;
      div_rem_r <= (func_r == MUL_REMU) || (func_r == MUL_REM);
      div_elem_en_r <= elem_en_r;
      div_tag_r <= tag_r;
      div_dst_r <= dst_r;
      div_last_r <= last_r;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    aly_mul u_mul (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_mul_valid   (mul_valid_r),
        .i_func        (func_r),
        .i_sew         (sew_r),
        .i_vxrm        (vxrm_r),
        .i_mul_x       (mul_x[l*LANE_W+:LANE_W]),
        .i_mul_y       (mul_y[l*LANE_W+:LANE_W]),
        .i_addend      (addend[l*LANE_W+:LANE_W]),
        .i_elem_en     (lane_en_r[l]),
        .i_s2_valid    (s2_valid_r),
        .o_mul_result  (mul_result[l*LANE_W+:LANE_W]),
        .o_vxsat       (lane_vxsat[l]),
        .i_div_load    (div_start_r),
        .i_div_prepare (div_prepare_r),
        .i_div_step    (div_step),
        .i_div_finish  (div_finish_r),
        .i_div_signed  (div_signed),
        .i_div_load_sew(sew_r),
        .i_div_rem     (div_rem_r),
        .i_dividend    (opnd_a[l*LANE_W+:LANE_W]),
        .i_divisor     (opnd_b[l*LANE_W+:LANE_W]),
        .o_div_result  (div_result[l*LANE_W+:LANE_W])
    );
  end

  // multiply op pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_wr_r <= 1'b0;
      s3_wr_r <= 1'b0;
    end else begin
      s2_valid_r <= mul_valid_r;
      s2_wr_r <= mul_valid_r && op_wr_r;
      s3_wr_r <= s2_wr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_valid_r) begin
      s2_width_r <= width_r;
      s2_elem_en_r <= elem_en_r;
      s2_tag_r <= tag_r;
      s2_dst_r <= dst_r;
      s2_last_r <= last_r;
    end
    if (s2_valid_r) begin
      s3_width_r <= s2_width_r;
      s3_elem_en_r <= s2_elem_en_r;
      s3_tag_r <= s2_tag_r;
      s3_dst_r <= s2_dst_r;
      s3_last_r <= s2_last_r;
    end
  end

  // write request, all zero when idle so port 0 can OR the fixed pipes; the window
  // never lets a multiply and a divide result meet in one cycle
  always_comb begin
    wr_nxt = '0;
    if (s3_wr_r) begin
      wr_nxt.valid = 1'b1;
      wr_nxt.tag = s3_tag_r;
      wr_nxt.dst = s3_dst_r;
      wr_nxt.sew = s3_width_r;
      wr_nxt.elem_en = s3_elem_en_r;
      wr_nxt.data = mul_result;
      wr_nxt.last = s3_last_r;
      wr_nxt.vxsat = |lane_vxsat;
    end else if (div_wr_pending) begin
      wr_nxt.valid = 1'b1;
      wr_nxt.tag = div_tag_r;
      wr_nxt.dst = div_dst_r;
      wr_nxt.sew = div_sew_r;
      wr_nxt.elem_en = div_elem_en_r;
      wr_nxt.data = div_result;
      wr_nxt.last = div_last_r;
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

  // multiplies are accepted while the divider runs; the window holds a divide back
  assign o_div_busy = div_busy;

  assign mul_issue = i_valid && i_op.wr && !is_div(i_op.func);
  assign div_issue = i_valid && is_div(i_op.func);
  assign div_wr_pending = div_write_r && div_wr_r;

  a_issue_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_op.unit == U_MUL));
  a_opnd_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (!i_op.opa.valid || (i_op.opa.port < 2'(VRF_RD_PORTS)))
                  && (!i_op.opb.valid || (i_op.opb.port < 2'(VRF_RD_PORTS)))
                  && (!i_op.opc.valid || (i_op.opc.port < 2'(VRF_RD_PORTS))));
  a_func_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_op.func <= 8'(MUL_REM)));
  a_div_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_issue |-> !div_busy);
  a_div_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_start_r |-> !div_prepare_r && !div_step && !div_finish_r);
  a_div_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      div_prepare_r |=> (div_count_r == DIV_COUNT_W'(8'd8 << div_sew_r)));
  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s3_wr_r && div_wr_pending));
  a_mul_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_issue |-> ##LAT_MUL o_wr.valid);
  for (genvar s = 0; s < 4; s++) begin : g_div_latency
    localparam int unsigned LAT = mul_latency(8'(MUL_DIV), sew_e'(s));
    a_div_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        div_issue && i_op.wr && (i_op.sew == sew_e'(s)) |-> ##LAT o_wr.valid);
  end
  a_no_spurious_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !s3_wr_r && !div_wr_pending |=> !o_wr.valid);
  a_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_wr.valid |-> (o_wr == '0));

endmodule
