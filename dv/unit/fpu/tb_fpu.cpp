#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <sstream>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_fpu_top.h"
#include "aly_softfp.h"
#include "verilated.h"

namespace {

namespace fp = aly::fp;

enum Func {
  ADD, SUB, RSUB, MUL, DIV, RDIV, SQRT,
  MACC, NMACC, MSAC, NMSAC, MADD, NMADD, MSUB, NMSUB,
  WADD, WSUB, WADD_W, WSUB_W, WMUL,
  WMACC, WNMACC, WMSAC, WNMSAC,
  MIN, MAX, SGNJ, SGNJN, SGNJX, CLASS,
  MFEQ, MFNE, MFLT, MFLE, MFGT, MFGE,
  MERGE, MV,
  CVT_XU_F, CVT_X_F, CVT_RTZ_XU_F, CVT_RTZ_X_F, CVT_F_XU, CVT_F_X,
  WCVT_XU_F, WCVT_X_F, WCVT_RTZ_XU_F, WCVT_RTZ_X_F, WCVT_F_XU, WCVT_F_X, WCVT_F_F,
  NCVT_XU_F, NCVT_X_F, NCVT_RTZ_XU_F, NCVT_RTZ_X_F, NCVT_F_XU, NCVT_F_X, NCVT_F_F,
  NCVT_ROD_F_F,
  RSQRT7, REC7, NUM_FUNCS
};

const char* kNames[NUM_FUNCS] = {
    "vfadd", "vfsub", "vfrsub", "vfmul", "vfdiv", "vfrdiv", "vfsqrt",
    "vfmacc", "vfnmacc", "vfmsac", "vfnmsac", "vfmadd", "vfnmadd", "vfmsub", "vfnmsub",
    "vfwadd", "vfwsub", "vfwadd.w", "vfwsub.w", "vfwmul",
    "vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac",
    "vfmin", "vfmax", "vfsgnj", "vfsgnjn", "vfsgnjx", "vfclass",
    "vmfeq", "vmfne", "vmflt", "vmfle", "vmfgt", "vmfge",
    "vfmerge", "vfmv.v.f",
    "vfcvt.xu.f", "vfcvt.x.f", "vfcvt.rtz.xu.f", "vfcvt.rtz.x.f", "vfcvt.f.xu", "vfcvt.f.x",
    "vfwcvt.xu.f", "vfwcvt.x.f", "vfwcvt.rtz.xu.f", "vfwcvt.rtz.x.f", "vfwcvt.f.xu",
    "vfwcvt.f.x", "vfwcvt.f.f",
    "vfncvt.xu.f", "vfncvt.x.f", "vfncvt.rtz.xu.f", "vfncvt.rtz.x.f", "vfncvt.f.xu",
    "vfncvt.f.x", "vfncvt.f.f", "vfncvt.rod.f.f",
    "vfrsqrt7", "vfrec7"};

constexpr int kLanes = 4;
constexpr int kFmaLat = 6;
constexpr int kDivLat64 = 60;
constexpr int kDivLat32 = 31;
constexpr int kRedLat = 5;

// the adder only adds; FP minimum and maximum reduce in the permutation unit, whose bench runs
// the fixture's minimum and maximum vectors
enum RedFunc { RED_ADD };
const char* kRedNames[1] = {"add"};

// one request to the reduction port, with its expected response
struct RedReq {
  int func = RED_ADD;
  bool fp64 = false, widen = false;
  int frm = 0;
  uint64_t a = 0, b = 0;
  uint64_t result = 0;
  uint8_t flags = 0;
};

// the reference: b widened first when asked, FP32 results zero above
uint64_t red_reference(const RedReq& r, uint8_t& fl) {
  fp::Format f = (r.fp64 || r.widen) ? fp::kF64 : fp::kF32;
  uint64_t a = r.a & (f.frac_bits == 52 ? ~0ull : 0xffffffffull);
  uint64_t b = r.widen ? fp::convert(fp::kF64, fp::kF32, r.b & 0xffffffffull, r.frm, fl)
                       : r.b & (f.frac_bits == 52 ? ~0ull : 0xffffffffull);
  return fp::add(f, a, b, r.frm, fl);
}

// the permutation unit widens FP32 elements exactly before they reach the adder, keeping a
// signaling NaN signaling
uint64_t widen_bits(uint64_t b) {
  uint64_t sign = (b >> 31) & 1, exp = (b >> 23) & 0xff, frac = b & 0x7fffff;
  if (exp == 0xff) return sign << 63 | 0x7ffull << 52 | frac << 29;
  if (exp == 0 && frac == 0) return sign << 63;
  if (exp == 0) {
    int zeros = 0;
    while (!(frac & (1u << (22 - zeros)))) zeros++;
    uint64_t norm = (frac << (zeros + 1)) & 0x7fffff;
    return sign << 63 | uint64_t(896 - zeros) << 52 | norm << 29;
  }
  return sign << 63 | (exp + 896) << 52 | frac << 29;
}

bool is_div(int f) { return f == DIV || f == RDIV || f == SQRT; }
bool is_wfma(int f) { return f >= WADD && f <= WNMSAC; }
bool is_wcvt(int f) { return f >= WCVT_XU_F && f <= WCVT_F_F; }
bool is_ncvt(int f) { return f >= NCVT_XU_F && f <= NCVT_ROD_F_F; }
bool is_cmp(int f) { return f >= MFEQ && f <= MFGE; }
bool uses_b(int f) {
  return !(f == SQRT || f == CLASS || f == RSQRT7 || f == REC7 || (f >= CVT_XU_F && f <= NCVT_ROD_F_F));
}
bool uses_c(int f) { return (f >= MACC && f <= NMSUB) || (f >= WMACC && f <= WNMSAC); }
bool scalar_only(int f) { return f == RSUB || f == RDIV || f == MFGT || f == MFGE || f == MERGE || f == MV; }
// legal element widths: 32 and 64, or 16 and 32 for the integer side of some converts
bool legal_sew(int f, int sew) {
  if (is_wfma(f) || f == WCVT_F_F || f == NCVT_F_F || f == NCVT_ROD_F_F || f == NCVT_F_XU ||
      f == NCVT_F_X || (f >= WCVT_XU_F && f <= WCVT_RTZ_X_F))
    return sew == 32;
  if (f == WCVT_F_XU || f == WCVT_F_X || (f >= NCVT_XU_F && f <= NCVT_RTZ_X_F))
    return sew == 16 || sew == 32;
  return sew == 32 || sew == 64;
}

uint64_t mask_of(int w) { return w >= 64 ? ~0ull : ((1ull << w) - 1); }

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(uint64_t seed) : gen(seed) {}
  uint64_t next() { return gen(); }
  int below(int n) { return (int)(gen() % (uint64_t)n); }
  bool chance(int percent) { return below(100) < percent; }
};

// edge-biased FP operands
uint64_t fp_operand(Rng& r, int w) {
  bool d = w == 64;
  int eb = d ? 11 : 8, mb = d ? 52 : 23;
  uint64_t emax = (1ull << eb) - 1, fmask = mask_of(mb);
  uint64_t sign = (uint64_t)r.below(2) << (w - 1);
  uint64_t e, f;
  switch (r.below(20)) {
    case 0: return sign;                                                 // zero
    case 1: return sign | (emax << mb);                                  // infinity
    case 2: return sign | (emax << mb) | (1ull << (mb - 1)) | (r.next() & fmask >> 1);  // quiet NaN
    case 3: f = r.next() & (fmask >> 1); return sign | (emax << mb) | (f ? f : 1);    // signaling NaN
    case 4: return sign | 1;                                             // smallest subnormal
    case 5: return sign | fmask;                                         // largest subnormal
    case 6: return sign | (1ull << mb);                                  // smallest normal
    case 7: return sign | ((emax - 1) << mb) | fmask;                    // largest normal
    case 8: return sign | (r.next() & fmask);                            // subnormal
    case 9: e = emax - 1 - r.below(4); return sign | (e << mb) | (r.next() & fmask);
    case 10: e = 1 + r.below(mb + 3); return sign | (e << mb) | (r.next() & fmask);
    case 11: e = (emax >> 1) + r.below(3) - 1; return sign | (e << mb) | (r.below(2) ? 0 : (r.next() & fmask));
    case 12: e = (emax >> 1) - 1 + r.below(3); return sign | (e << mb) | (fmask ^ (r.next() & 7));
    default: e = 1 + (r.next() % (emax - 1)); return sign | (e << mb) | (r.next() & fmask);
  }
}

uint64_t int_operand(Rng& r, int w) {
  uint64_t m = mask_of(w);
  switch (r.below(8)) {
    case 0: return 0;
    case 1: return m;
    case 2: return (m >> 1);
    case 3: return (m >> 1) + 1;
    case 4: return r.next() & 0xff;
    case 5: return (r.next() & m) >> r.below(w);
    default: return r.next() & m;
  }
}

struct Expect {
  bool valid = false;
  int func = 0, sew = 0, frm = 0;
  int tag = 0, width = 0;
  uint32_t elem_en = 0;
  bool last = false;
  uint64_t data[kLanes] = {0, 0, 0, 0};
  uint64_t care[kLanes] = {0, 0, 0, 0};
  uint8_t fflags = 0;
  std::string text;
};

struct Op {
  int func = 0, sew = 64, frm = 0;
  bool vm = true, vf = false;
  uint64_t scalar = 0;
  uint64_t a[kLanes] = {}, b[kLanes] = {}, c[kLanes] = {};
  uint32_t elem_en = 0, mask_bits = 0;
  int tag = 0;
  bool last = false;
  int ports[3] = {0, 1, 2};
};

uint64_t up(uint64_t v, int rm, uint8_t& flags) { return fp::convert(fp::kF64, fp::kF32, v, rm, flags); }

// one element of one op; a, b and d are raw element values at their own widths
uint64_t element(const Op& op, int sew, uint64_t a, uint64_t b, uint64_t d, bool mask, uint8_t& fl) {
  fp::Format f = fp::format_for(sew);
  int rm = op.frm;
  uint64_t sign = 1ull << (sew - 1);
  auto fused = [&](fp::Format format, uint64_t x, uint64_t y, uint64_t z, bool np, bool nz) {
    int w = format.exp_bits + format.frac_bits + 1;
    if (np) x ^= 1ull << (w - 1);
    if (nz) z ^= 1ull << (w - 1);
    return fp::fma(format, x, y, z, rm, fl);
  };
  switch (op.func) {
    case ADD: return fp::add(f, a, b, rm, fl);
    case SUB: return fp::sub(f, a, b, rm, fl);
    case RSUB: return fp::sub(f, b, a, rm, fl);
    case MUL: return fp::mul(f, a, b, rm, fl);
    case DIV: return fp::div(f, a, b, rm, fl);
    case RDIV: return fp::div(f, b, a, rm, fl);
    case SQRT: return fp::sqrt(f, a, rm, fl);
    case MACC: return fused(f, b, a, d, false, false);
    case NMACC: return fused(f, b, a, d, true, true);
    case MSAC: return fused(f, b, a, d, false, true);
    case NMSAC: return fused(f, b, a, d, true, false);
    case MADD: return fused(f, b, d, a, false, false);
    case NMADD: return fused(f, b, d, a, true, true);
    case MSUB: return fused(f, b, d, a, false, true);
    case NMSUB: return fused(f, b, d, a, true, false);
    case WADD: return fp::add(fp::kF64, up(a, rm, fl), up(b, rm, fl), rm, fl);
    case WSUB: return fp::sub(fp::kF64, up(a, rm, fl), up(b, rm, fl), rm, fl);
    case WADD_W: return fp::add(fp::kF64, a, up(b, rm, fl), rm, fl);
    case WSUB_W: return fp::sub(fp::kF64, a, up(b, rm, fl), rm, fl);
    case WMUL: return fp::mul(fp::kF64, up(a, rm, fl), up(b, rm, fl), rm, fl);
    case WMACC: case WNMACC: case WMSAC: case WNMSAC: {
      uint64_t wa = up(a, rm, fl), wb = up(b, rm, fl);
      bool np = op.func == WNMACC || op.func == WNMSAC;
      bool nz = op.func == WNMACC || op.func == WMSAC;
      return fused(fp::kF64, wb, wa, d, np, nz);
    }
    case MIN: return fp::min(f, a, b, fl);
    case MAX: return fp::max(f, a, b, fl);
    case SGNJ: return (a & ~sign) | (b & sign);
    case SGNJN: return (a & ~sign) | (~b & sign);
    case SGNJX: return a ^ (b & sign);
    case CLASS: return fp::classify(f, a);
    case MFEQ: return fp::eq(f, a, b, fl);
    case MFNE: return !fp::eq(f, a, b, fl);
    case MFLT: return fp::lt(f, a, b, fl);
    case MFLE: return fp::le(f, a, b, fl);
    case MFGT: return fp::lt(f, b, a, fl);
    case MFGE: return fp::le(f, b, a, fl);
    case MERGE: return (op.vm || mask) ? b : a;
    case MV: return b;
    case CVT_XU_F: return fp::to_int(f, a, false, sew, rm, fl);
    case CVT_X_F: return fp::to_int(f, a, true, sew, rm, fl);
    case CVT_RTZ_XU_F: return fp::to_int(f, a, false, sew, fp::kRtz, fl);
    case CVT_RTZ_X_F: return fp::to_int(f, a, true, sew, fp::kRtz, fl);
    case CVT_F_XU: return fp::from_int(f, a, false, sew, rm, fl);
    case CVT_F_X: return fp::from_int(f, a, true, sew, rm, fl);
    case WCVT_XU_F: return fp::to_int(f, a, false, 2 * sew, rm, fl);
    case WCVT_X_F: return fp::to_int(f, a, true, 2 * sew, rm, fl);
    case WCVT_RTZ_XU_F: return fp::to_int(f, a, false, 2 * sew, fp::kRtz, fl);
    case WCVT_RTZ_X_F: return fp::to_int(f, a, true, 2 * sew, fp::kRtz, fl);
    case WCVT_F_XU: return fp::from_int(fp::format_for(2 * sew), a, false, sew, rm, fl);
    case WCVT_F_X: return fp::from_int(fp::format_for(2 * sew), a, true, sew, rm, fl);
    case WCVT_F_F: return fp::convert(fp::kF64, fp::kF32, a, rm, fl);
    case NCVT_XU_F: return fp::to_int(fp::format_for(2 * sew), a, false, sew, rm, fl);
    case NCVT_X_F: return fp::to_int(fp::format_for(2 * sew), a, true, sew, rm, fl);
    case NCVT_RTZ_XU_F: return fp::to_int(fp::format_for(2 * sew), a, false, sew, fp::kRtz, fl);
    case NCVT_RTZ_X_F: return fp::to_int(fp::format_for(2 * sew), a, true, sew, fp::kRtz, fl);
    case NCVT_F_XU: return fp::from_int(fp::kF32, a, false, 64, rm, fl);
    case NCVT_F_X: return fp::from_int(fp::kF32, a, true, 64, rm, fl);
    case NCVT_F_F: return fp::convert(fp::kF32, fp::kF64, a, rm, fl);
    case NCVT_ROD_F_F: return fp::convert(fp::kF32, fp::kF64, a, fp::kRod, fl);
    case RSQRT7: return fp::rsqrt7(f, a, fl);
    case REC7: return fp::rec7(f, a, rm, fl);
  }
  return 0;
}

// geometry of an op: element width of elem_en, source and result widths, slots per lane
struct Shape {
  int width;      // element width of elem_en (and of the result slot spacing)
  int a_w, b_w, c_w, r_w;
  bool a_spread, b_spread;
};

Shape shape_of(int f, int sew) {
  Shape s;
  s.width = sew;
  s.a_w = s.b_w = s.c_w = s.r_w = sew;
  s.a_spread = s.b_spread = false;
  if (is_wfma(f)) {
    s.width = 2 * sew;
    s.r_w = s.c_w = 2 * sew;
    s.a_w = (f == WADD_W || f == WSUB_W) ? 2 * sew : sew;
    s.a_spread = s.a_w == sew;
    s.b_spread = true;
  } else if (is_wcvt(f)) {
    s.width = 2 * sew;
    s.r_w = 2 * sew;
    s.a_spread = true;
  } else if (is_ncvt(f)) {
    s.width = 2 * sew;
    s.a_w = 2 * sew;
  } else if (is_cmp(f)) {
    s.r_w = 1;
  }
  return s;
}

uint64_t operand(Rng& r, int f, int w, bool integer_source) {
  return integer_source ? int_operand(r, w) : fp_operand(r, w);
}

bool int_source(int f) {
  return f == CVT_F_XU || f == CVT_F_X || f == WCVT_F_XU || f == WCVT_F_X || f == NCVT_F_XU ||
         f == NCVT_F_X;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_fpu_top>(ctx_.get());
  }
  ~Bench() { top_->final(); }

  void reset() {
    top_->i_rst_n = 0;
    top_->i_valid = 0;
    top_->i_red_valid = 0;
    top_->i_flush = 0;
    for (int i = 0; i < 4; i++) tick();
    top_->i_rst_n = 1;
    tick();
    if (top_->o_code_rec7 != REC7) {
      std::printf("FAIL: op code table mismatch (vfrec7 %d)\n", top_->o_code_rec7);
      failed_++;
    }
    if (top_->o_red_lat != kRedLat) {
      std::printf("FAIL: reduction latency %d, testbench has %d\n", top_->o_red_lat, kRedLat);
      failed_++;
    }
  }

  // fill operands, and the expected write
  Op make_op(int f, int sew) {
    Op op;
    op.func = f;
    op.sew = sew;
    op.frm = rng_.below(5);
    op.vf = scalar_only(f) || (uses_b(f) && rng_.chance(30));
    op.vm = f == MV ? true : (f == MERGE ? false : rng_.chance(70));
    Shape s = shape_of(f, sew);
    bool isrc = int_source(f);
    int slots = 64 / s.width;
    for (int l = 0; l < kLanes; l++) {
      op.a[l] = op.b[l] = op.c[l] = 0;
      for (int j = 0; j < slots; j++) {
        int sh = j * (s.a_spread ? s.a_w : s.width);
        op.a[l] |= (operand(rng_, f, s.a_w, isrc) & mask_of(s.a_w)) << sh;
        int shb = j * (s.b_spread ? s.b_w : s.width);
        op.b[l] |= (fp_operand(rng_, s.b_w) & mask_of(s.b_w)) << shb;
        op.c[l] |= (fp_operand(rng_, s.c_w) & mask_of(s.c_w)) << (j * s.width);
      }
    }
    // products that cancel against the addend
    if (uses_c(f) && rng_.chance(25)) {
      for (int l = 0; l < kLanes; l++) {
        for (int j = 0; j < slots; j++) {
          uint8_t scratch = 0;
          int sh = j * s.width;
          uint64_t x = (op.b[l] >> (s.b_spread ? 0 : sh)) & mask_of(s.b_w);
          uint64_t y = (op.a[l] >> (s.a_spread ? 0 : sh)) & mask_of(s.a_w);
          if (is_wfma(f)) {
            x = up(x, 0, scratch);
            y = up(y, 0, scratch);
          }
          uint64_t p = fp::mul(fp::format_for(s.c_w), x, y, rng_.below(5), scratch);
          p ^= 1ull << (s.c_w - 1);
          if (rng_.chance(50)) p += rng_.below(5) - 2;
          op.c[l] = (op.c[l] & ~(mask_of(s.c_w) << sh)) | ((p & mask_of(s.c_w)) << sh);
        }
      }
    }
    op.scalar = rng_.next();
    uint64_t sv = fp_operand(rng_, s.b_w);
    if (s.b_w == 64) op.scalar = sv;
    else op.scalar = (op.scalar & ~0xffffffffull) | (sv & 0xffffffffull);
    op.elem_en = (uint32_t)rng_.next();
    if (rng_.chance(40)) op.elem_en = 0xffffffffu;
    op.mask_bits = (uint32_t)rng_.next();
    op.tag = rng_.below(16);
    op.last = rng_.chance(50);
    // read ports in a random order
    for (int i = 0; i < 3; i++) op.ports[i] = i;
    for (int i = 2; i > 0; i--) std::swap(op.ports[i], op.ports[rng_.below(i + 1)]);
    return op;
  }

  // fixed holds expected values and flags per element, or is empty to use the model
  Expect expect(const Op& op, const std::vector<std::pair<uint64_t, uint8_t>>& fixed = {}) {
    Expect e;
    e.valid = true;
    e.func = op.func;
    e.sew = op.sew;
    e.frm = op.frm;
    e.tag = op.tag;
    e.last = op.last;
    Shape s = shape_of(op.func, op.sew);
    e.width = s.width;
    e.elem_en = op.elem_en;
    int slots = 64 / s.width;
    char buf[256];
    for (int l = 0; l < kLanes; l++) {
      for (int j = 0; j < slots; j++) {
        int idx = l * slots + j;
        if (!((op.elem_en >> idx) & 1)) continue;
        uint64_t a = (op.a[l] >> (j * (s.a_spread ? s.a_w : s.width))) & mask_of(s.a_w);
        uint64_t b = op.vf ? (op.scalar & mask_of(s.b_w))
                           : (op.b[l] >> (j * (s.b_spread ? s.b_w : s.width))) & mask_of(s.b_w);
        uint64_t d = (op.c[l] >> (j * s.width)) & mask_of(s.c_w);
        bool m = (op.mask_bits >> idx) & 1;
        uint8_t fl = 0;
        uint64_t r;
        if (fixed.empty()) {
          r = element(op, op.sew, a, b, d, m, fl) & mask_of(s.r_w);
        } else {
          r = fixed[idx].first;
          fl = fixed[idx].second;
        }
        e.fflags |= fl;
        for (int k = 0; k < 5; k++) flag_seen_[k] += (fl >> k) & 1;
        int rpos = is_cmp(op.func) ? j : (is_ncvt(op.func) ? j * op.sew : j * s.width);
        int rw = is_cmp(op.func) ? 1 : (is_ncvt(op.func) ? op.sew : s.r_w);
        e.data[l] |= r << rpos;
        e.care[l] |= mask_of(rw) << rpos;
        if (e.text.size() < 600) {
          std::snprintf(buf, sizeof buf, "  lane %d slot %d a=%llx b=%llx d=%llx -> %llx fl=%02x\n", l, j,
                        (unsigned long long)a, (unsigned long long)b, (unsigned long long)d,
                        (unsigned long long)r, fl);
          e.text += buf;
        }
      }
    }
    return e;
  }

  static void put_wide(uint32_t* w, const uint64_t* lanes) {
    for (int l = 0; l < kLanes; l++) {
      w[2 * l] = (uint32_t)lanes[l];
      w[2 * l + 1] = (uint32_t)(lanes[l] >> 32);
    }
  }

  void drive_op(const Op& op) {
    top_->i_func = op.func;
    top_->i_sew = op.sew == 64 ? 3 : (op.sew == 32 ? 2 : 1);
    top_->i_frm = op.frm;
    top_->i_vm = op.vm;
    top_->i_scalar = op.scalar;
    top_->i_noise = rng_.next();
    top_->i_opa_valid = 1;
    top_->i_opa_port = op.ports[0];
    top_->i_opb_valid = !op.vf && uses_b(op.func);
    top_->i_opb_port = op.ports[1];
    top_->i_opc_valid = uses_c(op.func);
    top_->i_opc_port = op.ports[2];
    top_->i_elem_en = op.elem_en;
    top_->i_mask_bits = op.mask_bits;
    top_->i_wr = 1;
    top_->i_tag = op.tag;
    top_->i_dst_eg = rng_.below(64);
    top_->i_dst_mode = is_cmp(op.func) ? 2 : (is_ncvt(op.func) ? 1 : 0);
    top_->i_last = op.last;
  }

  void drive_data(const Op* op) {
    uint64_t rd[3][kLanes];
    for (int p = 0; p < 3; p++)
      for (int l = 0; l < kLanes; l++) rd[p][l] = rng_.next();
    if (op) {
      for (int l = 0; l < kLanes; l++) {
        rd[op->ports[0]][l] = op->a[l];
        rd[op->ports[1]][l] = op->b[l];
        rd[op->ports[2]][l] = op->c[l];
      }
    }
    put_wide(top_->i_rd0.data(), rd[0]);
    put_wide(top_->i_rd1.data(), rd[1]);
    put_wide(top_->i_rd2.data(), rd[2]);
  }

  void tick() {
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    top_->i_clk = 0;
    top_->eval();
    cycle_++;
  }

  void check_output() {
    auto it = pending_.find(cycle_);
    bool want = it != pending_.end();
    if (!want) {
      if (top_->o_valid) {
        failed_++;
        if (reported_++ < 20) std::printf("FAIL: cycle %llu unexpected write\n", (unsigned long long)cycle_);
      }
      return;
    }
    Expect& e = it->second;
    bool ok = top_->o_valid && top_->o_tag == e.tag && top_->o_elem_en == e.elem_en &&
              top_->o_last == e.last && top_->o_fflags == e.fflags &&
              top_->o_sew == (e.width == 64 ? 3 : (e.width == 32 ? 2 : 1));
    uint64_t got[kLanes];
    for (int l = 0; l < kLanes; l++) {
      got[l] = (uint64_t)top_->o_data[2 * l] | ((uint64_t)top_->o_data[2 * l + 1] << 32);
      if ((got[l] & e.care[l]) != (e.data[l] & e.care[l])) ok = false;
    }
    int key = e.func * 2 + (e.sew == 64 ? 1 : 0);
    if (ok) {
      passed_++;
      per_op_pass_[key]++;
    } else {
      failed_++;
      per_op_fail_[key]++;
      if (reported_++ < 20) {
        std::printf("FAIL: %s sew %d frm %d valid %d fflags %02x want %02x\n", kNames[e.func], e.sew,
                    e.frm, top_->o_valid, top_->o_fflags, e.fflags);
        for (int l = 0; l < kLanes; l++)
          std::printf("  lane %d got %016llx want %016llx care %016llx\n", l, (unsigned long long)got[l],
                      (unsigned long long)e.data[l], (unsigned long long)e.care[l]);
        std::printf("%s", e.text.c_str());
      }
    }
    pending_.erase(it);
  }

  // issue a stream of random ops
  void run(const std::vector<int>& funcs, int count, int issue_percent) {
    stream(count, issue_percent, [&](Op& op, Expect& e) {
      int f = funcs[rng_.below((int)funcs.size())];
      int sew;
      do {
        sew = 16 << rng_.below(3);
      } while (!legal_sew(f, sew));
      op = make_op(f, sew);
      e = expect(op);
    });
  }

  // issue ops from a source; div ops wait for o_ready
  void stream(int count, int issue_percent, const std::function<void(Op&, Expect&)>& source) {
    std::unique_ptr<Op> prev;
    int issued = 0;
    std::unique_ptr<Op> offered;
    Expect offered_expect;
    while (issued < count || !pending_.empty() || prev || red_more_ || !red_pending_.empty()) {
      check_output();
      check_red();
      drive_red();
      drive_data(prev.get());
      prev.reset();
      top_->i_valid = 0;
      if (issued < count && !offered && rng_.chance(issue_percent)) {
        offered = std::make_unique<Op>();
        source(*offered, offered_expect);
      }
      if (offered) {
        drive_op(*offered);
        top_->eval();
        int lat = top_->o_lat;
        int want_lat = is_div(offered->func) ? (offered->sew == 64 ? kDivLat64 : kDivLat32) : kFmaLat;
        if (lat != want_lat) {
          failed_++;
          if (reported_++ < 20) std::printf("FAIL: %s latency %d, want %d\n", kNames[offered->func], lat, want_lat);
        }
        if (top_->o_ready && !pending_.count(cycle_ + lat)) {
          top_->i_valid = 1;
          pending_[cycle_ + lat] = offered_expect;
          prev = std::move(offered);
          issued++;
        } else if (!top_->o_ready && !is_div(offered->func)) {
          failed_++;
          if (reported_++ < 20) std::printf("FAIL: %s refused\n", kNames[offered->func]);
        }
      }
      top_->eval();
      tick();
      if (cycle_ > 50000000ull) {
        std::printf("FAIL: time-out\n");
        failed_++;
        return;
      }
    }
  }

  // Berkeley SoftFloat vectors, packed into the element slots of one op per group
  void run_fixtures(const std::string& path) {
    std::ifstream in(path);
    if (!in) {
      std::printf("FAIL: cannot open %s\n", path.c_str());
      failed_++;
      return;
    }
    struct Vec {
      std::string op;
      int width, rm;
      uint64_t a, b, c, r;
      unsigned flags;
    };
    std::vector<Vec> vecs;
    std::vector<RedReq> red_vecs;
    std::string line;
    while (std::getline(in, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream ls(line);
      Vec v;
      ls >> v.op >> v.width >> v.rm >> std::hex >> v.a >> v.b >> v.c >> v.r >> v.flags;
      if (v.op.rfind("fred_", 0) == 0) {
        RedReq r;
        std::string name = v.op.substr(5);
        r.widen = name[0] == 'w';
        if (r.widen) name = name.substr(1);
        if (name != "add") continue;
        r.func = RED_ADD;
        r.fp64 = v.width == 64;
        r.frm = v.rm;
        r.a = v.a;
        r.b = v.b;
        r.result = v.r;
        r.flags = (uint8_t)v.flags;
        red_vecs.push_back(r);
        continue;
      }
      vecs.push_back(v);
    }
    if (red_vecs.empty()) {
      std::printf("FAIL: no reduction vectors in %s\n", path.c_str());
      failed_++;
    }
    std::map<std::string, int> funcs = {
        {"add", ADD}, {"sub", SUB}, {"mul", MUL}, {"fma", MACC}, {"div", DIV}, {"sqrt", SQRT},
        {"eq", MFEQ}, {"lt", MFLT}, {"le", MFLE}, {"to_i", CVT_X_F}, {"to_u", CVT_XU_F},
        {"from_i", CVT_F_X}, {"from_u", CVT_F_XU}, {"widen", WCVT_F_F}, {"narrow", NCVT_F_F}};
    size_t next = 0;
    std::vector<std::pair<size_t, size_t>> groups;
    while (next < vecs.size()) {
      const Vec& v0 = vecs[next];
      int f = funcs.at(v0.op);
      int sew = (f == WCVT_F_F || f == NCVT_F_F) ? 32 : v0.width;
      Shape sh = shape_of(f, sew);
      size_t n = (size_t)(kLanes * 64 / sh.width);
      size_t end = next;
      while (end < vecs.size() && end - next < n && vecs[end].op == v0.op &&
             vecs[end].width == v0.width && vecs[end].rm == v0.rm)
        end++;
      groups.push_back({next, end});
      next = end;
    }
    std::printf("  %zu vectors in %zu ops\n", vecs.size(), groups.size());
    size_t g = 0;
    stream((int)groups.size(), 100, [&](Op& op, Expect& e) {
      auto [first, last] = groups[g++];
      const Vec& v0 = vecs[first];
      int f = funcs.at(v0.op);
      int sew = (f == WCVT_F_F || f == NCVT_F_F) ? 32 : v0.width;
      op = make_op(f, sew);
      op.frm = v0.rm;
      op.vf = false;
      op.vm = true;
      Shape sh = shape_of(f, sew);
      int slots = 64 / sh.width;
      std::vector<std::pair<uint64_t, uint8_t>> fixed(kLanes * slots, {0, 0});
      op.elem_en = 0;
      for (int l = 0; l < kLanes; l++) op.a[l] = op.b[l] = op.c[l] = 0;
      for (size_t i = first; i < last; i++) {
        const Vec& v = vecs[i];
        int idx = (int)(i - first), l = idx / slots, j = idx % slots;
        op.elem_en |= 1u << idx;
        uint64_t x = v.a, y = v.b;
        if (f == MACC) std::swap(x, y);
        op.a[l] |= (x & mask_of(sh.a_w)) << (j * (sh.a_spread ? sh.a_w : sh.width));
        op.b[l] |= (y & mask_of(sh.b_w)) << (j * (sh.b_spread ? sh.b_w : sh.width));
        op.c[l] |= (v.c & mask_of(sh.c_w)) << (j * sh.width);
        fixed[idx] = {v.r, (uint8_t)v.flags};
      }
      e = expect(op, fixed);
    });
    run_red_fixtures(red_vecs);
  }

  // random reduction request, edge-biased, a fifth of the sums near cancellation
  RedReq random_red() {
    RedReq r;
    r.func = RED_ADD;
    r.fp64 = rng_.chance(50);
    r.widen = r.fp64 && rng_.chance(40);
    r.frm = rng_.below(5);
    int w = r.fp64 ? 64 : 32;
    r.a = fp_operand(rng_, w);
    r.b = fp_operand(rng_, r.widen ? 32 : w);
    if (!r.widen && rng_.chance(20)) {
      r.b = (r.a ^ (1ull << (w - 1))) + (uint64_t)(rng_.below(7) - 3);
      r.b &= mask_of(w);
    }
    // bits above an FP32 operand carry noise
    if (w == 32) r.a |= rng_.next() << 32;
    if (w == 32 || r.widen) r.b |= rng_.next() << 32;
    uint8_t fl = 0;
    r.result = red_reference(r, fl);
    r.flags = fl;
    return r;
  }

  void drive_red() {
    top_->i_red_valid = 0;
    top_->i_flush = 0;
    top_->i_red_chain = 0;
    top_->i_red_fp64 = rng_.below(2);
    top_->i_red_frm = rng_.below(5);
    top_->i_red_a = rng_.next();
    top_->i_red_b = rng_.next();
    RedReq r;
    if (red_more_ && rng_.chance(red_rate_)) {
      if (red_source_(r)) {
        top_->i_red_valid = 1;
        top_->i_red_chain = 0;
        top_->i_red_fp64 = r.fp64 || r.widen;
        top_->i_red_frm = r.frm;
        top_->i_red_a = r.a;
        top_->i_red_b = r.widen ? widen_bits(r.b) : r.b;
        red_pending_[cycle_ + kRedLat] = r;
      } else {
        red_more_ = false;
      }
    }
    if (flush_rate_ && rng_.chance(flush_rate_)) {
      top_->i_flush = 1;
      flushes_++;
      red_killed_ += (long)red_pending_.size();
      red_pending_.clear();
    }
  }

  void check_red() {
    auto it = red_pending_.find(cycle_);
    if (it == red_pending_.end()) {
      if (top_->o_red_valid) {
        red_failed_++;
        failed_++;
        if (reported_++ < 20) std::printf("FAIL: cycle %llu unexpected reduction response\n", (unsigned long long)cycle_);
      }
      return;
    }
    const RedReq& r = it->second;
    if (top_->o_red_valid && top_->o_red_result == r.result && top_->o_red_fflags == r.flags) {
      red_passed_++;
      passed_++;
      red_per_func_[r.func * 4 + (r.fp64 ? 1 : 0) + (r.widen ? 2 : 0)]++;
    } else {
      red_failed_++;
      failed_++;
      if (reported_++ < 20) {
        std::printf("FAIL: reduction %s fp64 %d widen %d frm %d a=%llx b=%llx valid %d got %llx/%02x want %llx/%02x\n",
                    kRedNames[r.func], r.fp64, r.widen, r.frm, (unsigned long long)r.a, (unsigned long long)r.b,
                    top_->o_red_valid, (unsigned long long)top_->o_red_result, top_->o_red_fflags,
                    (unsigned long long)r.result, r.flags);
      }
    }
    red_pending_.erase(it);
  }

  // reduction requests alone or beside a stream of lane ops
  void run_red(const std::vector<int>& funcs, int ops, int reds, int red_rate, int flush_rate) {
    int left = reds;
    red_source_ = [&](RedReq& r) {
      if (left == 0) return false;
      left--;
      r = random_red();
      return true;
    };
    red_more_ = true;
    red_rate_ = red_rate;
    flush_rate_ = flush_rate;
    if (funcs.empty()) {
      stream(0, 0, [](Op&, Expect&) {});
    } else {
      run(funcs, ops, 100);
    }
    red_more_ = false;
    flush_rate_ = 0;
  }

  // a flush in each cycle of a request's flight, and in the cycle of its response
  void red_flush_directed() {
    for (int at = 0; at <= kRedLat; at++) {
      for (int t = 0; t <= kRedLat + 2; t++) {
        check_red();
        top_->i_red_valid = 0;
        top_->i_flush = 0;
        if (t == 0) {
          RedReq r = random_red();
          top_->i_red_valid = 1;
          top_->i_red_chain = 0;
          top_->i_red_fp64 = r.fp64 || r.widen;
          top_->i_red_frm = r.frm;
          top_->i_red_a = r.a;
          top_->i_red_b = r.widen ? widen_bits(r.b) : r.b;
          red_pending_[cycle_ + kRedLat] = r;
        }
        if (t == at) {
          top_->i_flush = 1;
          flushes_++;
          red_killed_ += (long)red_pending_.size();
          red_pending_.clear();
        }
        top_->eval();
        tick();
      }
    }
  }

  void run_red_fixtures(const std::vector<RedReq>& vecs) {
    size_t next = 0;
    red_source_ = [&](RedReq& r) {
      if (next == vecs.size()) return false;
      r = vecs[next++];
      return true;
    };
    red_more_ = true;
    red_rate_ = 80;
    flush_rate_ = 0;
    stream(0, 0, [](Op&, Expect&) {});
    red_more_ = false;
    std::printf("  %zu reduction vectors\n", vecs.size());
  }

  void summary() {
    std::printf("reduction port: %ld passed, %ld failed, %ld killed by %ld flushes\n", red_passed_, red_failed_,
                red_killed_, flushes_);
    for (auto& kv : red_per_func_) {
      std::printf("  %-4s %s%s: %ld\n", kRedNames[kv.first / 4], kv.first & 1 ? "fp64" : "fp32",
                  kv.first & 2 ? " widen" : "", kv.second);
    }
    std::printf("elements raising NX %ld, UF %ld, OF %ld, DZ %ld, NV %ld\n", flag_seen_[0], flag_seen_[1],
                flag_seen_[2], flag_seen_[3], flag_seen_[4]);
    for (auto& kv : per_op_fail_) {
      std::printf("  %-16s sew %d: %d failed, %d passed\n", kNames[kv.first / 2], kv.first % 2 ? 64 : 32,
                  kv.second, per_op_pass_[kv.first]);
    }
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }
  uint64_t cycles() const { return cycle_; }

 private:
  Rng rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_fpu_top> top_;
  std::map<uint64_t, Expect> pending_;
  std::map<uint64_t, RedReq> red_pending_;
  std::function<bool(RedReq&)> red_source_;
  bool red_more_ = false;
  int red_rate_ = 0, flush_rate_ = 0;
  long red_passed_ = 0, red_failed_ = 0, red_killed_ = 0, flushes_ = 0;
  std::map<int, long> red_per_func_;
  std::map<int, int> per_op_pass_, per_op_fail_;
  uint64_t cycle_ = 0;
  long flag_seen_[5] = {0, 0, 0, 0, 0};
  int passed_ = 0, failed_ = 0, reported_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int scale = 1;
  if (const char* s = std::getenv("FPU_TEST_SCALE")) scale = std::max(1, std::atoi(s));
  Bench bench(0x5eed0f9u);
  bench.reset();

  std::vector<int> fma, misc, cvt, div, all;
  for (int f = 0; f < NUM_FUNCS; f++) {
    if (is_div(f)) div.push_back(f);
    else if (f <= WNMSAC) fma.push_back(f);
    else if (f >= CVT_XU_F && f <= NCVT_ROD_F_F) cvt.push_back(f);
    else misc.push_back(f);
    all.push_back(f);
  }

  // FPU_TEST_ONLY picks one section while debugging
  std::string only = std::getenv("FPU_TEST_ONLY") ? std::getenv("FPU_TEST_ONLY") : "";
  auto section = [&](const char* name, const std::vector<int>& funcs, int count, int rate) {
    if (!only.empty() && only != name) return;
    std::printf("%s\n", name);
    bench.run(funcs, count * scale, rate);
  };
  section("fma", fma, 40000, 100);
  section("misc", misc, 15000, 100);
  section("cvt", cvt, 20000, 100);
  section("div", div, 1000, 100);
  section("mixed", all, 8000, 70);
  if (only.empty() || only == "red") {
    std::printf("red\n");
    bench.red_flush_directed();
    bench.run_red({}, 0, 100000 * scale, 100, 0);
    bench.run_red({}, 0, 50000 * scale, 60, 3);
    std::printf("red beside fma\n");
    bench.run_red(fma, 20000 * scale, 40000 * scale, 70, 2);
  }
  if (only.empty() || only == "softfloat") {
    std::printf("softfloat\n");
    const char* dir = std::getenv("FPU_FIXTURES");
    bench.run_fixtures(std::string(dir ? dir : "dv/tests/fixtures/fpu") + "/softfloat_vectors.txt");
  }

  bench.summary();
  std::printf("%llu cycles\n", (unsigned long long)bench.cycles());
  std::printf("%d passed, %d failed\n", bench.passed(), bench.failed());
  return bench.failed() ? 1 : 0;
}
