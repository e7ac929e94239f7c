module aly_lsu_iq
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // beat in address stage 3
    // the queue reads the beat's bookkeeping, not its data
    /* verilator lint_off UNUSEDSIGNAL */
    input agu_beat_t i_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           i_fire,
    input logic                           i_stop,
    input logic      [   AGU_SLOTS-1:0]   i_go_axi,
    input logic      [             2:0]   i_go_count,
    input logic      [        VL_W-1:0]   i_alloc_vstart,
    output logic                          o_alloc,
    output logic                          o_full,
    output logic     [    IQ_IDX_W-1:0]   o_beat_iq,
    output logic     [  HOLD_IDX_W-1:0]   o_beat_hold,
    output logic     [    IQ_IDX_W-1:0]   o_tail,
    output logic                          o_empty,

    // hold buffer
    input  logic                  i_hold_alloc,
    input  logic [HOLD_IDX_W-1:0] i_hold_tail,
    input  logic                  i_hold_done,
    input  logic [  IQ_IDX_W-1:0] i_hold_done_iq,
    output logic [HOLD_IDX_W-1:0] o_cur_hold,

    // store unit
    input logic [IQ_DEPTH-1:0][CNT_W-1:0] i_finished,
    input logic                           i_unsure,
    input logic [IQ_IDX_W-1:0]            i_unsure_iq,
    input logic [         7:0]            i_unsure_count,

    // read responses
    input logic [RSP_PORTS-1:0]               i_rsp_valid,
    input logic [RSP_PORTS-1:0]               i_rsp_err,
    input logic [RSP_PORTS-1:0][IQ_IDX_W-1:0] i_rsp_iq,
    input logic [ IQ_DEPTH-1:0]               i_fault_valid,

    // abort
    input logic             i_abort_go,
    input logic             i_abort_in_iq,
    input logic [TAG_W-1:0] i_abort_tag,
    input logic             i_abort_store,
    input logic [ VL_W-1:0] i_abort_vstart,
    input logic             i_abort_busy,

    // ordered scatters by tag
    input  logic [  WINDOW-1:0] i_ordered,
    output logic [IQ_DEPTH-1:0] o_ordered,

    // entries, for the abort's fault record
    output lsu_iq_t [IQ_DEPTH-1:0] o_entries,
    output logic    [IQ_DEPTH-1:0] o_entry_valid,

    // head and its completion
    output lsu_iq_t             o_head,
    output logic                o_head_valid,
    output logic [IQ_IDX_W-1:0] o_head_idx,
    output logic                o_head_complete,
    output logic                o_head_reads,
    output logic                o_store_busy,

    // stores whose words a younger store may follow in the bank queues
    output logic [WINDOW-1:0] o_chainable,

    // loads checked at their last read
    output logic             o_check_valid,
    output logic [TAG_W-1:0] o_check_tag
);

  lsu_iq_t [  IQ_DEPTH-1:0]            iq_r;
  logic    [  IQ_DEPTH-1:0]            iq_valid_r;
  logic    [    IQ_IDX_W:0]            iq_head_r;
  logic    [    IQ_IDX_W:0]            iq_tail_r;
  logic    [  IQ_IDX_W-1:0]            cur_iq_r;
  logic    [HOLD_IDX_W-1:0]            cur_hold_r;
  logic    [  IQ_DEPTH-1:0][READS_W-1:0] reads_r;
  logic    [  IQ_DEPTH-1:0][  CNT_W-1:0] finished_r;
  logic    [  IQ_DEPTH-1:0]              drained;

  logic [IQ_IDX_W:0] iq_count;
  logic [IQ_DEPTH-1:0] reads_out_r;

  assign iq_count    = iq_tail_r - iq_head_r;
  // an aborted load completes with reads still out, its entry is taken again once they are back
  assign o_full      = iq_count == (IQ_IDX_W + 1)'(IQ_DEPTH) ||
      reads_out_r[iq_tail_r[IQ_IDX_W-1:0]];
  assign o_empty     = iq_head_r == iq_tail_r;
  assign o_alloc     = i_beat.op_first && i_beat.beat_first;
  assign o_tail      = iq_tail_r[IQ_IDX_W-1:0];
  assign o_beat_iq   = o_alloc ? iq_tail_r[IQ_IDX_W-1:0] : cur_iq_r;
  assign o_beat_hold = i_beat.beat_first ? i_hold_tail : cur_hold_r;
  assign o_cur_hold  = cur_hold_r;

  // element after the last one a beat sends, a segment cut between beats ends at a field
  logic            beat_any;
  logic [VL_W-1:0] beat_end;
  logic [     2:0] beat_end_field;

  always_comb begin
    beat_any = 1'b0;
    beat_end = '0;
    for (int unsigned k = 0; k < AGU_SLOTS; k++) begin
      logic [3:0] bytes;
      bytes = {1'b0, i_beat.slot[k].addr_end[2:0]} - {1'b0, i_beat.slot[k].addr[2:0]} + 4'd1;
      if (i_beat.slot[k].valid) begin
        beat_any = 1'b1;
        beat_end = i_beat.slot[k].elem +
            (i_beat.unit ? VL_W'(bytes >> i_beat.eew) : VL_W'(1'b1));
      end
    end
    beat_end_field = '0;
    if (i_beat.seg_more) begin
      beat_end       = i_beat.slot[0].elem;
      beat_end_field = i_beat.next_field;
    end
  end

  // A segment load's cursor moves to the end of a chunk's walk only when the chunk's last field op
  // has taken its hold entry, because the fields above 0 are written from those entries. An abort
  // in between faults at the chunk, and the resume reads it again.
  logic            seg_walk;
  logic [VL_W-1:0] walk_end_r;

  assign seg_walk = i_beat.seg_word && !i_beat.store;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      walk_end_r <= '0;
    end else if (i_fire && seg_walk && beat_any) begin
      walk_end_r <= beat_end;
    end
  end

  // The store unit's finished counts are registered before they are taken off the outstanding
  // count, because its sum of bank answers does not fit the cycle in front of the subtraction. A
  // store is drained when the two registers are equal, in the cycle it was before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      finished_r <= '0;
    end else begin
      finished_r <= i_finished;
    end
  end

  // a load that traps is done at its first skipped EG, and it completes once its reads are back,
  // so a later instruction on its queue entry never counts them; an aborted load is flushed
  logic [IQ_DEPTH-1:0] reads_idle;

  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      drained[i]    = iq_r[i].outstanding == finished_r[i];
      reads_idle[i] = !reads_out_r[i] || iq_r[i].aborted;
    end
  end

  // head
  assign o_entries       = iq_r;
  assign o_entry_valid   = iq_valid_r;
  assign o_head_idx      = iq_head_r[IQ_IDX_W-1:0];
  assign o_head          = iq_r[o_head_idx];
  assign o_head_valid    = iq_valid_r[o_head_idx];
  assign o_head_reads    = reads_out_r[o_head_idx];
  assign o_head_complete = o_head_valid && o_head.agu_done &&
      (o_head.store ? drained[o_head_idx] : o_head.load_done && reads_idle[o_head_idx]) &&
      !(o_head.aborted && i_abort_busy);

  // reads in flight per load, and the responses of this cycle
  logic [IQ_DEPTH-1:0][READS_W-1:0] returned;
  logic [IQ_DEPTH-1:0]              rsp_err;
  logic [IQ_DEPTH-1:0]              check_ready;
  logic [IQ_DEPTH-1:0]              check_pick;
  logic                             check_port;

  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      returned[i] = '0;
      rsp_err[i]  = 1'b0;
      for (int unsigned p = 0; p < RSP_PORTS; p++) begin
        if (i_rsp_valid[p] && i_rsp_iq[p] == IQ_IDX_W'(i)) begin
          returned[i] = returned[i] + READS_W'(1'b1);
          rsp_err[i]  = rsp_err[i] || i_rsp_err[p];
        end
      end
      check_ready[i] = iq_valid_r[i] && !iq_r[i].store && iq_r[i].agu_done &&
          !iq_r[i].aborted && !iq_r[i].checked && !i_fault_valid[i] && !rsp_err[i] &&
          reads_r[i] == returned[i];
    end
  end

  // a load is checked in the cycle its last read returns without an error, the oldest first,
  // and the head's own report keeps the port in the cycle it completes
  always_comb begin
    logic found;
    found      = 1'b0;
    check_pick = '0;
    for (int unsigned j = 0; j < IQ_DEPTH; j++) begin
      logic [IQ_IDX_W-1:0] i;
      i = o_head_idx + IQ_IDX_W'(j);
      if (!found && check_ready[i]) begin
        check_pick[i] = 1'b1;
        found         = 1'b1;
      end
    end
    check_port    = !(o_head_complete && !o_head.checked) && !i_flush;
    o_check_valid = found && check_port;
    o_check_tag   = '0;
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      if (check_pick[i]) o_check_tag = iq_r[i].tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reads_r     <= '0;
      reads_out_r <= '0;
    end else begin
      for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
        logic [READS_W-1:0] kept;
        logic               fresh;
        logic               added;
        kept  = reads_r[i] - returned[i];
        fresh = i_fire && o_alloc && iq_tail_r[IQ_IDX_W-1:0] == IQ_IDX_W'(i);
        added = i_fire && !i_beat.store && o_beat_iq == IQ_IDX_W'(i);
        if (fresh) reads_r[i] <= added ? READS_W'(i_go_count) : '0;
        else reads_r[i] <= added ? kept + READS_W'(i_go_count) : kept;
        // a flag per entry keeps the count's zero test off the allocation path
        reads_out_r[i] <= (added && i_go_count != '0) || (!fresh && kept != '0);
      end
    end
  end

  // outstanding store elements, every sum from registers and the beat, the fire picks one
  logic [IQ_DEPTH-1:0][CNT_W-1:0] outstanding_nxt;

  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      logic [CNT_W-1:0] kept;
      logic [CNT_W-1:0] fresh_kept;
      logic             fresh;
      logic             added;
      kept       = iq_r[i].outstanding - finished_r[i];
      fresh_kept = '0 - finished_r[i];
      fresh      = i_fire && o_alloc && iq_tail_r[IQ_IDX_W-1:0] == IQ_IDX_W'(i);
      added      = i_fire && i_beat.store && o_beat_iq == IQ_IDX_W'(i);
      if (fresh) outstanding_nxt[i] = added ? fresh_kept + CNT_W'(i_go_count) : fresh_kept;
      else outstanding_nxt[i] = added ? kept + CNT_W'(i_go_count) : kept;
      if (i_abort_go && !i_abort_in_iq && o_head_idx == IQ_IDX_W'(i)) begin
        outstanding_nxt[i] = fresh_kept;
      end
    end
  end

  // entries
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      lsu_iq_t next;
      next = iq_r[i];
      if (i_fire && o_alloc && iq_tail_r[IQ_IDX_W-1:0] == IQ_IDX_W'(i)) begin
        next.tag          = i_beat.tag;
        next.store        = i_beat.store;
        next.fof          = i_beat.fof;
        next.agu_done     = 1'b0;
        next.load_done    = 1'b0;
        next.aborted      = 1'b0;
        next.checked      = 1'b0;
        next.cursor       = i_alloc_vstart;
        next.cursor_field = '0;
        next.unsure       = '0;
        next.axi          = 1'b0;
      end
      if (i_fire && o_beat_iq == IQ_IDX_W'(i)) begin
        if (i_go_axi != '0) next.axi = 1'b1;
        if ((i_beat.op_last && i_beat.beat_last) || i_stop) next.agu_done = 1'b1;
        if (beat_any && !seg_walk) begin
          next.cursor       = beat_end;
          next.cursor_field = beat_end_field;
        end
        if (i_beat.seg_close) begin
          next.cursor       = walk_end_r;
          next.cursor_field = '0;
        end
      end
      if (i_abort_go && o_head_idx == IQ_IDX_W'(i)) begin
        if (!i_abort_in_iq) begin
          next.tag          = i_abort_tag;
          next.store        = i_abort_store;
          next.fof          = 1'b0;
          next.load_done    = 1'b1;
          next.checked      = 1'b0;
          next.cursor       = i_abort_vstart;
          next.cursor_field = '0;
          next.unsure       = '0;
        end
        next.agu_done = 1'b1;
        next.aborted  = 1'b1;
      end
      if (i_hold_done && i_hold_done_iq == IQ_IDX_W'(i)) next.load_done = 1'b1;
      if (o_check_valid && check_pick[i]) next.checked = 1'b1;
      if (i_unsure && i_unsure_iq == IQ_IDX_W'(i)) begin
        next.unsure = next.unsure + (VL_W + 1)'(i_unsure_count);
      end
      next.outstanding = outstanding_nxt[i];
      iq_r[i] <= next;
    end
  end

  // pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      iq_head_r  <= '0;
      iq_tail_r  <= '0;
      iq_valid_r <= '0;
      cur_iq_r   <= '0;
      cur_hold_r <= '0;
    end else begin
      if (i_fire && o_alloc) begin
        iq_tail_r                           <= iq_tail_r + (IQ_IDX_W + 1)'(1'b1);
        iq_valid_r[iq_tail_r[IQ_IDX_W-1:0]] <= 1'b1;
        cur_iq_r                            <= iq_tail_r[IQ_IDX_W-1:0];
      end
      if (i_abort_go && !i_abort_in_iq) begin
        iq_tail_r                           <= iq_tail_r + (IQ_IDX_W + 1)'(1'b1);
        iq_valid_r[iq_tail_r[IQ_IDX_W-1:0]] <= 1'b1;
      end
      if (i_hold_alloc) cur_hold_r <= i_hold_tail;
      if (o_head_complete) begin
        iq_head_r                           <= iq_head_r + (IQ_IDX_W + 1)'(1'b1);
        iq_valid_r[iq_head_r[IQ_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // ordered scatters keep element order across the bank queues
  always_comb begin
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      o_ordered[i] = i_ordered[iq_r[i].tag];
    end
  end

  // stores not yet performed keep the drained flag low
  always_comb begin
    o_store_busy = 1'b0;
    for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
      if (iq_valid_r[i] && iq_r[i].store) o_store_busy = 1'b1;
    end
  end

  // a store past its address walk, with TCM words only and no fault, by window tag. An ordered
  // scatter is left out: the bank queues count written words to find its next word, and words
  // of a store behind it written first would be counted in its place
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_chainable <= '0;
    end else begin
      logic [WINDOW-1:0] chainable;
      chainable = '0;
      for (int unsigned i = 0; i < IQ_DEPTH; i++) begin
        if (iq_valid_r[i] && iq_r[i].store && iq_r[i].agu_done && !iq_r[i].axi &&
            !iq_r[i].aborted && !i_fault_valid[i] && !o_ordered[i]) begin
          chainable[iq_r[i].tag] = 1'b1;
        end
      end
      o_chainable <= chainable;
    end
  end

  iq_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fire && o_alloc |-> !o_full);
  iq_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fire && !o_alloc |-> iq_valid_r[cur_iq_r] && iq_r[cur_iq_r].tag == i_beat.tag);
  outstanding_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_head_valid |-> o_head.outstanding >= finished_r[o_head_idx]);
  valid_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    $countones(iq_valid_r) == 32'(iq_count));
  check_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_check_valid |-> $onehot(check_pick) && (check_pick & iq_valid_r) == check_pick);
  check_not_faulted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_head_complete && o_head.checked |-> !i_fault_valid[o_head_idx]);
  check_port_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_check_valid |-> !(o_head_complete && !o_head.checked));
  reads_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fire && !i_beat.store |-> reads_r[o_beat_iq] <= '1 - READS_W'(AGU_SLOTS));
  complete_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_head_complete |-> !o_empty);
  for (genvar i = 0; i < IQ_DEPTH; i++) begin : g_entry_a
    finished_owned_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      finished_r[i] != '0 |-> iq_valid_r[i] && iq_r[i].store && iq_r[i].outstanding >= finished_r[i]);
    check_after_reads_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_check_valid && check_pick[i] |-> iq_r[i].agu_done && reads_r[i] == returned[i] &&
        !rsp_err[i] && !i_fault_valid[i]);
    reads_out_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      reads_out_r[i] == (reads_r[i] != '0));
    reads_underflow_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      iq_valid_r[i] && !iq_r[i].aborted |-> returned[i] <= reads_r[i]);
  end
  hold_done_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_hold_done |-> iq_valid_r[i_hold_done_iq] && !iq_r[i_hold_done_iq].store);

endmodule
