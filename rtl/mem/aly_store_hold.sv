module aly_store_hold
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter  int unsigned DEPTH  = HOLD_WORDS,
    parameter  int unsigned SEQ_W  = 9,
    localparam int unsigned IDX_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = IDX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // queue head, offered every cycle
    input  logic [TCM_WORD_AW-1:0] i_head_word,
    input  logic [      SEQ_W-1:0] i_head_seq,
    input  logic [     JOIN_W-1:0] i_head_joined,
    input  logic [   IQ_IDX_W-1:0] i_head_iq,
    output logic                   o_full,
    output logic                   o_conflict,
    output logic                   o_forward_ok,
    output logic                   o_merge_ok,
    output logic [      IDX_W-1:0] o_tail_idx,
    output logic [      SEQ_W-1:0] o_next_seq,
    output logic                   o_tail_hit,
    input  logic                   i_seal,

    // the head taken: a new word, or merged into the last one
    input logic                 i_alloc,
    input logic                 i_alloc_merge,
    input logic                 i_alloc_forward,
    input logic                 i_alloc_ord,
    input logic [SEQ_W-1:0]     i_alloc_seq,
    // a store word, its write enable is known
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_req_t            i_alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // commit point
    input  logic                 i_stall,
    input  logic                 i_cut_valid,
    input  logic [  SEQ_W-1:0]   i_cut_seq,
    input  logic                 i_abort_valid,
    input  logic [  SEQ_W-1:0]   i_abort_seq,
    input  logic [ IQ_IDX_W-1:0] i_abort_iq,
    output logic                 o_abort_left,
    output logic                 o_abort_lost,
    input  logic [  SEQ_W-1:0]   i_resolved,
    output logic                 o_order_head,
    output logic [  SEQ_W-1:0]   o_order_first,
    output logic [  SEQ_W-1:0]   o_order_last,
    input  logic                 i_order_ok,
    output logic                 o_commit_valid,
    output tcm_req_t             o_commit_req,
    input  logic                 i_commit_gnt,
    output logic [  SEQ_W-1:0]   o_pop_span,
    output logic                 o_unresolved,
    output logic [  SEQ_W-1:0]   o_unresolved_seq,
    output logic                 o_fault,
    output logic [  SEQ_W-1:0]   o_fault_end,

    // bank responses and the store's own; corrections are counted above
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcm_rsp_t   i_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output store_rsp_t o_store_rsp,
    output logic       o_answer_busy,
    input  logic       i_answer_busy
);

  localparam logic [1:0] ST_READ = 2'd0;
  localparam logic [1:0] ST_READY = 2'd1;
  localparam logic [1:0] ST_DEAD = 2'd2;
  localparam logic [1:0] ST_BAD = 2'd3;
  localparam logic [SEQ_W-1:0] HALF = SEQ_W'(1) << (SEQ_W - 1);

  typedef struct packed {
    logic                   ord;
    logic [TCM_WORD_AW-1:0] word;
    logic [63:0]            base;
    logic [63:0]            data;
    logic [7:0]             strb;
    logic [SEQ_W-1:0]       first;
    logic [SEQ_W-1:0]       last;
    logic [JOIN_W:0]        span;
    mem_meta_t              meta;
  } hold_t;

  function automatic logic [63:0] merge(input logic [63:0] base, input logic [63:0] update,
                                        input logic [7:0] strb);
    logic [63:0] result;
    for (int unsigned i = 0; i < 8; i++) result[8*i+:8] = strb[i] ? update[8*i+:8] : base[8*i+:8];
    return result;
  endfunction

  // a before b in a window of half the sequence space
  function automatic logic earlier(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] distance;
    distance = b - a;
    return distance != '0 && distance < HALF;
  endfunction

  hold_t [DEPTH-1:0]      hold_r;
  mem_meta_t [TCM_RSP_LAT-1:0] commit_meta_r;
  logic      [TCM_RSP_LAT-1:0] commit_valid_r;
  logic  [DEPTH-1:0][1:0] state_r;
  logic  [IDX_W-1:0] head_r;
  logic  [COUNT_W-1:0] count_r;

  logic  [IDX_W-1:0] tail_idx;
  logic  [IDX_W-1:0] new_idx;
  hold_t             head;
  logic  [1:0]       head_state;
  // the last word is compared, not read whole
  /* verilator lint_off UNUSEDSIGNAL */
  hold_t             tail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              head_dropped;
  logic              head_dead;
  logic              head_ready;
  logic              pop;
  logic              emit;
  logic              early;
  logic              fill;
  logic              fill_full;
  logic              bad_fault;
  logic  [IDX_W-1:0] unres_idx;
  logic  [IDX_W-1:0] fill_idx;
  logic  [IDX_W-1:0] fill_age;
  logic              done;

  assign tail_idx = head_r + IDX_W'(count_r - COUNT_W'(1));
  assign new_idx  = head_r + IDX_W'(count_r);
  assign head     = hold_r[head_r];
  assign head_state = state_r[head_r];
  assign tail     = hold_r[tail_idx];
  assign o_full   = count_r == COUNT_W'(DEPTH);
  assign o_tail_idx = i_alloc_merge ? tail_idx : new_idx;
  assign o_next_seq = tail.last + SEQ_W'(1);
  assign o_tail_hit = count_r != '0 && tail.word == i_head_word;

  // a later request to a held word waits for its write, except the next element of the same word
  // and a full word, which takes an entry of its own behind it; a partial word whose only held
  // copy is the head takes the head's written value as its base in the cycle of that write, so
  // segments that meet on one word do not read it back after every write. Only a partial head
  // forwards: the bank refuses its write while a subordinate write to the word is still to be
  // reported, whereas a full word is written at once and an older report would follow it
  always_comb begin
    logic behind;
    o_conflict = 1'b0;
    behind     = 1'b0;
    for (int unsigned h = 0; h < DEPTH; h++) begin
      logic [IDX_W-1:0] age;
      age = IDX_W'(h) - head_r;
      if (COUNT_W'(age) < count_r && hold_r[h].word == i_head_word) begin
        o_conflict = 1'b1;
        if (age != '0) behind = 1'b1;
      end
    end
    o_forward_ok = o_commit_valid && !(&head.strb) && head.word == i_head_word && !behind;
    o_merge_ok = count_r != '0 && tail.word == i_head_word && state_r[tail_idx] != ST_DEAD &&
        tail.last + SEQ_W'(1) == i_head_seq && tail.meta.iq == i_head_iq && !i_cut_valid &&
        !i_abort_valid &&
        {1'b0, tail.meta.joined} + {1'b0, i_head_joined} < (JOIN_W + 1)'((1 << JOIN_W) - 1) &&
        !(count_r == COUNT_W'(1) && o_commit_valid);
  end

  // the oldest word leaves by its write, as dropped, or silently after its fault was reported
  // a failed word keeps the commit point below it until the cut it causes is in place. Every
  // entry is compared with the cuts and the commit point side by side, and the head pointer
  // only picks the results, because it starts the hold's longest paths
  logic [DEPTH-1:0] entry_behind_abort;
  logic [DEPTH-1:0] entry_aborted;
  logic [DEPTH-1:0] entry_dropped;
  logic [DEPTH-1:0] entry_ready;
  logic [DEPTH-1:0] entry_committed;

  // a dropped word still reading keeps its entry until the read is back; a word of another
  // instruction behind the abort cut waits
  always_comb begin
    for (int unsigned h = 0; h < DEPTH; h++) begin
      logic behind_cut;
      behind_cut            = i_cut_valid && !earlier(hold_r[h].first, i_cut_seq);
      entry_behind_abort[h] = i_abort_valid && !earlier(hold_r[h].first, i_abort_seq);
      entry_aborted[h]      = hold_r[h].meta.iq == i_abort_iq;
      entry_dropped[h]      = (state_r[h] == ST_READY || state_r[h] == ST_BAD) &&
          (behind_cut || (entry_behind_abort[h] && entry_aborted[h]));
      entry_ready[h]        = state_r[h] == ST_READY && !behind_cut && !entry_behind_abort[h];
      entry_committed[h]    = !earlier(i_resolved, hold_r[h].first);
    end
  end

  assign head_dead      = count_r != '0 && head_state == ST_DEAD && i_cut_valid;
  assign head_dropped   = count_r != '0 && entry_dropped[head_r];
  assign head_ready     = count_r != '0 && entry_ready[head_r] && !i_stall;
  assign o_commit_valid = head_ready && (head.ord ? i_order_ok : entry_committed[head_r]);

  // an ordered word goes in element order, which the queue decides over every bank
  assign o_order_head  = head_ready && head.ord;
  assign o_order_first = head.first;
  assign o_order_last  = head.last;

  always_comb begin
    o_commit_req       = '0;
    o_commit_req.valid = o_commit_valid;
    o_commit_req.we    = 1'b1;
    o_commit_req.addr  = head.word;
    o_commit_req.wdata = merge(head.base, head.data, head.strb);
    o_commit_req.wstrb = head.strb;
    o_commit_req.id    = {2'b11, 6'(head_r)};
    o_commit_req.held  = !(&head.strb);
  end

  assign emit = head_dropped && !i_rsp.valid && !i_stall;
  assign pop  = (o_commit_valid && i_commit_gnt) || head_dead || emit;
  // only writes count towards the ordered sequence; a store that drops words is flushed
  assign o_pop_span = o_commit_valid && i_commit_gnt ? SEQ_W'(head.span) : '0;

  // the oldest word still waiting for its read, or failed and not yet cut
  always_comb begin
    logic found;
    found            = 1'b0;
    o_unresolved_seq = '0;
    unres_idx        = head_r;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      logic [IDX_W-1:0] h;
      h = head_r + IDX_W'(a);
      if (!found && COUNT_W'(a) < count_r && state_r[h] != ST_READY) begin
        found            = 1'b1;
        o_unresolved_seq = hold_r[h].first;
        unres_idx        = h;
      end
    end
    o_unresolved = found;
  end

  // words of the aborted instruction, and those of them behind its cut
  always_comb begin
    o_abort_left = 1'b0;
    o_abort_lost = 1'b0;
    for (int unsigned h = 0; h < DEPTH; h++) begin
      logic [IDX_W-1:0] age;
      age = IDX_W'(h) - head_r;
      if (COUNT_W'(age) < count_r && entry_aborted[h]) begin
        o_abort_left = 1'b1;
        if (entry_behind_abort[h]) o_abort_lost = 1'b1;
      end
    end
  end

  // reads fill the base. A word that the store covers whole by the time its read returns, a
  // merge of this cycle included, ignores a double-bit error on that read
  assign fill_idx = i_rsp.id[IDX_W-1:0];
  assign fill_age = fill_idx - head_r;
  assign fill     = i_rsp.valid && i_rsp.id[7:6] == 2'b10 && state_r[fill_idx] == ST_READ &&
      COUNT_W'(fill_age) < count_r;
  assign fill_full = &(hold_r[fill_idx].strb |
      (i_alloc && i_alloc_merge && fill_idx == tail_idx ? i_alloc_req.wstrb : 8'h00));

  // A partial word with a failed read waits while a later element may still merge and cover it.
  // It faults at its first element once it is sealed: a word follows it in the hold, the next
  // word of the sequence cannot merge into it, or a cut lies after it. Under a cut it is dropped,
  // and behind an abort cut it waits, so it never answers beside a word that the cut drops.
  assign bad_fault = o_unresolved && state_r[unres_idx] == ST_BAD && !i_stall && !i_rsp.valid &&
      (unres_idx != tail_idx || ((i_seal || i_cut_valid) && !(i_alloc && i_alloc_merge))) &&
      !(i_cut_valid && !earlier(hold_r[unres_idx].first, i_cut_seq)) &&
      !entry_behind_abort[unres_idx];
  // a write granted before a flush finishes unseen, like a read
  assign done     = i_rsp.valid && i_rsp.id[7:6] == 2'b11 && commit_valid_r[TCM_RSP_LAT-1];
  // A write is performed when the bank takes it, so it is answered in its grant cycle. The answer
  // waits for the write's own response slot when the bank returns a response in that cycle, or
  // when an earlier write still waits for its own, so the answers keep the order of the writes.
  // An ordered word looks at every bank, so an ordered store is answered in element order.
  assign o_answer_busy = i_rsp.valid || commit_valid_r != '0;
  assign early         = o_commit_valid && i_commit_gnt && !o_answer_busy &&
      !(head.ord && i_answer_busy) && !bad_fault;
  assign o_fault  = bad_fault;
  assign o_fault_end = hold_r[unres_idx].last + SEQ_W'(1);

  // the written word's record, for its response

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      commit_valid_r <= '0;
    end else begin
      commit_valid_r <= {commit_valid_r[TCM_RSP_LAT-2:0], o_commit_valid && i_commit_gnt && !early};
    end
  end

  always_ff @(posedge i_clk) begin
    commit_meta_r <= {commit_meta_r[TCM_RSP_LAT-2:0], head.meta};
  end

  always_comb begin
    o_store_rsp = '0;
    if (done) begin
      o_store_rsp.valid = 1'b1;
      o_store_rsp.meta  = commit_meta_r[TCM_RSP_LAT-1];
    end else if (bad_fault) begin
      o_store_rsp.valid = 1'b1;
      o_store_rsp.err   = 1'b1;
      o_store_rsp.meta  = hold_r[unres_idx].meta;
    end else if (early) begin
      o_store_rsp.valid = 1'b1;
      o_store_rsp.meta  = head.meta;
    end else if (emit) begin
      o_store_rsp.valid   = 1'b1;
      o_store_rsp.err     = 1'b1;
      o_store_rsp.dropped = 1'b1;
      o_store_rsp.meta    = head.meta;
    end
  end

  // entries
  always_ff @(posedge i_clk) begin
    for (int unsigned h = 0; h < DEPTH; h++) begin
      if (i_alloc && !i_alloc_merge && IDX_W'(h) == new_idx) begin
        hold_r[h].ord   <= i_alloc_ord;
        if (i_alloc_forward) hold_r[h].base <= o_commit_req.wdata;
        hold_r[h].word  <= i_alloc_req.word;
        hold_r[h].data  <= i_alloc_req.wdata;
        hold_r[h].strb  <= i_alloc_req.wstrb;
        hold_r[h].first <= i_alloc_seq;
        hold_r[h].last  <= i_alloc_seq;
        hold_r[h].span  <= (JOIN_W + 1)'(1);
        hold_r[h].meta  <= i_alloc_req.meta;
      end else if (i_alloc && i_alloc_merge && IDX_W'(h) == tail_idx) begin
        hold_r[h].data        <= merge(hold_r[h].data, i_alloc_req.wdata, i_alloc_req.wstrb);
        hold_r[h].strb        <= hold_r[h].strb | i_alloc_req.wstrb;
        hold_r[h].last        <= i_alloc_seq;
        hold_r[h].span        <= hold_r[h].span + (JOIN_W + 1)'(1);
        hold_r[h].meta.joined <= hold_r[h].meta.joined + i_alloc_req.meta.joined + JOIN_W'(1);
      end
      // the subordinate's writes reach the base in their own cycle order, after the fill
      if (fill && !i_rsp.err && IDX_W'(h) == fill_idx) begin
        hold_r[h].base <= i_rsp.rdata;
      end else if (i_rsp.sub_we && state_r[h] == ST_READY && hold_r[h].word == i_rsp.sub_addr &&
                   !(i_alloc_forward && IDX_W'(h) == new_idx)) begin
        hold_r[h].base <= i_rsp.sub_wdata;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      count_r <= '0;
      state_r <= '{default: ST_DEAD};
    end else begin
      head_r  <= head_r + IDX_W'(pop);
      count_r <= count_r + COUNT_W'(i_alloc && !i_alloc_merge) - COUNT_W'(pop);
      for (int unsigned h = 0; h < DEPTH; h++) begin
        if (i_alloc && !i_alloc_merge && IDX_W'(h) == new_idx) begin
          state_r[h] <= (&i_alloc_req.wstrb || i_alloc_forward) ? ST_READY : ST_READ;
        end else if (fill && IDX_W'(h) == fill_idx) begin
          state_r[h] <= i_rsp.err && !fill_full ? ST_BAD : ST_READY;
        end else if (bad_fault && IDX_W'(h) == unres_idx) begin
          state_r[h] <= ST_DEAD;
        end else if (i_alloc && i_alloc_merge && IDX_W'(h) == tail_idx && state_r[h] == ST_BAD &&
                     &(hold_r[h].strb | i_alloc_req.wstrb)) begin
          state_r[h] <= ST_READY;
        end
      end
    end
  end

  alloc_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(i_alloc && !i_alloc_merge) || (!o_full || pop));
  merge_allowed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(i_alloc && i_alloc_merge) || (o_merge_ok));
  alloc_free_word_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(i_alloc && !i_alloc_merge && !(&i_alloc_req.wstrb) && !i_alloc_forward) || (!o_conflict));
  // a forwarded word is taken only while the head writes that word
  forward_on_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !i_alloc_forward || (i_alloc && !i_alloc_merge && o_forward_ok && pop));
  // no write while an earlier element of the store is unresolved
  commit_point_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(o_commit_valid && !head.ord) || (!earlier(i_resolved, head.first) && head_state == ST_READY));
  // one word never carries bytes from both sides of a cut
  cut_side_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(o_commit_valid) || ((!i_cut_valid || earlier(head.last, i_cut_seq)) &&
      (!i_abort_valid || earlier(head.last, i_abort_seq))));
  // words under a failure cut share its number, and are dropped
  held_in_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(count_r > COUNT_W'(1)) || (earlier(head.last, hold_r[head_r+IDX_W'(1)].first)) ||
      (i_cut_valid && !earlier(hold_r[head_r+IDX_W'(1)].first, i_cut_seq)));
  commit_rsp_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !commit_valid_r[TCM_RSP_LAT-1] || (i_rsp.valid && i_rsp.id[7:6] == 2'b11));
  one_answer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    {2'b0, done} + {2'b0, bad_fault} + {2'b0, early} + {2'b0, emit} <= 3'd1);
  span_matches_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(count_r != '0) || (SEQ_W'(head.span) == head.last - head.first + SEQ_W'(1)));
  count_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

endmodule
