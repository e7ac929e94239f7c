module fv_axi
  import aly_pkg::*;
#(
    parameter int unsigned LEN_W = 3,
    parameter bit          READS = 1'b1,
    parameter int unsigned TIMEOUT = 3
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_ar_valid,
    input axi_areq_t              i_ar,
    input logic                   i_r_ready,
    input logic                   i_aw_valid,
    input axi_areq_t              i_aw,
    input logic                   i_w_valid,
    input axi_wreq_t              i_w,
    input logic                   i_b_ready,
    input logic                   i_abort,
    input logic                   i_abort_fill,
    input mem_ctrl_t              i_ctrl,
    input logic                   i_maxi_awready,
    input logic                   i_maxi_wready,
    input logic                   i_maxi_bvalid,
    input logic       [      1:0] i_maxi_bresp,
    input logic                   i_maxi_arready,
    input logic                   i_maxi_rvalid,
    input logic [MAXI_DATA_W-1:0] i_maxi_rdata,
    input logic       [      1:0] i_maxi_rresp,
    input logic                   i_maxi_rlast,
    input logic                   i_pick
);

  localparam int unsigned COUNT_W = 5;
  localparam int unsigned QUIET_W = $clog2(TIMEOUT + 2);

  logic                     ar_ready;
  logic                     ar_refused;
  logic                     aw_refused;
  logic                     r_valid;
  axi_rrsp_t                r;
  logic                     aw_ready;
  logic                     w_ready;
  logic                     b_valid;
  axi_err_e                 b_err;
  logic                     b_refused;
  logic                     quarantine;
  logic                     idle;
  logic                     evt_timeout;
  logic [              1:0] evt_slverr;
  logic [              1:0] evt_decerr;
  logic                     awvalid;
  logic [    MAXI_ID_W-1:0] awid;
  logic [     PA_WIDTH-1:0] awaddr;
  logic [              7:0] awlen;
  logic [              2:0] awsize;
  logic [              1:0] awburst;
  logic                     awlock;
  logic [              3:0] awcache;
  logic [              2:0] awprot;
  logic [              3:0] awqos;
  logic                     wvalid;
  logic [  MAXI_DATA_W-1:0] wdata;
  logic [MAXI_DATA_W/8-1:0] wstrb;
  logic                     wlast;
  logic                     bready;
  logic                     arvalid;
  logic [    MAXI_ID_W-1:0] arid;
  logic [     PA_WIDTH-1:0] araddr;
  logic [              7:0] arlen;
  logic [              2:0] arsize;
  logic [              1:0] arburst;
  logic                     arlock;
  logic [              3:0] arcache;
  logic [              2:0] arprot;
  logic [              3:0] arqos;
  logic                     rready;

  aly_axi u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ar_valid    (i_ar_valid),
      .o_ar_ready    (ar_ready),
      .i_ar          (i_ar),
      .o_ar_refused  (ar_refused),
      .o_r_valid     (r_valid),
      .i_r_ready     (i_r_ready),
      .o_r           (r),
      .i_aw_valid    (i_aw_valid),
      .o_aw_ready    (aw_ready),
      .i_aw          (i_aw),
      .o_aw_refused  (aw_refused),
      .i_w_valid     (i_w_valid),
      .o_w_ready     (w_ready),
      .i_w           (i_w),
      .o_b_valid     (b_valid),
      .i_b_ready     (i_b_ready),
      .o_b_err       (b_err),
      .o_b_refused   (b_refused),
      .i_abort       (i_abort),
      .i_abort_fill  (i_abort_fill),
      .i_ctrl        (i_ctrl),
      .o_quarantine  (quarantine),
      .o_idle        (idle),
      .o_evt_timeout (evt_timeout),
      .o_evt_slverr  (evt_slverr),
      .o_evt_decerr  (evt_decerr),
      .o_maxi_awvalid(awvalid),
      .i_maxi_awready(i_maxi_awready),
      .o_maxi_awid   (awid),
      .o_maxi_awaddr (awaddr),
      .o_maxi_awlen  (awlen),
      .o_maxi_awsize (awsize),
      .o_maxi_awburst(awburst),
      .o_maxi_awlock (awlock),
      .o_maxi_awcache(awcache),
      .o_maxi_awprot (awprot),
      .o_maxi_awqos  (awqos),
      .o_maxi_wvalid (wvalid),
      .i_maxi_wready (i_maxi_wready),
      .o_maxi_wdata  (wdata),
      .o_maxi_wstrb  (wstrb),
      .o_maxi_wlast  (wlast),
      .i_maxi_bvalid (i_maxi_bvalid),
      .o_maxi_bready (bready),
      .i_maxi_bid    ('0),
      .i_maxi_bresp  (i_maxi_bresp),
      .o_maxi_arvalid(arvalid),
      .i_maxi_arready(i_maxi_arready),
      .o_maxi_arid   (arid),
      .o_maxi_araddr (araddr),
      .o_maxi_arlen  (arlen),
      .o_maxi_arsize (arsize),
      .o_maxi_arburst(arburst),
      .o_maxi_arlock (arlock),
      .o_maxi_arcache(arcache),
      .o_maxi_arprot (arprot),
      .o_maxi_arqos  (arqos),
      .i_maxi_rvalid (i_maxi_rvalid),
      .o_maxi_rready (rready),
      .i_maxi_rid    ('0),
      .i_maxi_rdata  (i_maxi_rdata),
      .i_maxi_rresp  (i_maxi_rresp),
      .i_maxi_rlast  (i_maxi_rlast)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  // handshakes on the bus
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic aw_take;

  assign ar_fire = arvalid && i_maxi_arready;
  assign r_fire  = i_maxi_rvalid && rready;
  assign aw_fire = awvalid && i_maxi_awready;
  assign w_fire  = wvalid && i_maxi_wready;
  assign b_fire  = i_maxi_bvalid && bready;

  // a write request taken outside quarantine goes to the bus
  assign aw_take = i_aw_valid && aw_ready && !quarantine;

  // bus counts: reads and writes open, bursts accepted, addressed and completed
  logic [COUNT_W-1:0] rd_open_r;
  logic [COUNT_W-1:0] aw_taken_r;
  logic [COUNT_W-1:0] aw_sent_r;
  logic [COUNT_W-1:0] w_done_r;
  logic [COUNT_W-1:0] b_done_r;
  logic [        7:0] w_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_open_r  <= '0;
      aw_taken_r <= '0;
      aw_sent_r  <= '0;
      w_done_r   <= '0;
      b_done_r   <= '0;
      w_beat_r   <= '0;
    end else begin
      rd_open_r  <= rd_open_r + COUNT_W'(ar_fire) - COUNT_W'(r_fire && i_maxi_rlast);
      aw_taken_r <= aw_taken_r + COUNT_W'(aw_take);
      aw_sent_r  <= aw_sent_r + COUNT_W'(aw_fire);
      w_done_r   <= w_done_r + COUNT_W'(w_fire && wlast);
      b_done_r   <= b_done_r + COUNT_W'(b_fire);
      if (w_fire) w_beat_r <= wlast ? '0 : w_beat_r + 1'b1;
    end
  end

  // subordinate: data only for an open read, a response only for a burst with its address
  // and all its data
  logic [COUNT_W-1:0] w_complete;

  assign w_complete = (w_done_r - b_done_r) < (aw_sent_r - b_done_r) ? w_done_r : aw_sent_r;

  always_comb begin
    if (i_rst_n) begin
      assume (!i_maxi_rvalid || rd_open_r != '0);
      assume (!i_maxi_bvalid || w_complete != b_done_r);
    end
    // the payload bits beyond these follow the same enables
    assume (i_w.data[MAXI_DATA_W-1:2] == '0);
    assume (i_w.strb[MAXI_DATA_W/8-1:2] == '0);
    assume (i_ar.addr[PA_WIDTH-1:2] == '0);
    assume (i_aw.addr[PA_WIDTH-1:2] == '0);
    // bursts of up to eight beats, the longest the pipe sends; the beat counters stay eight bits wide
    assume (i_ar.len <= 8'((1 << LEN_W) - 1));
    assume (i_aw.len <= 8'((1 << LEN_W) - 1));
    assume (i_maxi_rdata[MAXI_DATA_W-1:2] == '0);
    if (!READS) assume (!i_ar_valid);
  end

  // requests the pipe handed over and the answers it got, reads counted by their last beat
  logic [COUNT_W-1:0] rd_asked_r;
  logic [COUNT_W-1:0] rd_answered_r;
  logic [COUNT_W-1:0] wr_asked_r;
  logic [COUNT_W-1:0] wr_answered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_asked_r    <= '0;
      rd_answered_r <= '0;
      wr_asked_r    <= '0;
      wr_answered_r <= '0;
    end else begin
      rd_asked_r    <= rd_asked_r + COUNT_W'(i_ar_valid && ar_ready);
      rd_answered_r <= rd_answered_r + COUNT_W'(r_valid && i_r_ready && r.last);
      wr_asked_r    <= wr_asked_r + COUNT_W'(i_aw_valid && aw_ready);
      wr_answered_r <= wr_answered_r + COUNT_W'(b_valid && i_b_ready);
    end
  end

  // A quarantine where beats without strobes may go out: one started by a timeout or by an abort
  // that pads. The pipe's own beats always carry a strobe.
  logic pad_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pad_ok_r <= 1'b0;
    end else if (!quarantine) begin
      pad_ok_r <= evt_timeout || (i_abort && i_abort_fill);
    end
  end

  always_comb begin
    assume (i_w.strb[1:0] != '0);
  end

  // one write burst, picked when it is taken, is followed through the bus
  logic               picked_r;
  logic [COUNT_W-1:0] pick_burst_r;
  logic [        7:0] pick_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= 1'b0;
    end else if (aw_take && i_pick && !picked_r) begin
      picked_r     <= 1'b1;
      pick_burst_r <= aw_taken_r;
      pick_len_r   <= i_aw.len;
    end
  end

  // The write timeout with AXI_TIMEOUT held at TIMEOUT since reset. The oldest write waiting for
  // its B on the bus counts the cycles without its own address or W handshake and without the B
  // before it. A write taken while no other waits starts at zero in the cycle its AWVALID rises.
  logic               timeout_held_r;
  logic               timeout_fixed;
  logic               read_taken_r;
  logic               own_aw;
  logic               own_w;
  logic               write_waiting;
  logic               write_quiet;
  logic [QUIET_W-1:0] quiet_r;
  logic               write_due_r;
  logic [COUNT_W-1:0] wlast_owed;

  assign timeout_fixed = timeout_held_r && i_ctrl.axi_timeout == 32'(TIMEOUT);
  assign own_aw = aw_fire && aw_sent_r == b_done_r;
  assign own_w = w_fire && w_done_r == b_done_r;
  assign write_waiting = !quarantine && aw_taken_r != b_done_r;
  assign write_quiet = write_waiting && !own_aw && !own_w && !b_fire;
  assign wlast_owed = aw_taken_r - w_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_held_r <= 1'b1;
      read_taken_r   <= 1'b0;
      quiet_r        <= '0;
      write_due_r    <= 1'b0;
    end else begin
      if (i_ctrl.axi_timeout != 32'(TIMEOUT)) timeout_held_r <= 1'b0;
      if (i_ar_valid && ar_ready && !quarantine) read_taken_r <= 1'b1;
      if (!write_quiet) quiet_r <= '0;
      else if (quiet_r != '1) quiet_r <= quiet_r + 1'b1;
      write_due_r <= timeout_fixed && write_waiting && quiet_r >= QUIET_W'(TIMEOUT);
    end
  end

  // previous cycle
  logic                prev_r;
  logic                prev_arstall_r;
  logic                prev_awstall_r;
  logic                prev_wstall_r;
  logic [PA_WIDTH-1:0] prev_araddr_r;
  logic [         7:0] prev_arlen_r;
  logic [         2:0] prev_arsize_r;
  logic [PA_WIDTH-1:0] prev_awaddr_r;
  logic [         7:0] prev_awlen_r;
  logic [         2:0] prev_awsize_r;
  logic [MAXI_DATA_W-1:0] prev_wdata_r;
  logic [MAXI_DATA_W/8-1:0] prev_wstrb_r;
  logic                prev_wlast_r;

  always_ff @(posedge i_clk) begin
    prev_r         <= i_rst_n;
    prev_arstall_r <= arvalid && !i_maxi_arready;
    prev_awstall_r <= awvalid && !i_maxi_awready;
    prev_wstall_r  <= wvalid && !i_maxi_wready;
    prev_araddr_r  <= araddr;
    prev_arlen_r   <= arlen;
    prev_arsize_r  <= arsize;
    prev_awaddr_r  <= awaddr;
    prev_awlen_r   <= awlen;
    prev_awsize_r  <= awsize;
    prev_wdata_r   <= wdata;
    prev_wstrb_r   <= wstrb;
    prev_wlast_r   <= wlast;
  end

  always_comb begin
    if (i_rst_n && prev_r) begin
      // every valid and its payload held until ready
      if (prev_arstall_r) begin
        assert (arvalid && araddr == prev_araddr_r && arlen == prev_arlen_r &&
                arsize == prev_arsize_r);
      end
      if (prev_awstall_r) begin
        assert (awvalid && awaddr == prev_awaddr_r && awlen == prev_awlen_r &&
                awsize == prev_awsize_r);
      end
      if (prev_wstall_r) begin
        assert (wvalid && wdata == prev_wdata_r && wstrb == prev_wstrb_r &&
                wlast == prev_wlast_r);
      end
    end

    if (i_rst_n) begin
      // at most eight reads and eight writes open
      assert (rd_open_r + COUNT_W'(arvalid) <= COUNT_W'(MAXI_OUTSTANDING));
      assert (aw_sent_r - b_done_r + COUNT_W'(awvalid) <= COUNT_W'(MAXI_OUTSTANDING));
      assert (w_done_r - b_done_r + COUNT_W'(w_beat_r != '0 || wvalid) <=
              COUNT_W'(MAXI_OUTSTANDING));

      // bus bursts in the order taken, no data without a taken burst
      assert (aw_sent_r - b_done_r <= aw_taken_r - b_done_r);
      assert (w_done_r - b_done_r <= aw_taken_r - b_done_r);
      assert (!wvalid || w_done_r != aw_taken_r);

      // the picked burst: its address carries its length, and its data has exactly
      // length + 1 beats with the last one marked
      if (picked_r && aw_fire && aw_sent_r == pick_burst_r) assert (awlen == pick_len_r);
      if (picked_r && w_fire && w_done_r == pick_burst_r) begin
        assert (wlast == (w_beat_r == pick_len_r));
      end

      // a refused request never reaches the bus, and in quarantine every request is answered at
      // once, so no instruction waits on the bus
      if (ar_refused || aw_refused) assert (quarantine);
      if (quarantine && rd_asked_r != rd_answered_r) assert (r_valid);
      if (quarantine && wr_asked_r != wr_answered_r) assert (b_valid);

      // beats without strobes only after a timeout or a padding abort, never after an error alone
      if (wvalid && wstrb == '0) assert (pad_ok_r);

      // A write timeout comes once the oldest waiting write has been quiet for AXI_TIMEOUT cycles,
      // and never before. The early side is checked only while no read has been taken, so that
      // the timeout is the write's. A handshake in the cycle the count runs out is too late.
      if (timeout_fixed && !read_taken_r && evt_timeout) begin
        write_timeout_late_a : assert (write_waiting && quiet_r >= QUIET_W'(TIMEOUT));
      end
      if (write_due_r) write_timeout_due_a : assert (quarantine);

      // the write timer's count of waiting writes that have sent WLAST, below zero by no more
      // than the bursts that owe WLAST
      wlast_owed_a : assert (-int'(u_dut.wlast_r) <= int'(wlast_owed));
      wlast_waiting_a : assert (int'(u_dut.wlast_r) <= int'(u_dut.wr_wait));

      // idle only with every burst addressed, its data complete and answered
      if (idle) begin
        assert (rd_open_r == '0 && !arvalid && !awvalid && !wvalid && w_beat_r == '0);
        assert (aw_sent_r == aw_taken_r && w_done_r == aw_taken_r && b_done_r == aw_taken_r);
      end
    end
  end

endmodule
