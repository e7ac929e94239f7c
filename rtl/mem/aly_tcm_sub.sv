module aly_tcm_sub
  import aly_pkg::*;
  import aly_tcm_sub_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input logic i_clk,
    input logic i_rst_n,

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

    // bank slots
    output tcm_req_t [TCM_BANKS-1:0] o_bank_req,
    input  logic     [TCM_BANKS-1:0] i_bank_gnt,
    input  tcm_rsp_t [TCM_BANKS-1:0] i_bank_rsp,
    input  logic     [TCM_BANKS-1:0] i_bank_held,

    // slot wait samples
    output logic        o_sub_wait_valid,
    output logic [15:0] o_sub_wait
);

  // word requests of the two engines
  logic                 rq_valid;
  // words are read whole, the byte offset is the read engine's
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    OFF_W-1:0] rq_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 rq_gnt;
  logic                 q_valid;
  logic [    SEL_W-1:0] q_sel;
  logic [   DATA_W-1:0] q_data;
  logic [   STRB_W-1:0] q_strb;
  logic                 q_gnt;

  // bank selection
  logic [ TCM_BANK_W-1:0]             rq_bank;
  logic [ TCM_BANK_W-1:0]             q_bank;
  logic                               collide;
  logic                               pick_write;
  logic                               prio_write_r;
  logic [  TCM_BANKS-1:0]             bank_req_valid;
  logic [     WAIT_W-1:0]             rq_wait_r;
  logic [     WAIT_W-1:0]             q_wait_r;
  logic                               sub_wait_valid_r;
  logic [     WAIT_W-1:0]             sub_wait_r;

  aly_tcm_sub_rd #(
      .TCM_BASE(TCM_BASE)
  ) u_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_saxi_arvalid(i_saxi_arvalid),
      .o_saxi_arready(o_saxi_arready),
      .i_saxi_arid   (i_saxi_arid),
      .i_saxi_araddr (i_saxi_araddr),
      .i_saxi_arlen  (i_saxi_arlen),
      .i_saxi_arsize (i_saxi_arsize),
      .i_saxi_arburst(i_saxi_arburst),
      .o_saxi_rvalid (o_saxi_rvalid),
      .i_saxi_rready (i_saxi_rready),
      .o_saxi_rid    (o_saxi_rid),
      .o_saxi_rdata  (o_saxi_rdata),
      .o_saxi_rresp  (o_saxi_rresp),
      .o_saxi_rlast  (o_saxi_rlast),
      .o_rq_valid    (rq_valid),
      .o_rq_addr     (rq_addr),
      .i_rq_gnt      (rq_gnt),
      .i_bank_rsp    (i_bank_rsp)
  );

  aly_tcm_sub_wr #(
      .TCM_BASE(TCM_BASE)
  ) u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_saxi_awvalid(i_saxi_awvalid),
      .o_saxi_awready(o_saxi_awready),
      .i_saxi_awid   (i_saxi_awid),
      .i_saxi_awaddr (i_saxi_awaddr),
      .i_saxi_awlen  (i_saxi_awlen),
      .i_saxi_awsize (i_saxi_awsize),
      .i_saxi_awburst(i_saxi_awburst),
      .i_saxi_wvalid (i_saxi_wvalid),
      .o_saxi_wready (o_saxi_wready),
      .i_saxi_wdata  (i_saxi_wdata),
      .i_saxi_wstrb  (i_saxi_wstrb),
      .i_saxi_wlast  (i_saxi_wlast),
      .o_saxi_bvalid (o_saxi_bvalid),
      .i_saxi_bready (i_saxi_bready),
      .o_saxi_bid    (o_saxi_bid),
      .o_saxi_bresp  (o_saxi_bresp),
      .o_q_valid     (q_valid),
      .o_q_sel       (q_sel),
      .o_q_data      (q_data),
      .o_q_strb      (q_strb),
      .i_q_gnt       (q_gnt),
      .i_bank_rsp    (i_bank_rsp),
      .i_bank_held   (i_bank_held)
  );

  // bank requests, the engines alternate on a shared bank
  assign rq_bank = rq_addr[BYTE_W+:TCM_BANK_W];
  assign q_bank = q_sel[TCM_BANK_W-1:0];
  assign collide = rq_valid && q_valid && rq_bank == q_bank;
  assign pick_write = q_valid && (!collide || prio_write_r);
  assign rq_gnt = rq_valid && !(collide && pick_write) && i_bank_gnt[rq_bank];
  assign q_gnt = pick_write && i_bank_gnt[q_bank];

  always_comb begin
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      o_bank_req[b] = '0;
      if (pick_write && q_bank == TCM_BANK_W'(b)) begin
        o_bank_req[b].valid = 1'b1;
        o_bank_req[b].we    = 1'b1;
        o_bank_req[b].addr  = q_sel[SEL_W-1:TCM_BANK_W];
        o_bank_req[b].wdata = q_data;
        o_bank_req[b].wstrb = q_strb;
      end else if (rq_valid && rq_bank == TCM_BANK_W'(b)) begin
        o_bank_req[b].valid = 1'b1;
        o_bank_req[b].addr  = rq_addr[OFF_W-1:BYTE_W+TCM_BANK_W];
      end
      bank_req_valid[b] = o_bank_req[b].valid;
    end
  end

  // slot wait samples, the longer of the two when both engines are granted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_write_r     <= 1'b0;
      rq_wait_r        <= '0;
      q_wait_r         <= '0;
      sub_wait_valid_r <= 1'b0;
      sub_wait_r       <= '0;
    end else begin
      if (collide && (rq_gnt || q_gnt)) begin
        prio_write_r <= !pick_write;
      end
      if (rq_gnt || !rq_valid) begin
        rq_wait_r <= '0;
      end else if (rq_wait_r != '1) begin
        rq_wait_r <= rq_wait_r + WAIT_W'(1'b1);
      end
      if (q_gnt || !q_valid) begin
        q_wait_r <= '0;
      end else if (q_wait_r != '1) begin
        q_wait_r <= q_wait_r + WAIT_W'(1'b1);
      end
      sub_wait_valid_r <= rq_gnt || q_gnt;
      if (q_gnt && (!rq_gnt || q_wait_r > rq_wait_r)) begin
        sub_wait_r <= q_wait_r;
      end else if (rq_gnt) begin
        sub_wait_r <= rq_wait_r;
      end
    end
  end

  assign o_sub_wait_valid = sub_wait_valid_r;
  assign o_sub_wait = sub_wait_r;

  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_bank_gnt));

  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_gnt & ~bank_req_valid) == '0);

endmodule
