module aly_perm_combine
  import aly_perm_pkg::*;
#(
    parameter int unsigned COUNT    = 2,
    parameter int unsigned BITS     = 64,
    // elements of a minimum or maximum arrive as order keys, and the result leaves as one
    parameter bit          KEYS_IN  = 1'b0,
    parameter bit          KEYS_OUT = 1'b0
) (
    input  red_kind_t                       i_kind,
    input  logic      [COUNT-1:0][BITS-1:0] i_elems,
    output logic      [ BITS-1:0]           o_result
);

  localparam logic [BITS-1:0] TOP = {1'b1, {(BITS - 1) {1'b0}}};
  localparam logic [63:0] NAN_PATTERN = (BITS == 64) ? 64'h7FF8_0000_0000_0000 : 64'h7FC0_0000;
  localparam logic [BITS-1:0] CANONICAL_NAN = NAN_PATTERN[BITS-1:0];

  logic [COUNT-1:0][ BITS-1:0] key;
  logic [COUNT-1:0]            nan;
  logic [COUNT-1:0][COUNT-1:0] wins;
  logic [ BITS-1:0]            picked;
  logic [ BITS-1:0]            bitwise;
  logic [ BITS-1:0]            sum;

  function automatic logic fp_nan(logic [62:0] x);
    logic double_nan;
    logic single_nan;
    double_nan = (x[62:52] == '1) && (x[51:0] != '0);
    single_nan = (x[30:23] == '1) && (x[22:0] != '0);
    return ((BITS == 64) && double_nan) || ((BITS == 32) && single_nan);
  endfunction

  // sum and carry out by a parallel prefix network at the element width, because synthesis
  // builds a plain add as a ripple chain
  function automatic logic [BITS:0] prefix_sum(logic [BITS-1:0] x, logic [BITS-1:0] y,
                                               logic carry_in);
    logic [BITS-1:0] g;
    logic [BITS-1:0] p;
    logic [BITS-1:0] g_prev;
    logic [BITS-1:0] p_prev;
    g = x & y;
    p = x ^ y;
    g[0] = g[0] || (p[0] && carry_in);
    for (int unsigned d = 1; d < BITS; d = d * 2) begin
      g_prev = g;
      p_prev = p;
      for (int unsigned i = d; i < BITS; i++) begin
        g[i] = g_prev[i] || (p_prev[i] && g_prev[i-d]);
        p[i] = p_prev[i] && p_prev[i-d];
      end
    end
    return {g[BITS-1], (x ^ y) ^ {g[BITS-2:0], carry_in}};
  endfunction

  function automatic logic [1:0][BITS-1:0] carry_save(logic [BITS-1:0] a, logic [BITS-1:0] b,
                                                      logic [BITS-1:0] c);
    logic [1:0][BITS-1:0] result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Order keys: the unsigned order of the keys puts the wanted end (the minimum, or the
  // maximum) lowest. Signed integers flip their sign bit, FP values map so that -0.0 sits
  // below +0.0, and a NaN takes the highest key, which no number can have.
  always_comb begin
    for (int unsigned i = 0; i < COUNT; i++) begin
      key[i] = i_elems[i];
      if (KEYS_IN) begin
        nan[i] = 1'b0;
      end else if (i_kind.fp) begin
        key[i] = i_elems[i][BITS-1] ? ~i_elems[i] : (i_elems[i] | TOP);
      end else if (i_kind.signed_key) begin
        key[i] = i_elems[i] ^ TOP;
      end
      if (!KEYS_IN) begin
        if (i_kind.take_max) begin
          key[i] = ~key[i];
        end
        nan[i] = i_kind.fp && fp_nan(63'(i_elems[i]));
        if (nan[i]) begin
          key[i] = '1;
        end
      end
    end
  end

  // every pair compared at once, ties going to the lower index
  always_comb begin
    logic [BITS:0] difference;
    wins = '1;
    for (int unsigned i = 0; i < COUNT; i++) begin
      for (int unsigned j = i + 1; j < COUNT; j++) begin
        difference = prefix_sum(key[j], ~key[i], 1'b1);
        wins[i][j] = difference[BITS];
        wins[j][i] = !difference[BITS];
      end
    end
  end

  // The one element that wins against every other; all NaN gives the canonical NaN. A key
  // result of all NaN is all ones, which is what the NaN keys hold already.
  always_comb begin
    picked = '0;
    for (int unsigned i = 0; i < COUNT; i++) begin
      if (&wins[i]) begin
        picked = picked | (KEYS_OUT ? key[i] : i_elems[i]);
      end
    end
    if (!KEYS_OUT && i_kind.fp && (&nan)) begin
      picked = CANONICAL_NAN;
    end
  end

  always_comb begin
    bitwise = i_kind.and_op ? '1 : '0;
    for (int unsigned i = 0; i < COUNT; i++) begin
      if (i_kind.and_op) begin
        bitwise = bitwise & i_elems[i];
      end else if (i_kind.or_op) begin
        bitwise = bitwise | i_elems[i];
      end else begin
        bitwise = bitwise ^ i_elems[i];
      end
    end
  end

  // sum: carry-save steps down to two addends, then one carry-propagate add
  if (COUNT == 2) begin : g_sum_two
    assign sum = BITS'(prefix_sum(i_elems[0], i_elems[1], 1'b0));
  end else if (COUNT == 4) begin : g_sum_four
    logic [1:0][BITS-1:0] first;
    logic [1:0][BITS-1:0] last;
    assign first = carry_save(i_elems[0], i_elems[1], i_elems[2]);
    assign last  = carry_save(first[0], first[1], i_elems[3]);
    assign sum   = BITS'(prefix_sum(last[0], last[1], 1'b0));
  end else begin : g_sum_eight
    logic [1:0][BITS-1:0] low;
    logic [1:0][BITS-1:0] high;
    logic [1:0][BITS-1:0] middle;
    logic [1:0][BITS-1:0] rest;
    logic [1:0][BITS-1:0] third;
    logic [1:0][BITS-1:0] last;
    assign low    = carry_save(i_elems[0], i_elems[1], i_elems[2]);
    assign high   = carry_save(i_elems[3], i_elems[4], i_elems[5]);
    assign middle = carry_save(low[0], low[1], high[0]);
    assign rest   = carry_save(high[1], i_elems[6], i_elems[7]);
    assign third  = carry_save(middle[0], middle[1], rest[0]);
    assign last   = carry_save(third[0], third[1], rest[1]);
    assign sum    = BITS'(prefix_sum(last[0], last[1], 1'b0));
  end

  always_comb begin
    if (i_kind.and_op || i_kind.or_op || i_kind.xor_op) begin
      o_result = bitwise;
    end else if (i_kind.minmax) begin
      o_result = picked;
    end else begin
      o_result = sum;
    end
  end

endmodule
