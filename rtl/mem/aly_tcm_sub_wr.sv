module aly_tcm_sub_wr
  import aly_pkg::*;
  import aly_tcm_sub_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input logic i_clk,
    input logic i_rst_n,

    // write address, data and response channels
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

    // merged words, one bank at a time
    output logic                   o_q_valid,
    output logic [      SEL_W-1:0] o_q_sel,
    output logic [     DATA_W-1:0] o_q_data,
    output logic [     STRB_W-1:0] o_q_strb,
    input  logic                   i_q_gnt,
    // the read data belongs to the read engine
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcm_rsp_t [TCM_BANKS-1:0] i_bank_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [TCM_BANKS-1:0] i_bank_held
);

  logic                               aw_valid_r;
  logic [  SAXI_ID_W-1:0]             aw_id_r;
  logic [   PA_WIDTH-1:0]             aw_addr_r;
  logic [            7:0]             aw_len_r;
  logic [            2:0]             aw_size_r;
  logic [            1:0]             aw_burst_r;
  logic                               aw_hs;
  logic                               w_valid;
  logic [     DATA_W-1:0]             w_data;
  logic [     STRB_W-1:0]             w_strb_in;
  logic                               w_last;
  logic                               w_in_hs;
  logic [     WBUF_W-1:0]             wbuf_data;
  logic [ WBUF_CNT_W-1:0]             wbuf_free;
  logic [ WBUF_CNT_W-1:0]             wbuf_count;

  // write transaction
  logic                               wr_busy_r;
  logic [  SAXI_ID_W-1:0]             wr_id_r;
  logic                               wr_decerr_r;
  logic [            1:0]             wr_size_r;
  logic [            1:0]             wr_burst_r;
  logic [     WRAP_W-1:0]             wr_wrap_r;
  logic [      OFF_W-1:0]             wbeat_addr_r;
  logic [    BEATS_W-1:0]             wbeat_left_r;
  logic [      OFF_W-1:0]             wbeat_next;
  logic                               w_word_final;
  logic                               w_hs;
  logic [     STRB_W-1:0]             w_strb;
  logic [     DATA_W-1:0]             w_merged_data;
  logic [     STRB_W-1:0]             w_merged_strb;
  logic                               w_push;
  logic [     DATA_W-1:0]             cw_data_r;
  logic [     STRB_W-1:0]             cw_strb_r;
  logic                               aw_acc;

  // write word queue
  logic                               q_valid_r;
  logic [      SEL_W-1:0]             q_sel_r;
  logic [     DATA_W-1:0]             q_data_r;
  logic [     STRB_W-1:0]             q_strb_r;
  logic                               q_gnt;
  logic [ INFLIGHT_W-1:0]             wr_inflight_r;
  logic [  TCM_BANKS-1:0]             wr_rsp_hit;
  logic                               wr_rsp;
  logic                               wr_rsp_err;
  logic                               wr_slverr_r;
  logic                               bvalid_r;
  logic                               b_hs;

  assign o_q_valid = q_valid_r;
  assign o_q_sel   = q_sel_r;
  assign o_q_data  = q_data_r;
  assign o_q_strb  = q_strb_r;
  assign q_gnt     = i_q_gnt;

  // write address channel, registered like the read address
  assign o_saxi_awready = i_rst_n && !aw_valid_r;
  assign aw_hs = i_saxi_awvalid && o_saxi_awready;
  assign aw_acc = aw_valid_r && !wr_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_hs) begin
      aw_valid_r <= 1'b1;
    end else if (aw_acc) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      aw_id_r    <= i_saxi_awid;
      aw_addr_r  <= i_saxi_awaddr;
      aw_len_r   <= i_saxi_awlen;
      aw_size_r  <= i_saxi_awsize;
      aw_burst_r <= i_saxi_awburst;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_id_r     <= '0;
      wr_decerr_r <= 1'b0;
    end else if (aw_acc) begin
      wr_id_r     <= aw_id_r;
      wr_decerr_r <= !in_range(aw_addr_r[PA_WIDTH-1:OFF_W], TCM_BASE[PA_WIDTH-1:OFF_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_acc) begin
      wr_size_r  <= clamp_size(aw_size_r);
      wr_burst_r <= aw_burst_r;
      wr_wrap_r  <= wrap_mask(aw_len_r, clamp_size(aw_size_r));
    end
  end

  // write beats combined per word
  assign wbeat_next = next_addr(wbeat_addr_r, wr_size_r, wr_burst_r, wr_wrap_r);
  assign w_word_final = wbeat_left_r == BEATS_W'(1'b1) ||
      wbeat_next[OFF_W-1:BYTE_W] != wbeat_addr_r[OFF_W-1:BYTE_W];

  // write beats pass a two-entry buffer, so WREADY comes from its count and a beat is taken
  // from a register, while a burst still moves one beat per cycle
  assign o_saxi_wready = i_rst_n && wbuf_free != '0;
  assign w_in_hs = i_saxi_wvalid && o_saxi_wready;

  aly_fifo #(
      .WIDTH(WBUF_W),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_push (w_in_hs),
      .i_data ({i_saxi_wdata, i_saxi_wstrb, i_saxi_wlast}),
      .i_pop_n(w_hs),
      .o_valid(w_valid),
      .o_data (wbuf_data),
      .o_count(wbuf_count),
      .o_free (wbuf_free)
  );

  assign {w_data, w_strb_in, w_last} = wbuf_data;
  assign w_hs = w_valid && wr_busy_r && wbeat_left_r != '0 &&
      (wr_decerr_r || !w_word_final || !q_valid_r || q_gnt);
  assign w_strb = w_strb_in & lane_mask(wbeat_addr_r[BYTE_W-1:0], wr_size_r);
  assign w_merged_data = merge(cw_data_r, w_data, w_strb);
  assign w_merged_strb = cw_strb_r | w_strb;
  assign w_push = w_hs && !wr_decerr_r && w_word_final && w_merged_strb != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbeat_left_r <= '0;
      cw_strb_r    <= '0;
      q_valid_r    <= 1'b0;
    end else begin
      if (aw_acc) begin
        wbeat_left_r <= BEATS_W'(aw_len_r) + BEATS_W'(1'b1);
        cw_strb_r    <= '0;
      end else if (w_hs) begin
        wbeat_left_r <= wbeat_left_r - BEATS_W'(1'b1);
        cw_strb_r    <= w_word_final ? '0 : w_merged_strb;
      end
      q_valid_r <= w_push || (q_valid_r && !q_gnt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_acc) begin
      wbeat_addr_r <= aw_addr_r[OFF_W-1:0];
    end else if (w_hs) begin
      wbeat_addr_r <= wbeat_next;
    end
    if (w_hs) begin
      cw_data_r <= w_merged_data;
    end
    if (w_push) begin
      q_sel_r  <= wbeat_addr_r[OFF_W-1:BYTE_W];
      q_data_r <= w_merged_data;
      q_strb_r <= w_merged_strb;
    end
  end

  // write responses
  always_comb begin
    wr_rsp_err = 1'b0;
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      wr_rsp_hit[b] = i_bank_rsp[b].valid && i_bank_rsp[b].we;
      wr_rsp_err    = wr_rsp_err | (wr_rsp_hit[b] && i_bank_rsp[b].err);
    end
  end

  assign wr_rsp = |wr_rsp_hit;
  assign b_hs   = o_saxi_bvalid && i_saxi_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r     <= 1'b0;
      wr_inflight_r <= '0;
      wr_slverr_r   <= 1'b0;
      bvalid_r      <= 1'b0;
    end else begin
      wr_inflight_r <= wr_inflight_r + INFLIGHT_W'(q_gnt) - INFLIGHT_W'(wr_rsp);
      if (aw_acc) begin
        wr_busy_r   <= 1'b1;
        wr_slverr_r <= 1'b0;
      end else begin
        if (wr_rsp_err) begin
          wr_slverr_r <= 1'b1;
        end
        if (b_hs) begin
          wr_busy_r <= 1'b0;
        end
      end
      if (b_hs) begin
        bvalid_r <= 1'b0;
      end else if (wr_busy_r && wbeat_left_r == '0 && !q_valid_r && wr_inflight_r == '0 &&
                   i_bank_held == '0) begin
        bvalid_r <= 1'b1;
      end
    end
  end

  assign o_saxi_bvalid = i_rst_n && bvalid_r;
  assign o_saxi_bid = wr_id_r;
  assign o_saxi_bresp = wr_decerr_r ? RESP_DECERR : wr_slverr_r ? RESP_SLVERR : RESP_OKAY;

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_saxi_awvalid && !o_saxi_awready |=> i_saxi_awvalid &&
      $stable(
      {i_saxi_awid, i_saxi_awaddr, i_saxi_awlen, i_saxi_awsize, i_saxi_awburst}
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_saxi_wvalid && !o_saxi_wready |=> i_saxi_wvalid &&
      $stable(
      {i_saxi_wdata, i_saxi_wstrb, i_saxi_wlast}
  ));

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_hs |-> w_last == (wbeat_left_r == BEATS_W'(1'b1)));

  a_wbuf_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wbuf_count != '0 && !wr_busy_r |=> wbuf_count >= $past(
      wbuf_count
  ));

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_valid_r && wr_busy_r |=> aw_valid_r && $stable(
      {aw_id_r, aw_addr_r, aw_len_r, aw_size_r, aw_burst_r}
  ));

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_saxi_bvalid && !i_saxi_bready |=> o_saxi_bvalid && $stable(
      {o_saxi_bid, o_saxi_bresp}
  ));

  a_one_write_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_rsp_hit));

  a_write_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_saxi_bvalid && !$past(
      o_saxi_bvalid
  ) |-> !q_valid_r && wr_inflight_r == '0 && $past(
      i_bank_held
  ) == '0);

endmodule
