module aly_tcm_sub_rd
  import aly_pkg::*;
  import aly_tcm_sub_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input logic i_clk,
    input logic i_rst_n,

    // read address and data channels
    input  logic                   i_saxi_arvalid,
    output logic                   o_saxi_arready,
    input  logic [  SAXI_ID_W-1:0] i_saxi_arid,
    input  logic [   PA_WIDTH-1:0] i_saxi_araddr,
    input  logic [            7:0] i_saxi_arlen,
    input  logic [            2:0] i_saxi_arsize,
    input  logic [            1:0] i_saxi_arburst,
    output logic                   o_saxi_rvalid,
    input  logic                   i_saxi_rready,
    output logic [  SAXI_ID_W-1:0] o_saxi_rid,
    output logic [SAXI_DATA_W-1:0] o_saxi_rdata,
    output logic [            1:0] o_saxi_rresp,
    output logic                   o_saxi_rlast,

    // word reads, one bank at a time
    output logic                   o_rq_valid,
    output logic [      OFF_W-1:0] o_rq_addr,
    input  logic                   i_rq_gnt,
    // the write responses belong to the write engine
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcm_rsp_t [TCM_BANKS-1:0] i_bank_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic                               ar_valid_r;
  logic [  SAXI_ID_W-1:0]             ar_id_r;
  logic [   PA_WIDTH-1:0]             ar_addr_r;
  logic [            7:0]             ar_len_r;
  logic [            2:0]             ar_size_r;
  logic [            1:0]             ar_burst_r;
  logic                               ar_hs;

  // read transaction
  logic                               rd_busy_r;
  logic [  SAXI_ID_W-1:0]             rd_id_r;
  logic                               rd_decerr_r;
  logic [            1:0]             rd_size_r;
  logic [            1:0]             rd_burst_r;
  logic [     WRAP_W-1:0]             rd_wrap_r;
  logic                               ar_acc;

  // read request walker
  logic [      OFF_W-1:0]             rq_addr_r;
  logic [      OFF_W-1:0]             rq_addr_nxt;
  logic [    BEATS_W-1:0]             rq_left_r;
  logic [    BEATS_W-1:0]             rq_left_nxt;
  logic                               rq_need_r;
  logic                               rq_need_nxt;
  logic                               rq_valid_r;
  logic [      OFF_W-1:0]             rq_next;
  logic                               rq_next_need;
  logic                               rq_gnt;
  logic                               rq_step;
  logic [RFIFO_CNT_W-1:0]             rd_occ_r;
  logic [RFIFO_CNT_W-1:0]             rd_occ_nxt;

  // read beat walker and word buffer
  logic [      OFF_W-1:0]             rb_addr_r;
  logic [    BEATS_W-1:0]             rb_left_r;
  logic [      OFF_W-1:0]             rb_next;
  logic                               rb_next_need;
  logic [RFIFO_DEPTH-1:0][DATA_W-1:0] rf_data_r;
  logic [RFIFO_DEPTH-1:0]             rf_err_r;
  logic [RFIFO_PTR_W-1:0]             rf_wr_ptr_r;
  logic [RFIFO_PTR_W-1:0]             rf_rd_ptr_r;
  logic [RFIFO_CNT_W-1:0]             rf_count_r;
  logic [  TCM_BANKS-1:0]             rd_rsp_hit;
  logic                               rf_push;
  logic [     DATA_W-1:0]             rf_push_data;
  logic                               rf_push_err;
  logic                               rf_pop;
  logic                               r_hs;
  logic                               beat_valid;
  logic [     DATA_W-1:0]             beat_data;
  logic [            1:0]             beat_resp;
  logic                               beat_last;
  logic                               r_out_hs;
  logic [     RBUF_W-1:0]             rbuf_data;
  logic [ RBUF_CNT_W-1:0]             rbuf_free;
  logic [ RBUF_CNT_W-1:0]             rbuf_count;
  logic                               rbuf_valid;

  assign o_rq_valid = rq_valid_r;
  assign o_rq_addr  = rq_addr_r;
  assign rq_gnt     = i_rq_gnt;

  // read address channel
  // the port's inputs arrive late in the cycle, so the address is registered before any decode
  // and a burst starts one cycle after its handshake
  assign o_saxi_arready = i_rst_n && !ar_valid_r;
  assign ar_hs          = i_saxi_arvalid && o_saxi_arready;
  assign ar_acc         = ar_valid_r && !rd_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_hs) begin
      ar_valid_r <= 1'b1;
    end else if (ar_acc) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_hs) begin
      ar_id_r    <= i_saxi_arid;
      ar_addr_r  <= i_saxi_araddr;
      ar_len_r   <= i_saxi_arlen;
      ar_size_r  <= i_saxi_arsize;
      ar_burst_r <= i_saxi_arburst;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_id_r     <= '0;
      rd_decerr_r <= 1'b0;
    end else if (ar_acc) begin
      rd_id_r     <= ar_id_r;
      rd_decerr_r <= !in_range(ar_addr_r[PA_WIDTH-1:OFF_W], TCM_BASE[PA_WIDTH-1:OFF_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_acc) begin
      rd_size_r  <= clamp_size(ar_size_r);
      rd_burst_r <= ar_burst_r;
      rd_wrap_r  <= wrap_mask(ar_len_r, clamp_size(ar_size_r));
    end
  end

  // one read per word, shared by its narrow beats
  assign rq_next = next_addr(rq_addr_r, rd_size_r, rd_burst_r, rd_wrap_r);
  assign rq_next_need = rd_burst_r == BURST_FIXED ||
      rq_next[OFF_W-1:BYTE_W] != rq_addr_r[OFF_W-1:BYTE_W];
  assign rq_step = rq_left_r != '0 && (!rq_need_r || rq_gnt);
  assign rd_occ_nxt = rd_occ_r + RFIFO_CNT_W'(rq_gnt) - RFIFO_CNT_W'(rf_pop);

  always_comb begin
    rq_addr_nxt = rq_addr_r;
    rq_left_nxt = rq_left_r;
    rq_need_nxt = rq_need_r;
    if (ar_acc) begin
      rq_addr_nxt = ar_addr_r[OFF_W-1:0];
      rq_left_nxt = in_range(ar_addr_r[PA_WIDTH-1:OFF_W], TCM_BASE[PA_WIDTH-1:OFF_W]) ? BEATS_W'(ar_len_r) + BEATS_W'(1'b1) :
          '0;
      rq_need_nxt = 1'b1;
    end else if (rq_step) begin
      rq_addr_nxt = rq_next;
      rq_left_nxt = rq_left_r - BEATS_W'(1'b1);
      rq_need_nxt = rq_next_need;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_left_r  <= '0;
      rq_valid_r <= 1'b0;
      rd_occ_r   <= '0;
    end else begin
      rq_left_r  <= rq_left_nxt;
      rq_valid_r <= rq_left_nxt != '0 && rq_need_nxt && rd_occ_nxt < RFIFO_CNT_W'(RFIFO_DEPTH);
      rd_occ_r   <= rd_occ_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rq_addr_r <= rq_addr_nxt;
    rq_need_r <= rq_need_nxt;
  end

  // read words returning from the banks
  always_comb begin
    rf_push_data = '0;
    rf_push_err  = 1'b0;
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      rd_rsp_hit[b] = i_bank_rsp[b].valid && !i_bank_rsp[b].we;
      if (rd_rsp_hit[b]) begin
        rf_push_data = rf_push_data | i_bank_rsp[b].rdata;
        rf_push_err  = rf_push_err | i_bank_rsp[b].err;
      end
    end
  end

  assign rf_push = |rd_rsp_hit;

  // read data channel
  assign rb_next = next_addr(rb_addr_r, rd_size_r, rd_burst_r, rd_wrap_r);
  assign rb_next_need = rd_burst_r == BURST_FIXED ||
      rb_next[OFF_W-1:BYTE_W] != rb_addr_r[OFF_W-1:BYTE_W];
  // read beats leave through a two-entry buffer, so RREADY reaches only the buffer's count and
  // a burst still moves one beat per cycle
  assign beat_valid = rd_busy_r && (rd_decerr_r || rf_count_r != '0);
  assign beat_data = rd_decerr_r ? '0 : rf_data_r[rf_rd_ptr_r];
  assign beat_last = rb_left_r == BEATS_W'(1'b1);
  assign beat_resp = rd_decerr_r ? RESP_DECERR : rf_err_r[rf_rd_ptr_r] ? RESP_SLVERR : RESP_OKAY;
  assign r_hs = beat_valid && rbuf_free != '0;
  assign r_out_hs = o_saxi_rvalid && i_saxi_rready;

  aly_fifo #(
      .WIDTH(RBUF_W),
      .DEPTH(RBUF_DEPTH)
  ) u_rbuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (r_hs),
      .i_data ({rd_id_r, beat_data, beat_resp, beat_last}),
      .i_pop_n(r_out_hs),
      .o_valid(rbuf_valid),
      .o_data (rbuf_data),
      .o_count(rbuf_count),
      .o_free (rbuf_free)
  );

  assign o_saxi_rvalid = i_rst_n && rbuf_valid;
  assign {o_saxi_rid, o_saxi_rdata, o_saxi_rresp, o_saxi_rlast} = rbuf_data;
  assign rf_pop = r_hs && !rd_decerr_r && (rb_left_r == BEATS_W'(1'b1) || rb_next_need);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r   <= 1'b0;
      rb_left_r   <= '0;
      rf_wr_ptr_r <= '0;
      rf_rd_ptr_r <= '0;
      rf_count_r  <= '0;
    end else begin
      if (ar_acc) begin
        rd_busy_r <= 1'b1;
        rb_left_r <= BEATS_W'(ar_len_r) + BEATS_W'(1'b1);
      end else if (r_hs) begin
        rd_busy_r <= rb_left_r != BEATS_W'(1'b1);
        rb_left_r <= rb_left_r - BEATS_W'(1'b1);
      end
      if (rf_push) begin
        rf_wr_ptr_r <= rf_wr_ptr_r + RFIFO_PTR_W'(1'b1);
      end
      if (rf_pop) begin
        rf_rd_ptr_r <= rf_rd_ptr_r + RFIFO_PTR_W'(1'b1);
      end
      rf_count_r <= rf_count_r + RFIFO_CNT_W'(rf_push) - RFIFO_CNT_W'(rf_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_acc) begin
      rb_addr_r <= ar_addr_r[OFF_W-1:0];
    end else if (r_hs) begin
      rb_addr_r <= rb_next;
    end
    if (rf_push) begin
      rf_data_r[rf_wr_ptr_r] <= rf_push_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rf_err_r <= '0;
    end else if (rf_push) begin
      rf_err_r[rf_wr_ptr_r] <= rf_push_err;
    end
  end

  // manager holds a request until it is taken
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_saxi_arvalid && !o_saxi_arready |=> i_saxi_arvalid &&
      $stable(
      {i_saxi_arid, i_saxi_araddr, i_saxi_arlen, i_saxi_arsize, i_saxi_arburst}
  ));

  // a buffered beat waits only for its burst, and read beats enter their buffer only with room
  a_rbuf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_hs |-> rbuf_count < RBUF_CNT_W'(RBUF_DEPTH) || r_out_hs);

  // a registered address waits only for the burst before it
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_valid_r && rd_busy_r |=> ar_valid_r && $stable(
      {ar_id_r, ar_addr_r, ar_len_r, ar_size_r, ar_burst_r}
  ));

  // own responses hold until taken
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_saxi_rvalid && !i_saxi_rready |=> o_saxi_rvalid &&
      $stable(
      {o_saxi_rid, o_saxi_rdata, o_saxi_rresp, o_saxi_rlast}
  ));

  // word buffer and slot accounting
  a_rf_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rf_push |-> rf_count_r < RFIFO_CNT_W'(RFIFO_DEPTH) || rf_pop);

  a_rf_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rf_pop |-> rf_count_r != '0);

  a_rd_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_occ_r <= RFIFO_CNT_W'(RFIFO_DEPTH) && rf_count_r <= rd_occ_r);

  a_one_read_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_rsp_hit));

endmodule
