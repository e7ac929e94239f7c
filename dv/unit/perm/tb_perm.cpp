#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_perm_top.h"
#include "aly_softfp.h"
#include "verilated.h"

namespace {

constexpr int kVlen = 512;
constexpr int kRegBytes = kVlen / 8;
constexpr int kEgBytes = 32;
constexpr int kNumRegs = 32;
constexpr int kNumEgs = 64;
constexpr int kTags = 16;

enum Func {
  SLIDEUP, SLIDEDOWN, SLIDE1UP, SLIDE1DOWN, FSLIDE1UP, FSLIDE1DOWN,
  RGATHER_VV, RGATHER_VX, RGATHEREI16, COMPRESS,
  REDSUM, REDAND, REDOR, REDXOR, REDMINU, REDMIN, REDMAXU, REDMAX,
  WREDSUMU, WREDSUM,
  FREDUSUM, FREDOSUM, FREDMIN, FREDMAX, FWREDUSUM, FWREDOSUM,
  CPOP, FIRST, MSBF, MSIF, MSOF, IOTA, ID, MV_X_S, MV_S_X, FMV_F_S, FMV_S_F,
  FUNC_COUNT
};

const char* kFuncName[FUNC_COUNT] = {
  "vslideup", "vslidedown", "vslide1up", "vslide1down", "vfslide1up", "vfslide1down",
  "vrgather.vv", "vrgather.vx", "vrgatherei16", "vcompress",
  "vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin", "vredmaxu", "vredmax",
  "vwredsumu", "vwredsum",
  "vfredusum", "vfredosum", "vfredmin", "vfredmax", "vfwredusum", "vfwredosum",
  "vcpop", "vfirst", "vmsbf", "vmsif", "vmsof", "viota", "vid", "vmv.x.s", "vmv.s.x",
  "vfmv.f.s", "vfmv.s.f"};

enum Mode { WM_FULL = 0, WM_NARROW = 1, WM_MASK = 2, WM_BITS = 3 };

using Eg = std::vector<uint8_t>;

struct Insn {
  int func = 0;
  int sew = 0;       // log2 of bytes
  int lmul = 0;      // signed log2
  int vl = 1;
  int vstart = 0;
  bool vm = true;
  int frm = 0;
  uint64_t scalar = 0;
  int vd = 0, vs1 = 0, vs2 = 0;
};

struct Op {
  int idx = 0;
  bool first = false, last = false;
  bool valid[3] = {false, false, false};
  int port[3] = {0, 0, 0};
  Eg data[3];
  uint32_t elem_en = 0;
  bool wr = false;
  int dst_eg = 0;
  int dst_mode = WM_FULL;
  int dst_midx = 0;
  bool dst_eg_done = true;
};

struct Active {
  Insn insn;
  int tag = 0;
  std::vector<uint8_t> image;   // destination registers as written by the unit
  std::vector<uint8_t> expect;  // destination registers per the reference
  int dst_eg_base = 0;
  int dst_egs = 0;
  bool scalar_expected = false;
  uint64_t scalar = 0;
  uint8_t fflags_expected = 0;
  uint8_t fflags = 0;
  int last_eg = -1;
  uint64_t first_issue = 0;
  uint64_t last_issue = 0;
  int nops = 0;
  std::string name;
};

std::mt19937_64 rng;
uint8_t vrf[kNumRegs][kRegBytes];
uint64_t cycle_count = 0;
// request to response of the FPU's reduction adder
constexpr int kAdderLatency = 5;
int passed = 0, failed = 0;
int func_passed[FUNC_COUNT] = {};
int flushes = 0;
int max_latency = 0;

uint64_t rnd(uint64_t n) { return n ? rng() % n : 0; }

int elems_per_eg(int sew) { return kEgBytes >> sew; }
int vlmax(const Insn& in) {
  int v = (kVlen >> (3 + in.sew));
  return in.lmul >= 0 ? v << in.lmul : v >> -in.lmul;
}
int group_egs(int lmul) { return lmul >= 0 ? 2 << lmul : 1; }
int group_regs(int lmul) { return lmul > 0 ? 1 << lmul : 1; }

uint64_t width_mask(int bytes) { return bytes >= 8 ? ~0ULL : ((1ULL << (8 * bytes)) - 1); }

uint64_t get_elem(const uint8_t* base, int bytes, int i) {
  uint64_t v = 0;
  for (int b = 0; b < bytes; b++) v |= uint64_t(base[i * bytes + b]) << (8 * b);
  return v;
}
void set_elem(uint8_t* base, int bytes, int i, uint64_t v) {
  for (int b = 0; b < bytes; b++) base[i * bytes + b] = uint8_t(v >> (8 * b));
}
int64_t sext(uint64_t v, int bytes) {
  if (bytes >= 8) return int64_t(v);
  int sh = 64 - 8 * bytes;
  return int64_t(v << sh) >> sh;
}
bool mask_bit(int reg, int i) { return (vrf[reg][i / 8] >> (i % 8)) & 1; }
const uint8_t* reg_ptr(int reg) { return &vrf[0][0] + reg * kRegBytes; }

Eg read_eg(int eg, int spread = 0, int part = 0) {
  eg &= kNumEgs - 1;
  const uint8_t* src = &vrf[0][0] + eg * kEgBytes;
  Eg out(kEgBytes, 0);
  if (spread == 0) {
    std::memcpy(out.data(), src, kEgBytes);
    return out;
  }
  int k = 1 << spread;
  for (int l = 0; l < 4; l++) {
    int start = part * 32 / k + l * 8 / k;
    for (int b = 0; b < 8 / k; b++) out[l * 8 + b] = src[start + b];
  }
  return out;
}

Eg random_eg() {
  Eg e(kEgBytes);
  for (auto& b : e) b = uint8_t(rng());
  return e;
}

// element enables of an op as the window computes them
uint32_t elem_en(const Insn& in, int j, int sew) {
  int n = elems_per_eg(sew);
  uint32_t en = 0;
  for (int k = 0; k < n; k++) {
    int e = j * n + k;
    bool body = e >= in.vstart && e < in.vl;
    bool mask = in.vm || mask_bit(0, e);
    if (body && mask) en |= 1u << k;
  }
  return en;
}

bool is_xbar(int f) { return f <= RGATHEREI16; }
bool is_red(int f) { return f >= REDSUM && f <= WREDSUM; }
bool is_fred(int f) { return f >= FREDUSUM && f <= FWREDOSUM; }
bool is_wide(int f) { return f == WREDSUMU || f == WREDSUM || f == FWREDUSUM || f == FWREDOSUM; }

// EG op sequence of one instruction
std::vector<Op> make_ops(const Insn& in) {
  std::vector<Op> ops;
  int E = elems_per_eg(in.sew);
  int nd = (in.vl + E - 1) / E;
  int nb = (in.vl + 255) / 256;
  auto add = [&](Op op) {
    op.idx = int(ops.size());
    ops.push_back(op);
  };
  int f = in.func;
  bool up = f == SLIDEUP || f == SLIDE1UP || f == FSLIDE1UP;
  if (up && rnd(2)) {
    // the slides up also run in one pass, op j reading vs2 EG j and writing vd EG j
    for (int j = 0; j < nd; j++) {
      Op op;
      op.valid[0] = true;
      op.data[0] = read_eg(in.vs2 * 2 + j);
      op.wr = true;
      op.dst_eg = in.vd * 2 + j;
      op.elem_en = elem_en(in, j, in.sew);
      add(op);
    }
  } else if (is_xbar(f)) {
    int n2 = group_egs(in.lmul);
    for (int c = 0; c < n2; c++) {
      Op op;
      op.valid[0] = true;
      op.data[0] = read_eg(in.vs2 * 2 + c);
      op.wr = false;
      add(op);
    }
    for (int j = 0; j < nd; j++) {
      Op op;
      op.wr = true;
      op.dst_eg = in.vd * 2 + j;
      op.elem_en = elem_en(in, j, in.sew);
      if (f == RGATHER_VV) {
        op.valid[1] = true;
        op.data[1] = read_eg(in.vs1 * 2 + j);
      } else if (f == RGATHEREI16) {
        op.valid[1] = true;
        switch (in.sew) {
          case 0:
            op.data[1] = read_eg(in.vs1 * 2 + 2 * j);
            op.valid[2] = true;
            op.data[2] = read_eg(in.vs1 * 2 + 2 * j + 1);
            break;
          case 1: op.data[1] = read_eg(in.vs1 * 2 + j); break;
          case 2: op.data[1] = read_eg(in.vs1 * 2 + (j >> 1), 1, j & 1); break;
          default: op.data[1] = read_eg(in.vs1 * 2 + (j >> 2), 2, j & 3); break;
        }
      }
      add(op);
    }
  } else if (f == COMPRESS) {
    for (int i = 0; i < nd; i++) {
      Op op;
      op.valid[0] = true;
      op.data[0] = read_eg(in.vs2 * 2 + i);
      op.valid[1] = true;
      op.data[1] = read_eg(in.vs1 * 2 + i);
      op.wr = true;
      op.dst_eg = in.vd * 2 + i;
      op.elem_en = elem_en(in, i, in.sew);
      add(op);
    }
  } else if (is_red(f) || is_fred(f)) {
    for (int i = 0; i < nd; i++) {
      Op op;
      op.valid[0] = true;
      op.data[0] = read_eg(in.vs2 * 2 + i);
      op.valid[1] = true;
      op.data[1] = read_eg(in.vs1 * 2 + i);
      op.wr = true;
      op.dst_eg = in.vd * 2 + i;
      op.elem_en = elem_en(in, i, in.sew);
      add(op);
    }
  } else if (f == CPOP || f == FIRST || f == MSBF || f == MSIF || f == MSOF) {
    bool msk = f == MSBF || f == MSIF || f == MSOF;
    for (int i = 0; i < nb; i++) {
      Op op;
      op.valid[0] = true;
      op.data[0] = read_eg(in.vs2 * 2 + i);
      if (!in.vm) {
        op.valid[1] = true;
        op.data[1] = read_eg(i);
        if (msk) {
          op.valid[2] = true;
          op.data[2] = read_eg(in.vd * 2 + i);
        }
      }
      if (msk) {
        op.wr = true;
        op.dst_eg = in.vd * 2;
        op.dst_mode = WM_MASK;
        op.dst_midx = i;
        op.dst_eg_done = i == nb - 1;
      }
      op.elem_en = elem_en(in, i, in.sew);
      add(op);
    }
  } else if (f == IOTA || f == ID) {
    for (int j = 0; j < nd; j++) {
      Op op;
      if (f == IOTA) {
        op.valid[0] = true;
        op.data[0] = read_eg(in.vs2 * 2 + j);
      }
      op.wr = true;
      op.dst_eg = in.vd * 2 + j;
      op.elem_en = elem_en(in, j, in.sew);
      add(op);
    }
  } else if (f == MV_X_S || f == FMV_F_S) {
    Op op;
    op.valid[0] = true;
    op.data[0] = read_eg(in.vs2 * 2);
    op.elem_en = elem_en(in, 0, in.sew);
    add(op);
  } else {
    Op op;
    op.wr = true;
    op.dst_eg = in.vd * 2;
    op.elem_en = elem_en(in, 0, in.sew);
    add(op);
  }
  // random port placement; idle ports carry junk
  for (auto& op : ops) {
    int perm[3] = {0, 1, 2};
    std::shuffle(perm, perm + 3, rng);
    for (int s = 0; s < 3; s++) {
      op.port[s] = perm[s];
      if (!op.valid[s]) op.data[s] = random_eg();
    }
  }
  ops.front().first = true;
  ops.back().last = true;
  return ops;
}

// reference results
void reference(Active& a) {
  const Insn& in = a.insn;
  int f = in.func;
  int sb = 1 << in.sew;
  int vmax = vlmax(in);
  auto active = [&](int i) { return in.vm || mask_bit(0, i); };
  uint8_t* vd = a.expect.data();
  const uint8_t* vs2 = reg_ptr(in.vs2);
  const uint8_t* vs1 = reg_ptr(in.vs1);
  uint64_t x = in.scalar & width_mask(sb);
  switch (f) {
    case SLIDEUP:
      for (int i = in.vstart; i < in.vl; i++) {
        if (uint64_t(i) < in.scalar || !active(i)) continue;
        set_elem(vd, sb, i, get_elem(vs2, sb, int(i - in.scalar)));
      }
      break;
    case SLIDEDOWN:
      for (int i = in.vstart; i < in.vl; i++) {
        if (!active(i)) continue;
        bool inside = in.scalar < uint64_t(vmax) && uint64_t(i) + in.scalar < uint64_t(vmax);
        set_elem(vd, sb, i, inside ? get_elem(vs2, sb, int(i + in.scalar)) : 0);
      }
      break;
    case SLIDE1UP:
    case FSLIDE1UP:
      for (int i = in.vstart; i < in.vl; i++) {
        if (!active(i)) continue;
        set_elem(vd, sb, i, i == 0 ? x : get_elem(vs2, sb, i - 1));
      }
      break;
    case SLIDE1DOWN:
    case FSLIDE1DOWN:
      for (int i = in.vstart; i < in.vl; i++) {
        if (!active(i)) continue;
        set_elem(vd, sb, i, i == in.vl - 1 ? x : get_elem(vs2, sb, i + 1));
      }
      break;
    case RGATHER_VV:
    case RGATHER_VX:
    case RGATHEREI16:
      for (int i = in.vstart; i < in.vl; i++) {
        if (!active(i)) continue;
        uint64_t index = f == RGATHER_VX ? in.scalar
                         : f == RGATHER_VV ? get_elem(vs1, sb, i)
                                           : get_elem(vs1, 2, i);
        set_elem(vd, sb, i, index >= uint64_t(vmax) ? 0 : get_elem(vs2, sb, int(index)));
      }
      break;
    case COMPRESS: {
      int k = 0;
      for (int i = 0; i < in.vl; i++) {
        if (mask_bit(in.vs1, i)) set_elem(vd, sb, k++, get_elem(vs2, sb, i));
      }
      break;
    }
    case REDSUM: case REDAND: case REDOR: case REDXOR:
    case REDMINU: case REDMIN: case REDMAXU: case REDMAX:
    case WREDSUMU: case WREDSUM: {
      int rb = is_wide(f) ? 2 * sb : sb;
      uint64_t m = width_mask(rb);
      uint64_t acc = get_elem(vs1, rb, 0);
      for (int i = 0; i < in.vl; i++) {
        if (!active(i)) continue;
        uint64_t e = get_elem(vs2, sb, i);
        switch (f) {
          case REDSUM: acc = (acc + e) & m; break;
          case REDAND: acc &= e; break;
          case REDOR: acc |= e; break;
          case REDXOR: acc ^= e; break;
          case REDMINU: acc = e < acc ? e : acc; break;
          case REDMAXU: acc = e > acc ? e : acc; break;
          case REDMIN: acc = sext(e, sb) < sext(acc, sb) ? e : acc; break;
          case REDMAX: acc = sext(e, sb) > sext(acc, sb) ? e : acc; break;
          case WREDSUMU: acc = (acc + e) & m; break;
          case WREDSUM: acc = (acc + uint64_t(sext(e, sb))) & m; break;
        }
      }
      set_elem(vd, rb, 0, acc);
      break;
    }
    case CPOP:
    case FIRST: {
      uint64_t count = 0;
      int64_t where = -1;
      for (int i = 0; i < in.vl; i++) {
        if (active(i) && mask_bit(in.vs2, i)) {
          count++;
          if (where < 0) where = i;
        }
      }
      a.scalar_expected = true;
      a.scalar = f == CPOP ? count : uint64_t(where);
      break;
    }
    case MSBF:
    case MSIF:
    case MSOF: {
      bool found = false;
      for (int i = 0; i < in.vl; i++) {
        if (!active(i)) continue;
        bool bit = mask_bit(in.vs2, i);
        bool out = f == MSBF ? (!found && !bit) : f == MSIF ? !found : (!found && bit);
        if (bit) found = true;
        vd[i / 8] = uint8_t((vd[i / 8] & ~(1 << (i % 8))) | (int(out) << (i % 8)));
      }
      break;
    }
    case IOTA: {
      uint64_t sum = 0;
      for (int i = 0; i < in.vl; i++) {
        if (!active(i)) continue;
        set_elem(vd, sb, i, sum);
        sum += mask_bit(in.vs2, i);
      }
      break;
    }
    case ID:
      for (int i = in.vstart; i < in.vl; i++) {
        if (active(i)) set_elem(vd, sb, i, uint64_t(i));
      }
      break;
    case MV_X_S:
      a.scalar_expected = true;
      a.scalar = uint64_t(sext(get_elem(vs2, sb, 0), sb));
      break;
    case FMV_F_S:
      a.scalar_expected = true;
      a.scalar = sb == 4 ? (0xFFFFFFFF00000000ULL | get_elem(vs2, 4, 0)) : get_elem(vs2, 8, 0);
      break;
    case MV_S_X:
    case FMV_S_F:
      if (in.vstart < in.vl) set_elem(vd, sb, 0, x);
      break;
    default: {
      using namespace aly::fp;
      bool wide = is_wide(f);
      bool unordered = f == FREDUSUM || f == FWREDUSUM;
      int rb = wide ? 8 : sb;
      Format acc_format = rb == 8 ? kF64 : kF32;
      uint64_t acc = get_elem(vs1, rb, 0);
      uint8_t flags = 0;
      bool any = false;
      for (int i = 0; i < in.vl; i++) {
        if (!active(i)) continue;
        any = true;
        uint64_t e = get_elem(vs2, sb, i);
        if (wide) e = convert(kF64, kF32, e, in.frm, flags);
        if (f == FREDMIN) acc = min(acc_format, acc, e, flags);
        else if (f == FREDMAX) acc = max(acc_format, acc, e, flags);
        else acc = add(acc_format, acc, e, in.frm, flags);
      }
      if (!any && unordered && is_nan(acc_format, acc)) {
        if (is_signaling(acc_format, acc)) flags |= kNv;
        acc = canonical_nan(acc_format);
      }
      set_elem(vd, rb, 0, acc);
      a.fflags_expected = flags;
      break;
    }
  }
}

// random legal instruction
Insn random_insn(int func) {
  Insn in;
  in.func = func;
  for (;;) {
    in.sew = int(rnd(4));
    in.lmul = int(rnd(7)) - 3;
    if (is_fred(func) || func == FSLIDE1UP || func == FSLIDE1DOWN || func == FMV_F_S ||
        func == FMV_S_F) {
      in.sew = 2 + int(rnd(2));
    }
    if (is_wide(func) && in.sew == 3) continue;
    if (in.lmul < 0 && (8 << in.sew) > (64 >> -in.lmul)) continue;
    if (func == RGATHEREI16) {
      int emul = in.lmul + 1 - in.sew;
      if (emul < -3 || emul > 3) continue;
    }
    break;
  }
  int vmax = vlmax(in);
  if (func == MV_X_S || func == FMV_F_S || func == MV_S_X || func == FMV_S_F) {
    in.lmul = int(rnd(4));
    vmax = vlmax(in);
  }
  switch (rnd(4)) {
    case 0: in.vl = 1; break;
    case 1: in.vl = vmax; break;
    default: in.vl = 1 + int(rnd(vmax)); break;
  }
  bool mask_src = func == CPOP || func == FIRST || func == MSBF || func == MSIF || func == MSOF;
  bool has_vm = !(func == COMPRESS || func == MV_X_S || func == FMV_F_S || func == MV_S_X ||
                  func == FMV_S_F);
  in.vm = !has_vm || rnd(2);
  in.frm = int(rnd(5));
  bool vstart_ok = is_xbar(func) || func == ID || func == MV_S_X || func == FMV_S_F;
  if (vstart_ok && rnd(4) == 0) in.vstart = int(rnd(in.vl));

  // the scalar reads of element 0 ignore vl and vstart
  if ((func == MV_X_S || func == FMV_F_S) && rnd(4) == 0) {
    in.vl = 0;
    in.vstart = int(rnd(vmax));
  }

  // scalar: slide amounts, gather indices, moved values
  switch (func) {
    case SLIDEUP:
    case SLIDEDOWN:
      switch (rnd(6)) {
        case 0: in.scalar = 0; break;
        case 1: in.scalar = 1; break;
        case 2: in.scalar = uint64_t(in.vl); break;
        case 3: in.scalar = rng() | (1ULL << 63); break;
        case 4: in.scalar = uint64_t(vmax) + rnd(600); break;
        default: in.scalar = rnd(uint64_t(vmax)); break;
      }
      break;
    case RGATHER_VX:
      switch (rnd(4)) {
        case 0: in.scalar = uint64_t(vmax) + rnd(4); break;
        case 1: in.scalar = rng(); break;
        case 2: in.scalar = rnd(32); break;
        default: in.scalar = rnd(uint64_t(vmax)); break;
      }
      break;
    default: in.scalar = rng(); break;
  }

  // register groups, aligned
  int regs = group_regs(in.lmul);
  in.vd = int(rnd(kNumRegs / regs)) * regs;
  in.vs2 = int(rnd(kNumRegs / regs)) * regs;
  in.vs1 = int(rnd(kNumRegs / regs)) * regs;
  if (func == RGATHEREI16) {
    int iregs = group_regs(in.lmul + 1 - in.sew);
    in.vs1 = int(rnd(kNumRegs / iregs)) * iregs;
  }
  if (mask_src || func == IOTA) in.vs2 = int(rnd(kNumRegs));
  if (func == MSBF || func == MSIF || func == MSOF) in.vd = 1 + int(rnd(kNumRegs - 1));
  if (func == COMPRESS) in.vs1 = int(rnd(kNumRegs));
  if (is_red(func) || is_fred(func) || func == MV_S_X || func == FMV_S_F) {
    in.vd = int(rnd(kNumRegs));
    in.vs1 = int(rnd(kNumRegs));
  }
  if (!in.vm && in.vd == 0) in.vd = regs;
  if (in.vd + regs > kNumRegs) in.vd = 0;
  return in;
}

uint64_t fp_special(bool fp64) {
  static const uint64_t d[] = {0x0000000000000000ULL, 0x8000000000000000ULL, 0x7FF0000000000000ULL,
                               0xFFF0000000000000ULL, 0x7FF8000000000000ULL, 0x7FF4000000000001ULL,
                               0xFFF8000000000123ULL, 0x0000000000000001ULL, 0x800FFFFFFFFFFFFFULL,
                               0x3FF0000000000000ULL, 0xBFF0000000000000ULL, 0x7FEFFFFFFFFFFFFFULL,
                               0x0010000000000000ULL};
  static const uint64_t s[] = {0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000,
                               0x7FA00001, 0xFFC00123, 0x00000001, 0x807FFFFF, 0x3F800000,
                               0xBF800000, 0x7F7FFFFF, 0x00800000};
  int n = int(sizeof d / sizeof d[0]);
  if (rnd(3) == 0) {
    // a normal value with a random exponent near one
    uint64_t v = rng();
    if (fp64) return (v & 0x800FFFFFFFFFFFFFULL) | (uint64_t(0x3F0 + rnd(32)) << 52);
    return (v & 0x807FFFFFULL) | (uint64_t(0x70 + rnd(32)) << 23);
  }
  return fp64 ? d[rnd(n)] : s[rnd(n)];
}

void randomize_vrf() {
  for (int r = 0; r < kNumRegs; r++) {
    int style = int(rnd(6));
    if (style == 5) {
      bool fp64 = rnd(2);
      for (int w = 0; w < kRegBytes / 8; w++) {
        uint64_t v = fp64 ? fp_special(true) : (fp_special(false) | fp_special(false) << 32);
        set_elem(vrf[r], 8, w, v);
      }
      continue;
    }
    for (int b = 0; b < kRegBytes; b++) {
      uint8_t v = uint8_t(rng());
      if (style == 1) v &= uint8_t(rng());        // sparse bits
      if (style == 2) v = uint8_t(rnd(4) == 0 ? rng() : 0);  // mostly zero
      if (style == 3) v = uint8_t(rnd(16));       // small indices
      vrf[r][b] = v;
    }
  }
}

void set_wide(VlWide<8>& w, const Eg& e) {
  for (int i = 0; i < 8; i++) {
    w[i] = uint32_t(e[4 * i]) | uint32_t(e[4 * i + 1]) << 8 | uint32_t(e[4 * i + 2]) << 16 |
           uint32_t(e[4 * i + 3]) << 24;
  }
}
Eg get_wide(const VlWide<8>& w) {
  Eg e(kEgBytes);
  for (int i = 0; i < 32; i++) e[i] = uint8_t(w[i / 4] >> (8 * (i % 4)));
  return e;
}

struct Bench {
  Vtb_perm_top* dut;
  std::deque<std::pair<int, std::vector<Op>>> queue;  // tag, remaining ops
  std::map<int, Active> open;
  bool pending_read = false;
  Op read_op;
  int grant_mode = 0;
  int issue_rate = 100;
  bool tag_busy[kTags] = {};
  int next_tag = 0;
  // issue to completion of the last FP sum, for the cycle figures
  int last_fsum_cycles = 0;

  void fail(Active& a, const char* what) {
    std::printf("FAIL %s tag %d: %s (sew %d lmul %d vl %d vstart %d vm %d scalar %llx vd %d "
                "vs1 %d vs2 %d)\n",
                a.name.c_str(), a.tag, what, 8 << a.insn.sew, a.insn.lmul, a.insn.vl,
                a.insn.vstart, int(a.insn.vm), (unsigned long long)a.insn.scalar, a.insn.vd,
                a.insn.vs1, a.insn.vs2);
  }

  void tick() {
    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
    cycle_count++;
  }

  void reset() {
    dut->i_rst_n = 0;
    dut->i_valid = 0;
    dut->i_flush = 0;
    dut->i_wr_gnt = 0;
    for (int i = 0; i < 4; i++) tick();
    dut->i_rst_n = 1;
    tick();
  }

  bool free_tag(int* tag) {
    for (int n = 0; n < kTags; n++) {
      int t = (next_tag + n) % kTags;
      if (!tag_busy[t]) {
        *tag = t;
        next_tag = (t + 1) % kTags;
        return true;
      }
    }
    return false;
  }

  void submit(const Insn& in) {
    int tag;
    while (!free_tag(&tag)) step();
    Active a;
    a.insn = in;
    a.tag = tag;
    a.name = kFuncName[in.func];
    int regs = group_regs(in.lmul);
    if (is_red(in.func) || is_fred(in.func) || in.func == MV_S_X || in.func == FMV_S_F ||
        in.func == MSBF || in.func == MSIF || in.func == MSOF)
      regs = 1;
    a.dst_eg_base = in.vd * 2;
    a.dst_egs = regs * 2;
    a.image.assign(reg_ptr(in.vd), reg_ptr(in.vd) + regs * kRegBytes);
    a.expect = a.image;
    reference(a);
    auto ops = make_ops(in);
    a.nops = int(ops.size());
    tag_busy[tag] = true;
    open[tag] = a;
    queue.emplace_back(tag, ops);
  }

  void apply_write() {
    int tag = dut->o_wr_tag;
    auto it = open.find(tag);
    if (it == open.end()) {
      std::printf("FAIL write for tag %d with no open instruction\n", tag);
      failed++;
      return;
    }
    Active& a = it->second;
    int eg = dut->o_wr_eg;
    int rel = eg - a.dst_eg_base;
    if (rel < 0 || rel >= a.dst_egs) {
      fail(a, "write outside the destination group");
      failed++;
      return;
    }
    if (rel < a.last_eg) fail(a, "destination EGs written out of order");
    a.fflags |= uint8_t(dut->o_wr_fflags);
    a.last_eg = rel;
    Eg data = get_wide(dut->o_wr_data);
    uint32_t en = dut->o_wr_elem_en;
    uint8_t* dst = a.image.data() + rel * kEgBytes;
    if (dut->o_wr_mode == WM_FULL) {
      int sew = dut->o_wr_sew;
      for (int b = 0; b < kEgBytes; b++) {
        if ((en >> (b >> sew)) & 1) dst[b] = data[b];
      }
    } else if (dut->o_wr_mode == WM_BITS) {
      int first = en & 0x1FF, end = (en >> 9) & 0x1FF;
      for (int x = first; x < end && x < 256; x++) {
        int bit = (data[x / 8] >> (x % 8)) & 1;
        dst[x / 8] = uint8_t((dst[x / 8] & ~(1 << (x % 8))) | (bit << (x % 8)));
      }
    } else {
      fail(a, "unexpected write mode");
    }
  }

  void finish(int tag) {
    auto it = open.find(tag);
    if (it == open.end()) {
      std::printf("FAIL done for tag %d with no open instruction\n", tag);
      failed++;
      return;
    }
    Active& a = it->second;
    bool ok = true;
    for (auto& q : queue) {
      if (q.first == tag) {
        fail(a, "done before the last op was issued");
        ok = false;
      }
    }
    a.fflags |= uint8_t(dut->o_done_fflags);
    if (a.fflags != a.fflags_expected) {
      char msg[64];
      std::snprintf(msg, sizeof msg, "fflags %02x expected %02x", a.fflags, a.fflags_expected);
      fail(a, msg);
      ok = false;
    }
    if (dut->o_done_fault) {
      fail(a, "fault flag");
      ok = false;
    }
    if (a.scalar_expected) {
      if (!dut->o_done_scalar_valid || dut->o_done_scalar != a.scalar) {
        char msg[128];
        std::snprintf(msg, sizeof msg, "scalar %llx expected %llx",
                      (unsigned long long)dut->o_done_scalar, (unsigned long long)a.scalar);
        fail(a, msg);
        ok = false;
      }
    }
    if (a.image != a.expect) {
      for (size_t b = 0; b < a.image.size(); b++) {
        if (a.image[b] != a.expect[b]) {
          char msg[128];
          std::snprintf(msg, sizeof msg, "byte %zu of vd is %02x, expected %02x", b, a.image[b],
                        a.expect[b]);
          fail(a, msg);
          break;
        }
      }
      ok = false;
    }
    int latency = int(cycle_count - a.last_issue);
    bool fsum = is_fred(a.insn.func) && a.insn.func != FREDMIN &&
                a.insn.func != FREDMAX;
    if (grant_mode == 0 && !fsum && latency > max_latency) max_latency = latency;
    if (grant_mode == 0 && !fsum && latency > 24) {
      fail(a, "completion later than the bound after the last op");
      ok = false;
    }
    int total = int(cycle_count - a.first_issue);
    // an FP sum adds one active element every kAdderLatency cycles
    int active_count = 0;
    for (int i = 0; i < a.insn.vl; i++) active_count += a.insn.vm || mask_bit(0, i);
    if (fsum) last_fsum_cycles = total;
    int bound = fsum ? active_count * kAdderLatency + 8 * a.nops + 30 : 8 * a.nops + 30;
    if (grant_mode == 0 && total > bound) {
      fail(a, "completion later than the bound for its vl");
      ok = false;
    }
    if (ok) {
      passed++;
      func_passed[a.insn.func]++;
    } else {
      failed++;
    }
    tag_busy[tag] = false;
    open.erase(it);
  }

  void step() {
    // read data of the op issued in the previous cycle
    if (pending_read) {
      Eg ports[3] = {random_eg(), random_eg(), random_eg()};
      for (int s = 0; s < 3; s++) ports[read_op.port[s]] = read_op.data[s];
      set_wide(dut->i_rd_data0, ports[0]);
      set_wide(dut->i_rd_data1, ports[1]);
      set_wide(dut->i_rd_data2, ports[2]);
    } else {
      set_wide(dut->i_rd_data0, random_eg());
      set_wide(dut->i_rd_data1, random_eg());
      set_wide(dut->i_rd_data2, random_eg());
    }
    pending_read = false;
    dut->i_valid = 0;
    dut->i_wr_gnt = 0;
    dut->eval();

    // issue
    if (!queue.empty() && dut->o_ready && int(rnd(100)) < issue_rate) {
      auto& head = queue.front();
      const Insn& in = open[head.first].insn;
      Op op = head.second.front();
      head.second.erase(head.second.begin());
      dut->i_valid = 1;
      dut->i_tag = head.first;
      dut->i_idx = op.idx;
      dut->i_first = op.first;
      dut->i_last = op.last;
      dut->i_func = in.func;
      dut->i_sew = in.sew;
      dut->i_lmul = in.lmul & 7;
      dut->i_vm = in.vm;
      dut->i_frm = in.frm;
      dut->i_scalar = in.scalar;
      dut->i_opnd_valid = op.valid[0] | op.valid[1] << 1 | op.valid[2] << 2;
      dut->i_opnd_port = op.port[0] | op.port[1] << 2 | op.port[2] << 4;
      dut->i_elem_en = op.elem_en;
      dut->i_wr = op.wr;
      dut->i_dst_eg = op.dst_eg & (kNumEgs - 1);
      dut->i_dst_mode = op.dst_mode;
      dut->i_dst_midx = op.dst_midx;
      dut->i_dst_eg_done = op.dst_eg_done;
      dut->i_vl = in.vl;
      dut->i_vstart = in.vstart;
      Active& a = open[head.first];
      if (op.first) a.first_issue = cycle_count;
      if (op.last) a.last_issue = cycle_count;
      pending_read = true;
      read_op = op;
      if (head.second.empty()) queue.pop_front();
    }
    dut->eval();

    // write port grant
    if (dut->o_wr_valid) {
      bool g = true;
      if (grant_mode == 1) g = rnd(3) != 0;
      if (grant_mode == 2) g = rnd(8) == 0;
      dut->i_wr_gnt = g;
      dut->eval();
      if (g) apply_write();
    }
    if (dut->o_done_valid) finish(dut->o_done_tag);

    tick();
  }

  // flush or reset in mid-traffic: everything in flight is dropped and the unit goes quiet
  // the window drops write, done and ready in its own flush cycle, so they are checked from the
  // cycle after
  void flush_now(bool use_reset) {
    dut->i_valid = 0;
    dut->i_wr_gnt = 0;
    if (use_reset) dut->i_rst_n = 0;
    else dut->i_flush = 1;
    tick();
    if (use_reset) tick();
    dut->i_rst_n = 1;
    dut->i_flush = 0;
    dut->eval();
    if (dut->o_wr_valid || dut->o_done_valid) {
      std::printf("FAIL write or done after a flush\n");
      failed++;
    }
    open.clear();
    queue.clear();
    pending_read = false;
    for (auto& t : tag_busy) t = false;
    flushes++;
    // after a reset the next op comes in the first cycle, after a flush the unit stays quiet
    if (use_reset) return;
    for (int i = 0; i < 30; i++) {
      step();
      if (dut->o_fp_valid) {
        std::printf("FAIL FP request after a flush\n");
        failed++;
      }
    }
  }

  void drain() {
    uint64_t limit = cycle_count + 20000;
    while ((!queue.empty() || !open.empty()) && cycle_count < limit) step();
    if (!open.empty()) {
      for (auto& kv : open) fail(kv.second, "never completed");
      failed += int(open.size());
      open.clear();
      queue.clear();
      for (auto& t : tag_busy) t = false;
    }
  }
};

// one FP reduction over vs2 = v16 group and vs1 = v8, result in v4
void run_fred(Bench& bench, int f, int sew, int lmul, int vl, bool vm, int frm, uint64_t start,
              const std::vector<uint64_t>& elems) {
  bench.drain();
  Insn in;
  in.func = f;
  in.sew = sew;
  in.lmul = lmul;
  in.vl = vl;
  in.vd = 4;
  in.vs1 = 8;
  in.vs2 = 16;
  in.vm = vm;
  in.frm = frm;
  int eb = 1 << sew;
  set_elem(vrf[8], (sew == 3 || is_wide(f)) ? 8 : 4, 0, start);
  for (size_t i = 0; i < elems.size(); i++) set_elem(vrf[16], eb, int(i), elems[i]);
  bench.submit(in);
  bench.drain();
}

// sums the reference must give in element order, and the cycle figures of long sums
void directed_fsum(Bench& bench) {
  using namespace aly::fp;
  const uint64_t big = 0x4341C37937E08000ULL;  // 1e16
  const uint64_t one = 0x3FF0000000000000ULL;
  const uint64_t minus_zero = 0x8000000000000000ULL;
  const uint64_t inf = 0x7FF0000000000000ULL;
  std::vector<uint64_t> review = {big, one, one, one, big | minus_zero, one, one, one};
  uint8_t flags = 0;
  uint64_t sum = 0;
  for (uint64_t e : review) sum = add(kF64, sum, e, 0, flags);
  if (sum != 0x4008000000000000ULL || flags != kNx) {
    std::printf("FAIL reference sum of the review vector is %llx flags %x, expected 3.0 with NX\n",
                (unsigned long long)sum, flags);
    failed++;
  }
  randomize_vrf();
  for (int f : {FREDUSUM, FREDOSUM}) {
    run_fred(bench, f, 3, 0, 8, true, 0, 0, review);
    // -0.0 and +0.0 under RDN, an all -0.0 vector, opposite infinities
    run_fred(bench, f, 3, 0, 1, true, 2, minus_zero, {0});
    run_fred(bench, f, 3, 0, 1, true, 2, 0, {minus_zero});
    run_fred(bench, f, 3, 0, 8, true, 0, minus_zero, std::vector<uint64_t>(8, minus_zero));
    run_fred(bench, f, 2, 0, 16, true, 3, 0x80000000ULL, std::vector<uint64_t>(16, 0x80000000ULL));
    run_fred(bench, f, 3, 0, 3, true, 0, 0, {inf, one, inf | minus_zero});
    run_fred(bench, f, 3, 0, 2, true, 0, inf | minus_zero, {inf, one});
  }

  // issue to completion at full issue rate, every element active
  int saved_rate = bench.issue_rate, saved_mode = bench.grant_mode;
  bench.issue_rate = 100;
  bench.grant_mode = 0;
  for (int f : {FREDUSUM, FREDOSUM}) {
    for (int sew = 2; sew <= 3; sew++) {
      randomize_vrf();
      int n = sew == 3 ? 64 : 128;
      std::vector<uint64_t> elems(n);
      for (int i = 0; i < n; i++) elems[i] = sew == 3 ? (one + (uint64_t(i) << 44)) : (0x3F800000ULL + (uint64_t(i) << 15));
      run_fred(bench, f, sew, 3, n, true, 0, 0, elems);
      std::printf("perm: %s SEW %d LMUL 8 vl %d: %d cycles from the first op to completion\n",
                  kFuncName[f], 8 << sew, n, bench.last_fsum_cycles);
    }
  }
  bench.issue_rate = saved_rate;
  bench.grant_mode = saved_mode;
}

// the SoftFloat minimum and maximum vectors as one-element reductions, vs1[0] = a, vs2[0] = b
void fixture_minmax(Bench& bench) {
  using namespace aly::fp;
  const char* path = "dv/tests/fixtures/fpu/softfloat_vectors.txt";
  FILE* file = std::fopen(path, "r");
  if (!file) {
    std::printf("FAIL cannot open %s\n", path);
    failed++;
    return;
  }
  char line[256];
  int count = 0;
  while (std::fgets(line, sizeof line, file)) {
    char op[32];
    int width, rm;
    unsigned long long a, b, c, r;
    unsigned fl;
    if (std::sscanf(line, "%31s %d %d %llx %llx %llx %llx %x", op, &width, &rm, &a, &b, &c, &r,
                    &fl) != 8)
      continue;
    std::string name = op;
    if (name != "fred_min" && name != "fred_max") continue;
    int f = name == "fred_min" ? FREDMIN : FREDMAX;
    Format format = width == 64 ? kF64 : kF32;
    uint8_t flags = 0;
    uint64_t ref = f == FREDMIN ? min(format, a, b, flags) : max(format, a, b, flags);
    if (ref != r || flags != fl) {
      std::printf("FAIL reference %s %llx %llx gives %llx/%x, the fixture %llx/%x\n", op, a, b,
                  (unsigned long long)ref, flags, r, fl);
      failed++;
    }
    run_fred(bench, f, width == 64 ? 3 : 2, 0, 1, true, rm, a, {b});
    count++;
  }
  std::fclose(file);
  if (count == 0) {
    std::printf("FAIL no minimum or maximum vectors in %s\n", path);
    failed++;
  }
  std::printf("perm: %d SoftFloat minimum and maximum vectors\n", count);
}

// FP reduction corner cases: NaN and -0.0 in an ordered sum, empty unordered sums
void directed_fp(Bench& bench) {
  static const uint64_t scalars[] = {0x8000000000000000ULL, 0x7FF4000000000001ULL,
                                     0x7FF8000000000000ULL, 0x3FF0000000000000ULL};
  static const uint32_t scalars32[] = {0x80000000u, 0x7FA00001u, 0x7FC00000u, 0x3F800000u};
  for (int sew = 2; sew <= 3; sew++) {
    for (int f : {FREDOSUM, FREDUSUM, FREDMIN, FREDMAX, FWREDOSUM, FWREDUSUM}) {
      if (is_wide(f) && sew == 3) continue;
      for (int s = 0; s < 4; s++) {
        for (int empty = 0; empty < 2; empty++) {
          bench.drain();
          randomize_vrf();
          Insn in;
          in.func = f;
          in.sew = sew;
          in.lmul = 1;
          in.vl = vlmax(in) - 3;
          in.vd = 4;
          in.vs1 = 8;
          in.vs2 = 16;
          in.vm = !empty;
          in.frm = s;
          bool fp64 = sew == 3 || is_wide(f);
          // v0 clear makes every element inactive
          if (empty) std::memset(vrf[0], 0, kRegBytes);
          if (fp64) set_elem(vrf[8], 8, 0, scalars[s]);
          else set_elem(vrf[8], 4, 0, scalars32[s]);
          // element 2 a NaN, element 5 -0.0, element 7 +0.0
          int eb = 1 << sew;
          set_elem(vrf[16], eb, 2, sew == 3 ? 0x7FF8000000000000ULL : 0x7FC00000ULL);
          set_elem(vrf[16], eb, 5, sew == 3 ? 0x8000000000000000ULL : 0x80000000ULL);
          set_elem(vrf[16], eb, 7, 0);
          bench.submit(in);
        }
      }
    }
  }
  bench.drain();
  directed_fsum(bench);
  fixture_minmax(bench);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int count = 4000;
  const char* coverage_file = "coverage.dat";
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+coverage=", 10)) coverage_file = argv[i] + 10;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+count=", 7)) count = std::atoi(argv[i] + 7);
  }
  rng.seed(seed);
  Bench bench;
  bench.dut = new Vtb_perm_top;
  bench.dut->i_clk = 0;
  bench.reset();
  directed_fp(bench);

  // every function, one at a time and back to back, under four grant patterns
  for (int round = 0; round < count; round++) {
    if (round % 64 == 0) {
      bench.drain();
      randomize_vrf();
      bench.grant_mode = int((round / 64) % 4);
      bench.issue_rate = (round / 64) % 2 ? 100 : 60;
    }
    int func = round % FUNC_COUNT;
    if (rnd(2)) func = int(rnd(FUNC_COUNT));
    Insn in = random_insn(func);
    bench.submit(in);
    if (bench.grant_mode != 0 && rnd(40) == 0) {
      int steps = int(rnd(40));
      for (int i = 0; i < steps; i++) bench.step();
      bool use_reset = rnd(4) == 0;
      bench.flush_now(use_reset);
      if (use_reset) bench.submit(random_insn(int(rnd(FUNC_COUNT))));
    }
    if (bench.grant_mode == 0) bench.drain();
  }
  bench.drain();

  for (int f = 0; f < FUNC_COUNT; f++) {
    if (func_passed[f] == 0) {
      std::printf("FAIL %s never passed\n", kFuncName[f]);
      failed++;
    }
  }
  std::printf("perm: %d flushes or resets in traffic, worst completion %d cycles after the last "
              "op\n",
              flushes, max_latency);
  std::printf("perm: %d passed, %d failed\n", passed, failed);
  bench.dut->final();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(coverage_file);
#else
  (void)coverage_file;
#endif
  delete bench.dut;
  return failed ? 1 : 0;
}
