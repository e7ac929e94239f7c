module aly_alu
  import aly_pkg::*;
(
    input  alu_op_e                      i_func,
    input  sew_e                         i_sew,
    input  vxrm_e                        i_vxrm,
    input  logic                         i_vm,
    input  logic    [               1:0] i_a_spread,
    input  logic                         i_b_narrow,
    input  logic    [        LANE_W-1:0] i_a,
    input  logic    [        LANE_W-1:0] i_b,
    input  logic    [MAX_ELEMS_LANE-1:0] i_elem_en,
    input  logic    [MAX_ELEMS_LANE-1:0] i_mask_bits,
    output logic    [        LANE_W-1:0] o_result,
    output logic                         o_vxsat
);

  localparam int unsigned ELEM_IDX_W = $clog2(MAX_ELEMS_LANE);
  localparam int unsigned NUM_SEWS = 4;
  localparam int unsigned AMOUNT_W = $clog2(LANE_W);

  function automatic logic [ELEM_IDX_W-1:0] elem_index(int unsigned bit_index, sew_e sew);
    return ELEM_IDX_W'(bit_index >> (32'd3 + 32'(sew)));
  endfunction

  typedef enum logic [3:0] {
    RES_SUM,
    RES_LOGIC,
    RES_LEFT,
    RES_RIGHT,
    RES_MASK,
    RES_MINMAX,
    RES_MERGE,
    RES_A,
    RES_B,
    RES_SAT,
    RES_ROUND,
    RES_NARROW
  } result_e;

  typedef enum logic [1:0] {
    CIN_ZERO,
    CIN_ONE,
    CIN_MASK,
    CIN_NOT_MASK
  } carry_e;

  typedef enum logic [1:0] {
    LOGIC_AND,
    LOGIC_OR,
    LOGIC_XOR
  } logic_e;

  typedef enum logic [2:0] {
    CMP_EQ,
    CMP_NE,
    CMP_LT,
    CMP_LE,
    CMP_GT,
    CMP_CARRY,
    CMP_BORROW
  } compare_e;

  // element helpers
  function automatic logic [LANE_W-1:0] expand(logic [MAX_ELEMS_LANE-1:0] elems, sew_e sew);
    logic [LANE_W-1:0] bits;
    for (int unsigned i = 0; i < LANE_W; i++) begin
      bits[i] = elems[elem_index(i, sew)];
    end
    return bits;
  endfunction

  function automatic logic [MAX_ELEMS_LANE-1:0] elem_or(logic [LANE_W-1:0] bits, sew_e sew);
    logic [MAX_ELEMS_LANE-1:0] byte_or;
    logic [MAX_ELEMS_LANE-1:0] elems;
    for (int unsigned b = 0; b < MAX_ELEMS_LANE; b++) begin
      byte_or[b] = |bits[b*8+:8];
    end
    elems = '0;
    for (int unsigned j = 0; j < MAX_ELEMS_LANE; j++) begin
      for (int unsigned b = 0; b < MAX_ELEMS_LANE; b++) begin
        if ((b >> sew) == j) begin
          elems[j] = elems[j] | byte_or[b];
        end
      end
    end
    return elems;
  endfunction

  function automatic logic [MAX_ELEMS_LANE-1:0] elem_bit(logic [LANE_W-1:0] bits, sew_e sew,
                                                         int unsigned from_top, int unsigned pos);
    logic [MAX_ELEMS_LANE-1:0] elems;
    elems = '0;
    for (int unsigned s = 0; s < NUM_SEWS; s++) begin
      if (sew == sew_e'(s)) begin
        for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
          elems[j] = bits[j*(8<<s)+((from_top!=0)?(8<<s)-1-pos : pos)];
        end
      end
    end
    return elems;
  endfunction

  function automatic logic [LANE_W-1:0] extend(logic [LANE_W-1:0] data, sew_e sew,
                                               logic [1:0] spread, logic signed_ext);
    logic [LANE_W-1:0] result;
    result = data;
    for (int unsigned s = 1; s < NUM_SEWS; s++) begin
      for (int unsigned k = 1; k <= s; k++) begin
        if ((sew == sew_e'(s)) && (spread == 2'(k))) begin
          for (int unsigned j = 0; j < (LANE_W >> (3 + s)); j++) begin
            for (int unsigned p = 0; p < (8 << s); p++) begin
              result[j*(8<<s)+p] = (p < ((8 << s) >> k)) ? data[j*((8<<s)>>k)+p] :
                  (signed_ext && data[j*((8<<s)>>k)+((8<<s)>>k)-1]);
            end
          end
        end
      end
    end
    return result;
  endfunction

  result_e                       result_sel;
  carry_e                        carry_sel;
  logic_e                        logic_sel;
  compare_e                      compare_sel;
  logic                          sign;
  logic                          swap;
  logic                          invert_y;
  logic                          flip;
  logic                          invert_logic_b;
  logic                          invert_logic_out;
  logic                          pick_b_on_lt;
  logic                          average;
  logic                          clip;
  logic                          saturating;

  logic     [MAX_ELEMS_LANE-1:0] elem_valid;
  logic     [        LANE_W-1:0] msb_mask;
  logic     [        LANE_W-1:0] a_ext;
  logic     [        LANE_W-1:0] b_ext;
  logic     [        LANE_W-1:0] adder_x;
  logic     [        LANE_W-1:0] adder_y;
  logic     [MAX_ELEMS_LANE-1:0] carry_in;
  logic     [        LANE_W-1:0] sum;
  logic     [MAX_ELEMS_LANE-1:0] carry_out;

  logic     [MAX_ELEMS_LANE-1:0] equal;
  logic     [MAX_ELEMS_LANE-1:0] less;
  logic     [MAX_ELEMS_LANE-1:0] mask_out;
  logic     [        LANE_W-1:0] minmax;
  logic     [        LANE_W-1:0] merged;
  logic     [        LANE_W-1:0] logic_out;

  logic     [MAX_ELEMS_LANE-1:0] x_sign;
  logic     [MAX_ELEMS_LANE-1:0] y_sign;
  logic     [MAX_ELEMS_LANE-1:0] sum_sign;
  logic     [MAX_ELEMS_LANE-1:0] add_sat;
  logic     [        LANE_W-1:0] add_sat_value;
  logic     [        LANE_W-1:0] saturated;

  logic     [      AMOUNT_W-1:0] amount           [MAX_ELEMS_LANE];
  logic     [        LANE_W-1:0] shift_left;
  logic     [        LANE_W-1:0] shift_right;
  logic     [MAX_ELEMS_LANE-1:0] shift_guard;
  logic     [MAX_ELEMS_LANE-1:0] shift_sticky;

  logic     [        LANE_W-1:0] average_base;
  logic     [        LANE_W-1:0] ones_run;
  logic     [        LANE_W-1:0] ones_run_inc;
  logic     [MAX_ELEMS_LANE-1:0] average_up;
  logic     [        LANE_W-1:0] average_rounded;
  logic     [MAX_ELEMS_LANE-1:0] shift_lsb;
  logic     [MAX_ELEMS_LANE-1:0] shift_up;
  logic     [        LANE_W-1:0] shift_rounded;
  logic     [        LANE_W-1:0] rounded;

  logic     [        LANE_W-1:0] upper_mask;
  logic     [        LANE_W-1:0] upper_rest_mask;
  logic     [MAX_ELEMS_LANE-1:0] lower_ones;
  logic     [MAX_ELEMS_LANE-1:0] upper_carry;
  logic     [MAX_ELEMS_LANE-1:0] upper_any_one;
  logic     [MAX_ELEMS_LANE-1:0] upper_any_zero;
  logic     [MAX_ELEMS_LANE-1:0] upper_rest_ones;
  logic     [MAX_ELEMS_LANE-1:0] clip_sat;
  logic     [MAX_ELEMS_LANE-1:0] clip_sign;
  logic     [        LANE_W-1:0] clip_value;
  logic     [        LANE_W-1:0] clipped;
  logic     [        LANE_W-1:0] narrow_src;
  logic     [        LANE_W-1:0] narrow_out;

  // decode
  always_comb begin
    result_sel = RES_SUM;
    carry_sel = CIN_ZERO;
    logic_sel = LOGIC_AND;
    compare_sel = CMP_EQ;
    sign = 1'b0;
    swap = 1'b0;
    invert_y = 1'b0;
    flip = 1'b0;
    invert_logic_b = 1'b0;
    invert_logic_out = 1'b0;
    pick_b_on_lt = 1'b0;
    average = 1'b0;
    clip = 1'b0;
    saturating = 1'b0;

    case (i_func)
      ALU_ADD, ALU_WADDU, ALU_WADDU_W: ;
      ALU_WADD, ALU_WADD_W: sign = 1'b1;
      ALU_SUB, ALU_WSUBU, ALU_WSUBU_W: begin
        invert_y  = 1'b1;
        carry_sel = CIN_ONE;
      end
      ALU_WSUB, ALU_WSUB_W: begin
        invert_y = 1'b1;
        carry_sel = CIN_ONE;
        sign = 1'b1;
      end
      ALU_RSUB: begin
        swap = 1'b1;
        invert_y = 1'b1;
        carry_sel = CIN_ONE;
      end
      ALU_ADC: carry_sel = CIN_MASK;
      ALU_SBC: begin
        invert_y  = 1'b1;
        carry_sel = CIN_NOT_MASK;
      end
      ALU_MADC: begin
        carry_sel   = i_vm ? CIN_ZERO : CIN_MASK;
        result_sel  = RES_MASK;
        compare_sel = CMP_CARRY;
      end
      ALU_MSBC: begin
        invert_y = 1'b1;
        carry_sel = i_vm ? CIN_ONE : CIN_NOT_MASK;
        result_sel = RES_MASK;
        compare_sel = CMP_BORROW;
      end

      ALU_AND, ALU_MAND: result_sel = RES_LOGIC;
      ALU_OR, ALU_MOR: begin
        result_sel = RES_LOGIC;
        logic_sel  = LOGIC_OR;
      end
      ALU_XOR, ALU_MXOR: begin
        result_sel = RES_LOGIC;
        logic_sel  = LOGIC_XOR;
      end
      ALU_MNAND: begin
        result_sel = RES_LOGIC;
        invert_logic_out = 1'b1;
      end
      ALU_MANDN: begin
        result_sel = RES_LOGIC;
        invert_logic_b = 1'b1;
      end
      ALU_MNOR: begin
        result_sel = RES_LOGIC;
        logic_sel = LOGIC_OR;
        invert_logic_out = 1'b1;
      end
      ALU_MORN: begin
        result_sel = RES_LOGIC;
        logic_sel = LOGIC_OR;
        invert_logic_b = 1'b1;
      end
      ALU_MXNOR: begin
        result_sel = RES_LOGIC;
        logic_sel = LOGIC_XOR;
        invert_logic_out = 1'b1;
      end

      ALU_SLL: result_sel = RES_LEFT;
      ALU_SRL: result_sel = RES_RIGHT;
      ALU_SRA: begin
        result_sel = RES_RIGHT;
        sign = 1'b1;
      end

      ALU_MINU, ALU_MIN, ALU_MAXU, ALU_MAX: begin
        result_sel = RES_MINMAX;
        invert_y = 1'b1;
        carry_sel = CIN_ONE;
        sign = (i_func == ALU_MIN) || (i_func == ALU_MAX);
        flip = sign;
        pick_b_on_lt = (i_func == ALU_MAXU) || (i_func == ALU_MAX);
      end

      ALU_MSEQ, ALU_MSNE: begin
        result_sel  = RES_MASK;
        compare_sel = (i_func == ALU_MSEQ) ? CMP_EQ : CMP_NE;
      end
      ALU_MSLTU, ALU_MSLT, ALU_MSLEU, ALU_MSLE, ALU_MSGTU, ALU_MSGT: begin
        result_sel = RES_MASK;
        invert_y = 1'b1;
        carry_sel = CIN_ONE;
        sign = (i_func == ALU_MSLT) || (i_func == ALU_MSLE) || (i_func == ALU_MSGT);
        flip = sign;
        if ((i_func == ALU_MSLTU) || (i_func == ALU_MSLT)) begin
          compare_sel = CMP_LT;
        end else if ((i_func == ALU_MSLEU) || (i_func == ALU_MSLE)) begin
          compare_sel = CMP_LE;
        end else begin
          compare_sel = CMP_GT;
        end
      end

      ALU_MERGE: result_sel = RES_MERGE;
      ALU_MV: result_sel = RES_B;
      ALU_MVR, ALU_ZEXT: result_sel = RES_A;
      ALU_SEXT: begin
        result_sel = RES_A;
        sign = 1'b1;
      end

      ALU_NSRL: result_sel = RES_NARROW;
      ALU_NSRA: begin
        result_sel = RES_NARROW;
        sign = 1'b1;
      end

      ALU_SADDU, ALU_SADD: begin
        result_sel = RES_SAT;
        saturating = 1'b1;
        sign = i_func == ALU_SADD;
      end
      ALU_SSUBU, ALU_SSUB: begin
        result_sel = RES_SAT;
        saturating = 1'b1;
        invert_y = 1'b1;
        carry_sel = CIN_ONE;
        sign = i_func == ALU_SSUB;
      end

      ALU_AADDU, ALU_AADD: begin
        result_sel = RES_ROUND;
        average = 1'b1;
        sign = i_func == ALU_AADD;
      end
      ALU_ASUBU, ALU_ASUB: begin
        result_sel = RES_ROUND;
        average = 1'b1;
        invert_y = 1'b1;
        carry_sel = CIN_ONE;
        sign = i_func == ALU_ASUB;
      end

      ALU_SSRL: result_sel = RES_ROUND;
      ALU_SSRA: begin
        result_sel = RES_ROUND;
        sign = 1'b1;
      end
      ALU_NCLIPU: begin
        result_sel = RES_NARROW;
        clip = 1'b1;
      end
      ALU_NCLIP: begin
        result_sel = RES_NARROW;
        clip = 1'b1;
        sign = 1'b1;
      end

      default: ;
    endcase
  end

  // operands
  always_comb begin
    elem_valid = '0;
    msb_mask   = '0;
    for (int unsigned j = 0; j < MAX_ELEMS_LANE; j++) begin
      elem_valid[j] = j < (MAX_ELEMS_LANE >> i_sew);
    end
    for (int unsigned i = 0; i < LANE_W; i++) begin
      msb_mask[i] = (i & ((8 << i_sew) - 1)) == ((8 << i_sew) - 1);
    end

    a_ext = extend(i_a, i_sew, i_a_spread, sign);
    b_ext = extend(i_b, i_sew, {1'b0, i_b_narrow}, sign);

    adder_x = (swap ? b_ext : a_ext) ^ (flip ? msb_mask : '0);
    adder_y = (swap ? a_ext : b_ext) ^ (flip ? msb_mask : '0) ^ {LANE_W{invert_y}};

    carry_in = '0;
    unique case (carry_sel)
      CIN_ZERO: carry_in = '0;
      CIN_ONE: carry_in = '1;
      CIN_MASK: carry_in = i_mask_bits;
      CIN_NOT_MASK: carry_in = ~i_mask_bits;
    endcase
  end

  aly_alu_adder u_adder (
      .i_sew  (i_sew),
      .i_x    (adder_x),
      .i_y    (adder_y),
      .i_carry(carry_in),
      .o_sum  (sum),
      .o_carry(carry_out)
  );

  // compares, min/max, merge, logic
  always_comb begin
    equal = ~elem_or(a_ext ^ b_ext, i_sew);
    less = ~carry_out;

    mask_out = '0;
    unique case (compare_sel)
      CMP_EQ: mask_out = equal;
      CMP_NE: mask_out = ~equal;
      CMP_LT: mask_out = less;
      CMP_LE: mask_out = less | equal;
      CMP_GT: mask_out = ~(less | equal);
      CMP_CARRY: mask_out = carry_out;
      CMP_BORROW: mask_out = ~carry_out;
    endcase
    mask_out = mask_out & elem_valid;

    for (int unsigned i = 0; i < LANE_W; i++) begin
      minmax[i] = ((less[elem_index(i, i_sew)] == pick_b_on_lt) ? b_ext[i] : a_ext[i]);
      merged[i] = (i_vm || i_mask_bits[elem_index(i, i_sew)]) ? b_ext[i] : a_ext[i];
    end

    logic_out = '0;
    unique case (logic_sel)
      LOGIC_AND: logic_out = i_a & (i_b ^ {LANE_W{invert_logic_b}});
      LOGIC_OR:  logic_out = i_a | (i_b ^ {LANE_W{invert_logic_b}});
      LOGIC_XOR: logic_out = i_a ^ i_b;
    endcase
    logic_out = logic_out ^ {LANE_W{invert_logic_out}};
  end

  // saturating add and subtract
  always_comb begin
    x_sign   = elem_bit(adder_x, i_sew, 1, 0);
    y_sign   = elem_bit(adder_y, i_sew, 1, 0);
    sum_sign = elem_bit(sum, i_sew, 1, 0);
    if (sign) begin
      add_sat = (x_sign ~^ y_sign) & (sum_sign ^ x_sign);
      add_sat_value = expand(x_sign, i_sew) ~^ msb_mask;
    end else if (invert_y) begin
      add_sat = ~carry_out;
      add_sat_value = '0;
    end else begin
      add_sat = carry_out;
      add_sat_value = '1;
    end
    add_sat = add_sat & elem_valid;
    for (int unsigned i = 0; i < LANE_W; i++) begin
      saturated[i] = add_sat[elem_index(i, i_sew)] ? add_sat_value[i] : sum[i];
    end
  end

  // shifts
  always_comb begin
    for (int unsigned j = 0; j < MAX_ELEMS_LANE; j++) begin
      amount[j] = '0;
    end
    for (int unsigned s = 0; s < NUM_SEWS; s++) begin
      if (i_sew == sew_e'(s)) begin
        for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
          amount[j] = b_ext[j*(8<<s)+:AMOUNT_W] & AMOUNT_W'((LANE_W >> (32'd3 - s)) - 1'b1);
        end
      end
    end
  end

  aly_alu_shifter u_shifter (
      .i_sew   (i_sew),
      .i_data  (a_ext),
      .i_amount(amount),
      .i_arith (sign),
      .o_left  (shift_left),
      .o_right (shift_right),
      .o_guard (shift_guard),
      .o_sticky(shift_sticky)
  );

  function automatic logic [MAX_ELEMS_LANE-1:0] round_increment(
      vxrm_e vxrm, logic [MAX_ELEMS_LANE-1:0] guard, logic [MAX_ELEMS_LANE-1:0] sticky,
      logic [MAX_ELEMS_LANE-1:0] lsb);
    unique case (vxrm)
      VXRM_RNU: return guard;
      VXRM_RNE: return guard & (sticky | lsb);
      VXRM_RDN: return '0;
      VXRM_ROD: return ~lsb & (guard | sticky);
    endcase
  endfunction

  // averages round from the operands, not from the sum, because bits 1 to i of the sum are all
  // ones exactly when x ^ y differs at every such bit k from the carry of bit k - 1 taken alone
  always_comb begin
    logic [MAX_ELEMS_LANE-1:0] top;
    logic [LANE_W-1:0] half_sum;
    logic [LANE_W-1:0] generate_bits;
    top = (sign ? (x_sign ^ y_sign) : {MAX_ELEMS_LANE{invert_y}}) ^ carry_out;
    for (int unsigned i = 0; i < LANE_W; i++) begin
      average_base[i] = msb_mask[i] ? top[elem_index(i, i_sew)] : sum[(i+1)&(LANE_W-1)];
    end

    half_sum = adder_x ^ adder_y;
    generate_bits = adder_x & adder_y;
    for (int unsigned i = 0; i < LANE_W; i++) begin
      logic first;
      first = (i & ((8 << i_sew) - 1)) == 0;
      if (msb_mask[i]) begin
        ones_run[i] = 1'b0;
      end else if (first) begin
        ones_run[i] = half_sum[(i+1)&(LANE_W-1)] ^
            (generate_bits[i] | (carry_in[elem_index(i, i_sew)] & half_sum[i]));
      end else begin
        ones_run[i] = half_sum[(i+1)&(LANE_W-1)] ^ generate_bits[i];
      end
    end

    average_up = round_increment(i_vxrm, elem_bit(half_sum, i_sew, 0, 0) ^ carry_in, '0,
                                 elem_bit(ones_run, i_sew, 0, 0)) & elem_valid;
  end

  aly_alu_incr u_ones_run (
      .i_sew(i_sew),
      .i_x  (ones_run),
      .i_inc(elem_valid),
      .o_sum(ones_run_inc)
  );

  assign average_rounded = average_base ^ ((ones_run_inc ^ ones_run) & expand(average_up, i_sew));

  // scaling shifts round behind the shifter
  always_comb begin
    shift_lsb = elem_bit(shift_right, i_sew, 0, 0);
    shift_up  = round_increment(i_vxrm, shift_guard, shift_sticky, shift_lsb) & elem_valid;
  end

  aly_alu_incr u_round (
      .i_sew(i_sew),
      .i_x  (shift_right),
      .i_inc(shift_up),
      .o_sum(shift_rounded)
  );

  assign rounded = average ? average_rounded : shift_rounded;

  // narrowing clip and pack, with saturation found from the shifted value and the carry that
  // rounding sends into the upper half, in parallel with the increment
  always_comb begin
    for (int unsigned i = 0; i < LANE_W; i++) begin
      upper_mask[i] = (i & ((8 << i_sew) - 1)) >= ((4 << i_sew) - (sign ? 1 : 0));
      upper_rest_mask[i] = (i & ((8 << i_sew) - 1)) >= (4 << i_sew);
      clip_value[i] = sign ? 1'b0 : 1'b1;
    end
    lower_ones = ~elem_or(~shift_right & ~upper_mask, i_sew);
    upper_carry = shift_up & lower_ones;
    upper_any_one = elem_or(shift_right & upper_mask, i_sew);
    upper_any_zero = elem_or(~shift_right & upper_mask, i_sew);
    upper_rest_ones = ~elem_or(~shift_right & upper_rest_mask, i_sew);
    if (sign) begin
      clip_sat = (upper_carry & ~upper_rest_ones) | (~upper_carry & upper_any_one & upper_any_zero);
    end else begin
      clip_sat = upper_any_one | upper_carry;
    end
    clip_sat  = clip_sat & elem_valid;
    clip_sign = elem_bit(shift_right, i_sew, 1, 0);
    for (int unsigned s = 1; s < NUM_SEWS; s++) begin
      if (i_sew == sew_e'(s)) begin
        for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
          for (int unsigned p = 0; p < (4 << s); p++) begin
            if (sign) begin
              clip_value[j*(8<<s)+p] = (p == (4 << s) - 1) ? clip_sign[j] : !clip_sign[j];
            end
          end
        end
      end
    end
    for (int unsigned i = 0; i < LANE_W; i++) begin
      clipped[i] = clip_sat[elem_index(i, i_sew)] ? clip_value[i] : shift_rounded[i];
    end

    narrow_src = clip ? clipped : shift_right;
    narrow_out = '0;
    for (int unsigned s = 1; s < NUM_SEWS; s++) begin
      if (i_sew == sew_e'(s)) begin
        for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
          for (int unsigned p = 0; p < (4 << s); p++) begin
            narrow_out[j*(4<<s)+p] = narrow_src[j*(8<<s)+p];
          end
        end
      end
    end
  end

  // result
  always_comb begin
    o_result = '0;
    unique case (result_sel)
      RES_SUM: o_result = sum;
      RES_LOGIC: o_result = logic_out;
      RES_LEFT: o_result = shift_left;
      RES_RIGHT: o_result = shift_right;
      RES_MASK: o_result = LANE_W'(mask_out);
      RES_MINMAX: o_result = minmax;
      RES_MERGE: o_result = merged;
      RES_A: o_result = a_ext;
      RES_B: o_result = b_ext;
      RES_SAT: o_result = saturated;
      RES_ROUND: o_result = rounded;
      RES_NARROW: o_result = narrow_out;
    endcase

    o_vxsat = (saturating && |(add_sat & i_elem_en)) || (clip && |(clip_sat & i_elem_en));
  end

endmodule
