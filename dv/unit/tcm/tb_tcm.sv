module tb_tcm
  import aly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // vector ports, one entry per bank
    input  logic                   req_valid    [TCM_BANKS],
    input  logic                   req_we       [TCM_BANKS],
    input  logic [TCM_WORD_AW-1:0] req_addr     [TCM_BANKS],
    input  logic [           63:0] req_wdata    [TCM_BANKS],
    input  logic [            7:0] req_wstrb    [TCM_BANKS],
    input  logic                   req_held     [TCM_BANKS],
    input  logic [            7:0] req_id       [TCM_BANKS],
    output logic                   ready        [TCM_BANKS],
    output logic                   rsp_valid    [TCM_BANKS],
    output logic                   rsp_we       [TCM_BANKS],
    output logic [            7:0] rsp_id       [TCM_BANKS],
    output logic [           63:0] rsp_rdata    [TCM_BANKS],
    output logic                   rsp_corrected[TCM_BANKS],
    output logic                   rsp_err      [TCM_BANKS],

    // AXI4 subordinate
    input  logic                     awvalid,
    output logic                     awready,
    input  logic [    SAXI_ID_W-1:0] awid,
    input  logic [     PA_WIDTH-1:0] awaddr,
    input  logic [              7:0] awlen,
    input  logic [              2:0] awsize,
    input  logic [              1:0] awburst,
    input  logic                     wvalid,
    output logic                     wready,
    input  logic [  SAXI_DATA_W-1:0] wdata,
    input  logic [SAXI_DATA_W/8-1:0] wstrb,
    input  logic                     wlast,
    output logic                     bvalid,
    input  logic                     bready,
    output logic [    SAXI_ID_W-1:0] bid,
    output logic [              1:0] bresp,
    input  logic                     arvalid,
    output logic                     arready,
    input  logic [    SAXI_ID_W-1:0] arid,
    input  logic [     PA_WIDTH-1:0] araddr,
    input  logic [              7:0] arlen,
    input  logic [              2:0] arsize,
    input  logic [              1:0] arburst,
    output logic                     rvalid,
    input  logic                     rready,
    output logic [    SAXI_ID_W-1:0] rid,
    output logic [  SAXI_DATA_W-1:0] rdata,
    output logic [              1:0] rresp,
    output logic                     rlast,

    output logic                 sub_wait_valid,
    output logic [         15:0] sub_wait,
    output logic [TCM_BANKS-1:0] ecc_corrected,
    output logic [TCM_BANKS-1:0] ecc_uncorrected,

    // serialization points of the subordinate port, observed inside the design
    output logic [  TCM_BANKS-1:0] obs_sub_gnt,
    output logic [  TCM_BANKS-1:0] obs_sub_we,
    output logic [TCM_WORD_AW-1:0] obs_sub_addr[TCM_BANKS]
);

  localparam logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000;

  tcm_req_t [TCM_BANKS-1:0] req;
  logic     [TCM_BANKS-1:0] ready_vec;
  tcm_rsp_t [TCM_BANKS-1:0] rsp;

  for (genvar b = 0; b < TCM_BANKS; b++) begin : g_port
    assign req[b].valid     = req_valid[b];
    assign req[b].we        = req_we[b];
    assign req[b].addr      = req_addr[b];
    assign req[b].wdata     = req_wdata[b];
    assign req[b].wstrb     = req_wstrb[b];
    assign req[b].id        = req_id[b];
    assign req[b].held      = req_held[b];
    assign ready[b]         = ready_vec[b];
    assign rsp_valid[b]     = rsp[b].valid;
    assign rsp_we[b]        = rsp[b].we;
    assign rsp_id[b]        = rsp[b].id;
    assign rsp_rdata[b]     = rsp[b].rdata;
    assign rsp_corrected[b] = rsp[b].corrected;
    assign rsp_err[b]       = rsp[b].err;
    assign obs_sub_gnt[b]   = u_dut.sub_gnt[b];
    assign obs_sub_we[b]    = u_dut.sub_req[b].we;
    assign obs_sub_addr[b]  = u_dut.sub_req[b].addr;
  end

  aly_tcm #(
      .TCM_BASE(TCM_BASE)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_req            (req),
      .o_ready          (ready_vec),
      .o_rsp            (rsp),
      .i_saxi_awvalid   (awvalid),
      .o_saxi_awready   (awready),
      .i_saxi_awid      (awid),
      .i_saxi_awaddr    (awaddr),
      .i_saxi_awlen     (awlen),
      .i_saxi_awsize    (awsize),
      .i_saxi_awburst   (awburst),
      .i_saxi_wvalid    (wvalid),
      .o_saxi_wready    (wready),
      .i_saxi_wdata     (wdata),
      .i_saxi_wstrb     (wstrb),
      .i_saxi_wlast     (wlast),
      .o_saxi_bvalid    (bvalid),
      .i_saxi_bready    (bready),
      .o_saxi_bid       (bid),
      .o_saxi_bresp     (bresp),
      .i_saxi_arvalid   (arvalid),
      .o_saxi_arready   (arready),
      .i_saxi_arid      (arid),
      .i_saxi_araddr    (araddr),
      .i_saxi_arlen     (arlen),
      .i_saxi_arsize    (arsize),
      .i_saxi_arburst   (arburst),
      .o_saxi_rvalid    (rvalid),
      .i_saxi_rready    (rready),
      .o_saxi_rid       (rid),
      .o_saxi_rdata     (rdata),
      .o_saxi_rresp     (rresp),
      .o_saxi_rlast     (rlast),
      .o_sub_wait_valid (sub_wait_valid),
      .o_sub_wait       (sub_wait),
      .o_ecc_corrected  (ecc_corrected),
      .o_ecc_uncorrected(ecc_uncorrected)
  );

endmodule
