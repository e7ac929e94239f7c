#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vtb_alu_top.h"
#include "verilated.h"

namespace {

typedef unsigned __int128 u128;
typedef __int128 s128;

enum Func {
  ADD, SUB, RSUB, AND, OR, XOR, SLL, SRL, SRA,
  MINU, MIN, MAXU, MAX,
  MSEQ, MSNE, MSLTU, MSLT, MSLEU, MSLE, MSGTU, MSGT,
  MERGE, MV, ADC, SBC, MADC, MSBC, ZEXT, SEXT,
  WADDU, WADD, WSUBU, WSUB, WADDU_W, WADD_W, WSUBU_W, WSUB_W,
  NSRL, NSRA, SADDU, SADD, SSUBU, SSUB, AADDU, AADD, ASUBU, ASUB,
  SSRL, SSRA, NCLIPU, NCLIP,
  MAND, MNAND, MANDN, MXOR, MOR, MNOR, MORN, MXNOR,
  MVR, NUM_FUNCS
};

const char* kNames[NUM_FUNCS] = {
    "vadd", "vsub", "vrsub", "vand", "vor", "vxor", "vsll", "vsrl", "vsra",
    "vminu", "vmin", "vmaxu", "vmax",
    "vmseq", "vmsne", "vmsltu", "vmslt", "vmsleu", "vmsle", "vmsgtu", "vmsgt",
    "vmerge", "vmv.v", "vadc", "vsbc", "vmadc", "vmsbc", "vzext", "vsext",
    "vwaddu", "vwadd", "vwsubu", "vwsub", "vwaddu.w", "vwadd.w", "vwsubu.w", "vwsub.w",
    "vnsrl", "vnsra", "vsaddu", "vsadd", "vssubu", "vssub", "vaaddu", "vaadd", "vasubu", "vasub",
    "vssrl", "vssra", "vnclipu", "vnclip",
    "vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor",
    "vmv<nr>r"};

enum Mode { WM_FULL = 0, WM_NARROW = 1, WM_MASK = 2, WM_BITS = 3 };

constexpr int kEgBytes = 32;
constexpr int kLanes = 4;

struct Eg {
  uint8_t b[kEgBytes];
  uint64_t get(int width, int index) const {
    uint64_t v = 0;
    int first = index * width;
    for (int i = 0; i < width; i++) {
      int bit = first + i;
      v |= (uint64_t)((b[bit >> 3] >> (bit & 7)) & 1) << i;
    }
    return v;
  }
  void set(int width, int index, uint64_t v) {
    int first = index * width;
    for (int i = 0; i < width; i++) {
      int bit = first + i;
      uint8_t m = (uint8_t)(1u << (bit & 7));
      if ((v >> i) & 1) b[bit >> 3] |= m;
      else b[bit >> 3] &= (uint8_t)~m;
    }
  }
  bool bit(int i) const { return (b[i >> 3] >> (i & 7)) & 1; }
  void set_bit(int i, bool v) { set(1, i, v); }
};

uint64_t mask_of(int w) { return w >= 64 ? ~0ull : ((1ull << w) - 1); }
int64_t sext(uint64_t v, int w) {
  if (w >= 64) return (int64_t)v;
  return (int64_t)(v << (64 - w)) >> (64 - w);
}

// rounding increment of roundoff_unsigned and roundoff_signed
int round_increment(u128 v, unsigned d, int vxrm) {
  if (d == 0) return 0;
  int guard = (int)((v >> (d - 1)) & 1);
  int lsb = (int)((v >> d) & 1);
  bool sticky = d >= 2 && (v & ((((u128)1) << (d - 1)) - 1)) != 0;
  switch (vxrm) {
    case 0: return guard;
    case 1: return guard & (sticky || lsb);
    case 2: return 0;
    default: return !lsb && (guard || sticky);
  }
}
u128 roundoff_unsigned(u128 v, unsigned d, int vxrm) { return (v >> d) + round_increment(v, d, vxrm); }
s128 roundoff_signed(s128 v, unsigned d, int vxrm) {
  return (v >> d) + round_increment((u128)v, d, vxrm);
}

bool is_widening(int f) { return f >= WADDU && f <= WSUB_W; }
bool is_narrowing(int f) { return f == NSRL || f == NSRA || f == NCLIPU || f == NCLIP; }
bool is_compare(int f) { return (f >= MSEQ && f <= MSGT) || f == MADC || f == MSBC; }
bool is_mask_logic(int f) { return f >= MAND && f <= MXNOR; }
bool narrow_a(int f) { return f >= WADDU && f <= WSUB; }

struct ElemResult {
  uint64_t value;
  bool sat;
};

// one element from raw sources, at SEW s and op width w
ElemResult reference(int f, int s, int w, int ext, uint64_t a, uint64_t b, bool m, bool vm, int vxrm) {
  uint64_t M = mask_of(w);
  unsigned sh = (unsigned)(b & (uint64_t)(w - 1));
  int64_t sa = sext(a, w);
  int64_t sb = sext(b, w);
  ElemResult r = {0, false};
  switch (f) {
    case ADD: r.value = (a + b) & M; break;
    case SUB: r.value = (a - b) & M; break;
    case RSUB: r.value = (b - a) & M; break;
    case AND: r.value = a & b; break;
    case OR: r.value = a | b; break;
    case XOR: r.value = a ^ b; break;
    case SLL: r.value = (a << sh) & M; break;
    case SRL: r.value = a >> sh; break;
    case SRA: r.value = (uint64_t)(sa >> sh) & M; break;
    case MINU: r.value = a < b ? a : b; break;
    case MIN: r.value = sa < sb ? a : b; break;
    case MAXU: r.value = a > b ? a : b; break;
    case MAX: r.value = sa > sb ? a : b; break;
    case MSEQ: r.value = a == b; break;
    case MSNE: r.value = a != b; break;
    case MSLTU: r.value = a < b; break;
    case MSLT: r.value = sa < sb; break;
    case MSLEU: r.value = a <= b; break;
    case MSLE: r.value = sa <= sb; break;
    case MSGTU: r.value = a > b; break;
    case MSGT: r.value = sa > sb; break;
    case MERGE: r.value = (vm || m) ? b : a; break;
    case MV: r.value = b; break;
    case ADC: r.value = (a + b + (m ? 1 : 0)) & M; break;
    case SBC: r.value = (a - b - (m ? 1 : 0)) & M; break;
    case MADC: {
      u128 t = (u128)a + b + ((!vm && m) ? 1 : 0);
      r.value = (uint64_t)(t >> w) & 1;
      break;
    }
    case MSBC: r.value = (u128)a < (u128)b + ((!vm && m) ? 1 : 0); break;
    case ZEXT: r.value = a; break;
    case SEXT: r.value = (uint64_t)sext(a, w >> ext) & M; break;
    case WADDU: r.value = (a + b) & M; break;
    case WADD: r.value = (uint64_t)(sext(a, s) + sext(b, s)) & M; break;
    case WSUBU: r.value = (a - b) & M; break;
    case WSUB: r.value = (uint64_t)(sext(a, s) - sext(b, s)) & M; break;
    case WADDU_W: r.value = (a + b) & M; break;
    case WADD_W: r.value = (uint64_t)(sa + sext(b, s)) & M; break;
    case WSUBU_W: r.value = (a - b) & M; break;
    case WSUB_W: r.value = (uint64_t)(sa - sext(b, s)) & M; break;
    case NSRL: r.value = (a >> sh) & mask_of(s); break;
    case NSRA: r.value = (uint64_t)(sa >> sh) & mask_of(s); break;
    case SADDU: {
      u128 t = (u128)a + b;
      r.sat = t > M;
      r.value = r.sat ? M : (uint64_t)t;
      break;
    }
    case SSUBU:
      r.sat = a < b;
      r.value = r.sat ? 0 : a - b;
      break;
    case SADD:
    case SSUB: {
      s128 t = f == SADD ? (s128)sa + sb : (s128)sa - sb;
      s128 hi = ((s128)1 << (w - 1)) - 1;
      s128 lo = -((s128)1 << (w - 1));
      r.sat = t > hi || t < lo;
      if (t > hi) t = hi;
      if (t < lo) t = lo;
      r.value = (uint64_t)t & M;
      break;
    }
    case AADDU: r.value = (uint64_t)roundoff_unsigned((u128)a + b, 1, vxrm) & M; break;
    case AADD: r.value = (uint64_t)roundoff_signed((s128)sa + sb, 1, vxrm) & M; break;
    case ASUBU: r.value = (uint64_t)roundoff_unsigned((u128)a - (u128)b, 1, vxrm) & M; break;
    case ASUB: r.value = (uint64_t)roundoff_signed((s128)sa - sb, 1, vxrm) & M; break;
    case SSRL: r.value = (uint64_t)roundoff_unsigned(a, sh, vxrm) & M; break;
    case SSRA: r.value = (uint64_t)roundoff_signed(sa, sh, vxrm) & M; break;
    case NCLIPU: {
      u128 t = roundoff_unsigned(a, sh, vxrm);
      r.sat = t > mask_of(s);
      r.value = r.sat ? mask_of(s) : (uint64_t)t;
      break;
    }
    case NCLIP: {
      s128 t = roundoff_signed(sa, sh, vxrm);
      s128 hi = ((s128)1 << (s - 1)) - 1;
      s128 lo = -((s128)1 << (s - 1));
      r.sat = t > hi || t < lo;
      if (t > hi) t = hi;
      if (t < lo) t = lo;
      r.value = (uint64_t)t & mask_of(s);
      break;
    }
    case MVR: r.value = a; break;
    default: break;
  }
  return r;
}

struct Expected {
  uint64_t issue;
  int func;
  int sew;
  bool wr;
  int tag, dst_eg, dst_mode, dst_half, dst_midx, dst_done, last;
  int out_sew;
  uint32_t elem_en;
  Eg data;
  Eg care;
  bool vxsat;
  std::string text;
};

// exhaustive SEW 8 operand pairs for the fixed-point ops, every vxrm
struct SweepItem {
  int func;
  int vxrm;
  int ops;
};

class Bench {
 public:
  Bench(uint64_t seed, bool sweep) : rng_(seed), seed_(seed), with_sweep_(sweep) {
    ctx_.reset(new VerilatedContext);
    ctx_->randReset(0);
    top_.reset(new Vtb_alu_top(ctx_.get()));
    memset(coverage_, 0, sizeof(coverage_));
  }

  int run(int cycles);

 private:
  uint64_t rnd(uint64_t n) { return n ? rng_() % n : 0; }
  uint64_t edge_value(int width);
  void random_eg(Eg& eg, int width);
  static Eg spread(const Eg& src, int k_log2, int part);
  void set_wide(uint32_t* words, const Eg& eg);
  Eg get_wide(const uint32_t* words);
  void make_op(Expected& e, Eg rd[3]);
  void idle_inputs();
  void step();
  bool check(const Expected& e);

  std::mt19937_64 rng_;
  uint64_t seed_;
  bool with_sweep_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_alu_top> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  uint64_t checked_ = 0;
  uint64_t sat_seen_ = 0;
  uint32_t coverage_[NUM_FUNCS][4][4];
  std::deque<SweepItem> sweep_;
  int sweep_op_ = 0;
  uint64_t swept_ = 0;
};

uint64_t Bench::edge_value(int width) {
  uint64_t m = mask_of(width);
  switch (rnd(12)) {
    case 0: return 0;
    case 1: return 1;
    case 2: return m;
    case 3: return m >> 1;
    case 4: return (m >> 1) + 1;
    case 5: return ((m >> 1) - 1) & m;
    case 6: return ((m >> 1) + 2) & m;
    case 7: return rnd((uint64_t)width + 3) & m;
    case 8: return (m - rnd(4)) & m;
    default: return rng_() & m;
  }
}

void Bench::random_eg(Eg& eg, int width) {
  for (int j = 0; j < 256 / width; j++) eg.set(width, j, edge_value(width));
}

// read-port view of an EG per the operand spread rule
Eg Bench::spread(const Eg& src, int k_log2, int part) {
  Eg out;
  memset(out.b, 0, sizeof(out.b));
  int k = 1 << k_log2;
  int bytes = 8 / k;
  for (int l = 0; l < kLanes; l++) {
    int from = part * (32 / k) + l * bytes;
    for (int i = 0; i < bytes; i++) out.b[l * 8 + i] = src.b[from + i];
  }
  return out;
}

void Bench::set_wide(uint32_t* words, const Eg& eg) {
  for (int i = 0; i < 8; i++) {
    words[i] = (uint32_t)eg.b[4 * i] | ((uint32_t)eg.b[4 * i + 1] << 8) |
               ((uint32_t)eg.b[4 * i + 2] << 16) | ((uint32_t)eg.b[4 * i + 3] << 24);
  }
}

Eg Bench::get_wide(const uint32_t* words) {
  Eg eg;
  for (int i = 0; i < 8; i++)
    for (int k = 0; k < 4; k++) eg.b[4 * i + k] = (uint8_t)(words[i] >> (8 * k));
  return eg;
}

void Bench::idle_inputs() {
  top_->i_valid = 0;
  top_->i_noise = rng_();
}

void Bench::make_op(Expected& e, Eg rd[3]) {
  bool sweep = !sweep_.empty();
  int f = sweep ? sweep_.front().func : (int)rnd(NUM_FUNCS);
  int sew;
  int ext = 0;
  if (sweep) {
    sew = 0;
  } else if (is_widening(f) || is_narrowing(f)) {
    sew = (int)rnd(3);
  } else if (f == ZEXT || f == SEXT) {
    sew = 1 + (int)rnd(3);
    ext = 1 + (int)rnd(sew);
  } else {
    sew = (int)rnd(4);
  }
  int vxrm = sweep ? sweep_.front().vxrm : (int)rnd(4);
  int s = 8 << sew;
  bool wide = is_widening(f) || is_narrowing(f);
  int wcode = wide ? sew + 1 : sew;
  int w = 8 << wcode;
  int n = 256 / w;
  int idx = (int)rnd(16);
  bool vm = rnd(2);
  if (f == ADC || f == SBC) vm = false;

  // operand forms
  bool has_a = f != MV;
  bool has_b = !(f == ZEXT || f == SEXT || f == MVR);
  bool b_scalar_ok = has_b && !is_mask_logic(f) && f != MVR;
  bool b_vector_ok = has_b && f != MSGTU && f != MSGT;
  bool use_scalar = !sweep && b_scalar_ok && (!b_vector_ok || rnd(2));
  uint64_t scalar = rng_();
  if (use_scalar && rnd(2)) scalar = (uint64_t)sext(edge_value(s), s);
  if (use_scalar && rnd(4) == 0) scalar = (uint64_t)(int64_t)((int)rnd(32) - 16);

  int a_k = narrow_a(f) ? 1 : ((f == ZEXT || f == SEXT) ? ext : 0);
  int a_w = w >> a_k;
  bool b_narrow = wide;
  int b_w = b_narrow ? w / 2 : w;
  int a_part = idx & ((1 << a_k) - 1);
  int b_part = b_narrow ? (idx & 1) : 0;

  Eg src_a, src_b;
  if (is_mask_logic(f)) {
    for (int i = 0; i < kEgBytes; i++) {
      src_a.b[i] = (uint8_t)rng_();
      src_b.b[i] = (uint8_t)rng_();
    }
  } else {
    random_eg(src_a, a_w);
    random_eg(src_b, b_w);
  }
  if (sweep) {
    for (int j = 0; j < n; j++) {
      uint64_t t = (uint64_t)sweep_op_ * n + j;
      if (is_narrowing(f)) {
        src_a.set(a_w, a_part * n + j, (t * 40503u) & 0xffff);
        src_b.set(b_w, b_part * n + j, t & 15);
      } else {
        src_a.set(a_w, a_part * n + j, t & 0xff);
        src_b.set(b_w, b_part * n + j, (t >> 8) & 0xff);
      }
    }
    swept_ += n;
    if (++sweep_op_ == sweep_.front().ops) {
      sweep_.pop_front();
      sweep_op_ = 0;
    }
  }

  // read ports in a random order, the spare one carries junk
  int ports[3] = {0, 1, 2};
  for (int i = 2; i > 0; i--) std::swap(ports[i], ports[rnd(i + 1)]);
  for (int p = 0; p < 3; p++)
    for (int i = 0; i < kEgBytes; i++) rd[p].b[i] = (uint8_t)rng_();
  if (has_a) rd[ports[0]] = spread(src_a, a_k, a_part);
  if (has_b && !use_scalar) rd[ports[1]] = spread(src_b, b_narrow ? 1 : 0, b_part);

  // enables
  uint32_t elem_en = 0;
  uint32_t mask_bits = (uint32_t)rng_() & (uint32_t)mask_of(n);
  int first = 0, last = 256;
  if (sweep) {
    elem_en = (uint32_t)mask_of(n);
  } else if (is_mask_logic(f)) {
    switch (rnd(4)) {
      case 0: break;
      case 1: first = (int)rnd(257); last = 256; break;
      case 2: last = (int)rnd(257); break;
      default:
        first = (int)rnd(257);
        last = first + (int)rnd((uint64_t)(257 - first));
        break;
    }
    elem_en = (uint32_t)first | ((uint32_t)last << 9);
  } else {
    switch (rnd(5)) {
      case 0:
      case 1: elem_en = (uint32_t)mask_of(n); break;
      case 2: elem_en = (uint32_t)mask_of((int)rnd((uint64_t)n + 1)); break;
      case 3: elem_en = (uint32_t)rng_() & (uint32_t)mask_of(n); break;
      default:
        elem_en = (uint32_t)mask_of(n) & ~(uint32_t)mask_of((int)rnd((uint64_t)n));
        if (!vm) elem_en &= mask_bits;
        break;
    }
  }

  e.func = f;
  e.sew = sew;
  e.wr = sweep || rnd(16) != 0;
  e.tag = (int)rnd(16);
  e.dst_eg = (int)rnd(64);
  e.dst_mode = is_mask_logic(f) ? WM_BITS : is_compare(f) ? WM_MASK : is_narrowing(f) ? WM_NARROW : WM_FULL;
  e.dst_half = idx & 1;
  e.dst_midx = idx;
  e.dst_done = (int)rnd(2);
  e.last = (int)rnd(2);
  e.out_sew = wcode;
  e.elem_en = elem_en;
  e.vxsat = false;
  memset(e.data.b, 0, sizeof(e.data.b));
  memset(e.care.b, 0, sizeof(e.care.b));

  // expected write
  if (is_mask_logic(f)) {
    for (int i = first; i < last; i++) {
      bool x = src_a.bit(i), y = src_b.bit(i), v;
      switch (f) {
        case MAND: v = x && y; break;
        case MNAND: v = !(x && y); break;
        case MANDN: v = x && !y; break;
        case MXOR: v = x != y; break;
        case MOR: v = x || y; break;
        case MNOR: v = !(x || y); break;
        case MORN: v = x || !y; break;
        default: v = x == y; break;
      }
      e.data.set_bit(i, v);
      e.care.set_bit(i, true);
    }
  } else {
    for (int j = 0; j < n; j++) {
      uint64_t a = src_a.get(a_w, a_part * n + j);
      uint64_t b = use_scalar ? (scalar & mask_of(s)) : src_b.get(b_w, b_part * n + j);
      bool m = (mask_bits >> j) & 1;
      ElemResult r = reference(f, s, w, ext, a, b, m, vm, vxrm);
      bool en = (elem_en >> j) & 1;
      if (en && r.sat) e.vxsat = true;
      if (!en) continue;
      if (e.dst_mode == WM_FULL) {
        e.data.set(w, j, r.value);
        e.care.set(w, j, mask_of(w));
      } else if (e.dst_mode == WM_NARROW) {
        int pos = j * s;
        int bit = (pos / 32) * 64 + (pos % 32);
        for (int i = 0; i < s; i++) {
          e.data.set_bit(bit + i, (r.value >> i) & 1);
          e.care.set_bit(bit + i, true);
        }
      } else {
        int per_lane = 64 / w;
        int bit = (j / per_lane) * 64 + (j % per_lane);
        e.data.set_bit(bit, r.value & 1);
        e.care.set_bit(bit, true);
      }
    }
  }
  if (e.vxsat) sat_seen_++;

  char text[160];
  snprintf(text, sizeof(text), "%s sew=%d ext=%d vxrm=%d vm=%d %s idx=%d en=%08x mask=%08x scalar=%016llx",
           kNames[f], s, ext, vxrm, vm, use_scalar ? "vx" : "vv", idx, elem_en, mask_bits,
           (unsigned long long)scalar);
  e.text = text;
  coverage_[f][sew][vxrm]++;

  top_->i_valid = 1;
  top_->i_func = (uint8_t)f;
  top_->i_sew = (uint8_t)sew;
  top_->i_ext_log2 = (uint8_t)ext;
  top_->i_vxrm = (uint8_t)vxrm;
  top_->i_vm = vm;
  top_->i_scalar = scalar;
  top_->i_noise = rng_();
  top_->i_opa_valid = has_a;
  top_->i_opa_port = (uint8_t)(has_a ? ports[0] : rnd(4));
  top_->i_opb_valid = has_b && !use_scalar;
  top_->i_opb_port = (uint8_t)((has_b && !use_scalar) ? ports[1] : rnd(4));
  top_->i_elem_en = elem_en;
  top_->i_mask_bits = mask_bits;
  top_->i_wr = e.wr;
  top_->i_tag = (uint8_t)e.tag;
  top_->i_dst_eg = (uint8_t)e.dst_eg;
  top_->i_dst_mode = (uint8_t)e.dst_mode;
  top_->i_dst_half = (uint8_t)e.dst_half;
  top_->i_dst_midx = (uint8_t)e.dst_midx;
  top_->i_dst_done = (uint8_t)e.dst_done;
  top_->i_last = (uint8_t)e.last;
}

void Bench::step() {
  top_->i_clk = 0;
  top_->eval();
  ctx_->timeInc(1);
  top_->i_clk = 1;
  top_->eval();
  ctx_->timeInc(1);
  cycle_++;
}

bool Bench::check(const Expected& e) {
  std::string why;
  if (!e.wr) {
    if (top_->o_valid) why = "write without op.wr";
  } else if (!top_->o_valid) {
    why = "missing write";
  } else {
    Eg got = get_wide(top_->o_data.data());
    if (top_->o_tag != e.tag || top_->o_dst_eg != e.dst_eg || top_->o_dst_mode != e.dst_mode ||
        top_->o_dst_half != e.dst_half || top_->o_dst_midx != e.dst_midx ||
        top_->o_dst_done != e.dst_done || top_->o_last != e.last)
      why += " routing";
    if (top_->o_sew != e.out_sew) why += " sew";
    if (top_->o_elem_en != e.elem_en) why += " elem_en";
    if (top_->o_fflags != 0) why += " fflags";
    if ((bool)top_->o_vxsat != e.vxsat) why += " vxsat";
    for (int i = 0; i < kEgBytes; i++) {
      if ((got.b[i] ^ e.data.b[i]) & e.care.b[i]) {
        char t[96];
        snprintf(t, sizeof(t), " data byte %d got %02x want %02x care %02x", i, got.b[i], e.data.b[i],
                 e.care.b[i]);
        why += t;
        break;
      }
    }
  }
  checked_++;
  if (!why.empty()) {
    errors_++;
    if (errors_ <= 20)
      printf("ERROR seed %llu cycle %llu: %s:%s\n", (unsigned long long)seed_,
             (unsigned long long)cycle_, e.text.c_str(), why.c_str());
    return false;
  }
  return true;
}

// issue-to-write cycles of the ALU (LAT_ALU)
static const uint64_t kLatency = 3;

int Bench::run(int cycles) {
  std::deque<Expected> pending;
  Eg rd_now[3];
  for (auto& eg : rd_now) memset(eg.b, 0, sizeof(eg.b));

  if (with_sweep_) {
    for (int x = 0; x < 4; x++) {
      for (int f : {AADDU, AADD, ASUBU, ASUB, SSRL, SSRA, NCLIPU, NCLIP}) sweep_.push_back({f, x, 2048});
    }
    for (int f : {SADDU, SADD, SSUBU, SSUB}) sweep_.push_back({f, 0, 2048});
  }

  top_->i_rst_n = 0;
  idle_inputs();
  for (int i = 0; i < 3; i++) step();
  if (top_->o_code_mvr != MVR || top_->o_code_nclip != NCLIP) {
    printf("ERROR opcode numbering differs from the package\n");
    return 1;
  }

  for (int c = 0; c < cycles; c++) {
    bool reset = sweep_.empty() && (c % 4000) >= 3997;
    top_->i_rst_n = !reset;
    set_wide(top_->i_rd0.data(), rd_now[0]);
    set_wide(top_->i_rd1.data(), rd_now[1]);
    set_wide(top_->i_rd2.data(), rd_now[2]);

    Eg rd_next[3];
    for (auto& eg : rd_next)
      for (int i = 0; i < kEgBytes; i++) eg.b[i] = (uint8_t)rng_();
    bool issue = !sweep_.empty() || rnd(10) < 8;
    Expected e;
    if (issue) {
      make_op(e, rd_next);
      e.issue = cycle_;
    } else {
      idle_inputs();
    }
    step();

    if (reset) {
      pending.clear();
    } else if (issue) {
      pending.push_back(e);
    }

    // the op issued kLatency steps ago has its write on the output now
    if (!pending.empty() && pending.front().issue + kLatency == cycle_) {
      check(pending.front());
      pending.pop_front();
    } else if (top_->o_valid) {
      errors_++;
      printf("ERROR seed %llu cycle %llu: unexpected write\n", (unsigned long long)seed_,
             (unsigned long long)cycle_);
    }
    if (!top_->o_valid) {
      Eg got = get_wide(top_->o_data.data());
      bool zero = top_->o_tag == 0 && top_->o_elem_en == 0 && top_->o_vxsat == 0 && top_->o_last == 0;
      for (int i = 0; i < kEgBytes; i++) zero = zero && got.b[i] == 0;
      if (!zero) {
        errors_++;
        printf("ERROR seed %llu cycle %llu: idle write port not zero\n", (unsigned long long)seed_,
               (unsigned long long)cycle_);
      }
    }
    for (int p = 0; p < 3; p++) rd_now[p] = rd_next[p];
    if (errors_ > 50) break;
  }
  top_->final();

  int holes = 0;
  for (int f = 0; f < NUM_FUNCS; f++)
    for (int sew = 0; sew < 4; sew++) {
      bool legal = !((is_widening(f) || is_narrowing(f)) && sew == 3) && !((f == ZEXT || f == SEXT) && sew == 0);
      for (int x = 0; x < 4; x++)
        if (legal && coverage_[f][sew][x] == 0) {
          if (holes < 10) printf("ERROR seed %llu: %s sew=%d vxrm=%d never run\n", (unsigned long long)seed_,
                                 kNames[f], 8 << sew, x);
          holes++;
        }
    }
  errors_ += holes;
  printf("alu seed %llu: %llu ops checked (%llu swept elements), %llu with vxsat, %d errors\n",
         (unsigned long long)seed_, (unsigned long long)checked_, (unsigned long long)swept_,
         (unsigned long long)sat_seen_, errors_);
  return errors_;
}

}  // namespace

int main(int argc, char** argv) {
  int cycles = 200000;
  uint64_t seeds[] = {1, 20260, 777};
  if (argc > 1) cycles = atoi(argv[1]);
  int errors = 0;
  for (uint64_t seed : seeds) {
    Bench bench(seed, seed == seeds[0]);
    errors += bench.run(cycles);
  }
  printf("test-alu: %s (%d errors)\n", errors ? "FAIL" : "PASS", errors);
  return errors ? 1 : 0;
}
