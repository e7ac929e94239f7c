#include "aly_softfp.h"

#include <algorithm>

namespace aly::fp {
namespace {

using u128 = unsigned __int128;

struct Wide {
  uint64_t limb[4] = {0, 0, 0, 0};

  static Wide of(u128 value) {
    Wide w;
    w.limb[0] = static_cast<uint64_t>(value);
    w.limb[1] = static_cast<uint64_t>(value >> 64);
    return w;
  }

  bool zero() const { return (limb[0] | limb[1] | limb[2] | limb[3]) == 0; }

  int bits() const {
    for (int i = 3; i >= 0; --i) {
      if (limb[i]) return i * 64 + 64 - __builtin_clzll(limb[i]);
    }
    return 0;
  }

  bool bit(int n) const {
    if (n < 0 || n >= 256) return false;
    return (limb[n / 64] >> (n % 64)) & 1;
  }

  // any bit below position n set
  bool any_below(int n) const {
    if (n <= 0) return false;
    if (n >= 256) return !zero();
    for (int i = 0; i < n / 64; ++i) {
      if (limb[i]) return true;
    }
    int rest = n % 64;
    return rest && (limb[n / 64] & ((1ull << rest) - 1));
  }

  Wide shl(int n) const {
    Wide r;
    if (n >= 256) return r;
    int words = n / 64, shift = n % 64;
    for (int i = 3; i >= words; --i) {
      uint64_t v = limb[i - words] << shift;
      if (shift && i - words - 1 >= 0) v |= limb[i - words - 1] >> (64 - shift);
      r.limb[i] = v;
    }
    return r;
  }

  Wide shr(int n) const {
    Wide r;
    if (n >= 256) return r;
    int words = n / 64, shift = n % 64;
    for (int i = 0; i + words < 4; ++i) {
      uint64_t v = limb[i + words] >> shift;
      if (shift && i + words + 1 < 4) v |= limb[i + words + 1] << (64 - shift);
      r.limb[i] = v;
    }
    return r;
  }

  Wide add(const Wide& o) const {
    Wide r;
    unsigned carry = 0;
    for (int i = 0; i < 4; ++i) {
      u128 s = static_cast<u128>(limb[i]) + o.limb[i] + carry;
      r.limb[i] = static_cast<uint64_t>(s);
      carry = static_cast<unsigned>(s >> 64);
    }
    return r;
  }

  Wide sub(const Wide& o) const {
    Wide r;
    unsigned borrow = 0;
    for (int i = 0; i < 4; ++i) {
      u128 d = static_cast<u128>(limb[i]) - o.limb[i] - borrow;
      r.limb[i] = static_cast<uint64_t>(d);
      borrow = (d >> 64) ? 1 : 0;
    }
    return r;
  }

  int cmp(const Wide& o) const {
    for (int i = 3; i >= 0; --i) {
      if (limb[i] != o.limb[i]) return limb[i] < o.limb[i] ? -1 : 1;
    }
    return 0;
  }
};

enum Kind { kZero, kFinite, kInf, kQnan, kSnan };

struct Value {
  bool sign = false;
  Kind kind = kZero;
  uint64_t sig = 0;  // value = sig * 2^exp
  int exp = 0;
};

struct Exact {
  bool sign = false;
  Wide mag;
  int exp = 0;
  bool sticky = false;
};

int bias(Format f) { return (1 << (f.exp_bits - 1)) - 1; }
uint64_t frac_mask(Format f) { return (1ull << f.frac_bits) - 1; }
uint64_t exp_max(Format f) { return (1ull << f.exp_bits) - 1; }
uint64_t sign_bit(Format f) { return 1ull << (f.exp_bits + f.frac_bits); }
uint64_t width_mask(Format f) {
  int w = f.exp_bits + f.frac_bits + 1;
  return w == 64 ? ~0ull : (1ull << w) - 1;
}

Value unpack(Format f, uint64_t bits) {
  Value v;
  bits &= width_mask(f);
  v.sign = (bits & sign_bit(f)) != 0;
  uint64_t e = (bits >> f.frac_bits) & exp_max(f);
  uint64_t frac = bits & frac_mask(f);
  if (e == exp_max(f)) {
    if (frac == 0) {
      v.kind = kInf;
    } else {
      v.kind = ((frac >> (f.frac_bits - 1)) & 1) ? kQnan : kSnan;
    }
  } else if (e == 0) {
    if (frac == 0) {
      v.kind = kZero;
    } else {
      v.kind = kFinite;
      v.sig = frac;
      v.exp = 1 - bias(f) - f.frac_bits;
    }
  } else {
    v.kind = kFinite;
    v.sig = frac | (1ull << f.frac_bits);
    v.exp = static_cast<int>(e) - bias(f) - f.frac_bits;
  }
  return v;
}

uint64_t pack_inf(Format f, bool sign) {
  return (sign ? sign_bit(f) : 0) | (exp_max(f) << f.frac_bits);
}
uint64_t pack_zero(Format f, bool sign) { return sign ? sign_bit(f) : 0; }
uint64_t pack_max_finite(Format f, bool sign) {
  return (sign ? sign_bit(f) : 0) | ((exp_max(f) - 1) << f.frac_bits) | frac_mask(f);
}

bool is_nan_kind(const Value& v) { return v.kind == kQnan || v.kind == kSnan; }

// magnitude m * 2^-shift rounded to an integer
uint64_t round_shift(const Wide& m, bool sticky, int shift, int rm, bool sign, bool& inexact) {
  uint64_t q;
  bool guard, rest;
  if (shift <= 0) {
    q = m.shl(-shift).limb[0];
    guard = false;
    rest = sticky;
  } else {
    q = m.shr(shift).limb[0];
    guard = m.bit(shift - 1);
    rest = m.any_below(shift - 1) || sticky;
  }
  inexact = guard || rest;
  bool increment = false;
  switch (rm) {
    case kRne: increment = guard && (rest || (q & 1)); break;
    case kRtz: break;
    case kRdn: increment = inexact && sign; break;
    case kRup: increment = inexact && !sign; break;
    case kRmm: increment = guard; break;
    case kRod:
      if (inexact) q |= 1;
      break;
    default: break;
  }
  return q + (increment ? 1 : 0);
}

uint64_t round_pack(Format f, const Exact& x, int rm, uint8_t& flags) {
  int p = f.frac_bits + 1;
  int emin = 1 - bias(f);
  int qmin = emin - f.frac_bits;
  int n = x.mag.bits();
  int lead = x.exp + n - 1;
  int shift = std::max(n - p, qmin - x.exp);
  bool inexact = false;
  uint64_t q = round_shift(x.mag, x.sticky, shift, rm, x.sign, inexact);
  int lsb_exp = x.exp + shift;
  if (q >> p) {
    q >>= 1;
    ++lsb_exp;
  }
  if (lead < emin && inexact) {
    bool unused;
    uint64_t q2 = round_shift(x.mag, x.sticky, n - p, rm, x.sign, unused);
    bool tiny = !((q2 >> p) && lead + 1 >= emin);
    if (tiny) flags |= kUf;
  }
  if (inexact) flags |= kNx;
  uint64_t sign = x.sign ? sign_bit(f) : 0;
  if (q >> (p - 1)) {
    int64_t biased = static_cast<int64_t>(lsb_exp) + f.frac_bits + bias(f);
    if (biased >= static_cast<int64_t>(exp_max(f))) {
      flags |= kOf | kNx;
      bool to_inf = false;
      switch (rm) {
        case kRne:
        case kRmm: to_inf = true; break;
        case kRdn: to_inf = x.sign; break;
        case kRup: to_inf = !x.sign; break;
        default: break;
      }
      return to_inf ? pack_inf(f, x.sign) : pack_max_finite(f, x.sign);
    }
    return sign | (static_cast<uint64_t>(biased) << f.frac_bits) | (q & frac_mask(f));
  }
  return sign | q;
}

// exact sum of two signed magnitudes, either may be zero
Exact add_exact(Exact a, Exact b) {
  if (a.mag.zero()) return b;
  if (b.mag.zero()) return a;
  int lead_a = a.exp + a.mag.bits() - 1;
  int lead_b = b.exp + b.mag.bits() - 1;
  if (lead_b > lead_a) std::swap(a, b);
  constexpr int kTop = 200;
  int up = kTop - a.mag.bits();
  a.mag = a.mag.shl(up);
  a.exp -= up;
  int d = b.exp - a.exp;
  bool sticky = false;
  if (d >= 0) {
    b.mag = b.mag.shl(d);
  } else {
    sticky = b.mag.any_below(-d);
    b.mag = b.mag.shr(-d);
  }
  Exact r;
  r.exp = a.exp;
  r.sticky = sticky;
  if (a.sign == b.sign) {
    r.sign = a.sign;
    r.mag = a.mag.add(b.mag);
  } else if (sticky) {
    r.sign = a.sign;
    r.mag = a.mag.sub(b.mag).sub(Wide::of(1));
  } else {
    int c = a.mag.cmp(b.mag);
    if (c >= 0) {
      r.sign = a.sign;
      r.mag = a.mag.sub(b.mag);
    } else {
      r.sign = b.sign;
      r.mag = b.mag.sub(a.mag);
    }
  }
  return r;
}

Exact exact_of(const Value& v) {
  Exact e;
  e.sign = v.sign;
  e.mag = Wide::of(v.sig);
  e.exp = v.exp;
  return e;
}

u128 isqrt(u128 n, bool& exact) {
  u128 root = 0;
  u128 bit = static_cast<u128>(1) << 126;
  u128 rem = n;
  while (bit > rem) bit >>= 2;
  while (bit) {
    if (rem >= root + bit) {
      rem -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  exact = rem == 0;
  return root;
}

uint64_t nan_result(Format f, bool signaling, uint8_t& flags) {
  if (signaling) flags |= kNv;
  return canonical_nan(f);
}

}  // namespace

uint64_t canonical_nan(Format f) {
  return (exp_max(f) << f.frac_bits) | (1ull << (f.frac_bits - 1));
}

bool is_nan(Format f, uint64_t a) { return is_nan_kind(unpack(f, a)); }

bool is_signaling(Format f, uint64_t a) { return unpack(f, a).kind == kSnan; }

uint64_t add(Format f, uint64_t a, uint64_t b, int rm, uint8_t& flags) {
  Value x = unpack(f, a), y = unpack(f, b);
  if (is_nan_kind(x) || is_nan_kind(y)) {
    return nan_result(f, x.kind == kSnan || y.kind == kSnan, flags);
  }
  if (x.kind == kInf && y.kind == kInf) {
    if (x.sign != y.sign) return nan_result(f, true, flags);
    return pack_inf(f, x.sign);
  }
  if (x.kind == kInf) return pack_inf(f, x.sign);
  if (y.kind == kInf) return pack_inf(f, y.sign);
  if (x.kind == kZero && y.kind == kZero) {
    bool sign = x.sign == y.sign ? x.sign : rm == kRdn;
    return pack_zero(f, sign);
  }
  Exact s = add_exact(exact_of(x), exact_of(y));
  if (s.mag.zero() && !s.sticky) return pack_zero(f, rm == kRdn);
  return round_pack(f, s, rm, flags);
}

uint64_t sub(Format f, uint64_t a, uint64_t b, int rm, uint8_t& flags) {
  return add(f, a, b ^ sign_bit(f), rm, flags);
}

uint64_t mul(Format f, uint64_t a, uint64_t b, int rm, uint8_t& flags) {
  Value x = unpack(f, a), y = unpack(f, b);
  if (is_nan_kind(x) || is_nan_kind(y)) {
    return nan_result(f, x.kind == kSnan || y.kind == kSnan, flags);
  }
  bool sign = x.sign != y.sign;
  if ((x.kind == kInf && y.kind == kZero) || (x.kind == kZero && y.kind == kInf)) {
    return nan_result(f, true, flags);
  }
  if (x.kind == kInf || y.kind == kInf) return pack_inf(f, sign);
  if (x.kind == kZero || y.kind == kZero) return pack_zero(f, sign);
  Exact p;
  p.sign = sign;
  p.mag = Wide::of(static_cast<u128>(x.sig) * y.sig);
  p.exp = x.exp + y.exp;
  return round_pack(f, p, rm, flags);
}

uint64_t fma(Format f, uint64_t a, uint64_t b, uint64_t c, int rm, uint8_t& flags) {
  Value x = unpack(f, a), y = unpack(f, b), z = unpack(f, c);
  if (x.kind == kSnan || y.kind == kSnan || z.kind == kSnan) flags |= kNv;
  if ((x.kind == kInf && y.kind == kZero) || (x.kind == kZero && y.kind == kInf)) {
    flags |= kNv;
    return canonical_nan(f);
  }
  if (is_nan_kind(x) || is_nan_kind(y) || is_nan_kind(z)) return canonical_nan(f);
  bool product_sign = x.sign != y.sign;
  if (x.kind == kInf || y.kind == kInf) {
    if (z.kind == kInf && z.sign != product_sign) return nan_result(f, true, flags);
    return pack_inf(f, product_sign);
  }
  if (z.kind == kInf) return pack_inf(f, z.sign);
  if (x.kind == kZero || y.kind == kZero) {
    if (z.kind == kZero) {
      bool sign = product_sign == z.sign ? z.sign : rm == kRdn;
      return pack_zero(f, sign);
    }
    return c & width_mask(f);
  }
  Exact p;
  p.sign = product_sign;
  p.mag = Wide::of(static_cast<u128>(x.sig) * y.sig);
  p.exp = x.exp + y.exp;
  if (z.kind == kZero) return round_pack(f, p, rm, flags);
  Exact s = add_exact(p, exact_of(z));
  if (s.mag.zero() && !s.sticky) return pack_zero(f, rm == kRdn);
  return round_pack(f, s, rm, flags);
}

uint64_t div(Format f, uint64_t a, uint64_t b, int rm, uint8_t& flags) {
  Value x = unpack(f, a), y = unpack(f, b);
  if (is_nan_kind(x) || is_nan_kind(y)) {
    return nan_result(f, x.kind == kSnan || y.kind == kSnan, flags);
  }
  bool sign = x.sign != y.sign;
  if ((x.kind == kInf && y.kind == kInf) || (x.kind == kZero && y.kind == kZero)) {
    return nan_result(f, true, flags);
  }
  if (x.kind == kInf) return pack_inf(f, sign);
  if (y.kind == kInf) return pack_zero(f, sign);
  if (y.kind == kZero) {
    flags |= kDz;
    return pack_inf(f, sign);
  }
  if (x.kind == kZero) return pack_zero(f, sign);
  int p = f.frac_bits + 1;
  int len_x = 64 - __builtin_clzll(x.sig);
  int len_y = 64 - __builtin_clzll(y.sig);
  int k = p + 3 + len_y - len_x;
  if (k < 0) k = 0;
  u128 numerator = static_cast<u128>(x.sig) << k;
  u128 quotient = numerator / y.sig;
  u128 remainder = numerator % y.sig;
  Exact q;
  q.sign = sign;
  q.mag = Wide::of(quotient);
  q.exp = x.exp - y.exp - k;
  q.sticky = remainder != 0;
  return round_pack(f, q, rm, flags);
}

uint64_t sqrt(Format f, uint64_t a, int rm, uint8_t& flags) {
  Value x = unpack(f, a);
  if (is_nan_kind(x)) return nan_result(f, x.kind == kSnan, flags);
  if (x.kind == kZero) return pack_zero(f, x.sign);
  if (x.sign) return nan_result(f, true, flags);
  if (x.kind == kInf) return pack_inf(f, false);
  u128 m = x.sig;
  int e = x.exp;
  if (e & 1) {
    m <<= 1;
    --e;
  }
  int len = 128 - (m >> 64 ? __builtin_clzll(static_cast<uint64_t>(m >> 64))
                           : 64 + __builtin_clzll(static_cast<uint64_t>(m)));
  int up = 2 * f.frac_bits + 8 - len;
  if (up < 0) up = 0;
  if (up & 1) ++up;
  m <<= up;
  e -= up;
  bool exact = true;
  u128 root = isqrt(m, exact);
  Exact r;
  r.mag = Wide::of(root);
  r.exp = e / 2;
  r.sticky = !exact;
  return round_pack(f, r, rm, flags);
}

uint64_t convert(Format to, Format from, uint64_t a, int rm, uint8_t& flags) {
  Value x = unpack(from, a);
  if (is_nan_kind(x)) return nan_result(to, x.kind == kSnan, flags);
  if (x.kind == kInf) return pack_inf(to, x.sign);
  if (x.kind == kZero) return pack_zero(to, x.sign);
  return round_pack(to, exact_of(x), rm, flags);
}

uint64_t from_int(Format f, uint64_t value, bool is_signed, int width, int rm, uint8_t& flags) {
  uint64_t mask = width == 64 ? ~0ull : (1ull << width) - 1;
  value &= mask;
  bool sign = false;
  if (is_signed && ((value >> (width - 1)) & 1)) {
    sign = true;
    value = (~value + 1) & mask;
  }
  if (value == 0) return 0;
  Exact x;
  x.sign = sign;
  x.mag = Wide::of(value);
  return round_pack(f, x, rm, flags);
}

uint64_t to_int(Format f, uint64_t a, bool is_signed, int width, int rm, uint8_t& flags) {
  uint64_t mask = width == 64 ? ~0ull : (1ull << width) - 1;
  uint64_t signed_max = mask >> 1;
  uint64_t signed_min = (signed_max + 1) & mask;
  uint64_t hi = is_signed ? signed_max : mask;
  uint64_t lo = is_signed ? signed_min : 0;
  Value x = unpack(f, a);
  if (is_nan_kind(x)) {
    flags |= kNv;
    return hi;
  }
  if (x.kind == kInf) {
    flags |= kNv;
    return x.sign ? lo : hi;
  }
  if (x.kind == kZero) return 0;
  Wide m = Wide::of(x.sig);
  bool inexact = false;
  bool overflow = false;
  uint64_t magnitude = 0;
  if (x.exp >= 0) {
    if (m.bits() + x.exp > 64) {
      overflow = true;
    } else {
      magnitude = m.shl(x.exp).limb[0];
    }
  } else {
    magnitude = round_shift(m, false, -x.exp, rm, x.sign, inexact);
  }
  if (!overflow) {
    if (x.sign) {
      if (is_signed) {
        overflow = magnitude > signed_max + 1;
      } else {
        overflow = magnitude != 0;
      }
    } else {
      overflow = magnitude > hi;
    }
  }
  if (overflow) {
    flags |= kNv;
    return x.sign ? lo : hi;
  }
  if (inexact) flags |= kNx;
  uint64_t result = x.sign ? (~magnitude + 1) : magnitude;
  return result & mask;
}

namespace {

// ordering key of a non-NaN value
int64_t order_key(Format f, uint64_t a) {
  a &= width_mask(f);
  uint64_t magnitude = a & (sign_bit(f) - 1);
  bool sign = (a & sign_bit(f)) != 0;
  return sign ? -static_cast<int64_t>(magnitude) : static_cast<int64_t>(magnitude);
}

}  // namespace

bool eq(Format f, uint64_t a, uint64_t b, uint8_t& flags) {
  Value x = unpack(f, a), y = unpack(f, b);
  if (is_nan_kind(x) || is_nan_kind(y)) {
    if (x.kind == kSnan || y.kind == kSnan) flags |= kNv;
    return false;
  }
  return order_key(f, a) == order_key(f, b);
}

bool lt(Format f, uint64_t a, uint64_t b, uint8_t& flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    flags |= kNv;
    return false;
  }
  return order_key(f, a) < order_key(f, b);
}

bool le(Format f, uint64_t a, uint64_t b, uint8_t& flags) {
  if (is_nan(f, a) || is_nan(f, b)) {
    flags |= kNv;
    return false;
  }
  return order_key(f, a) <= order_key(f, b);
}

namespace {

uint64_t min_max(Format f, uint64_t a, uint64_t b, bool want_max, uint8_t& flags) {
  Value x = unpack(f, a), y = unpack(f, b);
  if (x.kind == kSnan || y.kind == kSnan) flags |= kNv;
  a &= width_mask(f);
  b &= width_mask(f);
  if (is_nan_kind(x) && is_nan_kind(y)) return canonical_nan(f);
  if (is_nan_kind(x)) return b;
  if (is_nan_kind(y)) return a;
  int64_t ka = order_key(f, a), kb = order_key(f, b);
  if (ka == kb) {
    bool a_negative = (a & sign_bit(f)) != 0;
    if (want_max) return a_negative ? b : a;
    return a_negative ? a : b;
  }
  if (want_max) return ka > kb ? a : b;
  return ka < kb ? a : b;
}

}  // namespace

uint64_t min(Format f, uint64_t a, uint64_t b, uint8_t& flags) {
  return min_max(f, a, b, false, flags);
}

uint64_t max(Format f, uint64_t a, uint64_t b, uint8_t& flags) {
  return min_max(f, a, b, true, flags);
}

uint64_t classify(Format f, uint64_t a) {
  Value x = unpack(f, a);
  bool subnormal = x.kind == kFinite && !(x.sig >> f.frac_bits);
  switch (x.kind) {
    case kInf: return x.sign ? 1u << 0 : 1u << 7;
    case kZero: return x.sign ? 1u << 3 : 1u << 4;
    case kFinite:
      if (subnormal) return x.sign ? 1u << 2 : 1u << 5;
      return x.sign ? 1u << 1 : 1u << 6;
    case kSnan: return 1u << 8;
    case kQnan: return 1u << 9;
  }
  return 0;
}

namespace {

const uint8_t kRsqrtTable[128] = {
    52,  51,  50,  48,  47,  46,  44,  43,  42,  41,  40,  39,  38,  36,  35,  34,
    33,  32,  31,  30,  30,  29,  28,  27,  26,  25,  24,  23,  23,  22,  21,  20,
    19,  19,  18,  17,  16,  16,  15,  14,  14,  13,  12,  12,  11,  10,  10,  9,
    9,   8,   7,   7,   6,   6,   5,   4,   4,   3,   3,   2,   2,   1,   1,   0,
    127, 125, 123, 121, 119, 118, 116, 114, 113, 111, 109, 108, 106, 105, 103, 102,
    100, 99,  97,  96,  95,  93,  92,  91,  90,  88,  87,  86,  85,  84,  83,  82,
    80,  79,  78,  77,  76,  75,  74,  73,  72,  71,  70,  70,  69,  68,  67,  66,
    65,  64,  63,  63,  62,  61,  60,  59,  59,  58,  57,  56,  56,  55,  54,  53};

const uint8_t kRecTable[128] = {
    127, 125, 123, 121, 119, 117, 116, 114, 112, 110, 109, 107, 105, 104, 102, 100,
    99,  97,  96,  94,  93,  91,  90,  88,  87,  85,  84,  83,  81,  80,  79,  77,
    76,  75,  74,  72,  71,  70,  69,  68,  66,  65,  64,  63,  62,  61,  60,  59,
    58,  57,  56,  55,  54,  53,  52,  51,  50,  49,  48,  47,  46,  45,  44,  43,
    42,  41,  40,  40,  39,  38,  37,  36,  35,  35,  34,  33,  32,  31,  31,  30,
    29,  28,  28,  27,  26,  25,  25,  24,  23,  23,  22,  21,  21,  20,  19,  19,
    18,  17,  17,  16,  15,  15,  14,  14,  13,  12,  12,  11,  11,  10,  9,   9,
    8,   8,   7,   7,   6,   5,   5,   4,   4,   3,   3,   2,   2,   1,   1,   0};

// exponent and significand with subnormals normalized, leading one dropped
void normalize(Format f, uint64_t a, int64_t& exponent, uint64_t& significand) {
  exponent = static_cast<int64_t>((a >> f.frac_bits) & exp_max(f));
  significand = a & frac_mask(f);
  if (exponent == 0) {
    int zeros = __builtin_clzll(significand) - (64 - f.frac_bits);
    exponent = -zeros;
    significand = (significand << (1 + zeros)) & frac_mask(f);
  }
}

}  // namespace

uint64_t rsqrt7(Format f, uint64_t a, uint8_t& flags) {
  Value x = unpack(f, a);
  if (is_nan_kind(x)) return nan_result(f, x.kind == kSnan, flags);
  if (x.kind == kZero) {
    flags |= kDz;
    return pack_inf(f, x.sign);
  }
  if (x.sign) return nan_result(f, true, flags);
  if (x.kind == kInf) return pack_zero(f, false);
  int64_t exponent;
  uint64_t significand;
  normalize(f, a & width_mask(f), exponent, significand);
  unsigned index = static_cast<unsigned>(((exponent & 1) << 6) |
                                         (significand >> (f.frac_bits - 6)));
  uint64_t out_sig = static_cast<uint64_t>(kRsqrtTable[index]) << (f.frac_bits - 7);
  int64_t b = bias(f);
  int64_t numerator = 3 * b - 1 - exponent;
  int64_t out_exp = numerator >= 0 ? numerator / 2 : -((-numerator + 1) / 2);
  return (static_cast<uint64_t>(out_exp) << f.frac_bits) | out_sig;
}

uint64_t rec7(Format f, uint64_t a, int rm, uint8_t& flags) {
  Value x = unpack(f, a);
  if (is_nan_kind(x)) return nan_result(f, x.kind == kSnan, flags);
  if (x.kind == kInf) return pack_zero(f, x.sign);
  if (x.kind == kZero) {
    flags |= kDz;
    return pack_inf(f, x.sign);
  }
  int64_t exponent;
  uint64_t significand;
  normalize(f, a & width_mask(f), exponent, significand);
  int64_t b = bias(f);
  int64_t out_exp = 2 * b - 1 - exponent;
  if (out_exp > 2 * b) {
    flags |= kNx | kOf;
    bool to_inf;
    if (x.sign) {
      to_inf = rm == kRdn || rm == kRne || rm == kRmm;
    } else {
      to_inf = rm == kRup || rm == kRne || rm == kRmm;
    }
    return to_inf ? pack_inf(f, x.sign) : pack_max_finite(f, x.sign);
  }
  uint64_t out_sig =
      static_cast<uint64_t>(kRecTable[significand >> (f.frac_bits - 7)]) << (f.frac_bits - 7);
  if (out_exp <= 0) {
    out_sig = ((1ull << f.frac_bits) | out_sig) >> (1 - out_exp);
    out_exp = 0;
  }
  return (x.sign ? sign_bit(f) : 0) | (static_cast<uint64_t>(out_exp) << f.frac_bits) | out_sig;
}

}  // namespace aly::fp
