module aly_stu
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // checked element writes from the AGU
    input  logic       [          AGU_SLOTS-1:0] i_push,
    input  logic       [              TAG_W-1:0] i_push_tag,
    input  logic       [          AGU_SLOTS-1:0] i_push_axi,
    input  bank_push_t [          AGU_SLOTS-1:0] i_push_req,
    output logic       [$clog2(SDQ_DEPTH+1)-1:0] o_free,

    // younger load words against queued stores
    input  bank_push_t [AGU_SLOTS-1:0] i_probe,
    output logic                       o_overlap,

    // release
    input  logic       [   WINDOW-1:0]             i_mem_clear,
    input  mem_fault_t [ IQ_DEPTH-1:0]             i_iq_fault,
    input  logic       [TCM_BANKS-1:0][BQ_IDX_W:0] i_bank_free,
    output bank_push_t [AGU_SLOTS-1:0]             o_st_push,
    output logic                                   o_st_maybe,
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
    output logic       [          5:0]               o_unsure_count,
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

  sdq_t [SDQ_DEPTH-1:0] sdq_r;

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
  logic [  SPTR_W-1:0] head_r;
  logic [  SCNT_W-1:0] count_r;
  logic [  SCNT_W-1:0] push_count;
  logic [  SCNT_W-1:0] pop_count;
  logic [IQ_DEPTH-1:0] risky_r;

  assign o_free = SCNT_W'(SDQ_DEPTH) - count_r;

  always_comb begin
    push_count = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      push_count = push_count + SCNT_W'(i_push[k]);
    end
  end

  // overlap check against every queued word
  always_comb begin
    o_overlap = 1'b0;
    for (int unsigned e = 0; e < SDQ_DEPTH; e++) begin
      logic [SPTR_W-1:0] distance;
      logic              live;
      distance = SPTR_W'(e) - head_r;
      live     = SCNT_W'(distance) < count_r && !sdq_r[e].axi;
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        if (live && i_probe[k].valid && i_probe[k].bank == sdq_r[e].bank &&
            i_probe[k].req.word == sdq_r[e].req.word) begin
          o_overlap = 1'b1;
        end
      end
    end
  end

  // AXI writes: bursts for unit-stride words, one in flight unless posted
  localparam int unsigned WBUF_DEPTH = 8;
  localparam int unsigned WPTR_W = $clog2(WBUF_DEPTH);
  localparam int unsigned WCNT_W = WPTR_W + 1;
  localparam int unsigned TXN_DEPTH = MAXI_OUTSTANDING;
  localparam int unsigned TPTR_W = $clog2(TXN_DEPTH);
  localparam int unsigned TCNT_W = TPTR_W + 1;
  localparam int unsigned BEATS_MAX = 3;

  // one write transaction from release to its response
  typedef struct packed {
    logic                dead;
    logic [IQ_IDX_W-1:0] iq;
    logic [VL_W-1:0]     elem;
    logic [2:0]          field;
    logic [PA_WIDTH-1:0] addr;
    logic [2:0]          entries;
    logic [5:0]          elems;
    logic [1:0]          beats;
  } txn_t;

  txn_t      [ TXN_DEPTH-1:0] txn_r;
  logic      [    TPTR_W-1:0] txn_head_r;
  logic      [    TCNT_W-1:0] txn_count_r;
  axi_wreq_t [WBUF_DEPTH-1:0] wbuf_r;
  logic      [    WPTR_W-1:0] wbuf_head_r;
  logic      [    WCNT_W-1:0] wbuf_count_r;
  logic                       aw_pend_r;
  axi_areq_t                  aw_r;

  logic                       axi_release;
  txn_t                       axi_txn;
  axi_areq_t                  axi_aw;
  axi_wreq_t [ BEATS_MAX-1:0] axi_beats;
  logic                       aw_cancel;
  // both ends of the tracker are read, each for part of its record
  /* verilator lint_off UNUSEDSIGNAL */
  txn_t                       txn_head;
  txn_t                       txn_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       b_fire;
  logic                       txn_more;

  assign txn_head = txn_r[txn_head_r];
  assign txn_tail = txn_r[txn_head_r+TPTR_W'(txn_count_r-TCNT_W'(1'b1))];
  assign b_fire   = i_b_valid && txn_count_r != '0;

  // responses and withdrawn writes are registered before they count, so a fault, the
  // finished count and the release of the rest of the store move together
  typedef struct packed {
    logic     valid;
    axi_err_e err;
    logic     refused;
    logic     more;
    txn_t     txn;
  } bresp_t;

  typedef struct packed {
    logic valid;
    txn_t txn;
  } cancel_t;

  bresp_t                                bresp_r;
  cancel_t                               cancel_r;

  // a run of contiguous words of one instruction at the head, inside one 4 KiB page
  logic    [AGU_SLOTS-1:0]               run_word;
  logic    [AGU_SLOTS-1:0][IQ_IDX_W-1:0] run_iq;
  logic    [AGU_SLOTS-1:0]               run_drop;
  logic    [AGU_SLOTS-1:0][PA_WIDTH-1:0] run_addr;
  logic    [AGU_SLOTS-1:0][        63:0] run_data;
  logic    [AGU_SLOTS-1:0][         7:0] run_strb;
  logic    [AGU_SLOTS-1:0][         2:0] run_size;
  logic    [AGU_SLOTS-1:0]               run_axi;
  logic    [          2:0]               run;

  always_comb begin
    logic joined;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      run_word[k] = sdq_r[head_r+SPTR_W'(k)].req.meta.word;
      run_iq[k] = sdq_r[head_r+SPTR_W'(k)].req.meta.iq;
      run_drop[k] = at_fault(
        sdq_r[head_r+SPTR_W'(k)].req.meta.iq,
        sdq_r[head_r+SPTR_W'(k)].req.meta.elem,
        sdq_r[head_r+SPTR_W'(k)].req.meta.field
      );
      run_addr[k] = sdq_r[head_r+SPTR_W'(k)].req.meta.addr;
      run_data[k] = sdq_r[head_r+SPTR_W'(k)].req.wdata;
      run_strb[k] = sdq_r[head_r+SPTR_W'(k)].req.wstrb;
      run_size[k] = sdq_r[head_r+SPTR_W'(k)].req.meta.size;
      run_axi[k] = sdq_r[head_r+SPTR_W'(k)].axi;
    end
    run    = 3'd1;
    joined = run_word[0] && !sdq_r[head_r].req.meta.seg;
    for (int unsigned k = 1; k < AGU_SLOTS; k++) begin
      joined = joined && SCNT_W'(k) < count_r && run_axi[k] && run_word[k] &&
          run_iq[k] == run_iq[k-1] &&
          !run_drop[k] && !sdq_r[head_r+SPTR_W'(k)].req.meta.seg &&
          run_addr[k][PA_WIDTH-1:12] == run_addr[k-1][PA_WIDTH-1:12] &&
          {1'b0, run_addr[k][11:3]} == {1'b0, run_addr[k-1][11:3]} + 10'd1;
      if (joined) run = run + 3'd1;
    end
  end

  // the transaction and its beats, built from the head entries
  always_comb begin
    logic [3:0] blocks;
    logic [2:0] slot;
    blocks          = ({3'd0, run_addr[0][3]} + {1'b0, run} + 4'd1) >> 1;
    slot            = '0;
    axi_txn         = '0;
    axi_txn.iq      = run_iq[0];
    axi_txn.elem    = sdq_r[head_r].req.meta.elem;
    axi_txn.field   = sdq_r[head_r].req.meta.field;
    axi_txn.addr    = run_addr[0];
    axi_txn.entries = run;
    axi_aw          = '0;
    axi_beats       = '0;
    if (run_word[0]) begin
      axi_aw.addr   = {run_addr[0][PA_WIDTH-1:3], 3'd0};
      axi_aw.size   = run == 3'd1 ? 3'd3 : 3'd4;
      axi_aw.len    = run == 3'd1 ? 8'd0 : 8'(blocks - 4'd1);
      axi_txn.beats = run == 3'd1 ? 2'd1 : 2'(blocks);
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        slot = 3'(k) + {2'd0, run_addr[0][3]};
        if (3'(k) < run) begin
          axi_txn.elems = axi_txn.elems + 6'($countones(run_strb[k]) >> run_size[k]);
          if (slot[0]) begin
            axi_beats[slot>>1].data[127:64] = run_data[k];
            axi_beats[slot>>1].strb[15:8]   = run_strb[k];
          end else begin
            axi_beats[slot>>1].data[63:0] = run_data[k];
            axi_beats[slot>>1].strb[7:0]  = run_strb[k];
          end
        end
      end
      if (run == 3'd1) axi_beats[0].data = {run_data[0], run_data[0]};
    end else begin
      axi_aw.addr       = run_addr[0];
      axi_aw.size       = run_size[0];
      axi_txn.beats     = 2'd1;
      axi_txn.elems     = 6'd1;
      axi_beats[0].data = {run_data[0], run_data[0]};
      axi_beats[0].strb = run_addr[0][3] ? {run_strb[0], 8'h00} : {8'h00, run_strb[0]};
    end
    for (int unsigned b = 0; b < BEATS_MAX; b++) begin
      axi_beats[b].last = 2'(b + 1) == axi_txn.beats;
    end
  end

  // consecutive TCM elements of one store in the same word become one write, the later
  // element's bytes winning; joins are decided from the queue alone, never from the release
  logic [AGU_SLOTS-1:0] joins;

  always_comb begin
    joins = '0;
    for (int unsigned k = 1; k < AGU_SLOTS; k++) begin
      sdq_t entry;
      sdq_t prev;
      entry   = sdq_r[head_r+SPTR_W'(k)];
      prev    = sdq_r[head_r+SPTR_W'(k-1)];
      joins[k] = SCNT_W'(k) < count_r && !entry.axi && !prev.axi && !run_drop[k] &&
          entry.req.meta.iq == prev.req.meta.iq && entry.tag == prev.tag &&
          entry.bank == prev.bank && entry.req.word == prev.req.word;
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
      if (i_store_rsp[b].valid) begin
        tcm_answered = tcm_answered + OPEN_W'(i_store_rsp[b].meta.joined) + OPEN_W'(1);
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

  // release from the head in order
  logic [IQ_DEPTH-1:0] risky_set;
  logic                axi_room;

  // precise writes wait for the previous response, posted ones for a free tracker slot
  assign axi_room = !aw_pend_r && (i_posted ? txn_count_r != TCNT_W'(TXN_DEPTH) : txn_count_r == '0) &&
      WCNT_W'(WBUF_DEPTH) - wbuf_count_r >= WCNT_W'(BEATS_MAX);

  bank_push_t [AGU_SLOTS-1:0] release_push;

  assign o_st_push = release_push;

  always_comb begin
    logic                             stop;
    logic [TCM_BANKS-1:0][BQ_IDX_W:0] taken;
    logic [$clog2(AGU_SLOTS)-1:0]     group;
    logic                             pushed;
    pop_count    = '0;
    release_push = '0;
    axi_release  = 1'b0;
    risky_set    = '0;
    o_finished   = '0;
    tcm_released = '0;
    stop         = 1'b0;
    taken        = '0;
    group        = '0;
    pushed       = 1'b0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      sdq_t entry;
      logic drop;
      logic follows;
      entry   = sdq_r[head_r+SPTR_W'(k)];
      drop    = at_fault(entry.req.meta.iq, entry.req.meta.elem, entry.req.meta.field) ||
          (i_aborting && entry.req.meta.iq == i_abort_iq);
      follows = joins[k] && pushed;
      pushed  = 1'b0;
      if (SCNT_W'(k) >= count_r || stop) begin
        stop = 1'b1;
      end else if (follows) begin
        // merged into the write of the element before it
        release_push[group].req.wdata = merge_word(
          release_push[group].req.wdata, entry.req.wdata, entry.req.wstrb
        );
        release_push[group].req.wstrb = release_push[group].req.wstrb | entry.req.wstrb;
        release_push[group].req.meta.partial = (release_push[group].req.wstrb |
            entry.req.wstrb) != 8'hff;
        release_push[group].req.meta.joined = release_push[group].req.meta.joined + JOIN_W'(1);
        pop_count    = pop_count + SCNT_W'(1'b1);
        tcm_released = tcm_released + OPEN_W'(1);
        pushed       = 1'b1;
      end else if (drop) begin
        pop_count                     = pop_count + SCNT_W'(1'b1);
        o_finished[entry.req.meta.iq] = o_finished[entry.req.meta.iq] + CNT_W'(1'b1);
      end else if (!i_mem_clear[entry.tag] || risky_r[entry.req.meta.iq]) begin
        stop = 1'b1;
      end else if (entry.axi) begin
        stop = 1'b1;
        // an AXI write is performed only once every TCM word before it is written
        if (k == 0 && axi_room && tcm_open_r == '0 && !i_flush) begin
          axi_release = 1'b1;
          pop_count   = SCNT_W'(run);
          if (!i_posted) risky_set[entry.req.meta.iq] = 1'b1;
        end
      end else if (taken[entry.bank] >= i_bank_free[entry.bank] || (i_posted && txn_count_r != '0)) begin
        // with posted writes a TCM element waits for every AXI write still open
        stop = 1'b1;
      end else begin
        taken[entry.bank]     = taken[entry.bank] + (BQ_IDX_W + 1)'(1'b1);
        release_push[k].valid = 1'b1;
        release_push[k].bank  = entry.bank;
        release_push[k].req   = entry.req;
        pop_count             = pop_count + SCNT_W'(1'b1);
        tcm_released          = tcm_released + OPEN_W'(1);
        group                 = ($clog2(AGU_SLOTS))'(k);
        pushed                = 1'b1;
      end
    end

    // performed writes, and words dropped after the store's first fault
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      if (i_store_rsp[b].valid) begin
        o_finished[i_store_rsp[b].meta.iq] = o_finished[i_store_rsp[b].meta.iq] +
            CNT_W'(i_store_rsp[b].meta.joined) + CNT_W'(1'b1);
      end
    end
    if (bresp_r.valid) begin
      o_finished[bresp_r.txn.iq] = o_finished[bresp_r.txn.iq] + CNT_W'(bresp_r.txn.entries);
    end
    if (cancel_r.valid) begin
      o_finished[cancel_r.txn.iq] = o_finished[cancel_r.txn.iq] + CNT_W'(cancel_r.txn.entries);
    end
  end

  // a superset of the cycles with a bank push, from the head entry alone
  always_comb begin
    logic [IQ_IDX_W-1:0] iq;
    logic                drop;
    iq = sdq_r[head_r].req.meta.iq;
    drop = at_fault(iq, sdq_r[head_r].req.meta.elem, sdq_r[head_r].req.meta.field) ||
        (i_aborting && iq == i_abort_iq);
    o_st_maybe = count_r != '0 &&
        (drop || (i_mem_clear[sdq_r[head_r].tag] && !risky_r[iq] && !sdq_r[head_r].axi));
    o_abort_elem_valid = count_r != '0 && iq == i_abort_iq;
    o_abort_elem = sdq_r[head_r].req.meta.elem;
    o_abort_field = sdq_r[head_r].req.meta.field;
  end

  // an address not yet taken by the manager is withdrawn with its beats, nothing is owed for it
  assign aw_cancel = i_abort && aw_pend_r;

  // after a failing write, every later write of the store still open may have been performed
  always_comb begin
    txn_more = 1'b0;
    for (int unsigned t = 1; t < TXN_DEPTH; t++) begin
      if (TCNT_W'(t) < txn_count_r && txn_r[txn_head_r+TPTR_W'(t)].iq == txn_head.iq &&
          !txn_r[txn_head_r+TPTR_W'(t)].dead) begin
        txn_more = 1'b1;
      end
    end
  end

  logic [IQ_DEPTH-1:0] failed_r;
  logic                unsure_b;

  assign unsure_b = bresp_r.valid && (bresp_r.err == AXR_TIMEOUT || failed_r[bresp_r.txn.iq]);
  assign o_unsure = unsure_b;
  assign o_unsure_iq = bresp_r.txn.iq;
  assign o_unsure_count = bresp_r.txn.elems;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bresp_r  <= '0;
      cancel_r <= '0;
    end else begin
      bresp_r.valid  <= b_fire && !txn_head.dead;
      bresp_r.err    <= i_b_err;
      bresp_r.refused <= i_b_refused;
      bresp_r.more   <= txn_more;
      bresp_r.txn    <= txn_head;
      cancel_r.valid <= aw_cancel && !txn_tail.dead;
      cancel_r.txn   <= txn_tail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      failed_r <= '0;
    end else if (bresp_r.valid) begin
      if (bresp_r.err != AXR_OKAY && bresp_r.more) failed_r[bresp_r.txn.iq] <= 1'b1;
      if (!bresp_r.more) failed_r[bresp_r.txn.iq] <= 1'b0;
    end
  end

  always_comb begin
    o_fault      = '0;
    o_fault_iq   = '0;
    o_fault_info = '0;
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      o_fault[b]            = i_store_rsp[b].valid && i_store_rsp[b].err;
      o_fault_iq[b]         = i_store_rsp[b].meta.iq;
      o_fault_info[b].valid = o_fault[b];
      o_fault_info[b].cause = CAUSE_STORE_ACCESS;
      o_fault_info[b].src   = i_store_rsp[b].dropped ? FSRC_WATCHDOG : FSRC_ECC;
      o_fault_info[b].elem  = i_store_rsp[b].meta.elem;
      o_fault_info[b].field = i_store_rsp[b].meta.field;
      o_fault_info[b].tval  = 64'(i_store_rsp[b].meta.addr);
    end
    o_fault[TCM_BANKS] = bresp_r.valid && bresp_r.err != AXR_OKAY;
    o_fault_iq[TCM_BANKS] = bresp_r.txn.iq;
    o_fault_info[TCM_BANKS].valid = o_fault[TCM_BANKS];
    o_fault_info[TCM_BANKS].cause = CAUSE_STORE_ACCESS;
    o_fault_info[TCM_BANKS].src   = bresp_r.refused ? FSRC_QUARANTINE :
        bresp_r.err == AXR_SLVERR ? FSRC_SLVERR :
        bresp_r.err == AXR_DECERR ? FSRC_DECERR : FSRC_TIMEOUT;
    o_fault_info[TCM_BANKS].elem = bresp_r.txn.elem;
    o_fault_info[TCM_BANKS].field = bresp_r.txn.field;
    o_fault_info[TCM_BANKS].tval = 64'(bresp_r.txn.addr);
    // the withdrawn write is reported on the second port, a response never comes for it
    o_fault[TCM_BANKS+1] = cancel_r.valid;
    o_fault_iq[TCM_BANKS+1] = cancel_r.txn.iq;
    o_fault_info[TCM_BANKS+1].valid = o_fault[TCM_BANKS+1];
    o_fault_info[TCM_BANKS+1].cause = CAUSE_STORE_ACCESS;
    o_fault_info[TCM_BANKS+1].src = FSRC_WATCHDOG;
    o_fault_info[TCM_BANKS+1].elem = cancel_r.txn.elem;
    o_fault_info[TCM_BANKS+1].field = cancel_r.txn.field;
    o_fault_info[TCM_BANKS+1].tval = 64'(cancel_r.txn.addr);
  end

  // address and beats to the manager
  assign o_aw_valid = aw_pend_r && !i_abort;
  assign o_aw       = aw_r;
  assign o_w_valid  = wbuf_count_r != '0;
  assign o_w        = wbuf_r[wbuf_head_r];
  assign o_b_ready  = i_rst_n;

  always_ff @(posedge i_clk) begin
    logic [WPTR_W-1:0] slot;
    if (axi_release) begin
      aw_r <= axi_aw;
      txn_r[txn_head_r+TPTR_W'(txn_count_r)] <= axi_txn;
    end
    slot = wbuf_head_r + WPTR_W'(wbuf_count_r);
    for (int unsigned b = 0; b < BEATS_MAX; b++) begin
      if (axi_release && 2'(b) < axi_txn.beats) begin
        wbuf_r[slot] <= axi_beats[b];
        slot = slot + WPTR_W'(1'b1);
      end
    end
    // a flush leaves open writes on the bus, their responses are dropped
    if (i_flush) begin
      for (int unsigned t = 0; t < TXN_DEPTH; t++) txn_r[t].dead <= 1'b1;
    end
  end

  // transactions and beats in flight complete on the bus even across a flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pend_r    <= 1'b0;
      txn_head_r   <= '0;
      txn_count_r  <= '0;
      wbuf_head_r  <= '0;
      wbuf_count_r <= '0;
    end else begin
      logic [TCNT_W-1:0] txn_count;
      logic [WCNT_W-1:0] wbuf_count;
      txn_count  = txn_count_r;
      wbuf_count = wbuf_count_r;
      if (axi_release) begin
        aw_pend_r <= 1'b1;
        txn_count  = txn_count + TCNT_W'(1'b1);
        wbuf_count = wbuf_count + WCNT_W'(axi_txn.beats);
      end else if (aw_cancel) begin
        aw_pend_r <= 1'b0;
        txn_count  = txn_count - TCNT_W'(1'b1);
        wbuf_count = wbuf_count - WCNT_W'(txn_tail.beats);
      end else if (o_aw_valid && i_aw_ready) begin
        aw_pend_r <= 1'b0;
      end
      if (o_w_valid && i_w_ready) begin
        wbuf_head_r <= wbuf_head_r + WPTR_W'(1'b1);
        wbuf_count = wbuf_count - WCNT_W'(1'b1);
      end
      if (b_fire) begin
        txn_head_r <= txn_head_r + TPTR_W'(1'b1);
        txn_count = txn_count - TCNT_W'(1'b1);
      end
      txn_count_r  <= txn_count;
      wbuf_count_r <= wbuf_count;
    end
  end

  // precise AXI writes hold back the rest of their store
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      risky_r <= '0;
    end else begin
      logic [IQ_DEPTH-1:0] next;
      next = risky_r | risky_set;
      if (bresp_r.valid) next[bresp_r.txn.iq] = 1'b0;
      if (cancel_r.valid) next[cancel_r.txn.iq] = 1'b0;
      risky_r <= next;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [SPTR_W-1:0] slot;
    slot = head_r + SPTR_W'(count_r);
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      if (i_push[k]) begin
        sdq_r[slot].axi  <= i_push_axi[k];
        sdq_r[slot].tag  <= i_push_tag;
        sdq_r[slot].bank <= i_push_req[k].bank;
        sdq_r[slot].req  <= i_push_req[k].req;
        slot = slot + SPTR_W'(1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + SPTR_W'(pop_count);
      count_r <= count_r + push_count - pop_count;
    end
  end

  assign o_idle = count_r == '0 && txn_count_r == '0 && !bresp_r.valid && !cancel_r.valid;

  sdq_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) push_count <= o_free);
  store_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    axi_release |-> i_mem_clear[sdq_r[head_r].tag]);
  precise_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_posted |-> txn_count_r <= TCNT_W'(1));
  b_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> txn_count_r != '0);
  tcm_barrier_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    release_push[0].valid |-> i_mem_clear[sdq_r[head_r].tag]);
  wbuf_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wbuf_count_r <= WCNT_W'(WBUF_DEPTH));
  burst_page_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    axi_release && axi_aw.len != '0 |-> ({1'b0, axi_aw.addr[11:4]} + 9'(axi_aw.len)) < 9'd256);
  // merged elements are consecutive TCM elements of one store in one word
  merge_same_word_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    release_push[0].valid && release_push[0].req.meta.joined != '0 |->
    joins[1] && sdq_r[head_r+SPTR_W'(1)].req.word == release_push[0].req.word);
  axi_after_tcm_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    axi_release |-> tcm_open_r == '0);
  open_bounded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    tcm_answered <= tcm_open_r);
  aw_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready && !i_abort |=> o_aw_valid && $stable(
      o_aw
  ));

endmodule
