#include <cfenv>
#include <cmath>
#include <random>

#include "aly_softfp.h"
#include "check.h"

using namespace enc;
namespace fp = aly::fp;

namespace {

constexpr uint64_t kOne32 = 0x3f800000, kTwo32 = 0x40000000, kCanon32 = 0x7fc00000;
constexpr uint64_t kBoxed = 0xffffffff00000000ull;

void expect_fp(uint64_t got, uint8_t got_flags, uint64_t want, uint8_t want_flags, const char* what) {
  expect(got == want && got_flags == want_flags, what, (got << 8) | got_flags, (want << 8) | want_flags);
}

void softfp_directed() {
  tally.group = "softfp";
  uint8_t flags = 0;
  uint64_t r = fp::add(fp::kF32, kOne32, kTwo32, fp::kRne, flags);
  expect_fp(r, flags, 0x40400000, 0, "1 + 2");
  flags = 0;
  r = fp::add(fp::kF64, 0x3FB999999999999Aull, 0x3FC999999999999Aull, fp::kRne, flags);
  expect_fp(r, flags, 0x3FD3333333333334ull, fp::kNx, "0.1 + 0.2");

  const uint64_t max32 = 0x7f7fffff;
  const uint64_t want_over[5] = {0x7f800000, max32, max32, 0x7f800000, 0x7f800000};
  for (int rm = 0; rm < 5; ++rm) {
    flags = 0;
    r = fp::mul(fp::kF32, max32, kTwo32, rm, flags);
    expect_fp(r, flags, want_over[rm], fp::kOf | fp::kNx, "overflow per rounding mode");
  }
  flags = 0;
  r = fp::mul(fp::kF32, max32 | 0x80000000, kTwo32, fp::kRdn, flags);
  expect_fp(r, flags, 0xff800000, fp::kOf | fp::kNx, "negative overflow rounding down");
  flags = 0;
  r = fp::mul(fp::kF32, max32 | 0x80000000, kTwo32, fp::kRup, flags);
  expect_fp(r, flags, 0xff7fffff, fp::kOf | fp::kNx, "negative overflow rounding up");

  flags = 0;
  r = fp::mul(fp::kF32, 0x00800000, 0x3f000000, fp::kRne, flags);
  expect_fp(r, flags, 0x00400000, 0, "exact subnormal product");
  flags = 0;
  r = fp::mul(fp::kF32, 0x00000001, 0x3f000000, fp::kRne, flags);
  expect_fp(r, flags, 0, fp::kUf | fp::kNx, "half the smallest subnormal rounds to zero");
  flags = 0;
  r = fp::mul(fp::kF32, 0x00000001, 0x3f000000, fp::kRup, flags);
  expect_fp(r, flags, 1, fp::kUf | fp::kNx, "rounding up to the smallest subnormal");
  flags = 0;
  r = fp::mul(fp::kF32, 0x3f7fffff, 0x00800000, fp::kRne, flags);
  expect_fp(r, flags, 0x00800000, fp::kUf | fp::kNx, "tiny after rounding rounds to min normal");
  flags = 0;
  r = fp::mul(fp::kF32, 0x3f7fffff, 0x00800000, fp::kRtz, flags);
  expect_fp(r, flags, 0x007fffff, fp::kUf | fp::kNx, "tiny result truncated");

  flags = 0;
  r = fp::fma(fp::kF64, 0x3FF0000002000000ull, 0x3FF0000002000000ull, 0xBFF0000004000000ull,
              fp::kRne, flags);
  expect_fp(r, flags, 0x3C90000000000000ull, 0, "fma keeps the product exact");
  flags = 0;
  r = fp::fma(fp::kF32, 0x7f800000, 0, kCanon32, fp::kRne, flags);
  expect_fp(r, flags, kCanon32, fp::kNv, "fma inf * 0 + qNaN is invalid");
  flags = 0;
  r = fp::fma(fp::kF32, kOne32, 0x80000000, 0x80000000, fp::kRne, flags);
  expect_fp(r, flags, 0x80000000, 0, "fma 1 * -0 + -0");

  flags = 0;
  r = fp::div(fp::kF32, kOne32, 0x40400000, fp::kRne, flags);
  expect_fp(r, flags, 0x3eaaaaab, fp::kNx, "1 / 3");
  flags = 0;
  r = fp::div(fp::kF32, kOne32, 0, fp::kRne, flags);
  expect_fp(r, flags, 0x7f800000, fp::kDz, "1 / 0");
  flags = 0;
  r = fp::div(fp::kF32, 0, 0x80000000, fp::kRne, flags);
  expect_fp(r, flags, kCanon32, fp::kNv, "0 / -0");
  flags = 0;
  r = fp::sqrt(fp::kF64, 0x4000000000000000ull, fp::kRne, flags);
  expect_fp(r, flags, 0x3FF6A09E667F3BCDull, fp::kNx, "sqrt 2");
  flags = 0;
  r = fp::sqrt(fp::kF32, 0xbf800000, fp::kRne, flags);
  expect_fp(r, flags, kCanon32, fp::kNv, "sqrt -1");
  flags = 0;
  r = fp::sqrt(fp::kF32, 0x80000000, fp::kRne, flags);
  expect_fp(r, flags, 0x80000000, 0, "sqrt -0");
  flags = 0;
  r = fp::sqrt(fp::kF32, 1, fp::kRne, flags);
  expect_fp(r, flags, 0x1A3504F3, fp::kNx, "sqrt of the smallest subnormal");

  flags = 0;
  r = fp::min(fp::kF32, 0x80000000, 0, flags);
  expect_fp(r, flags, 0x80000000, 0, "min -0 +0");
  r = fp::max(fp::kF32, 0x80000000, 0, flags);
  expect_fp(r, flags, 0, 0, "max -0 +0");
  r = fp::min(fp::kF32, 0x7fc00001, kOne32, flags);
  expect_fp(r, flags, kOne32, 0, "min qNaN 1");
  r = fp::min(fp::kF32, 0x7f800001, kOne32, flags);
  expect_fp(r, flags, kOne32, fp::kNv, "min sNaN 1");
  flags = 0;
  r = fp::max(fp::kF32, 0x7fc00001, 0xffc00000, flags);
  expect_fp(r, flags, kCanon32, 0, "max NaN NaN");

  expect_eq(fp::classify(fp::kF32, 0x7fc00000), 1u << 9, "class qNaN");
  expect_eq(fp::classify(fp::kF32, 0x7f800001), 1u << 8, "class sNaN");
  expect_eq(fp::classify(fp::kF32, 0x80000000), 1u << 3, "class -0");
  expect_eq(fp::classify(fp::kF32, 0x00000001), 1u << 5, "class +subnormal");
  expect_eq(fp::classify(fp::kF64, 0xfff0000000000000ull), 1u << 0, "class -inf");
  expect_eq(fp::classify(fp::kF64, 0xbff0000000000000ull), 1u << 1, "class -normal");

  const int64_t want_35[5] = {4, 3, 3, 4, 4};
  const int64_t want_m35[5] = {-4, -3, -4, -3, -4};
  const int64_t want_25[5] = {2, 2, 2, 3, 3};
  for (int rm = 0; rm < 5; ++rm) {
    flags = 0;
    r = fp::to_int(fp::kF32, 0x40600000, true, 32, rm, flags);
    expect_fp(r, flags, static_cast<uint64_t>(want_35[rm]) & 0xffffffff, fp::kNx, "3.5 to int");
    flags = 0;
    r = fp::to_int(fp::kF32, 0xc0600000, true, 32, rm, flags);
    expect_fp(r, flags, static_cast<uint64_t>(want_m35[rm]) & 0xffffffff, fp::kNx, "-3.5 to int");
    flags = 0;
    r = fp::to_int(fp::kF32, 0x40200000, true, 32, rm, flags);
    expect_fp(r, flags, static_cast<uint64_t>(want_25[rm]) & 0xffffffff, fp::kNx, "2.5 to int");
  }
  flags = 0;
  r = fp::to_int(fp::kF32, 0x4F32D05E, true, 32, fp::kRne, flags);
  expect_fp(r, flags, 0x7fffffff, fp::kNv, "3e9 to int32");
  flags = 0;
  r = fp::to_int(fp::kF32, 0x4F32D05E, false, 32, fp::kRne, flags);
  expect_fp(r, flags, 3000000000u, 0, "3e9 to uint32");
  flags = 0;
  r = fp::to_int(fp::kF32, 0xbf800000, false, 32, fp::kRne, flags);
  expect_fp(r, flags, 0, fp::kNv, "-1 to uint32");
  flags = 0;
  r = fp::to_int(fp::kF32, 0xbf000000, false, 32, fp::kRtz, flags);
  expect_fp(r, flags, 0, fp::kNx, "-0.5 to uint32 truncated");
  flags = 0;
  r = fp::to_int(fp::kF32, kCanon32, true, 32, fp::kRne, flags);
  expect_fp(r, flags, 0x7fffffff, fp::kNv, "NaN to int32");
  flags = 0;
  r = fp::to_int(fp::kF32, 0xff800000, true, 32, fp::kRne, flags);
  expect_fp(r, flags, 0x80000000, fp::kNv, "-inf to int32");
  flags = 0;
  r = fp::to_int(fp::kF32, 0x47000000, true, 16, fp::kRne, flags);
  expect_fp(r, flags, 0x7fff, fp::kNv, "32768 to int16");
  flags = 0;
  r = fp::to_int(fp::kF32, 0xc7000000, true, 16, fp::kRne, flags);
  expect_fp(r, flags, 0x8000, 0, "-32768 to int16");
  flags = 0;
  r = fp::to_int(fp::kF64, 0xC3E0000000000000ull, true, 64, fp::kRne, flags);
  expect_fp(r, flags, 0x8000000000000000ull, 0, "-2^63 to int64");

  flags = 0;
  r = fp::from_int(fp::kF32, 16777217, true, 32, fp::kRne, flags);
  expect_fp(r, flags, 0x4b800000, fp::kNx, "2^24 + 1 to float");
  flags = 0;
  r = fp::from_int(fp::kF32, 16777217, true, 32, fp::kRup, flags);
  expect_fp(r, flags, 0x4b800001, fp::kNx, "2^24 + 1 to float rounding up");
  flags = 0;
  r = fp::from_int(fp::kF32, 0xffff, true, 16, fp::kRne, flags);
  expect_fp(r, flags, 0xbf800000, 0, "int16 -1 to float");
  flags = 0;
  r = fp::from_int(fp::kF64, ~0ull, false, 64, fp::kRtz, flags);
  expect_fp(r, flags, 0x43EFFFFFFFFFFFFFull, fp::kNx, "uint64 max to double truncated");

  flags = 0;
  r = fp::convert(fp::kF64, fp::kF32, 0x3fc00000, fp::kRne, flags);
  expect_fp(r, flags, 0x3FF8000000000000ull, 0, "1.5 widened");
  flags = 0;
  r = fp::convert(fp::kF64, fp::kF32, 0x7f800001, fp::kRne, flags);
  expect_fp(r, flags, 0x7FF8000000000000ull, fp::kNv, "sNaN widened");
  flags = 0;
  r = fp::convert(fp::kF32, fp::kF64, 0x3FF0000004000000ull, fp::kRne, flags);
  expect_fp(r, flags, kOne32, fp::kNx, "narrowing rounds to nearest");
  flags = 0;
  r = fp::convert(fp::kF32, fp::kF64, 0x3FF0000004000000ull, fp::kRod, flags);
  expect_fp(r, flags, 0x3f800001, fp::kNx, "narrowing rounds to odd");
  flags = 0;
  r = fp::convert(fp::kF32, fp::kF64, 0x7E37E43C8800759Cull, fp::kRod, flags);
  expect_fp(r, flags, max32, fp::kOf | fp::kNx, "round to odd overflows to max finite");

  flags = 0;
  r = fp::rec7(fp::kF32, 0x00718abc, fp::kRne, flags);
  expect_fp(r, flags, 0x7e900000, 0, "vfrec7 example 1");
  r = fp::rec7(fp::kF32, 0x7f765432, fp::kRne, flags);
  expect_fp(r, flags, 0x00214000, 0, "vfrec7 example 2");
  r = fp::rsqrt7(fp::kF32, 0x00718abc, flags);
  expect_fp(r, flags, 0x5f080000, 0, "vfrsqrt7 example 1");
  r = fp::rsqrt7(fp::kF32, 0x7f765432, flags);
  expect_fp(r, flags, 0x1f820000, 0, "vfrsqrt7 example 2");
  r = fp::rec7(fp::kF32, 1, fp::kRne, flags);
  expect_fp(r, flags, 0x7f800000, fp::kOf | fp::kNx, "vfrec7 tiny");
  flags = 0;
  r = fp::rec7(fp::kF32, 0x80000001, fp::kRtz, flags);
  expect_fp(r, flags, 0xff7fffff, fp::kOf | fp::kNx,
            "vfrec7 tiny negative truncated");
  flags = 0;
  r = fp::rsqrt7(fp::kF32, 0x80000000, flags);
  expect_fp(r, flags, 0xff800000, fp::kDz, "vfrsqrt7 -0");
  flags = 0;
  r = fp::rsqrt7(fp::kF64, 0xbff0000000000000ull, flags);
  expect_fp(r, flags, 0x7FF8000000000000ull, fp::kNv,
            "vfrsqrt7 -1");
  flags = 0;
  r = fp::rec7(fp::kF64, 0x3ff0000000000000ull, fp::kRne, flags);
  expect_fp(r, flags, 0x3FEFE00000000000ull, 0,
            "vfrec7 1.0");
}

// differential check of the soft core against the host FPU
int host_flags() {
  int raised = std::fetestexcept(FE_ALL_EXCEPT);
  int out = 0;
  if (raised & FE_INEXACT) out |= fp::kNx;
  if (raised & FE_UNDERFLOW) out |= fp::kUf;
  if (raised & FE_OVERFLOW) out |= fp::kOf;
  if (raised & FE_DIVBYZERO) out |= fp::kDz;
  if (raised & FE_INVALID) out |= fp::kNv;
  return out;
}

template <class Float, class Bits>
Bits to_bits(Float value) {
  Bits bits;
  std::memcpy(&bits, &value, sizeof(bits));
  return bits;
}

template <class Float, class Bits>
Float from_bits(Bits bits) {
  Float value;
  std::memcpy(&value, &bits, sizeof(bits));
  return value;
}

uint64_t random_operand(std::mt19937_64& rng, fp::Format f) {
  int width = f.exp_bits + f.frac_bits + 1;
  uint64_t exp_max = (1ull << f.exp_bits) - 1;
  uint64_t bias = exp_max >> 1;
  uint64_t frac_mask = (1ull << f.frac_bits) - 1;
  uint64_t sign = rng() & 1;
  uint64_t exponent;
  switch (rng() % 8) {
    case 0: exponent = 0; break;
    case 1: exponent = rng() % 3 + 1; break;
    case 2: exponent = exp_max - 1 - rng() % 3; break;
    case 3: exponent = rng() % 40 == 0 ? exp_max : bias + rng() % 5; break;
    case 4: exponent = bias - f.frac_bits - rng() % 4; break;
    default: exponent = rng() % exp_max; break;
  }
  uint64_t frac;
  switch (rng() % 4) {
    case 0: frac = 0; break;
    case 1: frac = frac_mask; break;
    case 2: frac = (frac_mask >> (rng() % f.frac_bits)) ^ (rng() & 1); break;
    default: frac = rng() & frac_mask; break;
  }
  return (sign << (width - 1)) | (exponent << f.frac_bits) | frac;
}

template <class Float, class Bits>
void differential(fp::Format f, const char* name, int count) {
  std::mt19937_64 rng(0x5eed + f.frac_bits);
  const int modes[4] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};
  int mismatches = 0;
  for (int n = 0; n < count; ++n) {
    int rm = n % 4;
    Bits a = static_cast<Bits>(random_operand(rng, f));
    Bits b = static_cast<Bits>(random_operand(rng, f));
    Bits c = static_cast<Bits>(random_operand(rng, f));
    int op = static_cast<int>(rng() % 6);
    std::fesetround(modes[rm]);
    std::feclearexcept(FE_ALL_EXCEPT);
    volatile Float x = from_bits<Float, Bits>(a), y = from_bits<Float, Bits>(b),
                   z = from_bits<Float, Bits>(c);
    volatile Float host;
    switch (op) {
      case 0: host = x + y; break;
      case 1: host = x - y; break;
      case 2: host = x * y; break;
      case 3: host = x / y; break;
      case 4: host = std::sqrt(x); break;
      default: host = std::fma(x, y, z); break;
    }
    int want_flags = host_flags();
    std::fesetround(FE_TONEAREST);
    uint8_t flags = 0;
    uint64_t got;
    switch (op) {
      case 0: got = fp::add(f, a, b, rm, flags); break;
      case 1: got = fp::sub(f, a, b, rm, flags); break;
      case 2: got = fp::mul(f, a, b, rm, flags); break;
      case 3: got = fp::div(f, a, b, rm, flags); break;
      case 4: got = fp::sqrt(f, a, rm, flags); break;
      default: got = fp::fma(f, a, b, c, rm, flags); break;
    }
    Bits want = to_bits<Float, Bits>(host);
    bool both_nan = std::isnan(static_cast<Float>(host)) && fp::is_nan(f, got);
    bool ok = (both_nan || got == want) && flags == want_flags;
    if (!ok && mismatches++ < 5) {
      std::printf("  %s op %d rm %d a %llx b %llx c %llx: got %llx/%x want %llx/%x\n", name, op, rm,
                  static_cast<unsigned long long>(a), static_cast<unsigned long long>(b),
                  static_cast<unsigned long long>(c), static_cast<unsigned long long>(got), flags,
                  static_cast<unsigned long long>(want), want_flags);
    }
  }
  expect(mismatches == 0, name, static_cast<uint64_t>(mismatches), 0);
}

}  // namespace

void test_softfp_random() {
  tally.group = "softfp-host";
  differential<float, uint32_t>(fp::kF32, "binary32 against the host FPU", 200000);
  differential<double, uint64_t>(fp::kF64, "binary64 against the host FPU", 200000);
}

void test_fp() {
  softfp_directed();
  tally.group = "vector-fp";
  Env env;
  env.vset(32, 0, 4);
  for (unsigned i = 0; i < 4; ++i) {
    env.set(2, i, 32, kOne32);
    env.set(3, i, 32, kTwo32);
  }
  aly::Result r = env.run(opv(0x00, FVV, 1, 2, 3));
  expect(!r.exc && env.get(1, 3, 32) == 0x40400000 && r.fflags == 0, "vfadd.vv");
  r = env.run(opv(0x00, FVF, 1, 2, 1), kOne32);
  expect_eq(env.get(1, 0, 32), kCanon32, "vfadd.vf with an unboxed scalar");
  r = env.run(opv(0x00, FVF, 1, 2, 1), kBoxed | kOne32);
  expect_eq(env.get(1, 0, 32), kTwo32, "vfadd.vf with a boxed scalar");
  r = env.run(opv(0x00, FVV, 1, 2, 3), 0, 0, 5);
  expect(r.exc && r.cause == 2, "frm 5 is illegal");
  r = env.run(opv(0x00, FVV, 1, 2, 3), 0, 0, 7);
  expect(r.exc && r.cause == 2, "frm 7 is illegal");
  r = env.run(opv(0x10, FVV, 3, 2, 0));
  expect(!r.exc && r.rd_kind == 2 && r.rd == 3 && r.data == (kBoxed | kOne32), "vfmv.f.s");
  r = env.run(opv(0x10, FVV, 3, 2, 0), 0, 0, 7);
  expect(r.exc && r.cause == 2, "vfmv.f.s with frm 7");
  env.set(2, 1, 32, 0x7f800001);
  env.set_mask(0, 0x1);
  r = env.run(opv(0x00, FVV, 1, 2, 3, false));
  expect_eq(r.fflags, 0, "masked-off sNaN raises nothing");
  r = env.run(opv(0x00, FVV, 1, 2, 3));
  expect_eq(r.fflags, fp::kNv, "active sNaN raises NV");
  r = env.run(opv(0x1b, FVV, 4, 2, 3));
  expect(!env.bit(4, 1) && env.bit(4, 0) && r.fflags == fp::kNv, "vmflt with NaN");
  env.set(2, 1, 32, 0x7fc00000);
  r = env.run(opv(0x18, FVV, 4, 2, 3));
  expect_eq(r.fflags, 0, "vmfeq with a quiet NaN");

  // ordered sum with NaN and -0.0
  env.vset(32, 0, 3);
  for (unsigned i = 0; i < 3; ++i) env.set(4, i, 32, 0x80000000);
  env.set(5, 0, 32, 0x80000000);
  r = env.run(opv(0x03, FVV, 6, 4, 5));
  expect(env.get(6, 0, 32) == 0x80000000 && r.fflags == 0, "vfredosum of -0.0");
  env.set(5, 0, 32, 0);
  r = env.run(opv(0x03, FVV, 6, 4, 5));
  expect_eq(env.get(6, 0, 32), 0, "+0 + -0 rounds to +0");
  r = env.run(opv(0x03, FVV, 6, 4, 5), 0, 0, 2);
  expect_eq(env.get(6, 0, 32), 0x80000000, "+0 + -0 rounds down to -0");
  env.set(4, 1, 32, 0x7fc00001);
  r = env.run(opv(0x03, FVV, 6, 4, 5));
  expect(env.get(6, 0, 32) == kCanon32 && r.fflags == 0, "vfredosum with a quiet NaN");
  env.set(4, 1, 32, 0x7f800001);
  r = env.run(opv(0x03, FVV, 6, 4, 5));
  expect(env.get(6, 0, 32) == kCanon32 && r.fflags == fp::kNv, "vfredosum with a signaling NaN");
  env.set(5, 0, 32, 0x7f800002);
  env.set_mask(0, 0);
  r = env.run(opv(0x03, FVV, 6, 4, 5, false));
  expect(env.get(6, 0, 32) == 0x7f800002 && r.fflags == 0, "vfredosum with no active element");
  r = env.run(opv(0x01, FVV, 6, 4, 5, false));
  expect(env.get(6, 0, 32) == kCanon32 && r.fflags == fp::kNv, "vfredusum with no active element");

  env.vset(32, 0, 1);
  env.set(2, 0, 32, 0x3fc00000);
  env.set(3, 0, 32, kTwo32);
  env.set(8, 0, 64, 0x3FF0000000000000ull);
  r = env.run(opv(0x3c, FVV, 8, 2, 3));
  expect_eq(env.get(8, 0, 64), 0x4010000000000000ull, "vfwmacc 1.5 * 2 + 1");
  env.set(2, 0, 32, 0x3f800001);
  env.run(opv(0x12, FVV, 10, 2, 0x0c));
  expect_eq(env.get(10, 0, 64), 0x3FF0000020000000ull, "vfwcvt.f.f.v");
  env.set(12, 0, 64, 0x3FF0000004000000ull);
  env.run(opv(0x12, FVV, 14, 12, 0x15));
  expect_eq(env.get(14, 0, 32), 0x3f800001, "vfncvt.rod.f.f.w");
  env.set(2, 0, 32, 0xc0600000);
  env.run(opv(0x12, FVV, 15, 2, 0x07));
  expect_eq(env.get(15, 0, 32), 0xfffffffd, "vfcvt.rtz.x.f.v -3.5");
  env.run(opv(0x13, FVV, 15, 2, 0x10));
  expect_eq(env.get(15, 0, 32), 1u << 1, "vfclass.v");

  env.vset(16, 0, 2);
  r = env.run(opv(0x00, FVV, 1, 2, 3));
  expect(r.exc, "FP add at SEW 16");
  env.set(4, 0, 32, 0xc0400000);
  r = env.run(opv(0x12, FVV, 1, 4, 0x11));
  expect(!r.exc && env.get(1, 0, 16) == 0xfffd, "vfncvt.x.f.w from binary32 at SEW 16");
  env.set(6, 0, 16, 0xfffe);
  r = env.run(opv(0x12, FVV, 8, 6, 0x0b));
  expect(!r.exc && env.get(8, 0, 32) == 0xc0000000, "vfwcvt.f.x.v to binary32 at SEW 16");
  r = env.run(opv(0x12, FVV, 8, 6, 0x0c));
  expect(r.exc, "vfwcvt.f.f.v at SEW 16");
  r = env.run(opv(0x12, FVV, 1, 4, 0x14));
  expect(r.exc, "vfncvt.f.f.w at SEW 16");
}
