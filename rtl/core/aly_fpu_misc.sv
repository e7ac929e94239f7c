module aly_fpu_misc
  import aly_pkg::*;
  import aly_fpu_pkg::*;
  import aly_perm_pkg::prefix_add;
(
    input  fpu_op_e        i_func,
    input  logic           i_is32,
    input  logic    [63:0] i_a,
    input  logic    [63:0] i_b,
    input  logic           i_mask,
    input  logic           i_vm,
    input  logic    [ 2:0] i_rm,
    output fp_res_t        o_res,
    output logic           o_cmp
);

  typedef logic signed [EXP_I_W-1:0] exp_t;

  fp_val_t        val_a;
  // only the class bits and the sign of the second operand matter here
  /* verilator lint_off UNUSEDSIGNAL */
  fp_val_t        val_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [63:0] a;
  logic    [63:0] b;
  logic    [63:0] sign_bit;
  logic           equal;
  logic           less;
  logic           greater;
  logic           unordered;
  // only the carry of the magnitude compare is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [64:0] mag_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           mag_less;
  logic           mag_equal;
  logic    [ 9:0] class_bits;

  // estimate tables
  exp_t           bias;
  exp_t           in_exp;
  logic    [51:0] frac;
  logic    [ 5:0] frac_zeros;
  // the table index is the top of the normalized fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [51:0] norm_frac;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [ 6:0] rec_index;
  logic    [ 6:0] rsqrt_index;
  logic    [ 6:0] rec_value;
  logic    [ 6:0] rsqrt_value;
  exp_t           out_exp;
  // both result exponents fit the double format's field
  /* verilator lint_off UNUSEDSIGNAL */
  exp_t           out_rsqrt_exp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [52:0] out_sig;
  fp_res_t        rec;
  fp_res_t        rsqrt;

  function automatic logic [63:0] pack(logic is32, logic sign, logic [10:0] exp, logic [51:0] sig);
    return is32 ? {32'd0, sign, exp[7:0], sig[51:29]} : {sign, exp[10:0], sig};
  endfunction

  always_comb begin
    a = i_is32 ? {32'd0, i_a[31:0]} : i_a;
    b = i_is32 ? {32'd0, i_b[31:0]} : i_b;
    sign_bit = i_is32 ? 64'h8000_0000 : 64'h8000_0000_0000_0000;
    val_a = fp_unpack(a, i_is32);
    val_b = fp_unpack(b, i_is32);

    // ordering of two non-NaN values
    // by a prefix network, as the compare is the longest path of this stage
    mag_diff = prefix_add(a & ~sign_bit, ~(b & ~sign_bit), 1'b1);
    mag_less = !mag_diff[64];
    mag_equal = (a & ~sign_bit) == (b & ~sign_bit);
    unordered = val_a.nan || val_b.nan;
    equal = !unordered && ((val_a.zero && val_b.zero) || ((a == b)));
    if (val_a.zero && val_b.zero) begin
      less = 1'b0;
    end else if (val_a.sign != val_b.sign) begin
      less = val_a.sign;
    end else if (val_a.sign) begin
      less = !mag_less && !mag_equal;
    end else begin
      less = mag_less;
    end
    less = less && !unordered;
    greater = !unordered && !less && !equal;

    class_bits = '0;
    if (val_a.infinity) begin
      class_bits[val_a.sign?0 : 7] = 1'b1;
    end else if (val_a.zero) begin
      class_bits[val_a.sign?3 : 4] = 1'b1;
    end else if (val_a.sub) begin
      class_bits[val_a.sign?2 : 5] = 1'b1;
    end else if (val_a.snan) begin
      class_bits[8] = 1'b1;
    end else if (val_a.nan) begin
      class_bits[9] = 1'b1;
    end else begin
      class_bits[val_a.sign?1 : 6] = 1'b1;
    end
  end

  // reciprocal and reciprocal square-root estimates
  always_comb begin
    bias = i_is32 ? exp_t'(BIAS32) : exp_t'(BIAS64);
    frac = val_a.sig[51:0];
    // the bit below the fraction stops the count of a zero fraction, which is never subnormal
    frac_zeros = 6'(lead_zeros64({frac, 12'h800}));
    if (val_a.sub) begin
      in_exp = -exp_t'(frac_zeros);
      norm_frac = frac << (frac_zeros + 6'd1);
    end else begin
      in_exp = val_a.exp + bias;
      norm_frac = frac;
    end
    rec_index   = norm_frac[51:45];
    rsqrt_index = {in_exp[0], norm_frac[51:46]};
  end

  aly_fpu_rec7_table u_table (
      .i_rec_index  (rec_index),
      .i_rsqrt_index(rsqrt_index),
      .o_rec        (rec_value),
      .o_rsqrt      (rsqrt_value)
  );

  always_comb begin
    rec.flags = '0;
    out_exp   = exp_t'(2) * bias - exp_t'(1) - in_exp;
    out_sig   = {1'b1, rec_value, 45'd0};
    if (val_a.nan) begin
      rec.value = fp_qnan(i_is32);
      rec.flags[FFLAG_NV] = val_a.snan;
    end else if (val_a.infinity) begin
      rec.value = fp_zero(i_is32, val_a.sign);
    end else if (val_a.zero) begin
      rec.value = fp_inf(i_is32, val_a.sign);
      rec.flags[FFLAG_DZ] = 1'b1;
    end else if (out_exp > exp_t'(2) * bias) begin
      rec.flags[FFLAG_OF] = 1'b1;
      rec.flags[FFLAG_NX] = 1'b1;
      case (i_rm)
        FRM_RNE, FRM_RMM: rec.value = fp_inf(i_is32, val_a.sign);
        FRM_RDN: rec.value = val_a.sign ? fp_inf(i_is32, 1'b1) : fp_max_finite(i_is32, 1'b0);
        FRM_RUP: rec.value = val_a.sign ? fp_max_finite(i_is32, 1'b1) : fp_inf(i_is32, 1'b0);
        default: rec.value = fp_max_finite(i_is32, val_a.sign);
      endcase
    end else if (out_exp <= exp_t'(0)) begin
      out_sig   = out_sig >> (exp_t'(1) - out_exp);
      rec.value = pack(i_is32, val_a.sign, '0, out_sig[51:0]);
    end else begin
      rec.value = pack(i_is32, val_a.sign, out_exp[10:0], out_sig[51:0]);
    end

    rsqrt.flags   = '0;
    out_rsqrt_exp = (exp_t'(3) * bias - exp_t'(1) - in_exp) >>> 1;
    if (val_a.nan) begin
      rsqrt.value = fp_qnan(i_is32);
      rsqrt.flags[FFLAG_NV] = val_a.snan;
    end else if (val_a.zero) begin
      rsqrt.value = fp_inf(i_is32, val_a.sign);
      rsqrt.flags[FFLAG_DZ] = 1'b1;
    end else if (val_a.sign) begin
      rsqrt.value = fp_qnan(i_is32);
      rsqrt.flags[FFLAG_NV] = 1'b1;
    end else if (val_a.infinity) begin
      rsqrt.value = '0;
    end else begin
      rsqrt.value = pack(i_is32, 1'b0, out_rsqrt_exp[10:0], {rsqrt_value, 45'd0});
    end
  end

  // result select
  always_comb begin
    o_res.value = '0;
    o_res.flags = '0;
    o_cmp = 1'b0;
    case (i_func)
      FPU_MIN, FPU_MAX: begin
        o_res.flags[FFLAG_NV] = val_a.snan || val_b.snan;
        if (val_a.nan && val_b.nan) begin
          o_res.value = fp_qnan(i_is32);
        end else if (val_a.nan) begin
          o_res.value = b;
        end else if (val_b.nan) begin
          o_res.value = a;
        end else if (equal) begin
          o_res.value = ((i_func == FPU_MAX) != val_a.sign) ? a : b;
        end else begin
          o_res.value = ((i_func == FPU_MAX) == greater) ? a : b;
        end
      end
      FPU_SGNJ: o_res.value = (a & ~sign_bit) | (b & sign_bit);
      FPU_SGNJN: o_res.value = (a & ~sign_bit) | (~b & sign_bit);
      FPU_SGNJX: o_res.value = a ^ (b & sign_bit);
      FPU_CLASS: o_res.value = 64'(class_bits);
      FPU_MFEQ, FPU_MFNE: begin
        o_res.flags[FFLAG_NV] = val_a.snan || val_b.snan;
        o_cmp = (i_func == FPU_MFEQ) ? equal : !equal;
      end
      FPU_MFLT, FPU_MFLE, FPU_MFGT, FPU_MFGE: begin
        o_res.flags[FFLAG_NV] = unordered;
        case (i_func)
          FPU_MFLT: o_cmp = less;
          FPU_MFLE: o_cmp = less || equal;
          FPU_MFGT: o_cmp = greater;
          default:  o_cmp = greater || equal;
        endcase
      end
      FPU_MERGE: o_res.value = (i_vm || i_mask) ? b : a;
      FPU_MV: o_res.value = b;
      FPU_REC7: o_res = rec;
      FPU_RSQRT7: o_res = rsqrt;
      default: ;
    endcase
  end

  // checked at every evaluation, the unit has no clock of its own
  always_comb begin
    a_class_onehot : assert ($onehot(class_bits));
    a_order_exclusive : assert (!(less && (equal || greater)) && !(equal && greater));
  end

endmodule
