module aly_fpu
  import aly_pkg::*;
  import aly_fpu_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid,
    input  logic           i_div_start,
    input  logic           i_issue,
    input  fpu_op_e        i_issue_func,
    input  sew_e           i_issue_sew,
    input  fpu_op_e        i_func,
    input  logic    [ 2:0] i_rm,
    input  logic           i_vm,
    input  logic    [63:0] i_a,
    input  logic    [63:0] i_b,
    input  logic    [63:0] i_c,
    input  logic    [ 1:0] i_mask,
    input  logic    [ 1:0] i_en,
    output logic    [63:0] o_result,
    output logic    [ 4:0] o_fflags,
    output logic           o_div_busy,
    output logic           o_div_done,
    output logic    [63:0] o_div_result,
    output logic    [ 4:0] o_div_fflags
);

  typedef enum logic [1:0] {
    CLASS_FMA,
    CLASS_MISC,
    CLASS_CVT
  } class_e;

  // output placement of the two slots
  typedef enum logic [1:0] {
    PLACE_FULL,
    PLACE_PAIR,
    PLACE_LOW32,
    PLACE_LOW16
  } place_e;

  typedef enum logic [1:0] {
    OPND_A,
    OPND_B,
    OPND_C,
    OPND_ONE
  } opnd_e;

  // issue-cycle decode
  class_e         op_class_d;
  place_e         place_d;
  logic           single_d;
  logic           pair_d;
  logic           compare_d;
  logic           widening_d;
  opnd_e          fma_x_sel_d;
  opnd_e          fma_y_sel_d;
  opnd_e          fma_z_sel_d;
  logic           x32_d;
  logic           y32_d;
  logic           z32_d;
  logic           neg_prod_d;
  logic           neg_add_d;
  logic           no_add_d;
  logic           one64_d;
  logic           y_upper_one_d;
  logic           cvt_f2i_d;
  logic           cvt_i2f_d;
  logic           cvt_signed_d;
  logic           cvt_odd_d;
  logic           cvt_rtz_d;
  logic           cvt_in1_half_d;
  logic           cvt_src32_d;
  logic           cvt_dst32_d;
  logic    [ 1:0] cvt_int_log2_d;
  logic           div_sqrt_d;
  logic           div_swap_d;

  class_e         op_class;
  place_e         place;
  logic           single;
  logic           pair;
  logic           compare;
  logic           widening;
  opnd_e          fma_x_sel;
  opnd_e          fma_y_sel;
  opnd_e          fma_z_sel;
  logic           one64;
  logic           y_upper_one;
  logic           cvt_rtz;
  logic           cvt_in1_half;
  logic           div_swap;

  // multiply-add operand routing
  logic    [63:0] fma_x;
  logic    [63:0] fma_y;
  logic    [63:0] fma_z;
  logic    [31:0] fma_y_upper;
  logic           x32;
  logic           y32;
  logic           z32;
  logic           neg_prod;
  logic           neg_add;
  logic           no_add;
  fp_res_t        fma_res        [2];

  // converts
  logic           cvt_f2i;
  logic           cvt_i2f;
  logic           cvt_src32;
  logic           cvt_dst32;
  logic    [ 1:0] cvt_int_log2;
  logic           cvt_signed;
  logic           cvt_odd;
  logic    [ 2:0] cvt_rm;
  logic    [63:0] cvt_in1;
  fp_res_t        cvt_res        [2];

  // misc
  fp_res_t        misc_res       [2];
  logic    [ 1:0] misc_cmp;
  logic    [63:0] misc_value;
  logic    [ 4:0] misc_flags     [2];

  // divide and square root
  logic    [63:0] div_x;
  logic    [63:0] div_y;
  logic           div_sqrt;
  fp_res_t        div_res        [2];
  logic    [ 1:0] div_busy;
  logic    [ 1:0] div_done;
  logic           div_pair_r;
  logic    [ 1:0] div_en_r;

  // result pipe
  logic           s2_valid_r;
  logic           s3_valid_r;
  logic           s4_valid_r;
  class_e         class_r        [4];
  place_e         place_r        [4];
  logic    [ 1:0] en_r           [4];
  logic    [63:0] misc_value_r   [4];
  logic    [ 4:0] misc_flags_r   [4] [2];
  logic    [63:0] cvt_value;
  logic    [ 4:0] cvt_flags      [2];
  logic    [63:0] cvt_value_r;
  logic    [ 4:0] cvt_flags_r    [2];
  logic    [ 4:0] slot_flags     [2];

  // op decode in the issue cycle, registered beside the operands
  // every lane decodes its own copy so the selects have few loads
  always_comb begin
    single_d = i_issue_sew == SEW32;
    widening_d = i_issue_func inside {FPU_WADD, FPU_WSUB, FPU_WADD_W, FPU_WSUB_W, FPU_WMUL,
                                      FPU_WMACC, FPU_WNMACC, FPU_WMSAC, FPU_WNMSAC};
    compare_d = i_issue_func inside {FPU_MFEQ, FPU_MFNE, FPU_MFLT, FPU_MFLE, FPU_MFGT, FPU_MFGE};
    if ((i_issue_func <= FPU_WNMSAC) && !(i_issue_func inside {FPU_DIV, FPU_RDIV, FPU_SQRT})) begin
      op_class_d = CLASS_FMA;
    end else if (i_issue_func >= FPU_CVT_XU_F && i_issue_func <= FPU_NCVT_ROD_F_F) begin
      op_class_d = CLASS_CVT;
    end else begin
      op_class_d = CLASS_MISC;
    end

    // slot 1 carries the upper element whenever the op works on 32-bit elements
    pair_d  = 1'b0;
    place_d = PLACE_FULL;
    if (i_issue_func >= FPU_WCVT_XU_F && i_issue_func <= FPU_WCVT_F_F) begin
      pair_d  = i_issue_sew == SEW16;
      place_d = pair_d ? PLACE_PAIR : PLACE_FULL;
    end else if (i_issue_func >= FPU_NCVT_XU_F && i_issue_func <= FPU_NCVT_ROD_F_F) begin
      pair_d  = i_issue_sew == SEW16;
      place_d = pair_d ? PLACE_LOW16 : PLACE_LOW32;
    end else if (!widening_d) begin
      pair_d  = single_d;
      place_d = single_d ? PLACE_PAIR : PLACE_FULL;
    end
  end

  // multiply-add: vs2 is a, vs1 or the scalar is b, vd is c
  always_comb begin
    fma_x_sel_d = OPND_A;
    fma_y_sel_d = OPND_ONE;
    fma_z_sel_d = OPND_B;
    x32_d = single_d;
    y32_d = single_d;
    z32_d = single_d;
    neg_prod_d = 1'b0;
    neg_add_d = 1'b0;
    no_add_d = 1'b0;
    one64_d = !single_d;
    case (i_issue_func)
      FPU_SUB:  neg_add_d = 1'b1;
      FPU_RSUB: neg_prod_d = 1'b1;
      FPU_MUL: begin
        fma_y_sel_d = OPND_B;
        no_add_d = 1'b1;
      end
      FPU_MACC, FPU_NMACC, FPU_MSAC, FPU_NMSAC: begin
        fma_x_sel_d = OPND_B;
        fma_y_sel_d = OPND_A;
        fma_z_sel_d = OPND_C;
      end
      FPU_MADD, FPU_NMADD, FPU_MSUB, FPU_NMSUB: begin
        fma_x_sel_d = OPND_B;
        fma_y_sel_d = OPND_C;
        fma_z_sel_d = OPND_A;
      end
      FPU_WADD, FPU_WSUB, FPU_WADD_W, FPU_WSUB_W: begin
        one64_d = 1'b1;
        x32_d = !(i_issue_func inside {FPU_WADD_W, FPU_WSUB_W});
        y32_d = 1'b0;
        z32_d = 1'b1;
        neg_add_d = i_issue_func inside {FPU_WSUB, FPU_WSUB_W};
      end
      FPU_WMUL: begin
        fma_y_sel_d = OPND_B;
        x32_d = 1'b1;
        y32_d = 1'b1;
        no_add_d = 1'b1;
      end
      FPU_WMACC, FPU_WNMACC, FPU_WMSAC, FPU_WNMSAC: begin
        fma_x_sel_d = OPND_B;
        fma_y_sel_d = OPND_A;
        fma_z_sel_d = OPND_C;
        x32_d = 1'b1;
        y32_d = 1'b1;
        z32_d = 1'b0;
      end
      default:  ;
    endcase
    y_upper_one_d = i_issue_func inside {FPU_ADD, FPU_SUB, FPU_RSUB};
    if (i_issue_func inside {FPU_NMACC, FPU_NMADD, FPU_WNMACC}) begin
      neg_prod_d = 1'b1;
      neg_add_d  = 1'b1;
    end
    if (i_issue_func inside {FPU_MSAC, FPU_MSUB, FPU_WMSAC}) begin
      neg_add_d = 1'b1;
    end
    if (i_issue_func inside {FPU_NMSAC, FPU_NMSUB, FPU_WNMSAC}) begin
      neg_prod_d = 1'b1;
    end
  end

  // converts
  always_comb begin
    cvt_f2i_d = i_issue_func inside {FPU_CVT_XU_F, FPU_CVT_X_F, FPU_CVT_RTZ_XU_F,
                                     FPU_CVT_RTZ_X_F, FPU_WCVT_XU_F, FPU_WCVT_X_F,
                                     FPU_WCVT_RTZ_XU_F, FPU_WCVT_RTZ_X_F, FPU_NCVT_XU_F,
                                     FPU_NCVT_X_F, FPU_NCVT_RTZ_XU_F, FPU_NCVT_RTZ_X_F};
    cvt_i2f_d = i_issue_func inside {FPU_CVT_F_XU, FPU_CVT_F_X, FPU_WCVT_F_XU, FPU_WCVT_F_X,
                                     FPU_NCVT_F_XU, FPU_NCVT_F_X};
    cvt_signed_d = i_issue_func inside {FPU_CVT_X_F, FPU_CVT_RTZ_X_F, FPU_CVT_F_X, FPU_WCVT_X_F,
                                        FPU_WCVT_RTZ_X_F, FPU_WCVT_F_X, FPU_NCVT_X_F,
                                        FPU_NCVT_RTZ_X_F, FPU_NCVT_F_X};
    cvt_odd_d = i_issue_func == FPU_NCVT_ROD_F_F;
    cvt_rtz_d = i_issue_func inside {FPU_CVT_RTZ_XU_F, FPU_CVT_RTZ_X_F, FPU_WCVT_RTZ_XU_F,
                                     FPU_WCVT_RTZ_X_F, FPU_NCVT_RTZ_XU_F, FPU_NCVT_RTZ_X_F};
    cvt_in1_half_d = 1'b0;
    if (i_issue_func >= FPU_WCVT_XU_F && i_issue_func <= FPU_WCVT_F_F) begin
      // widening: the FP side is the wide one, integers and FP32 sources are single
      cvt_src32_d = 1'b1;
      cvt_dst32_d = i_issue_sew == SEW16;
      cvt_int_log2_d = cvt_f2i_d ? 2'd3 : 2'(i_issue_sew);
      cvt_in1_half_d = 1'b1;
    end else if (i_issue_func >= FPU_NCVT_XU_F && i_issue_func <= FPU_NCVT_ROD_F_F) begin
      cvt_src32_d = i_issue_sew == SEW16;
      cvt_dst32_d = 1'b1;
      cvt_int_log2_d = cvt_f2i_d ? 2'(i_issue_sew) : 2'd3;
    end else begin
      cvt_src32_d = single_d;
      cvt_dst32_d = single_d;
      cvt_int_log2_d = 2'(i_issue_sew);
    end
    div_sqrt_d = i_issue_func == FPU_SQRT;
    div_swap_d = i_issue_func == FPU_RDIV;
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      single <= single_d;
      widening <= widening_d;
      compare <= compare_d;
      op_class <= op_class_d;
      pair <= pair_d;
      place <= place_d;
      fma_x_sel <= fma_x_sel_d;
      fma_y_sel <= fma_y_sel_d;
      fma_z_sel <= fma_z_sel_d;
      x32 <= x32_d;
      y32 <= y32_d;
      z32 <= z32_d;
      neg_prod <= neg_prod_d;
      neg_add <= neg_add_d;
      no_add <= no_add_d;
      one64 <= one64_d;
      y_upper_one <= y_upper_one_d;
      cvt_f2i <= cvt_f2i_d;
      cvt_i2f <= cvt_i2f_d;
      cvt_signed <= cvt_signed_d;
      cvt_odd <= cvt_odd_d;
      cvt_rtz <= cvt_rtz_d;
      cvt_in1_half <= cvt_in1_half_d;
      cvt_src32 <= cvt_src32_d;
      cvt_dst32 <= cvt_dst32_d;
      cvt_int_log2 <= cvt_int_log2_d;
      div_sqrt <= div_sqrt_d;
      div_swap <= div_swap_d;
    end
  end

  // operand routing
  function automatic logic [63:0] route(opnd_e sel, logic [63:0] a, logic [63:0] b, logic [63:0] c,
                                        logic [63:0] one);
    unique case (sel)
      OPND_A:   return a;
      OPND_B:   return b;
      OPND_C:   return c;
      OPND_ONE: return one;
    endcase
  endfunction

  always_comb begin
    fma_x = route(fma_x_sel, i_a, i_b, i_c, '0);
    fma_y = route(fma_y_sel, i_a, i_b, i_c, one64 ? ONE64 : ONE32);
    fma_z = route(fma_z_sel, i_a, i_b, i_c, '0);
    fma_y_upper = y_upper_one ? ONE32[31:0] : fma_y[63:32];
    cvt_rm = cvt_rtz ? 3'(FRM_RTZ) : i_rm;
    cvt_in1 = cvt_in1_half ? (i_a >> 16) : (i_a >> 32);
  end

  aly_fpu_fma #(
      .MAN_W(52)
  ) u_fma64 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid && (op_class == CLASS_FMA)),
      .i_a       (fma_x),
      .i_b       (fma_y),
      .i_c       (fma_z),
      .i_a32     (x32),
      .i_b32     (y32),
      .i_c32     (z32),
      .i_res32   (single && !widening),
      .i_neg_prod(neg_prod),
      .i_neg_add (neg_add),
      .i_no_add  (no_add),
      .i_rm      (i_rm),
      .o_res     (fma_res[0])
  );

  aly_fpu_fma #(
      .MAN_W(23)
  ) u_fma32 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid && (op_class == CLASS_FMA) && pair),
      .i_a       ({32'd0, fma_x[63:32]}),
      .i_b       ({32'd0, fma_y_upper}),
      .i_c       ({32'd0, fma_z[63:32]}),
      .i_a32     (1'b1),
      .i_b32     (1'b1),
      .i_c32     (1'b1),
      .i_res32   (1'b1),
      .i_neg_prod(neg_prod),
      .i_neg_add (neg_add),
      .i_no_add  (no_add),
      .i_rm      (i_rm),
      .o_res     (fma_res[1])
  );

  aly_fpu_cvt u_cvt0 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid && (op_class == CLASS_CVT)),
      .i_f2i     (cvt_f2i),
      .i_i2f     (cvt_i2f),
      .i_src32   (cvt_src32),
      .i_dst32   (cvt_dst32),
      .i_int_log2(cvt_int_log2),
      .i_signed  (cvt_signed),
      .i_odd     (cvt_odd),
      .i_rm      (cvt_rm),
      .i_a       (i_a),
      .o_res     (cvt_res[0])
  );

  aly_fpu_cvt u_cvt1 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid && (op_class == CLASS_CVT) && pair),
      .i_f2i     (cvt_f2i),
      .i_i2f     (cvt_i2f),
      .i_src32   (1'b1),
      .i_dst32   (1'b1),
      .i_int_log2(cvt_int_log2),
      .i_signed  (cvt_signed),
      .i_odd     (cvt_odd),
      .i_rm      (cvt_rm),
      .i_a       (cvt_in1),
      .o_res     (cvt_res[1])
  );

  // compares, sign injection, min/max, class, merge, estimates
  aly_fpu_misc u_misc0 (
      .i_func(i_func),
      .i_is32(single),
      .i_a   (i_a),
      .i_b   (i_b),
      .i_mask(i_mask[0]),
      .i_vm  (i_vm),
      .i_rm  (i_rm),
      .o_res (misc_res[0]),
      .o_cmp (misc_cmp[0])
  );

  aly_fpu_misc u_misc1 (
      .i_func(i_func),
      .i_is32(1'b1),
      .i_a   (i_a >> 32),
      .i_b   (i_b >> 32),
      .i_mask(i_mask[1]),
      .i_vm  (i_vm),
      .i_rm  (i_rm),
      .o_res (misc_res[1]),
      .o_cmp (misc_cmp[1])
  );

  always_comb begin
    if (compare) begin
      misc_value = {62'd0, misc_cmp[1] && single, misc_cmp[0]};
    end else if (single) begin
      misc_value = {misc_res[1].value[31:0], misc_res[0].value[31:0]};
    end else begin
      misc_value = misc_res[0].value;
    end
    misc_flags[0] = misc_res[0].flags;
    misc_flags[1] = misc_res[1].flags;
  end

  // divide and square root
  always_comb begin
    div_x = div_swap ? i_b : i_a;
    div_y = div_swap ? i_a : i_b;
  end

  aly_fpu_divsqrt #(
      .MAN_W(52)
  ) u_div64 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_div_start),
      .i_sqrt (div_sqrt),
      .i_is32 (single),
      .i_rm   (i_rm),
      .i_a    (div_x),
      .i_b    (div_y),
      .o_busy (div_busy[0]),
      .o_done (div_done[0]),
      .o_res  (div_res[0])
  );

  aly_fpu_divsqrt #(
      .MAN_W(23)
  ) u_div32 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_div_start && single),
      .i_sqrt (div_sqrt),
      .i_is32 (1'b1),
      .i_rm   (i_rm),
      .i_a    (div_x >> 32),
      .i_b    (div_y >> 32),
      .o_busy (div_busy[1]),
      .o_done (div_done[1]),
      .o_res  (div_res[1])
  );

  always_ff @(posedge i_clk) begin
    if (i_div_start) begin
      div_pair_r <= single;
      div_en_r   <= single ? i_en : {1'b0, i_en[0]};
    end
  end

  assign o_div_busy = div_busy[0];
  assign o_div_done = div_done[0];
  assign o_div_result = div_pair_r ? {div_res[1].value[31:0], div_res[0].value[31:0]} :
      div_res[0].value;
  assign o_div_fflags = (div_en_r[0] ? div_res[0].flags : '0) |
      (div_en_r[1] ? div_res[1].flags : '0);

  // result pipe to the fifth stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_valid;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      class_r[0] <= op_class;
      place_r[0] <= place;
      en_r[0] <= pair ? i_en : {1'b0, i_en[0]};
      misc_value_r[0] <= misc_value;
      misc_flags_r[0] <= misc_flags;
    end
    if (s2_valid_r) begin
      class_r[1] <= class_r[0];
      place_r[1] <= place_r[0];
      en_r[1] <= en_r[0];
      misc_value_r[1] <= misc_value_r[0];
      misc_flags_r[1] <= misc_flags_r[0];
    end
    if (s3_valid_r) begin
      class_r[2] <= class_r[1];
      place_r[2] <= place_r[1];
      en_r[2] <= en_r[1];
      misc_value_r[2] <= misc_value_r[1];
      misc_flags_r[2] <= misc_flags_r[1];
    end
    if (s4_valid_r) begin
      class_r[3] <= class_r[2];
      place_r[3] <= place_r[2];
      en_r[3] <= en_r[2];
      misc_value_r[3] <= misc_value_r[2];
      misc_flags_r[3] <= misc_flags_r[2];
      cvt_value_r <= cvt_value;
      cvt_flags_r <= cvt_flags;
    end
  end

  // convert results arrive in the fourth stage
  always_comb begin
    case (place_r[2])
      PLACE_FULL: cvt_value = cvt_res[0].value;
      PLACE_PAIR: cvt_value = {cvt_res[1].value[31:0], cvt_res[0].value[31:0]};
      PLACE_LOW32: cvt_value = {32'd0, cvt_res[0].value[31:0]};
      default: cvt_value = {32'd0, cvt_res[1].value[15:0], cvt_res[0].value[15:0]};
    endcase
    cvt_flags[0] = cvt_res[0].flags;
    cvt_flags[1] = cvt_res[1].flags;
  end

  always_comb begin
    case (class_r[3])
      CLASS_FMA: begin
        o_result = (place_r[3] == PLACE_PAIR) ?
            {fma_res[1].value[31:0], fma_res[0].value[31:0]} : fma_res[0].value;
        slot_flags[0] = fma_res[0].flags;
        slot_flags[1] = fma_res[1].flags;
      end
      CLASS_CVT: begin
        o_result   = cvt_value_r;
        slot_flags = cvt_flags_r;
      end
      default: begin
        o_result   = misc_value_r[3];
        slot_flags = misc_flags_r[3];
      end
    endcase
    o_fflags = (en_r[3][0] ? slot_flags[0] : '0) | (en_r[3][1] ? slot_flags[1] : '0);
  end

  a_div_pair_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_done[1] |-> div_done[0]);
  a_div_pair_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_busy[1] |-> div_busy[0]);

endmodule
