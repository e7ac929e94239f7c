package aly_perm_pkg;

  import aly_pkg::*;

  // source buffer of the crossbar: a whole LMUL 8 group
  localparam int unsigned SRC_EGS = 16;
  localparam int unsigned SRC_EG_W = $clog2(SRC_EGS);
  localparam int unsigned SRC_BYTES = SRC_EGS * EG_BYTES;
  localparam int unsigned SRC_ADDR_W = $clog2(SRC_BYTES);
  localparam int unsigned XBAR_GROUPS = 4;
  localparam int unsigned GROUP_BYTES = SRC_BYTES / XBAR_GROUPS;
  localparam int unsigned GROUP_ADDR_W = $clog2(GROUP_BYTES);

  // element positions within a register group
  localparam int unsigned ELEM_W = $clog2(VLMAX_MAX);
  localparam int unsigned ELEM_IDX_W = ELEM_W + 1;
  localparam int unsigned EG_ELEM_W = $clog2(MAX_ELEMS_EG);
  localparam int unsigned EG_COUNT_W = EG_ELEM_W + 1;
  localparam int unsigned MASK_EGS = VLEN / EG_W;
  localparam int unsigned BIT_IDX_W = $clog2(EG_W) + 1;
  localparam int unsigned LANE_POS_BITS = $clog2(LANE_W);

  // output queue
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    CLASS_XBAR,
    CLASS_COMPRESS,
    CLASS_RED,
    CLASS_MASK,
    CLASS_FRED
  } perm_class_e;

  // a reduction's operation, decoded once at its operand stage; none set is an integer sum
  typedef struct packed {
    logic and_op;
    logic or_op;
    logic xor_op;
    logic minmax;
    logic take_max;
    logic signed_key;
    logic fp;
  } red_kind_t;

  // reduction operation of a permutation function
  function automatic red_kind_t red_kind(logic [7:0] func);
    red_kind_t decoded;
    decoded.and_op = func == 8'(PERM_REDAND);
    decoded.or_op = func == 8'(PERM_REDOR);
    decoded.xor_op = func == 8'(PERM_REDXOR);
    decoded.fp = (func == 8'(PERM_FREDMIN)) || (func == 8'(PERM_FREDMAX));
    decoded.signed_key = (func == 8'(PERM_REDMIN)) || (func == 8'(PERM_REDMAX));
    decoded.take_max = (func == 8'(PERM_REDMAXU)) || (func == 8'(PERM_REDMAX)) ||
        (func == 8'(PERM_FREDMAX));
    decoded.minmax = decoded.fp || decoded.signed_key || decoded.take_max ||
        (func == 8'(PERM_REDMINU));
    return decoded;
  endfunction

  // source EGs buffered ahead of the FP sum sequencer
  localparam int unsigned FSUM_EGS = 2;
  localparam int unsigned FSUM_CNT_W = $clog2(FSUM_EGS + 1);

  // request to response of the FPU's reduction adder, which the sum sequencer paces itself by
  localparam int unsigned LAT_FRED = 5;
  localparam int unsigned LAT_FRED_W = $clog2(LAT_FRED);

  // one add of an FP sum, done by the FPU's reduction adder. FP32 values sit in bits 31:0. With
  // chain set, a is the adder's own previous result, which it holds until the next add.
  typedef struct packed {
    logic        chain;
    logic        fp64;
    logic [2:0]  frm;
    logic [63:0] a;
    logic [63:0] b;
  } fp_red_req_t;

  typedef struct packed {
    logic [63:0] result;
    logic [4:0]  fflags;
  } fp_red_rsp_t;

  // one entry of the output queue: a VRF write, the end of an instruction, or both
  typedef struct packed {
    logic                    wr;
    logic                    done;
    logic [TAG_W-1:0]        tag;
    vrf_dst_t                dst;
    sew_e                    sew;
    logic [MAX_ELEMS_EG-1:0] elem_en;
    logic [EG_W-1:0]         data;
    logic                    scalar_valid;
    logic [63:0]             scalar;
    logic [4:0]              fflags;
  } perm_out_t;

  function automatic perm_class_e perm_class(logic [7:0] func);
    perm_class_e result;
    case (func)
      8'(PERM_SLIDEUP), 8'(PERM_SLIDEDOWN), 8'(PERM_SLIDE1UP), 8'(PERM_SLIDE1DOWN),
      8'(PERM_FSLIDE1UP), 8'(PERM_FSLIDE1DOWN), 8'(PERM_RGATHER_VV), 8'(PERM_RGATHER_VX),
      8'(PERM_RGATHEREI16):
      result = CLASS_XBAR;
      8'(PERM_COMPRESS): result = CLASS_COMPRESS;
      8'(PERM_REDSUM), 8'(PERM_REDAND), 8'(PERM_REDOR), 8'(PERM_REDXOR), 8'(PERM_REDMINU),
      8'(PERM_REDMIN), 8'(PERM_REDMAXU), 8'(PERM_REDMAX), 8'(PERM_WREDSUMU), 8'(PERM_WREDSUM):
      result = CLASS_RED;
      8'(PERM_FREDUSUM), 8'(PERM_FREDOSUM), 8'(PERM_FREDMIN), 8'(PERM_FREDMAX),
      8'(PERM_FWREDUSUM), 8'(PERM_FWREDOSUM):
      result = CLASS_FRED;
      default: result = CLASS_MASK;
    endcase
    return result;
  endfunction

  // EGs of an LMUL group, one for fractional groups
  function automatic logic [SRC_EG_W:0] lmul_egs(logic [2:0] lmul);
    return lmul[2] ? (SRC_EG_W + 1)'(1'b1) : (SRC_EG_W + 1)'(2'd2) << lmul[1:0];
  endfunction

  // log2 of VLMAX
  function automatic logic [3:0] vlmax_log2(sew_e sew, logic [2:0] lmul);
    return 4'd6 - 4'(sew) + {lmul[2], lmul};
  endfunction

  // one element of an EG at a given SEW, zero-extended
  function automatic logic [63:0] eg_elem(logic [EG_W-1:0] data, sew_e sew,
                                          logic [EG_ELEM_W-1:0] k);
    logic [63:0] result;
    case (sew)
      SEW8: result = 64'(data[{k, 3'd0}+:8]);
      SEW16: result = 64'(data[{k[EG_ELEM_W-2:0], 4'd0}+:16]);
      SEW32: result = 64'(data[{k[EG_ELEM_W-3:0], 5'd0}+:32]);
      default: result = data[{k[EG_ELEM_W-4:0], 6'd0}+:64];
    endcase
    return result;
  endfunction

  // the scans below are log-depth trees, because a loop carrying a running value would
  // synthesize to a chain far longer than one cycle

  // sum with its carry out by a parallel prefix network, because synthesis builds a plain add
  // as a ripple chain, far longer than a cycle at 64 bits
  function automatic logic [64:0] prefix_add(logic [63:0] x, logic [63:0] y, logic carry_in);
    logic [63:0] g;
    logic [63:0] p;
    logic [63:0] g_prev;
    logic [63:0] p_prev;
    g = x & y;
    p = x ^ y;
    g[0] = g[0] || (p[0] && carry_in);
    for (int unsigned d = 1; d < 64; d = d * 2) begin
      g_prev = g;
      p_prev = p;
      for (int unsigned i = d; i < 64; i++) begin
        g[i] = g_prev[i] || (p_prev[i] && g_prev[i-d]);
        p[i] = p_prev[i] && p_prev[i-d];
      end
    end
    return {g[63], (x ^ y) ^ {g[62:0], carry_in}};
  endfunction

  // inclusive prefix OR of an EG of mask bits
  function automatic logic [EG_W-1:0] or_through(logic [EG_W-1:0] x);
    logic [EG_W-1:0] r;
    r = x;
    for (int unsigned d = 1; d < EG_W; d = d * 2) begin
      r = r | (r << d);
    end
    return r;
  endfunction

  // inclusive prefix counts of one bit per element
  function automatic logic [MAX_ELEMS_EG-1:0][EG_COUNT_W-1:0] count_through(
      logic [MAX_ELEMS_EG-1:0] x);
    logic [MAX_ELEMS_EG-1:0][EG_COUNT_W-1:0] r;
    logic [MAX_ELEMS_EG-1:0][EG_COUNT_W-1:0] prev;
    for (int unsigned k = 0; k < MAX_ELEMS_EG; k++) begin
      r[k] = EG_COUNT_W'(x[k]);
    end
    for (int unsigned d = 1; d < MAX_ELEMS_EG; d = d * 2) begin
      prev = r;
      for (int unsigned k = d; k < MAX_ELEMS_EG; k++) begin
        r[k] = prev[k] + prev[k-d];
      end
    end
    return r;
  endfunction

  // population count of one 64-bit lane
  function automatic logic [$clog2(LANE_W):0] lane_popcount(logic [LANE_W-1:0] x);
    logic [LANE_W-1:0][$clog2(LANE_W):0] r;
    for (int unsigned k = 0; k < LANE_W; k++) begin
      r[k] = ($clog2(LANE_W) + 1)'(x[k]);
    end
    for (int unsigned n = LANE_W / 2; n >= 1; n = n / 2) begin
      for (int unsigned k = 0; k < n; k++) begin
        r[k] = r[2*k] + r[2*k+1];
      end
    end
    return r[0];
  endfunction

  // position of the lowest set bit of a lane, zero when none is set
  function automatic logic [$clog2(LANE_W)-1:0] lane_first(logic [LANE_W-1:0] x);
    logic [        LANE_W-1:0] below;
    logic [        LANE_W-1:0] lowest;
    logic [$clog2(LANE_W)-1:0] pos;
    below = x;
    for (int unsigned d = 1; d < LANE_W; d = d * 2) begin
      below = below | (below << d);
    end
    lowest = x & ~(below << 1);
    for (int unsigned j = 0; j < LANE_POS_BITS; j++) begin
      logic [LANE_W-1:0] weight;
      for (int unsigned k = 0; k < LANE_W; k++) begin
        weight[k] = ((k >> j) % 2) == 32'd1;
      end
      pos[j] = |(lowest & weight);
    end
    return pos;
  endfunction

  // FP32 to FP64, exact. A signaling NaN stays signaling, so the adder still raises NV for it.
  function automatic logic [63:0] fp32_to_fp64(logic [31:0] x);
    logic [LANE_W-1:0]         reversed;
    logic [LANE_POS_BITS-1:0] zeros;
    logic [22:0]               fraction;
    logic [63:0]               result;
    for (int unsigned k = 0; k < LANE_W; k++) begin
      reversed[k] = (k < 23) ? x[22-k] : 1'b0;
    end
    zeros = lane_first(reversed);
    fraction = x[22:0] << (zeros + LANE_POS_BITS'(1));
    if (x[30:23] == '1) begin
      result = {x[31], 11'h7FF, x[22:0], 29'd0};
    end else if (x[30:0] == '0) begin
      result = {x[31], 63'd0};
    end else if (x[30:23] == '0) begin
      result = {x[31], 11'd896 - 11'(zeros), fraction, 29'd0};
    end else begin
      result = {x[31], 11'(x[30:23]) + 11'd896, x[22:0], 29'd0};
    end
    return result;
  endfunction

endpackage
