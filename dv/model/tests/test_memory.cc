#include "check.h"

using namespace enc;

namespace {

constexpr uint64_t kTcm = 0x10000000;
constexpr unsigned kUnit = 0, kIndexUnordered = 1, kStride = 2, kIndexOrdered = 3;

uint32_t vle(unsigned eew, unsigned vd, bool vm = true) { return mem(false, 1, kUnit, vm, 0, 1, eew, vd); }
uint32_t vse(unsigned eew, unsigned vs3, bool vm = true) { return mem(true, 1, kUnit, vm, 0, 1, eew, vs3); }

void fill_pattern(Env& env, uint64_t base, unsigned count) {
  for (unsigned i = 0; i < count; ++i) env.model->write8(base + i, static_cast<uint8_t>(base + i));
}

}  // namespace

void test_memory() {
  tally.group = "memory";
  Env env;
  fill_pattern(env, kTcm + 0x100, 512);

  env.vset(32, 0, 16);
  aly::Result r = env.run(vle(32, 4), kTcm + 0x100);
  expect(!r.exc && env.get(4, 5, 32) == 0x17161514, "vle32.v");

  env.vset(16, 0, 4);
  for (unsigned i = 0; i < 4; ++i) env.set(2, i, 16, 0x1000 + i);
  env.mem_writes.clear();
  env.run(mem(true, 1, kStride, true, 2, 1, 16, 2), kTcm + 0x400, static_cast<uint64_t>(-4));
  expect_eq(env.load(kTcm + 0x400 - 12, 2), 0x1003, "vsse16.v negative stride");
  expect(env.mem_writes.size() == 4 && env.mem_writes[1].addr == kTcm + 0x3fc &&
             env.mem_writes[1].size == 2 && env.mem_writes[1].data == 0x1001,
         "store observer per element in order");

  env.vset(64, 0, 4);
  const uint32_t index[4] = {24, 0, 8, 16};
  for (unsigned i = 0; i < 4; ++i) env.set(8, i, 32, index[i]);
  env.run(mem(false, 1, kIndexUnordered, true, 8, 1, 32, 4), kTcm + 0x100);
  expect_eq(env.get(4, 0, 64), 0x1f1e1d1c1b1a1918ull, "vluxei32.v at SEW 64");
  expect_eq(env.get(4, 1, 64), 0x0706050403020100ull, "vluxei32.v element 1");

  env.vset(8, 0, 8);
  env.run(mem(false, 3, kUnit, true, 0, 1, 8, 4), kTcm + 0x100);
  expect(env.get(4, 2, 8) == 6 && env.get(5, 2, 8) == 7 && env.get(6, 7, 8) == 23, "vlseg3e8.v");
  aly::Result bad = env.run(mem(false, 3, kUnit, true, 0, 1, 8, 30), kTcm);
  expect(bad.exc, "segment group past v31");

  env.vset(16, 0, 3);
  for (unsigned i = 0; i < 3; ++i) {
    env.set(10, i, 16, 0xa000 + i);
    env.set(11, i, 16, 0xb000 + i);
  }
  env.mem_writes.clear();
  env.run(mem(true, 2, kStride, true, 2, 1, 16, 10), kTcm + 0x800, 16);
  expect(env.load(kTcm + 0x820, 2) == 0xa002 && env.load(kTcm + 0x822, 2) == 0xb002, "vssseg2e16.v");
  expect(env.mem_writes.size() == 6 && env.mem_writes[1].data == 0xb000 && env.mem_writes[2].data == 0xa001,
         "segment store field order");

  env.run(vsetvli(1, 1, 4u << 3), 5);
  r = env.run(mem(false, 2, kUnit, true, 8, 1, 32, 2), kTcm + 0x100);
  expect(!r.exc && env.get(2, 31, 32) == 0x7f7e7d7c, "vl2re32.v under vill");
  r = env.run(mem(true, 4, kUnit, true, 8, 1, 8, 4), kTcm + 0x1000);
  expect(!r.exc && env.load(kTcm + 0x10ff, 1) == env.get(7, 63, 8), "vs4r.v under vill");
  r = env.run(mem(true, 4, kUnit, true, 8, 1, 16, 4), kTcm + 0x1000);
  expect(r.exc, "vs4r.v with EEW 16 reserved");
  r = env.run(mem(false, 3, kUnit, true, 8, 1, 8, 3), kTcm);
  expect(r.exc, "vl3re8.v reserved");
  env.set_vstart(100);
  env.mem_writes.clear();
  env.run(mem(true, 2, kUnit, true, 8, 1, 8, 4), kTcm + 0x2000);
  expect(env.mem_writes.size() == 28 && env.mem_writes[0].addr == kTcm + 0x2000 + 100,
         "vs2r.v resumes at vstart");
  env.set_vstart(130);
  env.mem_writes.clear();
  env.run(mem(true, 2, kUnit, true, 8, 1, 8, 4), kTcm + 0x2000);
  expect(env.mem_writes.empty(), "vs2r.v with vstart past its length");

  env.vset(8, 0, 20);
  env.store(kTcm + 0x3000, 4, 0x44332211);
  env.fill(1, 1, 0xee);
  env.run(mem(false, 1, kUnit, true, 0x0b, 1, 8, 1), kTcm + 0x3000);
  expect(env.get(1, 0, 32) == 0xee332211, "vlm.v loads ceil(vl/8) bytes");
  env.mem_writes.clear();
  env.run(mem(true, 1, kUnit, true, 0x0b, 1, 8, 1), kTcm + 0x3100);
  expect(env.mem_writes.size() == 3 && env.load(kTcm + 0x3100, 4) == 0x332211, "vsm.v");
  r = env.run(mem(false, 1, kUnit, false, 0x0b, 1, 8, 1), kTcm);
  expect(r.exc, "masked vlm.v reserved");

  // ordered scatter onto one address
  env.vset(32, 0, 8);
  for (unsigned i = 0; i < 8; ++i) {
    env.set(2, i, 32, 0);
    env.set(3, i, 32, i);
  }
  env.mem_writes.clear();
  env.run(mem(true, 1, kIndexOrdered, true, 2, 1, 32, 3), kTcm + 0x4000);
  bool ordered = env.mem_writes.size() == 8;
  for (unsigned i = 0; ordered && i < 8; ++i) ordered = env.mem_writes[i].data == i;
  expect(ordered && env.load(kTcm + 0x4000, 4) == 7, "ordered scatter to one address");

  // overlap rules of indexed loads
  env.vset(32, 0, 8);
  env.fill(2, 2, 0);
  r = env.run(mem(false, 1, kIndexUnordered, true, 2, 1, 32, 2), kTcm);
  expect(!r.exc, "indexed load over its index at equal EEW");
  r = env.run(mem(false, 2, kIndexUnordered, true, 2, 1, 32, 2), kTcm);
  expect(r.exc, "indexed segment load over its index");
  r = env.run(mem(false, 1, kIndexUnordered, true, 2, 1, 64, 3), kTcm);
  expect(r.exc, "indexed load over the high half of a wider index");
  env.fill(2, 2, 0);
  r = env.run(mem(false, 1, kIndexUnordered, true, 2, 1, 64, 2), kTcm);
  expect(!r.exc, "indexed load over the low half of a wider index");
  r = env.run(mem(false, 1, kUnit, false, 0, 1, 32, 0), kTcm);
  expect(r.exc, "masked load into v0");
  env.vset(8, 3, 8);
  r = env.run(mem(false, 1, kUnit, true, 0, 1, 64, 8), kTcm);
  expect(r.exc, "EMUL 64 out of range");
  r = env.run(mem(false, 1, kUnit, true, 0, 1, 8, 8) | (1u << 28), kTcm);
  expect(r.exc, "mew = 1 reserved");
}

void test_faults() {
  tally.group = "faults";
  aly::ModelConfig config;
  config.regions.push_back({0x80001000, 0x1000, aly::RegionKind::kAxiDecerr});
  config.regions.push_back({0x80013000, 0x1000, aly::RegionKind::kAxiSlverr});
  config.regions.push_back({0x80025000, 0x1000, aly::RegionKind::kAxiHang});
  Env env(config);

  env.vset(32, 0, 16);
  env.fill(4, 1, 0xcc);
  aly::Result r = env.run(mem(false, 1, kUnit, true, 0x10, 1, 32, 4), 0x80000fec);
  expect(!r.exc && env.model->vl() == 5, "fault-only-first trims vl at element 5");
  expect(env.get(4, 4, 32) == 0 && env.get(4, 5, 32) == 0xcccccccc, "elements before the trim written");
  env.vset(32, 0, 16);
  r = env.run(mem(false, 1, kUnit, true, 0x10, 1, 32, 4), 0x80001000);
  expect(r.exc && r.cause == 5 && r.vstart == 0 && r.tval == 0x80001000, "fault-only-first at element 0");
  expect_eq(env.model->vl(), 16, "vl kept at an element 0 fault");
  env.set_mask(0, 0xfffe);
  r = env.run(mem(false, 1, kUnit, false, 0x10, 1, 32, 4), 0x80000ffc);
  expect(!r.exc && env.model->vl() == 1, "fault-only-first with element 0 masked off");

  env.vset(32, 0, 16);
  r = env.run(vle(32, 4), 0x80000002);
  expect(r.exc && r.cause == 4 && r.tval == 0x80000002 && r.vstart == 0 && r.source == 2, "misaligned load");
  r = env.run(vse(16, 4), 0x80000001);
  expect(r.exc && r.cause == 6 && r.source == 2, "misaligned store");
  r = env.run(mem(false, 1, kUnit, true, 0, 1, 8, 4), 1ull << 40);
  expect(r.exc && r.cause == 5 && r.tval == 1ull << 40 && r.source == 4, "address bit 40 on a load");
  r = env.run(mem(true, 1, kUnit, true, 0, 1, 8, 4), (1ull << 40) - 4);
  expect(r.exc && r.cause == 7 && r.vstart == 4 && r.source == 4, "address bit 40 reached inside a store");

  // SLVERR on the third element of a strided store, then resume
  env.vset(32, 0, 5);
  for (unsigned i = 0; i < 5; ++i) env.set(2, i, 32, 0x100 + i);
  env.mem_writes.clear();
  uint32_t strided = mem(true, 1, kStride, true, 2, 1, 32, 2);
  r = env.run(strided, 0x80001000 - 0x2000, 0x1000);
  expect(r.exc && r.cause == 7 && r.vstart == 2 && r.tval == 0x80001000 && r.source == 7, "DECERR on element 2");
  env.set_vstart(0);
  r = env.run(strided, 0x80013000 - 0x2000, 0x1000);
  expect(r.exc && r.cause == 7 && r.vstart == 2 && r.tval == 0x80013000 && r.source == 6, "SLVERR on element 2");
  expect(env.mem_writes.size() == 4 && env.load(0x80012000, 4) == 0x101, "two elements written each time");
  expect_eq(env.load(0x80014000, 4), 0, "nothing after the fault");
  env.model->set_regions({});
  env.mem_writes.clear();
  r = env.run(strided, 0x80013000 - 0x2000, 0x1000);
  expect(!r.exc && env.mem_writes.size() == 3 && env.mem_writes[0].addr == 0x80013000,
         "resume from vstart writes the rest once");
  env.model->set_regions(config.regions);

  // masked-off elements never fault
  env.vset(32, 0, 8);
  env.set_mask(0, 0x80);
  env.reg_writes.clear();
  r = env.run(vle(32, 4, false), 0x80001000 - 28);
  expect(r.exc && r.cause == 5 && r.vstart == 7 && r.tval == 0x80001000, "fault on the last active element");
  expect(env.reg_writes.empty(), "nothing written before it");
  env.set_mask(0, 0x7f);
  r = env.run(vle(32, 4, false), 0x80001000 - 28);
  expect(!r.exc, "masked-off element in an error range");
  r = env.run(vle(32, 4), 0x80025000 - 12);
  expect(r.exc && r.cause == 5 && r.vstart == 3 && r.source == 8, "hung target faults at its first element");

  // double-bit errors in the TCM
  env.vset(32, 0, 4);
  env.model->inject_ecc_error(kTcm + 0x40);
  env.reg_writes.clear();
  env.fill(6, 1, 0xcc);
  r = env.run(vle(32, 6), kTcm + 0x38);
  expect(r.exc && r.cause == 5 && r.vstart == 2 && r.tval == kTcm + 0x40 && r.source == 5, "double-bit error on a load");
  expect(env.get(6, 1, 32) == 0 && env.get(6, 2, 32) == 0xcccccccc, "load written up to the fault");
  env.vset(8, 0, 8);
  r = env.run(vse(8, 6), kTcm + 0x40);
  expect(!r.exc, "full-word store over a double-bit error");
  env.vset(32, 0, 4);
  r = env.run(vle(32, 6), kTcm + 0x38);
  expect(!r.exc, "full-word store cleared the error");
  env.model->inject_ecc_error(kTcm + 0x48);
  env.vset(8, 0, 4);
  env.mem_writes.clear();
  r = env.run(vse(8, 6), kTcm + 0x46);
  expect(r.exc && r.cause == 7 && r.vstart == 2 && r.source == 5 && env.mem_writes.size() == 2,
         "partial store into a double-bit error word");
  env.vset(64, 0, 1);
  r = env.run(mem(true, 1, kStride, true, 2, 1, 64, 6), kTcm + 0x48, 8);
  expect(!r.exc, "strided 64-bit store needs no read");
  env.model->inject_ecc_error(kTcm + 0x48);
  env.vset(32, 0, 2);
  r = env.run(mem(true, 1, kStride, true, 2, 1, 32, 6), kTcm + 0x48, 8);
  expect(r.exc && r.vstart == 0, "strided narrow store reads the word");
  env.model->inject_ecc_error(kTcm + 0x48);
  r = env.run(mem(true, 1, kStride, true, 2, 1, 32, 6), kTcm + 0x48, 4);
  expect(!r.exc, "consecutive narrow elements filling the word merge and need no read");
  env.model->clear_ecc_errors();

  // a watchdog abort ends at its element with tval 0
  env.vset(32, 0, 8);
  env.model->abort_next(3);
  r = env.run(vse(32, 6), kTcm + 0x100);
  expect(r.exc && r.cause == 7 && r.vstart == 3 && r.tval == 0 && r.source == 9, "watchdog abort of a store");
  env.set_vstart(0);

  // a unit-stride AXI store failing on the fourth beat of its second 8-beat burst, or of its sixth element group
  for (unsigned beats : {8u, 0u}) {
    aly::ModelConfig burst_config;
    burst_config.regions.push_back({0x800c00b0, 0x10, aly::RegionKind::kAxiSlverr});
    burst_config.axi_burst_beats = beats;
    Env burst(burst_config);
    burst.vset(64, 3, 64);
    for (unsigned i = 0; i < 64; ++i) burst.set(8, i, 64, 0x1000 + i);
    r = burst.run(vse(64, 8), 0x800c0000);
    uint64_t first = beats ? 16 : 20;
    expect(r.exc && r.cause == 7 && r.vstart == first && r.tval == 0x800c0000 + 8 * first && r.source == 6,
           beats ? "failing store burst faults at its first element" : "failing element group faults at its first element");
    expect(burst.load(0x800c0000 + 8 * (first - 1), 8) == 0x1000 + first - 1 && burst.load(0x800c0000 + 8 * first, 8) == 0,
           "store bursts before the failing one written");
  }
}

void test_quarantine() {
  tally.group = "quarantine";
  aly::ModelConfig config;
  config.regions.push_back({0x80025000, 0x1000, aly::RegionKind::kAxiHang});
  config.regions.push_back({0x80026000, 0x1000, aly::RegionKind::kAxiHang});
  Env env(config);

  env.vset(64, 0, 4);
  env.fill(2, 1, 0x5a);
  aly::Result r = env.run(vse(64, 2), 0x80080000);
  expect(!r.exc && env.load(0x80080000, 8) == 0x5a5a5a5a5a5a5a5a, "answering range written");
  expect(!env.model->quarantine(), "no quarantine before a timeout");

  // a load that times out, then a store to an answering range
  r = env.run(vle(64, 4), 0x80025000);
  expect(r.exc && r.cause == 5 && r.vstart == 0 && r.tval == 0x80025000 && r.source == 8, "hung target times out");
  expect(env.model->quarantine(), "quarantine after the timeout");
  env.mem_writes.clear();
  env.store(0x80080238, 4, 0);
  env.vset(32, 0, 4);
  r = env.run(mem(true, 1, kStride, true, 2, 1, 32, 2), 0x80080238, 4);
  expect(r.exc && r.cause == 7 && r.vstart == 0 && r.tval == 0x80080238 && r.source == 10, "store to an answering range refused");
  expect(env.mem_writes.empty() && env.load(0x80080238, 4) == 0, "refused store writes nothing");
  r = env.run(vle(32, 4), 0x80081000);
  expect(r.exc && r.cause == 5 && r.vstart == 0 && r.source == 10, "load to an answering range refused");

  // TCM elements before an AXI element are performed, masked-off AXI elements never fault
  env.mem_writes.clear();
  env.vset(64, 0, 2);
  r = env.run(mem(true, 1, kStride, true, 2, 1, 64, 2), kTcm + 0x100, 0x80080000 - kTcm - 0x100);
  expect(r.exc && r.cause == 7 && r.vstart == 1 && r.tval == 0x80080000 && env.mem_writes.size() == 1,
         "TCM element performed, AXI element refused");
  env.set_mask(0, 0x1);
  r = env.run(mem(true, 1, kStride, false, 2, 1, 64, 2), kTcm + 0x100, 0x80080000 - kTcm - 0x100);
  expect(!r.exc, "masked-off AXI element during the quarantine");

  // fault-only-first trims at the refused element
  env.vset(64, 0, 4);
  r = env.run(mem(false, 1, kStride, true, 4, 1, 64, 4), kTcm + 0x200, 0x80080000 - kTcm - 0x208);
  expect(r.exc && r.vstart == 1, "strided load refused at its AXI element");
  r = env.run(mem(false, 1, kUnit, true, 0x10, 1, 64, 4), kTcm + 0x1fff0);
  expect(!r.exc && env.model->vl() == 2, "fault-only-first trimmed at the first AXI element");

  // a second hung target does not join while refused, and release ends the quarantine
  env.vset(64, 0, 4);
  r = env.run(vle(64, 4), 0x80026000);
  expect(r.exc && r.cause == 5, "second hung target refused");
  env.model->release_hang(0x80025000);
  expect(!env.model->quarantine(), "release ends the quarantine");
  r = env.run(vse(64, 2), 0x80080100);
  expect(!r.exc, "answering range written after the release");
  r = env.run(vle(64, 4), 0x80025000);
  expect(r.exc && r.cause == 5 && r.source == 6 && !env.model->quarantine(), "released target answers with SLVERR");

  // reset ends it too
  r = env.run(vle(64, 4), 0x80026000);
  expect(r.exc && env.model->quarantine(), "second hung target times out");
  env.model->reset();
  expect(!env.model->quarantine(), "reset ends the quarantine");
  env.vset(64, 0, 4);
  r = env.run(vse(64, 2), 0x80080100);
  expect(!r.exc, "answering range written after reset");

  // a later element's read to a hung target, issued before an earlier element's error, outlives the load
  env.model->abandon(0x80080000);
  expect(!env.model->quarantine(), "abandoned transaction to an answering range");
  env.model->abandon(0x80026008);
  expect(env.model->quarantine(), "abandoned transaction to a hung target");
  r = env.run(vse(64, 2), 0x80080100);
  expect(r.exc && r.cause == 7 && r.vstart == 0, "store refused after an abandoned transaction");
  env.model->release_hang(0x80026000);
  expect(!env.model->quarantine(), "release ends it");
  env.model->abandon(0x80026008);
  expect(!env.model->quarantine(), "a released target is not hung");
}

void test_pmp() {
  tally.group = "pmp";
  aly::ModelConfig config;
  uint8_t cfg[8] = {};
  uint64_t addr[8] = {};
  // page guard inside a larger read-write region
  cfg[0] = (3 << 3) | 1;
  addr[0] = (kTcm >> 2) | 0x1ff;
  cfg[1] = (3 << 3) | 3;
  addr[1] = (kTcm >> 2) | 0x1fff;
  cfg[2] = (2 << 3) | 3;
  addr[2] = (kTcm + 0x10004) >> 2;
  cfg[3] = (1 << 3) | 1;
  addr[3] = (kTcm + 0x10100) >> 2;
  Env env(config);
  env.model->set_pmp(cfg, addr, 0);
  env.vset(32, 0, 1);

  aly::Result r = env.run(vse(32, 4), kTcm + 0x10);
  expect(r.exc && r.cause == 7, "lower region without W denies in U mode");
  r = env.run(vle(32, 4), kTcm + 0x10);
  expect(!r.exc, "lower region with R allows a load");
  r = env.run(vse(32, 4), kTcm + 0x1000);
  expect(!r.exc, "outside the guard the larger region decides");
  r = env.run(vse(32, 4), 0x80000000);
  expect(r.exc && r.cause == 7, "no match denies in U mode");
  env.vset(64, 0, 1);
  r = env.run(vle(64, 4), kTcm + 0x10000);
  expect(r.exc && r.cause == 5, "element partly inside NA4 region faults");
  env.vset(32, 0, 1);
  r = env.run(vle(32, 4), kTcm + 0x10004);
  expect(!r.exc, "NA4 region");
  r = env.run(vle(32, 4), kTcm + 0x10080);
  expect(!r.exc, "TOR region");
  r = env.run(vse(32, 4), kTcm + 0x10080);
  expect(r.exc, "TOR region without W");

  env.model->set_pmp(cfg, addr, 3);
  r = env.run(vse(32, 4), kTcm + 0x10);
  expect(!r.exc, "M mode ignores an unlocked region");
  r = env.run(vse(32, 4), 0x80000000);
  expect(!r.exc, "no match allows in M mode");
  env.vset(64, 0, 1);
  r = env.run(vle(64, 4), kTcm + 0x10000);
  expect(r.exc, "partial match faults in M mode");
  env.vset(32, 0, 1);
  cfg[0] |= 0x80;
  env.model->set_pmp(cfg, addr, 3);
  r = env.run(vse(32, 4), kTcm + 0x10);
  expect(r.exc && r.cause == 7 && r.source == 3, "locked region applies in M mode");

  // the first element to fail sets vstart
  env.model->set_pmp(cfg, addr, 0);
  env.vset(32, 0, 8);
  r = env.run(mem(true, 1, kStride, true, 2, 1, 32, 4), kTcm + 0x1000 - 0x600, 0x200);
  expect(r.exc && r.vstart == 0, "strided store starts inside the guard");
  r = env.run(mem(true, 1, kStride, true, 2, 1, 32, 4), kTcm + 0x1000 + 0x400, static_cast<uint64_t>(-0x200));
  expect(r.exc && r.vstart == 3 && r.tval == kTcm + 0xe00, "strided store reaches the guard");
}
