module aly_mul
  import aly_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // multiply
    input  logic                         i_mul_valid,
    input  mul_op_e                      i_func,
    input  sew_e                         i_sew,
    input  vxrm_e                        i_vxrm,
    input  logic    [        LANE_W-1:0] i_mul_x,
    input  logic    [        LANE_W-1:0] i_mul_y,
    input  logic    [        LANE_W-1:0] i_addend,
    input  logic    [MAX_ELEMS_LANE-1:0] i_elem_en,
    input  logic                         i_s2_valid,
    output logic    [        LANE_W-1:0] o_mul_result,
    output logic                         o_vxsat,
    // divide
    input  logic                         i_div_load,
    input  logic                         i_div_prepare,
    input  logic                         i_div_step,
    input  logic                         i_div_finish,
    input  logic                         i_div_signed,
    input  sew_e                         i_div_load_sew,
    input  logic                         i_div_rem,
    input  logic    [        LANE_W-1:0] i_dividend,
    input  logic    [        LANE_W-1:0] i_divisor,
    output logic    [        LANE_W-1:0] o_div_result
);

  localparam int unsigned SEWS = 4;
  localparam int unsigned FIELD_W = 2 * LANE_W;
  localparam int unsigned PP_ROWS = LANE_W;
  localparam int unsigned ROW_CORR_Y = PP_ROWS;
  localparam int unsigned ROW_CORR_X = PP_ROWS + 1;
  localparam int unsigned ROW_CONST = PP_ROWS + 2;
  localparam int unsigned ROW_ADD = PP_ROWS + 3;
  localparam int unsigned ROWS = PP_ROWS + 4;
  localparam int unsigned S1_LEVELS = 5;
  localparam int unsigned S2_ROWS = 10;
  localparam int unsigned S2_LEVELS = 5;
  localparam int unsigned S3_ROWS = 2;

  // bits of the multiplicand in the same element as multiplier bit i
  function automatic logic [LANE_W-1:0] elem_mask(sew_e sew, int unsigned i);
    unique case (sew)
      SEW8:  return {{(LANE_W - 8) {1'b0}}, 8'hff} << (i & ~32'd7);
      SEW16: return {{(LANE_W - 16) {1'b0}}, 16'hffff} << (i & ~32'd15);
      SEW32: return {{(LANE_W - 32) {1'b0}}, 32'hffff_ffff} << (i & ~32'd31);
      SEW64: return '1;
    endcase
  endfunction

  // first bit of every product field but the lowest
  function automatic logic [FIELD_W-1:0] field_kill(sew_e sew);
    logic [FIELD_W-1:0] mask;
    mask = '0;
    for (int unsigned i = 16; i < FIELD_W; i += 16) begin
      if ((i & ((32'd16 << sew) - 1)) == 0) mask[i] = 1'b1;
    end
    return mask;
  endfunction

  // op decode
  logic                       x_signed;
  logic                       y_signed;
  logic                       wide;
  logic                       accumulate;
  logic                       negate;
  logic                       high;
  logic                       smul;
  logic                       round_half;

  // operand stage rows
  logic  [       FIELD_W-1:0] rows          [   ROWS];
  logic  [       FIELD_W-1:0] corr_y        [   SEWS];
  logic  [       FIELD_W-1:0] corr_x        [   SEWS];
  logic  [       FIELD_W-1:0] const_row     [   SEWS];
  logic  [       FIELD_W-1:0] addend_row    [   SEWS];
  logic  [       FIELD_W-1:0] s1_out        [S2_ROWS];
  logic  [MAX_ELEMS_LANE-1:0] both_min      [   SEWS];

  // stage 2
  logic  [       FIELD_W-1:0] s2_rows_r     [S2_ROWS];
  sew_e                       s2_sew_r;
  vxrm_e                      s2_vxrm_r;
  logic                       s2_wide_r;
  logic                       s2_negate_r;
  logic                       s2_high_r;
  logic                       s2_smul_r;
  logic  [MAX_ELEMS_LANE-1:0] s2_elem_en_r;
  logic  [MAX_ELEMS_LANE-1:0] s2_overflow_r;
  logic  [       FIELD_W-1:0] s2_out        [S3_ROWS];

  // stage 3
  logic  [       FIELD_W-1:0] s3_sum_r;
  logic  [       FIELD_W-1:0] s3_carry_r;
  sew_e                       s3_sew_r;
  vxrm_e                      s3_vxrm_r;
  logic                       s3_wide_r;
  logic                       s3_negate_r;
  logic                       s3_high_r;
  logic                       s3_smul_r;
  logic  [MAX_ELEMS_LANE-1:0] s3_elem_en_r;
  logic  [MAX_ELEMS_LANE-1:0] s3_overflow_r;

  logic  [       FIELD_W-1:0] field_top;
  logic  [       FIELD_W-1:0] product;
  logic  [       FIELD_W-1:0] sum_zero;
  logic  [        LANE_W-1:0] low_half      [   SEWS];
  logic  [        LANE_W-1:0] high_half     [   SEWS];
  logic  [        LANE_W-1:0] fixed_point   [   SEWS];
  logic  [MAX_ELEMS_LANE-1:0] saturated     [   SEWS];

  always_comb begin
    x_signed = 1'b0;
    y_signed = 1'b0;
    wide = 1'b0;
    accumulate = 1'b0;
    negate = 1'b0;
    high = 1'b0;
    smul = 1'b0;
    case (i_func)
      MUL_MULH: begin
        x_signed = 1'b1;
        y_signed = 1'b1;
        high = 1'b1;
      end
      MUL_MULHU: high = 1'b1;
      MUL_MULHSU: begin
        y_signed = 1'b1;
        high = 1'b1;
      end
      MUL_WMUL: begin
        x_signed = 1'b1;
        y_signed = 1'b1;
        wide = 1'b1;
      end
      MUL_WMULU: wide = 1'b1;
      MUL_WMULSU: begin
        y_signed = 1'b1;
        wide = 1'b1;
      end
      MUL_MACC, MUL_MADD: accumulate = 1'b1;
      MUL_NMSAC, MUL_NMSUB: begin
        accumulate = 1'b1;
        negate = 1'b1;
      end
      MUL_WMACCU: begin
        wide = 1'b1;
        accumulate = 1'b1;
      end
      MUL_WMACC: begin
        x_signed = 1'b1;
        y_signed = 1'b1;
        wide = 1'b1;
        accumulate = 1'b1;
      end
      MUL_WMACCSU: begin
        x_signed = 1'b1;
        wide = 1'b1;
        accumulate = 1'b1;
      end
      MUL_WMACCUS: begin
        y_signed = 1'b1;
        wide = 1'b1;
        accumulate = 1'b1;
      end
      MUL_SMUL: begin
        x_signed = 1'b1;
        y_signed = 1'b1;
        smul = 1'b1;
      end
      MUL_MUL, MUL_DIVU, MUL_DIV, MUL_REMU, MUL_REM: ;
      default: ;
    endcase
    round_half = smul && ((i_vxrm == VXRM_RNU) || (i_vxrm == VXRM_RNE));
  end

  // partial products: every element lands in its own 2*SEW field
  always_comb begin
    for (int unsigned i = 0; i < PP_ROWS; i++) begin
      rows[i] = {{LANE_W{1'b0}}, i_mul_y & elem_mask(i_sew, i) & {LANE_W{i_mul_x[i]}}} << i;
    end
    rows[ROW_CORR_Y] = corr_y[i_sew];
    rows[ROW_CORR_X] = corr_x[i_sew];
    rows[ROW_CONST] = const_row[i_sew];
    rows[ROW_ADD] = (wide && accumulate) ? {{LANE_W{1'b0}}, i_addend} : addend_row[i_sew];
  end

  // signed operands subtract the other operand in the upper half of the field; the
  // constant row completes both two's complements
  for (genvar s = 0; s < SEWS; s++) begin : g_rows
    localparam int unsigned N = 8 << s;
    localparam int unsigned ELEMS = LANE_W / N;

    always_comb begin
      corr_y[s] = '0;
      corr_x[s] = '0;
      const_row[s] = '0;
      addend_row[s] = '0;
      for (int unsigned k = 0; k < ELEMS; k++) begin
        corr_y[s][2*k*N+N+:N]   = ~(i_mul_x[k*N+:N] &{N{y_signed && i_mul_y[k*N+N-1]}});
        corr_x[s][2*k*N+N+:N]   = ~(i_mul_y[k*N+:N] &{N{x_signed && i_mul_x[k*N+N-1]}});
        const_row[s][2*k*N+N+1] = 1'b1;
        if (accumulate) begin
          addend_row[s][2*k*N+:N] = i_addend[k*N+:N] ^ {N{negate}};
        end
        if (round_half) begin
          addend_row[s][2*k*N+N-2] = 1'b1;
        end
      end
    end

    // vsmul overflows only for the most negative value squared
    always_comb begin
      both_min[s] = '0;
      for (int unsigned k = 0; k < ELEMS; k++) begin
        both_min[s][k] = (i_mul_x[k*N+:N] == {1'b1, {(N - 1) {1'b0}}}) &&
            (i_mul_y[k*N+:N] == {1'b1, {(N - 1) {1'b0}}});
      end
    end
  end

  aly_mul_tree #(
      .WIDTH   (FIELD_W),
      .IN_ROWS (ROWS),
      .LEVELS  (S1_LEVELS),
      .OUT_ROWS(S2_ROWS)
  ) u_tree_s1 (
      .i_rows(rows),
      .i_kill(field_kill(i_sew)),
      .o_rows(s1_out)
  );

  always_ff @(posedge i_clk) begin
    if (i_mul_valid) begin
      s2_rows_r <= s1_out;
      s2_sew_r <= i_sew;
      s2_vxrm_r <= i_vxrm;
      s2_wide_r <= wide;
      s2_negate_r <= negate;
      s2_high_r <= high;
      s2_smul_r <= smul;
      s2_elem_en_r <= i_elem_en;
      s2_overflow_r <= smul ? both_min[i_sew] : '0;
    end
  end

  aly_mul_tree #(
      .WIDTH   (FIELD_W),
      .IN_ROWS (S2_ROWS),
      .LEVELS  (S2_LEVELS),
      .OUT_ROWS(S3_ROWS)
  ) u_tree_s2 (
      .i_rows(s2_rows_r),
      .i_kill(field_kill(s2_sew_r)),
      .o_rows(s2_out)
  );

  always_ff @(posedge i_clk) begin
    if (i_s2_valid) begin
      s3_sum_r <= s2_out[0];
      s3_carry_r <= s2_out[1];
      s3_sew_r <= s2_sew_r;
      s3_vxrm_r <= s2_vxrm_r;
      s3_wide_r <= s2_wide_r;
      s3_negate_r <= s2_negate_r;
      s3_high_r <= s2_high_r;
      s3_smul_r <= s2_smul_r;
      s3_elem_en_r <= s2_elem_en_r;
      s3_overflow_r <= s2_overflow_r;
    end
  end

  // final add, fields kept apart
  assign field_top = field_kill(s3_sew_r) >> 1;
  assign product = ((s3_sum_r & ~field_top) + (s3_carry_r & ~field_top)) ^
      ((s3_sum_r ^ s3_carry_r) & field_top);

  // the sum is zero in bits 0 to i of a field exactly when bits 0 to i of sum_zero are
  // set; this needs no carry chain, so the rounding does not wait for the final add
  assign sum_zero = ~((s3_sum_r ^ s3_carry_r) ^
      ({s3_sum_r[FIELD_W-2:0] | s3_carry_r[FIELD_W-2:0], 1'b0} & ~field_kill(
      s3_sew_r
  )));

  // result forms: low half, high half, and the vsmul shift with rounding and saturation
  for (genvar s = 0; s < SEWS; s++) begin : g_result
    localparam int unsigned N = 8 << s;
    localparam int unsigned ELEMS = LANE_W / N;

    always_comb begin
      saturated[s] = '0;
      for (int unsigned k = 0; k < ELEMS; k++) begin
        logic [2*N-1:0] field;
        logic [N-1:0] shifted;
        logic round_bits_zero;

        field = product[2*k*N+:2*N];
        low_half[s][k*N+:N] = field[N-1:0];
        high_half[s][k*N+:N] = field[2*N-1:N];

        // the rounding constant for rnu and rne was added in the array; rne only
        // clears the result lsb on an exact tie
        shifted = field[2*N-2:N-1];
        round_bits_zero = &sum_zero[2*k*N+:N-1];
        if ((s3_vxrm_r == VXRM_RNE) && round_bits_zero) begin
          shifted[0] = 1'b0;
        end
        if ((s3_vxrm_r == VXRM_ROD) && !round_bits_zero) begin
          shifted[0] = 1'b1;
        end
        if (s3_overflow_r[k]) begin
          shifted = {1'b0, {(N - 1) {1'b1}}};
          saturated[s][k] = 1'b1;
        end
        fixed_point[s][k*N+:N] = shifted;
      end
    end
  end

  always_comb begin
    if (s3_wide_r) begin
      o_mul_result = product[LANE_W-1:0];
    end else if (s3_smul_r) begin
      o_mul_result = fixed_point[s3_sew_r];
    end else if (s3_high_r) begin
      o_mul_result = high_half[s3_sew_r];
    end else begin
      o_mul_result = low_half[s3_sew_r] ^ {LANE_W{s3_negate_r}};
    end
    o_vxsat = s3_smul_r && ((saturated[s3_sew_r] & s3_elem_en_r) != '0);
  end

  aly_div u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_load    (i_div_load),
      .i_prepare (i_div_prepare),
      .i_step    (i_div_step),
      .i_finish  (i_div_finish),
      .i_load_sew(i_div_load_sew),
      .i_signed  (i_div_signed),
      .i_rem     (i_div_rem),
      .i_dividend(i_dividend),
      .i_divisor (i_divisor),
      .o_result  (o_div_result)
  );

  a_mul_not_div :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mul_valid |-> (i_func < MUL_DIVU));
  a_div_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_div_load |-> !i_div_step && !i_mul_valid);

endmodule
