module tb_perm_top
  import aly_pkg::*;
  import aly_perm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_valid,
    output logic                    o_ready,
    input  logic [       TAG_W-1:0] i_tag,
    input  logic [       OPI_W-1:0] i_idx,
    input  logic                    i_first,
    input  logic                    i_last,
    input  logic [             7:0] i_func,
    input  logic [             1:0] i_sew,
    input  logic [             2:0] i_lmul,
    input  logic                    i_vm,
    input  logic [             2:0] i_frm,
    input  logic [            63:0] i_scalar,
    input  logic [             2:0] i_opnd_valid,
    input  logic [             5:0] i_opnd_port,
    input  logic [MAX_ELEMS_EG-1:0] i_elem_en,
    input  logic                    i_wr,
    input  logic [    EG_IDX_W-1:0] i_dst_eg,
    input  logic [             1:0] i_dst_mode,
    input  logic [             4:0] i_dst_midx,
    input  logic                    i_dst_eg_done,
    input  logic [        VL_W-1:0] i_vl,
    input  logic [        VL_W-1:0] i_vstart,
    input  logic [        EG_W-1:0] i_rd_data0,
    input  logic [        EG_W-1:0] i_rd_data1,
    input  logic [        EG_W-1:0] i_rd_data2,
    output logic                    o_wr_valid,
    output logic [       TAG_W-1:0] o_wr_tag,
    output logic [    EG_IDX_W-1:0] o_wr_eg,
    output logic [             1:0] o_wr_mode,
    output logic                    o_wr_eg_done,
    output logic [             1:0] o_wr_sew,
    output logic [MAX_ELEMS_EG-1:0] o_wr_elem_en,
    output logic [        EG_W-1:0] o_wr_data,
    output logic                    o_wr_last,
    output logic [             4:0] o_wr_fflags,
    input  logic                    i_wr_gnt,
    output logic                    o_done_valid,
    output logic [       TAG_W-1:0] o_done_tag,
    output logic                    o_done_fault,
    output logic [             3:0] o_done_cause,
    output logic                    o_done_scalar_valid,
    output logic [            63:0] o_done_scalar,
    output logic [             4:0] o_done_fflags,
    output logic                    o_fp_valid,
    output logic                    o_fp_rsp_valid
);

  fp_red_req_t            fp_req;
  fp_red_rsp_t            fp_rsp;

  eg_op_t                 op;
  vrf_wr_t                wr;
  done_t                  done;
  logic        [EG_W-1:0] rd_data[VRF_RD_PORTS];

  always_comb begin
    op = '0;
    op.tag = i_tag;
    op.idx = i_idx;
    op.first = i_first;
    op.last = i_last;
    op.unit = U_PERM;
    op.func = i_func;
    op.sew = sew_e'(i_sew);
    op.lmul = i_lmul;
    op.vm = i_vm;
    op.frm = i_frm;
    op.scalar = i_scalar;
    op.opa = '{valid: i_opnd_valid[0], port: i_opnd_port[1:0]};
    op.opb = '{valid: i_opnd_valid[1], port: i_opnd_port[3:2]};
    op.opc = '{valid: i_opnd_valid[2], port: i_opnd_port[5:4]};
    op.elem_en = i_elem_en;
    op.wr = i_wr;
    op.dst = '{
        eg: i_dst_eg,
        mode: wmode_e'(i_dst_mode),
        half: 1'b0,
        midx: i_dst_midx,
        eg_done: i_dst_eg_done
    };
    op.vl = i_vl;
    op.vstart = i_vstart;
  end

  assign rd_data[0] = i_rd_data0;
  assign rd_data[1] = i_rd_data1;
  assign rd_data[2] = i_rd_data2;


  aly_perm u_perm (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_valid   (i_valid),
      .i_op      (op),
      .o_ready   (o_ready),
      .i_rd_data (rd_data),
      .o_wr      (wr),
      .i_wr_gnt  (i_wr_gnt),
      .o_done    (done),
      .o_fp_valid(o_fp_valid),
      .o_fp_req  (fp_req),
      .i_fp_valid(o_fp_rsp_valid),
      .i_fp_rsp  (fp_rsp)
  );

  // the FPU's reduction adder, as the design connects it
  aly_fpu_red u_fpu_red (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(o_fp_valid),
      .i_req  (fp_req),
      .o_valid(o_fp_rsp_valid),
      .o_rsp  (fp_rsp)
  );

  assign o_wr_valid = wr.valid;
  assign o_wr_tag = wr.tag;
  assign o_wr_eg = wr.dst.eg;
  assign o_wr_mode = wr.dst.mode;
  assign o_wr_eg_done = wr.dst.eg_done;
  assign o_wr_sew = wr.sew;
  assign o_wr_elem_en = wr.elem_en;
  assign o_wr_data = wr.data;
  assign o_wr_last = wr.last;
  assign o_wr_fflags = wr.fflags;
  assign o_done_valid = done.valid;
  assign o_done_tag = done.tag;
  assign o_done_fault = done.fault;
  assign o_done_cause = done.cause;
  assign o_done_scalar_valid = done.scalar_valid;
  assign o_done_scalar = done.scalar;
  assign o_done_fflags = done.fflags;

endmodule
