package aly_fpu_pkg;

  import aly_pkg::*;

  // signed exponent wide enough for every intermediate of both formats
  localparam int unsigned EXP_I_W = 14;

  localparam logic [63:0] QNAN64 = 64'h7ff8_0000_0000_0000;
  localparam logic [63:0] QNAN32 = 64'h0000_0000_7fc0_0000;
  localparam logic [63:0] ONE64 = 64'h3ff0_0000_0000_0000;
  localparam logic [63:0] ONE32 = 64'h0000_0000_3f80_0000;

  localparam int BIAS64 = 1023;
  localparam int BIAS32 = 127;

  // one operand taken apart; sig holds the leading bit at 52, FP32 fractions sit at the top
  typedef struct packed {
    logic                      sign;
    logic signed [EXP_I_W-1:0] exp;
    logic [52:0]               sig;
    logic                      zero;
    logic                      sub;
    logic                      infinity;
    logic                      nan;
    logic                      snan;
  } fp_val_t;

  typedef struct packed {
    logic [63:0] value;
    logic [4:0]  flags;
  } fp_res_t;

  // rounding input: value = sig * 2^(exp - bias - 63), sticky below sig
  typedef struct packed {
    logic                      sign;
    logic signed [EXP_I_W-1:0] exp;
    logic [63:0]               sig;
    logic                      sticky;
  } fp_raw_t;

  function automatic fp_val_t fp_unpack(logic [63:0] value, logic is32);
    fp_val_t v;
    logic [10:0] e;
    logic [51:0] f;
    logic emax;
    if (is32) begin
      e = {3'b000, value[30:23]};
      f = {value[22:0], 29'd0};
      v.sign = value[31];
      emax = &value[30:23];
      v.exp = (e == '0) ? EXP_I_W'(1 - BIAS32) : EXP_I_W'($signed({3'b000, e}) - BIAS32);
    end else begin
      e = value[62:52];
      f = value[51:0];
      v.sign = value[63];
      emax = &value[62:52];
      v.exp = (e == '0) ? EXP_I_W'(1 - BIAS64) : EXP_I_W'($signed({3'b000, e}) - BIAS64);
    end
    v.sig = {e != '0, f};
    v.zero = (e == '0) && (f == '0);
    v.sub = (e == '0) && (f != '0);
    v.infinity = emax && (f == '0);
    v.nan = emax && (f != '0);
    v.snan = emax && (f != '0) && !f[51];
    return v;
  endfunction

  function automatic logic [63:0] fp_qnan(logic is32);
    return is32 ? QNAN32 : QNAN64;
  endfunction

  function automatic logic [63:0] fp_inf(logic is32, logic sign);
    return is32 ? {32'd0, sign, 8'hff, 23'd0} : {sign, 11'h7ff, 52'd0};
  endfunction

  function automatic logic [63:0] fp_zero(logic is32, logic sign);
    return is32 ? {32'd0, sign, 31'd0} : {sign, 63'd0};
  endfunction

  function automatic logic [63:0] fp_max_finite(logic is32, logic sign);
    return is32 ? {32'd0, sign, 8'hfe, {23{1'b1}}} : {sign, 11'h7fe, {52{1'b1}}};
  endfunction

  function automatic logic [6:0] lzc64(logic [63:0] value);
    logic [6:0] count;
    count = 7'd64;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) begin
        count = 7'(63 - i);
      end
    end
    return count;
  endfunction

  // exponent difference by a prefix network, as a ripple borrow would follow the count
  function automatic logic signed [EXP_I_W-1:0] exp_minus(logic signed [EXP_I_W-1:0] a,
                                                          logic [EXP_I_W-1:0] b);
    logic [EXP_I_W-1:0] g;
    logic [EXP_I_W-1:0] p;
    logic [EXP_I_W-1:0] g_prev;
    logic [EXP_I_W-1:0] p_prev;
    logic [EXP_I_W-1:0] half;
    half = a ^ ~b;
    g = a & ~b;
    p = half;
    for (int unsigned d = 1; d < EXP_I_W; d = d * 2) begin
      g_prev = g;
      p_prev = p;
      for (int unsigned i = d; i < EXP_I_W; i++) begin
        g[i] = g_prev[i] || (p_prev[i] && g_prev[i-d]);
        p[i] = p_prev[i] && p_prev[i-d];
      end
    end
    return half ^ {g[EXP_I_W-2:0] | p[EXP_I_W-2:0], 1'b1};
  endfunction

  // leading zeros by a tree of halves, zero counted as 64
  function automatic logic [6:0] lead_zeros64(logic [63:0] value);
    logic [63:0]      found;
    logic [63:0][6:0] count;
    found = value;
    count = '0;
    for (int unsigned level = 0; level < 6; level++) begin
      for (int unsigned n = 0; n < (64 >> (level + 1)); n++) begin
        if (found[2*n+1]) begin
          count[n] = count[2*n+1];
        end else begin
          count[n] = count[2*n];
          count[n][level] = 1'b1;
        end
        found[n] = found[2*n+1] || found[2*n];
      end
    end
    return found[0] ? count[0] : 7'd64;
  endfunction

  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic guard, logic rest);
    logic up;
    case (rm)
      FRM_RNE: up = guard && (rest || lsb);
      FRM_RDN: up = sign && (guard || rest);
      FRM_RUP: up = !sign && (guard || rest);
      FRM_RMM: up = guard;
      default: up = 1'b0;
    endcase
    return up;
  endfunction

  // increment by a tree of ANDs, because a running carry would chain through all 63 bits
  function automatic logic [62:0] fp_increment(logic [62:0] value, logic up);
    logic [62:0] ones;
    ones = value;
    for (int unsigned d = 1; d < 63; d = d * 2) begin
      ones = ones & ((ones << d) | ((63'(1) << d) - 63'(1)));
    end
    return value ^ ({ones[61:0], 1'b1} & {63{up}});
  endfunction

  // round and pack; exp >= 1, and exp == 1 with sig[63] clear is the subnormal range
  function automatic fp_res_t fp_round(fp_raw_t raw, logic [2:0] rm, logic is32, logic odd);
    fp_res_t res;
    logic [51:0] kept;
    logic guard;
    logic rest;
    logic all_ones;
    logic guard_next;
    logic rest_next;
    logic lsb_next;
    logic inexact;
    logic up;
    logic tiny;
    logic overflow;
    logic to_inf;
    logic [EXP_I_W-1:0] exp_field;
    logic [62:0] packed_mag;
    logic [62:0] rounded;
    logic carry_out;

    if (is32) begin
      kept = {29'd0, raw.sig[62:40]};
      guard = raw.sig[39];
      rest = (raw.sig[38:0] != '0) || raw.sticky;
      all_ones = &raw.sig[62:39];
      lsb_next = raw.sig[39];
      guard_next = raw.sig[38];
      rest_next = (raw.sig[37:0] != '0) || raw.sticky;
    end else begin
      kept = raw.sig[62:11];
      guard = raw.sig[10];
      rest = (raw.sig[9:0] != '0) || raw.sticky;
      all_ones = &raw.sig[62:10];
      lsb_next = raw.sig[10];
      guard_next = raw.sig[9];
      rest_next = (raw.sig[8:0] != '0) || raw.sticky;
    end

    inexact = guard || rest;
    up = !odd && round_up(rm, raw.sign, kept[0], guard, rest);
    // tiny unless rounding at full precision would carry into the smallest normal
    tiny = !raw.sig[63] &&
        !(all_ones && !odd && round_up(rm, raw.sign, lsb_next, guard_next, rest_next));

    exp_field = raw.sig[63] ? raw.exp : '0;
    if (is32) begin
      packed_mag = 63'({exp_field, kept[22:0]});
    end else begin
      packed_mag = 63'({exp_field, kept});
    end
    rounded = fp_increment(packed_mag, up);
    if (odd && inexact) begin
      rounded[0] = 1'b1;
    end

    // overflow from the exponent before rounding and the carry out of the fraction, so it
    // does not wait for the increment
    carry_out = up && (is32 ? (&kept[22:0]) : (&kept));
    if (is32) begin
      overflow = (exp_field >= EXP_I_W'(255)) || ((exp_field == EXP_I_W'(254)) && carry_out);
    end else begin
      overflow = (exp_field >= EXP_I_W'(2047)) || ((exp_field == EXP_I_W'(2046)) && carry_out);
    end

    case (rm)
      FRM_RNE, FRM_RMM: to_inf = !odd;
      FRM_RDN: to_inf = !odd && raw.sign;
      FRM_RUP: to_inf = !odd && !raw.sign;
      default: to_inf = 1'b0;
    endcase

    res.flags = '0;
    if (overflow) begin
      res.value = to_inf ? fp_inf(is32, raw.sign) : fp_max_finite(is32, raw.sign);
      res.flags[FFLAG_OF] = 1'b1;
      res.flags[FFLAG_NX] = 1'b1;
    end else begin
      if (is32) begin
        res.value = {32'd0, raw.sign, rounded[30:0]};
      end else begin
        res.value = {raw.sign, rounded[62:0]};
      end
      res.flags[FFLAG_NX] = inexact;
      res.flags[FFLAG_UF] = inexact && tiny;
    end
    return res;
  endfunction

endpackage
