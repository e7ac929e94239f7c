module aly_perm_red
  import aly_pkg::*;
  import aly_perm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic                 i_valid,
    // each engine reads only the op fields of its own instructions
    /* verilator lint_off UNUSEDSIGNAL */
    input  eg_op_t               i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [EG_W-1:0] i_opa,
    // only element 0 of vs1 starts the reduction
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [EG_W-1:0] i_opb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 o_push,
    output perm_out_t            o_out,
    output logic                 o_busy
);

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [7:0]          func;
    sew_e                width;
    logic [EG_IDX_W-1:0] base;
    logic [63:0]         start;
    logic                fp;
    logic                any;
    logic                invalid;
  } ctrl_t;

  // operand stage
  logic               wide;
  sew_e               width;
  logic  [  EG_W-1:0] operand;
  logic  [      63:0] start;
  logic               fp_op;
  logic               signaling;

  // accumulate stage
  logic               s1_valid_r;
  logic               s1_first_r;
  logic               s1_last_r;
  ctrl_t              s1_ctrl_r;
  logic  [  EG_W-1:0] s1_operand_r;
  logic  [  EG_W-1:0] acc_r;
  logic  [  EG_W-1:0] acc_nxt;
  logic               s1_any_r;
  logic               s1_invalid_r;
  logic               any_r;
  logic               invalid_r;
  logic               any_nxt;
  logic               invalid_nxt;

  // folding stages
  logic  [       3:0] fold_valid_r;
  ctrl_t [       3:0] fold_ctrl_r;
  logic  [  EG_W-1:0] fold0_r;
  logic  [EG_W/2-1:0] fold_half;
  logic  [LANE_W-1:0] fold1_r;
  logic  [LANE_W-1:0] fold2_r;
  logic  [LANE_W-1:0] fold3_r;
  logic  [LANE_W-1:0] lane_fold;
  logic  [LANE_W-1:0] result;
  logic  [       4:0] result_flags;

  function automatic logic fp_signaling(logic [62:0] x, sew_e sew);
    if (sew == SEW64) begin
      return (x[62:52] == '1) && !x[51] && (x[50:0] != '0);
    end
    return (x[30:23] == '1) && !x[22] && (x[21:0] != '0);
  endfunction

  // One compare serves every minimum and maximum: signed integers flip their sign bit, and FP
  // values map to a key whose unsigned order is the FP order with -0.0 below +0.0. FP minimum
  // and maximum drop a NaN operand and give the canonical NaN when both are NaN.
  function automatic logic [63:0] elem_op(logic [63:0] a, logic [63:0] b, logic [7:0] func,
                                          int unsigned bits);
    logic [63:0] keep;
    logic [63:0] top;
    logic [63:0] infinity;
    logic [63:0] ua;
    logic [63:0] ub;
    logic [63:0] key_a;
    logic [63:0] key_b;
    logic [64:0] difference;
    logic        fp;
    logic        less;
    logic        nan_a;
    logic        nan_b;
    keep = (bits == 64) ? '1 : ((64'd1 << bits) - 64'd1);
    top = 64'd1 << (bits - 1);
    infinity = (bits == 64) ? 64'h7FF0_0000_0000_0000 : 64'h7F80_0000;
    ua = a & keep;
    ub = b & keep;
    fp = (func == 8'(PERM_FREDMIN)) || (func == 8'(PERM_FREDMAX));
    key_a = ua;
    key_b = ub;
    if (fp) begin
      key_a = ((ua & top) != '0) ? (~ua & keep) : (ua | top);
      key_b = ((ub & top) != '0) ? (~ub & keep) : (ub | top);
    end else if ((func == 8'(PERM_REDMIN)) || (func == 8'(PERM_REDMAX))) begin
      key_a = ua ^ top;
      key_b = ub ^ top;
    end
    difference = prefix_add(key_a, ~key_b & keep, 1'b1);
    less = !difference[bits];
    nan_a = (ua & ~top) > infinity;
    nan_b = (ub & ~top) > infinity;
    case (func)
      8'(PERM_REDAND): return ua & ub;
      8'(PERM_REDOR): return ua | ub;
      8'(PERM_REDXOR): return ua ^ ub;
      8'(PERM_REDMINU), 8'(PERM_REDMIN): return less ? ua : ub;
      8'(PERM_REDMAXU), 8'(PERM_REDMAX): return less ? ub : ua;
      8'(PERM_FREDMIN), 8'(PERM_FREDMAX): begin
        if (bits < 32) begin
          return ua;
        end else if (nan_a && nan_b) begin
          return (bits == 64) ? 64'h7FF8_0000_0000_0000 : 64'h7FC0_0000;
        end else if (nan_a) begin
          return ub;
        end else if (nan_b) begin
          return ua;
        end
        return (less != (func == 8'(PERM_FREDMAX))) ? ua : ub;
      end
      default: return 64'(prefix_add(ua, ub, 1'b0)) & keep;
    endcase
  endfunction

  // one 64-bit lane of elements at the given width
  function automatic logic [63:0] lane_op(logic [63:0] a, logic [63:0] b, logic [7:0] func,
                                          sew_e sew);
    logic [63:0] lanes;
    lanes = '0;
    case (sew)
      SEW8: begin
        for (int unsigned k = 0; k < 8; k++) begin
          lanes[k*8+:8] = 8'(elem_op(64'(a[k*8+:8]), 64'(b[k*8+:8]), func, 8));
        end
      end
      SEW16: begin
        for (int unsigned k = 0; k < 4; k++) begin
          lanes[k*16+:16] = 16'(elem_op(64'(a[k*16+:16]), 64'(b[k*16+:16]), func, 16));
        end
      end
      SEW32: begin
        for (int unsigned k = 0; k < 2; k++) begin
          lanes[k*32+:32] = 32'(elem_op(64'(a[k*32+:32]), 64'(b[k*32+:32]), func, 32));
        end
      end
      SEW64:   lanes = elem_op(a, b, func, 64);
      default: lanes = '0;
    endcase
    return lanes;
  endfunction

  // neutral element for masked-off inputs. FP minimum and maximum take the canonical NaN, which
  // they drop, so an empty lane passes the other input.
  function automatic logic [63:0] identity(logic [7:0] func, sew_e sew);
    logic [63:0] ones;
    logic [63:0] top;
    ones = (sew == SEW64) ? '1 : ((64'd1 << (8 << sew)) - 64'd1);
    top  = 64'd1 << ((8 << sew) - 1);
    case (func)
      8'(PERM_REDAND), 8'(PERM_REDMINU): return ones;
      8'(PERM_REDMIN): return ones ^ top;
      8'(PERM_REDMAX): return top;
      8'(PERM_FREDMIN), 8'(PERM_FREDMAX):
      return (sew == SEW64) ? 64'h7FF8_0000_0000_0000 : 64'h7FC0_0000;
      default: return '0;
    endcase
  endfunction

  // masked operand, with element pairs added first for widening sums
  assign wide  = (i_op.func == 8'(PERM_WREDSUMU)) || (i_op.func == 8'(PERM_WREDSUM));
  assign width = wide ? sew_e'(2'(i_op.sew) + 2'd1) : i_op.sew;

  always_comb begin
    logic [         63:0] neutral;
    logic [EG_ELEM_W-1:0] even;
    logic [EG_ELEM_W-1:0] odd;
    logic [         63:0] low;
    logic [         63:0] high;
    neutral = identity(i_op.func, i_op.sew);
    operand = '0;
    even = '0;
    odd = '0;
    low = '0;
    high = '0;
    if (wide) begin
      for (int unsigned m = 0; m < MAX_ELEMS_EG / 2; m++) begin
        even = EG_ELEM_W'(2 * m);
        odd  = EG_ELEM_W'(2 * m + 1);
        low  = i_op.elem_en[even] ? eg_elem(i_opa, i_op.sew, even) : '0;
        high = i_op.elem_en[odd] ? eg_elem(i_opa, i_op.sew, odd) : '0;
        if (i_op.func == 8'(PERM_WREDSUM)) begin
          case (i_op.sew)
            SEW8: begin
              low  = {{56{low[7]}}, low[7:0]};
              high = {{56{high[7]}}, high[7:0]};
            end
            SEW16: begin
              low  = {{48{low[15]}}, low[15:0]};
              high = {{48{high[15]}}, high[15:0]};
            end
            SEW32, SEW64: begin
              low  = {{32{low[31]}}, low[31:0]};
              high = {{32{high[31]}}, high[31:0]};
            end
            default: ;
          endcase
        end
        case (i_op.sew)
          SEW8: begin
            if (m < 16) operand[m*16+:16] = 16'(low + high);
          end
          SEW16: begin
            if (m < 8) operand[m*32+:32] = 32'(low + high);
          end
          SEW32, SEW64: begin
            if (m < 4) operand[m*64+:64] = 64'(prefix_add(low, high, 1'b0));
          end
          default: ;
        endcase
      end
    end else begin
      for (int unsigned k = 0; k < MAX_ELEMS_EG; k++) begin
        case (i_op.sew)
          SEW8: operand[k*8+:8] = i_op.elem_en[k] ? i_opa[k*8+:8] : neutral[7:0];
          SEW16: begin
            if (k < 16) operand[k*16+:16] = i_op.elem_en[k] ? i_opa[k*16+:16] : neutral[15:0];
          end
          SEW32: begin
            if (k < 8) operand[k*32+:32] = i_op.elem_en[k] ? i_opa[k*32+:32] : neutral[31:0];
          end
          SEW64: begin
            if (k < 4) operand[k*64+:64] = i_op.elem_en[k] ? i_opa[k*64+:64] : neutral;
          end
          default: ;
        endcase
      end
    end
  end

  // FP minimum and maximum: any active element, and any signaling NaN among them
  assign fp_op = (i_op.func == 8'(PERM_FREDMIN)) || (i_op.func == 8'(PERM_FREDMAX));

  always_comb begin
    signaling = 1'b0;
    for (int unsigned k = 0; k < MAX_ELEMS_EG / 4; k++) begin
      if (i_op.elem_en[k] && ((i_op.sew == SEW32) || (k < MAX_ELEMS_EG / 8)) &&
          fp_signaling(63'(eg_elem(i_opa, i_op.sew, EG_ELEM_W'(k))), i_op.sew)) begin
        signaling = 1'b1;
      end
    end
  end

  // scalar start value, element 0 of vs1 at the result width
  always_comb begin
    case (width)
      SEW8: start = 64'(i_opb[7:0]);
      SEW16: start = 64'(i_opb[15:0]);
      SEW32: start = 64'(i_opb[31:0]);
      SEW64: start = i_opb[63:0];
      default: start = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r   <= 1'b0;
      fold_valid_r <= '0;
    end else begin
      s1_valid_r   <= i_valid;
      fold_valid_r <= {fold_valid_r[2:0], s1_valid_r && s1_last_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_first_r <= i_op.first;
      s1_last_r <= i_op.last;
      s1_operand_r <= operand;
      s1_ctrl_r.tag <= i_op.tag;
      s1_ctrl_r.func <= i_op.func;
      s1_ctrl_r.width <= width;
      s1_ctrl_r.base <= i_op.dst.eg - EG_IDX_W'(i_op.idx);
      s1_ctrl_r.fp <= fp_op;
      s1_ctrl_r.any <= 1'b0;
      s1_ctrl_r.invalid <= 1'b0;
      s1_any_r <= fp_op && (i_op.elem_en != '0);
      s1_invalid_r <= fp_op && signaling;
      if (i_op.first) begin
        s1_ctrl_r.start <= start;
      end
    end
  end

  // element-wise accumulation across the EGs of the group
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      acc_nxt[l*LANE_W+:LANE_W] = lane_op(acc_r[l*LANE_W+:LANE_W], s1_operand_r[l*LANE_W+:LANE_W],
                                          s1_ctrl_r.func, s1_ctrl_r.width);
    end
    any_nxt = any_r || s1_any_r;
    invalid_nxt = invalid_r || s1_invalid_r;
    if (s1_first_r) begin
      acc_nxt = s1_operand_r;
      any_nxt = s1_any_r;
      invalid_nxt = s1_invalid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      acc_r <= acc_nxt;
      any_r <= any_nxt;
      invalid_r <= invalid_nxt;
    end
  end

  // fold the accumulator down to one element, then add the start value
  // two element steps a stage: lanes to one lane, one lane to 16 bits, the last SEW 8 step, and
  // the start value
  always_comb begin
    for (int unsigned l = 0; l < LANES / 2; l++) begin
      fold_half[l*LANE_W+:LANE_W] = lane_op(
          fold0_r[l*LANE_W+:LANE_W],
          fold0_r[(l+LANES/2)*LANE_W+:LANE_W],
          fold_ctrl_r[0].func,
          fold_ctrl_r[0].width
      );
    end
  end

  always_comb begin
    sew_e       sew;
    logic [7:0] func;
    sew = fold_ctrl_r[1].width;
    func = fold_ctrl_r[1].func;
    lane_fold = fold1_r;
    if (sew != SEW64) begin
      lane_fold = lane_op(64'(lane_fold[31:0]), 64'(lane_fold[63:32]), func, sew);
    end
    if ((sew == SEW8) || (sew == SEW16)) begin
      lane_fold = lane_op(64'(lane_fold[15:0]), 64'(lane_fold[31:16]), func, sew);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_last_r) begin
      fold0_r <= acc_nxt;
      fold_ctrl_r[0] <= s1_ctrl_r;
      fold_ctrl_r[0].any <= any_nxt;
      fold_ctrl_r[0].invalid <= invalid_nxt;
    end
    if (fold_valid_r[0]) begin
      fold1_r <= lane_op(
          fold_half[LANE_W-1:0], fold_half[EG_W/2-1:LANE_W], fold_ctrl_r[0].func, fold_ctrl_r[0].width
      );
      fold_ctrl_r[1] <= fold_ctrl_r[0];
    end
    if (fold_valid_r[1]) begin
      fold2_r <= lane_fold;
      fold_ctrl_r[2] <= fold_ctrl_r[1];
    end
    if (fold_valid_r[2]) begin
      fold3_r <= fold2_r;
      if (fold_ctrl_r[2].width == SEW8) begin
        fold3_r <= lane_op(64'(fold2_r[7:0]), 64'(fold2_r[15:8]), fold_ctrl_r[2].func, SEW8);
      end
      fold_ctrl_r[3] <= fold_ctrl_r[2];
    end
  end

  // an FP minimum or maximum with no active element returns the start value as it is
  always_comb begin
    result = lane_op(fold3_r, fold_ctrl_r[3].start, fold_ctrl_r[3].func, fold_ctrl_r[3].width);
    result_flags = '0;
    if (fold_ctrl_r[3].fp) begin
      if (!fold_ctrl_r[3].any) begin
        result = fold_ctrl_r[3].start;
      end
      result_flags[FFLAG_NV] = fold_ctrl_r[3].any && (fold_ctrl_r[3].invalid ||
          fp_signaling(63'(fold_ctrl_r[3].start), fold_ctrl_r[3].width));
    end
  end

  always_comb begin
    o_out = '0;
    o_out.wr = 1'b1;
    o_out.done = 1'b1;
    o_out.tag = fold_ctrl_r[3].tag;
    o_out.dst = '{eg: fold_ctrl_r[3].base, mode: WM_FULL, half: 1'b0, midx: '0, eg_done: 1'b1};
    o_out.sew = fold_ctrl_r[3].width;
    o_out.elem_en = MAX_ELEMS_EG'(1'b1);
    o_out.data = EG_W'(result);
    o_out.fflags = result_flags;
  end

  assign o_push = fold_valid_r[3];
  assign o_busy = |fold_valid_r;

  // assertions
  a_fp_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && fp_op |-> (i_op.sew == SEW32) || (i_op.sew == SEW64));
  a_one_fold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_last_r |-> fold_valid_r[2:0] == '0);

endmodule
