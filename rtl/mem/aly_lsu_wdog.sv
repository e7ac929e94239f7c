module aly_lsu_wdog
  import aly_pkg::*;
  import aly_agu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // instructions taken by the address generator
    input logic             i_new_valid,
    input logic [TAG_W-1:0] i_new_tag,
    input logic             i_new_store,
    input logic             i_new_ordered,
    input logic [ VL_W-1:0] i_new_vstart,

    // oldest window entry
    input logic             i_oldest_valid,
    input logic [TAG_W-1:0] i_oldest_tag,
    input logic [     31:0] i_budget,

    // queue head
    input logic             i_head_valid,
    input logic [TAG_W-1:0] i_head_tag,
    input logic             i_head_store,
    input logic             i_head_agu_done,
    input logic             i_head_aborted,
    input logic             i_head_complete,

    // loads checked ahead of their done are no longer watched
    input logic             i_check_valid,
    input logic [TAG_W-1:0] i_check_tag,

    // the head's fault may end it
    input logic             i_cut_ready,

    // per-instruction lookups
    input  logic [ TAG_W-1:0] i_alloc_tag,
    output logic [  VL_W-1:0] o_alloc_vstart,
    output logic [WINDOW-1:0] o_ordered,

    // abort
    output logic             o_abort_go,
    output logic             o_abort_early,
    output logic             o_aborting,
    output logic [TAG_W-1:0] o_abort_tag,
    output logic             o_abort_in_iq,
    output logic             o_abort_store,
    output logic [ VL_W-1:0] o_abort_vstart,
    output logic             o_agu_kill,
    output logic             o_abort_close,
    output logic             o_abort_cut
);

  logic [WINDOW-1:0]           mine_r;
  logic [WINDOW-1:0]           mine_store_r;
  logic [WINDOW-1:0]           mine_ordered_r;
  logic [WINDOW-1:0][VL_W-1:0] mine_vstart_r;
  logic                        watching;
  logic                        wd_valid_r;
  logic [ TAG_W-1:0]           wd_tag_r;
  logic [      31:0]           wd_count_r;
  logic                        wd_fired_r;
  logic                        abort_r;
  logic [ TAG_W-1:0]           abort_tag_r;
  logic                        aborting_r;
  logic                        cut_r;

  // instruction attributes by tag
  always_ff @(posedge i_clk) begin
    if (i_new_valid) begin
      mine_store_r[i_new_tag]   <= i_new_store;
      mine_ordered_r[i_new_tag] <= i_new_ordered;
      mine_vstart_r[i_new_tag]  <= i_new_vstart;
    end
  end

  assign o_alloc_vstart = mine_vstart_r[i_alloc_tag];
  assign o_ordered      = mine_ordered_r;

  // count while the oldest window entry is an unchecked memory instruction of ours
  assign watching = i_oldest_valid && mine_r[i_oldest_tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mine_r      <= '0;
      wd_valid_r  <= 1'b0;
      wd_tag_r    <= '0;
      wd_count_r  <= '0;
      wd_fired_r  <= 1'b0;
      abort_r     <= 1'b0;
      abort_tag_r <= '0;
      cut_r       <= 1'b0;
    end else begin
      if (i_head_complete) mine_r[i_head_tag] <= 1'b0;
      if (i_check_valid) mine_r[i_check_tag] <= 1'b0;
      if (i_new_valid) mine_r[i_new_tag] <= 1'b1;
      abort_r <= 1'b0;
      if (!watching) begin
        wd_valid_r <= 1'b0;
      end else if (!wd_valid_r || wd_tag_r != i_oldest_tag) begin
        wd_valid_r <= 1'b1;
        wd_tag_r   <= i_oldest_tag;
        wd_count_r <= 32'd1;
        wd_fired_r <= 1'b0;
      end else begin
        if (wd_count_r != '1) wd_count_r <= wd_count_r + 32'd1;
        if (!wd_fired_r && wd_count_r >= i_budget && !abort_r && (!aborting_r || cut_r)) begin
          abort_r     <= 1'b1;
          abort_tag_r <= wd_tag_r;
          wd_fired_r  <= 1'b1;
          cut_r       <= 1'b0;
        end
      end

      // A fault ends the oldest instruction through the abort as soon as nothing before it is
      // left, and takes precedence over a budget that runs out in the same cycle. The budget
      // stays armed, so a cut that does not drain is still ended by a watchdog abort.
      if (watching && i_cut_ready && i_head_valid && i_head_tag == i_oldest_tag &&
          !abort_r && !aborting_r) begin
        abort_r     <= 1'b1;
        abort_tag_r <= i_head_tag;
        cut_r       <= 1'b1;
      end
    end
  end

  // abort, the aborted instruction is the oldest, so it is the queue head once allocated
  assign o_abort_in_iq = i_head_valid && i_head_tag == abort_tag_r;
  assign o_abort_early = abort_r && mine_r[abort_tag_r] && !i_flush;
  assign o_abort_go    = o_abort_early && !(i_head_complete && i_head_tag == abort_tag_r) &&
      !(i_check_valid && i_check_tag == abort_tag_r);

  // The queues and the fault record take the abort from registers alone. It differs from
  // o_abort_go only when the instruction completes or is checked in that cycle, and then nothing
  // of it is left to drop or to record, so the completion and the check stay off these paths.
  assign o_aborting    = aborting_r || o_abort_early;
  assign o_agu_kill    = o_abort_early && !(o_abort_in_iq && i_head_agu_done);
  assign o_abort_close = o_abort_go && o_abort_in_iq && !i_head_store && !i_head_agu_done;
  assign o_abort_tag    = abort_tag_r;
  assign o_abort_store  = mine_store_r[abort_tag_r];
  assign o_abort_vstart = mine_vstart_r[abort_tag_r];
  assign o_abort_cut    = cut_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      aborting_r <= 1'b0;
    end else if (o_abort_go) begin
      aborting_r <= 1'b1;
    end else if (i_head_complete && i_head_aborted) begin
      aborting_r <= 1'b0;
    end
  end

  early_covers_go_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_abort_go |-> o_abort_early);
  abort_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_abort_go |-> !aborting_r || (!o_abort_cut && $past(o_abort_cut)));
  abort_fired_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_abort_go && !o_abort_cut |-> $past(wd_valid_r) && $past(wd_tag_r) == abort_tag_r);
  abort_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_abort_go |-> mine_r[abort_tag_r]);
  checked_not_aborted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_check_valid |-> !((aborting_r || o_abort_go) && i_check_tag == abort_tag_r));
  cut_on_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_abort_go && o_abort_cut |-> o_abort_in_iq);
  abort_ends_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_head_complete && i_head_aborted |-> o_aborting);

endmodule
