module aly_axi
  import aly_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // memory pipe, reads
    input  logic      i_ar_valid,
    output logic      o_ar_ready,
    input  axi_areq_t i_ar,
    output logic      o_ar_refused,
    output logic      o_r_valid,
    input  logic      i_r_ready,
    output axi_rrsp_t o_r,

    // memory pipe, writes
    input  logic      i_aw_valid,
    output logic      o_aw_ready,
    input  axi_areq_t i_aw,
    output logic      o_aw_refused,
    input  logic      i_w_valid,
    output logic      o_w_ready,
    input  axi_wreq_t i_w,
    output logic      o_b_valid,
    input  logic      i_b_ready,
    output axi_err_e  o_b_err,
    output logic      o_b_refused,

    input  logic            i_abort,
    input  logic            i_abort_fill,
    input  mem_ctrl_t       i_ctrl,
    output logic            o_quarantine,
    output logic            o_idle,
    output logic            o_evt_timeout,
    output logic      [1:0] o_evt_slverr,
    output logic      [1:0] o_evt_decerr,

    // axi4 manager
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
    input  logic                     i_maxi_rlast
);

  localparam int unsigned QDEPTH = 16;
  localparam int unsigned QPTR_W = $clog2(QDEPTH);
  localparam int unsigned OUT_W = $clog2(MAXI_OUTSTANDING + 1);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  function automatic axi_err_e resp_to_err(logic [1:0] resp);
    case (resp)
      RESP_OKAY, RESP_EXOKAY: return AXR_OKAY;
      RESP_SLVERR: return AXR_SLVERR;
      default: return AXR_DECERR;
    endcase
  endfunction

  // response slices: the bus side of R and B ends in two-entry buffers, so RREADY and BREADY
  // come from flops and the memory pipe sees responses one cycle after the bus
  localparam int unsigned RSLOT_W = MAXI_DATA_W + 3;

  logic [            1:0][RSLOT_W-1:0] rslot_r;
  logic                                rslot_head_r;
  logic [            1:0]              rslot_count_r;
  logic                                rslot_valid;
  logic [MAXI_DATA_W-1:0]              rslot_data;
  logic [            1:0]              rslot_resp;
  logic                                rslot_last;
  logic                                rslot_ready;
  logic                                rslot_push;
  logic                                rslot_pop;
  logic [            1:0][        1:0] bslot_r;
  logic                                bslot_head_r;
  logic [            1:0]              bslot_count_r;
  logic                                bslot_valid;
  logic [            1:0]              bslot_resp;
  logic                                bslot_ready;
  logic                                bslot_push;
  logic                                bslot_pop;

  assign o_maxi_rready = i_rst_n && (rslot_count_r != 2'd2);
  assign rslot_push = i_maxi_rvalid && o_maxi_rready;
  assign rslot_valid = i_rst_n && (rslot_count_r != 2'd0);
  assign {rslot_data, rslot_resp, rslot_last} = rslot_r[rslot_head_r];
  assign rslot_pop = rslot_valid && rslot_ready;

  assign o_maxi_bready = i_rst_n && (bslot_count_r != 2'd2);
  assign bslot_push = i_maxi_bvalid && o_maxi_bready;
  assign bslot_valid = i_rst_n && (bslot_count_r != 2'd0);
  assign bslot_resp = bslot_r[bslot_head_r];
  assign bslot_pop = bslot_valid && bslot_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rslot_head_r  <= 1'b0;
      rslot_count_r <= '0;
      bslot_head_r  <= 1'b0;
      bslot_count_r <= '0;
    end else begin
      rslot_head_r  <= rslot_head_r ^ rslot_pop;
      rslot_count_r <= rslot_count_r + 2'(rslot_push) - 2'(rslot_pop);
      bslot_head_r  <= bslot_head_r ^ bslot_pop;
      bslot_count_r <= bslot_count_r + 2'(bslot_push) - 2'(bslot_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rslot_push) begin
      rslot_r[rslot_head_r^rslot_count_r[0]] <= {i_maxi_rdata, i_maxi_rresp, i_maxi_rlast};
    end
    if (bslot_push) begin
      bslot_r[bslot_head_r^bslot_count_r[0]] <= i_maxi_bresp;
    end
  end

  // quarantine: entered on a timeout or an abort, left when every abandoned
  // transaction has been answered and every started burst has been completed
  logic                        quarantine_r;
  logic                        fill_r;
  logic                        abandon;
  logic                        abandon_fill;
  logic                        timeout;
  logic                        rd_timeout;
  logic                        wr_timeout;
  logic                        bus_quiet;

  // reads

  // request queue as the memory pipe sees it, popped on its last beat
  logic      [QDEPTH-1:0][7:0] rq_len_r;
  logic      [QDEPTH-1:0]      rq_bus_r;
  logic      [QDEPTH-1:0]      rq_lost_r;
  logic      [  QPTR_W:0]      rq_head_r;
  logic      [  QPTR_W:0]      rq_tail_r;
  logic      [       7:0]      rq_beat_r;
  logic                        rq_full;
  logic                        rq_empty;
  logic      [QPTR_W-1:0]      rq_head_idx;
  logic                        rq_head_lost;

  logic                        ar_valid_r;
  axi_areq_t                   ar_r;
  logic      [ OUT_W-1:0]      rd_out_r;
  logic                        rd_push;
  logic                        rd_push_bus;
  logic                        rd_pop;
  logic                        r_fire_bus;
  logic                        r_fire_pipe;
  logic                        ar_fire_bus;
  logic                        rd_bus_done;

  assign rq_full = (rq_head_r[QPTR_W] != rq_tail_r[QPTR_W]) && (rq_head_r[QPTR_W-1:0] == rq_tail_r[QPTR_W-1:0]);
  assign rq_empty = rq_head_r == rq_tail_r;
  assign rq_head_idx = rq_head_r[QPTR_W-1:0];
  assign rq_head_lost = !rq_bus_r[rq_head_idx] || rq_lost_r[rq_head_idx];

  assign o_ar_ready = i_rst_n && !rq_full && !abandon &&
                      (quarantine_r || (!ar_valid_r && rd_out_r < OUT_W'(MAXI_OUTSTANDING)));
  assign rd_push = i_ar_valid && o_ar_ready;
  assign rd_push_bus = rd_push && !quarantine_r;
  assign o_ar_refused = rd_push && quarantine_r;
  assign ar_fire_bus = o_maxi_arvalid && i_maxi_arready;

  // responses for the memory pipe: abandoned and quarantined requests answer at once
  always_comb begin
    o_r_valid = 1'b0;
    o_r = '0;
    if (!rq_empty) begin
      if (rq_head_lost) begin
        o_r_valid   = 1'b1;
        o_r.err     = AXR_TIMEOUT;
        o_r.refused = !rq_bus_r[rq_head_idx];
        o_r.last  = rq_beat_r == rq_len_r[rq_head_idx];
      end else begin
        o_r_valid = rslot_valid && !quarantine_r;
        o_r.data  = rslot_data;
        o_r.err   = resp_to_err(rslot_resp);
        o_r.last  = rslot_last;
      end
    end
  end

  assign r_fire_pipe = o_r_valid && i_r_ready;
  assign rd_pop = r_fire_pipe && o_r.last;
  assign rslot_ready = quarantine_r || (!rq_empty && !rq_head_lost && i_r_ready);
  assign r_fire_bus = rslot_pop;
  assign rd_bus_done = r_fire_bus && rslot_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_head_r <= '0;
      rq_tail_r <= '0;
      rq_beat_r <= '0;
      rq_bus_r  <= '0;
      rq_lost_r <= '0;
    end else begin
      if (rd_push) begin
        rq_len_r[rq_tail_r[QPTR_W-1:0]] <= i_ar.len;
        rq_bus_r[rq_tail_r[QPTR_W-1:0]] <= !quarantine_r;
        rq_lost_r[rq_tail_r[QPTR_W-1:0]] <= 1'b0;
        rq_tail_r <= rq_tail_r + 1'b1;
      end
      if (abandon) begin
        rq_lost_r <= '1;
      end
      if (rd_pop) begin
        rq_head_r <= rq_head_r + 1'b1;
        rq_beat_r <= '0;
      end else if (r_fire_pipe) begin
        rq_beat_r <= rq_beat_r + 8'd1;
      end
    end
  end

  // address register, held until accepted whatever happens
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (rd_push_bus) begin
      ar_valid_r <= 1'b1;
    end else if (ar_fire_bus) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_push_bus) begin
      ar_r <= i_ar;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r <= '0;
    end else begin
      rd_out_r <= rd_out_r + OUT_W'(rd_push_bus) - OUT_W'(rd_bus_done);
    end
  end

  // writes

  // request queue as the memory pipe sees it: W routing and B responses
  logic      [QDEPTH-1:0][7:0] wq_len_r;
  logic      [QDEPTH-1:0]      wq_bus_r;
  logic      [QDEPTH-1:0]      wq_lost_r;
  logic      [QDEPTH-1:0]      wq_fill_r;
  logic      [  QPTR_W:0]      wq_head_r;
  logic      [  QPTR_W:0]      wq_tail_r;
  logic      [  QPTR_W:0]      wq_wptr_r;
  logic      [       7:0]      wq_wbeat_r;
  logic                        wq_full;
  logic                        wq_empty;
  logic                        wq_open;
  logic      [  QPTR_W:0]      wq_used;
  logic      [  QPTR_W:0]      wq_wahead;
  logic      [QPTR_W-1:0]      wq_head_idx;
  logic      [QPTR_W-1:0]      wq_widx;
  logic                        wq_wpending;
  logic                        wq_head_lost;
  logic                        wq_head_wdone;

  // bursts started on the bus whose W beats are still owed
  logic      [QDEPTH-1:0][7:0] bw_len_r;
  logic      [  QPTR_W:0]      bw_head_r;
  logic      [  QPTR_W:0]      bw_tail_r;
  logic      [       7:0]      bw_beat_r;
  logic                        bw_empty;
  logic      [QPTR_W-1:0]      bw_head_idx;

  logic                        aw_valid_r;
  axi_areq_t                   aw_r;
  logic                        w_valid_r;
  axi_wreq_t                   w_r;
  logic      [ OUT_W-1:0]      wr_out_r;
  logic                        wr_push;
  logic                        wr_push_bus;
  logic                        aw_fire_bus;
  logic                        w_fire_bus;
  logic                        w_fire_pipe;
  logic                        w_forward;
  logic                        w_fill;
  logic                        w_load;
  logic                        b_fire_bus;
  logic                        b_fire_pipe;

  // An abandoned or refused write is answered at once, so the W pointer can trail the head. A slot
  // is free again only once both have passed it.
  assign wq_used = wq_tail_r - wq_head_r;
  assign wq_wahead = wq_wptr_r - wq_head_r;
  assign wq_full = wq_used == (QPTR_W + 1)'(QDEPTH) || (wq_tail_r - wq_wptr_r) == (QPTR_W + 1)'(QDEPTH);
  assign wq_empty = wq_head_r == wq_tail_r;
  assign wq_open = !wq_empty || wq_wpending;
  assign wq_head_idx = wq_head_r[QPTR_W-1:0];
  assign wq_widx = wq_wptr_r[QPTR_W-1:0];
  assign wq_wpending = wq_wptr_r != wq_tail_r;
  assign wq_head_lost = !wq_bus_r[wq_head_idx] || wq_lost_r[wq_head_idx];
  assign wq_head_wdone = wq_wahead != '0 && wq_wahead <= wq_used;
  assign bw_empty = bw_head_r == bw_tail_r;
  assign bw_head_idx = bw_head_r[QPTR_W-1:0];

  assign o_aw_ready = i_rst_n && !wq_full && !abandon &&
                      (quarantine_r || (!aw_valid_r && wr_out_r < OUT_W'(MAXI_OUTSTANDING)));
  assign wr_push = i_aw_valid && o_aw_ready;
  assign wr_push_bus = wr_push && !quarantine_r;
  assign o_aw_refused = wr_push && quarantine_r;
  assign aw_fire_bus = o_maxi_awvalid && i_maxi_awready;
  assign w_fire_bus = o_maxi_wvalid && i_maxi_wready;

  // W beats from the pipe are forwarded for the bursts on the bus and dropped otherwise. After a
  // timeout or a watchdog abort the bus side pads every owed beat with zero strobes. After an
  // error alone the owed beats keep their data, because the target is still taking beats.
  assign w_forward = wq_wpending && wq_bus_r[wq_widx] && !wq_fill_r[wq_widx];
  assign w_load = !w_valid_r || w_fire_bus;
  assign o_w_ready = i_rst_n && wq_wpending && (!w_forward || (w_load && !bw_empty));
  assign w_fire_pipe = i_w_valid && o_w_ready;
  assign w_fill = quarantine_r && fill_r && !bw_empty && w_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (w_fire_pipe && w_forward) begin
      w_valid_r <= 1'b1;
    end else if (w_fill) begin
      w_valid_r <= 1'b1;
    end else if (w_fire_bus) begin
      w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_fire_pipe && w_forward) begin
      w_r <= i_w;
      w_r.last <= bw_beat_r == bw_len_r[bw_head_idx];
    end else if (w_fill) begin
      w_r.data <= '0;
      w_r.strb <= '0;
      w_r.last <= bw_beat_r == bw_len_r[bw_head_idx];
    end
  end

  logic bw_advance;
  logic bw_last;

  assign bw_advance = (w_fire_pipe && w_forward) || w_fill;
  assign bw_last = bw_beat_r == bw_len_r[bw_head_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bw_head_r <= '0;
      bw_tail_r <= '0;
      bw_beat_r <= '0;
    end else begin
      if (wr_push_bus) begin
        bw_len_r[bw_tail_r[QPTR_W-1:0]] <= i_aw.len;
        bw_tail_r <= bw_tail_r + 1'b1;
      end
      if (bw_advance) begin
        if (bw_last) begin
          bw_head_r <= bw_head_r + 1'b1;
          bw_beat_r <= '0;
        end else begin
          bw_beat_r <= bw_beat_r + 8'd1;
        end
      end
    end
  end

  // responses for the memory pipe; abandoned and refused writes answer at once, ahead of their beats
  always_comb begin
    o_b_valid   = 1'b0;
    o_b_err     = AXR_OKAY;
    o_b_refused = 1'b0;
    if (!wq_empty && wq_head_lost) begin
      o_b_valid   = 1'b1;
      o_b_err     = AXR_TIMEOUT;
      o_b_refused = !wq_bus_r[wq_head_idx];
    end else if (!wq_empty && wq_head_wdone) begin
      o_b_valid = bslot_valid && !quarantine_r;
      o_b_err   = resp_to_err(bslot_resp);
    end
  end

  assign b_fire_pipe = o_b_valid && i_b_ready;
  assign bslot_ready = (quarantine_r || (!wq_empty && wq_head_wdone && !wq_head_lost && i_b_ready));
  assign b_fire_bus = bslot_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_head_r  <= '0;
      wq_tail_r  <= '0;
      wq_wptr_r  <= '0;
      wq_wbeat_r <= '0;
      wq_bus_r   <= '0;
      wq_lost_r  <= '0;
      wq_fill_r  <= '0;
    end else begin
      if (wr_push) begin
        wq_len_r[wq_tail_r[QPTR_W-1:0]] <= i_aw.len;
        wq_bus_r[wq_tail_r[QPTR_W-1:0]] <= !quarantine_r;
        wq_lost_r[wq_tail_r[QPTR_W-1:0]] <= 1'b0;
        wq_fill_r[wq_tail_r[QPTR_W-1:0]] <= 1'b0;
        wq_tail_r <= wq_tail_r + 1'b1;
      end
      if (abandon) begin
        wq_lost_r <= '1;
      end
      if (abandon && abandon_fill) begin
        wq_fill_r <= '1;
      end
      if (w_fire_pipe) begin
        if (wq_wbeat_r == wq_len_r[wq_widx]) begin
          wq_wptr_r  <= wq_wptr_r + 1'b1;
          wq_wbeat_r <= '0;
        end else begin
          wq_wbeat_r <= wq_wbeat_r + 8'd1;
        end
      end
      if (b_fire_pipe) begin
        wq_head_r <= wq_head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (wr_push_bus) begin
      aw_valid_r <= 1'b1;
    end else if (aw_fire_bus) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_push_bus) begin
      aw_r <= i_aw;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_out_r <= '0;
    end else begin
      wr_out_r <= wr_out_r + OUT_W'(wr_push_bus) - OUT_W'(b_fire_bus);
    end
  end

  // timeout: AXI_TIMEOUT cycles without a handshake while a transaction is open

  logic        [     31:0] rd_timer_r;
  logic        [     31:0] wr_timer_r;
  logic                    rd_open;
  logic                    wr_open;
  logic                    rd_progress;
  logic                    wr_progress;
  logic        [OUT_W-1:0] wr_wait;
  logic signed [  OUT_W:0] wlast_r;
  logic                    w_oldest;

  assign rd_open = rd_out_r != '0 && !quarantine_r;
  // The read timer belongs to the oldest open read. An address handshake restarts it only when
  // that read is the only one open, because a younger read's handshake says nothing of the older
  // one's response. A beat restarts it on the bus, so a beat held in the response slot never
  // counts against the target.
  assign rd_progress = rslot_push || (ar_fire_bus && rd_out_r == OUT_W'(1));

  // The write timer belongs to the oldest write still waiting for its B on the bus, so a B held
  // in the response slot no longer counts. Its address handshake counts only when no other write
  // waits, and its W beats only while no waiting write has sent WLAST, because beats and
  // responses keep burst order. Owed beats keep the timer open after a B that came ahead of its
  // WLAST.
  assign wr_wait = wr_out_r - OUT_W'(bslot_count_r);
  assign wr_open = (wr_out_r > OUT_W'(bslot_count_r) || w_valid_r || !bw_empty) && !quarantine_r;
  assign w_oldest = wlast_r <= 0;
  assign wr_progress = bslot_push || (aw_fire_bus && wr_wait == OUT_W'(1)) ||
                       (w_fire_bus && w_oldest);

  // waiting writes that have sent WLAST, below zero after a B ahead of its WLAST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wlast_r <= '0;
    end else begin
      wlast_r <= wlast_r + (OUT_W + 1)'(w_fire_bus && o_maxi_wlast) - (OUT_W + 1)'(bslot_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !rd_open || rd_progress) begin
      rd_timer_r <= '0;
    end else if (rd_timer_r != '1) begin
      rd_timer_r <= rd_timer_r + 32'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !wr_open || wr_progress) begin
      wr_timer_r <= '0;
    end else if (wr_timer_r != '1) begin
      wr_timer_r <= wr_timer_r + 32'd1;
    end
  end

  // a handshake in the cycle the count runs out is too late, which keeps the bus inputs off the
  // channel readies and the abandon
  assign rd_timeout = rd_open && rd_timer_r >= i_ctrl.axi_timeout;
  assign wr_timeout = wr_open && wr_timer_r >= i_ctrl.axi_timeout;
  assign timeout = rd_timeout || wr_timeout;
  assign abandon = !quarantine_r && (timeout || (i_abort && (!rq_empty || wq_open)));
  assign abandon_fill = timeout || i_abort_fill;

  assign bus_quiet = rd_out_r == '0 && wr_out_r == '0 && !ar_valid_r && !aw_valid_r &&
                     !w_valid_r && bw_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quarantine_r <= 1'b0;
      fill_r       <= 1'b0;
    end else if (abandon) begin
      quarantine_r <= 1'b1;
      fill_r       <= abandon_fill;
    end else if (quarantine_r && bus_quiet) begin
      quarantine_r <= 1'b0;
      fill_r       <= 1'b0;
    end
  end

  // outputs

  assign o_maxi_arvalid = ar_valid_r && i_rst_n;
  assign o_maxi_arid = '0;
  assign o_maxi_araddr = ar_r.addr;
  assign o_maxi_arlen = ar_r.len;
  assign o_maxi_arsize = ar_r.size;
  assign o_maxi_arburst = BURST_INCR;
  assign o_maxi_arlock = 1'b0;
  assign o_maxi_arcache = 4'b0000;
  assign o_maxi_arprot = 3'b010;
  assign o_maxi_arqos = 4'd0;

  assign o_maxi_awvalid = aw_valid_r && i_rst_n;
  assign o_maxi_awid = '0;
  assign o_maxi_awaddr = aw_r.addr;
  assign o_maxi_awlen = aw_r.len;
  assign o_maxi_awsize = aw_r.size;
  assign o_maxi_awburst = BURST_INCR;
  assign o_maxi_awlock = 1'b0;
  assign o_maxi_awcache = 4'b0000;
  assign o_maxi_awprot = 3'b010;
  assign o_maxi_awqos = 4'd0;

  assign o_maxi_wvalid = w_valid_r && i_rst_n;
  assign o_maxi_wdata = w_r.data;
  assign o_maxi_wstrb = w_r.strb;
  assign o_maxi_wlast = w_r.last;

  assign o_quarantine = quarantine_r;
  assign o_idle = rq_empty && !wq_open && bus_quiet;
  assign o_evt_timeout = timeout && !quarantine_r;
  // a read and a write error can reach the pipe in one cycle: bit 0 read, bit 1 write
  assign o_evt_slverr = {
    b_fire_pipe && !wq_head_lost && o_b_err == AXR_SLVERR,
    r_fire_pipe && !rq_head_lost && o_r.err == AXR_SLVERR
  };
  assign o_evt_decerr = {
    b_fire_pipe && !wq_head_lost && o_b_err == AXR_DECERR,
    r_fire_pipe && !rq_head_lost && o_r.err == AXR_DECERR
  };

  logic unused;
  assign unused = ^{i_maxi_bid, i_maxi_rid, i_ctrl.posted_writes, i_ctrl.wdog_budget};

  // assertions

  // the proof tools read none of these; dv/formal/axi states each as one expression
`ifndef FORMAL
  property p_stable_ar;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_maxi_arvalid && !i_maxi_arready |=> o_maxi_arvalid && $stable(
        o_maxi_araddr
    ) && $stable(
        o_maxi_arlen
    ) && $stable(
        o_maxi_arsize
    );
  endproperty
  a_stable_ar :
  assert property (p_stable_ar);

  property p_stable_aw;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_maxi_awvalid && !i_maxi_awready |=> o_maxi_awvalid && $stable(
        o_maxi_awaddr
    ) && $stable(
        o_maxi_awlen
    ) && $stable(
        o_maxi_awsize
    );
  endproperty
  a_stable_aw :
  assert property (p_stable_aw);

  property p_stable_w;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_maxi_wvalid && !i_maxi_wready |=> o_maxi_wvalid && $stable(
        o_maxi_wdata
    ) && $stable(
        o_maxi_wstrb
    ) && $stable(
        o_maxi_wlast
    );
  endproperty
  a_stable_w :
  assert property (p_stable_w);

  property p_read_limit;
    @(posedge i_clk) disable iff (!i_rst_n) rd_out_r <= OUT_W'(MAXI_OUTSTANDING);
  endproperty
  a_read_limit :
  assert property (p_read_limit);

  property p_write_limit;
    @(posedge i_clk) disable iff (!i_rst_n) wr_out_r <= OUT_W'(MAXI_OUTSTANDING);
  endproperty
  a_write_limit :
  assert property (p_write_limit);

  property p_no_new_bus_in_quarantine;
    @(posedge i_clk) disable iff (!i_rst_n) quarantine_r |-> !rd_push_bus && !wr_push_bus;
  endproperty
  a_no_new_bus_in_quarantine :
  assert property (p_no_new_bus_in_quarantine);

  // in quarantine every request is answered at once, so no instruction waits on the bus
  property p_answer_in_quarantine;
    @(posedge i_clk) disable iff (!i_rst_n)
      quarantine_r |-> (rq_empty || o_r_valid) && (wq_empty || o_b_valid);
  endproperty
  a_answer_in_quarantine :
  assert property (p_answer_in_quarantine);

  // beats without strobes only after a timeout or a watchdog abort, never after an error alone
  property p_pad_after_fill;
    @(posedge i_clk) disable iff (!i_rst_n) o_maxi_wvalid && o_maxi_wstrb == '0 |-> fill_r;
  endproperty
  a_pad_after_fill :
  assert property (p_pad_after_fill);

  property p_refused_off_bus;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_refused || o_aw_refused) |-> quarantine_r && !rd_push_bus && !wr_push_bus;
  endproperty
  a_refused_off_bus :
  assert property (p_refused_off_bus);

  property p_unexpected_response;
    @(posedge i_clk) disable iff (!i_rst_n) rslot_valid |-> rd_out_r != '0;
  endproperty
  a_unexpected_response :
  assert property (p_unexpected_response);

  // signed compare, because wlast_r is below zero after a B ahead of its WLAST
  property p_wlast_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) int'(wlast_r) <= int'(wr_wait);
  endproperty
  a_wlast_waiting :
  assert property (p_wlast_waiting);

  // bus-side record of the write bursts, in the order their requests were taken
  logic [QDEPTH-1:0][7:0] sva_len_r;
  logic [  QPTR_W:0]      sva_taken_r;
  logic [  QPTR_W:0]      sva_sent_r;
  logic [  QPTR_W:0]      sva_wdone_r;
  logic [  QPTR_W:0]      sva_bdone_r;
  logic [       7:0]      sva_wbeat_r;
  logic [  QPTR_W:0]      sva_rd_open_r;
  logic [  QPTR_W:0]      sva_wlast_owed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_taken_r   <= '0;
      sva_sent_r    <= '0;
      sva_wdone_r   <= '0;
      sva_bdone_r   <= '0;
      sva_wbeat_r   <= '0;
      sva_rd_open_r <= '0;
    end else begin
      if (wr_push_bus) begin
        sva_len_r[sva_taken_r[QPTR_W-1:0]] <= i_aw.len;
        sva_taken_r <= sva_taken_r + 1'b1;
      end
      if (aw_fire_bus) sva_sent_r <= sva_sent_r + 1'b1;
      if (w_fire_bus) begin
        sva_wbeat_r <= o_maxi_wlast ? '0 : sva_wbeat_r + 8'd1;
        if (o_maxi_wlast) sva_wdone_r <= sva_wdone_r + 1'b1;
      end
      if (i_maxi_bvalid && o_maxi_bready) sva_bdone_r <= sva_bdone_r + 1'b1;
      sva_rd_open_r <= sva_rd_open_r + (QPTR_W + 1)'(ar_fire_bus) -
          (QPTR_W + 1)'(i_maxi_rvalid && o_maxi_rready && i_maxi_rlast);
    end
  end

  property p_aw_length;
    @(posedge i_clk) disable iff (!i_rst_n)
      aw_fire_bus |-> o_maxi_awlen == sva_len_r[sva_sent_r[QPTR_W-1:0]];
  endproperty
  a_aw_length :
  assert property (p_aw_length);

  // a burst carries exactly awlen + 1 beats, padded ones after a timeout or an abort too
  property p_w_beats;
    @(posedge i_clk) disable iff (!i_rst_n)
      w_fire_bus |-> sva_wdone_r != sva_taken_r &&
      o_maxi_wlast == (sva_wbeat_r == sva_len_r[sva_wdone_r[QPTR_W-1:0]]);
  endproperty
  a_w_beats :
  assert property (p_w_beats);

  property p_bus_reads_open;
    @(posedge i_clk) disable iff (!i_rst_n)
      sva_rd_open_r + (QPTR_W + 1)'(o_maxi_arvalid) <= (QPTR_W + 1)'(MAXI_OUTSTANDING);
  endproperty
  a_bus_reads_open :
  assert property (p_bus_reads_open);

  property p_bus_writes_open;
    @(posedge i_clk) disable iff (!i_rst_n)
      sva_sent_r - sva_bdone_r + (QPTR_W + 1)'(o_maxi_awvalid) <=
      (QPTR_W + 1)'(MAXI_OUTSTANDING);
  endproperty
  a_bus_writes_open :
  assert property (p_bus_writes_open);

  // A target may answer a write ahead of its WLAST, which the timer allows for. wlast_r then
  // stays below zero until that WLAST, by no more than the bursts taken whose WLAST is owed.
  assign sva_wlast_owed = sva_taken_r - sva_wdone_r;

  property p_wlast_owed;
    @(posedge i_clk) disable iff (!i_rst_n) -int'(wlast_r) <= int'(sva_wlast_owed);
  endproperty
  a_wlast_owed :
  assert property (p_wlast_owed);

  property p_idle_complete;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> sva_sent_r == sva_taken_r && sva_wdone_r == sva_taken_r &&
      sva_bdone_r == sva_taken_r && sva_wbeat_r == '0 && sva_rd_open_r == '0;
  endproperty
  a_idle_complete :
  assert property (p_idle_complete);
`endif

endmodule
