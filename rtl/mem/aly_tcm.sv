module aly_tcm
  import aly_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input logic i_clk,
    input logic i_rst_n,

    // vector bank ports
    input  tcm_req_t [TCM_BANKS-1:0] i_req,
    output logic     [TCM_BANKS-1:0] o_ready,
    output tcm_rsp_t [TCM_BANKS-1:0] o_rsp,

    // AXI4 subordinate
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

    // events
    output logic                 o_sub_wait_valid,
    output logic [         15:0] o_sub_wait,
    output logic [TCM_BANKS-1:0] o_ecc_corrected,
    output logic [TCM_BANKS-1:0] o_ecc_uncorrected
);

  logic     [TCM_BANK_W-1:0] slot_r;
  tcm_req_t [ TCM_BANKS-1:0] sub_req;
  logic     [ TCM_BANKS-1:0] sub_gnt;
  tcm_rsp_t [ TCM_BANKS-1:0] sub_rsp;
  logic     [ TCM_BANKS-1:0] sub_held;

  // bank b owns the subordinate slot when slot_r == b
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + TCM_BANK_W'(1'b1);
    end
  end

  for (genvar b = 0; b < TCM_BANKS; b++) begin : g_bank
    localparam logic [TCM_BANK_W-1:0] BANK = b[TCM_BANK_W-1:0];

    aly_tcm_bank u_bank (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_slot           (slot_r == BANK),
        .i_req            (i_req[b]),
        .o_ready          (o_ready[b]),
        .o_rsp            (o_rsp[b]),
        .i_sub_req        (sub_req[b]),
        .o_sub_gnt        (sub_gnt[b]),
        .o_sub_rsp        (sub_rsp[b]),
        .o_sub_held       (sub_held[b]),
        .o_ecc_corrected  (o_ecc_corrected[b]),
        .o_ecc_uncorrected(o_ecc_uncorrected[b])
    );
  end

  aly_tcm_sub #(
      .TCM_BASE(TCM_BASE)
  ) u_sub (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_saxi_awvalid  (i_saxi_awvalid),
      .o_saxi_awready  (o_saxi_awready),
      .i_saxi_awid     (i_saxi_awid),
      .i_saxi_awaddr   (i_saxi_awaddr),
      .i_saxi_awlen    (i_saxi_awlen),
      .i_saxi_awsize   (i_saxi_awsize),
      .i_saxi_awburst  (i_saxi_awburst),
      .i_saxi_wvalid   (i_saxi_wvalid),
      .o_saxi_wready   (o_saxi_wready),
      .i_saxi_wdata    (i_saxi_wdata),
      .i_saxi_wstrb    (i_saxi_wstrb),
      .i_saxi_wlast    (i_saxi_wlast),
      .o_saxi_bvalid   (o_saxi_bvalid),
      .i_saxi_bready   (i_saxi_bready),
      .o_saxi_bid      (o_saxi_bid),
      .o_saxi_bresp    (o_saxi_bresp),
      .i_saxi_arvalid  (i_saxi_arvalid),
      .o_saxi_arready  (o_saxi_arready),
      .i_saxi_arid     (i_saxi_arid),
      .i_saxi_araddr   (i_saxi_araddr),
      .i_saxi_arlen    (i_saxi_arlen),
      .i_saxi_arsize   (i_saxi_arsize),
      .i_saxi_arburst  (i_saxi_arburst),
      .o_saxi_rvalid   (o_saxi_rvalid),
      .i_saxi_rready   (i_saxi_rready),
      .o_saxi_rid      (o_saxi_rid),
      .o_saxi_rdata    (o_saxi_rdata),
      .o_saxi_rresp    (o_saxi_rresp),
      .o_saxi_rlast    (o_saxi_rlast),
      .o_bank_req      (sub_req),
      .i_bank_gnt      (sub_gnt),
      .i_bank_rsp      (sub_rsp),
      .i_bank_held     (sub_held),
      .o_sub_wait_valid(o_sub_wait_valid),
      .o_sub_wait      (o_sub_wait)
  );

  // the subordinate port uses only the bank that owns the slot
  a_slot_owner :
  assert property (@(posedge i_clk) (sub_gnt & ~(TCM_BANKS'(1'b1) << slot_r)) == '0);

  // every accepted vector request is answered after the fixed latency
  for (genvar b = 0; b < TCM_BANKS; b++) begin : g_check
    a_vec_rsp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[b].valid && o_ready[b] |-> ##TCM_RSP_LAT o_rsp[b].valid && o_rsp[b].id == $past(
        i_req[b].id, TCM_RSP_LAT
    ));
    a_vec_rsp_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp[b].valid |-> $past(
        i_req[b].valid && o_ready[b], TCM_RSP_LAT
    ));
    a_ready_low_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |-> !o_ready[b] && !o_rsp[b].valid);
  end

  a_axi_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_saxi_awready && !o_saxi_wready &&
      !o_saxi_arready && !o_saxi_bvalid && !o_saxi_rvalid);

endmodule
