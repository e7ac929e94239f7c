module aly_ibuf
  import aly_pkg::*;
  import aly_decode_pkg::OPC_STORE_FP;
(
    input logic i_clk,
    input logic i_rst_n,

    // issue from the core
    input  logic               i_issue_valid,
    output logic               o_issue_ready,
    input  logic [       31:0] i_issue_insn,
    input  logic [       63:0] i_issue_rs1,
    input  logic [       63:0] i_issue_rs2,
    input  logic [        2:0] i_issue_frm,
    input  logic [CP_ID_W-1:0] i_issue_id,
    input  logic [STAMP_W-1:0] i_issue_stamp,

    // commit from the core
    input logic               i_commit_valid,
    input logic [CP_ID_W-1:0] i_commit_id,
    input logic               i_commit_kill,

    // oldest committed instruction
    output logic               o_head_valid,
    input  logic               i_head_pop,
    output logic [       31:0] o_head_insn,
    output logic [       63:0] o_head_rs1,
    output logic [       63:0] o_head_rs2,
    output logic [        2:0] o_head_frm,
    output logic [CP_ID_W-1:0] o_head_id,
    output logic [STAMP_W-1:0] o_head_stamp,

    input  logic i_flush,
    output logic o_store,
    output logic o_empty
);

  localparam int unsigned IDX_W = $clog2(IBUF);
  localparam int unsigned PTR_W = IDX_W + 1;

  logic [ IBUF-1:0][       31:0] insn_r;
  logic [ IBUF-1:0][       63:0] rs1_r;
  logic [ IBUF-1:0][       63:0] rs2_r;
  logic [ IBUF-1:0][        2:0] frm_r;
  logic [ IBUF-1:0][CP_ID_W-1:0] id_r;
  logic [ IBUF-1:0][STAMP_W-1:0] stamp_r;
  logic [ IBUF-1:0]              slot_used;
  logic [ IBUF-1:0][  IDX_W-1:0] slot_offset;
  logic [ IBUF-1:0]              store_entry;

  // head is the oldest entry, commit the oldest uncommitted one and tail the next free slot
  logic [PTR_W-1:0]              head_r;
  logic [PTR_W-1:0]              head_nxt;
  logic [PTR_W-1:0]              commit_r;
  logic [PTR_W-1:0]              commit_nxt;
  logic [PTR_W-1:0]              tail_r;
  logic [PTR_W-1:0]              tail_nxt;
  logic [PTR_W-1:0]              count;
  logic                          full;
  logic                          issue_fire;
  logic                          issue_write;
  logic                          pending;
  logic                          commit_hit;
  logic                          commit_new;
  logic                          commit_any;

  assign count = tail_r - head_r;
  assign full = count == PTR_W'(IBUF);
  assign pending = commit_r != tail_r;
  assign o_issue_ready = i_rst_n && !full && !i_flush;
  assign issue_fire = i_issue_valid && o_issue_ready && !i_flush;

  // a commit names the oldest uncommitted entry, or the instruction arriving in the same cycle
  assign commit_hit = i_commit_valid && !i_flush && pending &&
      (id_r[commit_r[IDX_W-1:0]] == i_commit_id);
  assign commit_new = i_commit_valid && !i_flush && !pending && issue_fire &&
      (i_issue_id == i_commit_id);
  assign commit_any = commit_hit || commit_new;

  // an instruction issued in the cycle of a kill is younger than the killed one
  assign issue_write = issue_fire && !(commit_any && i_commit_kill);

  always_comb begin
    head_nxt   = head_r;
    commit_nxt = commit_r;
    tail_nxt   = tail_r;

    if (issue_write) tail_nxt = tail_r + PTR_W'(1'b1);
    if (commit_any) begin
      if (i_commit_kill) tail_nxt = commit_r;
      else commit_nxt = commit_r + PTR_W'(1'b1);
    end
    if (i_head_pop) head_nxt = head_r + PTR_W'(1'b1);

    if (i_flush) begin
      head_nxt   = '0;
      commit_nxt = '0;
      tail_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      commit_r <= '0;
      tail_r   <= '0;
    end else begin
      head_r   <= head_nxt;
      commit_r <= commit_nxt;
      tail_r   <= tail_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_write) begin
      insn_r[tail_r[IDX_W-1:0]] <= i_issue_insn;
      rs1_r[tail_r[IDX_W-1:0]]  <= i_issue_rs1;
      rs2_r[tail_r[IDX_W-1:0]]  <= i_issue_rs2;
      frm_r[tail_r[IDX_W-1:0]]  <= i_issue_frm;
      id_r[tail_r[IDX_W-1:0]]   <= i_issue_id;
      stamp_r[tail_r[IDX_W-1:0]] <= i_issue_stamp;
    end
  end

  // occupancy per slot, for the store flag
  always_comb begin
    for (int unsigned i = 0; i < IBUF; i++) begin
      slot_offset[i] = IDX_W'(i) - head_r[IDX_W-1:0];
      slot_used[i]   = {1'b0, slot_offset[i]} < count;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IBUF; i++) begin
      store_entry[i] = slot_used[i] && (insn_r[i][6:0] == OPC_STORE_FP);
    end
  end

  assign o_store = |store_entry;
  assign o_empty = head_r == tail_r;

  assign o_head_valid = head_r != commit_r;
  assign o_head_insn = insn_r[head_r[IDX_W-1:0]];
  assign o_head_rs1 = rs1_r[head_r[IDX_W-1:0]];
  assign o_head_rs2 = rs2_r[head_r[IDX_W-1:0]];
  assign o_head_frm = frm_r[head_r[IDX_W-1:0]];
  assign o_head_id = id_r[head_r[IDX_W-1:0]];
  assign o_head_stamp = stamp_r[head_r[IDX_W-1:0]];

  // assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= PTR_W'(IBUF))
  else $error("ibuf overflow");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit_r - head_r) <= count)
  else $error("ibuf commit pointer outside the buffer");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid)
  else $error("ibuf pop of an uncommitted head");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full |-> !o_issue_ready)
  else $error("ibuf ready while full");

  // a commit naming no waiting instruction is a protocol error of the core and is dropped
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_commit_valid && !commit_any |=> commit_r == $past(commit_r) || $past(i_flush))
  else $error("ibuf moved its commit pointer on a commit that named no waiting instruction");
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_valid && !i_flush && !commit_any);

endmodule
