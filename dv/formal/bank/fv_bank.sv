module fv_bank
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter  int unsigned BANKS       = 2,
    parameter  int unsigned DEPTH       = 2,
    parameter  int unsigned PUSH_N      = 2,
    parameter  int unsigned HOLD        = 2,
    parameter  int unsigned SLOT_PERIOD = 2,
    parameter  bit          MERGE       = 1'b0,
    parameter  bit          BOUND       = 1'b1,
    parameter  bit          ABORT       = 1'b1,
    parameter  bit          ERRORS      = 1'b1,
    parameter  bit          HELPERS     = 1'b0,
    parameter  bit          ORDERED     = 1'b0,
    parameter  bit          RETIRE      = 1'b0,
    localparam int unsigned PTR_W       = $clog2(DEPTH) + 1,
    localparam int unsigned BANK_W      = BANKS > 1 ? $clog2(BANKS) : 1,
    localparam int unsigned SLOT_W      = $clog2(SLOT_PERIOD),
    // element numbers of store words wrap at twice every word the queues and holds can keep
    localparam int unsigned ELEM_W      = $clog2(BANKS * (DEPTH + HOLD)) + 1,
    // A request waits for at most a read and a write of every word queued or held in every bank,
    // each held back by one subordinate slot and one write-back.
    localparam int unsigned ACCESS_COST = SLOT_PERIOD + 2,
    parameter  int unsigned MAX_AGE     = 2 * BANKS * (DEPTH + HOLD) * ACCESS_COST,
    localparam int unsigned AGE_W       = $clog2(MAX_AGE + 1)
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_flush,
    input logic                               i_drop,
    input logic                               i_drop_iq,
    input logic [PUSH_N-1:0]                  i_push_valid,
    input logic [PUSH_N-1:0][ BANK_W-1:0]     i_push_bank,
    input logic [PUSH_N-1:0]                  i_push_we,
    input logic [PUSH_N-1:0]                  i_push_full,
    input logic [PUSH_N-1:0]                  i_push_word,
    input logic [PUSH_N-1:0]                  i_push_iq,
    input logic [PUSH_N-1:0][ JOIN_W-1:0]     i_push_joined,
    input logic                               i_ordered,
    input logic                               i_push_go,
    input logic                               i_push_seal,
    input logic [ BANKS-1:0]                  i_sub_take,
    input logic [ BANKS-1:0]                  i_fill_stall,
    input logic [ BANKS-1:0]                  i_rsp_err,
    input logic                               i_track,
    input logic [$clog2(PUSH_N)-1:0]          i_track_slot
);

  logic       [BANKS-1:0][PTR_W-1:0] free;
  logic                              drop_busy;
  tcm_req_t   [BANKS-1:0]            tcm_req;
  logic       [BANKS-1:0]            tcm_ready;
  tcm_rsp_t   [BANKS-1:0]            tcm_rsp;
  load_rsp_t  [BANKS-1:0]            load_rsp;
  store_rsp_t [BANKS-1:0]            store_rsp;
  bank_push_t [PUSH_N-1:0]           push;
  logic       [PUSH_N-1:0]           push_ordered;
  logic       [IQ_IDX_W-1:0]         drop_iq;

  assign drop_iq = IQ_IDX_W'(i_drop_iq);

  aly_bank_queue #(
      .BANKS (BANKS),
      .DEPTH (DEPTH),
      .PUSH_N(PUSH_N),
      .HOLD  (HOLD)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_drop        (i_drop),
      .i_drop_iq     (drop_iq),
      .i_push        (push),
      .i_push_ordered(push_ordered),
      .i_push_go     (i_push_go),
      .i_push_seal   (i_push_seal),
      .o_free        (free),
      .o_tcm_req     (tcm_req),
      .i_tcm_ready   (tcm_ready),
      .i_tcm_rsp     (tcm_rsp),
      .o_load_rsp    (load_rsp),
      .o_store_rsp   (store_rsp),
      .o_drop_busy   (drop_busy)
  );

  // the load-store unit aborts one instruction at a time
  always_comb begin
    if (i_rst_n) assume (!(i_drop && drop_busy));
  end

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) started <= 1'b1;

  // Every store word of a run is ordered, or none is. An unordered word written ahead of an
  // ordered word that precedes it would take its place in the write sequence.
  logic ordered_r;

  always_ff @(posedge i_clk) ordered_r <= i_ordered;

  always_comb begin
    if (!started) assume (!i_rst_n);
    if (started) assume (i_ordered == ordered_r);
    if (ORDERED) assume (i_ordered);
    if (!ABORT) assume (!i_drop);
    if (!ERRORS) assume (i_rsp_err == '0);
  end

  // with BOUND a store that loses a word faults and is flushed before another store word is
  // pushed, so that the sequence of one store never runs past half its range
  logic faulted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      faulted_r <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (store_rsp[b].valid && (store_rsp[b].err || store_rsp[b].dropped)) faulted_r <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      if (BOUND && faulted_r) assume (!(i_push_valid[k] && i_push_we[k]));
    end
  end

  // with BOUND store words are pushed as the load-store unit pushes them: every store word
  // presented is taken, and none is presented while an abort keeps the queues busy
  always_comb begin
    if (BOUND && i_rst_n && |(i_push_valid & i_push_we)) assume (i_push_go && !drop_busy);
  end

  // With BOUND the store unit pushes another store word or seals the words pushed so far within
  // SEAL_WAIT cycles. A partial word whose read failed waits for that seal before it faults, so
  // an open store would hold it without end.
  localparam int unsigned SEAL_WAIT = 2;
  logic [1:0] open_r;
  logic       store_pushed;

  assign store_pushed = i_push_go && !i_flush && |(i_push_valid & i_push_we);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_push_seal || store_pushed) begin
      open_r <= '0;
    end else if (open_r != 2'(SEAL_WAIT)) begin
      open_r <= open_r + 1'b1;
    end
  end

  always_comb begin
    if (BOUND && i_rst_n && open_r == 2'(SEAL_WAIT)) assume (i_push_seal);
  end

  // banks: the subordinate port takes bank b only in cycles t mod SLOT_PERIOD = b, and a partial
  // write holds its bank for its write-back, one cycle later when the slot was taken
  logic     [SLOT_W-1:0] slot_r;
  logic     [ BANKS-1:0] fill_r;
  logic     [ BANKS-1:0] dirty_r;
  logic     [ BANKS-1:0] gnt;
  logic     [ BANKS-1:0] taken;
  tcm_rsp_t [ BANKS-1:0] pipe_r;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      taken[b]     = i_sub_take[b] && slot_r == SLOT_W'(b % SLOT_PERIOD);
      tcm_ready[b] = i_rst_n && !taken[b] && !(fill_r[b] && i_fill_stall[b]) && !dirty_r[b];
      gnt[b]       = tcm_req[b].valid && tcm_ready[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r  <= '0;
      fill_r  <= '0;
      dirty_r <= '0;
      pipe_r  <= '0;
      tcm_rsp <= '0;
    end else begin
      slot_r <= slot_r == SLOT_W'(SLOT_PERIOD - 1) ? '0 : slot_r + 1'b1;
      for (int unsigned b = 0; b < BANKS; b++) begin
        fill_r[b]       <= gnt[b] && tcm_req[b].we && tcm_req[b].wstrb != 8'hff;
        dirty_r[b]      <= fill_r[b] && i_fill_stall[b] && taken[b];
        pipe_r[b]       <= '0;
        pipe_r[b].valid <= gnt[b];
        pipe_r[b].we    <= tcm_req[b].we;
        pipe_r[b].id    <= tcm_req[b].id;
        pipe_r[b].err   <= i_rsp_err[b];
        tcm_rsp[b]      <= pipe_r[b];
      end
    end
  end

  // pushes: only the fields the queue looks at are free, a store word carries its element number
  // in its data, and one tracked request carries a marker in its word address and its record
  logic [ELEM_W-1:0] push_seq_r;
  logic [ELEM_W-1:0] expect_r;

  always_comb begin
    logic [ELEM_W-1:0] seq;
    seq = push_seq_r;
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      logic marked;
      marked                      = i_track && i_track_slot == k;
      push[k]                     = '0;
      push[k].valid               = i_push_valid[k];
      push[k].bank                = TCM_BANK_W'(i_push_bank[k]);
      push[k].req.we              = i_push_we[k];
      push[k].req.word[0]         = i_push_word[k];
      push[k].req.word[1]         = marked;
      push[k].req.wstrb           = i_push_full[k] ? 8'hff : 8'h0f;
      push[k].req.wdata[ELEM_W]   = i_ordered;
      push[k].req.wdata[ELEM_W-1:0] = seq;
      push[k].req.meta.iq         = IQ_IDX_W'(i_push_iq[k]);
      push[k].req.meta.joined     = MERGE ? i_push_joined[k] : '0;
      push[k].req.meta.addr[0]    = marked;
      push_ordered[k]             = i_ordered && i_push_we[k];
      if (i_push_valid[k] && push_ordered[k]) seq = seq + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [PTR_W:0] count;
      count = '0;
      for (int unsigned k = 0; k < PUSH_N; k++) begin
        if (i_push_valid[k] && i_push_bank[k] == BANK_W'(b)) count = count + 1'b1;
      end
      assume (!i_rst_n || count <= {1'b0, free[b]});
    end
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      if (i_push_valid[k]) assume (i_push_bank[k] < BANK_W'(BANKS) || BANKS == (1 << BANK_W));
    end
  end

  // without MERGE two store words in a row to one bank differ, so every write carries the
  // element number of its own data; with MERGE a write may carry several elements and only
  // the queue's own commit-point assertions judge the order
  logic [BANKS-1:0] last_word_r;
  logic [BANKS-1:0] last_word;

  always_comb begin
    last_word = last_word_r;
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (i_push_valid[k] && push[k].req.we && i_push_bank[k] == BANK_W'(b)) begin
          if (!MERGE) assume (i_push_word[k] != last_word[b]);
          last_word[b] = i_push_word[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_word_r <= '1;
    end else if (i_push_go && !i_flush) begin
      last_word_r <= last_word;
    end
  end

  // ordered elements are granted in element order, several in a cycle only as a run
  logic [BANKS-1:0]             ord_gnt;
  logic [BANKS-1:0][ELEM_W-1:0] ord_off;
  logic [ELEM_W-1:0]            ord_gnt_count;

  always_comb begin
    ord_gnt_count = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      ord_gnt[b] = gnt[b] && tcm_req[b].we && tcm_req[b].wdata[ELEM_W];
      ord_off[b] = tcm_req[b].wdata[ELEM_W-1:0] - expect_r;
      if (ord_gnt[b]) ord_gnt_count = ord_gnt_count + 1'b1;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_ordered
    always_ff @(posedge i_clk) begin
      if (i_rst_n && !MERGE && ord_gnt[b]) ordered_in_order_a : assert (ord_off[b] < ord_gnt_count);
    end

    for (genvar c = 0; c < b; c++) begin : g_pair
      always_ff @(posedge i_clk) begin
        if (i_rst_n && !MERGE && ord_gnt[b] && ord_gnt[c]) begin
          ordered_distinct_a : assert (ord_off[b] != ord_off[c]);
        end
      end
    end
  end

  logic [ELEM_W-1:0] ord_push_count;

  always_comb begin
    ord_push_count = '0;
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      if (i_push_valid[k] && push_ordered[k]) ord_push_count = ord_push_count + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_seq_r <= '0;
      expect_r   <= '0;
    end else begin
      expect_r <= expect_r + ord_gnt_count;
      if (i_flush) begin
        push_seq_r <= expect_r + ord_gnt_count;
      end else if (i_push_go) begin
        push_seq_r <= push_seq_r + ord_push_count;
      end
    end
  end

  // the tracked request: granted exactly once, or dropped and reported once, or flushed
  // before its grant, and never left behind
  logic                  tracked_r;
  logic                  pending_r;
  logic                  granted_r;
  logic                  dropped_r;
  logic                  answered_r;
  logic                  dead_r;
  logic                  track_we_r;
  logic                  track_iq_r;
  logic [    BANK_W-1:0] track_bank_r;
  logic [     AGE_W-1:0] age_r;
  logic                  track_now;
  logic [     BANKS-1:0] marked_gnt;
  logic [     BANKS-1:0] marked_rsp;
  logic [     BANKS-1:0] marked_drop;
  logic [     BANKS-1:0] marked_cut;

  assign track_now = i_rst_n && i_track && i_push_go && !i_flush && !tracked_r &&
      i_push_valid[i_track_slot];

  always_comb begin
    if (i_track) assume (track_now);
    for (int unsigned b = 0; b < BANKS; b++) begin
      marked_gnt[b]  = gnt[b] && tcm_req[b].addr[1] && tcm_req[b].we == track_we_r;
      marked_rsp[b]  = (load_rsp[b].valid && !load_rsp[b].dropped && load_rsp[b].meta.addr[0]) ||
          (store_rsp[b].valid && !store_rsp[b].dropped && !store_rsp[b].err &&
           store_rsp[b].meta.addr[0]);
      marked_drop[b] = load_rsp[b].valid && load_rsp[b].dropped && load_rsp[b].meta.addr[0];
      // a store word that ends unperformed, by its own read error or a cut before it
      marked_cut[b]  = store_rsp[b].valid && (store_rsp[b].dropped || store_rsp[b].err) &&
          store_rsp[b].meta.addr[0];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_marked
    always_ff @(posedge i_clk) begin
      if (i_rst_n && marked_gnt[b]) begin
        granted_once_a : assert (pending_r && !dropped_r && track_bank_r == BANK_W'(b));
      end
      if (i_rst_n && marked_rsp[b]) begin
        answered_once_a : assert ((granted_r || (|marked_gnt)) && !answered_r && !dead_r);
      end
      if (i_rst_n && marked_drop[b]) dropped_once_a : assert (dropped_r && pending_r);
      if (i_rst_n && marked_cut[b]) cut_once_a : assert (track_we_r && pending_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && BOUND && pending_r) grant_bound_a : assert (age_r < AGE_W'(MAX_AGE));
    if (i_rst_n && BOUND && granted_r && !answered_r && !dead_r) begin
      answer_bound_a : assert (age_r < AGE_W'(MAX_AGE));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r  <= 1'b0;
      pending_r  <= 1'b0;
      granted_r  <= 1'b0;
      dropped_r  <= 1'b0;
      answered_r <= 1'b0;
      dead_r     <= 1'b0;
      age_r      <= '0;
    end else begin
      if ((pending_r || (granted_r && !answered_r && !dead_r)) && age_r != AGE_W'(MAX_AGE)) begin
        age_r <= age_r + 1'b1;
      end
      if (|marked_gnt) begin
        pending_r <= 1'b0;
        granted_r <= 1'b1;
        age_r     <= '0;
      end
      if (|marked_drop || |marked_cut) pending_r <= 1'b0;
      if (|marked_rsp) answered_r <= 1'b1;
      if (i_drop && !i_flush && pending_r && !(|marked_gnt) && !track_we_r &&
          track_iq_r == i_drop_iq) begin
        dropped_r <= 1'b1;
      end
      if (i_flush) begin
        if (pending_r && !(|marked_gnt)) pending_r <= 1'b0;
        if (granted_r || (|marked_gnt)) dead_r <= !(answered_r || (|marked_rsp));
      end
      if (track_now) begin
        tracked_r    <= 1'b1;
        pending_r    <= 1'b1;
        age_r        <= '0;
        track_we_r   <= push[i_track_slot].req.we;
        track_iq_r   <= i_push_iq[i_track_slot];
        track_bank_r <= i_push_bank[i_track_slot];
      end
    end
  end

`include "fv_bank_inv.svh"

endmodule
