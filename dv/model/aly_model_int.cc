#include <algorithm>

#include "aly_model_impl.h"

namespace aly {
namespace {

using i128 = __int128;
using u128 = unsigned __int128;

constexpr unsigned kFormV = 1, kFormX = 2, kFormI = 4;

// rounding increment for a right shift by d under vxrm
uint64_t round_increment(u128 value, unsigned d, unsigned vxrm) {
  if (d == 0) return 0;
  bool half = (value >> (d - 1)) & 1;
  bool rest = d >= 2 && (value & ((static_cast<u128>(1) << (d - 1)) - 1)) != 0;
  bool odd = (value >> d) & 1;
  switch (vxrm) {
    case 0: return half;
    case 1: return half && (rest || odd);
    case 2: return 0;
    default: return !odd && (half || rest);
  }
}

uint64_t roundoff_unsigned(u128 value, unsigned d, unsigned vxrm) {
  return static_cast<uint64_t>((value >> d) + round_increment(value, d, vxrm));
}

int64_t roundoff_signed(i128 value, unsigned d, unsigned vxrm) {
  return static_cast<int64_t>((value >> d) +
                              round_increment(static_cast<u128>(value), d, vxrm));
}

}  // namespace

void Model::Impl::exec_int() {
  unsigned form = funct3 == kOpIvv ? kFormV : funct3 == kOpIvx ? kFormX : kFormI;
  bool vv = form == kFormV;
  uint64_t simm = sext(vs1, 5);
  uint64_t uimm = vs1;

  // whole-register move ignores vtype
  if (funct6 == 0x27 && form == kFormI) {
    require(vm);
    unsigned nr = vs1 + 1;
    require(nr == 1 || nr == 2 || nr == 4 || nr == 8);
    require(vd % nr == 0 && vs2 % nr == 0);
    unsigned eew = vill ? 8 : sew;
    uint64_t evl = nr * kVlen / eew;
    if (vd != vs2) {
      for (uint64_t i = vstart; i < evl; ++i) put(vd, i, eew, src(vs2, i, eew));
    }
    return;
  }

  require_vtype();
  uint64_t mask = width_mask(sew);
  auto allow = [&](unsigned forms) { require(forms & form); };
  auto operand = [&](uint64_t i, bool unsigned_imm) -> uint64_t {
    if (vv) return src(vs1, i, sew);
    if (form == kFormI) return (unsigned_imm ? uimm : simm) & mask;
    return rs1 & mask;
  };
  auto single_checks = [&]() {
    check_group(vd, lmul8);
    check_group(vs2, lmul8);
    if (vv) check_group(vs1, lmul8);
    check_masked_dst(vd);
  };
  auto single = [&](unsigned forms, bool unsigned_imm, auto op) {
    allow(forms);
    single_checks();
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      put(vd, i, sew, op(src(vs2, i, sew), operand(i, unsigned_imm)) & mask);
    }
  };
  auto mask_checks = [&]() {
    check_group(vs2, lmul8);
    check_overlap(vd, 8, 1, vs2, lmul8, sew);
    if (vv) {
      check_group(vs1, lmul8);
      check_overlap(vd, 8, 1, vs1, lmul8, sew);
    }
  };
  auto compare = [&](unsigned forms, auto op) {
    allow(forms);
    mask_checks();
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      put_bit(vd, i, op(src(vs2, i, sew), operand(i, false)));
    }
  };
  auto narrow = [&](auto op) {
    allow(kFormV | kFormX | kFormI);
    require(sew < 64 && lmul8 < 64);
    check_group(vd, lmul8);
    check_group(vs2, lmul8 * 2);
    check_overlap(vd, lmul8, sew, vs2, lmul8 * 2, sew * 2);
    if (vv) {
      check_group(vs1, lmul8);
    }
    check_masked_dst(vd);
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      uint64_t shift = operand(i, true) & (2 * sew - 1);
      put(vd, i, sew, op(src(vs2, i, 2 * sew), static_cast<unsigned>(shift)) & mask);
    }
  };
  auto signed_of = [&](uint64_t v) { return as_signed(v, sew); };
  int64_t signed_max = static_cast<int64_t>(mask >> 1);
  int64_t signed_min = -signed_max - 1;
  auto saturate_signed = [&](i128 v) -> uint64_t {
    if (v > signed_max) {
      vxsat = true;
      return static_cast<uint64_t>(signed_max);
    }
    if (v < signed_min) {
      vxsat = true;
      return static_cast<uint64_t>(signed_min);
    }
    return static_cast<uint64_t>(static_cast<int64_t>(v));
  };

  switch (funct6) {
    case 0x00: single(kFormV | kFormX | kFormI, false, [](uint64_t a, uint64_t b) { return a + b; }); break;
    case 0x02: single(kFormV | kFormX, false, [](uint64_t a, uint64_t b) { return a - b; }); break;
    case 0x03: single(kFormX | kFormI, false, [](uint64_t a, uint64_t b) { return b - a; }); break;
    case 0x04: single(kFormV | kFormX, false, [](uint64_t a, uint64_t b) { return std::min(a, b); }); break;
    case 0x05:
      single(kFormV | kFormX, false,
             [&](uint64_t a, uint64_t b) { return signed_of(a) < signed_of(b) ? a : b; });
      break;
    case 0x06: single(kFormV | kFormX, false, [](uint64_t a, uint64_t b) { return std::max(a, b); }); break;
    case 0x07:
      single(kFormV | kFormX, false,
             [&](uint64_t a, uint64_t b) { return signed_of(a) > signed_of(b) ? a : b; });
      break;
    case 0x09: single(kFormV | kFormX | kFormI, false, [](uint64_t a, uint64_t b) { return a & b; }); break;
    case 0x0a: single(kFormV | kFormX | kFormI, false, [](uint64_t a, uint64_t b) { return a | b; }); break;
    case 0x0b: single(kFormV | kFormX | kFormI, false, [](uint64_t a, uint64_t b) { return a ^ b; }); break;

    case 0x10:
    case 0x12: {
      bool subtract = funct6 == 0x12;
      allow(subtract ? kFormV | kFormX : kFormV | kFormX | kFormI);
      require(!vm);
      single_checks();
      for (uint64_t i = vstart; i < vl; ++i) {
        uint64_t a = src(vs2, i, sew), b = operand(i, false), c = src_bit(0, i);
        put(vd, i, sew, (subtract ? a - b - c : a + b + c) & mask);
      }
      break;
    }
    case 0x11:
    case 0x13: {
      bool subtract = funct6 == 0x13;
      allow(subtract ? kFormV | kFormX : kFormV | kFormX | kFormI);
      mask_checks();
      for (uint64_t i = vstart; i < vl; ++i) {
        u128 a = src(vs2, i, sew), b = operand(i, false), c = vm ? 0 : src_bit(0, i);
        bool out;
        if (subtract) {
          out = a < b + c;
        } else {
          out = ((a + b + c) >> sew) & 1;
        }
        put_bit(vd, i, out);
      }
      break;
    }
    case 0x17: {
      if (vm) require(vs2 == 0);
      check_group(vd, lmul8);
      if (!vm) check_group(vs2, lmul8);
      if (vv) check_group(vs1, lmul8);
      check_masked_dst(vd);
      for (uint64_t i = vstart; i < vl; ++i) {
        uint64_t b = operand(i, false);
        put(vd, i, sew, (vm || src_bit(0, i)) ? b : src(vs2, i, sew));
      }
      break;
    }

    case 0x18: compare(kFormV | kFormX | kFormI, [](uint64_t a, uint64_t b) { return a == b; }); break;
    case 0x19: compare(kFormV | kFormX | kFormI, [](uint64_t a, uint64_t b) { return a != b; }); break;
    case 0x1a: compare(kFormV | kFormX, [](uint64_t a, uint64_t b) { return a < b; }); break;
    case 0x1b:
      compare(kFormV | kFormX, [&](uint64_t a, uint64_t b) { return signed_of(a) < signed_of(b); });
      break;
    case 0x1c: compare(kFormV | kFormX | kFormI, [](uint64_t a, uint64_t b) { return a <= b; }); break;
    case 0x1d:
      compare(kFormV | kFormX | kFormI,
              [&](uint64_t a, uint64_t b) { return signed_of(a) <= signed_of(b); });
      break;
    case 0x1e: compare(kFormX | kFormI, [](uint64_t a, uint64_t b) { return a > b; }); break;
    case 0x1f:
      compare(kFormX | kFormI, [&](uint64_t a, uint64_t b) { return signed_of(a) > signed_of(b); });
      break;

    case 0x20:
      single(kFormV | kFormX | kFormI, false, [&](uint64_t a, uint64_t b) {
        uint64_t s = (a + b) & mask;
        if (s < a) {
          vxsat = true;
          return mask;
        }
        return s;
      });
      break;
    case 0x21:
      single(kFormV | kFormX | kFormI, false, [&](uint64_t a, uint64_t b) {
        return saturate_signed(static_cast<i128>(signed_of(a)) + signed_of(b));
      });
      break;
    case 0x22:
      single(kFormV | kFormX, false, [&](uint64_t a, uint64_t b) -> uint64_t {
        if (a < b) {
          vxsat = true;
          return 0;
        }
        return a - b;
      });
      break;
    case 0x23:
      single(kFormV | kFormX, false, [&](uint64_t a, uint64_t b) {
        return saturate_signed(static_cast<i128>(signed_of(a)) - signed_of(b));
      });
      break;
    case 0x25:
      single(kFormV | kFormX | kFormI, true,
             [&](uint64_t a, uint64_t b) { return a << (b & (sew - 1)); });
      break;
    case 0x27:
      single(kFormV | kFormX, false, [&](uint64_t a, uint64_t b) -> uint64_t {
        int64_t x = signed_of(a), y = signed_of(b);
        if (x == signed_min && y == signed_min) {
          vxsat = true;
          return static_cast<uint64_t>(signed_max);
        }
        i128 product = static_cast<i128>(x) * y;
        return static_cast<uint64_t>(roundoff_signed(product, sew - 1, vxrm));
      });
      break;
    case 0x28:
      single(kFormV | kFormX | kFormI, true,
             [&](uint64_t a, uint64_t b) { return a >> (b & (sew - 1)); });
      break;
    case 0x29:
      single(kFormV | kFormX | kFormI, true, [&](uint64_t a, uint64_t b) {
        return static_cast<uint64_t>(signed_of(a) >> (b & (sew - 1)));
      });
      break;
    case 0x2a:
      single(kFormV | kFormX | kFormI, true, [&](uint64_t a, uint64_t b) {
        return roundoff_unsigned(a, static_cast<unsigned>(b & (sew - 1)), vxrm);
      });
      break;
    case 0x2b:
      single(kFormV | kFormX | kFormI, true, [&](uint64_t a, uint64_t b) {
        return static_cast<uint64_t>(
            roundoff_signed(signed_of(a), static_cast<unsigned>(b & (sew - 1)), vxrm));
      });
      break;
    case 0x2c: narrow([&](uint64_t a, unsigned s) { return a >> s; }); break;
    case 0x2d:
      narrow([&](uint64_t a, unsigned s) {
        return static_cast<uint64_t>(as_signed(a, 2 * sew) >> s);
      });
      break;
    case 0x2e:
      narrow([&](uint64_t a, unsigned s) -> uint64_t {
        uint64_t r = roundoff_unsigned(a, s, vxrm);
        if (r > mask) {
          vxsat = true;
          return mask;
        }
        return r;
      });
      break;
    case 0x2f:
      narrow([&](uint64_t a, unsigned s) {
        return saturate_signed(roundoff_signed(as_signed(a, 2 * sew), s, vxrm));
      });
      break;

    default: illegal();
  }
}

void Model::Impl::exec_mvx() {
  bool vv = funct3 == kOpMvv;
  uint64_t mask = width_mask(sew);

  require_vtype();
  uint64_t scalar = rs1 & mask;
  auto operand = [&](uint64_t i) { return vv ? src(vs1, i, sew) : scalar; };
  auto single_checks = [&]() {
    check_group(vd, lmul8);
    check_group(vs2, lmul8);
    if (vv) check_group(vs1, lmul8);
    check_masked_dst(vd);
  };
  auto single = [&](auto op) {
    single_checks();
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      put(vd, i, sew, op(src(vs2, i, sew), operand(i), cur(vd, i, sew)) & mask);
    }
  };
  // widening: vd at 2 x SEW, vs1 at SEW, vs2 at SEW or at 2 x SEW for the .w forms
  auto widen = [&](bool wide_vs2, auto op) {
    require(sew < 64 && lmul8 < 64);
    check_group(vd, lmul8 * 2);
    check_group(vs2, wide_vs2 ? lmul8 * 2 : lmul8);
    if (!wide_vs2) check_overlap(vd, lmul8 * 2, 2 * sew, vs2, lmul8, sew);
    if (vv) {
      check_group(vs1, lmul8);
      check_overlap(vd, lmul8 * 2, 2 * sew, vs1, lmul8, sew);
    }
    check_masked_dst(vd);
    unsigned wide = 2 * sew;
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      uint64_t a = src(vs2, i, wide_vs2 ? wide : sew);
      put(vd, i, wide, op(a, operand(i), cur(vd, i, wide)) & width_mask(wide));
    }
  };
  auto s = [&](uint64_t v) { return as_signed(v, sew); };
  int64_t signed_min = -static_cast<int64_t>(mask >> 1) - 1;

  switch (funct6) {
    case 0x08:
      single([&](uint64_t a, uint64_t b, uint64_t) {
        return roundoff_unsigned(static_cast<u128>(a) + b, 1, vxrm);
      });
      break;
    case 0x09:
      single([&](uint64_t a, uint64_t b, uint64_t) {
        return static_cast<uint64_t>(roundoff_signed(static_cast<i128>(s(a)) + s(b), 1, vxrm));
      });
      break;
    case 0x0a:
      single([&](uint64_t a, uint64_t b, uint64_t) {
        return static_cast<uint64_t>(
            roundoff_signed(static_cast<i128>(a) - static_cast<i128>(b), 1, vxrm));
      });
      break;
    case 0x0b:
      single([&](uint64_t a, uint64_t b, uint64_t) {
        return static_cast<uint64_t>(roundoff_signed(static_cast<i128>(s(a)) - s(b), 1, vxrm));
      });
      break;
    case 0x12: {
      require(vv);
      unsigned factor;
      switch (vs1) {
        case 2:
        case 3: factor = 8; break;
        case 4:
        case 5: factor = 4; break;
        case 6:
        case 7: factor = 2; break;
        default: illegal();
      }
      bool is_signed = vs1 & 1;
      unsigned from = sew / factor;
      require(from >= 8);
      int from_emul8 = lmul8 / static_cast<int>(factor);
      check_group(vd, lmul8);
      check_group(vs2, from_emul8);
      check_overlap(vd, lmul8, sew, vs2, from_emul8, from);
      check_masked_dst(vd);
      for (uint64_t i = vstart; i < vl; ++i) {
        if (!active(i)) continue;
        uint64_t a = src(vs2, i, from);
        put(vd, i, sew, (is_signed ? sext(a, from) : a) & mask);
      }
      break;
    }
    case 0x18: case 0x19: case 0x1a: case 0x1b:
    case 0x1c: case 0x1d: case 0x1e: case 0x1f: {
      require(vv && vm);
      for (uint64_t i = vstart; i < vl; ++i) {
        bool a = src_bit(vs2, i), b = src_bit(vs1, i), out;
        switch (funct6) {
          case 0x18: out = a && !b; break;
          case 0x19: out = a && b; break;
          case 0x1a: out = a || b; break;
          case 0x1b: out = a != b; break;
          case 0x1c: out = a || !b; break;
          case 0x1d: out = !(a && b); break;
          case 0x1e: out = !(a || b); break;
          default: out = a == b; break;
        }
        put_bit(vd, i, out);
      }
      break;
    }
    case 0x20:
      single([&](uint64_t a, uint64_t b, uint64_t) { return b == 0 ? mask : a / b; });
      break;
    case 0x21:
      single([&](uint64_t a, uint64_t b, uint64_t) -> uint64_t {
        if (b == 0) return mask;
        if (s(a) == signed_min && s(b) == -1) return a;
        return static_cast<uint64_t>(s(a) / s(b));
      });
      break;
    case 0x22:
      single([&](uint64_t a, uint64_t b, uint64_t) { return b == 0 ? a : a % b; });
      break;
    case 0x23:
      single([&](uint64_t a, uint64_t b, uint64_t) -> uint64_t {
        if (b == 0) return a;
        if (s(a) == signed_min && s(b) == -1) return 0;
        return static_cast<uint64_t>(s(a) % s(b));
      });
      break;
    case 0x24:
      single([&](uint64_t a, uint64_t b, uint64_t) {
        return static_cast<uint64_t>((static_cast<u128>(a) * b) >> sew);
      });
      break;
    case 0x25: single([&](uint64_t a, uint64_t b, uint64_t) { return a * b; }); break;
    case 0x26:
      single([&](uint64_t a, uint64_t b, uint64_t) {
        return static_cast<uint64_t>((static_cast<i128>(s(a)) * static_cast<i128>(b)) >> sew);
      });
      break;
    case 0x27:
      single([&](uint64_t a, uint64_t b, uint64_t) {
        return static_cast<uint64_t>((static_cast<i128>(s(a)) * s(b)) >> sew);
      });
      break;
    case 0x29: single([&](uint64_t a, uint64_t b, uint64_t d) { return b * d + a; }); break;
    case 0x2b: single([&](uint64_t a, uint64_t b, uint64_t d) { return a - b * d; }); break;
    case 0x2d: single([&](uint64_t a, uint64_t b, uint64_t d) { return b * a + d; }); break;
    case 0x2f: single([&](uint64_t a, uint64_t b, uint64_t d) { return d - b * a; }); break;

    case 0x30: widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return a + b; }); break;
    case 0x31:
      widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return static_cast<uint64_t>(s(a) + s(b)); });
      break;
    case 0x32: widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return a - b; }); break;
    case 0x33:
      widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return static_cast<uint64_t>(s(a) - s(b)); });
      break;
    case 0x34: widen(true, [&](uint64_t a, uint64_t b, uint64_t) { return a + b; }); break;
    case 0x35:
      widen(true, [&](uint64_t a, uint64_t b, uint64_t) { return a + static_cast<uint64_t>(s(b)); });
      break;
    case 0x36: widen(true, [&](uint64_t a, uint64_t b, uint64_t) { return a - b; }); break;
    case 0x37:
      widen(true, [&](uint64_t a, uint64_t b, uint64_t) { return a - static_cast<uint64_t>(s(b)); });
      break;
    case 0x38: widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return a * b; }); break;
    case 0x3a:
      widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return static_cast<uint64_t>(s(a) * static_cast<int64_t>(b)); });
      break;
    case 0x3b:
      widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return static_cast<uint64_t>(s(a) * s(b)); });
      break;
    case 0x3c: widen(false, [&](uint64_t a, uint64_t b, uint64_t d) { return a * b + d; }); break;
    case 0x3d:
      widen(false, [&](uint64_t a, uint64_t b, uint64_t d) { return static_cast<uint64_t>(s(a) * s(b)) + d; });
      break;
    case 0x3e:
      require(!vv);
      widen(false, [&](uint64_t a, uint64_t b, uint64_t d) {
        return static_cast<uint64_t>(static_cast<int64_t>(b) * s(a)) + d;
      });
      break;
    case 0x3f:
      widen(false, [&](uint64_t a, uint64_t b, uint64_t d) {
        return static_cast<uint64_t>(s(b) * static_cast<int64_t>(a)) + d;
      });
      break;
    default: illegal();
  }
}

}  // namespace aly
