module aly_stu
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // checked element writes from the AGU
    input  logic       [          AGU_SLOTS-1:0] i_push,
    input  logic                                 i_push_end,
    input  logic       [              TAG_W-1:0] i_push_tag,
    input  logic       [          AGU_SLOTS-1:0] i_push_axi,
    input  bank_push_t [          AGU_SLOTS-1:0] i_push_req,
    output logic       [$clog2(SDQ_DEPTH+1)-1:0] o_free,

    // younger load words against queued stores, by address only: the probe's valid comes late
    // from the address check, so the consumer applies it
    input  bank_push_t [AGU_SLOTS-1:0] i_probe,
    output logic       [AGU_SLOTS-1:0] o_overlap,

    // release
    input  logic       [   WINDOW-1:0]             i_mem_clear,
    input  logic       [   WINDOW-1:0]             i_store_chain,
    input  mem_fault_t [ IQ_DEPTH-1:0]             i_iq_fault,
    input  logic       [TCM_BANKS-1:0][BQ_IDX_W:0] i_bank_free,
    output bank_push_t [AGU_SLOTS-1:0]             o_st_push,
    output logic                                   o_st_maybe,
    output logic                                   o_st_seal,
    input  store_rsp_t [TCM_BANKS-1:0]             i_store_rsp,

    // watchdog abort of the oldest instruction
    input  logic                i_abort,
    input  logic                i_aborting,
    input  logic [IQ_IDX_W-1:0] i_abort_iq,
    output logic                o_abort_elem_valid,
    output logic [    VL_W-1:0] o_abort_elem,
    output logic [         2:0] o_abort_field,

    // AXI writes
    input  logic      i_posted,
    input  logic      i_quarantine,
    input  logic      i_aw_refused,
    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output axi_areq_t o_aw,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output axi_wreq_t o_w,
    input  logic      i_b_valid,
    output logic      o_b_ready,
    input  axi_err_e  i_b_err,
    input  logic      i_b_refused,

    // per-instruction progress
    output logic       [ IQ_DEPTH-1:0][   CNT_W-1:0] o_finished,
    output logic       [RSP_PORTS-1:0]               o_fault,
    output mem_fault_t [RSP_PORTS-1:0]               o_fault_info,
    output logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] o_fault_iq,
    output logic                                     o_unsure,
    output logic       [ IQ_IDX_W-1:0]               o_unsure_iq,
    output logic       [          7:0]               o_unsure_count,
    output logic                                     o_idle
);

  localparam int unsigned SPTR_W = $clog2(SDQ_DEPTH);
  localparam int unsigned SCNT_W = SPTR_W + 1;

  typedef struct packed {
    logic                  axi;
    logic [TAG_W-1:0]      tag;
    logic [TCM_BANK_W-1:0] bank;
    bank_req_t             req;
  } sdq_t;

  // the entry pushed last, for the links of the next push
  typedef struct packed {
    logic                axi_word;
    logic [IQ_IDX_W-1:0] iq;
    logic [TAG_W-1:0]    tag;
    logic [PA_WIDTH-4:0] word;
  } pushed_t;

  sdq_t [SDQ_DEPTH-1:0] sdq_r;
  // the last word of a run, known when it is pushed or when its store's last beat goes
  logic [SDQ_DEPTH-1:0] ends_r;
  // An AXI unit-stride word that continues the run of the entry pushed before it (chained), as
  // the same word (same_word) or the next one in its page. An open-top word's upper bytes belong
  // to the next group, whose first word repeats it.
  logic [SDQ_DEPTH-1:0] chained_r;
  logic [SDQ_DEPTH-1:0] same_word_r;
  logic [SDQ_DEPTH-1:0] open_top_r;

  function automatic logic [63:0] merge_word(input logic [63:0] base, input logic [63:0] update,
                                             input logic [7:0] strb);
    logic [63:0] result;
    for (int unsigned i = 0; i < 8; i++) result[8*i+:8] = strb[i] ? update[8*i+:8] : base[8*i+:8];
    return result;
  endfunction

  // an entry at or after its instruction's first fault is never written
  function automatic logic at_fault(logic [IQ_IDX_W-1:0] iq, logic [VL_W-1:0] elem,
                                    logic [2:0] field);
    return i_iq_fault[iq].valid && {elem, field} >= {i_iq_fault[iq].elem, i_iq_fault[iq].field};
  endfunction

  // Each entry's fault is taken from the record of the cycle before, so the release starts from
  // registers. A record that is one cycle late only ever passes a word that something else
  // stops: an address fault has no later entry, the bank queues drop every word after a
  // double-bit error's cut, and an AXI error holds its store through risky_held_r below.
  // A pushed entry starts clear, because the record it would see may be its slot's last owner's.
  logic [SDQ_DEPTH-1:0] fault_r;
  logic [ IQ_DEPTH-1:0] risky_held_r;
  logic [1:0][IQ_DEPTH-1:0] owed_held_r;

  logic [  SPTR_W-1:0] head_r;

  // the head and the three entries behind it are read through their own registered indices
  logic [AGU_SLOTS-1:0][SPTR_W-1:0] head_at_r;
  sdq_t [AGU_SLOTS-1:0]             head_entry;
  logic [AGU_SLOTS-1:0]             head_ends;
  logic [AGU_SLOTS-1:0]             head_fault;
  logic [AGU_SLOTS-1:0]             head_chained;
  logic [AGU_SLOTS-1:0]             head_same;
  logic [AGU_SLOTS-1:0]             head_open;

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      head_entry[k]   = sdq_r[head_at_r[k]];
      head_fault[k]   = fault_r[head_at_r[k]];
      head_ends[k]    = ends_r[head_at_r[k]];
      head_chained[k] = chained_r[head_at_r[k]];
      head_same[k]    = same_word_r[head_at_r[k]];
      head_open[k]    = open_top_r[head_at_r[k]];
    end
  end
  logic [  SCNT_W-1:0] count_r;
  logic [  SCNT_W-1:0] push_count;
  logic [  SCNT_W-1:0] pop_count;
  logic                tcm_pop_all;
  logic                axi_pop_all;

  assign o_free = SCNT_W'(SDQ_DEPTH) - count_r;

  always_comb begin
    push_count = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      push_count = push_count + SCNT_W'(i_push[k]);
    end
  end

  // overlap check against every queued word
  always_comb begin
    o_overlap = '0;
    for (int unsigned e = 0; e < SDQ_DEPTH; e++) begin
      logic [SPTR_W-1:0] distance;
      logic              live;
      distance = SPTR_W'(e) - head_r;
      live     = SCNT_W'(distance) < count_r && !sdq_r[e].axi;
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (live && i_probe[k].bank == sdq_r[e].bank &&
            i_probe[k].req.word == sdq_r[e].req.word) begin
          o_overlap[k] = 1'b1;
        end
      end
    end
  end

  // AXI writes: runs of unit-stride words become bursts, one in flight unless posted
  localparam int unsigned BURST_WORDS = 16;

  logic                       axi_release;
  logic                       axi_refuse;
  logic                       axi_start;
  logic                       axi_single;
  logic                       axi_end;
  logic                       axi_end_word;
  logic                       head_stops;
  logic                       axi_close;
  logic      [           2:0] axi_take;
  logic      [           2:0] axi_words;
  logic      [           2:0] axi_writes;
  logic      [ AGU_SLOTS-1:0] axi_same;
  logic      [           7:0] axi_elems;
  logic                       axi_room;
  logic      [  IQ_DEPTH-1:0] owed;
  logic      [  IQ_DEPTH-1:0] owed_any;
  logic                       axi_posted;
  logic                       axi_last_ends;
  logic                       store_end;
  logic                       burst_open;
  logic                       burst_ended;
  logic                       burst_full;
  logic      [  IQ_IDX_W-1:0] burst_iq;
  logic      [      VL_W-1:0] burst_elem;
  logic      [           2:0] burst_field;
  logic                       burst_withdraw;
  logic      [           4:0] burst_left;
  logic                       burst_cont;
  logic                       late_end;
  logic      [  IQ_DEPTH-1:0] risky;
  logic                       answered;
  logic      [  IQ_IDX_W-1:0] answered_iq;
  logic      [           4:0] answered_entries;
  logic                       withdrawn;
  logic      [  IQ_IDX_W-1:0] withdrawn_iq;
  logic      [           4:0] withdrawn_entries;
  logic                       axi_idle;
  logic       [          1:0] axi_fault;
  mem_fault_t [          1:0] axi_fault_info;
  logic       [1:0][IQ_IDX_W-1:0] axi_fault_iq;

  // the last refusal of a store and the fault it reports
  typedef struct packed {
    logic                valid;
    logic [IQ_IDX_W-1:0] iq;
    logic [VL_W-1:0]     elem;
    logic [2:0]          field;
  } refused_t;

  refused_t                   refused_r;
  refused_t                   refuse_fault_r;
  logic      [  PA_WIDTH-1:0] refuse_addr_r;

  // a run of contiguous words of one instruction at the head, inside one 4 KiB page
  logic                                  run_word;
  logic    [AGU_SLOTS-1:0]               run_drop;
  logic    [AGU_SLOTS-1:0][PA_WIDTH-1:0] run_addr;
  logic    [AGU_SLOTS-1:0][        63:0] run_data;
  logic    [AGU_SLOTS-1:0][         7:0] run_strb;
  logic    [AGU_SLOTS-1:0][         2:0] run_size;
  logic    [AGU_SLOTS-1:0]               run_link;
  logic    [          2:0]               run;
  logic    [AGU_SLOTS-1:0][        63:0] axi_data;
  logic    [AGU_SLOTS-1:0][         7:0] axi_strb;
  logic    [AGU_SLOTS-1:0][        63:0] word_data;
  logic    [AGU_SLOTS-1:0][         7:0] word_strb;

  // the links were found when the entries were pushed, the run is the leading ones
  always_comb begin
    logic joined;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      run_drop[k] = head_fault[k];
      run_addr[k] = head_entry[k].req.meta.addr;
      run_data[k] = head_entry[k].req.wdata;
      run_strb[k] = head_entry[k].req.wstrb;
      run_size[k] = head_entry[k].req.meta.size;
    end
    run_word = head_entry[0].req.meta.word;
    run_link = '0;
    for (int unsigned k = 1; k < AGU_SLOTS; k++) begin
      run_link[k] = SCNT_W'(k) < count_r && head_chained[k] && !head_ends[k-1] && !run_drop[k];
    end
    run    = 3'd1;
    joined = run_word && !head_entry[0].req.meta.seg;
    for (int unsigned k = 1; k < AGU_SLOTS; k++) begin
      joined = joined && run_link[k];
      if (joined) run = run + 3'd1;
    end
  end

  // A word and its repeat at the head go out as one write with both strobes. The repeat is taken
  // whenever its first copy is, because it adds no beat slot.
  always_comb begin
    axi_data = run_data;
    axi_strb = run_strb;
    for (int unsigned k = 0; k + 1 < AGU_SLOTS; k++) begin
      if (run_link[k+1] && head_same[k+1]) begin
        axi_data[k] = merge_word(run_data[k], run_data[k+1], run_strb[k+1]);
        axi_strb[k] = run_strb[k] | run_strb[k+1];
      end
    end
  end

  // Writes of a release, packed past a repeat merged into its first copy, so each goes to a fixed
  // beat slot. Two repeats are at least six linked entries apart, so a release holds at most one.
  always_comb begin
    logic shifted;
    shifted = 1'b0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      shifted      = shifted || (k != 0 && axi_same[k]);
      word_data[k] = axi_data[k];
      word_strb[k] = axi_strb[k];
      if (shifted && k + 1 < AGU_SLOTS) begin
        word_data[k] = axi_data[(k+1)%AGU_SLOTS];
        word_strb[k] = axi_strb[(k+1)%AGU_SLOTS];
      end
    end
  end

  // The head continues the open burst by its own link. While a burst is open and not ended, the
  // entry before the head is the burst's last word, because any other pop closes the burst in
  // its cycle. A full burst whose last word is open at the top takes only that word's repeat.
  assign burst_cont = burst_open && !burst_ended && head_entry[0].axi && head_chained[0] &&
      (head_same[0] || !burst_full);

  // the entries taken, the words they add, the writes they make, the elements they hold and
  // whether the burst ends with them; a repeated word adds no beat slot
  always_comb begin
    logic [2:0] words;
    logic [2:0] writes;
    logic       fits;
    logic       last_ends;
    logic       last_open;
    logic       last_page;
    axi_start  = !burst_cont;
    axi_single = !run_word;
    axi_same   = head_same;
    axi_same[0] = burst_cont && head_same[0];
    axi_take   = '0;
    axi_words  = '0;
    axi_writes = '0;
    axi_elems  = '0;
    last_ends  = 1'b0;
    last_open  = 1'b0;
    last_page  = 1'b0;
    words      = '0;
    writes     = '0;
    fits       = 1'b1;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      words  = words + 3'(!axi_same[k]);
      writes = writes + 3'(k == 0 || !axi_same[k]);
      fits  = fits && 3'(k) < run && (!burst_cont || 5'(words) <= burst_left);
      if (fits) begin
        axi_take   = 3'(k + 1);
        axi_words  = words;
        axi_writes = writes;
        axi_elems = axi_elems + 8'($countones(run_strb[k]) >> run_size[k]);
        last_ends = head_ends[k];
        last_open = head_open[k];
        last_page = run_addr[k][11:3] == 9'h1ff;
      end
    end
    if (axi_single) axi_elems = 8'd1;
    axi_last_ends = last_ends;
    axi_end_word = axi_single || head_entry[0].req.meta.seg || last_ends ||
        (!last_open && (last_page || (burst_cont && 5'(axi_words) == burst_left)));
  end

  assign axi_end = axi_end_word || late_end;

  // consecutive TCM elements of one store in the same word become one write, the later
  // element's bytes winning; joins are decided from the queue alone, never from the release
  logic [AGU_SLOTS-1:0] joins;

  always_comb begin
    joins = '0;
    for (int unsigned k = 1; k < AGU_SLOTS; k++) begin
      sdq_t entry;
      sdq_t prev;
      entry   = head_entry[k];
      prev    = head_entry[k-1];
      joins[k] = SCNT_W'(k) < count_r && !entry.axi && !prev.axi && !run_drop[k] &&
          entry.req.meta.iq == prev.req.meta.iq && entry.tag == prev.tag &&
          entry.bank == prev.bank && entry.req.word == prev.req.word;
    end
  end

  // write responses are registered here like reads in the load unit, so each bank offers one
  // fault per cycle
  store_rsp_t [TCM_BANKS-1:0] store_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      store_rsp_r <= '0;
    end else begin
      store_rsp_r <= i_store_rsp;
    end
  end

  // TCM element writes released and not yet answered
  localparam int unsigned OPEN_W = SCNT_W + 3;
  logic [OPEN_W-1:0] tcm_open_r;
  logic [OPEN_W-1:0] tcm_released;
  logic [OPEN_W-1:0] tcm_answered;

  always_comb begin
    tcm_answered = '0;
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      if (store_rsp_r[b].valid) begin
        tcm_answered = tcm_answered + OPEN_W'(store_rsp_r[b].meta.joined) + OPEN_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tcm_open_r <= '0;
    end else begin
      tcm_open_r <= tcm_open_r + tcm_released - tcm_answered;
    end
  end

  // each head entry's write with the entries that join it merged in, from the queue alone; a
  // release only picks which of them go, so the data never waits on the release decision
  bank_req_t [AGU_SLOTS-1:0] run_req;

  always_comb begin
    for (int unsigned n = 0; n < AGU_SLOTS; n++) begin
      int unsigned k;
      k          = AGU_SLOTS - 1 - n;
      run_req[k] = head_entry[k].req;
      if (k + 1 < AGU_SLOTS && joins[(k+1)%AGU_SLOTS]) begin
        run_req[k].wdata = merge_word(
          run_req[k].wdata, run_req[(k+1)%AGU_SLOTS].wdata, run_req[(k+1)%AGU_SLOTS].wstrb
        );
        run_req[k].wstrb = run_req[k].wstrb | run_req[(k+1)%AGU_SLOTS].wstrb;
        run_req[k].meta.joined = run_req[(k+1)%AGU_SLOTS].meta.joined + JOIN_W'(1);
      end
      run_req[k].meta.partial = run_req[k].wstrb != 8'hff;
    end
  end

  // release from the head in order. Every slot's outcome is found side by side and a slot goes
  // when every slot before it goes, so no decision waits on the one before it
  bank_push_t [AGU_SLOTS-1:0] release_push;
  logic       [AGU_SLOTS-1:0] slot_drop;
  logic       [AGU_SLOTS-1:0] slot_follows;
  logic       [AGU_SLOTS-1:0] slot_go;
  logic       [AGU_SLOTS-1:0] slot_released;
  logic       [ IQ_DEPTH-1:0] risky_any;

  assign o_st_push = release_push;
  assign risky_any = risky | risky_held_r;

  // TCM words pass the barrier, or follow older stores in the one store sequence of the bank
  // queues; an abort stops the following until its store has completed, because the cut of a
  // store that lost words in this queue would not hold back the words behind them
  logic [WINDOW-1:0] tcm_clear;

  assign tcm_clear = i_mem_clear | (i_aborting ? '0 : i_store_chain);

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      slot_drop[k]    = head_fault[k] ||
          (i_aborting && head_entry[k].req.meta.iq == i_abort_iq);
      // merged into the write of the element before it
      slot_follows[k] = k != 0 && joins[k] && !slot_drop[(k+AGU_SLOTS-1)%AGU_SLOTS];
    end
  end

  always_comb begin
    logic [BQ_IDX_W:0] taken;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      sdq_t entry;
      entry = head_entry[k];
      taken = '0;
      for (int unsigned j = 0; j < k; j++) begin
        if (head_entry[j].bank == entry.bank && !slot_follows[j] && !slot_drop[j]) begin
          taken = taken + (BQ_IDX_W + 1)'(1'b1);
        end
      end
      // a TCM element waits for every AXI write of its store still open, in either mode
      slot_go[k] = SCNT_W'(k) < count_r &&
          (slot_follows[k] || slot_drop[k] ||
           (tcm_clear[entry.tag] && !risky_any[entry.req.meta.iq] && !entry.axi &&
            !(burst_open && burst_iq == entry.req.meta.iq) &&
            taken < i_bank_free[entry.bank] && !owed_any[entry.req.meta.iq]));
    end
  end

  always_comb begin
    logic all_go;
    logic head_axi;
    all_go       = 1'b1;
    pop_count    = '0;
    tcm_released = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      all_go                = all_go && slot_go[k];
      slot_released[k]      = all_go;
      release_push[k].valid = all_go && !slot_follows[k] && !slot_drop[k];
      release_push[k].bank  = head_entry[k].bank;
      release_push[k].req   = run_req[k];
      pop_count             = pop_count + SCNT_W'(all_go);
      tcm_released          = tcm_released + OPEN_W'(all_go && !slot_drop[k]);
    end

    // an AXI write is performed only once every TCM word before it is written. It also checks the
    // fault record of this cycle, because posted writes have no risky hold after an error
    head_axi = count_r != '0 && head_entry[0].axi && !slot_drop[0] &&
        !at_fault(head_entry[0].req.meta.iq, head_entry[0].req.meta.elem,
                  head_entry[0].req.meta.field) &&
        i_mem_clear[head_entry[0].tag] && !risky_any[head_entry[0].req.meta.iq] &&
        !(refused_r.valid && refused_r.iq == head_entry[0].req.meta.iq);
    // in quarantine a new write is refused here, taking no slot that a dead burst may hold
    axi_refuse  = head_axi && !burst_cont && i_quarantine && tcm_open_r == '0 && !i_flush;
    axi_release = head_axi && (burst_cont || axi_room) && !axi_refuse && tcm_open_r == '0 &&
        !i_flush;
    tcm_pop_all = pop_count == count_r;
    axi_pop_all = SCNT_W'(axi_take) == count_r;
    if (axi_release) pop_count = SCNT_W'(axi_take);
    head_stops = count_r != '0 && !(burst_cont && head_axi);
  end

  // Nothing joins the TCM words released so far: the store's last entry goes, its last beat
  // comes after its entries have gone, or an AXI element waits at the head. The bank queues then
  // fault a word with a failed read that those words do not cover.
  assign o_st_seal = |(slot_released & head_ends) || late_end ||
      (count_r != '0 && head_entry[0].axi);

  // a head word that cannot join closes the open burst
  assign axi_close = !axi_release && burst_open && !burst_ended && (head_stops || late_end);

  // A posted store whose earlier write failed drops the rest of its run, so its open burst is
  // withdrawn whole rather than sent short. The fault of this cycle is checked, as for the head.
  always_comb begin
    burst_withdraw = burst_open && (at_fault(burst_iq, burst_elem, burst_field) ||
                                    (refused_r.valid && refused_r.iq == burst_iq));
  end

  // The last beat of a store without a word in it ends the run of the word pushed before. Both
  // pop counts are compared ahead, so the AXI release, which waits on this cycle's fault record,
  // only selects on the way to the seal.
  always_comb begin
    late_end = i_push_end && i_push == '0 && (axi_release ? axi_pop_all : tcm_pop_all);
  end

  // performed writes and words dropped after the store's first fault, summed as a tree from
  // registers alone; drops count a cycle after they leave, the answers as they arrive
  localparam int unsigned TERMS = 16;
  logic [AGU_SLOTS-1:0]               dropped_r;
  logic [AGU_SLOTS-1:0][IQ_IDX_W-1:0] dropped_iq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      dropped_r    <= '0;
      dropped_iq_r <= '0;
    end else begin
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        dropped_r[k]    <= slot_released[k] && slot_drop[k];
        dropped_iq_r[k] <= head_entry[k].req.meta.iq;
      end
    end
  end

  // the terms of one cycle sum to at most 108, so the tree is summed at 7 bits
  localparam int unsigned SUM_W = 7;

  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      logic [TERMS-1:0][SUM_W-1:0] term;
      term = '0;
      for (int unsigned b = 0; b < TCM_BANKS; b++) begin
        if (store_rsp_r[b].valid && store_rsp_r[b].meta.iq == IQ_IDX_W'(i)) begin
          term[b] = SUM_W'(store_rsp_r[b].meta.joined) + SUM_W'(1'b1);
        end
      end
      if (answered && answered_iq == IQ_IDX_W'(i)) term[TCM_BANKS] = SUM_W'(answered_entries);
      if (withdrawn && withdrawn_iq == IQ_IDX_W'(i)) term[TCM_BANKS+1] = SUM_W'(withdrawn_entries);
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        term[TCM_BANKS+2+k] = SUM_W'(dropped_r[k] && dropped_iq_r[k] == IQ_IDX_W'(i));
      end
      for (int unsigned width = TERMS / 2; width >= 1; width = width / 2) begin
        for (int unsigned t = 0; t < width; t++) term[t] = term[2*t] + term[2*t+1];
      end
      o_finished[i] = CNT_W'(term[0]);
    end
  end

  // a superset of the cycles with a bank push, from the head entry alone
  always_comb begin
    logic [IQ_IDX_W-1:0] iq;
    logic                drop;
    iq = head_entry[0].req.meta.iq;
    drop = head_fault[0] || (i_aborting && iq == i_abort_iq);
    o_st_maybe = count_r != '0 &&
        (drop || (tcm_clear[head_entry[0].tag] && !risky_any[iq] && !head_entry[0].axi));
    o_abort_elem_valid = count_r != '0 && iq == i_abort_iq;
    o_abort_elem = head_entry[0].req.meta.elem;
    o_abort_field = head_entry[0].req.meta.field;
  end

  aly_stu_axi #(
      .WORDS_MAX  (AGU_SLOTS),
      .BURST_WORDS(BURST_WORDS)
  ) u_axi (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_flush),
      .i_posted        (axi_posted),
      .o_room          (axi_room),
      .o_owed          (owed),
      .o_burst_open    (burst_open),
      .o_burst_ended   (burst_ended),
      .o_burst_full    (burst_full),
      .o_burst_iq      (burst_iq),
      .o_burst_elem    (burst_elem),
      .o_burst_field   (burst_field),
      .i_withdraw      (burst_withdraw),
      .o_burst_left    (burst_left),
      .i_release       (axi_release),
      .i_release_start (axi_start),
      .i_release_single(axi_single),
      .i_release_unit  (run_word && !head_entry[0].req.meta.seg),
      .i_release_end   (axi_end),
      .i_release_entries(axi_take),
      .i_release_words (axi_words),
      .i_release_repeat(axi_same[0]),
      .i_release_writes(axi_writes),
      .i_release_iq    (head_entry[0].req.meta.iq),
      .i_release_elem  (head_entry[0].req.meta.elem),
      .i_release_field (head_entry[0].req.meta.field),
      .i_release_addr  (run_addr[0]),
      .i_release_size  (run_size[0]),
      .i_release_elems (axi_elems),
      .i_release_data  (word_data),
      .i_release_strb  (word_strb),
      .i_close         (axi_close),
      .o_risky         (risky),
      .i_abort            (i_abort),
      .o_aw_valid         (o_aw_valid),
      .i_aw_ready         (i_aw_ready),
      .o_aw               (o_aw),
      .o_w_valid          (o_w_valid),
      .i_w_ready          (i_w_ready),
      .o_w                (o_w),
      .i_b_valid          (i_b_valid),
      .o_b_ready          (o_b_ready),
      .i_b_err            (i_b_err),
      .i_b_refused        (i_b_refused),
      .o_answered         (answered),
      .o_answered_iq      (answered_iq),
      .o_answered_entries (answered_entries),
      .o_withdrawn        (withdrawn),
      .o_withdrawn_iq     (withdrawn_iq),
      .o_withdrawn_entries(withdrawn_entries),
      .o_fault            (axi_fault),
      .o_fault_info       (axi_fault_info),
      .o_fault_iq         (axi_fault_iq),
      .o_unsure           (o_unsure),
      .o_unsure_iq        (o_unsure_iq),
      .o_unsure_count     (o_unsure_count),
      .o_idle             (axi_idle)
  );

  // A refusal in quarantine holds the rest of its store until its fault is in the record, because
  // the quarantine can end before. A write refused by the manager is the one the store unit
  // offered last, whose burst record is still the open one.
  refused_t head_refusal;

  assign head_refusal = '{
      valid: axi_refuse,
      iq: head_entry[0].req.meta.iq,
      elem: head_entry[0].req.meta.elem,
      field: head_entry[0].req.meta.field
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      refused_r      <= '0;
      refuse_fault_r <= '0;
    end else begin
      refuse_fault_r <= head_refusal;
      if (i_aw_refused) begin
        refused_r <= '{valid: 1'b1, iq: burst_iq, elem: burst_elem, field: burst_field};
      end else if (axi_refuse) begin
        refused_r <= head_refusal;
      end else if (at_fault(refused_r.iq, refused_r.elem, refused_r.field)) begin
        refused_r.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (axi_refuse) refuse_addr_r <= run_addr[0];
  end

  // TCM faults and the AXI ports. The write port of a watchdog withdrawal also reports refusals,
  // and the two never meet, because a store being aborted releases nothing.
  always_comb begin
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      o_fault[b]            = store_rsp_r[b].valid && store_rsp_r[b].err;
      o_fault_iq[b]         = store_rsp_r[b].meta.iq;
      o_fault_info[b]       = '0;
      o_fault_info[b].valid = o_fault[b];
      o_fault_info[b].cause = CAUSE_STORE_ACCESS;
      o_fault_info[b].src   = store_rsp_r[b].dropped ? FSRC_WATCHDOG : FSRC_ECC;
      o_fault_info[b].elem  = store_rsp_r[b].meta.elem;
      o_fault_info[b].field = store_rsp_r[b].meta.field;
      o_fault_info[b].tval  = 64'(store_rsp_r[b].meta.addr);
    end
    o_fault[TCM_BANKS]        = axi_fault[0];
    o_fault_info[TCM_BANKS]   = axi_fault_info[0];
    o_fault_iq[TCM_BANKS]     = axi_fault_iq[0];
    o_fault[TCM_BANKS+1]      = axi_fault[1] || refuse_fault_r.valid;
    o_fault_info[TCM_BANKS+1] = axi_fault_info[1];
    o_fault_iq[TCM_BANKS+1]   = axi_fault_iq[1];
    if (refuse_fault_r.valid) begin
      o_fault_info[TCM_BANKS+1]       = '0;
      o_fault_info[TCM_BANKS+1].valid = 1'b1;
      o_fault_info[TCM_BANKS+1].cause = CAUSE_STORE_ACCESS;
      o_fault_info[TCM_BANKS+1].src   = FSRC_QUARANTINE;
      o_fault_info[TCM_BANKS+1].elem  = refuse_fault_r.elem;
      o_fault_info[TCM_BANKS+1].field = refuse_fault_r.field;
      o_fault_info[TCM_BANKS+1].tval  = 64'(refuse_addr_r);
      o_fault_iq[TCM_BANKS+1]         = refuse_fault_r.iq;
    end
  end

  // links of each pushed entry to the one pushed before it, compared side by side and picked by
  // the pushes, so the late push valids only select
  pushed_t                  pushed_r;
  pushed_t [AGU_SLOTS-1:0]  push_record;
  logic    [AGU_SLOTS-1:0]  push_chained;
  logic    [AGU_SLOTS-1:0]  push_same;

  function automatic logic [1:0] link_of(pushed_t earlier, pushed_t entry);
    logic related;
    logic same;
    logic next;
    related = earlier.axi_word && entry.axi_word && earlier.iq == entry.iq && earlier.tag == entry.tag &&
        entry.word[PA_WIDTH-4:9] == earlier.word[PA_WIDTH-4:9];
    same = entry.word[8:0] == earlier.word[8:0];
    next = {1'b0, entry.word[8:0]} == {1'b0, earlier.word[8:0]} + 10'd1;
    return {related && (same || next), related && same};
  endfunction

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      push_record[k].axi_word = i_push_axi[k] && i_push_req[k].req.meta.word &&
          !i_push_req[k].req.meta.seg;
      push_record[k].iq = i_push_req[k].req.meta.iq;
      push_record[k].tag = i_push_tag;
      push_record[k].word = i_push_req[k].req.meta.addr[PA_WIDTH-1:3];
    end
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      {push_chained[k], push_same[k]} = link_of(pushed_r, push_record[k]);
      for (int unsigned j = 0; j < k; j++) begin
        if (i_push[j]) {push_chained[k], push_same[k]} = link_of(push_record[j], push_record[k]);
      end
    end
  end

  // a store's first entry never links, even to an older store on the same issue-queue slot and tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_push_end) begin
      pushed_r <= '0;
    end else begin
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (i_push[k]) pushed_r <= push_record[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic [SPTR_W-1:0] slot;
    logic [AGU_SLOTS-1:0] later;
    slot = head_r + SPTR_W'(count_r);
    later = '0;
    for (int unsigned k = AGU_SLOTS - 1; k > 0; k--) later[k-1] = later[k] || i_push[k];
    if (i_push_end && i_push == '0 && pop_count < count_r) begin
      ends_r[slot-SPTR_W'(1'b1)] <= 1'b1;
    end
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      if (i_push[k]) begin
        sdq_r[slot].axi   <= i_push_axi[k];
        ends_r[slot]      <= i_push_end && !later[k];
        chained_r[slot]   <= push_chained[k];
        same_word_r[slot] <= push_same[k];
        open_top_r[slot]  <= push_record[k].axi_word && i_push_req[k].req.meta.shift > 6'd32;
        sdq_r[slot].tag   <= i_push_tag;
        sdq_r[slot].bank  <= i_push_req[k].bank;
        sdq_r[slot].req   <= i_push_req[k].req;
        slot = slot + SPTR_W'(1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fault_r <= '0;
    end else begin
      logic [SPTR_W-1:0] slot;
      for (int unsigned e = 0; e < SDQ_DEPTH; e++) begin
        fault_r[e] <= at_fault(sdq_r[e].req.meta.iq, sdq_r[e].req.meta.elem, sdq_r[e].req.meta.field);
      end
      slot = head_r + SPTR_W'(count_r);
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (i_push[k]) begin
          fault_r[slot] <= 1'b0;
          slot = slot + SPTR_W'(1'b1);
        end
      end
    end
  end

  // an AXI store error reaches the fault record a cycle after risky clears, and fault_r a cycle
  // after that, so its store is held for one more cycle. An owed write ends in the cycle it is
  // answered, so the TCM elements of its store wait two more cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      risky_held_r <= '0;
      owed_held_r  <= '0;
    end else begin
      risky_held_r <= risky;
      owed_held_r  <= {owed_held_r[0], owed};
    end
  end

  assign owed_any = owed | owed_held_r[0] | owed_held_r[1];

  // Posted-write mode per store: a store takes CTRL.POSTED_WRITES when its first AXI element is
  // released and keeps it until its last entry leaves, so a later write of the register never
  // decides for writes already out.
  logic                mode_valid_r;
  logic [IQ_IDX_W-1:0] mode_iq_r;
  logic                mode_posted_r;

  assign axi_posted = mode_valid_r && mode_iq_r == head_entry[0].req.meta.iq ?
      mode_posted_r : i_posted;
  assign store_end = |(slot_released & head_ends) || late_end || (axi_release && axi_last_ends);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mode_valid_r <= 1'b0;
    end else if (store_end) begin
      mode_valid_r <= 1'b0;
    end else if (axi_release && axi_start) begin
      mode_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (axi_release && axi_start) begin
      mode_iq_r     <= head_entry[0].req.meta.iq;
      mode_posted_r <= axi_posted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      count_r <= '0;
      for (int unsigned k = 0; k < AGU_SLOTS; k++) head_at_r[k] <= SPTR_W'(k);
    end else begin
      head_r  <= head_r + SPTR_W'(pop_count);
      for (int unsigned k = 0; k < AGU_SLOTS; k++) head_at_r[k] <= head_at_r[k] + SPTR_W'(pop_count);
      count_r <= count_r + push_count - pop_count;
    end
  end

  assign o_idle = count_r == '0 && axi_idle;

  sdq_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) push_count <= o_free);
  store_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    axi_release |-> i_mem_clear[head_entry[0].tag]);
  tcm_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    release_push[0].valid |-> i_mem_clear[head_entry[0].tag] ||
      (i_store_chain[head_entry[0].tag] && !i_aborting));
  burst_page_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    axi_release && !axi_start |-> run_addr[0][11:3] != '0 || axi_same[0]);
  // the repeat of a word always finds the burst of its first copy open
  repeat_joins_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    axi_release && head_same[0] && head_chained[0] |-> !axi_start);
  repeat_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    axi_release |-> $countones(axi_same & ((AGU_SLOTS)'(1) << axi_take) - 1'b1) <= 1);
  burst_one_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(axi_release && axi_close));
  // merged elements are consecutive TCM elements of one store in one word
  merge_same_word_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    release_push[0].valid && release_push[0].req.meta.joined != '0 |->
    joins[1] && head_entry[1].req.word == release_push[0].req.word);
  axi_after_tcm_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    axi_release |-> tcm_open_r == '0);
  head_index_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    head_at_r[0] == head_r && head_at_r[AGU_SLOTS-1] == head_r + SPTR_W'(AGU_SLOTS - 1));
  open_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    tcm_answered <= tcm_open_r);
  // no write of a store is released after one of its writes was refused, until the refusal is
  // in its fault record
  refused_stop_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    axi_release |-> !(refused_r.valid && refused_r.iq == head_entry[0].req.meta.iq));
  refused_offered_last_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_aw_refused |-> !burst_open);
  refusals_one_store_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_aw_refused && axi_refuse |-> burst_iq == head_entry[0].req.meta.iq);
  refuse_port_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(refuse_fault_r.valid && axi_fault[1]));

endmodule
