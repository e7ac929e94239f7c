module aly_lsu_fault
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // responses
    input logic       [RSP_PORTS-1:0]               i_load_fault,
    input mem_fault_t [RSP_PORTS-1:0]               i_load_fault_info,
    input logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] i_load_fault_iq,
    input logic       [RSP_PORTS-1:0]               i_store_fault,
    input mem_fault_t [RSP_PORTS-1:0]               i_store_fault_info,
    input logic       [RSP_PORTS-1:0][IQ_IDX_W-1:0] i_store_fault_iq,

    // beat in address stage 3
    // only the slot elements and fields are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input agu_beat_t  i_beat,
    input agu_check_t i_check,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                i_take,
    input logic                i_alloc,
    input logic                i_full,
    input logic [IQ_IDX_W-1:0] i_beat_iq,
    input logic [IQ_IDX_W-1:0] i_tail,

    // watchdog abort of the head
    input logic                i_abort_go,
    input logic                i_abort_in_iq,
    input logic [   TAG_W-1:0] i_abort_tag,
    input logic                i_abort_store,
    input logic [    VL_W-1:0] i_abort_vstart,
    // the entries' bookkeeping fields are not all needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input lsu_iq_t [IQ_DEPTH-1:0] i_entries,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [IQ_DEPTH-1:0] i_entry_valid,
    input logic    [IQ_IDX_W-1:0] i_head_idx,
    input logic                i_stu_abort_valid,
    input logic [    VL_W-1:0] i_stu_abort_elem,
    input logic [         2:0] i_stu_abort_field,

    // first fault of every entry in element order
    output mem_fault_t [IQ_DEPTH-1:0] o_fault
);

  // one candidate per bank, two AXI reads and two AXI writes, then the abort of the entry
  localparam int unsigned CANDS = TCM_BANKS + 4;
  localparam int unsigned ORDER_W = VL_W + 3;

  mem_fault_t [IQ_DEPTH-1:0] fault_r;
  mem_fault_t [IQ_DEPTH-1:0] fault_nxt;

  // The fault an abort records: the first element not sent, or the first store element held back.
  // It is formed for every entry and enabled for the head alone, so that no path goes from the
  // head pointer through an entry read into the ordering below.
  mem_fault_t [IQ_DEPTH-1:0] abort_fault;
  logic       [IQ_DEPTH-1:0] abort_valid;
  logic                      abort_in_iq;

  always_comb begin
    abort_in_iq = 1'b0;
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      abort_in_iq = abort_in_iq || (i_head_idx == IQ_IDX_W'(i) && i_entry_valid[i] &&
          i_entries[i].tag == i_abort_tag);
    end
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      logic [VL_W-1:0] elem;
      logic [     2:0] field;
      elem  = i_entries[i].cursor;
      field = i_entries[i].cursor_field;
      if (i_entries[i].store && i_stu_abort_valid &&
          (i_entries[i].agu_done || {i_stu_abort_elem, i_stu_abort_field} < {elem, field})) begin
        elem  = i_stu_abort_elem;
        field = i_stu_abort_field;
      end
      abort_fault[i] = '0;
      abort_fault[i].valid = i_abort_go && i_head_idx == IQ_IDX_W'(i) && i_entry_valid[i] &&
          i_entries[i].tag == i_abort_tag &&
          (!i_entries[i].agu_done || (i_entries[i].store && i_stu_abort_valid));
      abort_fault[i].cause = i_entries[i].store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
      abort_fault[i].src = FSRC_WATCHDOG;
      abort_fault[i].elem = elem;
      abort_fault[i].field = field;
      abort_valid[i] = abort_fault[i].valid;
    end
  end

  // candidates
  logic       [CANDS-1:0]               cand_valid;
  logic       [CANDS-1:0][IQ_IDX_W-1:0] cand_iq;
  mem_fault_t [CANDS-1:0]               cand;
  logic       [CANDS-1:0][ ORDER_W-1:0] cand_order;

  always_comb begin
    cand_valid = '0;
    cand_iq    = '0;
    cand       = '0;
    // a bank answers a read or a write in a cycle, never both
    for (int unsigned b = 0; b < TCM_BANKS; b++) begin
      cand_valid[b] = i_load_fault[b] || i_store_fault[b];
      cand_iq[b]    = i_load_fault[b] ? i_load_fault_iq[b] : i_store_fault_iq[b];
      cand[b]       = i_load_fault[b] ? i_load_fault_info[b] : i_store_fault_info[b];
    end
    for (int unsigned p = 0; p < 2; p++) begin
      cand_valid[TCM_BANKS+p]   = i_load_fault[TCM_BANKS+p];
      cand_iq[TCM_BANKS+p]      = i_load_fault_iq[TCM_BANKS+p];
      cand[TCM_BANKS+p]         = i_load_fault_info[TCM_BANKS+p];
      cand_valid[TCM_BANKS+2+p] = i_store_fault[TCM_BANKS+p];
      cand_iq[TCM_BANKS+2+p]    = i_store_fault_iq[TCM_BANKS+p];
      cand[TCM_BANKS+2+p]       = i_store_fault_info[TCM_BANKS+p];
    end
    for (int unsigned c = 0; c < CANDS; c++) begin
      cand_order[c] = {cand[c].elem, cand[c].field};
    end
  end

  // Every comparison is made once and side by side, ahead of the per-entry selection: a tree
  // of comparators between the responses and the record does not fit the cycle. The record
  // cannot take a second cycle either, because the hold buffer writes an EG in the cycle after
  // its last response, masked by this record.

  // pairwise order, the lower index first among equal elements
  logic [CANDS-1:0][CANDS-1:0] cand_before;

  always_comb begin
    for (int unsigned a = 0; a < CANDS; a++) begin
      cand_before[a][a] = 1'b1;
      for (int unsigned b = a + 1; b < CANDS; b++) begin
        cand_before[b][a] = cand_order[b] < cand_order[a];
        cand_before[a][b] = !cand_before[b][a];
      end
    end
  end

  // the beat's slots against the candidates
  logic [AGU_SLOTS-1:0][ ORDER_W-1:0] slot_order;
  logic [AGU_SLOTS-1:0][   CANDS-1:0] slot_before_cand;

  always_comb begin
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      slot_order[k] = {i_beat.slot[k].elem, i_beat.slot[k].field};
      for (int unsigned c = 0; c < CANDS; c++) begin
        slot_before_cand[k][c] = slot_order[k] < cand_order[c];
      end
    end
  end

  // per entry: the earliest candidate, then the earlier of it and the record
  logic                                     agu_record;
  logic                                     agu_alloc;
  mem_fault_t [IQ_DEPTH-1:0]                other_fault;
  logic       [IQ_DEPTH-1:0][AGU_SLOTS-1:0] slot_first;

  // the beat's own fault is kept from the cycle it is offered, it never moves below that element
  assign agu_record = i_take && i_check.fault && (!i_alloc || !i_full);
  assign agu_alloc  = i_take && i_alloc && !i_full;

  // the abort of each entry against the shared candidates and the beat's slots
  logic [IQ_DEPTH-1:0][  CANDS-1:0] abort_before;
  logic [IQ_DEPTH-1:0][AGU_SLOTS-1:0] slot_before_abort;

  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      logic [ORDER_W-1:0] order;
      order = {abort_fault[i].elem, abort_fault[i].field};
      for (int unsigned c = 0; c < CANDS; c++) abort_before[i][c] = order < cand_order[c];
      for (int unsigned k = 0; k < AGU_SLOTS; k++) slot_before_abort[i][k] = slot_order[k] < order;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      logic       [  CANDS-1:0] mine;
      logic       [  CANDS-1:0] win;
      logic       [  CANDS-1:0] before_base;
      logic       [ORDER_W-1:0] base_order;
      logic                     mine_abort;
      logic                     win_abort;
      logic                     abort_before_base;
      logic                     take_cand;
      mem_fault_t               best;
      mem_fault_t               base;
      base = fault_r[i];
      if (agu_alloc && i_tail == IQ_IDX_W'(i)) base = '0;
      base_order = {fault_r[i].elem, fault_r[i].field};
      for (int unsigned c = 0; c < CANDS; c++) begin
        mine[c]        = cand_valid[c] && cand_iq[c] == IQ_IDX_W'(i);
        before_base[c] = cand_order[c] < base_order;
      end
      mine_abort        = abort_fault[i].valid;
      abort_before_base = {abort_fault[i].elem, abort_fault[i].field} < base_order;

      // the abort comes last among equal elements
      best = '0;
      for (int unsigned c = 0; c < CANDS; c++) begin
        win[c] = mine[c] && &(~mine | cand_before[c]) && !(mine_abort && abort_before[i][c]);
        if (win[c]) best = best | cand[c];
      end
      win_abort = mine_abort && &(~mine | abort_before[i]);
      if (win_abort) best = best | abort_fault[i];
      best.valid     = |mine || mine_abort;
      take_cand      = (|mine || mine_abort) &&
          (!base.valid || |(win & before_base) || (win_abort && abort_before_base));
      other_fault[i] = take_cand ? best : base;
      for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
        slot_first[i][k] = take_cand ? |(win & slot_before_cand[k]) ||
            (win_abort && slot_before_abort[i][k]) : !base.valid || slot_order[k] < base_order;
      end
    end
  end

  // the beat's fault and the abort of an instruction that never sent an element
  mem_fault_t agu_fault;

  always_comb begin
    agu_fault       = '0;
    agu_fault.valid = 1'b1;
    agu_fault.cause = i_check.cause;
    agu_fault.src   = i_check.src;
    agu_fault.elem  = i_beat.slot[i_check.fault_slot].elem;
    agu_fault.field = i_check.field;
    agu_fault.tval  = i_check.tval;
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      fault_nxt[i] = other_fault[i];
      if (agu_record && i_beat_iq == IQ_IDX_W'(i) && slot_first[i][i_check.fault_slot]) begin
        fault_nxt[i] = agu_fault;
      end
      if (i_abort_go && !abort_in_iq && i_tail == IQ_IDX_W'(i)) begin
        fault_nxt[i]       = '0;
        fault_nxt[i].valid = 1'b1;
        fault_nxt[i].cause = i_abort_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        fault_nxt[i].src   = FSRC_WATCHDOG;
        fault_nxt[i].elem  = i_abort_vstart;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= '0;
    end else begin
      fault_r <= fault_nxt;
    end
  end

  assign o_fault = fault_r;

  fault_never_later_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take && !(agu_alloc && i_beat_iq == i_tail) |->
    (fault_nxt[i_beat_iq].valid || !fault_r[i_beat_iq].valid) &&
    (!fault_r[i_beat_iq].valid ||
     {fault_nxt[i_beat_iq].elem, fault_nxt[i_beat_iq].field} <=
     {fault_r[i_beat_iq].elem, fault_r[i_beat_iq].field} ||
     (i_abort_go && !abort_in_iq)));
  abort_on_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_valid != '0 |-> i_abort_go && $onehot(abort_valid) && i_abort_in_iq);
  abort_in_iq_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_in_iq == i_abort_in_iq);

endmodule
