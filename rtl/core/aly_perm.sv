module aly_perm
  import aly_pkg::*;
  import aly_perm_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_valid,
    input  eg_op_t             i_op,
    output logic               o_ready,
    input  logic    [EG_W-1:0] i_rd_data[VRF_RD_PORTS],
    output vrf_wr_t            o_wr,
    input  logic               i_wr_gnt,
    output done_t              o_done,

    // FP add, min and max for the FP reductions
    output logic        o_fp_valid,
    output fp_red_req_t o_fp_req,
    input  logic        i_fp_valid,
    input  fp_red_rsp_t i_fp_rsp
);

  localparam int unsigned PIPE_STAGES = 3;

  // operand stage
  logic                          op_valid_r;
  eg_op_t                        op_r;
  red_kind_t                     red_kind_r;
  logic        [       EG_W-1:0] opa;
  logic        [       EG_W-1:0] opb;
  logic        [       EG_W-1:0] opc;
  perm_class_e                   op_class;
  logic        [PIPE_STAGES-1:0] stage_valid;
  logic        [PIPE_STAGES-2:0] later_valid_r;
  logic                          op_blocks;

  // engines
  logic                          xbar_push;
  perm_out_t                     xbar_out;
  logic                          compress_push;
  perm_out_t                     compress_out;
  logic                          red_push;
  perm_out_t                     red_out;
  logic                          mask_push;
  perm_out_t                     mask_out;
  logic                          red_op;
  logic                          fminmax_op;
  logic                          fsum_op;
  logic                          fsum_push;
  perm_out_t                     fsum_out;
  logic                          fsum_busy;
  logic                          fsum_open;
  logic        [ FSUM_CNT_W-1:0] fsum_free;
  logic                          fsum_stage;
  logic                          fsum_engaged;
  logic                          fsum_more;
  logic                          fsum_room;
  logic                          other_push;
  logic                          push;
  perm_out_t                     push_out;
  logic        [            4:0] push_sources;

  // output queue
  logic                          queue_valid;
  perm_out_t                     queue_head;
  logic        [  OUT_CNT_W-1:0] queue_count;
  logic        [  OUT_CNT_W-1:0] queue_free;
  logic                          pop;
  logic        [  OUT_CNT_W-1:0] pending;
  done_t                         done_r;

  // instructions accepted and not yet ended
  logic        [     WINDOW-1:0] open_r;

  // operand routing
  // port 3 does not exist, it reads as port 0
  always_comb begin
    opa = i_rd_data[0];
    opb = i_rd_data[0];
    opc = i_rd_data[0];
    for (int unsigned p = 1; p < VRF_RD_PORTS; p++) begin
      if (op_r.opa.port == 2'(p)) opa = i_rd_data[p];
      if (op_r.opb.port == 2'(p)) opb = i_rd_data[p];
      if (op_r.opc.port == 2'(p)) opc = i_rd_data[p];
    end
  end
  assign op_class = perm_class(op_r.func);
  // FP minimum and maximum reduce as a tree in the integer reduction engine
  assign fminmax_op = (op_r.func == 8'(PERM_FREDMIN)) || (op_r.func == 8'(PERM_FREDMAX));
  assign fsum_op = (op_class == CLASS_FRED) && !fminmax_op;
  assign red_op = (op_class == CLASS_RED) || fminmax_op;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      op_valid_r <= 1'b0;
      later_valid_r <= '0;
    end else begin
      op_valid_r <= i_valid;
      later_valid_r <= {later_valid_r[0], op_valid_r};
    end
  end

  // the reduction's operation is decoded here, because it steers the whole operand stage
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      op_r <= i_op;
      red_kind_r <= red_kind(i_op.func);
    end
  end

  assign stage_valid = {later_valid_r, op_valid_r};

  // Issue skips the cycle after the last op of a reduction, which folds its accumulator in
  // place then, and of a vcompress, which may end with a second write.
  assign op_blocks   = op_valid_r && op_r.last && (red_op || (op_class == CLASS_COMPRESS));

  // every op in flight may still add one queue entry, and so may the FP sum
  always_comb begin
    pending = queue_count + OUT_CNT_W'(fsum_busy);
    for (int unsigned s = 0; s < PIPE_STAGES; s++) begin
      pending = pending + OUT_CNT_W'(stage_valid[s]);
    end
  end

  // An FP sum takes further ops of its own into its source buffer while that has room, and
  // nothing else until its result is written. The window sends the ops of an instruction
  // back to back, so the op after a sum's first op is the sum's own until its last op.
  always_comb begin
    fsum_stage = op_valid_r && fsum_op;
    fsum_engaged = fsum_busy || fsum_stage;
    fsum_more = fsum_stage ? !op_r.last : fsum_open;
    fsum_room = fsum_free > FSUM_CNT_W'(fsum_stage);
  end

  // one spare entry covers the second write of a vcompress
  // Ready, write and done leave straight from registers, with no flush or reset gate, because
  // the window drops all three in its own flush cycle and takes the same reset.
  assign o_ready = !op_blocks &&
                   (!fsum_engaged || (fsum_more && fsum_room)) &&
                   (pending < OUT_CNT_W'(OUT_DEPTH - 1));

  // execution engines
  aly_perm_xbar u_xbar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(op_valid_r && (op_class == CLASS_XBAR)),
      .i_op   (op_r),
      .i_opa  (opa),
      .i_opb  (opb),
      .i_opc  (opc),
      .o_push (xbar_push),
      .o_out  (xbar_out)
  );

  aly_perm_compress u_compress (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(op_valid_r && (op_class == CLASS_COMPRESS)),
      .i_op   (op_r),
      .i_opa  (opa),
      .i_opb  (opb),
      .o_push (compress_push),
      .o_out  (compress_out)
  );

  aly_perm_red u_red (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(op_valid_r && red_op),
      .i_op   (op_r),
      .i_kind (red_kind_r),
      .i_opa  (opa),
      .i_opb  (opb),
      .o_push (red_push),
      .o_out  (red_out)
  );

  aly_perm_mask u_mask (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(op_valid_r && (op_class == CLASS_MASK)),
      .i_op   (op_r),
      .i_opa  (opa),
      .i_opb  (opb),
      .i_opc  (opc),
      .o_push (mask_push),
      .o_out  (mask_out)
  );

  aly_perm_fsum u_fsum (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (i_flush),
      .i_valid   (fsum_stage),
      .i_op      (op_r),
      .i_opa     (opa),
      .i_opb     (opb),
      .o_busy    (fsum_busy),
      .o_open    (fsum_open),
      .o_free    (fsum_free),
      .i_hold    (other_push),
      .o_push    (fsum_push),
      .o_out     (fsum_out),
      .o_fp_valid(o_fp_valid),
      .o_fp_req  (o_fp_req),
      .i_fp_valid(i_fp_valid),
      .i_fp_rsp  (i_fp_rsp)
  );

  // at most one engine writes the queue in a cycle, the FP sum waiting for a free one
  assign other_push = xbar_push || compress_push || red_push || mask_push;
  assign push_sources = {fsum_push, xbar_push, compress_push, red_push, mask_push};
  assign push = |push_sources;

  always_comb begin
    push_out = mask_out;
    if (fsum_push) begin
      push_out = fsum_out;
    end else if (xbar_push) begin
      push_out = xbar_out;
    end else if (compress_push) begin
      push_out = compress_out;
    end else if (red_push) begin
      push_out = red_out;
    end
  end

  aly_fifo #(
      .WIDTH($bits(perm_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (push),
      .i_data (push_out),
      .i_pop_n(pop),
      .o_valid(queue_valid),
      .o_data (queue_head),
      .o_count(queue_count),
      .o_free (queue_free)
  );

  // write port 1, entries without a write leave at once
  always_comb begin
    o_wr = '0;
    if (queue_valid && queue_head.wr) begin
      o_wr.valid = 1'b1;
      o_wr.tag = queue_head.tag;
      o_wr.dst = queue_head.dst;
      o_wr.sew = queue_head.sew;
      o_wr.elem_en = queue_head.elem_en;
      o_wr.data = queue_head.data;
      o_wr.last = queue_head.done;
      o_wr.fflags = queue_head.fflags;
    end
  end

  assign pop = queue_valid && !i_flush && (!queue_head.wr || i_wr_gnt);

  // completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      done_r <= '0;
    end else begin
      done_r <= '0;
      if (pop && queue_head.done) begin
        done_r.valid <= 1'b1;
        done_r.tag <= queue_head.tag;
        done_r.scalar_valid <= queue_head.scalar_valid;
        done_r.scalar <= queue_head.scalar;
        done_r.fflags <= queue_head.fflags;
      end
    end
  end

  assign o_done = done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      open_r <= '0;
    end else begin
      for (int unsigned t = 0; t < WINDOW; t++) begin
        if (i_valid && i_op.last && (i_op.tag == TAG_W'(t))) begin
          open_r[t] <= 1'b1;
        end else if (pop && queue_head.done && (queue_head.tag == TAG_W'(t))) begin
          open_r[t] <= 1'b0;
        end
      end
    end
  end

  // assertions
  a_issue_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready);
  a_issue_to_perm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_op.unit == U_PERM);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(push_sources));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) push |-> queue_free != '0);
  a_grant_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_gnt |-> o_wr.valid);
  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_wr.valid && !i_wr_gnt |=> o_wr.valid && $stable(
      o_wr
  ));
  a_done_for_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pop && queue_head.done |-> open_r[queue_head.tag]);
  a_end_after_last_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    push && push_out.done |-> open_r[push_out.tag]);
  a_one_instruction_per_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid && i_op.last |-> !open_r[i_op.tag]);
  a_done_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pop && queue_head.done |=> o_done.valid && (o_done.tag == $past(
      queue_head.tag
  )));

endmodule
