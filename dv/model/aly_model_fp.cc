#include "aly_model_impl.h"
#include "aly_softfp.h"

namespace aly {

void Model::Impl::exec_fp() {
  using namespace fp;
  bool vv = funct3 == kOpFvv;

  require_vtype();
  int rm = frm;
  Format f = format_for(sew);
  Format wide_format = kF64;
  unsigned wide = 2 * sew;
  auto unbox = [&](unsigned width) -> uint64_t {
    if (width == 64) return rs1;
    return (rs1 >> 32) == 0xffffffffull ? rs1 & 0xffffffffull : 0x7fc00000ull;
  };
  uint64_t scalar = vv ? 0 : unbox(sew);
  auto operand = [&](uint64_t i) { return vv ? src(vs1, i, sew) : scalar; };
  auto single_checks = [&]() {
    check_fp(sew);
    check_group(vd, lmul8);
    check_group(vs2, lmul8);
    if (vv) check_group(vs1, lmul8);
    check_masked_dst(vd);
  };
  auto single = [&](auto op) {
    single_checks();
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      put(vd, i, sew, op(src(vs2, i, sew), operand(i), cur(vd, i, sew)));
    }
  };
  auto compare = [&](auto op) {
    check_fp(sew);
    check_group(vs2, lmul8);
    check_overlap(vd, 8, 1, vs2, lmul8, sew);
    if (vv) {
      check_group(vs1, lmul8);
      check_overlap(vd, 8, 1, vs1, lmul8, sew);
    }
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      put_bit(vd, i, op(src(vs2, i, sew), operand(i)));
    }
  };
  auto widen_checks = [&](bool wide_vs2, bool has_vs1) {
    check_fp(sew);
    require(sew == 32 && lmul8 < 64);
    check_group(vd, lmul8 * 2);
    check_group(vs2, wide_vs2 ? lmul8 * 2 : lmul8);
    if (!wide_vs2) check_overlap(vd, lmul8 * 2, wide, vs2, lmul8, sew);
    if (vv && has_vs1) {
      check_group(vs1, lmul8);
      check_overlap(vd, lmul8 * 2, wide, vs1, lmul8, sew);
    }
    check_masked_dst(vd);
  };
  auto up = [&](uint64_t narrow_value) { return convert(kF64, kF32, narrow_value, rm, fflags); };
  auto widen = [&](bool wide_vs2, auto op) {
    widen_checks(wide_vs2, true);
    for (uint64_t i = vstart; i < vl; ++i) {
      if (!active(i)) continue;
      uint64_t a = wide_vs2 ? src(vs2, i, wide) : up(src(vs2, i, sew));
      uint64_t b = up(operand(i));
      put(vd, i, wide, op(a, b, cur(vd, i, wide)));
    }
  };
  auto negate = [&](uint64_t v, Format format) {
    return v ^ (1ull << (format.exp_bits + format.frac_bits));
  };
  // product sign and addend sign flips for the multiply-add family
  auto fused = [&](Format format, uint64_t x, uint64_t y, uint64_t z, bool negate_product,
                   bool negate_addend) {
    if (negate_product) x = negate(x, format);
    if (negate_addend) z = negate(z, format);
    return fma(format, x, y, z, rm, fflags);
  };
  uint64_t sign = 1ull << (sew - 1);

  switch (funct6) {
    case 0x00: single([&](uint64_t a, uint64_t b, uint64_t) { return add(f, a, b, rm, fflags); }); break;
    case 0x02: single([&](uint64_t a, uint64_t b, uint64_t) { return sub(f, a, b, rm, fflags); }); break;
    case 0x27:
      require(!vv);
      single([&](uint64_t a, uint64_t b, uint64_t) { return sub(f, b, a, rm, fflags); });
      break;
    case 0x04: single([&](uint64_t a, uint64_t b, uint64_t) { return min(f, a, b, fflags); }); break;
    case 0x06: single([&](uint64_t a, uint64_t b, uint64_t) { return max(f, a, b, fflags); }); break;
    case 0x08:
      single([&](uint64_t a, uint64_t b, uint64_t) { return (a & ~sign) | (b & sign); });
      break;
    case 0x09:
      single([&](uint64_t a, uint64_t b, uint64_t) { return (a & ~sign) | (~b & sign); });
      break;
    case 0x0a: single([&](uint64_t a, uint64_t b, uint64_t) { return a ^ (b & sign); }); break;
    case 0x20: single([&](uint64_t a, uint64_t b, uint64_t) { return div(f, a, b, rm, fflags); }); break;
    case 0x21:
      require(!vv);
      single([&](uint64_t a, uint64_t b, uint64_t) { return div(f, b, a, rm, fflags); });
      break;
    case 0x24: single([&](uint64_t a, uint64_t b, uint64_t) { return mul(f, a, b, rm, fflags); }); break;

    case 0x28: single([&](uint64_t a, uint64_t b, uint64_t d) { return fused(f, b, d, a, false, false); }); break;
    case 0x29: single([&](uint64_t a, uint64_t b, uint64_t d) { return fused(f, b, d, a, true, true); }); break;
    case 0x2a: single([&](uint64_t a, uint64_t b, uint64_t d) { return fused(f, b, d, a, false, true); }); break;
    case 0x2b: single([&](uint64_t a, uint64_t b, uint64_t d) { return fused(f, b, d, a, true, false); }); break;
    case 0x2c: single([&](uint64_t a, uint64_t b, uint64_t d) { return fused(f, b, a, d, false, false); }); break;
    case 0x2d: single([&](uint64_t a, uint64_t b, uint64_t d) { return fused(f, b, a, d, true, true); }); break;
    case 0x2e: single([&](uint64_t a, uint64_t b, uint64_t d) { return fused(f, b, a, d, false, true); }); break;
    case 0x2f: single([&](uint64_t a, uint64_t b, uint64_t d) { return fused(f, b, a, d, true, false); }); break;

    case 0x17: {
      require(!vv);
      if (vm) require(vs2 == 0);
      check_fp(sew);
      check_group(vd, lmul8);
      if (!vm) check_group(vs2, lmul8);
      check_masked_dst(vd);
      for (uint64_t i = vstart; i < vl; ++i) {
        put(vd, i, sew, (vm || src_bit(0, i)) ? scalar : src(vs2, i, sew));
      }
      break;
    }

    case 0x18: compare([&](uint64_t a, uint64_t b) { return eq(f, a, b, fflags); }); break;
    case 0x19: compare([&](uint64_t a, uint64_t b) { return le(f, a, b, fflags); }); break;
    case 0x1b: compare([&](uint64_t a, uint64_t b) { return lt(f, a, b, fflags); }); break;
    case 0x1c: compare([&](uint64_t a, uint64_t b) { return !eq(f, a, b, fflags); }); break;
    case 0x1d:
      require(!vv);
      compare([&](uint64_t a, uint64_t b) { return lt(f, b, a, fflags); });
      break;
    case 0x1f:
      require(!vv);
      compare([&](uint64_t a, uint64_t b) { return le(f, b, a, fflags); });
      break;

    case 0x13: {
      require(vv);
      check_fp(sew);
      check_group(vd, lmul8);
      check_group(vs2, lmul8);
      check_masked_dst(vd);
      require(vs1 == 0x00 || vs1 == 0x04 || vs1 == 0x05 || vs1 == 0x10);
      for (uint64_t i = vstart; i < vl; ++i) {
        if (!active(i)) continue;
        uint64_t a = src(vs2, i, sew), r;
        switch (vs1) {
          case 0x00: r = fp::sqrt(f, a, rm, fflags); break;
          case 0x04: r = rsqrt7(f, a, fflags); break;
          case 0x05: r = rec7(f, a, rm, fflags); break;
          default: r = classify(f, a); break;
        }
        put(vd, i, sew, r);
      }
      break;
    }

    case 0x12: {
      require(vv);
      check_masked_dst(vd);
      unsigned kind = vs1;
      bool is_signed = kind & 1;
      if (kind <= 0x07) {
        require(kind != 0x04 && kind != 0x05);
        check_fp(sew);
        check_group(vd, lmul8);
        check_group(vs2, lmul8);
        bool rtz = kind >= 0x06;
        bool to_integer = kind <= 0x01 || rtz;
        for (uint64_t i = vstart; i < vl; ++i) {
          if (!active(i)) continue;
          uint64_t a = src(vs2, i, sew);
          uint64_t r = to_integer ? to_int(f, a, is_signed, sew, rtz ? kRtz : rm, fflags)
                                  : from_int(f, a, is_signed, sew, rm, fflags);
          put(vd, i, sew, r);
        }
      } else if (kind <= 0x0f) {
        require(kind != 0x0d);
        bool rtz = kind >= 0x0e;
        bool to_integer = kind <= 0x09 || rtz;
        bool from_integer = kind == 0x0a || kind == 0x0b;
        require(frm < 5 && lmul8 < 64);
        if (from_integer) {
          require(sew == 16 || sew == 32);
        } else {
          require(sew == 32);
        }
        check_group(vd, lmul8 * 2);
        check_group(vs2, lmul8);
        check_overlap(vd, lmul8 * 2, wide, vs2, lmul8, sew);
        Format to_format = format_for(wide);
        for (uint64_t i = vstart; i < vl; ++i) {
          if (!active(i)) continue;
          uint64_t a = src(vs2, i, sew), r;
          if (to_integer) {
            r = to_int(f, a, is_signed, static_cast<int>(wide), rtz ? kRtz : rm, fflags);
          } else if (from_integer) {
            r = from_int(to_format, a, is_signed, static_cast<int>(sew), rm, fflags);
          } else {
            r = convert(kF64, kF32, a, rm, fflags);
          }
          put(vd, i, wide, r);
        }
      } else if (kind <= 0x17) {
        bool rtz = kind >= 0x16;
        bool to_integer = kind <= 0x11 || rtz;
        bool from_integer = kind == 0x12 || kind == 0x13;
        bool round_odd = kind == 0x15;
        if (kind == 0x14 || kind == 0x15) is_signed = false;
        require(frm < 5 && lmul8 < 64);
        if (to_integer) {
          require(sew == 16 || sew == 32);
        } else {
          require(sew == 32);
        }
        check_group(vd, lmul8);
        check_group(vs2, lmul8 * 2);
        check_overlap(vd, lmul8, sew, vs2, lmul8 * 2, wide);
        Format from_format = format_for(wide);
        for (uint64_t i = vstart; i < vl; ++i) {
          if (!active(i)) continue;
          uint64_t a = src(vs2, i, wide), r;
          if (to_integer) {
            r = to_int(from_format, a, is_signed, static_cast<int>(sew), rtz ? kRtz : rm, fflags);
          } else if (from_integer) {
            r = from_int(kF32, a, is_signed, static_cast<int>(wide), rm, fflags);
          } else {
            r = convert(kF32, kF64, a, round_odd ? kRod : rm, fflags);
          }
          put(vd, i, sew, r);
        }
      } else {
        illegal();
      }
      break;
    }

    case 0x30: widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return add(wide_format, a, b, rm, fflags); }); break;
    case 0x32: widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return sub(wide_format, a, b, rm, fflags); }); break;
    case 0x34: widen(true, [&](uint64_t a, uint64_t b, uint64_t) { return add(wide_format, a, b, rm, fflags); }); break;
    case 0x36: widen(true, [&](uint64_t a, uint64_t b, uint64_t) { return sub(wide_format, a, b, rm, fflags); }); break;
    case 0x38: widen(false, [&](uint64_t a, uint64_t b, uint64_t) { return mul(wide_format, a, b, rm, fflags); }); break;
    case 0x3c: widen(false, [&](uint64_t a, uint64_t b, uint64_t d) { return fused(wide_format, b, a, d, false, false); }); break;
    case 0x3d: widen(false, [&](uint64_t a, uint64_t b, uint64_t d) { return fused(wide_format, b, a, d, true, true); }); break;
    case 0x3e: widen(false, [&](uint64_t a, uint64_t b, uint64_t d) { return fused(wide_format, b, a, d, false, true); }); break;
    case 0x3f: widen(false, [&](uint64_t a, uint64_t b, uint64_t d) { return fused(wide_format, b, a, d, true, false); }); break;
    default: illegal();
  }
}

}  // namespace aly
