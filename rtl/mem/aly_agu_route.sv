module aly_agu_route
  import aly_pkg::*;
  import aly_agu_pkg::*;
#(
    parameter logic [PA_WIDTH-1:0] TCM_BASE = 40'h00_1000_0000
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // beat from stage 1
    input  logic      i_emit,
    input  agu_beat_t i_beat,
    output logic      o_ready,

    // PMP mirror
    input logic [PMP_REGIONS-1:0][           7:0] i_pmp_cfg,
    input logic [PMP_REGIONS-1:0][PMP_ADDR_W-1:0] i_pmp_addr,
    input logic [            1:0]                 i_priv,

    // abort of one instruction
    input logic             i_kill,
    input logic [TAG_W-1:0] i_kill_tag,

    // checked beat offered to the load-store unit
    output agu_beat_t  o_beat,
    output agu_check_t o_check,
    output logic       o_take,
    input  logic       i_accept,

    // stage 1 restarts
    output logic o_replay,
    output logic o_fault,
    output logic o_free_op,
    output logic o_busy
);

  // stage 2 checks the beat, stage 3 offers it with its check registered, so the accept and the
  // pushes behind it start from flops
  agu_beat_t  s2_r;
  agu_beat_t  s3_r;
  agu_check_t s3_check_r;
  agu_check_t check;
  agu_beat_t  checked;
  logic       s2_done;
  logic       s3_done;
  logic       s3_free;
  logic       s3_killed;
  logic       redirect;

  aly_agu_check #(
      .TCM_BASE(TCM_BASE)
  ) u_check (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_beat    (s2_r),
      .i_pmp_cfg (i_pmp_cfg),
      .i_pmp_addr(i_pmp_addr),
      .i_priv    (i_priv),
      .o_check   (check)
  );

  // the fields below a failing half keep their bytes
  always_comb begin
    checked = s2_r;
    if (check.trim) begin
      checked.slot[check.fault_slot].wstrb    = s2_r.slot[check.fault_slot].wstrb & 8'h0f;
      checked.slot[check.fault_slot].addr_end = {s2_r.slot[check.fault_slot].addr_end[63:3], 3'd3};
    end
  end

  // stage 3 hand-off
  assign s3_killed = i_kill && s3_r.tag == i_kill_tag;
  assign o_beat    = s3_r;
  assign o_check   = s3_check_r;
  assign o_take    = s3_r.valid && !s3_r.discard && !s3_killed && !s3_check_r.replay;
  assign o_replay  = s3_r.valid && !s3_r.discard && !s3_killed && s3_check_r.replay;
  assign o_fault   = o_take && i_accept && s3_check_r.fault;
  assign redirect  = o_replay || o_fault;
  assign s3_done   = s3_r.valid && (s3_r.discard || s3_killed || s3_check_r.replay || i_accept);
  assign s3_free   = !s3_r.valid || s3_done;
  assign s2_done   = s2_r.valid && s3_free;
  assign o_ready   = !s2_r.valid || s3_free;
  assign o_free_op = s3_done && !o_replay && (s3_r.discard || s3_r.beat_last || o_fault);
  assign o_busy    = s2_r.valid || s3_r.valid;

  // a redirect restarts stage 1 at the beat in stage 3 or after it, so stage 2 is emptied too
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s2_r       <= '0;
      s3_r       <= '0;
      s3_check_r <= '0;
    end else if (redirect) begin
      s2_r.valid <= 1'b0;
      s3_r.valid <= 1'b0;
    end else begin
      if (i_emit) begin
        s2_r       <= i_beat;
        s2_r.valid <= 1'b1;
      end else if (s2_done) begin
        s2_r.valid <= 1'b0;
      end
      if (s2_done) begin
        s3_r       <= checked;
        s3_check_r <= check;
      end else if (s3_done) begin
        s3_r.valid <= 1'b0;
      end
    end
  end

  emit_when_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_emit |-> o_ready);
  no_emit_on_redirect_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) redirect |-> !i_emit);
  unit_beat_no_fault_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    s3_r.valid && s3_r.unit |-> !s3_check_r.fault);
  killed_never_taken_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    s3_r.valid && s3_killed |-> !o_take);

endmodule
