module aly_bank_queue
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter  int unsigned BANKS  = TCM_BANKS,
    parameter  int unsigned DEPTH  = BQ_DEPTH,
    parameter  int unsigned PUSH_N = AGU_SLOTS,
    parameter  int unsigned HOLD   = HOLD_WORDS,
    localparam int unsigned IDX_W  = $clog2(DEPTH),
    localparam int unsigned PTR_W  = IDX_W + 1,
    localparam int unsigned SEQ_W  = $clog2(BANKS * (DEPTH + HOLD)) + 2
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_drop,
    input  logic       [IQ_IDX_W-1:0]            i_drop_iq,
    output logic                                 o_drop_busy,
    input  bank_push_t [  PUSH_N-1:0]            i_push,
    input  logic       [  PUSH_N-1:0]            i_push_ordered,
    input  logic                                 i_push_go,
    input  logic                                 i_push_seal,
    output logic       [   BANKS-1:0][PTR_W-1:0] o_free,
    output tcm_req_t   [   BANKS-1:0]            o_tcm_req,
    input  logic       [   BANKS-1:0]            i_tcm_ready,
    // corrections are counted above
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcm_rsp_t   [   BANKS-1:0]            i_tcm_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output load_rsp_t  [   BANKS-1:0]            o_load_rsp,
    output store_rsp_t [   BANKS-1:0]            o_store_rsp
);

  localparam logic [SEQ_W-1:0] HALF = SEQ_W'(1) << (SEQ_W - 1);

  function automatic logic earlier(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] distance;
    distance = b - a;
    return distance != '0 && distance < HALF;
  endfunction

  logic commit;

  assign commit = i_push_go && !i_flush;

  // every store word entering a queue takes the next number of one sequence over all banks and
  // over consecutive stores, whose words follow each other without waiting for the store before
  logic [ SEQ_W-1:0]             push_seq_r;
  logic [ SEQ_W-1:0]             push_seq_nxt;
  logic [PUSH_N-1:0][ SEQ_W-1:0] push_seq;
  logic                          store_push;
  logic                          cut_valid_r;

  always_comb begin
    logic [SEQ_W-1:0] count;
    count      = '0;
    store_push = 1'b0;
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      push_seq[k] = push_seq_r + count;
      if (i_push[k].valid && i_push[k].req.we) begin
        count      = count + SEQ_W'(1'b1);
        store_push = commit;
      end
    end
    // A failure cut stands until the flush and drops every store word pushed under it, so such
    // words take no new numbers, which keeps the sequence within its window however long the
    // store data queue goes on releasing
    push_seq_nxt = push_seq_r + (commit && !cut_valid_r ? count : '0);
  end

  // commit point: every store word numbered below resolved_r has its outcome, a write that will
  // be performed or a clean read. The failure cut drops every word from cut_seq_r on until the
  // flush. The abort cut drops the words of the aborted instruction from abort_seq_r on, and
  // every other word from there waits until it ends.
  logic [SEQ_W-1:0]             resolved_r;
  logic [SEQ_W-1:0]             resolved_nxt;
  logic [SEQ_W-1:0]             next_write_r;
  logic                         seal_valid_r;
  logic [SEQ_W-1:0]             seal_seq_r;
  logic [SEQ_W-1:0]             cut_seq_r;
  logic                         abort_valid_r;
  logic [SEQ_W-1:0]             abort_seq_r;
  logic [IQ_IDX_W-1:0]          abort_iq_r;
  logic                         lost_r;
  logic [BANKS-1:0]             bank_left;
  logic [BANKS-1:0]             bank_lost;
  logic                         abort_push;
  logic                         abort_end;
  logic                         abort_hold_r;
  logic                         abort_wait_r;
  logic                         abort_cut_r;
  logic [BANKS-1:0]             ded_r;
  logic [BANKS-1:0]             answer_busy;
  logic [BANKS-1:0][SEQ_W-1:0]  ded_end_r;
  logic                         store_stall;
  logic [BANKS-1:0]             unres_valid;
  logic [BANKS-1:0][SEQ_W-1:0]  unres_seq;
  logic [BANKS-1:0]             unres_valid_r;
  logic [BANKS-1:0][SEQ_W-1:0]  unres_seq_r;
  logic [SEQ_W-1:0]             push_snap_r;
  logic [BANKS-1:0]             ded;
  logic [BANKS-1:0][SEQ_W-1:0]  ded_end;
  logic [BANKS-1:0][SEQ_W-1:0]  pop_span;

  // from the cycle after an abort the store is frozen for three cycles, and the cut is the commit
  // point of the frozen state, which reaches resolved_r two cycles later; the abort itself
  // arrives late in its cycle, so it stops nothing in that cycle
  assign store_stall = abort_hold_r || abort_wait_r || abort_cut_r;

  // The aborted instruction completes only after its freeze and abort cut have ended, so its
  // queue entry, which the cut names, is never reused while the cut stands.
  assign o_drop_busy = store_stall || abort_valid_r;

  // An abort cut that has dropped a word of its instruction turns into a failure cut, because
  // that instruction will fault and no later word may be written before the flush. Otherwise it
  // ends once no word of the instruction is left in a queue or a hold, and none is pushed.
  always_comb begin
    abort_push = 1'b0;
    for (int unsigned k = 0; k < PUSH_N; k++) begin
      if (i_push[k].valid && i_push[k].req.we && i_push[k].req.meta.iq == abort_iq_r) begin
        abort_push = 1'b1;
      end
    end
  end

  assign abort_end = abort_valid_r && !lost_r && !store_stall && bank_left == '0 && !abort_push;

  // the failure cut from registered inputs: failed words, a lost abort cut, the cut so far,
  // reduced by a tree of comparisons in the window of the sequence
  localparam int unsigned CUT_N = 1 << $clog2(BANKS + 2);
  logic             cut_any;
  logic [SEQ_W-1:0] cut_nxt;

  always_comb begin
    logic [CUT_N-1:0]            valid;
    logic [CUT_N-1:0][SEQ_W-1:0] seq;
    valid = '0;
    seq   = '0;
    for (int unsigned b = 0; b < BANKS; b++) begin
      valid[b] = ded_r[b];
      seq[b]   = ded_end_r[b];
    end
    valid[BANKS]   = abort_valid_r && lost_r;
    seq[BANKS]     = abort_seq_r;
    valid[BANKS+1] = cut_valid_r;
    seq[BANKS+1]   = cut_seq_r;
    for (int unsigned width = CUT_N / 2; width >= 1; width = width / 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        if (!valid[2*i] || (valid[2*i+1] && earlier(seq[2*i+1], seq[2*i]))) begin
          valid[i] = valid[2*i+1];
          seq[i]   = seq[2*i+1];
        end else begin
          valid[i] = valid[2*i];
          seq[i]   = seq[2*i];
        end
      end
    end
    cut_any = valid[0];
    cut_nxt = seq[0];
  end

  // first unresolved word, from per-bank results registered a cycle earlier: distances from
  // the last commit point, reduced by a tree
  localparam int unsigned NEAR_N = 1 << $clog2(BANKS + 3);

  always_comb begin
    logic [NEAR_N-1:0][SEQ_W-1:0] near;
    near = '1;
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (unres_valid_r[b]) near[b] = unres_seq_r[b] - resolved_r;
    end
    near[BANKS] = push_snap_r - resolved_r;
    if (cut_valid_r && !earlier(cut_seq_r, resolved_r)) near[BANKS+1] = cut_seq_r - resolved_r;
    if (abort_valid_r && !earlier(abort_seq_r, resolved_r)) near[BANKS+2] = abort_seq_r - resolved_r;
    for (int unsigned width = NEAR_N / 2; width >= 1; width = width / 2) begin
      for (int unsigned i = 0; i < width; i++) begin
        near[i] = near[2*i+1] < near[2*i] ? near[2*i+1] : near[2*i];
      end
    end
    resolved_nxt = resolved_r + near[0];
  end

  // words written this cycle, summed as a tree
  localparam int unsigned SPAN_N = 1 << $clog2(BANKS);
  logic [SEQ_W-1:0] span_sum;

  always_comb begin
    logic [SPAN_N-1:0][SEQ_W-1:0] span;
    span = '0;
    for (int unsigned b = 0; b < BANKS; b++) span[b] = pop_span[b];
    for (int unsigned width = SPAN_N / 2; width >= 1; width = width / 2) begin
      for (int unsigned i = 0; i < width; i++) span[i] = span[2*i] + span[2*i+1];
    end
    span_sum = span[0];
  end

  // ordered words: a held head is written when it is the next word of the store, or when it
  // follows without a gap a head written beside it in the same cycle, up to CHAIN words a cycle.
  // order_ok assumes that every bank takes its write and picks each bank's request, order_go
  // is the same run cut at the first bank that does not take it.
  localparam int unsigned CHAIN = 4;
  logic [BANKS-1:0]            order_head;
  logic [BANKS-1:0][SEQ_W-1:0] order_first;
  logic [BANKS-1:0][SEQ_W-1:0] order_last;
  logic [BANKS-1:0]            order_read;
  logic [BANKS-1:0][BANKS-1:0] order_after;
  logic [BANKS-1:0]            order_ok;
  logic [BANKS-1:0][BANKS-1:0] order_need;
  logic [BANKS-1:0]            order_reach;
  logic [BANKS-1:0]            order_go;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned c = 0; c < BANKS; c++) begin
        order_after[b][c] = b != c && order_head[c] && order_last[c] + SEQ_W'(1) == order_first[b];
      end
      order_ok[b] = order_head[b] && order_first[b] == next_write_r;
    end
    for (int unsigned step = 1; step < CHAIN; step++) begin
      logic [BANKS-1:0] ok;
      for (int unsigned b = 0; b < BANKS; b++) begin
        ok[b] = order_ok[b] || (order_head[b] && |(order_after[b] & order_ok));
      end
      order_ok = ok;
    end
  end

  // The banks' ready arrives late, so the banks before each head in its run are listed from
  // queue and hold state alone, and the readies only mask that list. The list follows the heads
  // back to the first one that is the next word, which gives the shortest run to the head.
  always_comb begin
    logic [BANKS-1:0][BANKS-1:0] link;
    logic [BANKS-1:0][BANKS-1:0] back;
    for (int unsigned b = 0; b < BANKS; b++) begin
      link[b] = order_head[b] && order_first[b] != next_write_r ? order_after[b] : '0;
    end
    order_need = link;
    back       = link;
    for (int unsigned step = 2; step < CHAIN; step++) begin
      logic [BANKS-1:0][BANKS-1:0] longer;
      longer = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned c = 0; c < BANKS; c++) begin
          if (back[b][c]) longer[b] = longer[b] | link[c];
        end
      end
      back       = longer;
      order_need = order_need | longer;
    end
    for (int unsigned b = 0; b < BANKS; b++) begin
      order_reach[b] = order_ok[b] && (order_read & order_need[b]) == '0;
      order_go[b]    = order_reach[b] && &(i_tcm_ready | ~order_need[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_seq_r    <= '0;
      resolved_r    <= '0;
      next_write_r  <= '0;
      push_snap_r   <= '0;
      unres_valid_r <= '0;
      cut_valid_r   <= 1'b0;
      cut_seq_r     <= '0;
      abort_valid_r <= 1'b0;
      abort_seq_r   <= '0;
      abort_iq_r    <= '0;
      lost_r        <= 1'b0;
      abort_hold_r  <= 1'b0;
      abort_wait_r  <= 1'b0;
      abort_cut_r   <= 1'b0;
      ded_r         <= '0;
      seal_valid_r  <= 1'b0;
      seal_seq_r    <= '0;
    end else if (i_flush) begin
      resolved_r    <= push_seq_r;
      next_write_r  <= push_seq_r;
      push_snap_r   <= push_seq_r;
      unres_valid_r <= '0;
      cut_valid_r   <= 1'b0;
      abort_valid_r <= 1'b0;
      lost_r        <= 1'b0;
      abort_hold_r  <= 1'b0;
      abort_wait_r  <= 1'b0;
      abort_cut_r   <= 1'b0;
      ded_r         <= '0;
      seal_valid_r  <= 1'b0;
    end else begin
      push_seq_r    <= push_seq_nxt;
      // no store word numbered from seal_seq_r on joins the words before it
      if (i_push_seal) begin
        seal_valid_r <= 1'b1;
        seal_seq_r   <= push_seq_nxt;
      end else if (store_push) begin
        seal_valid_r <= 1'b0;
      end
      resolved_r    <= resolved_nxt;
      push_snap_r   <= push_seq_r;
      unres_valid_r <= unres_valid;
      unres_seq_r   <= unres_seq;
      abort_hold_r  <= i_drop;
      next_write_r  <= next_write_r + span_sum;
      abort_wait_r  <= abort_hold_r;
      abort_cut_r   <= abort_wait_r;
      ded_r         <= ded;
      ded_end_r     <= ded_end;
      // a double-bit error cuts after the failing word, an abort at the first word without an
      // outcome; an aborted instruction that loses no word completes without a fault
      cut_valid_r <= cut_any;
      cut_seq_r   <= cut_nxt;
      if (i_drop) abort_iq_r <= i_drop_iq;
      if (i_drop) begin
        lost_r <= 1'b0;
      end else if ((store_stall || abort_valid_r) && bank_lost != '0) begin
        lost_r <= 1'b1;
      end
      if (abort_cut_r) begin
        abort_valid_r <= 1'b1;
        abort_seq_r   <= resolved_r;
      end
      if (abort_end || (abort_valid_r && lost_r)) begin
        abort_valid_r <= 1'b0;
        lost_r        <= 1'b0;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    bank_req_t [      DEPTH-1:0]            req_r;
    logic      [      DEPTH-1:0]            ord_r;
    logic      [      DEPTH-1:0][SEQ_W-1:0] seq_r;
    logic      [      DEPTH-1:0]            skip_r;
    logic      [      DEPTH-1:0]            drop_r;
    logic      [      DEPTH-1:0]            done_r;
    logic      [      DEPTH-1:0]            dead_r;
    logic      [      PTR_W-1:0]            free_ptr_r;
    logic      [      PTR_W-1:0]            issue_ptr_r;
    logic      [      PTR_W-1:0]            write_ptr_r;
    logic      [      PTR_W-1:0]            free_r;
    logic                                   head_valid_r;
    logic                                   head_skip_r;

    logic      [     PUSH_N-1:0]            cand;
    logic      [     PUSH_N-1:0][PTR_W-1:0] rank;
    logic      [      PTR_W-1:0]            push_count;
    logic                                   first_any;
    logic      [      DEPTH-1:0]            mark;
    logic      [      PTR_W-1:0]            waiting;
    logic                                   skip;
    logic                                   advance;
    logic      [      IDX_W-1:0]            issue_idx;
    logic      [      IDX_W-1:0]            next_idx;
    logic      [      IDX_W-1:0]            free_idx;
    logic      [      IDX_W-1:0]            rsp_idx;
    logic      [      IDX_W-1:0]            rsp_age;
    logic                                   rsp_queue;
    logic                                   emit;
    logic                                   retire;
    logic      [      PTR_W-1:0]            issue_ptr_nxt;
    logic      [      PTR_W-1:0]            write_ptr_nxt;
    logic      [      PTR_W-1:0]            free_ptr_nxt;

    // head of the queue and what it may do this cycle
    bank_req_t                              head;
    logic                                   head_store;
    logic                                   head_load;
    logic                                   hold_full;
    logic                                   hold_conflict;
    logic                                   hold_forward_ok;
    logic                                   forward;
    logic                                   hold_merge_ok;
    logic      [$clog2(HOLD)-1:0]           hold_idx;
    logic      [      SEQ_W-1:0]            hold_next_seq;
    logic                                   hold_tail_hit;
    logic                                   hold_seal;
    logic                                   hold_seal_r;
    logic                                   queue_store;
    logic      [      SEQ_W-1:0]            queue_store_seq;
    logic                                   merge;
    logic                                   alloc_full;
    logic                                   want_read;
    logic                                   load_read;
    logic                                   queue_gnt;
    logic                                   alloc;
    logic                                   commit_valid;
    tcm_req_t                               commit_req;
    logic                                   commit_gnt;
    store_rsp_t                             hold_rsp;
    logic                                   hold_unres_valid;
    logic      [      SEQ_W-1:0]            hold_unres_seq;
    logic                                   hold_abort_left;
    logic                                   hold_abort_lost;

    assign o_free[b]  = free_r;
    assign issue_idx  = issue_ptr_r[IDX_W-1:0];
    assign next_idx   = issue_idx + IDX_W'(1'b1);
    assign free_idx   = free_ptr_r[IDX_W-1:0];
    assign rsp_idx    = i_tcm_rsp[b].id[IDX_W-1:0];
    assign rsp_age    = rsp_idx - free_idx;
    assign rsp_queue  = i_tcm_rsp[b].valid && !i_tcm_rsp[b].id[7];
    assign waiting    = write_ptr_r - issue_ptr_r;
    assign head       = req_r[issue_idx];
    assign skip       = head_valid_r && head_skip_r;
    assign head_store = head_valid_r && !head_skip_r && head.we;
    assign head_load  = head_valid_r && !head_skip_r && !head.we;

    // a store word is taken into the hold (read first when partial), merged into the word
    // before it, or waits; a full word needs no read, so it enters behind a held copy of its
    // word and is written after it; a load waits while its word is held
    assign merge      = head_store && hold_merge_ok && !store_stall;
    assign alloc_full = head_store && !merge && &head.wstrb && !hold_full && !store_stall;
    assign want_read  = head_store && !merge && !(&head.wstrb) && !hold_full && !hold_conflict &&
        !store_stall;
    assign load_read  = head_load && !hold_conflict;

    // a store word's read goes before a write of the hold, so the write fills a cycle in which
    // the head only merges; the hold has room for few reads, so writes are never starved
    logic commit_first;
    logic commit_go;

    assign commit_first = commit_valid && !want_read;
    assign commit_go    = !order_head[b] || order_go[b];
    assign order_read[b] = want_read;

    always_comb begin
      o_tcm_req[b] = '0;
      if (commit_first) begin
        o_tcm_req[b]       = commit_req;
        o_tcm_req[b].valid = commit_go;
      end else if (want_read || load_read) begin
        o_tcm_req[b].valid = 1'b1;
        o_tcm_req[b].addr  = head.word;
        o_tcm_req[b].id    = want_read ? {2'b10, 6'(hold_idx)} : {2'b00, 6'(issue_idx)};
      end
    end

    assign queue_gnt  = !commit_first && (want_read || load_read) && i_tcm_ready[b];
    assign commit_gnt = commit_first && commit_go && i_tcm_ready[b];
    // a partial word held only by the word being written takes that write's value, with no read
    assign forward    = head_store && !merge && !(&head.wstrb) && hold_forward_ok && commit_gnt &&
        !store_stall;
    assign alloc      = merge || alloc_full || forward || (want_read && queue_gnt);
    assign advance    = skip || merge || alloc_full || forward || queue_gnt;

    aly_store_hold #(
        .DEPTH(HOLD),
        .SEQ_W(SEQ_W)
    ) u_hold (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_flush         (i_flush),
        .i_head_word     (head.word),
        .i_head_seq      (seq_r[issue_idx]),
        .i_head_joined   (head.meta.joined),
        .i_head_iq       (head.meta.iq),
        .o_full          (hold_full),
        .o_conflict      (hold_conflict),
        .o_forward_ok    (hold_forward_ok),
        .o_merge_ok      (hold_merge_ok),
        .o_tail_idx      (hold_idx),
        .o_next_seq      (hold_next_seq),
        .o_tail_hit      (hold_tail_hit),
        .i_seal          (hold_seal_r),
        .i_alloc         (alloc),
        .i_alloc_merge   (merge),
        .i_alloc_forward (forward),
        .i_alloc_ord     (ord_r[issue_idx]),
        .i_alloc_seq     (seq_r[issue_idx]),
        .i_alloc_req     (head),
        .i_stall         (store_stall),
        .i_cut_valid     (cut_valid_r),
        .i_cut_seq       (cut_seq_r),
        .i_abort_valid   (abort_valid_r),
        .i_abort_seq     (abort_seq_r),
        .i_abort_iq      (abort_iq_r),
        .o_abort_left    (hold_abort_left),
        .o_abort_lost    (hold_abort_lost),
        .i_resolved      (resolved_r),
        .o_order_head    (order_head[b]),
        .o_order_first   (order_first[b]),
        .o_order_last    (order_last[b]),
        .i_order_ok      (order_ok[b]),
        .o_commit_valid  (commit_valid),
        .o_commit_req    (commit_req),
        .i_commit_gnt    (commit_gnt),
        .o_pop_span      (pop_span[b]),
        .o_unresolved    (hold_unres_valid),
        .o_unresolved_seq(hold_unres_seq),
        .o_fault         (ded[b]),
        .o_fault_end     (ded_end[b]),
        .i_rsp           (i_tcm_rsp[b]),
        .o_store_rsp     (hold_rsp),
        .o_answer_busy   (answer_busy[b]),
        .i_answer_busy   (|answer_busy)
    );

    // oldest word of the store without its outcome: a word in the hold waiting for its read,
    // else the first store word still queued
    always_comb begin
      logic found;
      found        = hold_unres_valid;
      unres_seq[b] = hold_unres_seq;
      for (int unsigned a = 0; a < DEPTH; a++) begin
        logic [IDX_W-1:0] e;
        e = issue_idx + IDX_W'(a);
        // a store word dropped from the queue keeps the commit point below it too
        if (!found && PTR_W'(a) < waiting && req_r[e].we) begin
          found        = 1'b1;
          unres_seq[b] = seq_r[e];
        end
      end
      unres_valid[b] = found;
    end

    // first store word still queued
    always_comb begin
      queue_store     = 1'b0;
      queue_store_seq = '0;
      for (int unsigned a = 0; a < DEPTH; a++) begin
        logic [IDX_W-1:0] e;
        e = issue_idx + IDX_W'(a);
        if (!queue_store && PTR_W'(a) < waiting && req_r[e].we) begin
          queue_store     = 1'b1;
          queue_store_seq = seq_r[e];
        end
      end
    end

    // The last held word is sealed once the next word of the sequence can never merge into it:
    // that word is numbered and is not the first store word of this queue, it is at the head and
    // does not merge, the store unit has said that nothing joins the words numbered so far, or a
    // load of the last word is at the head. Every store word of this bank numbered before it has
    // left the queue, so a queued word numbered next is the first store word here. A seal stays
    // true until the last word changes, and a new last word fails its read two cycles later at
    // the earliest, so the seal is registered to keep the queue search off the answer path.
    // A load can enter between two words of a store when the store's release pauses for an
    // abort of an older store. It waits for the held word's write and holds back every later
    // word of this queue, so without the seal a failed read would wait for good.
    assign hold_seal = (seal_valid_r && seal_seq_r == hold_next_seq) ||
        (earlier(hold_next_seq, push_seq_r) &&
         !(queue_store && queue_store_seq == hold_next_seq)) ||
        (head_store && seq_r[issue_idx] == hold_next_seq && !hold_merge_ok) ||
        (head_load && hold_tail_hit);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        hold_seal_r <= 1'b0;
      end else begin
        hold_seal_r <= hold_seal && !alloc;
      end
    end

    // dropped words leave through the response port once they are the oldest entry, in a
    // cycle the bank and the hold leave free
    assign emit = free_ptr_r != issue_ptr_r && drop_r[free_idx] && !done_r[free_idx] &&
        !i_tcm_rsp[b].valid && !hold_rsp.valid && !i_flush;
    assign retire = free_ptr_r != issue_ptr_r && done_r[free_idx];

    // pushes, ranked in slot order
    always_comb begin
      push_count = '0;
      first_any  = 1'b0;
      for (int unsigned k = 0; k < PUSH_N; k++) begin
        cand[k]    = i_push[k].valid && i_push[k].bank == TCM_BANK_W'(b);
        rank[k]    = push_count;
        push_count = push_count + PTR_W'(cand[k]);
        first_any  = first_any || cand[k];
      end
    end

    // an abort drops the waiting entries of its instruction, the failure cut every later store
    // word, the abort cut every later store word of the aborted instruction
    always_comb begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        logic [IDX_W-1:0] age;
        logic             taken;
        age     = IDX_W'(e) - issue_idx;
        taken   = age == '0 && (queue_gnt || merge || alloc_full || forward);
        mark[e] = !i_flush && PTR_W'(age) < waiting && !taken &&
            ((i_drop && req_r[e].meta.iq == i_drop_iq) ||
             (cut_valid_r && req_r[e].we && !earlier(seq_r[e], cut_seq_r)) ||
             (abort_valid_r && req_r[e].we && req_r[e].meta.iq == abort_iq_r &&
              !earlier(seq_r[e], abort_seq_r)));
      end
    end

    // words of the aborted instruction still here, and those the abort drops
    always_comb begin
      bank_left[b] = hold_abort_left;
      bank_lost[b] = hold_abort_lost;
      for (int unsigned a = 0; a < DEPTH; a++) begin
        logic [IDX_W-1:0] e;
        e = issue_idx + IDX_W'(a);
        if (PTR_W'(a) < waiting && req_r[e].we && req_r[e].meta.iq == abort_iq_r) begin
          bank_left[b] = 1'b1;
          if (skip_r[e] || (abort_valid_r && !earlier(seq_r[e], abort_seq_r))) begin
            bank_lost[b] = 1'b1;
          end
        end
      end
    end

    // entries are written into free slots whether or not the push is taken, so the late push
    // decision only moves the write pointer
    always_ff @(posedge i_clk) begin
      for (int unsigned k = 0; k < PUSH_N; k++) begin
        logic [IDX_W-1:0] slot;
        slot = IDX_W'(write_ptr_r + rank[k]);
        if (cand[k] && rank[k] < free_r) begin
          req_r[slot] <= i_push[k].req;
          ord_r[slot] <= i_push_ordered[k];
          seq_r[slot] <= push_seq[k];
        end
      end
    end

    always_comb begin
      issue_ptr_nxt = issue_ptr_r + PTR_W'(advance);
      write_ptr_nxt = write_ptr_r + (commit ? push_count : '0);
      if (i_flush) begin
        issue_ptr_nxt = issue_ptr_r + PTR_W'(queue_gnt);
        write_ptr_nxt = issue_ptr_nxt;
      end
      free_ptr_nxt = free_ptr_r + PTR_W'(retire);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        free_ptr_r  <= '0;
        issue_ptr_r <= '0;
        write_ptr_r <= '0;
        free_r      <= PTR_W'(DEPTH);
        skip_r      <= '0;
        drop_r      <= '0;
        done_r      <= '0;
        dead_r      <= '0;
      end else begin
        free_ptr_r  <= free_ptr_nxt;
        issue_ptr_r <= issue_ptr_nxt;
        write_ptr_r <= write_ptr_nxt;
        free_r      <= PTR_W'(DEPTH) - (write_ptr_nxt - free_ptr_nxt);
        if (!i_flush) begin
          for (int unsigned k = 0; k < PUSH_N; k++) begin
            logic [IDX_W-1:0] slot;
            slot = IDX_W'(write_ptr_r + rank[k]);
            if (cand[k] && rank[k] < free_r) begin
              skip_r[slot] <= 1'b0;
              drop_r[slot] <= 1'b0;
              done_r[slot] <= 1'b0;
              dead_r[slot] <= 1'b0;
            end
          end
        end
        for (int unsigned e = 0; e < DEPTH; e++) begin
          if (mark[e]) skip_r[e] <= 1'b1;
        end
        if (skip && !i_flush) drop_r[issue_idx] <= 1'b1;
        // a store word is done once the hold has it; one whose read is granted in a flush cycle
        // is done too, because that read returns to the hold and never to the queue
        if (alloc && (!i_flush || queue_gnt)) done_r[issue_idx] <= 1'b1;
        if (emit) done_r[free_idx] <= 1'b1;
        if (rsp_queue) done_r[rsp_idx] <= 1'b1;
        if (retire) begin
          done_r[free_idx] <= 1'b0;
          drop_r[free_idx] <= 1'b0;
        end
        if (i_flush) begin
          // granted reads finish with their responses dropped, dropped entries need no report
          dead_r <= '1;
          for (int unsigned e = 0; e < DEPTH; e++) begin
            if (drop_r[e] && !done_r[e]) done_r[e] <= 1'b1;
          end
        end
      end
    end

    // next head
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        head_valid_r <= 1'b0;
        head_skip_r  <= 1'b0;
      end else if (advance && waiting > PTR_W'(1)) begin
        head_valid_r <= 1'b1;
        head_skip_r  <= skip_r[next_idx] || mark[next_idx];
      end else if (head_valid_r && !advance) begin
        head_skip_r <= head_skip_r || mark[issue_idx];
      end else begin
        head_valid_r <= commit && first_any;
        head_skip_r  <= 1'b0;
      end
    end

    // responses carry the entry index, or the hold index with bit 7 set
    always_comb begin
      logic live;
      live                = rsp_queue && !dead_r[rsp_idx];
      o_load_rsp[b]       = '0;
      o_load_rsp[b].valid = live;
      o_load_rsp[b].err   = i_tcm_rsp[b].err;
      o_load_rsp[b].data  = i_tcm_rsp[b].rdata;
      o_load_rsp[b].meta  = req_r[rsp_idx].meta;
      o_store_rsp[b]      = hold_rsp;
      if (emit && !req_r[free_idx].we) begin
        o_load_rsp[b].valid   = 1'b1;
        o_load_rsp[b].err     = 1'b1;
        o_load_rsp[b].dropped = 1'b1;
        o_load_rsp[b].meta    = req_r[free_idx].meta;
      end
      if (emit && req_r[free_idx].we) begin
        o_store_rsp[b].valid   = 1'b1;
        o_store_rsp[b].err     = 1'b1;
        o_store_rsp[b].dropped = 1'b1;
        o_store_rsp[b].meta    = req_r[free_idx].meta;
      end
    end

    // a word of the aborted instruction is answered as dropped only once the loss is recorded,
    // or in the cycle it leaves, so the abort cut never ends between a drop and its fault. A
    // failure cut at or before the abort cut drops those words itself and stands until the flush,
    // which covers a watchdog abort that lands while a failed word's cut is still draining
    abort_drop_lost_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(o_store_rsp[b].valid && o_store_rsp[b].dropped && abort_valid_r &&
        o_store_rsp[b].meta.iq == abort_iq_r) || lost_r || bank_lost != '0 ||
      (cut_valid_r && !earlier(abort_seq_r, cut_seq_r)));
    free_count_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_r == PTR_W'(DEPTH) - (write_ptr_r - free_ptr_r));
    pointer_order_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_ptr_r - free_ptr_r <= write_ptr_r - free_ptr_r &&
      write_ptr_r - free_ptr_r <= PTR_W'(DEPTH));
    head_matches_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r == (waiting != '0) && (!head_valid_r || head_skip_r == skip_r[issue_idx]));

    // the proof tools take one expression per property, so implications are written out there
`ifndef FORMAL
    push_overflow_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      commit |-> push_count <= free_r);
    rsp_outstanding_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_queue |-> PTR_W'(rsp_age) < issue_ptr_r - free_ptr_r &&
      !done_r[rsp_idx] && !drop_r[rsp_idx] && !req_r[rsp_idx].we);
    skip_not_granted_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) skip |-> !queue_gnt && !alloc);
    // a waiting load asks for its bank unless a write of the hold goes first, or waits for the
    // ordered words before it, or its word is held
    load_asks_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      head_load |-> o_tcm_req[b].valid || commit_first || hold_conflict);
    commit_not_starved_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      commit_valid && want_read |-> !hold_full);
    // the word held for an earlier element is written before a later request reads it
    held_word_waits_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      queue_gnt |-> !hold_conflict);
    // a forwarded word takes the entry of the word written in the same cycle
    hold_room_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      alloc && !merge && !forward |-> !hold_full);
`else
    rsp_outstanding_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rsp_queue || (PTR_W'(rsp_age) < issue_ptr_r - free_ptr_r &&
      !done_r[rsp_idx] && !drop_r[rsp_idx]));
    skip_not_granted_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !skip || (!queue_gnt && !alloc));
`endif
  end

  // store words of one sequence stay within half of it, so every comparison is exact
  seq_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_seq_r - resolved_r < HALF);
  write_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_seq_r - next_write_r < HALF);
  // the ordered words written in a cycle are the next ones of the store, without a gap
  for (genvar b = 0; b < BANKS; b++) begin : g_order
    ordered_run_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(pop_span[b] != '0 && order_head[b]) ||
      (order_last[b] - next_write_r < span_sum && order_first[b] - next_write_r < span_sum));
    // a head follows one other at most, which order_need relies on
    order_one_before_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (order_after[b] & (order_after[b] - BANKS'(1))) == '0);
  end

  // the run traced link by link through the readies, which order_go must equal
  logic [BANKS-1:0] order_chain;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      order_chain[b] = order_head[b] && order_first[b] == next_write_r;
    end
    for (int unsigned step = 1; step < CHAIN; step++) begin
      logic [BANKS-1:0] go;
      for (int unsigned b = 0; b < BANKS; b++) begin
        go[b] = order_chain[b] ||
            (order_head[b] && |(order_after[b] & order_chain & ~order_read & i_tcm_ready));
      end
      order_chain = go;
    end
  end

  order_chain_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_go == order_chain);

  resolved_monotonic_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    resolved_nxt - resolved_r <= push_seq_r - resolved_r);
  // an abort comes only after the one before has ended, because the aborted instruction is the
  // oldest and completes only once the queues are no longer busy with its drop
  drop_when_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !i_drop || !o_drop_busy);
  // one abort cut per abort, and a lost word only while the abort lasts
  abort_cut_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !abort_cut_r || !abort_valid_r);
  lost_in_abort_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !lost_r || store_stall || abort_valid_r);

endmodule
