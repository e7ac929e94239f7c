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
    // decoded from the op ahead of the operand stage
    input  red_kind_t            i_kind,
    input  logic      [EG_W-1:0] i_opa,
    // only element 0 of vs1 starts the reduction
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [EG_W-1:0] i_opb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 o_push,
    output perm_out_t            o_out
);

  localparam red_kind_t SUM = '0;

  typedef struct packed {
    logic take_max;
    logic signed_key;
    logic fp;
  } order_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    red_kind_t           kind;
    sew_e                width;
    logic [EG_IDX_W-1:0] base;
    logic [63:0]         start_value;
    logic [63:0]         start;
  } ctrl_t;

  // operand stage
  red_kind_t                         kind;
  logic                              wide;
  logic                              signed_wide;
  sew_e                              width;
  logic      [      7:0]             neutral_byte;
  logic      [     15:0]             neutral_half;
  logic      [     31:0]             neutral_word;
  logic      [     63:0]             neutral_double;
  logic      [LANES-1:0][ 7:0][ 7:0] bytes;
  logic      [LANES-1:0][ 7:0][15:0] bytes_wide;
  logic      [LANES-1:0][ 3:0][15:0] halves;
  logic      [LANES-1:0][ 3:0][31:0] halves_wide;
  logic      [LANES-1:0][ 1:0][31:0] words;
  logic      [LANES-1:0][ 1:0][63:0] words_wide;
  logic      [LANES-1:0][ 7:0]       bytes_result;
  logic      [LANES-1:0][15:0]       bytes_wide_result;
  logic      [LANES-1:0][15:0]       halves_result;
  logic      [LANES-1:0][31:0]       halves_wide_result;
  logic      [LANES-1:0][31:0]       words_result;
  logic      [LANES-1:0][63:0]       words_wide_result;
  logic      [LANES-1:0][63:0]       partial;
  logic      [     63:0]             start;
  logic      [     63:0]             start_key;
  order_t                            order;
  logic                              signaling;

  // accumulate stage
  logic                              s1_valid_r;
  logic                              s1_first_r;
  logic                              s1_last_r;
  ctrl_t                             s1_ctrl_r;
  logic      [LANES-1:0][63:0]       s1_partial_r;
  logic                              s1_any_r;
  logic                              s1_invalid_r;
  logic      [LANES-1:0][63:0]       acc_in;
  logic      [LANES-1:0][63:0]       acc_lane;
  logic      [LANES-1:0][63:0]       acc_nxt;
  logic      [LANES-1:0][63:0]       acc_r;
  logic                              any_nxt;
  logic                              invalid_nxt;
  logic                              any_r;
  logic                              invalid_r;

  // fold stage
  logic                              fold_valid_r;
  logic      [      7:0]             fold_byte;
  logic      [     15:0]             fold_half;
  logic      [     31:0]             fold_word;
  logic      [     63:0]             fold_double;
  logic      [     63:0]             result;
  order_t                            fold_order;
  logic      [     63:0]             folded;
  logic      [      4:0]             result_flags;

  // neutral element for masked-off elements; FP minimum and maximum take the canonical NaN,
  // which they drop
  function automatic logic [63:0] identity(red_kind_t op, sew_e sew);
    logic [63:0] ones;
    logic [63:0] top;
    logic [63:0] value;
    ones = (sew == SEW64) ? '1 : ((64'd1 << (8 << sew)) - 64'd1);
    top  = 64'd1 << ((8 << sew) - 1);
    if (op.fp) begin
      value = (sew == SEW64) ? 64'h7FF8_0000_0000_0000 : 64'h7FC0_0000;
    end else if (op.and_op) begin
      value = ones;
    end else if (op.or_op || op.xor_op || !op.minmax) begin
      value = '0;
    end else if (op.signed_key) begin
      value = op.take_max ? top : (ones ^ top);
    end else begin
      value = op.take_max ? '0 : ones;
    end
    return value;
  endfunction

  function automatic logic fp_signaling(logic [62:0] x, sew_e sew);
    logic double_nan;
    logic single_nan;
    double_nan = (x[62:52] == '1) && !x[51] && (x[50:0] != '0);
    single_nan = (x[30:23] == '1) && !x[22] && (x[21:0] != '0);
    return (sew == SEW64) ? double_nan : single_nan;
  endfunction

  function automatic logic fp_nan(logic [62:0] x, sew_e sew);
    logic double_nan;
    logic single_nan;
    double_nan = (x[62:52] == '1) && (x[51:0] != '0);
    single_nan = (x[30:23] == '1) && (x[22:0] != '0);
    return (sew == SEW64) ? double_nan : single_nan;
  endfunction

  function automatic logic [63:0] width_ones(sew_e sew);
    return (sew == SEW64) ? '1 : ((64'd1 << (8 << sew)) - 64'd1);
  endfunction

  // Order key of a minimum or maximum, as aly_perm_combine forms it: the wanted end lowest,
  // a NaN all ones. Minima and maxima run on keys past the operand stage, so that the loop
  // through the accumulator is a plain unsigned compare.
  function automatic logic [63:0] order_key(logic [63:0] x, order_t op, sew_e sew);
    logic [63:0] ones;
    logic [63:0] top;
    logic [63:0] key;
    ones = width_ones(sew);
    top  = 64'd1 << ((8 << sew) - 1);
    key  = x & ones;
    if (op.fp) begin
      key = ((x & top) != '0) ? (~x & ones) : (key | top);
    end else if (op.signed_key) begin
      key = key ^ top;
    end
    if (op.take_max) begin
      key = ~key & ones;
    end
    if (op.fp && fp_nan(x[62:0], sew)) begin
      key = ones;
    end
    return key;
  endfunction

  // the value of a key; a NaN key gives the canonical NaN
  function automatic logic [63:0] key_value(logic [63:0] key, order_t op, sew_e sew);
    logic [63:0] ones;
    logic [63:0] top;
    logic [63:0] value;
    ones  = width_ones(sew);
    top   = 64'd1 << ((8 << sew) - 1);
    value = op.take_max ? (~key & ones) : (key & ones);
    if (op.fp) begin
      value = ((value & top) != '0) ? (value & ~top) : (~value & ones);
    end else if (op.signed_key) begin
      value = value ^ top;
    end
    if (op.fp && ((key & ones) == ones)) begin
      value = (sew == SEW64) ? 64'h7FF8_0000_0000_0000 : 64'h7FC0_0000;
    end
    return value;
  endfunction

  // operand stage: the active elements of each lane of the EG reduced to one element of the
  // result width, widening sums extending every element to twice its width first
  assign kind = i_kind;
  assign wide = (i_op.func == 8'(PERM_WREDSUMU)) || (i_op.func == 8'(PERM_WREDSUM));
  assign signed_wide = i_op.func == 8'(PERM_WREDSUM);
  assign width = wide ? sew_e'(2'(i_op.sew) + 2'd1) : i_op.sew;
  assign order = '{take_max: kind.take_max, signed_key: kind.signed_key, fp: kind.fp};

  // one neutral element per width, so that none waits for the SEW decode
  assign neutral_byte = 8'(identity(kind, SEW8));
  assign neutral_half = 16'(identity(kind, SEW16));
  assign neutral_word = 32'(identity(kind, SEW32));
  assign neutral_double = identity(kind, SEW64);

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        bytes[l][k] = i_op.elem_en[l*8+k] ? i_opa[l*LANE_W+k*8+:8] : neutral_byte;
        bytes_wide[l][k] = i_op.elem_en[l*8+k] ?
            {{8{signed_wide && i_opa[l*LANE_W+k*8+7]}}, i_opa[l*LANE_W+k*8+:8]} : '0;
      end
      for (int unsigned k = 0; k < 4; k++) begin
        halves[l][k] = i_op.elem_en[l*4+k] ? i_opa[l*LANE_W+k*16+:16] : neutral_half;
        halves_wide[l][k] = i_op.elem_en[l*4+k] ?
            {{16{signed_wide && i_opa[l*LANE_W+k*16+15]}}, i_opa[l*LANE_W+k*16+:16]} : '0;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        words[l][k] = i_op.elem_en[l*2+k] ? i_opa[l*LANE_W+k*32+:32] : neutral_word;
        words_wide[l][k] = i_op.elem_en[l*2+k] ?
            {{32{signed_wide && i_opa[l*LANE_W+k*32+31]}}, i_opa[l*LANE_W+k*32+:32]} : '0;
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    aly_perm_combine #(
        .COUNT   (8),
        .BITS    (8),
        .KEYS_OUT(1'b1)
    ) u_bytes (
        .i_kind  (kind),
        .i_elems (bytes[l]),
        .o_result(bytes_result[l])
    );

    aly_perm_combine #(
        .COUNT(8),
        .BITS (16)
    ) u_bytes_wide (
        .i_kind  (SUM),
        .i_elems (bytes_wide[l]),
        .o_result(bytes_wide_result[l])
    );

    aly_perm_combine #(
        .COUNT   (4),
        .BITS    (16),
        .KEYS_OUT(1'b1)
    ) u_halves (
        .i_kind  (kind),
        .i_elems (halves[l]),
        .o_result(halves_result[l])
    );

    aly_perm_combine #(
        .COUNT(4),
        .BITS (32)
    ) u_halves_wide (
        .i_kind  (SUM),
        .i_elems (halves_wide[l]),
        .o_result(halves_wide_result[l])
    );

    aly_perm_combine #(
        .COUNT   (2),
        .BITS    (32),
        .KEYS_OUT(1'b1)
    ) u_words (
        .i_kind  (kind),
        .i_elems (words[l]),
        .o_result(words_result[l])
    );

    aly_perm_combine #(
        .COUNT(2),
        .BITS (64)
    ) u_words_wide (
        .i_kind  (SUM),
        .i_elems (words_wide[l]),
        .o_result(words_wide_result[l])
    );
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      case (i_op.sew)
        SEW8: partial[l] = wide ? 64'(bytes_wide_result[l]) : 64'(bytes_result[l]);
        SEW16: partial[l] = wide ? 64'(halves_wide_result[l]) : 64'(halves_result[l]);
        SEW32: partial[l] = wide ? words_wide_result[l] : 64'(words_result[l]);
        default: begin
          if (!i_op.elem_en[l]) begin
            partial[l] = kind.minmax ? '1 : neutral_double;
          end else begin
            partial[l] = kind.minmax ? order_key(i_opa[l*LANE_W+:LANE_W], order, SEW64) :
                i_opa[l*LANE_W+:LANE_W];
          end
        end
      endcase
    end
  end

  // FP minimum and maximum: any signaling NaN among the active elements
  always_comb begin
    signaling = 1'b0;
    for (int unsigned k = 0; k < MAX_ELEMS_EG / 4; k++) begin
      if (i_op.elem_en[k] && ((i_op.sew == SEW32) || (k < MAX_ELEMS_EG / 8)) && fp_signaling(
              63'(eg_elem(i_opa, i_op.sew, EG_ELEM_W'(k))), i_op.sew
          )) begin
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
      default: start = i_opb[63:0];
    endcase
    start_key = kind.minmax ? order_key(start, order, width) : start;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r   <= 1'b0;
      fold_valid_r <= 1'b0;
    end else begin
      s1_valid_r   <= i_valid;
      fold_valid_r <= s1_valid_r && s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_first_r <= i_op.first;
      s1_last_r <= i_op.last;
      s1_partial_r <= partial;
      s1_ctrl_r.tag <= i_op.tag;
      s1_ctrl_r.kind <= kind;
      s1_ctrl_r.width <= width;
      s1_ctrl_r.base <= i_op.dst.eg - EG_IDX_W'(i_op.idx);
      s1_any_r <= kind.fp && (i_op.elem_en != '0);
      s1_invalid_r <= kind.fp && signaling;
      if (i_op.first) begin
        s1_ctrl_r.start_value <= start;
        s1_ctrl_r.start <= start_key;
      end
    end
  end

  // Accumulate stage: lane by lane across the EGs of the group. The first op combines lane 0
  // with the start value and takes the other lanes as they are, so that no neutral element
  // has to be formed ahead of the compare. Every width accumulates at 64 bits: keys are
  // zero-extended, so their unsigned order is the order at their width, and a sum keeps its
  // low bits right, which is all the fold reads.
  always_comb begin
    acc_in = acc_r;
    if (s1_first_r) begin
      acc_in[0] = s1_ctrl_r.start;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_acc
    aly_perm_combine #(
        .COUNT  (2),
        .BITS   (64),
        .KEYS_IN(1'b1)
    ) u_lane (
        .i_kind  (s1_ctrl_r.kind),
        .i_elems ({s1_partial_r[l], acc_in[l]}),
        .o_result(acc_lane[l])
    );
  end

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      acc_nxt[l] = acc_lane[l];
      if (s1_first_r && (l != 0)) begin
        acc_nxt[l] = s1_partial_r[l];
      end
    end
    any_nxt = s1_any_r || (!s1_first_r && any_r);
    invalid_nxt = s1_invalid_r || (!s1_first_r && invalid_r);
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      acc_r <= acc_nxt;
      any_r <= any_nxt;
      invalid_r <= invalid_nxt;
    end
  end

  // Fold stage: the four lanes to one element, in the cycle after the last op's accumulation.
  // The accumulator and the control are read in place, because issue skips the cycle after a
  // reduction's last op, so the next op reaches the accumulate stage a cycle later.
  aly_perm_combine #(
      .COUNT  (LANES),
      .BITS   (8),
      .KEYS_IN(1'b1)
  ) u_fold_byte (
      .i_kind  (s1_ctrl_r.kind),
      .i_elems ({acc_r[3][7:0], acc_r[2][7:0], acc_r[1][7:0], acc_r[0][7:0]}),
      .o_result(fold_byte)
  );

  aly_perm_combine #(
      .COUNT  (LANES),
      .BITS   (16),
      .KEYS_IN(1'b1)
  ) u_fold_half (
      .i_kind  (s1_ctrl_r.kind),
      .i_elems ({acc_r[3][15:0], acc_r[2][15:0], acc_r[1][15:0], acc_r[0][15:0]}),
      .o_result(fold_half)
  );

  aly_perm_combine #(
      .COUNT  (LANES),
      .BITS   (32),
      .KEYS_IN(1'b1)
  ) u_fold_word (
      .i_kind  (s1_ctrl_r.kind),
      .i_elems ({acc_r[3][31:0], acc_r[2][31:0], acc_r[1][31:0], acc_r[0][31:0]}),
      .o_result(fold_word)
  );

  aly_perm_combine #(
      .COUNT  (LANES),
      .BITS   (64),
      .KEYS_IN(1'b1)
  ) u_fold_double (
      .i_kind  (s1_ctrl_r.kind),
      .i_elems (acc_r),
      .o_result(fold_double)
  );

  assign fold_order = '{
          take_max: s1_ctrl_r.kind.take_max,
          signed_key: s1_ctrl_r.kind.signed_key,
          fp: s1_ctrl_r.kind.fp
      };

  always_comb begin
    case (s1_ctrl_r.width)
      SEW8: folded = 64'(fold_byte);
      SEW16: folded = 64'(fold_half);
      SEW32: folded = 64'(fold_word);
      default: folded = fold_double;
    endcase
    result = s1_ctrl_r.kind.minmax ? key_value(folded, fold_order, s1_ctrl_r.width) : folded;
    result_flags = '0;
    if (s1_ctrl_r.kind.fp) begin
      // an FP minimum or maximum with no active element returns the start value as it is
      if (!any_r) begin
        result = s1_ctrl_r.start_value;
      end
      result_flags[FFLAG_NV] = any_r &&
          (invalid_r || fp_signaling(63'(s1_ctrl_r.start_value), s1_ctrl_r.width));
    end
  end

  always_comb begin
    o_out = '0;
    o_out.wr = 1'b1;
    o_out.done = 1'b1;
    o_out.tag = s1_ctrl_r.tag;
    o_out.dst = '{eg: s1_ctrl_r.base, mode: WM_FULL, half: 1'b0, midx: '0, eg_done: 1'b1};
    o_out.sew = s1_ctrl_r.width;
    o_out.elem_en = MAX_ELEMS_EG'(1'b1);
    o_out.data = EG_W'(result);
    o_out.fflags = result_flags;
  end

  assign o_push = fold_valid_r;

  // assertions
  a_fp_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && kind.fp |-> (i_op.sew == SEW32) || (i_op.sew == SEW64));
  a_no_wide_sew64 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && wide |-> i_op.sew != SEW64);
  a_fold_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    s1_valid_r && s1_last_r |=> !s1_valid_r);

endmodule
