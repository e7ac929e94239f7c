#include "check.h"

using namespace enc;

namespace {

uint32_t vle32_for_test() { return mem(false, 1, 0, true, 0, 1, 32, 4); }

}  // namespace

void test_config() {
  tally.group = "config";
  Env env;
  aly::Result r = env.run(vsetvli(5, 6, vtypei(8, 0)), 100);
  expect_eq(r.rd_kind, 1, "vsetvli x destination");
  expect_eq(r.rd, 5, "vsetvli rd");
  expect_eq(r.data, 64, "e8 m1 avl 100");
  expect_eq(env.vset(32, 3, 100), 100, "e32 m8 avl 100");
  expect_eq(env.vset(32, 3, 1000), 128, "e32 m8 clamps to vlmax");
  expect_eq(env.vset(8, -3, 100), 8, "e8 mf8 vlmax 8");

  env.vset(64, -1, 5);
  expect_eq(env.model->vtype(), 1ull << 63, "e64 mf2 sets vill");
  expect_eq(env.model->vl(), 0, "vill clears vl");
  env.run(vsetvli(1, 1, (4u << 3)), 5);
  expect_eq(env.model->vtype(), 1ull << 63, "sew 128 sets vill");
  env.run(vsetvl(1, 1, 2), 5, 1ull << 8);
  expect_eq(env.model->vtype(), 1ull << 63, "reserved vtype bit sets vill");
  env.run(vsetvli(1, 1, 4), 5);
  expect_eq(env.model->vtype(), 1ull << 63, "lmul code 4 sets vill");

  uint32_t add = opv(0x00, IVV, 1, 2, 3);
  env.set_vstart(7);
  r = env.run(add);
  expect(r.exc && r.cause == 2 && r.tval == add && r.source == 1, "vill makes vadd illegal");
  expect_eq(r.vstart, 7, "illegal leaves vstart");
  env.set_vstart(0);
  env.fill(2, 1, 0x5a);
  r = env.run(opv(0x27, IVI, 1, 2, 0));
  expect(!r.exc && env.get(1, 10, 8) == 0x5a, "vmv1r.v runs under vill");
  r = env.run(opv(0x10, MVV, 3, 2, 0));
  expect(r.exc && r.cause == 2, "vmv.x.s illegal under vill");

  env.vset(8, 0, 20);
  r = env.run(vsetvli(0, 0, vtypei(16, 1)));
  expect_eq(env.model->vl(), 20, "x0,x0 keeps vl");
  env.vset(8, 0, 64);
  env.run(vsetvli(0, 0, vtypei(16, 0)));
  expect(env.model->vl() == 0 && env.model->vtype() == 1ull << 63, "x0,x0 changing vlmax sets vill");
  r = env.run(vsetvli(3, 0, vtypei(16, 2, true, true)));
  expect_eq(r.data, 128, "rd != x0, rs1 = x0 gives vlmax");
  expect_eq(env.model->vtype(), vtypei(16, 2, true, true), "vta and vma kept");
  r = env.run(vsetivli(4, 17, vtypei(32, 0)));
  expect_eq(r.data, 16, "vsetivli clamps uimm");
  r = env.run(vsetivli(4, 0, vtypei(32, 0)));
  expect_eq(r.data, 0, "vsetivli with uimm 0 gives vl 0");
  r = env.run(vsetvl(4, 5, 6), 9, vtypei(64, 1));
  expect_eq(r.data, 9, "vsetvl");

  // vector CSRs
  r = env.run(csr(2, 7, 0, 0xc22));
  expect_eq(r.data, 64, "vlenb");
  r = env.run(csr(1, 0, 5, 0xc20), 3);
  expect(r.exc && r.cause == 2, "write to vl is illegal");
  r = env.run(csr(2, 7, 0, 0xc20));
  expect(!r.exc && r.data == 9, "csrr vl");
  r = env.run(csr(2, 7, 0, 0xc21));
  expect_eq(r.data, vtypei(64, 1), "csrr vtype");
  env.run(csr(5, 0, 3, 0x00a));
  env.run(csr(6, 0, 1, 0x009));
  r = env.run(csr(2, 7, 0, 0x00f));
  expect_eq(r.data, 7, "vcsr packs vxrm and vxsat");
  env.run(csr(5, 0, 4, 0x00f));
  expect(env.model->vxrm() == 2 && !env.model->vxsat(), "csrwi vcsr");
  env.run(csr(7, 0, 4, 0x00f));
  expect_eq(env.model->vxrm(), 0, "csrci vcsr");
  env.set_vstart(1000);
  expect_eq(env.model->vstart(), 1000 & 511, "vstart keeps nine bits");
  env.set_vstart(0);

  aly::ModelConfig strict;
  strict.spike_legality = true;
  Env sim(strict);
  sim.vset(32, 0, 8);
  sim.set_vstart(2);
  r = sim.run(add);
  expect(r.exc && r.cause == 2 && r.vstart == 2, "simulator legality: vadd with vstart != 0");
  r = sim.run(vle32_for_test());
  expect(!r.exc, "simulator legality: loads resume from vstart");
  sim.run(vsetvli(1, 1, 4u << 3), 5);
  r = sim.run(opv(0x27, IVI, 1, 2, 0));
  expect(r.exc && r.cause == 2, "simulator legality: vmv1r.v under vill");
}

void test_integer() {
  tally.group = "integer";
  Env env;
  env.vset(32, 0, 16);
  for (unsigned i = 0; i < 16; ++i) {
    env.set(2, i, 32, i);
    env.set(3, i, 32, 10 * i);
  }
  env.run(opv(0x00, IVV, 1, 2, 3));
  expect_eq(env.get(1, 7, 32), 77, "vadd.vv");
  env.run(opv(0x02, IVX, 1, 3, 0), 5);
  expect_eq(env.get(1, 0, 32), 0xfffffffb, "vsub.vx wraps");
  env.run(opv(0x03, IVI, 1, 2, 0x1f));
  expect_eq(env.get(1, 4, 32), 0xfffffffb, "vrsub.vi -1 - 4");
  env.run(opv(0x05, IVX, 1, 2, 0), static_cast<uint64_t>(-3));
  expect_eq(env.get(1, 9, 32), 0xfffffffd, "vmin.vx signed");
  env.run(opv(0x04, IVX, 1, 2, 0), static_cast<uint64_t>(-3));
  expect_eq(env.get(1, 9, 32), 9, "vminu.vx");

  // masked, tail undisturbed
  env.fill(4, 1, 0xee);
  env.set_mask(0, 0x5555);
  env.vset(32, 0, 10);
  env.reg_writes.clear();
  env.run(opv(0x00, IVV, 4, 2, 3, false));
  expect_eq(env.get(4, 2, 32), 22, "active element written");
  expect_eq(env.get(4, 3, 32), 0xeeeeeeee, "masked-off element kept");
  expect_eq(env.get(4, 12, 32), 0xeeeeeeee, "tail kept");
  expect(env.reg_writes.size() == 1 && env.reg_writes[0] == 4, "observer names v4 once");
  aly::Result r = env.run(opv(0x00, IVV, 0, 2, 3, false));
  expect(r.exc && r.cause == 2, "masked vadd into v0 is illegal");

  // vstart resumption
  env.fill(5, 1, 0);
  env.set_vstart(3);
  r = env.run(opv(0x00, IVV, 5, 2, 3));
  expect(env.get(5, 2, 32) == 0 && env.get(5, 3, 32) == 33, "elements below vstart kept");
  expect_eq(r.vstart, 0, "vstart cleared");
  env.set_vstart(12);
  env.reg_writes.clear();
  env.run(opv(0x00, IVV, 6, 2, 3));
  expect(env.reg_writes.empty(), "vstart >= vl writes nothing");

  // shifts mask the amount
  env.vset(8, 0, 4);
  env.set(2, 0, 8, 0x81);
  env.run(opv(0x25, IVX, 1, 2, 0), 9);
  expect_eq(env.get(1, 0, 8), 0x02, "vsll.vx uses low 3 bits");
  env.run(opv(0x29, IVI, 1, 2, 7));
  expect_eq(env.get(1, 0, 8), 0xff, "vsra.vi");

  // multiply and divide
  env.vset(64, 0, 2);
  env.set(2, 0, 64, 0x8000000000000000ull);
  env.set(3, 0, 64, ~0ull);
  env.run(opv(0x21, MVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 64), 0x8000000000000000ull, "vdiv overflow");
  env.run(opv(0x23, MVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 64), 0, "vrem overflow");
  env.set(3, 0, 64, 0);
  env.run(opv(0x20, MVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 64), ~0ull, "vdivu by zero");
  env.run(opv(0x22, MVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 64), 0x8000000000000000ull, "vremu by zero");
  env.set(2, 0, 64, ~0ull);
  env.set(3, 0, 64, ~0ull);
  env.run(opv(0x24, MVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 64), ~0ull - 1, "vmulhu");
  env.run(opv(0x27, MVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 64), 0, "vmulh -1 * -1");
  env.run(opv(0x26, MVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 64), ~0ull, "vmulhsu -1 * (2^64 - 1)");
  env.set(1, 0, 64, 5);
  env.set(2, 0, 64, 3);
  env.set(3, 0, 64, 4);
  env.run(opv(0x2d, MVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 64), 17, "vmacc");
  env.run(opv(0x29, MVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 64), 71, "vmadd");

  // carry
  env.vset(8, 0, 2);
  env.set(2, 0, 8, 0xff);
  env.set(3, 0, 8, 0x00);
  env.set_mask(0, 1);
  env.run(opv(0x10, IVV, 1, 2, 3, false));
  expect_eq(env.get(1, 0, 8), 0, "vadc wraps with carry");
  env.run(opv(0x11, IVV, 4, 2, 3, false));
  expect(env.bit(4, 0), "vmadc carry out");
  env.run(opv(0x11, IVV, 4, 2, 3, true));
  expect(!env.bit(4, 0), "vmadc without carry in");
  r = env.run(opv(0x10, IVV, 1, 2, 3, true));
  expect(r.exc, "vadc with vm=1 reserved");
  env.set(5, 0, 8, 7);
  env.set(5, 1, 8, 9);
  env.set(2, 1, 8, 1);
  env.run(opv(0x17, IVV, 6, 2, 5, false));
  expect(env.get(6, 0, 8) == 7 && env.get(6, 1, 8) == 1, "vmerge.vvm");
  env.run(opv(0x17, IVI, 6, 0, 0x1e));
  expect(env.get(6, 0, 8) == 0xfe && env.get(6, 1, 8) == 0xfe, "vmv.v.i");
  r = env.run(opv(0x17, IVI, 6, 2, 1));
  expect(r.exc, "vmv.v.i with vs2 != 0 reserved");
}

void test_fixed_point() {
  tally.group = "fixed-point";
  Env env;
  env.vset(8, 0, 2);
  env.set(2, 0, 8, 5);
  env.set(3, 0, 8, 2);
  env.set(2, 1, 8, 5);
  env.set(3, 1, 8, 0);
  const uint64_t want_7[4] = {4, 4, 3, 3};
  const uint64_t want_5[4] = {3, 2, 2, 3};
  for (unsigned mode = 0; mode < 4; ++mode) {
    env.run(csr(5, 0, mode, 0x00a));
    env.run(opv(0x08, MVV, 1, 2, 3));
    expect_eq(env.get(1, 0, 8), want_7[mode], "vaaddu 5 + 2");
    expect_eq(env.get(1, 1, 8), want_5[mode], "vaaddu 5 + 0");
  }
  env.run(csr(5, 0, 0, 0x00a));
  env.set(2, 0, 8, 7);
  env.run(opv(0x2a, IVI, 1, 2, 2));
  expect_eq(env.get(1, 0, 8), 2, "vssrl rnu 7 >> 2");
  env.run(csr(5, 0, 2, 0x00a));
  env.run(opv(0x2a, IVI, 1, 2, 2));
  expect_eq(env.get(1, 0, 8), 1, "vssrl rdn 7 >> 2");
  env.run(csr(5, 0, 0, 0x00a));

  env.set(2, 0, 8, 0x80);
  env.set(3, 0, 8, 0x80);
  env.set(2, 1, 8, 64);
  env.set(3, 1, 8, 64);
  env.run(opv(0x27, IVV, 1, 2, 3));
  expect(env.get(1, 0, 8) == 0x7f && env.model->vxsat(), "vsmul saturates -1 * -1");
  expect_eq(env.get(1, 1, 8), 32, "vsmul 0.5 * 0.5");
  env.run(csr(5, 0, 0, 0x009));
  env.set(2, 0, 8, 100);
  env.set(3, 0, 8, 100);
  env.set(2, 1, 8, 1);
  env.set(3, 1, 8, 1);
  env.run(opv(0x21, IVV, 1, 2, 3));
  expect(env.get(1, 0, 8) == 127 && env.get(1, 1, 8) == 2 && env.model->vxsat(), "vsadd");
  env.run(csr(5, 0, 0, 0x009));
  env.run(opv(0x21, IVV, 1, 2, 3, false));
  env.set_mask(0, 2);
  env.run(opv(0x21, IVV, 1, 2, 3, false));
  expect(!env.model->vxsat(), "masked-off saturation does not set vxsat");
  env.set(2, 0, 8, 200);
  env.run(opv(0x20, IVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 8), 255, "vsaddu saturates");
  env.set(2, 0, 8, 0x9c);
  env.run(opv(0x23, IVV, 1, 2, 3));
  expect_eq(env.get(1, 0, 8), 0x80, "vssub -100 - 100");

  // narrowing clip from 16 bits
  env.vset(8, 0, 2);
  env.set(4, 0, 16, 1000);
  env.set(4, 1, 16, 0xfc18);
  env.run(opv(0x2f, IVI, 1, 4, 2));
  expect(env.get(1, 0, 8) == 127 && env.get(1, 1, 8) == 0x80, "vnclip saturates both ways");
  env.run(opv(0x2e, IVI, 1, 4, 2));
  expect_eq(env.get(1, 0, 8), 250, "vnclipu 1000 >> 2");
  env.set(4, 0, 16, 0x1234);
  env.run(opv(0x2c, IVI, 1, 4, 4));
  expect_eq(env.get(1, 0, 8), 0x23, "vnsrl.wi");
}

void test_widening() {
  tally.group = "widening";
  Env env;
  env.vset(16, 0, 32);
  for (unsigned i = 0; i < 32; ++i) {
    env.set(2, i, 16, 0xffff);
    env.set(3, i, 16, i);
  }
  env.run(opv(0x31, MVV, 4, 2, 3));
  expect_eq(env.get(4, 31, 32), 30, "vwadd sign-extends (element 31 in v5)");
  env.run(opv(0x30, MVV, 4, 2, 3));
  expect_eq(env.get(4, 31, 32), 0xffff + 31, "vwaddu");
  env.run(opv(0x3b, MVV, 4, 2, 3));
  expect_eq(env.get(4, 3, 32), 0xfffffffd, "vwmul -1 * 3");
  env.run(opv(0x3c, MVV, 4, 2, 3));
  expect_eq(env.get(4, 3, 32), 0xfffffffd + 3 * 0xffff, "vwmaccu");
  env.run(opv(0x35, MVV, 6, 4, 3));
  expect_eq(env.get(6, 3, 32), 0xfffffffd + 3 * 0xffff + 3, "vwadd.wv");

  aly::Result r = env.run(opv(0x31, MVV, 4, 4, 6));
  expect(r.exc, "widening source in the low half of the destination");
  r = env.run(opv(0x31, MVV, 4, 5, 6));
  expect(!r.exc, "widening source in the high half of the destination");
  r = env.run(opv(0x31, MVV, 5, 2, 3));
  expect(r.exc, "misaligned widening destination");
  env.vset(16, 3, 8);
  r = env.run(opv(0x31, MVV, 8, 16, 24));
  expect(r.exc, "widening at LMUL 8");
  env.vset(64, 0, 8);
  r = env.run(opv(0x31, MVV, 8, 16, 24));
  expect(r.exc, "widening at SEW 64");

  env.vset(8, 0, 8);
  r = env.run(opv(0x2c, IVI, 0, 0, 3));
  expect(!r.exc, "vnsrl.wi v0, v0, 3");
  r = env.run(opv(0x2c, IVI, 1, 0, 3));
  expect(r.exc, "vnsrl.wi v1, v0, 3");

  env.vset(32, 3, 8);
  env.set(6, 0, 8, 0x80);
  r = env.run(opv(0x12, MVV, 0, 6, 0x04));
  expect(!r.exc && env.get(0, 0, 32) == 0x80, "vzext.vf4 v0, v6 at LMUL 8");
  env.set(6, 0, 8, 0x80);
  r = env.run(opv(0x12, MVV, 8, 6, 0x05));
  expect_eq(env.get(8, 0, 32), 0xffffff80, "vsext.vf4");
  r = env.run(opv(0x12, MVV, 0, 4, 0x04));
  expect(r.exc, "vzext.vf4 v0, v4 at LMUL 8");
  env.vset(32, 0, 8);
  r = env.run(opv(0x12, MVV, 8, 6, 0x02));
  expect(r.exc, "vzext.vf8 at SEW 32");
}

void test_mask() {
  tally.group = "mask";
  Env env;
  env.vset(8, 0, 16);
  for (unsigned i = 0; i < 16; ++i) env.set(2, i, 8, i);
  env.fill(1, 1, 0xff);
  env.run(opv(0x18, IVI, 1, 2, 5));
  expect(env.get(1, 0, 16) == 0x0020 && env.bit(1, 16) && env.bit(1, 511), "vmseq.vi, tail kept");
  env.run(opv(0x1b, IVX, 3, 2, 0), 8);
  expect_eq(env.get(3, 0, 16), 0x00ff, "vmslt.vx");
  env.run(opv(0x1f, IVI, 4, 2, 3));
  expect_eq(env.get(4, 0, 16), 0xfff0, "vmsgt.vi");
  env.run(opv(0x19, MVV, 5, 3, 4));
  expect_eq(env.get(5, 0, 16), 0x00f0, "vmand.mm");
  env.run(opv(0x1e, MVV, 5, 3, 4));
  expect_eq(env.get(5, 0, 16), 0x0000, "vmnor.mm");
  env.run(opv(0x18, MVV, 5, 3, 4));
  expect_eq(env.get(5, 0, 16), 0x000f, "vmandn.mm");

  aly::Result r = env.run(opv(0x10, MVV, 9, 5, 0x10));
  expect(r.rd_kind == 1 && r.rd == 9 && r.data == 4, "vcpop.m");
  r = env.run(opv(0x10, MVV, 9, 4, 0x11));
  expect_eq(r.data, 4, "vfirst.m");
  env.set_mask(6, 0);
  r = env.run(opv(0x10, MVV, 9, 6, 0x11));
  expect_eq(r.data, ~0ull, "vfirst.m with no bit");
  env.set_mask(0, 0x00f0);
  r = env.run(opv(0x10, MVV, 9, 3, 0x10, false));
  expect_eq(r.data, 4, "masked vcpop.m");
  env.set_vstart(1);
  r = env.run(opv(0x10, MVV, 9, 3, 0x10));
  expect(r.exc && r.cause == 2, "vcpop.m with vstart != 0");
  env.set_vstart(0);

  env.set_mask(6, 0x14);
  env.vset(8, 0, 8);
  env.fill(7, 1, 0);
  env.run(opv(0x14, MVV, 7, 6, 0x01));
  expect_eq(env.get(7, 0, 8), 0x03, "vmsbf.m");
  env.run(opv(0x14, MVV, 7, 6, 0x03));
  expect_eq(env.get(7, 0, 8), 0x07, "vmsif.m");
  env.run(opv(0x14, MVV, 7, 6, 0x02));
  expect_eq(env.get(7, 0, 8), 0x04, "vmsof.m");
  r = env.run(opv(0x14, MVV, 6, 6, 0x02));
  expect(r.exc, "vmsof.m vd == vs2");
  env.set_mask(0, 0xf8);
  env.set(7, 0, 8, 0);
  env.run(opv(0x14, MVV, 7, 6, 0x01, false));
  expect_eq(env.get(7, 0, 8), 0x08, "masked vmsbf.m ignores inactive bits");

  env.run(opv(0x14, MVV, 8, 6, 0x10));
  const uint8_t iota[8] = {0, 0, 0, 1, 1, 2, 2, 2};
  bool ok = true;
  for (unsigned i = 0; i < 8; ++i) ok = ok && env.get(8, i, 8) == iota[i];
  expect(ok, "viota.m");
  r = env.run(opv(0x14, MVV, 6, 6, 0x10));
  expect(r.exc, "viota.m over its source");
  env.vset(16, 1, 40);
  env.run(opv(0x14, MVV, 10, 0, 0x11));
  expect_eq(env.get(10, 39, 16), 39, "vid.v across v11");
}

void test_permute() {
  tally.group = "permute";
  Env env;
  env.vset(32, 0, 16);
  for (unsigned i = 0; i < 16; ++i) env.set(2, i, 32, 100 + i);
  env.fill(4, 1, 7);
  env.run(opv(0x0e, IVI, 4, 2, 3));
  expect(env.get(4, 2, 32) == 0x07070707 && env.get(4, 3, 32) == 100, "vslideup.vi");
  env.run(opv(0x0f, IVI, 5, 2, 3));
  expect(env.get(5, 12, 32) == 115 && env.get(5, 13, 32) == 0, "vslidedown.vi past vlmax");
  env.run(opv(0x0f, IVX, 5, 2, 0), ~0ull);
  expect_eq(env.get(5, 0, 32), 0, "vslidedown.vx huge offset");
  env.run(opv(0x0e, MVX, 6, 2, 0), 55);
  expect(env.get(6, 0, 32) == 55 && env.get(6, 1, 32) == 100, "vslide1up.vx");
  env.run(opv(0x0f, MVX, 7, 2, 0), 55);
  expect(env.get(7, 15, 32) == 55 && env.get(7, 0, 32) == 101, "vslide1down.vx");
  aly::Result r = env.run(opv(0x0e, IVI, 2, 2, 1));
  expect(r.exc, "vslideup over its source");

  for (unsigned i = 0; i < 16; ++i) env.set(3, i, 32, 15 - i);
  env.set(3, 0, 32, 99);
  env.run(opv(0x0c, IVV, 8, 2, 3));
  expect(env.get(8, 0, 32) == 0 && env.get(8, 1, 32) == 114, "vrgather.vv");
  env.run(opv(0x0c, IVX, 8, 2, 0), 4);
  expect_eq(env.get(8, 9, 32), 104, "vrgather.vx");
  for (unsigned i = 0; i < 16; ++i) env.set(9, i, 16, i ^ 1);
  env.run(opv(0x0e, IVV, 8, 2, 9));
  expect_eq(env.get(8, 4, 32), 105, "vrgatherei16.vv");
  r = env.run(opv(0x0c, IVV, 2, 2, 3));
  expect(r.exc, "vrgather over its source");

  env.set_mask(1, 0xaaaa);
  env.fill(10, 1, 0);
  env.run(opv(0x17, MVV, 10, 2, 1));
  expect(env.get(10, 0, 32) == 101 && env.get(10, 7, 32) == 115 && env.get(10, 8, 32) == 0,
         "vcompress.vm");
  r = env.run(opv(0x17, MVV, 1, 2, 1));
  expect(r.exc, "vcompress over its mask");

  env.run(opv(0x27, IVI, 12, 2, 1));
  expect_eq(env.get(12, 3, 32), 103, "vmv2r.v");
  r = env.run(opv(0x27, IVI, 13, 2, 1));
  expect(r.exc, "vmv2r.v misaligned");
  r = env.run(opv(0x27, IVI, 12, 2, 2));
  expect(r.exc, "vmv3r.v reserved");
  r = env.run(opv(0x10, MVV, 9, 2, 0));
  expect(r.data == 100 && r.rd == 9, "vmv.x.s");
  env.set(2, 0, 32, 0x80000000u);
  r = env.run(opv(0x10, MVV, 9, 2, 0));
  expect_eq(r.data, 0xffffffff80000000ull, "vmv.x.s sign-extends");
  env.vset(32, 0, 0);
  r = env.run(opv(0x10, MVV, 9, 2, 0));
  expect_eq(r.data, 0xffffffff80000000ull, "vmv.x.s ignores vl = 0");
  env.run(opv(0x10, MVX, 2, 0, 0), 5);
  expect_eq(env.get(2, 0, 32), 0x80000000u, "vmv.s.x with vl = 0");
  env.vset(32, 0, 3);
  env.run(opv(0x10, MVX, 2, 0, 0), 5);
  expect_eq(env.get(2, 0, 32), 5, "vmv.s.x");
}

void test_reduction() {
  tally.group = "reduction";
  Env env;
  env.vset(16, 1, 20);
  for (unsigned i = 0; i < 20; ++i) env.set(4, i, 16, i + 1);
  env.set(2, 0, 16, 1000);
  env.fill(1, 1, 0xaa);
  env.run(opv(0x00, MVV, 1, 4, 2));
  expect(env.get(1, 0, 16) == 1210 && env.get(1, 1, 16) == 0xaaaa, "vredsum.vs");
  env.run(opv(0x06, MVV, 1, 4, 2));
  expect_eq(env.get(1, 0, 16), 1000, "vredmaxu.vs");
  env.set(4, 7, 16, 0xffff);
  env.run(opv(0x07, MVV, 1, 4, 2));
  expect_eq(env.get(1, 0, 16), 1000, "vredmax.vs with -1");
  env.run(opv(0x06, MVV, 1, 4, 2));
  expect_eq(env.get(1, 0, 16), 0xffff, "vredmaxu.vs with 0xffff");
  env.set_mask(0, 1u << 7);
  env.run(opv(0x04, MVV, 1, 4, 2, false));
  expect_eq(env.get(1, 0, 16), 1000, "masked vredminu.vs");

  for (unsigned i = 0; i < 20; ++i) env.set(4, i, 16, 0xffff);
  env.set(2, 0, 32, 5);
  env.run(opv(0x31, IVV, 1, 4, 2));
  expect_eq(env.get(1, 0, 32), 0xfffffff1, "vwredsum.vs");
  env.run(opv(0x30, IVV, 1, 4, 2));
  expect_eq(env.get(1, 0, 32), 5 + 20 * 0xffff, "vwredsumu.vs");

  env.set_vstart(1);
  aly::Result r = env.run(opv(0x00, MVV, 1, 4, 2));
  expect(r.exc && r.cause == 2, "reduction with vstart != 0");
  env.set_vstart(0);
  env.vset(16, 1, 0);
  env.reg_writes.clear();
  env.run(opv(0x00, MVV, 1, 4, 2));
  expect(env.reg_writes.empty(), "reduction with vl = 0 writes nothing");
}
