module aly_perm_fred
  import aly_pkg::*;
  import aly_perm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic                 i_valid,
    // the reduction reads its own fields of the op only
    /* verilator lint_off UNUSEDSIGNAL */
    input  eg_op_t               i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [EG_W-1:0] i_opa,
    // only element 0 of vs1 starts the reduction
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [EG_W-1:0] i_opb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 o_busy,
    input  logic                 i_hold,
    output logic                 o_push,
    output perm_out_t            o_out,

    // FP add, min and max
    output logic        o_fp_valid,
    output fp_red_req_t o_fp_req,
    input  logic        i_fp_valid,
    input  fp_red_rsp_t i_fp_rsp
);

  localparam int unsigned POS_W = EG_COUNT_W;
  localparam logic [63:0] CANONICAL_NAN_D = 64'h7FF8_0000_0000_0000;
  localparam logic [63:0] CANONICAL_NAN_S = 64'h0000_0000_7FC0_0000;

  // current EG and instruction
  logic                            busy_r;
  logic                            wait_r;
  logic                            final_r;
  logic         [        EG_W-1:0] data_r;
  logic         [MAX_ELEMS_EG-1:0] en_r;
  logic         [       POS_W-1:0] pos_r;
  logic                            last_r;
  logic         [       TAG_W-1:0] tag_r;
  logic         [    EG_IDX_W-1:0] base_r;
  logic         [             7:0] func_r;
  sew_e                            sew_r;
  logic         [             2:0] frm_r;

  // running result
  logic         [            63:0] acc_r;
  logic         [             4:0] flags_r;
  logic                            any_r;

  logic                            wide;
  logic                            fp64;
  logic         [MAX_ELEMS_EG-1:0] remaining;
  logic                            found;
  logic         [   EG_ELEM_W-1:0] next;
  logic                            issue;
  logic                            eg_end;
  logic                            unordered;
  logic                            nan;
  logic                            quiet;
  logic         [            63:0] result;
  logic         [             4:0] result_flags;
  fp_red_func_e                    fp_func;

  assign wide = (func_r == 8'(PERM_FWREDUSUM)) || (func_r == 8'(PERM_FWREDOSUM));
  assign fp64 = wide || (sew_r == SEW64);
  assign unordered = (func_r == 8'(PERM_FREDUSUM)) || (func_r == 8'(PERM_FWREDUSUM));

  always_comb begin
    case (func_r)
      8'(PERM_FREDMIN): fp_func = FP_RED_MIN;
      8'(PERM_FREDMAX): fp_func = FP_RED_MAX;
      default: fp_func = FP_RED_ADD;
    endcase
  end

  // next active element, both sums adding in element order, which the unordered sum allows
  always_comb begin
    remaining = en_r & ~MAX_ELEMS_EG'((64'd1 << pos_r) - 64'd1);
    found = |remaining;
    next = EG_ELEM_W'(lane_first(LANE_W'(remaining)));
  end

  assign issue  = busy_r && !wait_r && !final_r && found;
  assign eg_end = busy_r && !wait_r && !final_r && !found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r     <= 1'b0;
      wait_r     <= 1'b0;
      final_r    <= 1'b0;
      o_fp_valid <= 1'b0;
    end else begin
      o_fp_valid <= issue;
      if (i_valid) begin
        busy_r <= 1'b1;
      end else if (eg_end && !last_r) begin
        busy_r <= 1'b0;
      end else if (o_push) begin
        busy_r <= 1'b0;
      end
      if (issue) begin
        wait_r <= 1'b1;
      end else if (i_fp_valid) begin
        wait_r <= 1'b0;
      end
      if (eg_end && last_r) begin
        final_r <= 1'b1;
      end else if (o_push) begin
        final_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r <= i_opa;
      en_r   <= i_op.elem_en;
      pos_r  <= '0;
      last_r <= i_op.last;
      tag_r  <= i_op.tag;
      base_r <= i_op.dst.eg - EG_IDX_W'(i_op.idx);
      func_r <= i_op.func;
      sew_r  <= i_op.sew;
      frm_r  <= i_op.frm;
      if (i_op.first) begin
        flags_r <= '0;
        any_r   <= 1'b0;
        if ((i_op.sew == SEW64) || (i_op.func == 8'(PERM_FWREDUSUM)) ||
            (i_op.func == 8'(PERM_FWREDOSUM))) begin
          acc_r <= i_opb[63:0];
        end else begin
          acc_r <= 64'(i_opb[31:0]);
        end
      end
    end else begin
      if (issue) begin
        pos_r <= POS_W'(next) + POS_W'(1'b1);
      end
      if (wait_r && i_fp_valid) begin
        acc_r   <= fp64 ? i_fp_rsp.result : 64'(i_fp_rsp.result[31:0]);
        flags_r <= flags_r | i_fp_rsp.fflags;
        any_r   <= 1'b1;
      end
    end
  end

  // request to the adder
  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_fp_req.func <= fp_func;
      o_fp_req.fp64 <= fp64;
      o_fp_req.widen <= wide;
      o_fp_req.frm <= frm_r;
      o_fp_req.a <= acc_r;
      o_fp_req.b <= eg_elem(data_r, sew_r, next);
    end
  end

  // an unordered sum with no active element still returns a canonical NaN
  assign nan = fp64 ? ((acc_r[62:52] == '1) && (acc_r[51:0] != '0)) :
                      ((acc_r[30:23] == '1) && (acc_r[22:0] != '0));
  assign quiet = fp64 ? acc_r[51] : acc_r[22];

  always_comb begin
    result = acc_r;
    result_flags = flags_r;
    if (unordered && !any_r && nan) begin
      result = fp64 ? CANONICAL_NAN_D : CANONICAL_NAN_S;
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
    o_out.sew = fp64 ? SEW64 : SEW32;
    o_out.elem_en = MAX_ELEMS_EG'(1'b1);
    o_out.data = EG_W'(result);
    o_out.fflags = result_flags;
  end

  assign o_push = final_r && !i_hold;
  assign o_busy = busy_r;

  // assertions
  a_one_eg_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fp_valid |-> wait_r);
  a_fp_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_op.sew == SEW32) || (i_op.sew == SEW64));

endmodule
