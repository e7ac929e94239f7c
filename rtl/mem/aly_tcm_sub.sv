module aly_tcm_sub
  import aly_pkg::*;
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

  localparam int unsigned OFF_W = TCM_AW;
  localparam int unsigned BYTE_W = 3;
  localparam int unsigned SEL_W = OFF_W - BYTE_W;
  localparam int unsigned DATA_W = SAXI_DATA_W;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEATS_W = 9;
  localparam int unsigned WRAP_W = 11;
  localparam int unsigned RFIFO_DEPTH = 4;
  localparam int unsigned RFIFO_PTR_W = 2;
  localparam int unsigned RFIFO_CNT_W = 3;
  localparam int unsigned INFLIGHT_W = 2;
  localparam int unsigned WAIT_W = 16;
  localparam int unsigned WBUF_DEPTH = 2;
  localparam int unsigned WBUF_W = DATA_W + STRB_W + 1;
  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);
  localparam int unsigned RBUF_DEPTH = 2;
  localparam int unsigned RBUF_W = SAXI_ID_W + DATA_W + 2 + 1;
  localparam int unsigned RBUF_CNT_W = $clog2(RBUF_DEPTH + 1);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // sizes above the bus width are taken as 8 bytes
  function automatic logic [1:0] clamp_size(input logic [2:0] size);
    return size > 3'd3 ? 2'd3 : size[1:0];
  endfunction

  function automatic logic [WRAP_W-1:0] wrap_mask(input logic [7:0] len, input logic [1:0] size);
    return (WRAP_W'(len) << size) | ~(WRAP_W'('1) << size);
  endfunction

  function automatic logic [OFF_W-1:0] next_addr(input logic [OFF_W-1:0] addr,
                                                 input logic [1:0] size, input logic [1:0] burst,
                                                 input logic [WRAP_W-1:0] wrap);
    logic [OFF_W-1:0] low;
    logic [OFF_W-1:0] incr;
    logic [OFF_W-1:0] wrap_ext;
    low      = ~(OFF_W'('1) << size);
    incr     = (addr & ~low) + (low + OFF_W'(1'b1));
    wrap_ext = OFF_W'(wrap);
    if (burst == BURST_FIXED) begin
      return addr;
    end else if (burst == BURST_WRAP) begin
      return (addr & ~wrap_ext) | (incr & wrap_ext);
    end
    return incr;
  endfunction

  // byte lanes from the address to the end of its size container
  function automatic logic [STRB_W-1:0] lane_mask(input logic [BYTE_W-1:0] byte_sel,
                                                  input logic [1:0] size);
    logic [BYTE_W-1:0] last;
    logic [STRB_W-1:0] mask;
    last = byte_sel | ~(BYTE_W'('1) << size);
    for (int unsigned i = 0; i < STRB_W; i++) begin
      mask[i] = BYTE_W'(i) >= byte_sel && BYTE_W'(i) <= last;
    end
    return mask;
  endfunction

  function automatic logic in_range(input logic [PA_WIDTH-1:OFF_W] addr_high);
    return addr_high == TCM_BASE[PA_WIDTH-1:OFF_W];
  endfunction

  function automatic logic [DATA_W-1:0] merge(input logic [DATA_W-1:0] base,
                                              input logic [DATA_W-1:0] update,
                                              input logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] result;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      result[8*i+:8] = strb[i] ? update[8*i+:8] : base[8*i+:8];
    end
    return result;
  endfunction

  // port registers and buffers
  logic                               ar_valid_r;
  logic [  SAXI_ID_W-1:0]             ar_id_r;
  logic [   PA_WIDTH-1:0]             ar_addr_r;
  logic [            7:0]             ar_len_r;
  logic [            2:0]             ar_size_r;
  logic [            1:0]             ar_burst_r;
  logic                               ar_hs;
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
      rd_decerr_r <= !in_range(ar_addr_r[PA_WIDTH-1:OFF_W]);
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
      rq_left_nxt = in_range(ar_addr_r[PA_WIDTH-1:OFF_W]) ? BEATS_W'(ar_len_r) + BEATS_W'(1'b1) :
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
      wr_decerr_r <= !in_range(aw_addr_r[PA_WIDTH-1:OFF_W]);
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

  // bank requests, the engines alternate on a shared bank
  assign rq_bank = rq_addr_r[BYTE_W+:TCM_BANK_W];
  assign q_bank = q_sel_r[TCM_BANK_W-1:0];
  assign collide = rq_valid_r && q_valid_r && rq_bank == q_bank;
  assign pick_write = q_valid_r && (!collide || prio_write_r);
  assign rq_gnt = rq_valid_r && !(collide && pick_write) && i_bank_gnt[rq_bank];
  assign q_gnt = pick_write && i_bank_gnt[q_bank];

  always_comb begin
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      o_bank_req[b] = '0;
      if (pick_write && q_bank == TCM_BANK_W'(b)) begin
        o_bank_req[b].valid = 1'b1;
        o_bank_req[b].we    = 1'b1;
        o_bank_req[b].addr  = q_sel_r[SEL_W-1:TCM_BANK_W];
        o_bank_req[b].wdata = q_data_r;
        o_bank_req[b].wstrb = q_strb_r;
      end else if (rq_valid_r && rq_bank == TCM_BANK_W'(b)) begin
        o_bank_req[b].valid = 1'b1;
        o_bank_req[b].addr  = rq_addr_r[OFF_W-1:BYTE_W+TCM_BANK_W];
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
      if (rq_gnt || !rq_valid_r) begin
        rq_wait_r <= '0;
      end else if (rq_wait_r != '1) begin
        rq_wait_r <= rq_wait_r + WAIT_W'(1'b1);
      end
      if (q_gnt || !q_valid_r) begin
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

  // manager holds a request until it is taken
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_saxi_arvalid && !o_saxi_arready |=> i_saxi_arvalid &&
      $stable(
      {i_saxi_arid, i_saxi_araddr, i_saxi_arlen, i_saxi_arsize, i_saxi_arburst}
  ));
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

  // a buffered beat waits only for its burst, and read beats enter their buffer only with room
  a_rbuf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_hs |-> rbuf_count < RBUF_CNT_W'(RBUF_DEPTH) || r_out_hs);
  a_wbuf_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wbuf_count != '0 && !wr_busy_r |=> wbuf_count >= $past(
      wbuf_count
  ));

  // a registered address waits only for the burst before it
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_valid_r && rd_busy_r |=> ar_valid_r && $stable(
      {ar_id_r, ar_addr_r, ar_len_r, ar_size_r, ar_burst_r}
  ));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_valid_r && wr_busy_r |=> aw_valid_r && $stable(
      {aw_id_r, aw_addr_r, aw_len_r, aw_size_r, aw_burst_r}
  ));

  // own responses hold until taken
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_saxi_rvalid && !i_saxi_rready |=> o_saxi_rvalid &&
      $stable(
      {o_saxi_rid, o_saxi_rdata, o_saxi_rresp, o_saxi_rlast}
  ));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_saxi_bvalid && !i_saxi_bready |=> o_saxi_bvalid && $stable(
      {o_saxi_bid, o_saxi_bresp}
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
  a_one_write_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_rsp_hit));
  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_bank_gnt));
  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_gnt & ~bank_req_valid) == '0);
  a_write_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_saxi_bvalid && !$past(
      o_saxi_bvalid
  ) |-> !q_valid_r && wr_inflight_r == '0 && $past(
      i_bank_held
  ) == '0);

endmodule
