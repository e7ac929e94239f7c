module aly_vpu
  import aly_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input logic i_clk,
    input logic i_rst_n,

    // coprocessor issue
    input  logic               i_cp_issue_valid,
    output logic               o_cp_issue_ready,
    input  logic [       31:0] i_cp_issue_insn,
    input  logic [       63:0] i_cp_issue_rs1,
    input  logic [       63:0] i_cp_issue_rs2,
    input  logic [        2:0] i_cp_issue_frm,
    input  logic [CP_ID_W-1:0] i_cp_issue_id,

    // coprocessor commit
    input logic               i_cp_commit_valid,
    input logic [CP_ID_W-1:0] i_cp_commit_id,
    input logic               i_cp_commit_kill,

    // coprocessor result
    output logic               o_cp_result_valid,
    input  logic               i_cp_result_ready,
    output logic [CP_ID_W-1:0] o_cp_result_id,
    output logic [        1:0] o_cp_result_rd_kind,
    output logic [        4:0] o_cp_result_rd,
    output logic [       63:0] o_cp_result_data,
    output logic [        4:0] o_cp_result_fflags,
    output logic               o_cp_result_exc,
    output logic [        3:0] o_cp_result_cause,
    output logic [   VL_W-1:0] o_cp_result_vstart,
    output logic [       63:0] o_cp_result_tval,

    output logic o_cp_store_drained,

    // PMP mirror
    input logic [PMP_REGIONS-1:0][           7:0] i_pmp_cfg,
    input logic [PMP_REGIONS-1:0][PMP_ADDR_W-1:0] i_pmp_addr,
    input logic [            1:0]                 i_priv,

    output logic o_irq_error,

    // AXI4 manager
    output logic                     o_maxi_awvalid,
    input  logic                     i_maxi_awready,
    output logic [    MAXI_ID_W-1:0] o_maxi_awid,
    output logic [     PA_WIDTH-1:0] o_maxi_awaddr,
    output logic [              7:0] o_maxi_awlen,
    output logic [              2:0] o_maxi_awsize,
    output logic [              1:0] o_maxi_awburst,
    output logic                     o_maxi_awlock,
    output logic [              3:0] o_maxi_awcache,
    output logic [              2:0] o_maxi_awprot,
    output logic [              3:0] o_maxi_awqos,
    output logic                     o_maxi_wvalid,
    input  logic                     i_maxi_wready,
    output logic [  MAXI_DATA_W-1:0] o_maxi_wdata,
    output logic [MAXI_DATA_W/8-1:0] o_maxi_wstrb,
    output logic                     o_maxi_wlast,
    input  logic                     i_maxi_bvalid,
    output logic                     o_maxi_bready,
    input  logic [    MAXI_ID_W-1:0] i_maxi_bid,
    input  logic [              1:0] i_maxi_bresp,
    output logic                     o_maxi_arvalid,
    input  logic                     i_maxi_arready,
    output logic [    MAXI_ID_W-1:0] o_maxi_arid,
    output logic [     PA_WIDTH-1:0] o_maxi_araddr,
    output logic [              7:0] o_maxi_arlen,
    output logic [              2:0] o_maxi_arsize,
    output logic [              1:0] o_maxi_arburst,
    output logic                     o_maxi_arlock,
    output logic [              3:0] o_maxi_arcache,
    output logic [              2:0] o_maxi_arprot,
    output logic [              3:0] o_maxi_arqos,
    input  logic                     i_maxi_rvalid,
    output logic                     o_maxi_rready,
    input  logic [    MAXI_ID_W-1:0] i_maxi_rid,
    input  logic [  MAXI_DATA_W-1:0] i_maxi_rdata,
    input  logic [              1:0] i_maxi_rresp,
    input  logic                     i_maxi_rlast,

    // AXI4 subordinate to the TCM
    input  logic                     i_saxi_awvalid,
    output logic                     o_saxi_awready,
    input  logic [    SAXI_ID_W-1:0] i_saxi_awid,
    input  logic [     PA_WIDTH-1:0] i_saxi_awaddr,
    input  logic [              7:0] i_saxi_awlen,
    input  logic [              2:0] i_saxi_awsize,
    input  logic [              1:0] i_saxi_awburst,
    input  logic                     i_saxi_wvalid,
    output logic                     o_saxi_wready,
    input  logic [  SAXI_DATA_W-1:0] i_saxi_wdata,
    input  logic [SAXI_DATA_W/8-1:0] i_saxi_wstrb,
    input  logic                     i_saxi_wlast,
    output logic                     o_saxi_bvalid,
    input  logic                     i_saxi_bready,
    output logic [    SAXI_ID_W-1:0] o_saxi_bid,
    output logic [              1:0] o_saxi_bresp,
    input  logic                     i_saxi_arvalid,
    output logic                     o_saxi_arready,
    input  logic [    SAXI_ID_W-1:0] i_saxi_arid,
    input  logic [     PA_WIDTH-1:0] i_saxi_araddr,
    input  logic [              7:0] i_saxi_arlen,
    input  logic [              2:0] i_saxi_arsize,
    input  logic [              1:0] i_saxi_arburst,
    output logic                     o_saxi_rvalid,
    input  logic                     i_saxi_rready,
    output logic [    SAXI_ID_W-1:0] o_saxi_rid,
    output logic [  SAXI_DATA_W-1:0] o_saxi_rdata,
    output logic [              1:0] o_saxi_rresp,
    output logic                     o_saxi_rlast,

    // APB4 registers
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr
);

  // dispatch
  logic              disp_valid;
  insn_t             disp_insn;
  logic              win_insn_ready;
  logic              retire_valid;
  logic              retire_set_vl;
  vtype_t            retire_vtype;
  logic   [VL_W-1:0] retire_vl;
  logic   [VL_W-1:0] retire_vstart;
  logic              retire_vxsat;
  logic              flush;
  logic              window_empty;
  logic              ibuf_store;
  logic              disp_busy;
  logic [STAMP_W-1:0] stamp;

  // issue pauses from a trap's result until its flush has emptied the buffer,
  // so that nothing the core sends after taking the trap is flushed
  logic   [     1:0] trap_pipe_r;
  logic              trap_block;
  logic              disp_issue_ready;
  logic              result_valid;
  logic              result_exc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trap_pipe_r <= '0;
    end else begin
      trap_pipe_r <= {trap_pipe_r[0], result_valid && result_exc && i_cp_result_ready};
    end
  end

  assign trap_block = (result_valid && result_exc) || (|trap_pipe_r);
  assign o_cp_issue_ready = disp_issue_ready && !trap_block && i_rst_n;

  aly_dispatch u_dispatch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_issue_valid  (i_cp_issue_valid && !trap_block),
      .o_issue_ready  (disp_issue_ready),
      .i_issue_insn   (i_cp_issue_insn),
      .i_issue_rs1    (i_cp_issue_rs1),
      .i_issue_rs2    (i_cp_issue_rs2),
      .i_issue_frm    (i_cp_issue_frm),
      .i_issue_id     (i_cp_issue_id),
      .i_commit_valid (i_cp_commit_valid),
      .i_commit_id    (i_cp_commit_id),
      .i_commit_kill  (i_cp_commit_kill),
      .o_insn_valid   (disp_valid),
      .o_insn         (disp_insn),
      .i_insn_ready   (win_insn_ready),
      .i_retire_valid (retire_valid),
      .i_retire_set_vl(retire_set_vl),
      .i_retire_vtype (retire_vtype),
      .i_retire_vl    (retire_vl),
      .i_retire_vstart(retire_vstart),
      .i_retire_vxsat (retire_vxsat),
      .i_flush        (flush),
      .i_window_empty (window_empty),
      .o_ibuf_store   (ibuf_store),
      .o_busy         (disp_busy),
      .o_stamp        (stamp)
  );

  // window
  vrf_rd_t  [         VRF_RD_PORTS-1:0] rd_req;
  logic     [                 VLEN-1:0] v0;
  logic     [                 VLEN-1:0] v0_next;
  vrf_wr_t  [         VRF_WR_PORTS-1:0] wr;
  logic                                 alu_valid;
  eg_op_t                               alu_op;
  logic                                 mul_valid;
  eg_op_t                               mul_op;
  logic                                 fpu_valid;
  eg_op_t                               fpu_op;
  logic                                 perm_valid;
  eg_op_t                               perm_op;
  logic                                 perm_ready;
  done_t                                perm_done;
  vrf_wr_t                              perm_wr;
  logic                                 mem_valid;
  eg_op_t                               mem_op;
  logic                                 mem_ready;
  done_t                                mem_done;
  logic                                 mem_checked_valid;
  logic     [                TAG_W-1:0] mem_checked_tag;
  logic     [               WINDOW-1:0] mem_clear;
  logic     [               WINDOW-1:0] store_chainable;
  logic     [               WINDOW-1:0] store_chain;
  logic                                 oldest_valid;
  logic     [                TAG_W-1:0] oldest_tag;
  vrf_wr_t                              ldu_wr;
  logic                                 ldu_wr_gnt;
  vrf_wr_t                              ldu_pair;
  logic                                 ldu_pair_gnt;
  logic                                 perm_wr_gnt;
  vrf_wr_t                              wr1;
  vrf_wr_t                              wr0_ldu;
  vrf_wr_t                              wr0_pipes;
  logic                                 store_pending;
  logic                                 head_fault;
  logic                                 fault_found;
  logic     [                TAG_W-1:0] fault_found_tag;
  fault_src_e                           fault_found_src;
  logic                                 fault_found_store;
  logic                                 idx_valid;
  logic                                 idx_store;
  logic [                         15:0] idx_latency;
  rd_kind_e                             result_rd_kind;
  vrf_wr_t                              mul_wr;
  vrf_wr_t                              fpu_wr;
  logic                                 fpu_div_busy;
  logic                                 fma_busy;
  logic                                 mul_div_busy;
  cause_e                               result_cause;
  fault_src_e                           result_src;
  logic     [                   VL_W:0] result_written;

  aly_window u_window (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_insn_valid       (disp_valid),
      .i_insn             (disp_insn),
      .o_insn_ready       (win_insn_ready),
      .o_retire_valid     (retire_valid),
      .o_retire_set_vl    (retire_set_vl),
      .o_retire_vtype     (retire_vtype),
      .o_retire_vl        (retire_vl),
      .o_retire_vstart    (retire_vstart),
      .o_retire_vxsat     (retire_vxsat),
      .o_flush            (flush),
      .o_window_empty     (window_empty),
      .o_result_valid     (result_valid),
      .i_result_ready     (i_cp_result_ready),
      .o_result_id        (o_cp_result_id),
      .o_result_rd_kind   (result_rd_kind),
      .o_result_rd        (o_cp_result_rd),
      .o_result_data      (o_cp_result_data),
      .o_result_fflags    (o_cp_result_fflags),
      .o_result_exc       (result_exc),
      .o_result_cause     (result_cause),
      .o_result_vstart    (o_cp_result_vstart),
      .o_result_tval      (o_cp_result_tval),
      .o_result_src       (result_src),
      .o_result_written   (result_written),
      .o_rd               (rd_req),
      .i_v0               (v0),
      .i_v0_next          (v0_next),
      .i_wr0_pipes        (wr0_pipes),
      .o_alu_valid        (alu_valid),
      .o_alu_op           (alu_op),
      .i_alu_ready        (1'b1),
      .o_mul_valid        (mul_valid),
      .o_mul_op           (mul_op),
      .i_mul_div_busy     (mul_div_busy),
      .o_fpu_valid        (fpu_valid),
      .o_fpu_op           (fpu_op),
      .i_fpu_div_busy     (fpu_div_busy),
      .o_perm_valid       (perm_valid),
      .o_perm_op          (perm_op),
      .i_perm_ready       (perm_ready),
      .o_mem_valid        (mem_valid),
      .o_mem_op           (mem_op),
      .i_mem_ready        (mem_ready),
      .i_perm_done        (perm_done),
      .i_mem_done         (mem_done),
      .i_mem_checked_valid(mem_checked_valid),
      .i_mem_checked_tag  (mem_checked_tag),
      .o_mem_clear        (mem_clear),
      .i_store_chainable  (store_chainable),
      .o_store_chain      (store_chain),
      .o_oldest_valid     (oldest_valid),
      .o_oldest_tag       (oldest_tag),
      .i_ldu_wr           (ldu_wr),
      .o_ldu_wr_gnt       (ldu_wr_gnt),
      .i_ldu_pair         (ldu_pair),
      .o_ldu_pair_gnt     (ldu_pair_gnt),
      .i_perm_wr          (perm_wr),
      .o_perm_wr_gnt      (perm_wr_gnt),
      .o_wr1              (wr1),
      .o_wr0_ldu          (wr0_ldu),
      .o_store_pending    (store_pending),
      .o_head_fault       (head_fault),
      .i_stamp            (stamp),
      .o_idx_valid        (idx_valid),
      .o_idx_store        (idx_store),
      .o_idx_latency      (idx_latency)
  );

  assign o_cp_result_valid = result_valid && i_rst_n;
  assign o_cp_result_exc = result_exc;
  assign o_cp_result_rd_kind = result_rd_kind;
  assign o_cp_result_cause = result_cause;

  // register file
  logic    [        EG_W-1:0]           rd_data        [VRF_RD_PORTS];
  vrf_rd_t                              vrf_rd         [VRF_RD_PORTS];
  vrf_wr_t                              vrf_wr         [VRF_WR_PORTS];
  logic    [VRF_RD_PORTS-1:0][EG_W-1:0] rd_data_packed;

  for (genvar p = 0; p < VRF_RD_PORTS; p++) begin : g_rd
    assign vrf_rd[p] = rd_req[p];
    assign rd_data_packed[p] = rd_data[p];
  end

  assign vrf_wr[0] = wr[0];
  assign vrf_wr[1] = wr[1];

  aly_vrf u_vrf (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd     (vrf_rd),
      .o_rd_data(rd_data),
      .i_wr     (vrf_wr),
      .o_v0     (v0),
      .o_v0_next(v0_next)
  );

  // integer alu, four lanes
  vrf_wr_t alu_wr;

  aly_alu_cluster u_alu (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (alu_valid),
      .i_op     (alu_op),
      .i_rd_data(rd_data),
      .o_wr     (alu_wr)
  );

  // multiplier and divider, four lanes

  aly_mul_cluster u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_valid),
      .i_op     (mul_op),
      .i_rd_data(rd_data),
      .o_div_busy(mul_div_busy),
      .o_wr     (mul_wr)
  );

  // floating point, four lanes, and the FP adder of the reductions
  logic                      fp_red_valid;
  aly_perm_pkg::fp_red_req_t fp_red_req;
  logic                      fp_red_rsp_valid;
  aly_perm_pkg::fp_red_rsp_t fp_red_rsp;

  aly_fpu_cluster u_fpu (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_valid    (fpu_valid),
      .i_op       (fpu_op),
      .i_rd_data  (rd_data),
      .o_div_busy (fpu_div_busy),
      .o_fma_busy (fma_busy),
      .o_wr       (fpu_wr),
      .i_red_valid(fp_red_valid),
      .i_red_req  (fp_red_req),
      .o_red_valid(fp_red_rsp_valid),
      .o_red_rsp  (fp_red_rsp)
  );

  // permutes, reductions and mask scans
  aly_perm u_perm (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_valid   (perm_valid),
      .i_op      (perm_op),
      .o_ready   (perm_ready),
      .i_rd_data (rd_data),
      .o_wr      (perm_wr),
      .i_wr_gnt  (perm_wr_gnt),
      .o_done    (perm_done),
      .o_fp_valid(fp_red_valid),
      .o_fp_req  (fp_red_req),
      .i_fp_valid(fp_red_rsp_valid),
      .i_fp_rsp  (fp_red_rsp)
  );

  // write port 0 takes the fixed pipes, whose slots the window reserved, and a load's second
  // field in a cycle left free; idle sources drive zero
  assign wr0_pipes = alu_wr | mul_wr | fpu_wr;
  assign wr[0] = wr0_pipes | wr0_ldu;
  assign wr[1] = wr1;

  // memory pipeline
  tcm_req_t   [TCM_BANKS-1:0] tcm_req;
  logic       [TCM_BANKS-1:0] tcm_ready;
  tcm_rsp_t   [TCM_BANKS-1:0] tcm_rsp;
  logic                       ar_valid;
  logic                       ar_ready;
  axi_areq_t                  ar;
  logic                       r_valid;
  logic                       r_ready;
  axi_rrsp_t                  r;
  logic                       aw_valid;
  logic                       aw_ready;
  axi_areq_t                  aw;
  logic                       w_valid;
  logic                       w_ready;
  axi_wreq_t                  w;
  logic                       b_valid;
  logic                       b_ready;
  axi_err_e                   b_err;
  logic                       b_refused;
  logic                       ar_refused;
  logic                       aw_refused;
  logic                       axi_abort;
  logic                       axi_abort_fill;
  logic                       axi_quarantine;
  mem_ctrl_t                  mem_ctrl;
  mem_event_t                 mem_event;
  logic                       store_busy;

  aly_lsu #(
      .TCM_BASE(TCM_BASE)
  ) u_lsu (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_op_valid     (mem_valid),
      .i_op           (mem_op),
      .o_op_ready     (mem_ready),
      .i_rd_data      (rd_data_packed),
      .o_wr           (ldu_wr),
      .i_wr_gnt       (ldu_wr_gnt),
      .o_wr_pair      (ldu_pair),
      .i_wr_pair_gnt  (ldu_pair_gnt),
      .o_done         (mem_done),
      .o_checked_valid(mem_checked_valid),
      .o_checked_tag  (mem_checked_tag),
      .o_fault_found      (fault_found),
      .o_fault_found_tag  (fault_found_tag),
      .o_fault_found_src  (fault_found_src),
      .o_fault_found_store(fault_found_store),
      .i_mem_clear    (mem_clear),
      .o_store_chainable(store_chainable),
      .i_store_chain  (store_chain),
      .i_oldest_valid (oldest_valid),
      .i_oldest_tag   (oldest_tag),
      .i_flush        (flush),
      .i_pmp_cfg      (i_pmp_cfg),
      .i_pmp_addr     (i_pmp_addr),
      .i_priv         (i_priv),
      .o_tcm_req      (tcm_req),
      .i_tcm_ready    (tcm_ready),
      .i_tcm_rsp      (tcm_rsp),
      .o_ar_valid     (ar_valid),
      .i_ar_ready     (ar_ready),
      .o_ar           (ar),
      .i_ar_refused   (ar_refused),
      .i_r_valid      (r_valid),
      .o_r_ready      (r_ready),
      .i_r            (r),
      .o_aw_valid     (aw_valid),
      .i_aw_ready     (aw_ready),
      .o_aw           (aw),
      .i_aw_refused   (aw_refused),
      .o_w_valid      (w_valid),
      .i_w_ready      (w_ready),
      .o_w            (w),
      .i_b_valid      (b_valid),
      .o_b_ready      (b_ready),
      .i_b_err        (b_err),
      .i_b_refused    (b_refused),
      .i_axi_quarantine(axi_quarantine),
      .o_axi_abort    (axi_abort),
      .o_axi_abort_fill(axi_abort_fill),
      .i_ctrl         (mem_ctrl),
      .o_event        (mem_event),
      .o_store_busy   (store_busy)
  );

  // tcm and subordinate port
  logic                 sub_wait_valid;
  logic [         15:0] sub_wait;
  logic [TCM_BANKS-1:0] ecc_corrected;
  logic [TCM_BANKS-1:0] ecc_uncorrected;

  aly_tcm #(
      .TCM_BASE(TCM_BASE)
  ) u_tcm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req            (tcm_req),
      .o_ready          (tcm_ready),
      .o_rsp            (tcm_rsp),
      .i_saxi_awvalid   (i_saxi_awvalid),
      .o_saxi_awready   (o_saxi_awready),
      .i_saxi_awid      (i_saxi_awid),
      .i_saxi_awaddr    (i_saxi_awaddr),
      .i_saxi_awlen     (i_saxi_awlen),
      .i_saxi_awsize    (i_saxi_awsize),
      .i_saxi_awburst   (i_saxi_awburst),
      .i_saxi_wvalid    (i_saxi_wvalid),
      .o_saxi_wready    (o_saxi_wready),
      .i_saxi_wdata     (i_saxi_wdata),
      .i_saxi_wstrb     (i_saxi_wstrb),
      .i_saxi_wlast     (i_saxi_wlast),
      .o_saxi_bvalid    (o_saxi_bvalid),
      .i_saxi_bready    (i_saxi_bready),
      .o_saxi_bid       (o_saxi_bid),
      .o_saxi_bresp     (o_saxi_bresp),
      .i_saxi_arvalid   (i_saxi_arvalid),
      .o_saxi_arready   (o_saxi_arready),
      .i_saxi_arid      (i_saxi_arid),
      .i_saxi_araddr    (i_saxi_araddr),
      .i_saxi_arlen     (i_saxi_arlen),
      .i_saxi_arsize    (i_saxi_arsize),
      .i_saxi_arburst   (i_saxi_arburst),
      .o_saxi_rvalid    (o_saxi_rvalid),
      .i_saxi_rready    (i_saxi_rready),
      .o_saxi_rid       (o_saxi_rid),
      .o_saxi_rdata     (o_saxi_rdata),
      .o_saxi_rresp     (o_saxi_rresp),
      .o_saxi_rlast     (o_saxi_rlast),
      .o_sub_wait_valid (sub_wait_valid),
      .o_sub_wait       (sub_wait),
      .o_ecc_corrected  (ecc_corrected),
      .o_ecc_uncorrected(ecc_uncorrected)
  );

  // axi manager
  logic axi_idle;
  logic axi_evt_timeout;
  logic [1:0] axi_evt_slverr;
  logic [1:0] axi_evt_decerr;

  aly_axi u_axi (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ar_valid    (ar_valid),
      .o_ar_ready    (ar_ready),
      .i_ar          (ar),
      .o_ar_refused  (ar_refused),
      .o_r_valid     (r_valid),
      .i_r_ready     (r_ready),
      .o_r           (r),
      .i_aw_valid    (aw_valid),
      .o_aw_ready    (aw_ready),
      .i_aw          (aw),
      .o_aw_refused  (aw_refused),
      .i_w_valid     (w_valid),
      .o_w_ready     (w_ready),
      .i_w           (w),
      .o_b_valid     (b_valid),
      .i_b_ready     (b_ready),
      .o_b_err       (b_err),
      .o_b_refused   (b_refused),
      .i_abort       (axi_abort),
      .i_abort_fill  (axi_abort_fill),
      .i_ctrl        (mem_ctrl),
      .o_quarantine  (axi_quarantine),
      .o_idle        (axi_idle),
      .o_evt_timeout (axi_evt_timeout),
      .o_evt_slverr  (axi_evt_slverr),
      .o_evt_decerr  (axi_evt_decerr),
      .o_maxi_awvalid(o_maxi_awvalid),
      .i_maxi_awready(i_maxi_awready),
      .o_maxi_awid   (o_maxi_awid),
      .o_maxi_awaddr (o_maxi_awaddr),
      .o_maxi_awlen  (o_maxi_awlen),
      .o_maxi_awsize (o_maxi_awsize),
      .o_maxi_awburst(o_maxi_awburst),
      .o_maxi_awlock (o_maxi_awlock),
      .o_maxi_awcache(o_maxi_awcache),
      .o_maxi_awprot (o_maxi_awprot),
      .o_maxi_awqos  (o_maxi_awqos),
      .o_maxi_wvalid (o_maxi_wvalid),
      .i_maxi_wready (i_maxi_wready),
      .o_maxi_wdata  (o_maxi_wdata),
      .o_maxi_wstrb  (o_maxi_wstrb),
      .o_maxi_wlast  (o_maxi_wlast),
      .i_maxi_bvalid (i_maxi_bvalid),
      .o_maxi_bready (o_maxi_bready),
      .i_maxi_bid    (i_maxi_bid),
      .i_maxi_bresp  (i_maxi_bresp),
      .o_maxi_arvalid(o_maxi_arvalid),
      .i_maxi_arready(i_maxi_arready),
      .o_maxi_arid   (o_maxi_arid),
      .o_maxi_araddr (o_maxi_araddr),
      .o_maxi_arlen  (o_maxi_arlen),
      .o_maxi_arsize (o_maxi_arsize),
      .o_maxi_arburst(o_maxi_arburst),
      .o_maxi_arlock (o_maxi_arlock),
      .o_maxi_arcache(o_maxi_arcache),
      .o_maxi_arprot (o_maxi_arprot),
      .o_maxi_arqos  (o_maxi_arqos),
      .i_maxi_rvalid (i_maxi_rvalid),
      .o_maxi_rready (o_maxi_rready),
      .i_maxi_rid    (i_maxi_rid),
      .i_maxi_rdata  (i_maxi_rdata),
      .i_maxi_rresp  (i_maxi_rresp),
      .i_maxi_rlast  (i_maxi_rlast)
  );

  // store drained covers the buffer, the window and the memory pipe
  logic store_drained;

  assign store_drained = !ibuf_store && !store_pending && !store_busy;
  assign o_cp_store_drained = store_drained && i_rst_n;

  // registers
  mem_event_t csr_event;
  logic       result_fire;

  always_comb begin
    csr_event = mem_event;
    csr_event.gather_done = idx_valid && !idx_store;
    csr_event.scatter_done = idx_valid && idx_store;
    csr_event.idx_latency = idx_latency;
    csr_event.axi_timeout = axi_evt_timeout;
    csr_event.slverr = axi_evt_slverr;
    csr_event.decerr = axi_evt_decerr;
  end

  assign result_fire = o_cp_result_valid && i_cp_result_ready;

  // subordinate errors: a cycle in which a read beat or a write response carries SLVERR
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic sub_error;

  assign sub_error = (o_saxi_rvalid && i_saxi_rready && o_saxi_rresp == RESP_SLVERR) ||
                     (o_saxi_bvalid && i_saxi_bready && o_saxi_bresp == RESP_SLVERR);

  aly_csr u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .o_apb_pready     (o_apb_pready),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pslverr    (o_apb_pslverr),
      .i_mem_event      (csr_event),
      .i_ecc_corrected  (ecc_corrected),
      .i_ecc_uncorrected(ecc_uncorrected),
      .i_sub_error      (sub_error),
      .i_sub_wait_valid (sub_wait_valid),
      .i_sub_wait       (sub_wait),
      .i_result_fire    (result_fire),
      .i_result_exc     (o_cp_result_exc),
      .i_result_cause   (o_cp_result_cause),
      .i_result_vstart  (o_cp_result_vstart),
      .i_result_tval    (o_cp_result_tval),
      .i_result_src     (result_src),
      .i_result_written (result_written),
      .i_result_valid   (result_valid),
      .i_oldest_valid   (oldest_valid),
      .i_oldest_tag     (oldest_tag),
      .i_found          (fault_found),
      .i_found_tag      (fault_found_tag),
      .i_found_src      (fault_found_src),
      .i_found_store    (fault_found_store),
      .i_fma_busy       (fma_busy),
      .i_quarantine     (axi_quarantine),
      .i_idle           (window_empty && !disp_busy && axi_idle),
      .i_store_drained  (store_drained),
      .o_ctrl           (mem_ctrl),
      .o_irq            (o_irq_error)
  );

  logic unused;
  assign unused = ^{i_apb_pprot, head_fault};

  // assertions
  property p_one_fixed_writer;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {alu_wr.valid, mul_wr.valid, fpu_wr.valid, wr0_ldu.valid}
    );
  endproperty
  a_one_fixed_writer :
  assert property (p_one_fixed_writer);

  property p_no_result_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_cp_result_valid && !o_cp_issue_ready;
  endproperty
  a_no_result_in_reset :
  assert property (p_no_result_in_reset);

  property p_result_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_cp_result_valid && !i_cp_result_ready |=> o_cp_result_valid && $stable(
        o_cp_result_id
    ) && $stable(
        o_cp_result_data
    ) && $stable(
        o_cp_result_exc
    );
  endproperty
  a_result_stable :
  assert property (p_result_stable);

endmodule
