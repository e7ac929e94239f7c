module aly_alu
  import aly_pkg::*;
  import aly_alu_pkg::*;
(
    // swap and flip are applied to the adder operands a stage earlier
    /* verilator lint_off UNUSEDSIGNAL */
    input  alu_ctrl_t                      i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    // copies of the width keep each one's load small: one for the bits of every byte, then one
    // for every element slot
    input  sew_e                           i_sew      [2*MAX_ELEMS_LANE],
    input  vxrm_e                          i_vxrm,
    input  logic                           i_vm,
    // operands arrive widened to the element width, the adder's swapped and inverted
    input  logic      [        LANE_W-1:0] i_a,
    input  logic      [        LANE_W-1:0] i_b,
    input  logic      [        LANE_W-1:0] i_x,
    input  logic      [        LANE_W-1:0] i_y,
    input  logic      [MAX_ELEMS_LANE-1:0] i_elem_en,
    input  logic      [MAX_ELEMS_LANE-1:0] i_mask_bits,
    output logic      [        LANE_W-1:0] o_result,
    output logic                           o_vxsat
);

  localparam int unsigned ELEM_IDX_W = $clog2(MAX_ELEMS_LANE);
  localparam int unsigned AMOUNT_W = $clog2(LANE_W);

  function automatic logic [ELEM_IDX_W-1:0] elem_index(int unsigned bit_index, sew_e sew);
    return ELEM_IDX_W'(bit_index >> (32'd3 + 32'(sew)));
  endfunction

  // element helpers
  // bit i reads the width copy of its byte, element j the copy of byte j
  function automatic logic [LANE_W-1:0] expand(logic [MAX_ELEMS_LANE-1:0] elems,
                                               sew_e sew[MAX_ELEMS_LANE]);
    logic [LANE_W-1:0] bits;
    for (int unsigned i = 0; i < LANE_W; i++) begin
      bits[i] = elems[elem_index(i, sew[i/8])];
    end
    return bits;
  endfunction

  function automatic logic [MAX_ELEMS_LANE-1:0] elem_or(logic [LANE_W-1:0] bits,
                                                        sew_e sew[MAX_ELEMS_LANE]);
    logic [MAX_ELEMS_LANE-1:0] byte_or;
    logic [MAX_ELEMS_LANE-1:0] elems;
    for (int unsigned b = 0; b < MAX_ELEMS_LANE; b++) begin
      byte_or[b] = |bits[b*8+:8];
    end
    elems = '0;
    for (int unsigned j = 0; j < MAX_ELEMS_LANE; j++) begin
      for (int unsigned b = 0; b < MAX_ELEMS_LANE; b++) begin
        if ((b >> sew[j]) == j) begin
          elems[j] = elems[j] | byte_or[b];
        end
      end
    end
    return elems;
  endfunction

  function automatic logic [MAX_ELEMS_LANE-1:0] elem_bit(logic [LANE_W-1:0] bits,
                                                         sew_e sew[MAX_ELEMS_LANE],
                                                         int unsigned from_top, int unsigned pos);
    logic [MAX_ELEMS_LANE-1:0] elems;
    elems = '0;
    for (int unsigned s = 0; s < NUM_SEWS; s++) begin
      for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
        if (sew[j] == sew_e'(s)) begin
          elems[j] = bits[j*(8<<s)+((from_top!=0)?(8<<s)-1-pos : pos)];
        end
      end
    end
    return elems;
  endfunction

  sew_e                          sew_bit          [MAX_ELEMS_LANE];
  sew_e                          sew_elem         [MAX_ELEMS_LANE];
  result_e                       result_sel;
  carry_e                        carry_sel;
  logic_e                        logic_sel;
  compare_e                      compare_sel;
  logic                          sign;
  logic                          invert_y;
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

  // controls
  always_comb begin
    for (int unsigned b = 0; b < MAX_ELEMS_LANE; b++) begin
      sew_bit[b]  = i_sew[b];
      sew_elem[b] = i_sew[MAX_ELEMS_LANE+b];
    end
  end

  assign result_sel = i_ctrl.result_sel;
  assign carry_sel = i_ctrl.carry_sel;
  assign logic_sel = i_ctrl.logic_sel;
  assign compare_sel = i_ctrl.compare_sel;
  assign sign = i_ctrl.sign;
  assign invert_y = i_ctrl.invert_y;
  assign invert_logic_b = i_ctrl.invert_logic_b;
  assign invert_logic_out = i_ctrl.invert_logic_out;
  assign pick_b_on_lt = i_ctrl.pick_b_on_lt;
  assign average = i_ctrl.average;
  assign clip = i_ctrl.clip;
  assign saturating = i_ctrl.saturating;

  // operands
  always_comb begin
    elem_valid = '0;
    msb_mask   = '0;
    for (int unsigned j = 0; j < MAX_ELEMS_LANE; j++) begin
      elem_valid[j] = j < (MAX_ELEMS_LANE >> sew_elem[j]);
    end
    for (int unsigned i = 0; i < LANE_W; i++) begin
      msb_mask[i] = (i & ((8 << sew_bit[i/8]) - 1)) == ((8 << sew_bit[i/8]) - 1);
    end

    a_ext = i_a;
    b_ext = i_b;

    adder_x = i_x;
    adder_y = i_y;

    carry_in = '0;
    unique case (carry_sel)
      CIN_ZERO: carry_in = '0;
      CIN_ONE: carry_in = '1;
      CIN_MASK: carry_in = i_mask_bits;
      CIN_NOT_MASK: carry_in = ~i_mask_bits;
    endcase
  end

  aly_alu_adder u_adder (
      .i_sew  (sew_bit),
      .i_x    (adder_x),
      .i_y    (adder_y),
      .i_carry(carry_in),
      .o_sum  (sum),
      .o_carry(carry_out)
  );

  // compares, min/max, merge, logic
  always_comb begin
    equal = ~elem_or(a_ext ^ b_ext, sew_elem);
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
      minmax[i] = ((less[elem_index(i, sew_bit[i/8])] == pick_b_on_lt) ? b_ext[i] : a_ext[i]);
      merged[i] = (i_vm || i_mask_bits[elem_index(i, sew_bit[i/8])]) ? b_ext[i] : a_ext[i];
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
    x_sign   = elem_bit(adder_x, sew_elem, 1, 0);
    y_sign   = elem_bit(adder_y, sew_elem, 1, 0);
    sum_sign = elem_bit(sum, sew_elem, 1, 0);
    if (sign) begin
      add_sat = (x_sign ~^ y_sign) & (sum_sign ^ x_sign);
      add_sat_value = expand(x_sign, sew_bit) ~^ msb_mask;
    end else if (invert_y) begin
      add_sat = ~carry_out;
      add_sat_value = '0;
    end else begin
      add_sat = carry_out;
      add_sat_value = '1;
    end
    add_sat = add_sat & elem_valid;
    for (int unsigned i = 0; i < LANE_W; i++) begin
      saturated[i] = add_sat[elem_index(i, sew_bit[i/8])] ? add_sat_value[i] : sum[i];
    end
  end

  // shifts
  always_comb begin
    for (int unsigned j = 0; j < MAX_ELEMS_LANE; j++) begin
      amount[j] = '0;
    end
    for (int unsigned s = 0; s < NUM_SEWS; s++) begin
      for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
        if (sew_elem[j] == sew_e'(s)) begin
          amount[j] = b_ext[j*(8<<s)+:AMOUNT_W] & AMOUNT_W'((LANE_W >> (32'd3 - s)) - 1'b1);
        end
      end
    end
  end

  aly_alu_shifter u_shifter (
      .i_sew   (sew_bit),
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
      average_base[i] = msb_mask[i] ? top[elem_index(i, sew_bit[i/8])] : sum[(i+1)&(LANE_W-1)];
    end

    half_sum = adder_x ^ adder_y;
    generate_bits = adder_x & adder_y;
    for (int unsigned i = 0; i < LANE_W; i++) begin
      logic first;
      first = (i & ((8 << sew_bit[i/8]) - 1)) == 0;
      if (msb_mask[i]) begin
        ones_run[i] = 1'b0;
      end else if (first) begin
        ones_run[i] = half_sum[(i+1)&(LANE_W-1)] ^
            (generate_bits[i] | (carry_in[elem_index(i, sew_bit[i/8])] & half_sum[i]));
      end else begin
        ones_run[i] = half_sum[(i+1)&(LANE_W-1)] ^ generate_bits[i];
      end
    end

    average_up = round_increment(i_vxrm, elem_bit(half_sum, sew_elem, 0, 0) ^ carry_in, '0,
                                 elem_bit(ones_run, sew_elem, 0, 0)) & elem_valid;
  end

  aly_alu_incr u_ones_run (
      .i_sew(sew_bit),
      .i_x  (ones_run),
      .i_inc(elem_valid),
      .o_sum(ones_run_inc)
  );

  assign average_rounded = average_base ^ ((ones_run_inc ^ ones_run) & expand(average_up, sew_bit));

  // scaling shifts round behind the shifter
  always_comb begin
    shift_lsb = elem_bit(shift_right, sew_elem, 0, 0);
    shift_up  = round_increment(i_vxrm, shift_guard, shift_sticky, shift_lsb) & elem_valid;
  end

  aly_alu_incr u_round (
      .i_sew(sew_bit),
      .i_x  (shift_right),
      .i_inc(shift_up),
      .o_sum(shift_rounded)
  );

  assign rounded = average ? average_rounded : shift_rounded;

  // narrowing clip and pack, with saturation found from the shifted value and the carry that
  // rounding sends into the upper half, in parallel with the increment
  always_comb begin
    for (int unsigned i = 0; i < LANE_W; i++) begin
      upper_mask[i] = (i & ((8 << sew_bit[i/8]) - 1)) >= ((4 << sew_bit[i/8]) - (sign ? 1 : 0));
      upper_rest_mask[i] = (i & ((8 << sew_bit[i/8]) - 1)) >= (4 << sew_bit[i/8]);
      clip_value[i] = sign ? 1'b0 : 1'b1;
    end
    lower_ones = ~elem_or(~shift_right & ~upper_mask, sew_elem);
    upper_carry = shift_up & lower_ones;
    upper_any_one = elem_or(shift_right & upper_mask, sew_elem);
    upper_any_zero = elem_or(~shift_right & upper_mask, sew_elem);
    upper_rest_ones = ~elem_or(~shift_right & upper_rest_mask, sew_elem);
    if (sign) begin
      clip_sat = (upper_carry & ~upper_rest_ones) | (~upper_carry & upper_any_one & upper_any_zero);
    end else begin
      clip_sat = upper_any_one | upper_carry;
    end
    clip_sat  = clip_sat & elem_valid;
    clip_sign = elem_bit(shift_right, sew_elem, 1, 0);
    for (int unsigned s = 1; s < NUM_SEWS; s++) begin
      for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
        for (int unsigned p = 0; p < (4 << s); p++) begin
          if (sign && (sew_bit[(j*(8<<s)+p)/8] == sew_e'(s))) begin
            clip_value[j*(8<<s)+p] = (p == (4 << s) - 1) ? clip_sign[j] : !clip_sign[j];
          end
        end
      end
    end
    for (int unsigned i = 0; i < LANE_W; i++) begin
      clipped[i] = clip_sat[elem_index(i, sew_bit[i/8])] ? clip_value[i] : shift_rounded[i];
    end

    narrow_src = clip ? clipped : shift_right;
    narrow_out = '0;
    for (int unsigned s = 1; s < NUM_SEWS; s++) begin
      for (int unsigned j = 0; j < (MAX_ELEMS_LANE >> s); j++) begin
        for (int unsigned p = 0; p < (4 << s); p++) begin
          if (sew_bit[(j*(4<<s)+p)/8] == sew_e'(s)) begin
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
