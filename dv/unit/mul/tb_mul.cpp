// aly_mul_cluster testbench: random and edge operands against an element-level reference
// written from the RVV 1.0 integer multiply, divide and fixed-point multiply definitions
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>

#include "Vtb_mul_top.h"
#include "verilated.h"

namespace {

typedef unsigned __int128 u128;
typedef __int128 s128;

enum Func {
  MUL, MULH, MULHU, MULHSU,
  WMUL, WMULU, WMULSU,
  MACC, NMSAC, MADD, NMSUB,
  WMACCU, WMACC, WMACCSU, WMACCUS,
  SMUL,
  DIVU, DIV, REMU, REM,
  NUM_FUNCS
};

const char* kNames[NUM_FUNCS] = {
    "vmul", "vmulh", "vmulhu", "vmulhsu", "vwmul", "vwmulu", "vwmulsu",
    "vmacc", "vnmsac", "vmadd", "vnmsub", "vwmaccu", "vwmacc", "vwmaccsu", "vwmaccus",
    "vsmul", "vdivu", "vdiv", "vremu", "vrem"};

constexpr int kEgBytes = 32;
constexpr int kMulLatency = 4;
constexpr int kDivExtra = 5;
// a divide of SEW n keeps the divider from the next one for n + 3 cycles
constexpr int kDivBusyExtra = 3;

bool is_wide(int f) { return (f >= WMUL && f <= WMULSU) || (f >= WMACCU && f <= WMACCUS); }
bool is_div(int f) { return f >= DIVU; }
bool reads_vd(int f) { return (f >= MACC && f <= NMSUB) || (f >= WMACCU && f <= WMACCUS); }
bool vx_only(int f) { return f == WMACCUS; }

// issue-to-write latency the unit is specified to have
int latency(int f, int sew) { return is_div(f) ? (8 << sew) + kDivExtra : kMulLatency; }

uint64_t mask_of(int w) { return w >= 64 ? ~0ull : ((1ull << w) - 1); }
s128 sext(uint64_t v, int w) {
  if (w >= 64) return (s128)(int64_t)v;
  return (s128)((int64_t)(v << (64 - w)) >> (64 - w));
}

struct Eg {
  uint8_t b[kEgBytes];
  uint64_t get(int width, int index) const {
    uint64_t v = 0;
    for (int i = 0; i < width; i++) {
      int bit = index * width + i;
      v |= (uint64_t)((b[bit >> 3] >> (bit & 7)) & 1) << i;
    }
    return v;
  }
  void set(int width, int index, uint64_t v) {
    for (int i = 0; i < width; i++) {
      int bit = index * width + i;
      uint8_t m = (uint8_t)(1u << (bit & 7));
      if ((v >> i) & 1) b[bit >> 3] |= m;
      else b[bit >> 3] &= (uint8_t)~m;
    }
  }
};

// widening sources arrive spread: lane l holds 32 source bits from byte part*16 + l*4
Eg spread(const Eg& src, int part) {
  Eg out;
  memset(out.b, 0, sizeof(out.b));
  for (int l = 0; l < 4; l++)
    for (int i = 0; i < 4; i++) out.b[l * 8 + i] = src.b[part * 16 + l * 4 + i];
  return out;
}

// rounding increment of the spec's roundoff_signed for a shift of d
int round_increment(u128 v, unsigned d, int vxrm) {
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

struct ElemResult {
  uint64_t value;
  bool sat;
};

// a = vs2, b = vs1 or rs1, c = vd; all raw, c at the destination width
ElemResult reference(int f, int n, uint64_t a, uint64_t b, uint64_t c, int vxrm) {
  uint64_t m = mask_of(n);
  uint64_t wm = mask_of(2 * n);
  u128 ua = a, ub = b, uc = c;
  s128 sa = sext(a, n), sb = sext(b, n);
  s128 min = -((s128)1 << (n - 1));
  ElemResult r = {0, false};
  switch (f) {
    case MUL: r.value = (uint64_t)(ua * ub) & m; break;
    case MULH: r.value = (uint64_t)((sa * sb) >> n) & m; break;
    case MULHU: r.value = (uint64_t)((ua * ub) >> n) & m; break;
    case MULHSU: r.value = (uint64_t)((sa * (s128)ub) >> n) & m; break;
    case WMUL: r.value = (uint64_t)(sa * sb) & wm; break;
    case WMULU: r.value = (uint64_t)(ua * ub) & wm; break;
    case WMULSU: r.value = (uint64_t)(sa * (s128)ub) & wm; break;
    case MACC: r.value = (uint64_t)(uc + ub * ua) & m; break;
    case NMSAC: r.value = (uint64_t)(uc - ub * ua) & m; break;
    case MADD: r.value = (uint64_t)(ub * uc + ua) & m; break;
    case NMSUB: r.value = (uint64_t)(ua - ub * uc) & m; break;
    case WMACCU: r.value = (uint64_t)(uc + ub * ua) & wm; break;
    case WMACC: r.value = (uint64_t)((s128)uc + sb * sa) & wm; break;
    case WMACCSU: r.value = (uint64_t)((s128)uc + sb * (s128)ua) & wm; break;
    case WMACCUS: r.value = (uint64_t)((s128)uc + (s128)ub * sa) & wm; break;
    case SMUL: {
      s128 v = sa * sb;
      s128 t = (v >> (n - 1)) + round_increment((u128)v, (unsigned)(n - 1), vxrm);
      s128 hi = -min - 1;
      r.sat = t > hi || t < min;
      if (t > hi) t = hi;
      if (t < min) t = min;
      r.value = (uint64_t)t & m;
      break;
    }
    case DIVU: r.value = b == 0 ? m : a / b; break;
    case REMU: r.value = b == 0 ? a : a % b; break;
    case DIV:
      if (b == 0) r.value = m;
      else if (sa == min && sb == -1) r.value = a;
      else r.value = (uint64_t)(sa / sb) & m;
      break;
    default:
      if (b == 0) r.value = a;
      else if (sa == min && sb == -1) r.value = 0;
      else r.value = (uint64_t)(sa % sb) & m;
      break;
  }
  return r;
}

struct Expected {
  int func;
  int sew;
  int vxrm;
  bool vx;
  bool wr;
  int tag;
  int dst_eg;
  int dst_half;
  int dst_midx;
  int dst_done;
  int last;
  int out_sew;
  uint32_t elem_en;
  bool vxsat;
  uint64_t issue;
  Eg data;
  Eg care;
  bool div_zero;
  bool div_overflow;
  std::string text;
};

struct Stimulus {
  int func;
  int sew;
  int vxrm;
  bool vx;
  uint64_t scalar;
  uint32_t elem_en;
  uint32_t mask_bits;
  int ports[3];
  Eg rd[3];
  Expected e;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : seed_(seed), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed((int)seed);
    top_ = std::make_unique<Vtb_mul_top>(ctx_.get());
    memset(covered_, 0, sizeof(covered_));
    memset(rounding_, 0, sizeof(rounding_));
    memset(saturated_, 0, sizeof(saturated_));
    memset(div_zero_, 0, sizeof(div_zero_));
    memset(div_overflow_, 0, sizeof(div_overflow_));
    memset(div_ops_, 0, sizeof(div_ops_));
  }
  ~Bench() { top_->final(); }
  int run(int cycles);
  int run_divider(int rounds);
  void print_divider() const;
  uint64_t passed() const { return passed_; }
  uint64_t failed() const { return failed_; }

 private:
  uint64_t rnd(uint64_t n) { return rng_() % n; }
  uint64_t edge_value(int n);
  void random_eg(Eg& eg, int width, bool divisor);
  void make_op(Stimulus& s, int force_func, int force_sew, int force_vx = -1);
  void drive_op(const Stimulus& s, bool valid);
  void drive_idle();
  void set_rd(const Eg rd[3]);
  void step();
  void fail(const std::string& why);
  void check_write(uint64_t cycle);
  void compare(const Expected& e);
  bool cycle(Stimulus* offer, bool want_issue);
  void reset(int cycles);
  int coverage_holes();

  uint64_t seed_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_mul_top> top_;
  uint64_t cycle_ = 0;
  uint64_t passed_ = 0;
  uint64_t failed_ = 0;
  std::map<uint64_t, Expected> pending_;
  uint64_t div_free_ = 0;
  Eg rd_next_[3];
  bool rd_next_set_ = false;
  uint64_t covered_[NUM_FUNCS][4][2];
  uint64_t rounding_[4][4];
  uint64_t saturated_[4];
  uint64_t div_zero_[4];
  uint64_t div_overflow_[4];
  uint64_t div_ops_[4];
};

uint64_t Bench::edge_value(int n) {
  uint64_t m = mask_of(n);
  switch (rnd(10)) {
    case 0: return 0;
    case 1: return 1;
    case 2: return m;
    case 3: return 1ull << (n - 1);
    case 4: return m >> 1;
    case 5: return 0x5555555555555555ull & m;
    case 6: return 0xaaaaaaaaaaaaaaaaull & m;
    case 7: return ((1ull << (n - 1)) + 1) & m;
    case 8: return (m - 1) & m;
    default: return rnd(16) & m;
  }
}

void Bench::random_eg(Eg& eg, int width, bool divisor) {
  int count = 256 / width;
  int style = (int)rnd(4);
  for (int j = 0; j < count; j++) {
    uint64_t v = rng_() & mask_of(width);
    if (style == 0 || (style == 1 && rnd(2))) v = edge_value(width);
    if (divisor && rnd(6) == 0) v = 0;
    if (divisor && rnd(8) == 0) v = mask_of(width);
    eg.set(width, j, v);
  }
}

void Bench::make_op(Stimulus& s, int force_func, int force_sew, int force_vx) {
  int f = force_func >= 0 ? force_func : (int)rnd(NUM_FUNCS);
  int sew = force_sew >= 0 ? force_sew : (int)rnd(is_wide(f) ? 3 : 4);
  int n = 8 << sew;
  bool wide = is_wide(f);
  int w = wide ? 2 * n : n;
  int count = 256 / w;
  int idx = (int)rnd(16);
  int part = wide ? (idx & 1) : 0;
  bool vx = vx_only(f) || (force_vx >= 0 ? force_vx != 0 : rnd(2) != 0);
  int vxrm = (int)rnd(4);
  uint64_t scalar = rng_();
  if (vx && rnd(2)) scalar = (scalar & ~mask_of(n)) | edge_value(n);
  if (vx && is_div(f) && rnd(4) == 0) scalar &= ~mask_of(n);

  Eg vs2, vs1, vd;
  random_eg(vs2, n, false);
  random_eg(vs1, n, is_div(f));
  random_eg(vd, w, false);
  if (is_div(f) && rnd(3) == 0) {
    // overflow candidates: most negative dividends against -1
    for (int j = 0; j < 256 / n; j++) {
      if (rnd(2)) vs2.set(n, j, 1ull << (n - 1));
      if (rnd(2)) vs1.set(n, j, mask_of(n));
    }
  }

  // read ports in a random order, unused ports carry junk
  int ports[3] = {0, 1, 2};
  for (int i = 2; i > 0; i--) std::swap(ports[i], ports[rnd(i + 1)]);
  for (int p = 0; p < 3; p++)
    for (int i = 0; i < kEgBytes; i++) s.rd[p].b[i] = (uint8_t)rng_();
  s.rd[ports[0]] = wide ? spread(vs2, part) : vs2;
  if (!vx) s.rd[ports[1]] = wide ? spread(vs1, part) : vs1;
  if (reads_vd(f)) s.rd[ports[2]] = vd;

  uint32_t all = (uint32_t)mask_of(count);
  uint32_t en;
  switch (rnd(5)) {
    case 0:
    case 1: en = all; break;
    case 2: en = (uint32_t)mask_of((int)rnd((uint64_t)count + 1)); break;
    case 3: en = (uint32_t)rng_() & all; break;
    default: en = all & ~(uint32_t)mask_of((int)rnd((uint64_t)count)); break;
  }

  s.func = f;
  s.sew = sew;
  s.vxrm = vxrm;
  s.vx = vx;
  s.scalar = scalar;
  s.elem_en = en;
  s.mask_bits = (uint32_t)rng_() & all;
  for (int p = 0; p < 3; p++) s.ports[p] = ports[p];

  Expected& e = s.e;
  e.func = f;
  e.sew = sew;
  e.vxrm = vxrm;
  e.vx = vx;
  e.wr = rnd(16) != 0;
  e.tag = (int)rnd(16);
  e.dst_eg = (int)rnd(64);
  e.dst_half = (int)rnd(2);
  e.dst_midx = (int)rnd(32);
  e.dst_done = (int)rnd(2);
  e.last = (int)rnd(2);
  e.out_sew = wide ? sew + 1 : sew;
  e.elem_en = en;
  e.vxsat = false;
  memset(e.data.b, 0, sizeof(e.data.b));
  memset(e.care.b, 0, sizeof(e.care.b));
  bool zero_seen = false, overflow_seen = false;
  for (int j = 0; j < count; j++) {
    uint64_t a = vs2.get(n, part * count + j);
    uint64_t b = vx ? (scalar & mask_of(n)) : vs1.get(n, part * count + j);
    uint64_t c = vd.get(w, j);
    ElemResult r = reference(f, n, a, b, c, vxrm);
    if (!((en >> j) & 1)) continue;
    e.data.set(w, j, r.value);
    e.care.set(w, j, mask_of(w));
    if (r.sat) e.vxsat = true;
    if (is_div(f) && b == 0) zero_seen = true;
    if ((f == DIV || f == REM) && a == (1ull << (n - 1)) && b == mask_of(n)) overflow_seen = true;
  }

  char text[200];
  snprintf(text, sizeof(text), "%s.%s sew=%d vxrm=%d idx=%d en=%08x scalar=%016llx ports=%d%d%d",
           kNames[f], vx ? "vx" : "vv", n, vxrm, idx, en, (unsigned long long)scalar, ports[0],
           ports[1], ports[2]);
  e.text = text;
  e.div_zero = zero_seen;
  e.div_overflow = overflow_seen;
  e.issue = 0;
}

void Bench::drive_op(const Stimulus& s, bool valid) {
  const Expected& e = s.e;
  top_->i_valid = valid;
  top_->i_func = (uint8_t)s.func;
  top_->i_sew = (uint8_t)s.sew;
  top_->i_vxrm = (uint8_t)s.vxrm;
  top_->i_scalar = s.scalar;
  top_->i_noise = rng_();
  top_->i_opa_valid = 1;
  top_->i_opa_port = (uint8_t)s.ports[0];
  top_->i_opb_valid = !s.vx;
  top_->i_opb_port = (uint8_t)(s.vx ? rnd(4) : s.ports[1]);
  top_->i_opc_valid = reads_vd(s.func);
  top_->i_opc_port = (uint8_t)(reads_vd(s.func) ? s.ports[2] : rnd(4));
  top_->i_elem_en = s.elem_en;
  top_->i_mask_bits = s.mask_bits;
  top_->i_wr = e.wr;
  top_->i_tag = (uint8_t)e.tag;
  top_->i_dst_eg = (uint8_t)e.dst_eg;
  top_->i_dst_half = (uint8_t)e.dst_half;
  top_->i_dst_midx = (uint8_t)e.dst_midx;
  top_->i_dst_done = (uint8_t)e.dst_done;
  top_->i_last = (uint8_t)e.last;
  top_->i_peek_func = (uint8_t)s.func;
  top_->i_peek_sew = (uint8_t)s.sew;
}

void Bench::drive_idle() {
  top_->i_valid = 0;
  top_->i_noise = rng_();
  top_->i_func = (uint8_t)rnd(NUM_FUNCS);
  top_->i_sew = (uint8_t)rnd(4);
  top_->i_peek_func = (uint8_t)rnd(NUM_FUNCS);
  top_->i_peek_sew = (uint8_t)rnd(4);
}

void Bench::set_rd(const Eg rd[3]) {
  VlWide<8>* ports[3] = {&top_->i_rd0, &top_->i_rd1, &top_->i_rd2};
  for (int p = 0; p < 3; p++)
    for (int w = 0; w < 8; w++) {
      uint32_t v = 0;
      for (int i = 0; i < 4; i++) v |= (uint32_t)rd[p].b[w * 4 + i] << (8 * i);
      (*ports[p])[w] = v;
    }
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

void Bench::fail(const std::string& why) {
  failed_++;
  if (failed_ <= 20)
    printf("ERROR seed %llu cycle %llu: %s\n", (unsigned long long)seed_, (unsigned long long)cycle_,
           why.c_str());
}

void Bench::compare(const Expected& e) {
  std::string why;
  Eg got;
  for (int w = 0; w < 8; w++)
    for (int i = 0; i < 4; i++) got.b[w * 4 + i] = (uint8_t)(top_->o_data[w] >> (8 * i));
  if (top_->o_tag != e.tag || top_->o_dst_eg != e.dst_eg || top_->o_dst_mode != 0 ||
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
      snprintf(t, sizeof(t), " data byte %d got %02x want %02x", i, got.b[i], e.data.b[i]);
      why += t;
      break;
    }
  }
  if (why.empty()) {
    passed_++;
  } else {
    fail(e.text + ":" + why);
  }
}

// the write port in the cycle just reached
void Bench::check_write(uint64_t now) {
  auto it = pending_.find(now);
  if (it != pending_.end()) {
    if (!top_->o_valid) {
      fail(it->second.text + ": no write at issue + " + std::to_string(now - it->second.issue));
    } else {
      compare(it->second);
    }
    pending_.erase(it);
    return;
  }
  if (top_->o_valid) {
    fail("write in an unreserved cycle");
    return;
  }
  bool zero = top_->o_tag == 0 && top_->o_elem_en == 0 && top_->o_vxsat == 0 && top_->o_last == 0 &&
              top_->o_sew == 0 && top_->o_dst_eg == 0;
  for (int w = 0; w < 8; w++) zero = zero && top_->o_data[w] == 0;
  if (!zero) fail("idle write port not zero");
}

// one clock: offer an op (or nothing), check ready and latency, maybe issue, check the write
bool Bench::cycle(Stimulus* offer, bool want_issue) {
  uint64_t now = cycle_;
  bool issued = false;
  if (rd_next_set_) {
    set_rd(rd_next_);
  } else {
    Eg junk[3];
    for (auto& eg : junk)
      for (int i = 0; i < kEgBytes; i++) eg.b[i] = (uint8_t)rng_();
    set_rd(junk);
  }
  rd_next_set_ = false;

  if (offer) {
    drive_op(*offer, false);
    top_->eval();
    int f = offer->func;
    int lat = latency(f, offer->sew);
    bool ready_model = !is_div(f) || now >= div_free_;
    bool ok = true;
    if ((int)top_->o_lat != lat) {
      fail(offer->e.text + ": o_lat " + std::to_string(top_->o_lat) + " want " + std::to_string(lat));
      ok = false;
    }
    if ((bool)top_->o_ready != ready_model) {
      fail(offer->e.text + ": o_ready " + std::to_string(top_->o_ready) + " want " +
           std::to_string(ready_model));
      ok = false;
    }
    if (ok) passed_++;
    bool slot_free = pending_.find(now + (uint64_t)lat) == pending_.end();
    if (want_issue && ready_model && slot_free) {
      drive_op(*offer, true);
      issued = true;
      offer->e.issue = now;
      if (offer->e.wr) pending_[now + (uint64_t)lat] = offer->e;
      if (is_div(f)) div_free_ = now + (uint64_t)(8 << offer->sew) + kDivBusyExtra;
      for (int p = 0; p < 3; p++) rd_next_[p] = offer->rd[p];
      rd_next_set_ = true;
      covered_[f][offer->sew][offer->vx ? 1 : 0]++;
      if (f == SMUL) rounding_[offer->sew][offer->vxrm]++;
      if (offer->e.vxsat) saturated_[offer->sew]++;
      if (offer->e.div_zero) div_zero_[offer->sew]++;
      if (offer->e.div_overflow) div_overflow_[offer->sew]++;
      if (is_div(f)) div_ops_[offer->sew]++;
    }
  } else {
    drive_idle();
  }
  step();
  check_write(cycle_);
  return issued;
}

void Bench::reset(int cycles) {
  top_->i_rst_n = 0;
  for (int i = 0; i < cycles; i++) {
    drive_idle();
    step();
  }
  top_->i_rst_n = 1;
  pending_.clear();
  div_free_ = 0;
  rd_next_set_ = false;
}

int Bench::run(int cycles) {
  reset(3);
  if (top_->o_code_smul != SMUL || top_->o_code_rem != REM) {
    fail("opcode numbering differs from the package");
    return 1;
  }
  int rate = 8;
  for (int c = 0; c < cycles; c++) {
    if (c % 5000 == 4990) reset(1 + (int)rnd(3));
    if (c % 1000 == 0) rate = 2 + (int)rnd(9);
    if (rnd(10) < 9) {
      Stimulus s;
      make_op(s, rnd(3) == 0 ? (int)(DIVU + rnd(4)) : -1, -1);
      cycle(&s, (int)rnd(10) < rate);
    } else {
      cycle(nullptr, false);
    }
    if (failed_ > 50) break;
  }
  for (int i = 0; i < 80; i++) cycle(nullptr, false);
  if (!pending_.empty()) fail("writes never seen: " + std::to_string(pending_.size()));
  return coverage_holes();
}

// every edge dividend against every edge divisor at every SEW, divides back to back with
// multiplies filling the gaps
int Bench::run_divider(int rounds) {
  reset(2);
  for (int sew = 0; sew < 4; sew++) {
    int n = 8 << sew;
    uint64_t m = mask_of(n);
    uint64_t edges[] = {0, 1, m, 1ull << (n - 1), m >> 1, (1ull << (n - 1)) + 1, 2, m - 1,
                        0x5555555555555555ull & m, 0xaaaaaaaaaaaaaaaaull & m};
    const int kEdges = sizeof(edges) / sizeof(edges[0]);
    int per_eg = 256 / n;
    int pairs = kEdges * kEdges;
    for (int r = 0; r < rounds; r++) {
      for (int f = DIVU; f <= REM; f++) {
        for (int first = 0; first < pairs; first += per_eg) {
          Stimulus s;
          make_op(s, f, sew, 0);
          s.e.wr = true;
          s.elem_en = (uint32_t)mask_of(per_eg);
          s.e.elem_en = s.elem_en;
          Eg vs2, vs1;
          for (int j = 0; j < per_eg; j++) {
            int k = (first + j) % pairs;
            uint64_t a = edges[k / kEdges];
            uint64_t b = edges[k % kEdges];
            if (r > 0 && rnd(2)) a = rng_() & m;
            if (r > 0 && rnd(3) == 0) b = rng_() & m;
            vs2.set(n, j, a);
            vs1.set(n, j, b);
          }
          s.rd[s.ports[0]] = vs2;
          s.rd[s.ports[1]] = vs1;
          memset(s.e.data.b, 0, sizeof(s.e.data.b));
          memset(s.e.care.b, 0xff, sizeof(s.e.care.b));
          s.e.div_zero = s.e.div_overflow = false;
          for (int j = 0; j < per_eg; j++) {
            uint64_t a = vs2.get(n, j), b = vs1.get(n, j);
            s.e.data.set(n, j, reference(f, n, a, b, 0, 0).value);
            if (b == 0) s.e.div_zero = true;
            if ((f == DIV || f == REM) && a == (1ull << (n - 1)) && b == m) s.e.div_overflow = true;
          }
          // offer until accepted; multiplies go in while the divider is busy
          int guard = 0;
          while (!cycle(&s, true)) {
            Stimulus mul;
            make_op(mul, (int)rnd(SMUL + 1), -1);
            if (rnd(2)) cycle(&mul, true);
            if (++guard > 200) {
              fail("divide never accepted");
              return 1;
            }
          }
          if (failed_ > 50) return 1;
        }
      }
    }
  }
  for (int i = 0; i < 80; i++) cycle(nullptr, false);
  if (!pending_.empty()) fail("writes never seen: " + std::to_string(pending_.size()));
  return 0;
}

void Bench::print_divider() const {
  for (int sew = 0; sew < 4; sew++)
    printf("seed %llu: sew %2d: %llu divides, each checked for its write exactly %d cycles after "
           "issue, %llu with a zero divisor, %llu with overflow\n",
           (unsigned long long)seed_, 8 << sew, (unsigned long long)div_ops_[sew],
           latency(DIVU, sew), (unsigned long long)div_zero_[sew],
           (unsigned long long)div_overflow_[sew]);
}

int Bench::coverage_holes() {
  int holes = 0;
  char t[120];
  for (int f = 0; f < NUM_FUNCS; f++)
    for (int sew = 0; sew < 4; sew++)
      for (int vx = 0; vx < 2; vx++) {
        bool legal = !(is_wide(f) && sew == 3) && !(vx_only(f) && !vx);
        if (legal && covered_[f][sew][vx] == 0) {
          snprintf(t, sizeof(t), "%s.%s sew=%d never issued", kNames[f], vx ? "vx" : "vv", 8 << sew);
          fail(t);
          holes++;
        }
      }
  for (int sew = 0; sew < 4; sew++) {
    for (int x = 0; x < 4; x++)
      if (rounding_[sew][x] == 0) {
        snprintf(t, sizeof(t), "vsmul sew=%d vxrm=%d never issued", 8 << sew, x);
        fail(t);
        holes++;
      }
    if (saturated_[sew] == 0 || div_zero_[sew] == 0 || div_overflow_[sew] == 0) {
      snprintf(t, sizeof(t), "sew=%d: saturation %llu, divide by zero %llu, overflow %llu", 8 << sew,
               (unsigned long long)saturated_[sew], (unsigned long long)div_zero_[sew],
               (unsigned long long)div_overflow_[sew]);
      fail(t);
      holes++;
    }
  }
  return holes;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int cycles = 100000;
  for (int i = 1; i < argc; i++)
    if (argv[i][0] != '+') cycles = atoi(argv[i]);
  const uint64_t seeds[] = {1, 4242, 90210};
  uint64_t passed = 0, failed = 0;
  for (uint64_t seed : seeds) {
    Bench bench(seed);
    bench.run(cycles);
    bench.run_divider(seed == seeds[0] ? 3 : 1);
    bench.print_divider();
    passed += bench.passed();
    failed += bench.failed();
  }
  printf("test-mul: %llu passed, %llu failed\n", (unsigned long long)passed,
         (unsigned long long)failed);
  return failed ? 1 : 0;
}
