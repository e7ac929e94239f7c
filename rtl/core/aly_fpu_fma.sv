module aly_fpu_fma
  import aly_pkg::*;
  import aly_fpu_pkg::*;
#(
    parameter int unsigned MAN_W = 52
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_valid,
    input  logic    [63:0] i_a,
    input  logic    [63:0] i_b,
    input  logic    [63:0] i_c,
    input  logic           i_a32,
    input  logic           i_b32,
    input  logic           i_c32,
    input  logic           i_res32,
    input  logic           i_neg_prod,
    input  logic           i_neg_add,
    input  logic           i_no_add,
    input  logic    [ 2:0] i_rm,
    output fp_res_t        o_res
);

  localparam int unsigned P = MAN_W + 1;
  localparam int unsigned PROD_W = 2 * P;
  // addend at [3P+2:2P+3] before alignment, one carry bit above
  localparam int unsigned WIN_W = 3 * P + 4;
  localparam int unsigned SUM_W = WIN_W + 2;
  localparam int unsigned CARRY_W = SUM_W - 1;
  localparam int unsigned EXT_W = P + 1;
  localparam int unsigned ALIGN_W = WIN_W + EXT_W;
  localparam int unsigned ADD_POS = 2 * P + 3;
  localparam int unsigned D_MAX = 3 * P + 4;
  localparam int unsigned SHIFT_W = $clog2(WIN_W + 1);
  localparam int unsigned S1_LEVELS = 4;
  localparam int BIAS_NATIVE = (MAN_W == 52) ? BIAS64 : BIAS32;
  // the normalization shift is split: multiples of 8 in stage 4, the rest in stage 5
  localparam int unsigned NORM_W = 64 + 7;

  function automatic int unsigned rows_after(int unsigned rows, int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned l = 0; l < levels; l++) begin
      count = (count / 3) * 2 + (count % 3);
    end
    return count;
  endfunction

  function automatic int unsigned levels_to_two(int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count = (count / 3) * 2 + (count % 3);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned S2_ROWS = rows_after(P, S1_LEVELS);
  localparam int unsigned S2_LEVELS = levels_to_two(S2_ROWS);

  typedef logic signed [EXP_I_W-1:0] exp_t;

  // stage 1: unpack, normalize the factors, partial products
  // subnormals need no flag of their own, the leading bit says it
  /* verilator lint_off UNUSEDSIGNAL */
  fp_val_t               val_a;
  fp_val_t               val_b;
  fp_val_t               val_c;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [      P-1:0] sig_a;
  logic    [      P-1:0] sig_b;
  logic    [      P-1:0] sig_c;
  logic    [        6:0] lz_a;
  logic    [        6:0] lz_b;
  logic    [        6:0] lz_c;
  logic    [      P-1:0] norm_a;
  logic    [      P-1:0] norm_b;
  logic                  prod_sign;
  logic                  add_sign;
  logic                  prod_zero;
  logic                  add_zero;
  exp_t                  prod_min_s1;
  logic    [ PROD_W-1:0] pp_rows            [      P];
  logic    [ PROD_W-1:0] s1_rows            [S2_ROWS];
  logic                  special;
  logic    [       63:0] special_value;
  logic    [        4:0] special_flags;
  logic                  invalid;
  logic                  any_nan;
  logic                  any_snan;
  logic                  prod_inf;
  logic                  add_inf;

  // stage 2
  logic                  s2_valid_r;
  logic    [ PROD_W-1:0] s2_rows_r          [S2_ROWS];
  logic    [      P-1:0] s2_sig_c_r;
  exp_t                  s2_prod_base_r;
  exp_t                  s2_dist_base_r;
  exp_t                  s2_add_base_r;
  exp_t                  s2_dmin_base_r;
  logic    [        6:0] s2_lz_a_r;
  logic    [        6:0] s2_lz_b_r;
  logic    [        6:0] s2_lz_c_r;
  logic                  s2_prod_zero_r;
  logic                  s2_add_zero_r;
  logic                  s2_sub_r;
  logic                  s2_prod_sign_r;
  logic                  s2_add_sign_r;
  logic                  s2_res32_r;
  logic    [        2:0] s2_rm_r;
  logic                  s2_special_r;
  logic    [       63:0] s2_special_value_r;
  logic    [        4:0] s2_special_flags_r;
  logic    [ PROD_W-1:0] s2_rows            [      2];
  exp_t                  prod_exp;
  exp_t                  add_exp;
  exp_t                  prod_min;
  logic    [        7:0] lz_ab;
  exp_t                  distance;
  exp_t                  distance_raw;
  exp_t                  distance_min;
  logic                  clamp;
  logic                  add_top;
  logic    [SHIFT_W-1:0] align;
  exp_t                  base_exp;
  logic    [ALIGN_W-1:0] aligned;
  logic    [  SUM_W-1:0] addend_row;
  logic    [  SUM_W-1:0] csa_a;
  logic    [  SUM_W-1:0] csa_b;
  logic    [  SUM_W-1:0] csa_sum;
  logic    [  SUM_W-1:0] csa_carry;

  // stage 3
  logic                  s3_valid_r;
  logic    [  SUM_W-1:0] s3_half_r;
  logic    [CARRY_W-1:0] s3_gen_r;
  logic                  s3_sticky_r;
  logic                  s3_sub_r;
  logic                  s3_prod_sign_r;
  logic                  s3_add_sign_r;
  exp_t                  s3_base_r;
  logic                  s3_res32_r;
  logic    [        2:0] s3_rm_r;
  logic                  s3_special_r;
  logic    [       63:0] s3_special_value_r;
  logic    [        4:0] s3_special_flags_r;
  exp_t                  top_exp;
  logic    [CARRY_W-1:0] group_gen;
  logic    [CARRY_W-1:0] group_prop;
  logic    [  SUM_W-1:0] carry_plain;
  logic    [  SUM_W-1:0] carry_in;
  logic    [  SUM_W-1:0] total_sel;
  logic                  negative;
  logic    [  WIN_W-1:0] magnitude;

  // stage 4
  logic                  s4_valid_r;
  logic    [  WIN_W-1:0] s4_mag_r;
  logic                  s4_sticky_r;
  logic                  s4_sign_r;
  logic                  s4_sub_r;
  exp_t                  s4_top_r;
  logic    [  WIN_W-1:0] s4_floor_r;
  logic                  s4_res32_r;
  logic    [        2:0] s4_rm_r;
  logic                  s4_special_r;
  logic    [       63:0] s4_special_value_r;
  logic    [        4:0] s4_special_flags_r;
  logic    [ NORM_W-1:0] coarse;
  logic    [        2:0] fine;
  exp_t                  norm_exp;
  logic                  norm_sticky;

  // stage 5
  logic    [ NORM_W-1:0] s5_coarse_r;
  logic    [        2:0] s5_fine_r;
  logic                  s5_sign_r;
  exp_t                  s5_exp_r;
  logic                  s5_sticky_r;
  logic    [ NORM_W-1:0] fine_shifted;
  fp_raw_t               s5_raw;
  logic                  s5_zero_r;
  logic                  s5_zero_sign_r;
  logic                  s5_res32_r;
  logic    [        2:0] s5_rm_r;
  logic                  s5_special_r;
  logic    [       63:0] s5_special_value_r;
  logic    [        4:0] s5_special_flags_r;
  fp_res_t               rounded;

  // by the tree of the package, with a stop bit below the significand so zero counts as P
  function automatic logic [6:0] lzc_sig(logic [P-1:0] value);
    return lead_zeros64({value, 1'b1, (63 - P)'(0)});
  endfunction

  function automatic exp_t min_product(logic res32);
    return (res32 ? exp_t'(-149) : exp_t'(1 - BIAS_NATIVE - int'(MAN_W))) - exp_t'(2 * P + 3);
  endfunction

  always_comb begin
    val_a = fp_unpack(i_a, i_a32);
    val_b = fp_unpack(i_b, i_b32);
    val_c = fp_unpack(i_c, i_c32);
    sig_a = val_a.sig[52-:P];
    sig_b = val_b.sig[52-:P];
    sig_c = val_c.sig[52-:P];
    lz_a = lzc_sig(sig_a);
    lz_b = lzc_sig(sig_b);
    norm_a = sig_a << lz_a;
    norm_b = sig_b << lz_b;
    // a single addend of a widening op can be subnormal in its own format only, so it is
    // normalized; a native addend stays as it is to keep the window above the smallest exponent
    lz_c = (i_c32 && !i_res32) ? lzc_sig(sig_c) : '0;

    prod_sign = val_a.sign ^ val_b.sign ^ i_neg_prod;
    prod_min_s1 = min_product(i_res32);
    add_sign = i_no_add ? prod_sign : (val_c.sign ^ i_neg_add);
    prod_zero = val_a.zero || val_b.zero;
    add_zero = i_no_add || val_c.zero;

    for (int unsigned r = 0; r < P; r++) begin
      pp_rows[r] = norm_b[r] ? (PROD_W'(norm_a) << r) : '0;
    end

    // specials
    invalid = (val_a.infinity && val_b.zero) || (val_a.zero && val_b.infinity);
    any_nan = val_a.nan || val_b.nan || (!i_no_add && val_c.nan);
    any_snan = val_a.snan || val_b.snan || (!i_no_add && val_c.snan);
    prod_inf = val_a.infinity || val_b.infinity;
    add_inf = !i_no_add && val_c.infinity;
    special = 1'b1;
    special_flags = '0;
    special_value = fp_qnan(i_res32);
    if (invalid || any_nan) begin
      special_flags[FFLAG_NV] = invalid || any_snan;
    end else if (prod_inf && add_inf && (prod_sign != add_sign)) begin
      special_flags[FFLAG_NV] = 1'b1;
    end else if (prod_inf) begin
      special_value = fp_inf(i_res32, prod_sign);
    end else if (add_inf) begin
      special_value = fp_inf(i_res32, add_sign);
    end else if (prod_zero && add_zero) begin
      special_value = fp_zero(i_res32, (prod_sign == add_sign) ? prod_sign : (i_rm == FRM_RDN));
    end else begin
      special = 1'b0;
    end
  end

  aly_mul_tree #(
      .WIDTH   (PROD_W),
      .IN_ROWS (P),
      .LEVELS  (S1_LEVELS),
      .OUT_ROWS(S2_ROWS)
  ) u_tree_s1 (
      .i_rows(pp_rows),
      .i_kill('0),
      .o_rows(s1_rows)
  );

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
      s2_rows_r <= s1_rows;
      s2_sig_c_r <= add_zero ? '0 : (sig_c << lz_c);
      s2_prod_base_r <= val_a.exp + val_b.exp - exp_t'(2 * MAN_W);
      s2_dist_base_r <= exp_t'(ADD_POS) + val_a.exp + val_b.exp - exp_t'(2 * MAN_W) - val_c.exp +
          exp_t'(MAN_W);
      s2_add_base_r <= val_c.exp - exp_t'(MAN_W);
      s2_dmin_base_r <= exp_t'(ADD_POS) + prod_min_s1 - val_c.exp + exp_t'(MAN_W);
      s2_lz_a_r <= lz_a;
      s2_lz_b_r <= lz_b;
      s2_lz_c_r <= lz_c;
      s2_prod_zero_r <= prod_zero;
      s2_add_zero_r <= add_zero;
      s2_sub_r <= prod_sign != add_sign;
      s2_prod_sign_r <= prod_sign;
      s2_add_sign_r <= add_sign;
      s2_res32_r <= i_res32;
      s2_rm_r <= i_rm;
      s2_special_r <= special;
      s2_special_value_r <= special_value;
      s2_special_flags_r <= special_flags;
    end
  end

  // stage 2: finish the tree, align the addend and merge it in carry-save form
  aly_mul_tree #(
      .WIDTH   (PROD_W),
      .IN_ROWS (S2_ROWS),
      .LEVELS  (S2_LEVELS),
      .OUT_ROWS(2)
  ) u_tree_s2 (
      .i_rows(s2_rows_r),
      .i_kill('0),
      .o_rows(s2_rows)
  );

  // exponents of bit 0 of the product and of the addend; the sums of the fields come from
  // stage 1 and only the leading zeros are taken off here
  // a product far below the smallest subnormal only counts as sticky, so its exponent is
  // clamped to keep the normalization shift inside the window; the clamped product stays
  // below the guard bit of the tininess check as well
  // the distance is summed for the product exponent and for the clamp at once, so the clamp
  // does not wait for the product exponent
  always_comb begin
    lz_ab = {1'b0, s2_lz_a_r} + {1'b0, s2_lz_b_r};
    prod_exp = s2_prod_base_r - exp_t'(lz_ab);
    add_exp = s2_add_base_r - exp_t'(s2_lz_c_r);
    prod_min = min_product(s2_res32_r);
    clamp = prod_exp < prod_min;
    distance_raw = s2_dist_base_r - exp_t'(lz_ab) + exp_t'(s2_lz_c_r);
    distance_min = s2_dmin_base_r + exp_t'(s2_lz_c_r);
    if (clamp) begin
      prod_exp = prod_min;
      distance = distance_min;
    end else begin
      distance = distance_raw;
    end

    add_top = !s2_add_zero_r && (s2_prod_zero_r || (distance < exp_t'(0)));
    if (s2_add_zero_r) begin
      align = SHIFT_W'(D_MAX);
      base_exp = prod_exp;
    end else if (add_top) begin
      align = '0;
      base_exp = add_exp - exp_t'(ADD_POS);
    end else begin
      align = (distance > exp_t'(D_MAX)) ? SHIFT_W'(D_MAX) : SHIFT_W'(distance);
      base_exp = prod_exp;
    end
  end

  always_comb begin
    aligned = {1'b0, s2_sig_c_r, (ALIGN_W - P - 1)'(0)} >> align;
    addend_row = SUM_W'(aligned[ALIGN_W-1-:WIN_W]);
    if (s2_sub_r) begin
      addend_row = ~addend_row;
    end
    csa_a = SUM_W'(s2_rows[0]);
    csa_b = SUM_W'(s2_rows[1]);
    csa_sum = csa_a ^ csa_b ^ addend_row;
    csa_carry = {
      (csa_a[SUM_W-2:0] & csa_b[SUM_W-2:0]) | (csa_a[SUM_W-2:0] & addend_row[SUM_W-2:0]) |
                 (csa_b[SUM_W-2:0] & addend_row[SUM_W-2:0]),
      1'b0
    };
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_half_r <= csa_sum ^ csa_carry;
      s3_gen_r <= csa_sum[CARRY_W-1:0] & csa_carry[CARRY_W-1:0];
      s3_sticky_r <= aligned[EXT_W-1:0] != '0;
      s3_sub_r <= s2_sub_r;
      s3_prod_sign_r <= s2_prod_sign_r;
      s3_add_sign_r <= s2_add_sign_r;
      s3_base_r <= base_exp;
      s3_res32_r <= s2_res32_r;
      s3_rm_r <= s2_rm_r;
      s3_special_r <= s2_special_r;
      s3_special_value_r <= s2_special_value_r;
      s3_special_flags_r <= s2_special_flags_r;
    end
  end

  // group generate and propagate of the carry-save pair by a prefix network
  function automatic logic [2*CARRY_W-1:0] carries(logic [CARRY_W-1:0] gen,
                                                   logic [CARRY_W-1:0] prop);
    logic [CARRY_W-1:0] g;
    logic [CARRY_W-1:0] p;
    logic [CARRY_W-1:0] g_prev;
    logic [CARRY_W-1:0] p_prev;
    g = gen;
    p = prop;
    for (int unsigned d = 1; d < CARRY_W; d = d * 2) begin
      g_prev = g;
      p_prev = p;
      for (int unsigned i = d; i < CARRY_W; i++) begin
        g[i] = g_prev[i] || (p_prev[i] && g_prev[i-d]);
        p[i] = p_prev[i] && p_prev[i-d];
      end
    end
    return {g, p};
  endfunction

  // stage 3: carry-propagate add; for a subtraction the addend was inverted, and the
  // missing +1 is skipped when addend bits fell below the window. A negative result always
  // has that +1, because an addend with bits below the window is far smaller than the
  // product. Its magnitude is then the complement of the sum without the +1.
  always_comb begin
    top_exp = s3_base_r + exp_t'(WIN_W - 1) + (s3_res32_r ? exp_t'(BIAS32) : exp_t'(BIAS_NATIVE));
    {group_gen, group_prop} = carries(s3_gen_r, s3_half_r[CARRY_W-1:0]);
    carry_plain = {group_gen, 1'b0};
    carry_in = carry_plain;
    if (s3_sub_r && !s3_sticky_r) begin
      carry_in = carry_plain | {group_prop, 1'b1};
    end
    total_sel = s3_half_r ^ carry_in;
    negative  = s3_sub_r && total_sel[SUM_W-1];
    magnitude = negative ? ~(s3_half_r[WIN_W-1:0] ^ carry_plain[WIN_W-1:0]) : total_sel[WIN_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_mag_r <= magnitude;
      s4_sticky_r <= s3_sticky_r;
      s4_sign_r <= negative ? s3_add_sign_r : s3_prod_sign_r;
      s4_sub_r <= s3_sub_r;
      s4_top_r <= top_exp;
      s4_floor_r <= {1'b1, (WIN_W - 1)'(0)} >> (top_exp - exp_t'(1));
      s4_res32_r <= s3_res32_r;
      s4_rm_r <= s3_rm_r;
      s4_special_r <= s3_special_r;
      s4_special_value_r <= s3_special_value_r;
      s4_special_flags_r <= s3_special_flags_r;
    end
  end

  // stage 4: leading-zero count and normalization, stopped at the smallest exponent
  aly_fpu_norm #(
      .WIDTH (WIN_W),
      .KEEP_W(NORM_W)
  ) u_norm (
      .i_mag    (s4_mag_r),
      .i_top_exp(s4_top_r),
      .i_floor  (s4_floor_r),
      .i_sticky (s4_sticky_r),
      .o_coarse (coarse),
      .o_fine   (fine),
      .o_exp    (norm_exp),
      .o_sticky (norm_sticky)
  );

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_coarse_r <= coarse;
      s5_fine_r <= fine;
      s5_sign_r <= s4_sign_r;
      s5_exp_r <= norm_exp;
      s5_sticky_r <= norm_sticky;
      s5_zero_r <= (s4_mag_r == '0) && !s4_sticky_r;
      s5_zero_sign_r <= s4_sub_r ? (s4_rm_r == FRM_RDN) : s4_sign_r;
      s5_res32_r <= s4_res32_r;
      s5_rm_r <= s4_rm_r;
      s5_special_r <= s4_special_r;
      s5_special_value_r <= s4_special_value_r;
      s5_special_flags_r <= s4_special_flags_r;
    end
  end

  // stage 5: last three places of the normalization, round and pick the result
  always_comb begin
    fine_shifted = s5_coarse_r << s5_fine_r;
    s5_raw.sign = s5_sign_r;
    s5_raw.exp = s5_exp_r;
    s5_raw.sig = fine_shifted[NORM_W-1-:64];
    s5_raw.sticky = s5_sticky_r || (fine_shifted[NORM_W-65:0] != '0);
    rounded = fp_round(s5_raw, s5_rm_r, s5_res32_r, 1'b0);
    if (s5_special_r) begin
      o_res.value = s5_special_value_r;
      o_res.flags = s5_special_flags_r;
    end else if (s5_zero_r) begin
      o_res.value = fp_zero(s5_res32_r, s5_zero_sign_r);
      o_res.flags = '0;
    end else begin
      o_res = rounded;
    end
  end

  a_window_headroom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r |-> (s4_top_r >= exp_t'(1)));
  a_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && !s3_sub_r |-> !total_sel[SUM_W-1] && !total_sel[SUM_W-2]);
  a_negative_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r && negative |-> !s3_sticky_r);

endmodule
