module tb_mul_top
  import aly_pkg::*;
  import aly_window_pkg::LAT_W;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic [             7:0] i_func,
    input  logic [             1:0] i_sew,
    input  logic [             1:0] i_vxrm,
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
    input  logic                    i_dst_half,
    input  logic [             4:0] i_dst_midx,
    input  logic                    i_dst_done,
    input  logic                    i_last,
    input  logic [             7:0] i_peek_func,
    input  logic [             1:0] i_peek_sew,
    input  logic [        EG_W-1:0] i_rd0,
    input  logic [        EG_W-1:0] i_rd1,
    input  logic [        EG_W-1:0] i_rd2,
    output logic                    o_ready,
    output logic [       LAT_W-1:0] o_lat,
    output logic                    o_valid,
    output logic [       TAG_W-1:0] o_tag,
    output logic [    EG_IDX_W-1:0] o_dst_eg,
    output logic [             1:0] o_dst_mode,
    output logic                    o_dst_half,
    output logic [             4:0] o_dst_midx,
    output logic                    o_dst_done,
    output logic [             1:0] o_sew,
    output logic [MAX_ELEMS_EG-1:0] o_elem_en,
    output logic [        EG_W-1:0] o_data,
    output logic                    o_last,
    output logic [             4:0] o_fflags,
    output logic                    o_vxsat,
    output logic [             7:0] o_code_smul,
    output logic [             7:0] o_code_rem
);

  eg_op_t             op;
  eg_op_t             peek;
  logic    [EG_W-1:0] rd_data[VRF_RD_PORTS];
  vrf_wr_t            wr;
  logic               div_busy;

  // fields the unit ignores carry noise
  always_comb begin
    op = '0;
    op.tag = i_tag;
    op.idx = OPI_W'(i_noise[5:0]);
    op.first = i_noise[6];
    op.last = i_last;
    op.unit = U_MUL;
    op.func = i_func;
    op.sew = sew_e'(i_sew);
    op.lmul = i_noise[9:7];
    op.ext_log2 = i_noise[11:10];
    op.vxrm = i_vxrm;
    op.frm = i_noise[14:12];
    op.vm = i_noise[15];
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
        mode: WM_FULL,
        half: i_dst_half,
        midx: i_dst_midx,
        eg_done: i_dst_done
    };
    op.vl = i_noise[25:16];
    op.vstart = i_noise[35:26];
    peek = op;
    peek.func = i_peek_func;
    peek.sew = sew_e'(i_peek_sew);
    peek.scalar = ~i_noise;
    rd_data[0] = i_rd0;
    rd_data[1] = i_rd1;
    rd_data[2] = i_rd2;
  end

  aly_mul_cluster u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_op      (op),
      .i_rd_data (rd_data),
      .o_div_busy(div_busy),
      .o_wr      (wr)
  );

  // the window's side: a divide waits for the divider, and the latency comes from the op
  assign o_ready = !(div_busy && mul_is_div(peek.func));
  assign o_lat = LAT_W'(mul_latency(peek.func, peek.sew));

  assign o_valid = wr.valid;
  assign o_tag = wr.tag;
  assign o_dst_eg = wr.dst.eg;
  assign o_dst_mode = wr.dst.mode;
  assign o_dst_half = wr.dst.half;
  assign o_dst_midx = wr.dst.midx;
  assign o_dst_done = wr.dst.eg_done;
  assign o_sew = wr.sew;
  assign o_elem_en = wr.elem_en;
  assign o_data = wr.data;
  assign o_last = wr.last;
  assign o_fflags = wr.fflags;
  assign o_vxsat = wr.vxsat;
  assign o_code_smul = 8'(MUL_SMUL);
  assign o_code_rem = 8'(MUL_REM);

endmodule
