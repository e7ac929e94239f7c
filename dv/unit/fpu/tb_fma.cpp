#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vtb_fma_top.h"
#include "aly_softfp.h"
#include "verilated.h"

namespace {

namespace fp = aly::fp;

// the result leaves the fifth stage four clocks after the operands enter the first
constexpr int kStages = 4;

uint64_t mask_of(int w) { return w >= 64 ? ~0ull : ((1ull << w) - 1); }

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  uint64_t next() { return gen(); }
  int below(int n) { return (int)(gen() % (uint64_t)n); }
};

uint64_t operand(Rng& r, int w) {
  bool d = w == 64;
  int mb = d ? 52 : 23;
  uint64_t emax = d ? 0x7ff : 0xff, fmask = mask_of(mb);
  uint64_t sign = (uint64_t)r.below(2) << (w - 1);
  uint64_t e, f;
  switch (r.below(16)) {
    case 0: return sign;
    case 1: return sign | (emax << mb);
    case 2: return sign | (emax << mb) | (1ull << (mb - 1)) | (r.next() & (fmask >> 1));
    case 3: f = r.next() & (fmask >> 1); return sign | (emax << mb) | (f ? f : 1);
    case 4: return sign | (r.next() & fmask) >> r.below(mb);
    case 5: return sign | ((emax - 1) << mb) | (fmask ^ (r.next() & 3));
    case 6: e = 1 + r.below(4); return sign | (e << mb) | (r.next() & fmask);
    case 7: e = emax - 1 - r.below(8); return sign | (e << mb) | (r.next() & fmask);
    case 8: e = (emax >> 1) + r.below(5) - 2; return sign | (e << mb) | (fmask >> r.below(mb));
    case 9: e = (emax >> 1) + r.below(5) - 2; return sign | (e << mb) | (r.next() & fmask & ~mask_of(r.below(mb)));
    case 10: e = r.below(2 * mb) + 1; return sign | (e << mb) | (r.next() & fmask);
    default: e = 1 + (r.next() % (emax - 1)); return sign | (e << mb) | (r.next() & fmask);
  }
}

struct Want {
  uint64_t v64, v32;
  uint8_t f64, f32;
  bool check32;
  bool valid;
  int mode, rm;
  uint64_t a, b, c;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long count = 400000;
  if (const char* s = std::getenv("FPU_TEST_SCALE")) count *= std::max(1, std::atoi(s));
  auto ctx = std::make_unique<VerilatedContext>();
  auto top = std::make_unique<Vtb_fma_top>(ctx.get());
  Rng rng(0xf3a0c0deull);
  std::deque<Want> pipe;
  long passed = 0, failed = 0, reported = 0;
  static const char* kModes[] = {"double", "single in the double unit", "widening", "widening .w"};

  auto tick = [&]() {
    top->i_clk = 0;
    top->eval();
    top->i_clk = 1;
    top->eval();
  };

  top->i_rst_n = 0;
  top->i_valid = 0;
  for (int i = 0; i < 3; i++) tick();
  top->i_rst_n = 1;

  for (long n = 0; n < count + kStages + 1; n++) {
    // the result of the op issued kStages clocks ago is on the outputs now
    top->i_clk = 0;
    bool issue = n < count;
    Want w{};
    if (issue) {
      w.mode = rng.below(4);
      w.rm = rng.below(5);
      bool np = rng.below(2), nz = rng.below(2), mul_only = rng.below(8) == 0;
      int aw = (w.mode == 0 || w.mode == 3) ? 64 : 32;
      int bw = (w.mode == 0) ? 64 : 32;
      int cw = (w.mode == 1) ? 32 : 64;
      uint64_t a = operand(rng, aw), b = operand(rng, bw), c = operand(rng, cw);
      // cancellation against the product
      if (rng.below(4) == 0) {
        uint8_t scratch = 0;
        fp::Format pf = fp::format_for(cw);
        uint64_t xa = a, xb = b;
        if (w.mode == 2) xa = fp::convert(fp::kF64, fp::kF32, a, 0, scratch);
        if (w.mode >= 2) xb = fp::convert(fp::kF64, fp::kF32, b, 0, scratch);
        c = fp::mul(pf, xa, xb, rng.below(5), scratch) ^ (1ull << (cw - 1));
        c += rng.below(3) - 1;
        c &= mask_of(cw);
      }
      top->i_a = a;
      top->i_b = b;
      top->i_c = c;
      top->i_a32 = aw == 32;
      top->i_b32 = bw == 32;
      top->i_c32 = w.mode == 1;
      top->i_res32 = w.mode == 1;
      top->i_neg_prod = np;
      top->i_neg_add = nz;
      top->i_no_add = mul_only;
      top->i_rm = w.rm;
      w.a = a;
      w.b = b;
      w.c = c;
      uint8_t fl = 0;
      uint64_t x = a, y = b, z = c;
      fp::Format f = fp::format_for(w.mode == 0 ? 64 : (w.mode == 1 ? 32 : 64));
      if (w.mode == 2) x = fp::convert(fp::kF64, fp::kF32, a, 0, fl);
      if (w.mode >= 2) y = fp::convert(fp::kF64, fp::kF32, b, 0, fl);
      int rw = w.mode == 1 ? 32 : 64;
      if (np) x ^= 1ull << (rw - 1);
      if (mul_only) {
        w.v64 = fp::mul(f, x, y, w.rm, fl);
      } else {
        if (nz) z ^= 1ull << (rw - 1);
        w.v64 = fp::fma(f, x, y, z, w.rm, fl);
      }
      w.f64 = fl;
      // the single unit sees the same low words whenever the op is a single one
      w.check32 = w.mode == 1;
      w.v32 = w.v64;
      w.f32 = fl;
      w.valid = true;
    }
    top->i_valid = issue;
    tick();
    pipe.push_back(w);
    if ((long)pipe.size() >= kStages) {
      Want& d = pipe.front();
      if (d.valid) {
        bool ok = top->o_value64 == d.v64 && top->o_flags64 == d.f64;
        if (d.check32) ok = ok && top->o_value32 == d.v32 && top->o_flags32 == d.f32;
        if (ok) {
          passed++;
        } else {
          failed++;
          if (reported++ < 20) {
            std::printf("FAIL: %s rm %d a=%llx b=%llx c=%llx want %llx/%02x got %llx/%02x single %llx/%02x\n",
                        kModes[d.mode], d.rm, (unsigned long long)d.a, (unsigned long long)d.b,
                        (unsigned long long)d.c, (unsigned long long)d.v64, d.f64,
                        (unsigned long long)top->o_value64, top->o_flags64,
                        (unsigned long long)top->o_value32, top->o_flags32);
          }
        }
      }
      pipe.pop_front();
    }
  }
  std::printf("%ld passed, %ld failed\n", passed, failed);
  top->final();
  return failed ? 1 : 0;
}
