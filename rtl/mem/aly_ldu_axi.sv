module aly_ldu_axi
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic                i_aborting,
    input logic [IQ_IDX_W-1:0] i_abort_iq,
    input logic                i_cut,
    input logic [IQ_IDX_W-1:0] i_cut_iq,
    input logic [  WINDOW-1:0] i_mem_clear,
    input logic                i_done_valid,
    input logic [IQ_IDX_W-1:0] i_done_iq,

    // read queue
    input  logic      [          AGU_SLOTS-1:0] i_alq_push,
    input  logic      [              TAG_W-1:0] i_alq_tag,
    input  mem_meta_t [          AGU_SLOTS-1:0] i_alq_meta,
    input  logic                                i_alq_end,
    output logic      [$clog2(ALQ_DEPTH+1)-1:0] o_alq_free,
    output logic      [           IQ_DEPTH-1:0] o_alq_refused,

    // AXI read channels
    output logic      o_ar_valid,
    input  logic      i_ar_ready,
    output axi_areq_t o_ar,
    input  logic      i_ar_refused,
    input  logic      i_r_valid,
    output logic      o_r_ready,
    input  axi_rrsp_t i_r,

    // word responses, registered by the load unit
    output load_rsp_t  [1:0] o_rsp,
    output logic       [1:0] o_rsp_lapsed,
    output fault_src_e       o_rsp_src
);

  // every AXI load word holds a hold-buffer entry, so the queue covers the hold buffer
  localparam int unsigned QDEPTH = AGU_SLOTS * HOLD_DEPTH;
  localparam int unsigned QIDX_W = $clog2(QDEPTH);
  localparam int unsigned QPTR_W = QIDX_W + 1;
  localparam int unsigned POS_W = $clog2(MAXI_BURST_BEATS);
  localparam int unsigned TXN_W = $clog2(MAXI_OUTSTANDING + 1);
  localparam int unsigned WADDR_W = PA_WIDTH - 3;

  // a queued word and its place in its burst, fixed when it is queued
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             start;  // first word of a transfer
    logic             joins;  // shares the beat of the word before it
    logic [POS_W-1:0] pos;    // beat of the word in its burst
    logic             half;   // active bytes in one 4-byte half, read alone
    mem_meta_t        meta;
  } entry_t;

  entry_t [ QDEPTH-1:0]             queue_r;
  logic   [ QDEPTH-1:0]             dead_r;
  logic   [ QDEPTH-1:0]             lapsed_r;
  logic   [ QDEPTH-1:0]             stale_r;
  logic   [ QDEPTH-1:0]             burst_last_r;
  logic   [ QPTR_W-1:0]             head_r;
  logic   [ QPTR_W-1:0]             issue_r;
  logic   [ QPTR_W-1:0]             form_r;
  logic   [ QPTR_W-1:0]             tail_r;
  logic   [  TXN_W-1:0]             txn_r;

  // the word queued last, which the next word may continue
  logic   [WADDR_W-1:0]             last_waddr_r;
  logic   [  TAG_W-1:0]             last_tag_r;
  logic   [  POS_W-1:0]             last_pos_r;
  logic                             last_open_r;
  logic   [ QIDX_W-1:0]             last_first_r;
  logic   [ QPTR_W-1:0]             last_count_r;
  logic                             last_multi_r;
  logic                             last_full_r;

  // A tail copy that is a half on its own links as a whole word until its repeat decides. Only
  // the registers above carry it, and the record of the burst it joined stays without it.
  logic                             pend_r;
  logic                             pend_hi_r;
  logic                             pend_joined_r;
  logic   [ QIDX_W-1:0]             pend_index;
  logic                             undo_valid_r;
  logic                             undo_pair_r;
  logic   [ QIDX_W-1:0]             undo_index_r;

  // each burst's record, kept at its first word: words, last beat, more than one word
  logic   [ QDEPTH-1:0][QPTR_W-1:0] burst_count_r;
  logic   [ QDEPTH-1:0][ POS_W-1:0] burst_len_r;
  logic   [ QDEPTH-1:0]             burst_multi_r;

  logic   [ QPTR_W-1:0]             used;
  logic   [ QPTR_W-1:0]             flight;
  logic   [ QPTR_W-1:0]             waiting;

  assign used    = tail_r - head_r;
  assign flight  = issue_r - head_r;
  assign waiting = tail_r - form_r;

  always_comb begin
    o_alq_free = ($clog2(ALQ_DEPTH + 1))'(ALQ_DEPTH);
    if (QPTR_W'(QDEPTH) - used < QPTR_W'(ALQ_DEPTH)) begin
      o_alq_free = ($clog2(ALQ_DEPTH + 1))'(QPTR_W'(QDEPTH) - used);
    end
  end

  // burst places of the pushed words, each from the word queued before it
  entry_t [AGU_SLOTS-1:0]             push_entry;
  logic   [AGU_SLOTS-1:0][QIDX_W-1:0] push_index;
  logic   [   QPTR_W-1:0]             push_count;
  logic   [  WADDR_W-1:0]             chain_waddr;
  logic   [    TAG_W-1:0]             chain_tag;
  logic   [    POS_W-1:0]             chain_pos;
  logic                               chain_open;
  logic   [AGU_SLOTS-1:0][QIDX_W-1:0] record_first;
  logic   [AGU_SLOTS-1:0][QIDX_W-1:0] write_first;
  logic   [AGU_SLOTS-1:0][QPTR_W-1:0] write_count;
  logic   [AGU_SLOTS-1:0][ POS_W-1:0] write_len;
  logic   [AGU_SLOTS-1:0]             write_multi;
  logic   [AGU_SLOTS-1:0][QPTR_W-1:0] record_count;
  logic   [AGU_SLOTS-1:0]             record_multi;
  logic   [   QIDX_W-1:0]             chain_first;
  logic   [   QPTR_W-1:0]             chain_count;
  logic                               chain_multi;
  logic                               chain_full;
  logic                               chain_pend;
  logic                               chain_pend_hi;
  logic                               chain_pend_joined;
  logic                               repeat_whole;
  logic                               repeat_join;
  logic                               pend_resolve;
  logic                               pend_undo;

  assign pend_index  = QIDX_W'(tail_r - QPTR_W'(1'b1));

  always_comb begin
    logic [WADDR_W-1:0] waddr;
    logic [WADDR_W-1:0] prev_waddr;
    logic [  TAG_W-1:0] prev_tag;
    logic [  POS_W-1:0] prev_pos;
    logic               prev_open;
    logic [ QIDX_W-1:0] prev_first;
    logic [ QPTR_W-1:0] prev_count;
    logic               prev_multi;
    logic               prev_full;
    logic               prev_pend;
    logic               prev_pend_hi;
    logic               prev_pend_joined;
    logic               prev_hold;
    logic               prev_link;
    logic               same;
    logic               copy;
    logic               repeat_pair;
    logic               next;
    logic               wrap;
    logic               alone;
    logic               pending;
    logic               same_half;
    prev_waddr = last_waddr_r;
    prev_tag   = last_tag_r;
    prev_pos   = last_pos_r;
    prev_open  = last_open_r;
    prev_hold  = pend_r;
    prev_link  = last_open_r;
    prev_first = last_first_r;
    prev_count = last_count_r;
    prev_multi = last_multi_r;
    prev_full  = last_full_r;
    prev_pend = 1'b0;
    prev_pend_hi = 1'b0;
    prev_pend_joined = 1'b0;
    repeat_whole = 1'b0;
    repeat_join = 1'b0;
    push_count = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      waddr = i_alq_meta[k].addr[PA_WIDTH-1:3];
      push_entry[k].tag = i_alq_tag;
      push_entry[k].meta = i_alq_meta[k];
      alone = i_alq_meta[k].word && i_alq_meta[k].size < 3'd3;
      // slot 0 holds word 0 of a group (shift at most 8) or its tail word (shift above 32)
      pending = k == 0 && alone && i_alq_meta[k].shift[5];
      push_entry[k].half = alone && !pending;
      push_index[k] = QIDX_W'(tail_r + push_count);

      // The repeated word of an unaligned group rides the beat of its first copy. A repeat that
      // adds no byte of the other half is queued as a half of its own, and the rollback of its
      // pending copy joins the two into one read.
      copy = prev_link && prev_tag == i_alq_tag && i_alq_meta[k].word && waddr == prev_waddr;
      same_half = k == 0 && pend_r && alone && i_alq_meta[k].addr[2] == pend_hi_r;
      same = copy && !same_half;
      repeat_pair = copy && same_half;
      next = prev_link && !prev_hold && prev_tag == i_alq_tag && i_alq_meta[k].word &&
          !push_entry[k].half && waddr == prev_waddr + WADDR_W'(1) && waddr[8:0] != '0;
      wrap = next && !waddr[0] && prev_pos == POS_W'(MAXI_BURST_BEATS - 1);
      push_entry[k].start = 1'b1;
      push_entry[k].joins = 1'b0;
      push_entry[k].pos = '0;
      record_first[k] = push_index[k];
      record_count[k] = QPTR_W'(1'b1);
      record_multi[k] = 1'b0;
      if (same) begin
        push_entry[k].start = 1'b0;
        push_entry[k].joins = 1'b1;
        push_entry[k].pos   = prev_pos;
        record_first[k]     = prev_first;
        record_count[k]     = prev_count + QPTR_W'(1'b1);
        record_multi[k]     = prev_multi;
      end else if (next && !wrap) begin
        push_entry[k].start = 1'b0;
        push_entry[k].joins = waddr[0];
        push_entry[k].pos   = prev_pos + POS_W'(!waddr[0]);
        record_first[k]     = prev_first;
        record_count[k]     = prev_count + QPTR_W'(1'b1);
        record_multi[k]     = 1'b1;
      end

      // a pending copy writes its own record as a read of its own, and a repeat in its half
      // turns that record into a read of both
      write_first[k] = record_first[k];
      write_count[k] = record_count[k];
      write_len[k]   = push_entry[k].pos;
      write_multi[k] = record_multi[k];
      if (pending || repeat_pair) begin
        write_first[k] = pending ? push_index[k] : pend_index;
        write_count[k] = pending ? QPTR_W'(1'b1) : QPTR_W'(2'd2);
        write_len[k]   = '0;
        write_multi[k] = 1'b0;
      end

      if (i_alq_push[k]) begin
        push_count = push_count + QPTR_W'(1'b1);
        prev_waddr = waddr;
        prev_tag = i_alq_tag;
        prev_pos = push_entry[k].pos;
        prev_open = same || (i_alq_meta[k].word && !push_entry[k].half);
        prev_link = prev_open;
        prev_pend = pending;
        prev_hold = 1'b0;
        prev_pend_hi = i_alq_meta[k].addr[2];
        prev_pend_joined = !push_entry[k].start;
        if (k == 0) begin
          repeat_whole = same && pend_r;
          repeat_join  = repeat_pair;
        end
        prev_first = record_first[k];
        prev_count = record_count[k];
        prev_multi = record_multi[k];
        // a burst ends early at its last beat or page end unless the word's repeat is still to come
        prev_full  = (same || i_alq_meta[k].shift <= 6'd32) && waddr[0] &&
            (push_entry[k].pos == POS_W'(MAXI_BURST_BEATS - 1) || waddr[8:0] == '1);
      end
    end
    chain_full  = prev_full;
    chain_first = prev_first;
    chain_count = prev_count;
    chain_multi = prev_multi;
    chain_waddr = prev_waddr;
    chain_tag   = prev_tag;
    chain_pos   = prev_pos;
    chain_open  = prev_open;
    chain_pend  = prev_pend;
    chain_pend_hi = prev_pend_hi;
    chain_pend_joined = prev_pend_joined;
  end

  // the tag, the route and the first address of the burst are read from its first word
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                 form_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [QPTR_W-1:0] form_count;
  logic                   form_closed;
  logic                   form_ready;
  logic                   form_drop;
  axi_areq_t              form_ar;
  logic                   drop_on;
  logic      [IQ_IDX_W-1:0] drop_iq;
  logic                   drop_r;
  logic      [IQ_IDX_W-1:0] drop_iq_r;
  logic                   abort_drop;
  logic      [IQ_DEPTH-1:0] refused_r;

  assign form_first = queue_r[form_r[QIDX_W-1:0]];
  // the burst at the form pointer is closed once a word beyond it is queued or the run ends
  assign form_count = burst_count_r[form_r[QIDX_W-1:0]];
  // the burst a pending copy joined holds the copy only in the link registers, so it waits
  assign form_closed = (form_count < waiting || !(last_open_r || pend_r) || last_full_r) &&
      !(pend_r && pend_joined_r && form_count + QPTR_W'(1'b1) == waiting);

  // Reads of an aborted instruction never reach the bus, they return as dropped. The drop goes on
  // after the abort has ended, because an instruction cut by its fault completes before its last
  // words are dropped. Its queue entry is not taken again until they are answered. The reads of
  // an instruction with a read refused in quarantine are dropped the same way until it completes,
  // so the end of the quarantine cannot let a later one out.
  assign drop_on    = i_aborting || drop_r;
  assign drop_iq    = i_aborting ? i_abort_iq : drop_iq_r;
  assign abort_drop = waiting != '0 && drop_on && form_first.meta.iq == drop_iq;
  assign form_drop  = abort_drop || (waiting != '0 && refused_r[form_first.meta.iq]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      drop_r    <= 1'b0;
      drop_iq_r <= '0;
    end else begin
      drop_r    <= i_aborting || abort_drop;
      drop_iq_r <= drop_iq;
    end
  end

  // a rollback is written a cycle after it is decided, and the burst waits for it
  assign form_ready = waiting != '0 && form_closed && !undo_valid_r && i_mem_clear[form_first.tag] &&
      !form_drop && txn_r != TXN_W'(MAXI_OUTSTANDING);

  always_comb begin
    form_ar = '0;
    // a segment word is read as the aligned container of its bytes
    form_ar.addr = {
      form_first.meta.addr[PA_WIDTH-1:3],
      form_first.meta.addr[2:0] & ~3'((4'd1 << form_first.meta.size) - 4'd1)
    };
    form_ar.size = form_first.meta.size;
    if (form_first.meta.word) begin
      form_ar.addr = {form_first.meta.addr[PA_WIDTH-1:3], 3'd0};
      form_ar.size = 3'd3;
      if (form_first.half) begin
        form_ar.addr = {form_first.meta.addr[PA_WIDTH-1:2], 2'd0};
        form_ar.size = 3'd2;
      end else if (burst_multi_r[form_r[QIDX_W-1:0]]) begin
        form_ar.size = 3'd4;
        form_ar.len  = 8'(burst_len_r[form_r[QIDX_W-1:0]]);
      end
    end
  end

  // address register toward the manager
  logic                     ar_valid_r;
  axi_areq_t                ar_r;
  logic      [  QPTR_W-1:0] ar_count_r;
  logic      [IQ_IDX_W-1:0] ar_iq_r;
  logic      [   TAG_W-1:0] ar_tag_r;
  logic                     ar_fire;
  logic                     ar_withdraw;
  logic                     ar_load;

  assign ar_withdraw = ar_valid_r && ((i_aborting && ar_iq_r == i_abort_iq) || refused_r[ar_iq_r]);
  assign o_ar_valid  = ar_valid_r && !ar_withdraw;
  assign o_ar        = ar_r;
  assign ar_fire     = o_ar_valid && i_ar_ready;
  assign ar_load     = form_ready && (!ar_valid_r || ar_fire) && !i_flush;
  assign o_alq_refused = refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      refused_r <= '0;
    end else begin
      if (i_done_valid) refused_r[i_done_iq] <= 1'b0;
      if (ar_fire && i_ar_refused) refused_r[ar_iq_r] <= 1'b1;
    end
  end

  // words at the head answered from the beat on the bus, or dropped without one
  entry_t [2:0] head_entry;
  logic   [2:0] head_live;
  logic         head_dead;
  logic         take_second;
  logic         beat_held;
  logic         beat_taken;
  logic   [1:0] answered;
  logic   [1:0] drop_count;

  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      head_entry[k] = queue_r[QIDX_W'(head_r+QPTR_W'(k))];
      head_live[k]  = QPTR_W'(k) < flight;
    end
  end

  assign head_dead   = head_live[0] && dead_r[head_r[QIDX_W-1:0]];
  assign take_second = head_live[1] && head_entry[1].joins;
  // a third word on one beat, the repeated word of an unaligned group, waits a cycle
  assign beat_held   = take_second && head_live[2] && head_entry[2].joins;
  assign o_r_ready   = i_rst_n && head_live[0] && !head_dead && !beat_held;
  assign beat_taken  = i_r_valid && o_r_ready;

  always_comb begin
    answered = '0;
    if (head_dead) begin
      answered = head_live[1] && dead_r[QIDX_W'(head_r+QPTR_W'(1))] ? 2'd2 : 2'd1;
    end else if (i_r_valid && head_live[0]) begin
      answered = take_second ? 2'd2 : 2'd1;
    end
  end

  always_comb begin
    o_rsp = '0;
    o_rsp[0].meta = head_entry[0].meta;
    o_rsp[1].meta = head_entry[1].meta;
    o_rsp_src = FSRC_TIMEOUT;
    if (i_r.err == AXR_SLVERR) o_rsp_src = FSRC_SLVERR;
    if (i_r.err == AXR_DECERR) o_rsp_src = FSRC_DECERR;
    if (i_r.refused) o_rsp_src = FSRC_QUARANTINE;
    for (int unsigned p = 0; p < 2; p++) begin
      o_rsp[p].valid = answered > 2'(p) && !stale_r[QIDX_W'(head_r+QPTR_W'(p))];
      o_rsp[p].err = head_dead || i_r.err != AXR_OKAY;
      o_rsp[p].data = head_entry[p].meta.addr[3] ? i_r.data[127:64] : i_r.data[63:0];
      o_rsp[p].dropped = head_dead;
    end
    if (head_dead) o_rsp_src = FSRC_WATCHDOG;
  end

  // words of a cut load answer for its queue entry alone, marked in the cycle of the cut as well
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      o_rsp_lapsed[p] = lapsed_r[QIDX_W'(head_r+QPTR_W'(p))] ||
          (i_cut && head_entry[p].meta.iq == i_cut_iq);
    end
  end

  // unissued words of an aborted instruction are marked at the form pointer, two a cycle
  always_comb begin
    drop_count = '0;
    if (form_drop && !ar_valid_r) begin
      drop_count = 2'd1;
      if (waiting > QPTR_W'(1) && queue_r[QIDX_W'(form_r+QPTR_W'(1))].meta.iq == form_first.meta.iq) begin
        drop_count = 2'd2;
      end
    end
  end

  // the pending copy is decided by the next word queued or by the end of its run
  assign pend_resolve = pend_r && (i_alq_push != '0 || i_alq_end || drop_count != '0 || !last_open_r);
  assign pend_undo = pend_resolve && !repeat_whole;

  // queue and pointers
  always_ff @(posedge i_clk) begin
    if (undo_valid_r) begin
      queue_r[undo_index_r].start <= 1'b1;
      queue_r[undo_index_r].joins <= 1'b0;
      queue_r[undo_index_r].half  <= 1'b1;
      if (undo_pair_r) begin
        queue_r[undo_index_r+QIDX_W'(1'b1)].start <= 1'b0;
        queue_r[undo_index_r+QIDX_W'(1'b1)].joins <= 1'b1;
      end
    end
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      if (i_alq_push[k] && !i_flush) begin
        queue_r[push_index[k]] <= push_entry[k];
      end
      if (i_alq_push[k] && !i_flush) begin
        burst_count_r[write_first[k]] <= write_count[k];
        burst_len_r[write_first[k]]   <= write_len[k];
        burst_multi_r[write_first[k]] <= write_multi[k];
      end
    end
    if (ar_load) begin
      burst_last_r[QIDX_W'(form_r+form_count-QPTR_W'(1'b1))] <= 1'b1;
    end
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      if (i_alq_push[k] && !i_flush) begin
        burst_last_r[push_index[k]] <= 1'b0;
      end
    end
  end

  // Every word queued before a flush is stale, whatever number of flushes follow, and its answer
  // counts nowhere. The words the manager took are still answered at the head, and a flush can
  // come while they are owed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stale_r <= '1;
    end else begin
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (i_alq_push[k]) stale_r[push_index[k]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lapsed_r <= '0;
    end else begin
      for (int unsigned i = 0; i < QDEPTH; i++) begin
        if (i_cut && queue_r[i].meta.iq == i_cut_iq) lapsed_r[i] <= 1'b1;
      end
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (i_alq_push[k] && !i_flush) lapsed_r[push_index[k]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r <= '0;
    end else begin
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (i_alq_push[k] && !i_flush) dead_r[push_index[k]] <= 1'b0;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (drop_count > 2'(k)) dead_r[QIDX_W'(form_r+QPTR_W'(k))] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      issue_r      <= '0;
      form_r       <= '0;
      tail_r       <= '0;
      ar_valid_r   <= 1'b0;
      txn_r        <= '0;
      last_open_r  <= 1'b0;
      last_waddr_r <= '0;
      last_tag_r   <= '0;
      last_pos_r   <= '0;
      last_first_r <= '0;
      last_count_r <= '0;
      last_multi_r <= 1'b0;
      last_full_r  <= 1'b0;
      pend_r       <= 1'b0;
      undo_valid_r <= 1'b0;
    end else begin
      logic [QPTR_W-1:0] issue;
      logic [QPTR_W-1:0] form;
      logic [ TXN_W-1:0] txn;
      undo_valid_r <= pend_undo && !i_flush;
      issue = issue_r + (ar_fire ? ar_count_r : '0) + QPTR_W'(drop_count);
      form  = form_r + (ar_load ? form_count : '0) + QPTR_W'(drop_count);
      txn   = txn_r + TXN_W'(ar_load) - TXN_W'(beat_taken && i_r.last) - TXN_W'(ar_withdraw);
      head_r <= head_r + QPTR_W'(answered);
      if (ar_load) begin
        ar_valid_r <= 1'b1;
      end else if (ar_fire || ar_withdraw) begin
        ar_valid_r <= 1'b0;
      end
      if (ar_withdraw) form = issue;
      last_waddr_r <= chain_waddr;
      last_tag_r   <= chain_tag;
      last_pos_r   <= chain_pos;
      last_first_r <= chain_first;
      last_count_r <= chain_count;
      last_multi_r <= chain_multi;
      last_full_r  <= chain_full;
      last_open_r  <= chain_open && !i_alq_end && drop_count == '0;
      if (push_count != '0) pend_r <= chain_pend;
      else if (pend_resolve) pend_r <= 1'b0;
      tail_r       <= tail_r + push_count;
      // a flush drops every word the manager has not taken, taken reads return as stale
      if (i_flush) begin
        ar_valid_r <= 1'b0;
        form = issue;
        tail_r      <= issue;
        last_open_r <= 1'b0;
        pend_r      <= 1'b0;
        if (ar_valid_r && !ar_fire && !ar_withdraw) txn = txn - TXN_W'(1'b1);
      end
      issue_r <= issue;
      form_r  <= form;
      txn_r   <= txn;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_r       <= form_ar;
      ar_count_r <= form_count;
      ar_iq_r    <= form_first.meta.iq;
      ar_tag_r   <= form_first.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_count != '0 && chain_pend) begin
      pend_hi_r     <= chain_pend_hi;
      pend_joined_r <= chain_pend_joined;
    end
    if (pend_undo) begin
      undo_pair_r  <= repeat_join;
      undo_index_r <= pend_index;
    end
  end

  axi_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_valid |-> i_mem_clear[ar_tag_r]);
  queue_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used <= QPTR_W'(QDEPTH) && flight <= used && waiting <= used &&
      txn_r <= TXN_W'(MAXI_OUTSTANDING));
  queue_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_count <= QPTR_W'(o_alq_free));
  stale_unsent_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ar_load |-> !stale_r[form_r[QIDX_W-1:0]]);
  rsp_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> flight != '0);
  burst_end_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_taken |-> i_r.last == burst_last_r[QIDX_W'(head_r+QPTR_W'(answered)-QPTR_W'(1'b1))]);
  // a tail copy is the only word of its beat, in slot 0
  logic tail_late;

  always_comb begin
    tail_late = 1'b0;
    for (int unsigned k = 1; k < AGU_SLOTS; k++) begin
      tail_late = tail_late || i_alq_push[k] && i_alq_meta[k].word && i_alq_meta[k].shift > 6'd32;
    end
  end

  slot0_shift_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alq_push[0] && i_alq_meta[0].word |->
      i_alq_meta[0].shift <= 6'd8 || i_alq_meta[0].shift > 6'd32);
  tail_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !tail_late && (!chain_pend || push_count <= QPTR_W'(1'b1)));
  // the repeat of a pending copy is word 0 of its group's first beat, so it comes in slot 0
  logic repeat_late;

  always_comb begin
    repeat_late = 1'b0;
    for (int unsigned k = 1; k < AGU_SLOTS; k++) begin
      repeat_late = repeat_late || i_alq_push[k] && i_alq_meta[k].word &&
          i_alq_meta[k].addr[PA_WIDTH-1:3] == last_waddr_r;
    end
  end

  repeat_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_r && last_open_r && i_alq_tag == last_tag_r |-> !repeat_late);
  burst_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_load |-> form_first.start || !form_first.meta.word);
  burst_page_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && o_ar.len != '0 |->
      ({1'b0, o_ar.addr[11:4]} + 9'(o_ar.len)) < 9'd256 &&
      o_ar.len < 8'(MAXI_BURST_BEATS));
  ar_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_ar_valid && !i_ar_ready && !i_aborting |=> i_aborting || o_ar_valid && $stable(
      o_ar
  ));
  // no read of an instruction is offered after one of its reads was refused
  refused_stop_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_ar_valid |-> !refused_r[ar_iq_r]);
  refused_drop_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ar_load |-> !refused_r[form_first.meta.iq]);
  // a cut load queues nothing more, and none of its words goes to the bus after the cut
  for (genvar k = 0; k < AGU_SLOTS; k++) begin : g_cut_push_a
    cut_no_push_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_cut && i_alq_push[k] |-> i_alq_meta[k].iq != i_cut_iq);
  end
  cut_no_read_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ar_load |-> !lapsed_r[form_r[QIDX_W-1:0]]);

endmodule
