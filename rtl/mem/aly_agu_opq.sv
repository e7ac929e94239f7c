module aly_agu_opq
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic                           i_push,
    input  agu_opq_entry_t                 i_entry,
    input  logic                           i_advance,
    input  logic                           i_rewind,
    input  logic                           i_skip,
    input  logic                           i_free,
    input  logic                           i_push_dead,
    input  logic                           i_kill,
    input  logic           [    TAG_W-1:0] i_kill_tag,
    output logic           [  OPQ_PTR_W:0] o_used,
    output logic           [OPQ_PTR_W-1:0] o_head,
    output logic           [OPQ_PTR_W-1:0] o_ptr,
    output logic                           o_avail,
    output agu_op_copy_t                   o_cur,
    output logic                           o_cur_dead,
    output logic           [     EG_W-1:0] o_cur_index,
    output logic                           o_next_queued,
    output eg_op_t                         o_next_op
);

  localparam int unsigned QPTR_W = OPQ_PTR_W + 1;

  agu_opq_entry_t [OPQ_DEPTH-1:0] queue_r;
  logic           [   QPTR_W-1:0] wr_ptr_r;
  logic           [   QPTR_W-1:0] head_r;
  logic           [   QPTR_W-1:0] ptr_r;
  logic           [   QPTR_W-1:0] ptr_nxt;

  // ops of an aborted instruction, marked where they wait
  logic           [OPQ_DEPTH-1:0] dead_r;
  logic           [OPQ_DEPTH-1:0] dead_nxt;

  // copies of the entries at the stage 1 pointer and after it, the index is read in place
  agu_op_copy_t                   cur_r;
  logic                           cur_dead_r;
  eg_op_t                         next_r;

  assign o_used        = wr_ptr_r - head_r;
  assign o_head        = head_r[OPQ_PTR_W-1:0];
  assign o_ptr         = ptr_r[OPQ_PTR_W-1:0];
  assign o_avail       = ptr_r != wr_ptr_r;
  assign o_cur         = cur_r;
  assign o_cur_dead    = cur_dead_r;
  assign o_cur_index   = queue_r[ptr_r[OPQ_PTR_W-1:0]].index;
  assign o_next_queued = o_avail && ptr_r + QPTR_W'(1'b1) != wr_ptr_r;
  assign o_next_op     = next_r;

  // the copy leaves out the index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic agu_op_copy_t copy_of(agu_opq_entry_t entry);
    agu_op_copy_t copy;
    copy.op    = entry.op;
    copy.data  = entry.data;
    copy.addr  = entry.addr;
    copy.first = entry.first;
    return copy;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // entry as it stands after this cycle's push
  function automatic agu_op_copy_t entry_at(logic [QPTR_W-1:0] ptr);
    agu_op_copy_t copy;
    copy = copy_of(queue_r[ptr[OPQ_PTR_W-1:0]]);
    if (i_push && wr_ptr_r == ptr) copy = copy_of(i_entry);
    return copy;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_push) queue_r[wr_ptr_r[OPQ_PTR_W-1:0]] <= i_entry;
  end

  // kill marks, stale entries may be marked too since a push rewrites the mark
  always_comb begin
    dead_nxt = dead_r;
    for (int unsigned i = 0; i < OPQ_DEPTH; i++) begin
      if (i_kill && queue_r[i].op.tag == i_kill_tag) dead_nxt[i] = 1'b1;
    end
    if (i_push) dead_nxt[wr_ptr_r[OPQ_PTR_W-1:0]] = i_push_dead;
  end

  // the copy the stage 1 pointer should see
  agu_op_copy_t queued_copy;

  assign queued_copy = copy_of(queue_r[ptr_r[OPQ_PTR_W-1:0]]);

  // pointers
  always_comb begin
    ptr_nxt = ptr_r;
    if (i_rewind) ptr_nxt = head_r;
    else if (i_skip) ptr_nxt = head_r + QPTR_W'(1'b1);
    else if (i_advance) ptr_nxt = ptr_r + QPTR_W'(1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      head_r   <= '0;
      ptr_r    <= '0;
      dead_r   <= '0;
    end else begin
      dead_r <= dead_nxt;
      if (i_push) wr_ptr_r <= wr_ptr_r + QPTR_W'(1'b1);
      if (i_free) head_r <= head_r + QPTR_W'(1'b1);
      ptr_r <= ptr_nxt;
    end
  end

  // the copies are read from the queue by registered pointers alone, so the late stage 1 and
  // stage 3 decisions only select among them
  logic [QPTR_W-1:0] redirect_ptr;

  assign redirect_ptr = i_rewind ? head_r : head_r + QPTR_W'(1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cur_dead_r <= 1'b0;
    end else if (i_rewind || i_skip) begin
      cur_dead_r <= dead_nxt[redirect_ptr[OPQ_PTR_W-1:0]];
    end else if (i_advance) begin
      cur_dead_r <= dead_nxt[OPQ_PTR_W'(ptr_r+QPTR_W'(1'b1))];
    end else begin
      cur_dead_r <= dead_nxt[ptr_r[OPQ_PTR_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rewind || i_skip) begin
      cur_r  <= entry_at(redirect_ptr);
      next_r <= entry_at(redirect_ptr + QPTR_W'(1'b1)).op;
    end else if (i_advance) begin
      cur_r  <= entry_at(ptr_r + QPTR_W'(1'b1));
      next_r <= entry_at(ptr_r + QPTR_W'(2'd2)).op;
    end else begin
      if (i_push && wr_ptr_r == ptr_r) cur_r <= copy_of(i_entry);
      if (i_push && wr_ptr_r == ptr_r + QPTR_W'(1'b1)) next_r <= i_entry.op;
    end
  end

  opq_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_push |-> o_used < QPTR_W'(OPQ_DEPTH));
  stage1_behind_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (ptr_r - head_r) <= o_used);
  free_queued_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_free |-> o_used != '0);
  cur_copy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_avail |-> cur_r == queued_copy);
  cur_dead_copy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_avail |-> cur_dead_r == dead_r[ptr_r[OPQ_PTR_W-1:0]]);
  next_copy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_next_queued |-> next_r == queue_r[OPQ_PTR_W'(ptr_r + QPTR_W'(1'b1))].op);

endmodule
