module tb_fpu_top
  import aly_pkg::*;
  import aly_window_pkg::LAT_W;
  import aly_perm_pkg::fp_red_req_t;
  import aly_perm_pkg::fp_red_rsp_t;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic [             7:0] i_func,
    input  logic [             1:0] i_sew,
    input  logic [             2:0] i_frm,
    input  logic                    i_vm,
    input  logic [            63:0] i_scalar,
    input  logic [            63:0] i_noise,
    input  logic                    i_opa_valid,
    input  logic [             1:0] i_opa_port,
    input  logic                    i_opb_valid,
    input  logic [             1:0] i_opb_port,
    input  logic                    i_opc_valid,
    input  logic [             1:0] i_opc_port,
    input  logic [MAX_ELEMS_EG-1:0] i_elem_en,
    input  logic [MAX_ELEMS_EG-1:0] i_mask_bits,
    input  logic                    i_wr,
    input  logic [       TAG_W-1:0] i_tag,
    input  logic [    EG_IDX_W-1:0] i_dst_eg,
    input  logic [             1:0] i_dst_mode,
    input  logic                    i_last,
    input  logic [        EG_W-1:0] i_rd0,
    input  logic [        EG_W-1:0] i_rd1,
    input  logic [        EG_W-1:0] i_rd2,
    input  logic                    i_flush,
    input  logic                    i_red_valid,
    input  logic                    i_red_chain,
    input  logic                    i_red_fp64,
    input  logic [             2:0] i_red_frm,
    input  logic [            63:0] i_red_a,
    input  logic [            63:0] i_red_b,
    output logic                    o_ready,
    output logic [       LAT_W-1:0] o_lat,
    output logic                    o_fma_busy,
    output logic                    o_valid,
    output logic [       TAG_W-1:0] o_tag,
    output logic [    EG_IDX_W-1:0] o_dst_eg,
    output logic [             1:0] o_dst_mode,
    output logic [             1:0] o_sew,
    output logic [MAX_ELEMS_EG-1:0] o_elem_en,
    output logic [        EG_W-1:0] o_data,
    output logic                    o_last,
    output logic [             4:0] o_fflags,
    output logic                    o_vxsat,
    output logic [             7:0] o_code_rec7,
    output logic                    o_red_valid,
    output logic [            63:0] o_red_result,
    output logic [             4:0] o_red_fflags,
    output logic [             7:0] o_red_lat
);

  eg_op_t                 op;
  logic                   div_busy;
  logic        [EG_W-1:0] rd_data [VRF_RD_PORTS];
  vrf_wr_t                wr;
  fp_red_req_t            red_req;
  fp_red_rsp_t            red_rsp;

  // fields the FPU ignores carry noise
  always_comb begin
    op = '0;
    op.tag = i_tag;
    op.idx = i_noise[OPI_W-1:0];
    op.first = i_noise[OPI_W];
    op.last = i_last;
    op.unit = U_FPU;
    op.func = i_func;
    op.sew = sew_e'(i_sew);
    op.lmul = i_noise[OPI_W+3:OPI_W+1];
    op.ext_log2 = i_noise[OPI_W+5:OPI_W+4];
    op.vxrm = i_noise[OPI_W+7:OPI_W+6];
    op.frm = i_frm;
    op.vm = i_vm;
    op.scalar = i_scalar;
    op.scalar2 = {i_noise[31:0], i_noise[63:32]};
    op.opa = '{valid: i_opa_valid, port: i_opa_port};
    op.opb = '{valid: i_opb_valid, port: i_opb_port};
    op.opc = '{valid: i_opc_valid, port: i_opc_port};
    op.elem_en = i_elem_en;
    op.mask_bits = i_mask_bits;
    op.wr = i_wr;
    op.dst = '{
        eg: i_dst_eg,
        mode: wmode_e'(i_dst_mode),
        half: i_noise[40],
        midx: i_noise[45:41],
        eg_done: i_noise[46]
    };
    op.vl = i_noise[VL_W+47:48];
    op.vstart = i_noise[VL_W+21:22];
    rd_data[0] = i_rd0;
    rd_data[1] = i_rd1;
    rd_data[2] = i_rd2;
    red_req = '{
        chain: i_red_chain,
        fp64: i_red_fp64,
        frm: i_red_frm,
        a: i_red_a,
        b: i_red_b
    };
  end

  aly_fpu_cluster u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_valid    (i_valid),
      .i_op       (op),
      .i_rd_data  (rd_data),
      .o_div_busy (div_busy),
      .o_fma_busy (o_fma_busy),
      .o_wr       (wr),
      .i_red_valid(i_red_valid),
      .i_red_req  (red_req),
      .o_red_valid(o_red_valid),
      .o_red_rsp  (red_rsp)
  );

  // the window's side: a divide waits for the divider, and the latency comes from the op
  assign o_ready = !(div_busy && fpu_is_div(op.func));
  assign o_lat = LAT_W'(fpu_latency(op.func, op.sew));


  assign o_valid = wr.valid;
  assign o_tag = wr.tag;
  assign o_dst_eg = wr.dst.eg;
  assign o_dst_mode = wr.dst.mode;
  assign o_sew = wr.sew;
  assign o_elem_en = wr.elem_en;
  assign o_data = wr.data;
  assign o_last = wr.last;
  assign o_fflags = wr.fflags;
  assign o_vxsat = wr.vxsat;
  assign o_code_rec7 = 8'(FPU_REC7);
  assign o_red_result = red_rsp.result;
  assign o_red_fflags = red_rsp.fflags;
  assign o_red_lat = 8'(aly_perm_pkg::LAT_FRED);

endmodule
