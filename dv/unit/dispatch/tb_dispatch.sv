module tb_dispatch
  import aly_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_issue_valid,
    output logic               o_issue_ready,
    input  logic [       31:0] i_issue_insn,
    input  logic [       63:0] i_issue_rs1,
    input  logic [       63:0] i_issue_rs2,
    input  logic [        2:0] i_issue_frm,
    input  logic [CP_ID_W-1:0] i_issue_id,
    input  logic               i_commit_valid,
    input  logic [CP_ID_W-1:0] i_commit_id,
    input  logic               i_commit_kill,
    output logic               o_insn_valid,
    input  logic               i_insn_ready,
    input  logic               i_retire_valid,
    input  logic               i_retire_set_vl,
    input  logic [        7:0] i_retire_vtype,
    input  logic [   VL_W-1:0] i_retire_vl,
    input  logic [   VL_W-1:0] i_retire_vstart,
    input  logic               i_retire_vxsat,
    input  logic               i_flush,
    input  logic               i_window_empty,
    output logic               o_ibuf_store,
    output logic               o_busy,

    // decoded fields
    output logic [CP_ID_W-1:0] o_id,
    output logic [       31:0] o_bits,
    output logic               o_illegal,
    output logic [        2:0] o_unit,
    output logic [        7:0] o_func,
    output logic [        7:0] o_vtype,
    output logic [   VL_W-1:0] o_vl,
    output logic [   VL_W-1:0] o_vstart,
    output logic [        1:0] o_vxrm,
    output logic [        2:0] o_frm,
    output logic               o_vm,
    output logic [       63:0] o_rs1,
    output logic [       63:0] o_rs2,
    output logic               o_use_scalar,
    output logic [       14:0] o_src1,
    output logic [       14:0] o_src2,
    output logic [       14:0] o_src3,
    output logic [       14:0] o_dst,
    output logic               o_mask_src,
    output logic               o_mask_dst,
    output logic [        1:0] o_ext_log2,
    output logic               o_wide_dst,
    output logic               o_wide_src2,
    output logic               o_narrow_dst,
    output logic [  OPI_W-1:0] o_nops,
    output logic [        1:0] o_rd_kind,
    output logic [        4:0] o_rd,
    output logic [        2:0] o_mem_mode,
    output logic [        1:0] o_mem_eew,
    output logic [        1:0] o_idx_eew,
    output logic [        2:0] o_nf,
    output logic [       11:0] o_csr,
    output logic [   VL_W-1:0] o_new_vl,
    output logic [        7:0] o_new_vtype
);

  insn_t insn;

  aly_dispatch u_dispatch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_issue_valid  (i_issue_valid),
      .o_issue_ready  (o_issue_ready),
      .i_issue_insn   (i_issue_insn),
      .i_issue_rs1    (i_issue_rs1),
      .i_issue_rs2    (i_issue_rs2),
      .i_issue_frm    (i_issue_frm),
      .i_issue_id     (i_issue_id),
      .i_commit_valid (i_commit_valid),
      .i_commit_id    (i_commit_id),
      .i_commit_kill  (i_commit_kill),
      .o_insn_valid   (o_insn_valid),
      .o_insn         (insn),
      .i_insn_ready   (i_insn_ready),
      .i_retire_valid (i_retire_valid),
      .i_retire_set_vl(i_retire_set_vl),
      .i_retire_vtype (vtype_t'(i_retire_vtype[$bits(vtype_t)-1:0])),
      .i_retire_vl    (i_retire_vl),
      .i_retire_vstart(i_retire_vstart),
      .i_retire_vxsat (i_retire_vxsat),
      .i_flush        (i_flush),
      .i_window_empty (i_window_empty),
      .o_ibuf_store   (o_ibuf_store),
      .o_busy         (o_busy),
      .o_stamp        ()
  );

  assign o_id = insn.id;
  assign o_bits = insn.bits;
  assign o_illegal = insn.illegal;
  assign o_unit = insn.unit;
  assign o_func = insn.func;
  assign o_vtype = 8'(insn.vtype);
  assign o_vl = insn.vl;
  assign o_vstart = insn.vstart;
  assign o_vxrm = insn.vxrm;
  assign o_frm = insn.frm;
  assign o_vm = insn.vm;
  assign o_rs1 = insn.rs1;
  assign o_rs2 = insn.rs2;
  assign o_use_scalar = insn.use_scalar;
  assign o_src1 = insn.src1;
  assign o_src2 = insn.src2;
  assign o_src3 = insn.src3;
  assign o_dst = insn.dst;
  assign o_mask_src = insn.mask_src;
  assign o_mask_dst = insn.mask_dst;
  assign o_ext_log2 = insn.ext_log2;
  assign o_wide_dst = insn.wide_dst;
  assign o_wide_src2 = insn.wide_src2;
  assign o_narrow_dst = insn.narrow_dst;
  assign o_nops = insn.nops;
  assign o_rd_kind = insn.rd_kind;
  assign o_rd = insn.rd;
  assign o_mem_mode = insn.mem_mode;
  assign o_mem_eew = insn.mem_eew;
  assign o_idx_eew = insn.idx_eew;
  assign o_nf = insn.nf;
  assign o_csr = insn.csr;
  assign o_new_vl = insn.new_vl;
  assign o_new_vtype = 8'(insn.new_vtype);

  // optional event trace
  bit trace;
  initial trace = $test$plusargs("trace");
  always_ff @(posedge i_clk) begin
    if (trace && (i_retire_valid || i_flush || u_dispatch.dec_advance))
      $display(
          "%0t rtl retire %0d vstart %0d flush %0d adv %0d arch_vstart %0d spec_vstart %0d csr_ret %0d",
          $time,
          i_retire_valid,
          i_retire_vstart,
          i_flush,
          u_dispatch.dec_advance,
          u_dispatch.arch_vstart_r,
          u_dispatch.spec_vstart_r,
          u_dispatch.csr_retire_r
      );
  end

  // vd, vs1 and vs2 are the instruction bits again
  logic unused;
  assign unused = ^{insn.vd, insn.vs1, insn.vs2};

endmodule
