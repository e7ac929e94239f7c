module aly_perm_fsum
  import aly_pkg::*;
  import aly_perm_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_valid,
    // the sum reads its own fields of the op only
    /* verilator lint_off UNUSEDSIGNAL */
    input  eg_op_t                i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      EG_W-1:0] i_opa,
    // only element 0 of vs1 starts the sum
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [      EG_W-1:0] i_opb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_busy,
    output logic                  o_open,
    output logic [FSUM_CNT_W-1:0] o_free,
    input  logic                  i_hold,
    output logic                  o_push,
    output perm_out_t             o_out,

    // adds on the FPU's reduction adder
    output logic        o_fp_valid,
    output fp_red_req_t o_fp_req,
    input  logic        i_fp_valid,
    input  fp_red_rsp_t i_fp_rsp
);

  localparam logic [63:0] CANONICAL_NAN_D = 64'h7FF8_0000_0000_0000;
  localparam logic [63:0] CANONICAL_NAN_S = 64'h0000_0000_7FC0_0000;

  // FP sums run at SEW 32 and 64, so an EG holds at most eight of their elements
  localparam int unsigned SUM_ELEMS = EG_W / 32;
  localparam int unsigned SUM_ELEM_W = $clog2(SUM_ELEMS);

  typedef struct packed {
    logic [EG_W-1:0]         data;
    logic [SUM_ELEMS-1:0]    en;
    logic                    last;
  } src_t;

  function automatic logic [63:0] sum_elem(logic [EG_W-1:0] data, sew_e sew,
                                           logic [SUM_ELEM_W-1:0] k);
    return (sew == SEW64) ? data[{k[SUM_ELEM_W-2:0], 6'd0}+:64] : 64'(data[{k, 5'd0}+:32]);
  endfunction

  // source buffer
  src_t                           src_in;
  src_t                           head;
  logic                           head_valid;
  logic                           pop;
  logic         [FSUM_CNT_W-1:0] count;

  // instruction, taken from its first op
  logic                           busy_r;
  logic                           open_r;
  logic         [    TAG_W-1:0]   tag_r;
  logic         [ EG_IDX_W-1:0]   base_r;
  logic                           op_wide;
  logic                           op_fp64;
  logic         [         63:0]   op_start;
  sew_e                           sew_r;
  logic                           wide_r;
  logic                           fp64_r;
  logic                           unordered_r;
  logic         [          2:0]   frm_r;
  logic         [         63:0]   start_r;

  // element sequencing
  logic         [SUM_ELEMS-1:0]   done_r;
  logic         [SUM_ELEMS-1:0]   remaining;
  logic                           found;
  logic         [SUM_ELEM_W-1:0]  next;
  logic         [SUM_ELEM_W-1:0]  next_r;
  logic                           stale_r;
  logic         [LAT_FRED_W-1:0]  wait_r;
  logic                           chain_r;
  // the next add may issue one cycle before the previous result is back
  logic         [          1:0]   inflight_r;
  logic                           drained_r;
  logic                           issue;
  logic         [         63:0]   element_r;
  logic                           final_ready;

  // result
  logic         [         63:0]   sum_r;
  logic         [          4:0]   flags_r;
  logic                           nan;
  logic                           quiet;
  logic         [         63:0]   result;
  logic         [          4:0]   result_flags;

  assign src_in = '{data: i_opa, en: i_op.elem_en[SUM_ELEMS-1:0], last: i_op.last};

  // the widening sums add FP32 elements into an FP64 sum
  always_comb begin
    op_wide  = (i_op.func == 8'(PERM_FWREDUSUM)) || (i_op.func == 8'(PERM_FWREDOSUM));
    op_fp64  = op_wide || (i_op.sew == SEW64);
    op_start = op_fp64 ? i_opb[63:0] : 64'(i_opb[31:0]);
  end

  aly_fifo #(
      .WIDTH($bits(src_t)),
      .DEPTH(FSUM_EGS)
  ) u_source (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_valid),
      .i_data (src_in),
      .i_pop_n(pop),
      .o_valid(head_valid),
      .o_data (head),
      .o_count(count),
      .o_free (o_free)
  );

  // next active element of the head EG, in element order
  always_comb begin
    remaining = head_valid ? (head.en & ~done_r) : '0;
    found = |remaining;
    next = SUM_ELEM_W'(lane_first(LANE_W'(remaining)));
  end

  // The position of the next element and the element itself are registered, to keep the
  // search and the select apart from the conversion. They are a cycle old, so an add waits one
  // cycle after an add or a pop. Adds are LAT_FRED cycles apart anyway, so only an EG without
  // active elements costs a cycle. An EG that arrives in an empty buffer takes its position
  // and its element from the op itself.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stale_r <= 1'b1;
    end else begin
      stale_r <= issue || pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_valid) begin
      next_r <= next;
      element_r <= sum_elem(head.data, sew_r, next);
    end else begin
      next_r <= SUM_ELEM_W'(lane_first(LANE_W'(src_in.en)));
      element_r <= sum_elem(i_opa, i_op.sew, SUM_ELEM_W'(lane_first(LANE_W'(src_in.en))));
    end
  end

  // one add every LAT_FRED cycles, each taking the previous result inside the adder
  assign issue = found && (wait_r == '0) && !stale_r;
  assign pop = head_valid && !found;
  assign final_ready = drained_r && (inflight_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= 1'b0;
      open_r <= 1'b0;
      done_r <= '0;
      wait_r <= '0;
      chain_r <= 1'b0;
      inflight_r <= '0;
      drained_r <= 1'b0;
      o_fp_valid <= 1'b0;
    end else begin
      o_fp_valid <= issue;
      if (i_valid) begin
        busy_r <= 1'b1;
        open_r <= !i_op.last;
      end else if (o_push) begin
        busy_r <= 1'b0;
      end
      if (pop) begin
        done_r <= '0;
      end else if (issue) begin
        done_r <= done_r | (SUM_ELEMS'(1'b1) << next_r);
      end
      if (issue) begin
        wait_r <= LAT_FRED_W'(LAT_FRED - 1);
      end else if (wait_r != '0) begin
        wait_r <= wait_r - LAT_FRED_W'(1'b1);
      end
      if (i_valid && i_op.first) begin
        chain_r <= 1'b0;
      end else if (issue) begin
        chain_r <= 1'b1;
      end
      inflight_r <= inflight_r + 2'(issue) - 2'(i_fp_valid);
      if (pop && head.last) begin
        drained_r <= 1'b1;
      end else if (o_push) begin
        drained_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_op.first) begin
      tag_r <= i_op.tag;
      base_r <= i_op.dst.eg - EG_IDX_W'(i_op.idx);
      sew_r <= i_op.sew;
      wide_r <= op_wide;
      fp64_r <= op_fp64;
      unordered_r <= (i_op.func == 8'(PERM_FREDUSUM)) || (i_op.func == 8'(PERM_FWREDUSUM));
      frm_r <= i_op.frm;
      start_r <= op_start;
    end
  end

  // request register beside the adder
  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_fp_req.chain <= chain_r;
      o_fp_req.fp64 <= fp64_r;
      o_fp_req.frm <= frm_r;
      o_fp_req.a <= start_r;
      // the widening sums convert each element here, off the adder's loop
      o_fp_req.b <= wide_r ? fp32_to_fp64(element_r[31:0]) : element_r;
    end
  end

  // copy of the running sum and its flags for the result write
  always_ff @(posedge i_clk) begin
    if (i_valid && i_op.first) begin
      sum_r   <= op_start;
      flags_r <= '0;
    end else if (i_fp_valid) begin
      sum_r   <= fp64_r ? i_fp_rsp.result : 64'(i_fp_rsp.result[31:0]);
      flags_r <= flags_r | i_fp_rsp.fflags;
    end
  end

  // an unordered sum with no active element still returns a canonical NaN
  assign nan = fp64_r ? ((sum_r[62:52] == '1) && (sum_r[51:0] != '0)) :
                        ((sum_r[30:23] == '1) && (sum_r[22:0] != '0));
  assign quiet = fp64_r ? sum_r[51] : sum_r[22];

  always_comb begin
    result = sum_r;
    result_flags = flags_r;
    if (unordered_r && !chain_r && nan) begin
      result = fp64_r ? CANONICAL_NAN_D : CANONICAL_NAN_S;
      if (!quiet) begin
        result_flags[FFLAG_NV] = 1'b1;
      end
    end
  end

  always_comb begin
    o_out = '0;
    o_out.wr = 1'b1;
    o_out.done = 1'b1;
    o_out.tag = tag_r;
    o_out.dst = '{eg: base_r, mode: WM_FULL, half: 1'b0, midx: '0, eg_done: 1'b1};
    o_out.sew = fp64_r ? SEW64 : SEW32;
    o_out.elem_en = MAX_ELEMS_EG'(1'b1);
    o_out.data = EG_W'(result);
    o_out.fflags = result_flags;
  end

  assign o_push = final_ready && !i_hold;
  assign o_busy = busy_r;
  assign o_open = open_r;

  // assertions
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid |-> count < FSUM_CNT_W'(FSUM_EGS));
  a_ops_of_one_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_valid |-> (i_op.first ? !busy_r : open_r));
  a_fp_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_op.sew == SEW32) || (i_op.sew == SEW64));
  a_sum_elements :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_op.elem_en[MAX_ELEMS_EG-1:SUM_ELEMS] == '0);
  a_one_add_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    issue |=> !issue [*(LAT_FRED - 1)]);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    i_fp_valid |-> inflight_r != '0);
  a_two_adds_at_most :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) inflight_r <= 2'd2);
  a_response_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_fp_valid |-> ##LAT_FRED i_fp_valid);
  a_head_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    head_valid |-> ##[0:LAT_FRED] (issue || pop));
  a_push_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    o_push |-> busy_r && !open_r && !head_valid && (inflight_r == '0));
  a_result_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    final_ready |-> ##[0:OUT_DEPTH] o_push);
  a_position_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) issue |-> next_r == next);
  a_element_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    issue |-> element_r == sum_elem(
      head.data, sew_r, next_r
  ));
  a_pop_all_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    pop |-> (head.en & ~done_r) == '0);

endmodule
