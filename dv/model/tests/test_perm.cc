#include "check.h"

using namespace enc;

namespace {

constexpr uint64_t kPlusZero = 0, kMinusZero = 0x8000000000000000ull;
constexpr uint64_t kOne = 0x3ff0000000000000ull, kTwo53 = 0x4340000000000000ull;
constexpr uint64_t kQuiet = 0x7ff8000000000000ull, kSignaling = 0x7ff4000000000001ull;
constexpr uint64_t kCanonical = 0x7ff8000000000000ull;
constexpr uint8_t kNv = 16, kNx = 1;

bool illegal(const aly::Result& r) { return r.exc && r.cause == 2; }

void slides() {
  tally.group = "perm slides";
  Env env;
  env.vset(8, 0, 64);
  for (unsigned i = 0; i < 64; ++i) env.set(2, i, 8, i + 1);
  env.fill(4, 1, 0xee);
  env.reg_writes.clear();
  env.run(opv(0x0e, IVX, 4, 2, 0), 64);
  expect(env.reg_writes.empty() && env.get(4, 63, 8) == 0xee, "vslideup by vlmax writes nothing");
  env.run(opv(0x0f, IVX, 4, 2, 0), 1000);
  expect(env.get(4, 0, 8) == 0 && env.get(4, 63, 8) == 0, "vslidedown past vlmax reads zero");
  env.run(opv(0x0f, IVX, 4, 2, 0), 60);
  expect(env.get(4, 3, 8) == 64 && env.get(4, 4, 8) == 0, "vslidedown at the vlmax edge");

  env.fill(4, 1, 0xee);
  env.set_mask(0, 0xf0);
  env.run(opv(0x0e, IVI, 4, 2, 2, false));
  expect(env.get(4, 3, 8) == 0xee && env.get(4, 4, 8) == 3 && env.get(4, 8, 8) == 0xee,
         "masked vslideup.vi");
  env.set_vstart(5);
  env.fill(4, 1, 0xee);
  env.run(opv(0x0f, IVI, 4, 2, 1));
  expect(env.get(4, 4, 8) == 0xee && env.get(4, 5, 8) == 7, "vslidedown resumes at vstart");

  env.run(opv(0x0e, MVX, 4, 2, 0), 0x1ff);
  expect(env.get(4, 0, 8) == 0xff && env.get(4, 1, 8) == 1, "vslide1up truncates the scalar");
  expect(illegal(env.run(opv(0x0e, MVX, 2, 2, 0), 1)), "vslide1up over its source");
  env.run(opv(0x0f, MVX, 2, 2, 0), 0x77);
  expect(env.get(2, 0, 8) == 2 && env.get(2, 63, 8) == 0x77, "vslide1down in place");
  expect(illegal(env.run(opv(0x0f, IVV, 4, 2, 1))), "vslidedown.vv reserved");
  expect(illegal(env.run(opv(0x0e, MVV, 4, 2, 1))), "vslide1up.vv reserved");
  expect(illegal(env.run(opv(0x0e, IVX, 0, 2, 0, false), 1)), "masked vslideup into v0");

  env.vset(32, 1, 32);
  expect(illegal(env.run(opv(0x0e, IVX, 5, 2, 0), 1)), "vslideup with a misaligned group");
  env.set(2, 0, 32, 0x3f800000);
  env.run(opv(0x0f, FVF, 6, 2, 0), 0x40000000);
  expect_eq(env.get(6, 31, 32), 0x7fc00000, "vfslide1down with an unboxed scalar");
  env.run(opv(0x0e, FVF, 6, 2, 0), 0xffffffff40000000ull);
  expect(env.get(6, 0, 32) == 0x40000000 && env.get(6, 1, 32) == 0x3f800000, "vfslide1up");
  expect(illegal(env.run(opv(0x0e, FVF, 6, 2, 0), 0, 0, 5)), "vfslide1up with frm 5");
  env.vset(16, 0, 8);
  expect(illegal(env.run(opv(0x0e, FVF, 6, 2, 0), 0)), "vfslide1up at SEW 16");
}

void gathers() {
  tally.group = "perm gathers";
  Env env;
  env.vset(8, 0, 64);
  for (unsigned i = 0; i < 64; ++i) env.set(2, i, 8, i + 1);
  for (unsigned i = 0; i < 64; ++i) env.set(3, i, 8, i * 5);
  env.run(opv(0x0c, IVV, 4, 2, 3));
  expect(env.get(4, 12, 8) == 61 && env.get(4, 13, 8) == 0 && env.get(4, 51, 8) == 0 &&
             env.get(4, 63, 8) == 60,
         "vrgather.vv with out-of-range indices");
  env.run(opv(0x0c, IVX, 4, 2, 0), 1ull << 40);
  expect_eq(env.get(4, 5, 8), 0, "vrgather.vx with a huge index");
  env.run(opv(0x0c, IVI, 4, 2, 31));
  expect_eq(env.get(4, 5, 8), 32, "vrgather.vi");
  expect(illegal(env.run(opv(0x0c, IVV, 3, 2, 3))), "vrgather over its index");

  env.vset(8, 3, 256);
  expect(illegal(env.run(opv(0x0e, IVV, 8, 16, 24))), "vrgatherei16 with index EMUL 16");
  env.vset(64, 0, 8);
  for (unsigned i = 0; i < 8; ++i) env.set(8, i, 64, 100 + i);
  for (unsigned i = 0; i < 8; ++i) env.set(9, i, 16, i == 3 ? 8 : 7 - i);
  env.run(opv(0x0e, IVV, 10, 8, 9));
  expect(env.get(10, 0, 64) == 107 && env.get(10, 3, 64) == 0, "vrgatherei16 at SEW 64");
  expect(illegal(env.run(opv(0x0e, IVV, 9, 8, 9))), "vrgatherei16 over its index");
}

void compress() {
  tally.group = "perm compress";
  Env env;
  env.vset(16, 1, 64);
  for (unsigned i = 0; i < 64; ++i) env.set(2, i, 16, i + 1);
  env.fill(1, 1, 0);
  env.fill(8, 2, 0x55);
  env.reg_writes.clear();
  env.run(opv(0x17, MVV, 8, 2, 1));
  expect(env.reg_writes.empty() && env.get(8, 0, 16) == 0x5555, "vcompress with no bit set");
  env.fill(1, 1, 0xff);
  env.run(opv(0x17, MVV, 8, 2, 1));
  expect(env.get(8, 0, 16) == 1 && env.get(8, 63, 16) == 64, "vcompress with every bit set");
  env.vset(16, 1, 10);
  env.fill(8, 2, 0x55);
  env.run(opv(0x17, MVV, 8, 2, 1));
  expect(env.get(8, 9, 16) == 10 && env.get(8, 10, 16) == 0x5555, "vcompress leaves the tail");
  expect(illegal(env.run(opv(0x17, MVV, 8, 2, 1, false))), "vcompress masked is reserved");
  expect(illegal(env.run(opv(0x17, MVV, 8, 2, 9))), "vcompress over its mask");
  env.set_vstart(1);
  expect(illegal(env.run(opv(0x17, MVV, 8, 2, 1))), "vcompress with vstart != 0");
}

void mask_unit() {
  tally.group = "perm mask unit";
  Env env;
  env.vset(8, 0, 40);
  env.set_mask(2, 0x2800000028ull);
  aly::Result r = env.run(opv(0x10, MVV, 5, 2, 0x10));
  expect(r.rd_kind == 1 && r.rd == 5 && r.data == 4, "vcpop.m");
  r = env.run(opv(0x10, MVV, 5, 2, 0x11));
  expect_eq(r.data, 3, "vfirst.m");
  env.set_mask(0, 0x0000000020ull);
  r = env.run(opv(0x10, MVV, 5, 2, 0x10, false));
  expect_eq(r.data, 1, "masked vcpop.m");
  env.set_mask(0, 0x0800000000ull);
  r = env.run(opv(0x10, MVV, 5, 2, 0x11, false));
  expect_eq(r.data, 35, "masked vfirst.m");
  env.vset(8, 0, 3);
  r = env.run(opv(0x10, MVV, 5, 2, 0x11));
  expect_eq(r.data, ~0ull, "vfirst.m finds nothing below vl");
  env.set_vstart(1);
  expect(illegal(env.run(opv(0x10, MVV, 5, 2, 0x10))), "vcpop.m with vstart != 0");
  env.set_vstart(1);
  expect(illegal(env.run(opv(0x10, MVV, 5, 2, 0x11))), "vfirst.m with vstart != 0");

  env.vset(8, 0, 8);
  env.set_mask(2, 0x28);
  env.fill(3, 1, 0);
  env.run(opv(0x14, MVV, 3, 2, 0x01));
  expect_eq(env.get(3, 0, 8), 0x07, "vmsbf.m");
  env.run(opv(0x14, MVV, 3, 2, 0x03));
  expect_eq(env.get(3, 0, 8), 0x0f, "vmsif.m");
  env.run(opv(0x14, MVV, 3, 2, 0x02));
  expect_eq(env.get(3, 0, 8), 0x08, "vmsof.m");
  env.set_mask(0, 0xf0);
  env.set_mask(3, 0xff00);
  env.run(opv(0x14, MVV, 3, 2, 0x01, false));
  expect_eq(env.get(3, 0, 8), 0x10, "masked vmsbf.m finds bit 5");
  env.set_mask(2, 0);
  env.run(opv(0x14, MVV, 3, 2, 0x03));
  expect_eq(env.get(3, 0, 8), 0xff, "vmsif.m with no bit set");
  expect(illegal(env.run(opv(0x14, MVV, 2, 2, 0x01))), "vmsbf.m in place");
  expect(illegal(env.run(opv(0x14, MVV, 0, 2, 0x02, false))), "masked vmsof.m into v0");

  env.vset(32, 1, 12);
  env.set_mask(1, 0xd0d);
  env.fill(4, 2, 0xaa);
  env.run(opv(0x14, MVV, 4, 1, 0x10));
  expect(env.get(4, 0, 32) == 0 && env.get(4, 1, 32) == 1 && env.get(4, 3, 32) == 2 &&
             env.get(4, 11, 32) == 5 && env.get(4, 12, 32) == 0xaaaaaaaa,
         "viota.m");
  expect(illegal(env.run(opv(0x14, MVV, 4, 5, 0x10))), "viota.m over its source");
  env.set_vstart(2);
  expect(illegal(env.run(opv(0x14, MVV, 4, 1, 0x10))), "viota.m with vstart != 0");
  env.set_vstart(2);
  env.run(opv(0x14, MVV, 4, 0, 0x11));
  expect(env.get(4, 1, 32) == 1 && env.get(4, 2, 32) == 2 && env.get(4, 11, 32) == 11, "vid.v");
  env.fill(4, 2, 0xaa);
  env.set_vstart(2);
  env.run(opv(0x14, MVV, 4, 0, 0x11));
  expect(env.get(4, 1, 32) == 0xaaaaaaaa && env.get(4, 2, 32) == 2, "vid.v from vstart");
  expect(illegal(env.run(opv(0x14, MVV, 4, 1, 0x11))), "vid.v with vs2 != 0");
  expect(illegal(env.run(opv(0x14, MVV, 4, 0, 0x12))), "reserved mask-unary code");
}

void scalar_moves() {
  tally.group = "perm scalar moves";
  Env env;
  env.vset(32, 3, 5);
  env.set(8, 0, 32, 0x3f800000);
  env.set_vstart(7);
  env.reg_writes.clear();
  env.run(opv(0x10, MVX, 8, 0, 0), 9);
  expect(env.reg_writes.empty(), "vmv.s.x with vstart >= vl writes nothing");
  env.set_vstart(4);
  env.run(opv(0x10, MVX, 8, 0, 0), 9);
  expect_eq(env.get(8, 0, 32), 9, "vmv.s.x with vstart < vl");
  expect(illegal(env.run(opv(0x10, MVX, 8, 0, 0, false), 9)), "masked vmv.s.x");
  expect(illegal(env.run(opv(0x10, MVV, 3, 8, 0, false))), "masked vmv.x.s");
  env.set(8, 0, 32, 0xbf800000);
  aly::Result r = env.run(opv(0x10, FVV, 3, 8, 0));
  expect(r.rd_kind == 2 && r.data == 0xffffffffbf800000ull, "vfmv.f.s boxes FP32");
  env.vset(64, 0, 0);
  env.reg_writes.clear();
  env.run(opv(0x10, FVF, 8, 0, 0), kOne);
  expect(env.reg_writes.empty(), "vfmv.s.f with vl = 0");
  r = env.run(opv(0x10, FVV, 3, 8, 0));
  expect_eq(r.data, 0xbf800000ull, "vfmv.f.s ignores vl");
  r = env.run(opv(0x10, FVV, 3, 8, 0), 0, 0, 7);
  expect(illegal(r), "vfmv.f.s with frm 7");
  env.run(enc::vsetvl(1, 1, 2), 4, 1ull << 63);
  expect(illegal(env.run(opv(0x10, MVV, 5, 2, 0x10))), "vcpop.m with vill");
  expect(illegal(env.run(opv(0x10, MVV, 5, 2, 0))), "vmv.x.s with vill");
}

void integer_reductions() {
  tally.group = "perm integer reductions";
  Env env;
  env.vset(8, 3, 256);
  for (unsigned i = 0; i < 256; ++i) env.set(8, i, 8, i);
  env.set(1, 0, 8, 3);
  env.run(opv(0x00, MVV, 2, 8, 1));
  expect_eq(env.get(2, 0, 8), (3 + 255 * 128) & 0xff, "vredsum.vs wraps at SEW");
  env.run(opv(0x05, MVV, 2, 8, 1));
  expect_eq(env.get(2, 0, 8), 0x80, "vredmin.vs is signed");
  env.run(opv(0x07, MVV, 2, 8, 1));
  expect_eq(env.get(2, 0, 8), 0x7f, "vredmax.vs is signed");
  env.run(opv(0x03, MVV, 2, 8, 1));
  expect_eq(env.get(2, 0, 8), 3, "vredxor.vs");
  env.set_mask(0, 0x6);
  env.run(opv(0x02, MVV, 0, 8, 1, false));
  expect_eq(env.get(0, 0, 8), 3, "masked vredor.vs into v0");
  expect(illegal(env.run(opv(0x00, MVV, 2, 9, 1))), "reduction with a misaligned source");
  expect(illegal(env.run(opv(0x00, MVX, 2, 8, 1))), "vredsum.vx reserved");
  env.vset(64, 0, 8);
  expect(illegal(env.run(opv(0x31, IVV, 2, 8, 1))), "vwredsum.vs at SEW 64");
  expect(illegal(env.run(opv(0x30, IVX, 2, 8, 1))), "vwredsumu.vx reserved");
  env.vset(32, 0, 2);
  env.set(8, 0, 32, 0xffffffff);
  env.set(8, 1, 32, 0xffffffff);
  env.set(1, 0, 64, 0);
  env.run(opv(0x31, IVV, 2, 8, 1));
  expect_eq(env.get(2, 0, 64), ~1ull, "vwredsum.vs sign-extends");
  env.run(opv(0x30, IVV, 2, 8, 1));
  expect_eq(env.get(2, 0, 64), 0x1fffffffeull, "vwredsumu.vs");
}

void fp_reductions() {
  tally.group = "perm fp reductions";
  Env env;
  env.vset(64, 0, 4);
  env.set(8, 0, 64, kMinusZero);
  env.set(8, 1, 64, kMinusZero);
  env.set(8, 2, 64, kMinusZero);
  env.set(8, 3, 64, kMinusZero);
  env.set(1, 0, 64, kMinusZero);
  aly::Result r = env.run(opv(0x03, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == kMinusZero && r.fflags == 0, "ordered sum of -0.0");
  env.set(1, 0, 64, kPlusZero);
  env.run(opv(0x03, FVV, 2, 8, 1));
  expect_eq(env.get(2, 0, 64), kPlusZero, "+0 plus -0 rounding to nearest");
  env.run(opv(0x03, FVV, 2, 8, 1), 0, 0, 2);
  expect_eq(env.get(2, 0, 64), kMinusZero, "+0 plus -0 rounding down");

  env.set(8, 1, 64, kQuiet | 5);
  r = env.run(opv(0x03, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == kCanonical && r.fflags == 0, "ordered sum with a quiet NaN");
  env.set(8, 2, 64, kSignaling);
  r = env.run(opv(0x03, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == kCanonical && r.fflags == kNv, "ordered sum with a signaling NaN");

  env.set(8, 0, 64, kTwo53);
  env.set(8, 1, 64, kOne);
  env.set(8, 2, 64, kTwo53 | kMinusZero);
  env.set(8, 3, 64, kOne);
  r = env.run(opv(0x03, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == kOne && r.fflags == kNx, "ordered sum rounds in element order");
  r = env.run(opv(0x01, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == kOne && r.fflags == kNx, "unordered sum in element order");

  env.set_mask(0, 0);
  env.set(1, 0, 64, kSignaling);
  r = env.run(opv(0x03, FVV, 2, 8, 1, false));
  expect(env.get(2, 0, 64) == kSignaling && r.fflags == 0, "vfredosum with no active element");
  r = env.run(opv(0x01, FVV, 2, 8, 1, false));
  expect(env.get(2, 0, 64) == kCanonical && r.fflags == kNv, "vfredusum with no active element");
  r = env.run(opv(0x05, FVV, 2, 8, 1, false));
  expect(env.get(2, 0, 64) == kSignaling && r.fflags == 0, "vfredmin with no active element");

  env.set(1, 0, 64, kQuiet);
  env.set(8, 0, 64, kPlusZero);
  env.set(8, 1, 64, kMinusZero);
  env.set(8, 2, 64, kOne);
  env.set(8, 3, 64, kQuiet);
  r = env.run(opv(0x05, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == kMinusZero && r.fflags == 0, "vfredmin orders -0 below +0");
  r = env.run(opv(0x07, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == kOne && r.fflags == 0, "vfredmax skips quiet NaNs");
  env.set(8, 3, 64, kSignaling);
  r = env.run(opv(0x07, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == kOne && r.fflags == kNv, "vfredmax with a signaling NaN");

  env.vset(64, 0, 0);
  env.reg_writes.clear();
  r = env.run(opv(0x03, FVV, 2, 8, 1));
  expect(env.reg_writes.empty() && r.fflags == 0, "FP reduction with vl = 0");
  env.vset(64, 0, 4);
  expect(illegal(env.run(opv(0x33, FVV, 2, 8, 1))), "vfwredosum at SEW 64");
  expect(illegal(env.run(opv(0x03, FVF, 2, 8, 1))), "vfredosum.vf reserved");
  expect(illegal(env.run(opv(0x01, FVV, 2, 8, 1), 0, 0, 6)), "vfredusum with frm 6");
  env.set_vstart(1);
  expect(illegal(env.run(opv(0x03, FVV, 2, 8, 1))), "FP reduction with vstart != 0");

  env.vset(32, 0, 3);
  env.set(8, 0, 32, 0x3f800000);
  env.set(8, 1, 32, 0x7f800001);
  env.set(8, 2, 32, 0x3f800000);
  env.set(1, 0, 64, kOne);
  r = env.run(opv(0x33, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == kCanonical && r.fflags == kNv, "vfwredosum widens a signaling NaN");
  env.set(8, 1, 32, 0x33800000);
  r = env.run(opv(0x31, FVV, 2, 8, 1));
  expect(env.get(2, 0, 64) == 0x4008000008000000ull && r.fflags == 0, "vfwredusum sums at FP64");
}

}  // namespace

void test_perm_rules() {
  slides();
  gathers();
  compress();
  mask_unit();
  scalar_moves();
  integer_reductions();
  fp_reductions();
}
