#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_tcm.h"
#include "Vtb_tcm__Dpi.h"
#include "svdpi.h"
#include "verilated.h"

namespace {

constexpr int kBanks = 8;
constexpr int kWords = 2048;
constexpr uint32_t kBytes = kBanks * kWords * 8;
constexpr uint64_t kBase = 0x0010000000ULL;
constexpr int kLatency = 2;
constexpr uint64_t kHalfMask = (1ULL << 39) - 1;
constexpr uint64_t kUpperUsedMask = (1ULL << 33) - 1;

enum { kFixed = 0, kIncr = 1, kWrap = 2 };
enum { kOkay = 0, kSlverr = 2, kDecerr = 3 };

// hsiao (72,64) code built from its rule: weight-3 columns in lexicographic
// order, then the eight rotations of five adjacent ones
struct Hsiao {
  uint8_t col[64];
  Hsiao() {
    int i = 0;
    for (int a = 0; a < 8; a++)
      for (int b = a + 1; b < 8; b++)
        for (int c = b + 1; c < 8; c++) col[i++] = uint8_t((1 << a) | (1 << b) | (1 << c));
    for (int k = 0; k < 8; k++) {
      uint8_t m = 0;
      for (int j = 0; j < 5; j++) m |= uint8_t(1 << ((k + j) % 8));
      col[i++] = m;
    }
  }
  uint8_t encode(uint64_t d) const {
    uint8_t c = 0;
    for (int i = 0; i < 64; i++)
      if ((d >> i) & 1) c ^= col[i];
    return c;
  }
};
const Hsiao hsiao;

// error injection, keyed by macro instance and address
std::map<uint64_t, uint64_t> g_inject;
uint64_t inject_key(unsigned inst, unsigned addr) { return (uint64_t(inst) << 32) | addr; }

int popcount64(uint64_t v) { return __builtin_popcountll(v); }

}  // namespace

extern "C" unsigned long long aly_ram_xor(unsigned int inst, unsigned int addr) {
  auto it = g_inject.find(inject_key(inst, addr));
  return it == g_inject.end() ? 0 : it->second;
}

namespace {

struct Model {
  std::vector<uint8_t> mem = std::vector<uint8_t>(kBytes);
  std::map<uint32_t, std::set<uint8_t>> unsure;
  uint64_t word(uint32_t sel) const {
    uint64_t v = 0;
    for (int i = 0; i < 8; i++) v |= uint64_t(mem[sel * 8 + i]) << (8 * i);
    return v;
  }
  bool word_unsure(uint32_t sel) const {
    for (int i = 0; i < 8; i++)
      if (unsure.count(sel * 8 + i)) return true;
    return false;
  }
  void write(uint32_t sel, uint64_t data, uint8_t strb) {
    for (int i = 0; i < 8; i++)
      if ((strb >> i) & 1) {
        mem[sel * 8 + i] = uint8_t(data >> (8 * i));
        unsure.erase(sel * 8 + i);
      }
  }
};

struct OldByte {
  uint32_t byte;
  uint8_t value;
};

struct VecExp {
  uint64_t due;
  uint8_t id;
  bool we;
  bool check_data;
  uint64_t data;
  bool err;
  bool corrected;
  uint32_t sel;
  std::vector<OldByte> old;
  std::map<int, std::set<uint8_t>> candidates;
};

struct Beat {
  uint32_t off;
  uint8_t lanes;
  int word_index;
};

struct AxiTxn {
  bool write = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  int burst = kIncr;
  bool decerr = false;
  std::vector<Beat> beats;
  std::vector<uint64_t> wdata;
  std::vector<uint8_t> wstrb;
  std::vector<uint32_t> word_sel;
  std::vector<uint64_t> snap;
  std::vector<bool> snap_err;
  size_t granted = 0;
  bool exp_slverr = false;
  uint64_t group_data = 0;
  uint8_t group_strb = 0;
  std::vector<OldByte> old;
  int beats_sent = 0;
  int beats_done = 0;
  uint64_t t_addr = 0;
  uint64_t t_done = 0;
};

struct SubWordWrite {
  std::shared_ptr<AxiTxn> txn;
  uint32_t sel;
  uint64_t data;
  uint8_t strb;
};

struct SubWordRead {
  std::shared_ptr<AxiTxn> txn;
  size_t index;
};

struct VecCfg {
  double p_valid = 0.0;
  double p_read = 0.4;
  double p_full = 0.3;
  int hot_words = 4;
  double p_hot = 0.5;
};

struct AxiCfg {
  double p_rready = 0.7;
  double p_bready = 0.7;
  double p_wvalid = 0.8;
  double p_avalid = 0.5;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), seed_(seed) {
    top_ = std::make_unique<Vtb_tcm>();
  }

  int run();

 private:
  // infrastructure
  std::mt19937_64 rng_;
  uint64_t seed_;
  std::unique_ptr<Vtb_tcm> top_;
  Model model_;
  uint64_t now_ = 0;
  uint64_t slot_base_ = 0;
  bool in_reset_ = true;
  int errors_ = 0;
  svScope scope_[2 * kBanks] = {};

  // vector side
  VecCfg vcfg_;
  std::deque<VecExp> vq_[kBanks];
  int64_t last_post_[kBanks];
  uint64_t vec_accepts_ = 0;
  uint64_t vec_stalls_slot_ = 0;
  uint64_t vec_stalls_post_ = 0;
  uint64_t vec_stalls_held_ = 0;

  // subordinate side
  AxiCfg acfg_;
  std::deque<std::shared_ptr<AxiTxn>> ar_q_, aw_q_, rd_open_, wr_open_, w_q_;
  bool ar_shown_ = false, aw_shown_ = false, w_shown_ = false;
  std::deque<SubWordWrite> sub_ww_;
  std::deque<SubWordRead> sub_rw_;
  uint64_t axi_reads_done_ = 0, axi_writes_done_ = 0;
  int max_sub_wait_ = 0;

  // ecc accounting
  uint64_t exp_corrected_ = 0, exp_uncorrected_ = 0;
  uint64_t seen_corrected_ = 0, seen_uncorrected_ = 0;

  // coverage of port interleavings on one word
  std::map<uint32_t, int64_t> sub_partial_at_, sub_write_at_;
  uint64_t cov_vec_in_sub_rmw_ = 0, cov_vec_read_in_sub_rmw_ = 0, cov_post_ = 0, cov_held_after_sub_ = 0;
  uint64_t cov_start_[2][8] = {};

  // error reporting
  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));

  uint64_t rnd(uint64_t n) { return n == 0 ? 0 : rng_() % n; }
  double frand() { return double(rng_() >> 11) * (1.0 / 9007199254740992.0); }
  bool chance(double p) { return frand() < p; }

  int slot() const { return int((now_ - slot_base_) & 7); }
  int flips(int bank, int addr) const {
    auto lo = g_inject.find(inject_key(2 * bank, addr));
    auto hi = g_inject.find(inject_key(2 * bank + 1, addr));
    int n = 0;
    if (lo != g_inject.end()) n += popcount64(lo->second & kHalfMask);
    if (hi != g_inject.end()) n += popcount64(hi->second & kUpperUsedMask);
    return n;
  }
  int flips_sel(uint32_t sel) const { return flips(sel & 7, sel >> 3); }

  // backdoor
  void init_scopes();
  void poke(int bank, int addr, uint64_t data);
  uint64_t peek(int bank, int addr, bool* ecc_ok);

  // cycle
  void drive();
  void sample();
  void step();
  void cycles(int n) {
    for (int i = 0; i < n; i++) step();
  }
  void reset(int n);
  bool idle() const;
  void drain(int limit);

  // vector side
  void drive_vector_random();
  void vec_accept(int b);
  void vec_check_rsp(int b);

  // subordinate side
  void build_beats(AxiTxn& t);
  std::shared_ptr<AxiTxn> make_txn(bool write, uint64_t addr, int len, int size, int burst);
  void queue_txn(const std::shared_ptr<AxiTxn>& t) { (t->write ? aw_q_ : ar_q_).push_back(t); }
  void drive_axi();
  void sample_axi();
  void sub_grant(int b);
  std::shared_ptr<AxiTxn> random_txn(bool hot);

  // vector request held by directed code
  struct Directed {
    bool active = false;
    bool we = false;
    int addr = 0;
    uint64_t wdata = 0;
    uint8_t wstrb = 0;
    bool held = false;
  } directed_[kBanks];
  void vec_op(int b, bool we, int addr, uint64_t wdata, uint8_t wstrb, bool held = false);
  // a held word's write carries the whole word: memory's value under the new bytes
  uint64_t held_word(int b, int addr, uint64_t wdata, uint8_t strb) const {
    uint64_t word = model_.word(uint32_t(addr) * 8 + b);
    for (int i = 0; i < 8; i++)
      if ((strb >> i) & 1) word = (word & ~(0xffULL << (8 * i))) | (wdata & (0xffULL << (8 * i)));
    return word;
  }

  // a vector request presented in the cycle after a subordinate write grant to a word,
  // so it meets the subordinate read-modify-write between its read and its write
  struct Hook {
    bool armed = false;
    int bank = 0;
    int addr = 0;
    int kind = 0;
    uint64_t hits = 0;
  } hook_;
  bool hooked_[kBanks] = {};

  // phases
  bool phase(const char* name, void (Bench::*fn)());
  void ph_vector_random();
  void ph_axi_sweep();
  void ph_mixed_hot();
  void ph_ecc();
  void ph_decerr();
  void ph_sub_rate();
  void ph_reset();
  void ph_final_compare();
  void resync();
  void flush_held(int b);

  int passed_ = 0, failed_ = 0;
};

void Bench::fail(const char* fmt, ...) {
  errors_++;
  if (errors_ > 20) return;
  va_list ap;
  va_start(ap, fmt);
  std::printf("ERROR cycle %llu: ", (unsigned long long)now_);
  std::vprintf(fmt, ap);
  std::printf("\n");
  va_end(ap);
}

void Bench::init_scopes() {
  for (int b = 0; b < kBanks; b++)
    for (int h = 0; h < 2; h++) {
      char name[160];
      std::snprintf(name, sizeof name, "TOP.tb_tcm.u_dut.g_bank[%d].u_bank.u_ram.g_half[%d].u_macro", b, h);
      scope_[2 * b + h] = svGetScopeFromName(name);
      if (!scope_[2 * b + h]) {
        std::printf("ERROR: no scope %s\n", name);
        std::exit(2);
      }
    }
}

void Bench::poke(int bank, int addr, uint64_t data) {
  unsigned __int128 w = (unsigned __int128)data << 8 | hsiao.encode(data);
  svSetScope(scope_[2 * bank]);
  aly_ram_poke(addr, uint64_t(w) & kHalfMask);
  svSetScope(scope_[2 * bank + 1]);
  aly_ram_poke(addr, uint64_t(w >> 39));
}

uint64_t Bench::peek(int bank, int addr, bool* ecc_ok) {
  svSetScope(scope_[2 * bank]);
  uint64_t lo = aly_ram_peek(addr);
  svSetScope(scope_[2 * bank + 1]);
  uint64_t hi = aly_ram_peek(addr);
  unsigned __int128 w = (unsigned __int128)lo | ((unsigned __int128)(hi & kUpperUsedMask) << 39);
  uint64_t data = uint64_t(w >> 8);
  *ecc_ok = uint8_t(w) == hsiao.encode(data) && (hi >> 33) == 0;
  return data;
}

// ---------------------------------------------------------------- cycle

void Bench::drive() {
  top_->rst_n = in_reset_ ? 0 : 1;
  for (int b = 0; b < kBanks; b++) {
    if (directed_[b].active && !in_reset_) {
      top_->req_valid[b] = 1;
      top_->req_we[b] = directed_[b].we;
      top_->req_addr[b] = directed_[b].addr;
      top_->req_wdata[b] = directed_[b].held ? held_word(b, directed_[b].addr, directed_[b].wdata, directed_[b].wstrb)
                                             : directed_[b].wdata;
      top_->req_wstrb[b] = directed_[b].wstrb;
      top_->req_held[b] = directed_[b].held;
      top_->req_id[b] = uint8_t(rnd(256));
    }
  }
  drive_vector_random();
  drive_axi();
}

void Bench::drive_vector_random() {
  for (int b = 0; b < kBanks; b++) {
    if (directed_[b].active && !in_reset_) continue;
    bool valid = chance(in_reset_ ? 0.5 : vcfg_.p_valid);
    top_->req_valid[b] = valid;
    double r = frand();
    bool we = r >= vcfg_.p_read;
    bool full = r < vcfg_.p_read + vcfg_.p_full;
    int addr = chance(vcfg_.p_hot) ? int(rnd(vcfg_.hot_words)) : int(rnd(kWords));
    // the vector side writes whole words: full ones, or held words with their pending bytes
    uint8_t strb = full ? 0xff : uint8_t(rnd(255));
    if (we && !full && strb == 0) strb = 1;
    uint64_t wdata = rng_();
    top_->req_we[b] = we;
    top_->req_addr[b] = addr;
    top_->req_wdata[b] = we && !full ? held_word(b, addr, wdata, strb) : wdata;
    top_->req_wstrb[b] = we ? strb : uint8_t(rnd(256));
    top_->req_held[b] = we && !full;
    top_->req_id[b] = uint8_t(rnd(256));
  }
}

void Bench::step() {
  drive();
  top_->clk = 0;
  top_->eval();
  sample();
  top_->clk = 1;
  top_->eval();
  now_++;
}

void Bench::sample() {
  if (in_reset_) {
    for (int b = 0; b < kBanks; b++) {
      if (top_->ready[b]) fail("bank %d ready in reset", b);
      if (top_->rsp_valid[b]) fail("bank %d response in reset", b);
    }
    if (top_->awready || top_->wready || top_->arready || top_->bvalid || top_->rvalid)
      fail("AXI handshake signal high in reset");
    return;
  }

  for (int b = 0; b < kBanks; b++) {
    vec_check_rsp(b);
    bool valid = top_->req_valid[b];
    bool ready = top_->ready[b];
    if (valid && !ready) {
      // the only allowed stalls: the bank's subordinate slot, the cycle after a write taken in
      // the slot, and a held word's write right after a subordinate write to its word
      bool slot_now = slot() == b;
      bool post = last_post_[b] == int64_t(now_) - 1;
      auto sw = sub_write_at_.find(uint32_t(top_->req_addr[b]) * 8 + b);
      bool held = top_->req_held[b] && sw != sub_write_at_.end() && int64_t(now_) - sw->second <= 16;
      if (slot_now)
        vec_stalls_slot_++;
      else if (post)
        vec_stalls_post_++;
      else if (held)
        vec_stalls_held_++;
      else
        fail("bank %d vector request stalled outside its slot, write register and held-word wait", b);
    }
    if (valid && ready) vec_accept(b);
  }

  for (int b = 0; b < kBanks; b++)
    if (top_->obs_sub_gnt & (1u << b)) sub_grant(b);

  sample_axi();

  seen_corrected_ += popcount64(top_->ecc_corrected);
  seen_uncorrected_ += popcount64(top_->ecc_uncorrected);
  if (top_->sub_wait_valid && int(top_->sub_wait) > max_sub_wait_) max_sub_wait_ = top_->sub_wait;
}

// ---------------------------------------------------------------- vector side

void Bench::vec_accept(int b) {
  vec_accepts_++;
  VecExp e;
  e.due = now_ + kLatency;
  e.id = top_->req_id[b];
  e.we = top_->req_we[b];
  int addr = top_->req_addr[b];
  e.sel = uint32_t(addr) * 8 + b;
  e.check_data = false;
  e.data = 0;
  e.err = false;
  e.corrected = false;
  int f = flips(b, addr);
  bool hooked = hooked_[b] && directed_[b].active;
  hooked_[b] = false;
  if (directed_[b].active) directed_[b].active = false;
  // an access served from the word being filled reads no macro: the fill reports
  // the correction and counts the event
  bool macro_read = !hooked;
  if (hooked) {
    if (f == 1) f = 0;
    hook_.hits++;
  }
  if (!e.we) {
    e.check_data = f < 2;
    e.data = model_.word(e.sel);
    e.err = f == 2;
    e.corrected = f == 1;
    for (int i = 0; i < 8; i++) {
      auto it = model_.unsure.find(e.sel * 8 + i);
      if (it != model_.unsure.end()) e.candidates[i] = it->second;
    }
    if (macro_read && f == 1) exp_corrected_++;
    if (macro_read && f == 2) exp_uncorrected_++;
  } else {
    // a vector write reads nothing and writes the whole word, a held word's base included
    uint64_t wdata = top_->req_wdata[b];
    for (int i = 0; i < 8; i++) e.old.push_back({e.sel * 8 + i, model_.mem[e.sel * 8 + i]});
    model_.write(e.sel, wdata, 0xff);
    if (slot() == b) {
      last_post_[b] = int64_t(now_);
      cov_post_++;
    }
    auto sw = sub_write_at_.find(e.sel);
    if (top_->req_held[b] && sw != sub_write_at_.end() && int64_t(now_) - sw->second <= 8) cov_held_after_sub_++;
    auto it = sub_partial_at_.find(e.sel);
    if (it != sub_partial_at_.end()) {
      int64_t d = int64_t(now_) - it->second;
      if (d >= 1 && d <= 8) cov_vec_in_sub_rmw_++;
    }
  }
  if (!e.we) {
    auto it = sub_partial_at_.find(e.sel);
    if (it != sub_partial_at_.end()) {
      int64_t d = int64_t(now_) - it->second;
      if (d >= 1 && d <= 8) cov_vec_read_in_sub_rmw_++;
    }
  }
  vq_[b].push_back(e);
}

void Bench::vec_check_rsp(int b) {
  bool valid = top_->rsp_valid[b];
  if (vq_[b].empty() || vq_[b].front().due != now_) {
    if (valid) fail("bank %d unexpected response", b);
    if (!vq_[b].empty() && vq_[b].front().due < now_) {
      fail("bank %d response missing", b);
      vq_[b].pop_front();
    }
    return;
  }
  VecExp e = vq_[b].front();
  vq_[b].pop_front();
  if (!valid) {
    fail("bank %d response missing (id %u)", b, e.id);
    return;
  }
  if (top_->rsp_id[b] != e.id || bool(top_->rsp_we[b]) != e.we)
    fail("bank %d response id/we %u/%d, expected %u/%d", b, top_->rsp_id[b], top_->rsp_we[b], e.id, e.we);
  if (bool(top_->rsp_err[b]) != e.err)
    fail("bank %d word %u err %d, expected %d", b, e.sel >> 3, top_->rsp_err[b], e.err);
  if (bool(top_->rsp_corrected[b]) != e.corrected)
    fail("bank %d word %u corrected %d, expected %d", b, e.sel >> 3, top_->rsp_corrected[b], e.corrected);
  if (e.check_data) {
    uint64_t got = top_->rsp_rdata[b];
    for (int i = 0; i < 8; i++) {
      uint8_t g = uint8_t(got >> (8 * i));
      auto c = e.candidates.find(i);
      if (c != e.candidates.end()) {
        if (!c->second.count(g)) fail("bank %d word %u byte %d: %02x is none of the possible values", b, e.sel >> 3, i, g);
        if (model_.unsure.count(e.sel * 8 + i)) {
          model_.mem[e.sel * 8 + i] = g;
          model_.unsure.erase(e.sel * 8 + i);
        }
      } else if (g != uint8_t(e.data >> (8 * i))) {
        fail("bank %d word %u read %016llx, expected %016llx", b, e.sel >> 3, (unsigned long long)got,
             (unsigned long long)e.data);
        break;
      }
    }
  }
}

void Bench::vec_op(int b, bool we, int addr, uint64_t wdata, uint8_t wstrb, bool held) {
  directed_[b] = {true, we, addr, wdata, wstrb, held};
  for (int i = 0; i < 64 && directed_[b].active; i++) step();
  if (directed_[b].active) fail("directed vector request on bank %d never accepted", b);
  directed_[b].active = false;
  cycles(kLatency + 1);
}

// ---------------------------------------------------------------- subordinate side

// sizes above the bus width are taken as 8 bytes and the reserved burst type as INCR
void Bench::build_beats(AxiTxn& t) {
  uint64_t bytes = 1ULL << std::min(t.size, 3);
  int n = t.len + 1;
  uint64_t aligned = t.addr & ~(bytes - 1);
  uint64_t wrap_size = bytes * n;
  uint64_t lower = (t.addr / wrap_size) * wrap_size;
  t.beats.clear();
  t.word_sel.clear();
  uint32_t prev_word = 0;
  for (int i = 0; i < n; i++) {
    uint64_t a;
    if (t.burst == kFixed)
      a = t.addr;
    else if (t.burst == kWrap)
      a = i == 0 ? t.addr : lower + ((aligned + i * bytes - lower) % wrap_size);
    else
      a = i == 0 ? t.addr : aligned + i * bytes;
    uint32_t off = uint32_t((a - kBase) & (kBytes - 1));
    uint64_t container = a & ~(bytes - 1);
    int lo = int(a & 7);
    int hi = int(container & 7) + int(bytes) - 1;
    uint8_t lanes = 0;
    for (int k = lo; k <= hi; k++) lanes |= uint8_t(1 << k);
    uint32_t word = off >> 3;
    bool new_word = i == 0 || t.burst == kFixed || word != prev_word;
    if (t.write) new_word = i == 0 || word != prev_word;
    if (new_word) t.word_sel.push_back(word);
    t.beats.push_back({off, lanes, int(t.word_sel.size()) - 1});
    prev_word = word;
  }
}

std::shared_ptr<AxiTxn> Bench::make_txn(bool write, uint64_t addr, int len, int size, int burst) {
  auto t = std::make_shared<AxiTxn>();
  t->write = write;
  t->id = uint8_t(rnd(256));
  t->addr = addr;
  t->len = len;
  t->size = size;
  t->burst = burst;
  t->decerr = addr < kBase || addr >= kBase + kBytes;
  build_beats(*t);
  if (write) {
    for (int i = 0; i <= len; i++) {
      t->wdata.push_back(rng_());
      uint8_t lanes = t->beats[i].lanes;
      uint8_t s;
      double r = frand();
      if (r < 0.5)
        s = lanes;
      else if (r < 0.9)
        s = uint8_t(rnd(256)) & lanes;
      else
        s = uint8_t(rnd(256));
      t->wstrb.push_back(s);
    }
  }
  t->snap.assign(t->word_sel.size(), 0);
  t->snap_err.assign(t->word_sel.size(), false);
  return t;
}

std::shared_ptr<AxiTxn> Bench::random_txn(bool hot) {
  bool write = chance(0.5);
  int burst = int(rnd(3));
  int size = int(rnd(4));
  int len;
  if (burst == kWrap) {
    static const int wl[] = {1, 3, 7, 15};
    len = wl[rnd(4)];
  } else {
    len = chance(0.7) ? int(rnd(8)) : int(rnd(256));
  }
  uint64_t bytes = 1ULL << size;
  uint64_t span = bytes * (len + 1);
  uint64_t off;
  if (hot) {
    off = rnd(uint64_t(vcfg_.hot_words) * 64);
  } else {
    off = rnd(kBytes);
  }
  if (burst != kIncr || chance(0.6)) off &= ~(bytes - 1);
  if (burst == kIncr) {
    uint64_t page = off & ~0xfffULL;
    if ((off & ~(bytes - 1)) + span > page + 0x1000) off = page + 0x1000 - span;
  }
  if (burst == kWrap) off &= ~(bytes - 1);
  return make_txn(write, kBase + off, len, size, burst);
}

void Bench::drive_axi() {
  if (in_reset_) {
    top_->arvalid = 0;
    top_->awvalid = 0;
    top_->wvalid = 0;
    top_->rready = chance(0.5);
    top_->bready = chance(0.5);
    return;
  }
  if (!ar_q_.empty() && (ar_shown_ || chance(acfg_.p_avalid))) {
    auto& t = ar_q_.front();
    ar_shown_ = true;
    top_->arvalid = 1;
    top_->arid = t->id;
    top_->araddr = t->addr;
    top_->arlen = t->len;
    top_->arsize = t->size;
    top_->arburst = t->burst;
  } else {
    top_->arvalid = 0;
    top_->araddr = rng_();
  }
  if (!aw_q_.empty() && (aw_shown_ || chance(acfg_.p_avalid))) {
    auto& t = aw_q_.front();
    aw_shown_ = true;
    top_->awvalid = 1;
    top_->awid = t->id;
    top_->awaddr = t->addr;
    top_->awlen = t->len;
    top_->awsize = t->size;
    top_->awburst = t->burst;
  } else {
    top_->awvalid = 0;
    top_->awaddr = rng_();
  }
  if (!w_q_.empty() && (w_shown_ || chance(acfg_.p_wvalid))) {
    auto& t = w_q_.front();
    int k = t->beats_sent;
    w_shown_ = true;
    top_->wvalid = 1;
    top_->wdata = t->wdata[k];
    top_->wstrb = t->wstrb[k];
    top_->wlast = k == t->len;
  } else {
    top_->wvalid = 0;
    top_->wdata = rng_();
  }
  top_->rready = chance(acfg_.p_rready);
  top_->bready = chance(acfg_.p_bready);
}

void Bench::sample_axi() {
  if (top_->arvalid && top_->arready) {
    auto t = ar_q_.front();
    ar_q_.pop_front();
    ar_shown_ = false;
    rd_open_.push_back(t);
    t->t_addr = now_;
    cov_start_[0][(slot() - int((t->addr >> 3) & 7)) & 7]++;
    if (!t->decerr)
      for (size_t i = 0; i < t->word_sel.size(); i++) sub_rw_.push_back({t, i});
  }
  if (top_->awvalid && top_->awready) {
    auto t = aw_q_.front();
    aw_q_.pop_front();
    aw_shown_ = false;
    wr_open_.push_back(t);
    t->t_addr = now_;
    cov_start_[1][(slot() - int((t->addr >> 3) & 7)) & 7]++;
    w_q_.push_back(t);
  }
  if (top_->wvalid && top_->wready) {
    auto t = w_q_.front();
    int k = t->beats_sent++;
    w_shown_ = false;
    if (!t->decerr) {
      const Beat& beat = t->beats[k];
      uint8_t s = t->wstrb[k] & beat.lanes;
      for (int i = 0; i < 8; i++)
        if ((s >> i) & 1) {
          t->group_data &= ~(0xffULL << (8 * i));
          t->group_data |= t->wdata[k] & (0xffULL << (8 * i));
        }
      t->group_strb |= s;
      bool last_of_word = k == t->len || t->beats[k + 1].word_index != beat.word_index;
      if (last_of_word) {
        if (t->group_strb) sub_ww_.push_back({t, beat.off >> 3, t->group_data, t->group_strb});
        t->group_strb = 0;
      }
    }
    if (k == t->len) w_q_.pop_front();
  }
  if (top_->rvalid && top_->rready) {
    if (rd_open_.empty()) {
      fail("R beat with no open read");
    } else {
      auto t = rd_open_.front();
      int k = t->beats_done++;
      if (top_->rid != t->id) fail("RID %u, expected %u", top_->rid, t->id);
      if (bool(top_->rlast) != (k == t->len)) fail("RLAST %d on beat %d of %d", top_->rlast, k, t->len + 1);
      if (t->decerr) {
        if (top_->rresp != kDecerr) fail("RRESP %u, expected DECERR", top_->rresp);
        if (top_->rdata != 0) fail("DECERR beat carries data");
      } else {
        int wi = t->beats[k].word_index;
        if (size_t(wi) >= t->granted) {
          fail("R beat %d returned before its word was read", k);
        } else {
          int exp_resp = t->snap_err[wi] ? kSlverr : kOkay;
          if (top_->rresp != exp_resp) fail("RRESP %u, expected %d (beat %d)", top_->rresp, exp_resp, k);
          if (!t->snap_err[wi] && top_->rdata != t->snap[wi])
            fail("R beat %d offset %05x data %016llx, expected %016llx", k, t->beats[k].off,
                 (unsigned long long)top_->rdata, (unsigned long long)t->snap[wi]);
        }
      }
      if (k == t->len) {
        t->t_done = now_;
        rd_open_.pop_front();
        axi_reads_done_++;
      }
    }
  }
  if (top_->bvalid && top_->bready) {
    if (wr_open_.empty()) {
      fail("B with no open write");
    } else {
      auto t = wr_open_.front();
      if (t->beats_sent != t->len + 1) fail("B before all W beats");
      int exp = t->decerr ? kDecerr : t->exp_slverr ? kSlverr : kOkay;
      if (top_->bid != t->id) fail("BID %u, expected %u", top_->bid, t->id);
      if (top_->bresp != exp) fail("BRESP %u, expected %d", top_->bresp, exp);
      for (auto& w : sub_ww_)
        if (w.txn == t) fail("B before word %u was written", w.sel);
      t->t_done = now_;
      wr_open_.pop_front();
      axi_writes_done_++;
    }
  }
}

void Bench::sub_grant(int b) {
  if (slot() != b) fail("subordinate grant on bank %d outside its slot (%d)", b, slot());
  int addr = top_->obs_sub_addr[b];
  uint32_t sel = uint32_t(addr) * 8 + b;
  int f = flips(b, addr);
  if (top_->obs_sub_we & (1u << b)) {
    if (hook_.armed && hook_.bank == b && hook_.addr == addr) {
      hook_.armed = false;
      bool we = hook_.kind != 0;
      uint8_t strb = hook_.kind == 2 ? 0xff : 0xa5;
      directed_[b] = {true, we, addr, rng_(), uint8_t(we ? strb : 0), hook_.kind == 1};
      hooked_[b] = true;
    }
    if (sub_ww_.empty()) {
      fail("unexpected subordinate write on bank %d", b);
      return;
    }
    SubWordWrite w = sub_ww_.front();
    sub_ww_.pop_front();
    if (w.sel != sel) {
      fail("subordinate write to word %05x, expected %05x", sel, w.sel);
      return;
    }
    bool full = w.strb == 0xff;
    bool ded = !full && f == 2;
    if (!full) {
      if (f == 1) exp_corrected_++;
      if (f == 2) exp_uncorrected_++;
      sub_partial_at_[sel] = int64_t(now_);
    }
    sub_write_at_[sel] = int64_t(now_);
    if (ded) {
      w.txn->exp_slverr = true;
    } else {
      for (int i = 0; i < 8; i++)
        if ((w.strb >> i) & 1) w.txn->old.push_back({sel * 8 + i, model_.mem[sel * 8 + i]});
      model_.write(sel, w.data, w.strb);
    }
  } else {
    if (sub_rw_.empty()) {
      fail("unexpected subordinate read on bank %d", b);
      return;
    }
    SubWordRead r = sub_rw_.front();
    sub_rw_.pop_front();
    auto& t = *r.txn;
    if (t.word_sel[r.index] != sel) {
      fail("subordinate read of word %05x, expected %05x", sel, t.word_sel[r.index]);
      return;
    }
    if (model_.word_unsure(sel)) fail("test bug: subordinate read of an unresolved word");
    t.snap[r.index] = model_.word(sel);
    t.snap_err[r.index] = f == 2;
    if (f == 1) exp_corrected_++;
    if (f == 2) exp_uncorrected_++;
    t.granted = r.index + 1;
  }
}

// ---------------------------------------------------------------- reset and drain

void Bench::reset(int n) {
  // every write that was accepted but not acknowledged may or may not be in memory
  for (int b = 0; b < kBanks; b++) {
    for (auto& e : vq_[b])
      for (auto& o : e.old) {
        auto& s = model_.unsure[o.byte];
        s.insert(o.value);
        s.insert(model_.mem[o.byte]);
      }
    vq_[b].clear();
    directed_[b].active = false;
  }
  for (auto& t : wr_open_)
    for (auto& o : t->old) {
      auto& s = model_.unsure[o.byte];
      s.insert(o.value);
      s.insert(model_.mem[o.byte]);
    }
  ar_q_.clear();
  aw_q_.clear();
  w_q_.clear();
  rd_open_.clear();
  wr_open_.clear();
  sub_ww_.clear();
  sub_rw_.clear();
  ar_shown_ = aw_shown_ = w_shown_ = false;
  in_reset_ = true;
  cycles(n);
  in_reset_ = false;
  slot_base_ = now_;
  for (int b = 0; b < kBanks; b++) last_post_[b] = -100;
}

bool Bench::idle() const {
  for (int b = 0; b < kBanks; b++)
    if (!vq_[b].empty() || directed_[b].active) return false;
  return ar_q_.empty() && aw_q_.empty() && rd_open_.empty() && wr_open_.empty();
}

void Bench::drain(int limit) {
  double p = vcfg_.p_valid;
  vcfg_.p_valid = 0;
  int i = 0;
  while (!idle() && i < limit) {
    step();
    i++;
  }
  if (!idle()) fail("traffic did not drain within %d cycles", limit);
  cycles(16);
  vcfg_.p_valid = p;
}

void Bench::resync() {
  std::set<uint32_t> words;
  for (auto& u : model_.unsure) words.insert(u.first >> 3);
  for (uint32_t sel : words) vec_op(sel & 7, false, sel >> 3, 0, 0);
  if (!model_.unsure.empty()) fail("%zu bytes left unresolved", model_.unsure.size());
}

// ---------------------------------------------------------------- phases

bool Bench::phase(const char* name, void (Bench::*fn)()) {
  int before = errors_;
  (this->*fn)();
  bool ok = errors_ == before;
  std::printf("seed %llu %-22s %s\n", (unsigned long long)seed_, name, ok ? "pass" : "FAIL");
  (ok ? passed_ : failed_)++;
  return ok;
}

void Bench::ph_vector_random() {
  vcfg_ = VecCfg{};
  vcfg_.p_valid = 0.75;
  cycles(4000);
  drain(200);
}

void Bench::ph_axi_sweep() {
  vcfg_ = VecCfg{};
  vcfg_.p_valid = 0.3;
  static const int lens[] = {0, 1, 2, 3, 5, 7, 8, 15, 16, 31, 63, 127, 255};
  static const int wrap_lens[] = {1, 3, 7, 15};
  for (int write = 0; write < 2; write++)
    for (int burst = 0; burst < 3; burst++)
      for (int size = 0; size < 4; size++) {
        int n = burst == kWrap ? 4 : 13;
        for (int i = 0; i < n; i++) {
          int len = burst == kWrap ? wrap_lens[i] : lens[i];
          uint64_t bytes = 1ULL << size;
          uint64_t span = bytes * (len + 1);
          uint64_t off = rnd(kBytes);
          if (burst != kIncr || chance(0.5)) off &= ~(bytes - 1);
          if (burst == kIncr) {
            uint64_t page = off & ~0xfffULL;
            if ((off & ~(bytes - 1)) + span > page + 0x1000) off = page + 0x1000 - span;
          }
          queue_txn(make_txn(write, kBase + off, len, size, burst));
        }
      }
  // every burst length once, as INCR of a random size
  for (int len = 0; len < 256; len++) {
    int size = int(rnd(4));
    uint64_t bytes = 1ULL << size;
    uint64_t off = (rnd(kBytes) & ~0xfffULL) + (rnd(0x1000 - bytes * (len + 1) + 1) & ~(bytes - 1));
    queue_txn(make_txn(len & 1, kBase + off, len, size, kIncr));
  }
  for (int i = 0; i < 8; i++) {
    uint64_t off = rnd(kBytes) & ~0xfffULL;
    queue_txn(make_txn(i & 1, kBase + off, int(rnd(16)), 4 + int(rnd(4)), kIncr));
    queue_txn(make_txn(i & 1, kBase + off + 0x800 + rnd(8), int(rnd(16)), int(rnd(4)), 3));
  }
  for (int i = 0; i < 40; i++) queue_txn(random_txn(false));
  drain(400000);
}

void Bench::ph_mixed_hot() {
  vcfg_ = VecCfg{};
  vcfg_.p_valid = 0.6;
  vcfg_.hot_words = 2;
  vcfg_.p_hot = 0.85;
  vcfg_.p_read = 0.3;
  vcfg_.p_full = 0.2;
  acfg_ = AxiCfg{};
  for (int i = 0; i < 80000; i++) {
    if (ar_q_.size() + aw_q_.size() < 2) queue_txn(random_txn(true));
    step();
  }
  drain(20000);
  acfg_.p_rready = 1.0;
  acfg_.p_bready = 1.0;
  acfg_.p_wvalid = 1.0;
  acfg_.p_avalid = 1.0;
  vcfg_.p_valid = 1.0;
  vcfg_.p_hot = 0.0;
  for (int i = 0; i < 6000; i++) {
    if (ar_q_.size() + aw_q_.size() < 2) {
      auto t = random_txn(false);
      queue_txn(t);
    }
    step();
  }
  drain(20000);
  acfg_ = AxiCfg{};
}

void Bench::ph_ecc() {
  vcfg_ = VecCfg{};
  vcfg_.p_valid = 0;
  acfg_ = AxiCfg{};
  uint64_t c0 = seen_corrected_, u0 = seen_uncorrected_, ec0 = exp_corrected_, eu0 = exp_uncorrected_;
  for (int trial = 0; trial < 160; trial++) {
    int b = int(rnd(kBanks));
    int addr = 16 + int(rnd(kWords - 32));
    uint32_t sel = uint32_t(addr) * 8 + b;
    flush_held(b);

    bool ded = chance(0.5);
    int half = int(rnd(2));
    int width = half ? 33 : 39;
    uint64_t m = 1ULL << rnd(width);
    if (ded) {
      if (chance(0.5)) {
        uint64_t m2;
        do m2 = 1ULL << rnd(width);
        while (m2 == m);
        m |= m2;
        g_inject[inject_key(2 * b + half, addr)] = m;
      } else {
        g_inject[inject_key(2 * b, addr)] = 1ULL << rnd(39);
        g_inject[inject_key(2 * b + 1, addr)] = 1ULL << rnd(33);
      }
    } else {
      // a flip in a spare bit of the upper macro must stay invisible
      if (half && chance(0.1)) m |= 1ULL << (33 + rnd(6));
      g_inject[inject_key(2 * b + half, addr)] = m;
    }

    int op = int(rnd(6));
    uint64_t off = uint64_t(sel) * 8;
    switch (op) {
      case 0: vec_op(b, false, addr, 0, 0); break;
      case 1: vec_op(b, true, addr, rng_(), uint8_t(1 + rnd(254)), true); break;
      case 2: vec_op(b, true, addr, rng_(), 0xff); break;
      case 3: queue_txn(make_txn(false, kBase + off - 8, 2, 3, kIncr)); break;
      case 4: {
        auto t = make_txn(true, kBase + off + rnd(8), 0, 0, kIncr);
        t->wstrb[0] = t->beats[0].lanes;
        queue_txn(t);
        break;
      }
      default: {
        auto t = make_txn(true, kBase + off, 0, 3, kIncr);
        t->wstrb[0] = 0xff;
        queue_txn(t);
      }
    }
    drain(400);
    g_inject.clear();
    // read back without injection: suppressed writes left the old bytes
    flush_held(b);
    vec_op(b, false, addr, 0, 0);
    drain(400);
  }
  // the vector port meets a subordinate read-modify-write of an erroneous word
  for (int trial = 0; trial < 60; trial++) {
    int b = int(rnd(kBanks));
    int addr = 16 + int(rnd(kWords - 32));
    uint32_t sel = uint32_t(addr) * 8 + b;
    flush_held(b);
    bool ded = chance(0.6);
    g_inject[inject_key(2 * b, addr)] = ded ? 0x3ULL << rnd(37) : 1ULL << rnd(39);
    hook_.armed = true;
    hook_.bank = b;
    hook_.addr = addr;
    hook_.kind = trial % 3;
    auto t = make_txn(true, kBase + uint64_t(sel) * 8 + 2, 0, 1, kIncr);
    t->wstrb[0] = t->beats[0].lanes;
    queue_txn(t);
    drain(400);
    if (hook_.armed) fail("hooked subordinate write never granted");
    hook_.armed = false;
    g_inject.clear();
    flush_held(b);
    vec_op(b, false, addr, 0, 0);
    drain(400);
  }
  if (hook_.hits < 60) fail("only %llu of 60 hooked accesses met the fill", (unsigned long long)hook_.hits);

  uint64_t seen_c = seen_corrected_ - c0, seen_u = seen_uncorrected_ - u0;
  uint64_t exp_c = exp_corrected_ - ec0, exp_u = exp_uncorrected_ - eu0;
  std::printf("seed %llu ecc events: corrected %llu (expected %llu), uncorrected %llu (expected %llu)\n",
              (unsigned long long)seed_, (unsigned long long)seen_c, (unsigned long long)exp_c,
              (unsigned long long)seen_u, (unsigned long long)exp_u);
  if (seen_c != exp_c || seen_u != exp_u) fail("ECC event counts differ");
  if (exp_c == 0 || exp_u == 0) fail("ECC phase produced no events");
}

// point the subordinate's held word at a scratch word, so the next access reads the macro
void Bench::flush_held(int b) {
  auto t = make_txn(true, kBase + (uint64_t(kWords - 2) * 8 + b) * 8 + 1, 0, 0, kIncr);
  t->wstrb[0] = t->beats[0].lanes;
  queue_txn(t);
  drain(400);
}

// a full-width burst moves one beat per cycle once it meets its slot, with or without vector traffic
void Bench::ph_sub_rate() {
  acfg_.p_rready = 1.0;
  acfg_.p_bready = 1.0;
  acfg_.p_wvalid = 1.0;
  acfg_.p_avalid = 1.0;
  for (int load = 0; load < 2; load++) {
    vcfg_ = VecCfg{};
    vcfg_.p_valid = load ? 1.0 : 0.0;
    for (int i = 0; i < 16; i++) {
      bool write = i & 1;
      int len = i < 8 ? 255 : int(rnd(64));
      uint64_t off = (rnd(kBytes) & ~0xfffULL) + (rnd(0x1000 - 8 * (len + 1)) & ~7ULL);
      auto t = make_txn(write, kBase + off, len, 3, kIncr);
      if (write)
        for (auto& st : t->wstrb) st = 0xff;
      queue_txn(t);
      drain(4000);
      uint64_t took = t->t_done - t->t_addr;
      uint64_t bound = uint64_t(len) + 1 + (write ? 16 : 12);
      if (took > bound)
        fail("%s burst of %d beats took %llu cycles, bound %llu", write ? "write" : "read", len + 1,
             (unsigned long long)took, (unsigned long long)bound);
    }
  }
  acfg_ = AxiCfg{};
}

void Bench::ph_decerr() {
  vcfg_ = VecCfg{};
  vcfg_.p_valid = 0.5;
  static const uint64_t addrs[] = {kBase - 8, kBase + kBytes, 0, 0xff00000000ULL, kBase + kBytes * 2 + 64,
                                   kBase - 0x1000};
  for (uint64_t a : addrs)
    for (int write = 0; write < 2; write++) {
      queue_txn(make_txn(write, a, int(rnd(16)), 3, kIncr));
      queue_txn(make_txn(write, a, 0, int(rnd(4)), kFixed));
      queue_txn(random_txn(false));
    }
  drain(20000);
}

void Bench::ph_reset() {
  vcfg_ = VecCfg{};
  vcfg_.p_valid = 0.6;
  vcfg_.hot_words = 2;
  vcfg_.p_hot = 0.7;
  acfg_ = AxiCfg{};
  for (int iter = 0; iter < 40; iter++) {
    int run = 30 + int(rnd(400));
    for (int i = 0; i < run; i++) {
      if (ar_q_.size() + aw_q_.size() < 2) queue_txn(random_txn(chance(0.5)));
      step();
    }
    reset(1 + int(rnd(4)));

    // first cycle after reset: every port takes a request
    double p = vcfg_.p_valid;
    vcfg_.p_valid = 0;
    for (int b = 0; b < kBanks; b++) {
      int addr;
      do addr = int(rnd(kWords));
      while (model_.word_unsure(uint32_t(addr) * 8 + b));
      bool we = chance(0.5);
      bool full = chance(0.5);
      directed_[b] = {true, we, addr, rng_(), uint8_t(we ? (full ? 0xff : 0x3c) : 0), we && !full};
    }
    uint64_t off;
    do off = rnd(kBytes) & ~7ULL;
    while (model_.word_unsure(uint32_t(off >> 3)));
    queue_txn(make_txn(false, kBase + off, 0, 3, kIncr));
    ar_shown_ = true;
    auto w = make_txn(true, kBase + (rnd(kBytes) & ~7ULL), 0, 3, kIncr);
    queue_txn(w);
    aw_shown_ = true;
    drive();
    top_->clk = 0;
    top_->eval();
    for (int b = 0; b < kBanks; b++)
      if (!top_->ready[b]) fail("bank %d not ready in the first cycle after reset", b);
    if (!top_->arready || !top_->awready) fail("AXI address channels not ready in the first cycle after reset");
    sample();
    top_->clk = 1;
    top_->eval();
    now_++;
    drain(2000);
    resync();
    drain(2000);
    vcfg_.p_valid = p;
  }
}

void Bench::ph_final_compare() {
  drain(2000);
  int bad = 0;
  for (int b = 0; b < kBanks; b++)
    for (int a = 0; a < kWords; a++) {
      bool ecc_ok;
      uint64_t got = peek(b, a, &ecc_ok);
      uint32_t sel = uint32_t(a) * 8 + b;
      if (!ecc_ok && bad++ < 5) fail("bank %d word %d stored check bits wrong", b, a);
      for (int i = 0; i < 8; i++) {
        uint8_t g = uint8_t(got >> (8 * i));
        if (g != model_.mem[sel * 8 + i] && bad++ < 5)
          fail("bank %d word %d byte %d is %02x, model %02x", b, a, i, g, model_.mem[sel * 8 + i]);
      }
    }
  if (!model_.unsure.empty()) fail("unresolved bytes remain");
}

int Bench::run() {
  for (int b = 0; b < kBanks; b++) last_post_[b] = -100;
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
  init_scopes();
  {
    svSetScope(scope_[0]);
    std::printf("seed %llu macro scope %s\n", (unsigned long long)seed_, svGetNameFromScope(scope_[0]));
  }

  // a code self-check: distinct odd-weight columns and equal row weights
  {
    std::set<uint8_t> cols(hsiao.col, hsiao.col + 64);
    int rows[8] = {};
    for (int i = 0; i < 64; i++)
      for (int r = 0; r < 8; r++) rows[r] += (hsiao.col[i] >> r) & 1;
    bool ok = cols.size() == 64;
    for (int r = 0; r < 8; r++) ok = ok && rows[r] == 26;
    if (!ok) fail("reference code table is malformed");
  }

  in_reset_ = true;
  cycles(4);
  // random contents with correct check bits, loaded behind the design's back
  for (int b = 0; b < kBanks; b++)
    for (int a = 0; a < kWords; a++) {
      uint64_t d = rng_();
      poke(b, a, d);
      uint32_t sel = uint32_t(a) * 8 + b;
      for (int i = 0; i < 8; i++) model_.mem[sel * 8 + i] = uint8_t(d >> (8 * i));
    }
  in_reset_ = false;
  slot_base_ = now_;

  phase("vector random", &Bench::ph_vector_random);
  phase("axi sweep", &Bench::ph_axi_sweep);
  phase("mixed same-word", &Bench::ph_mixed_hot);
  phase("ecc injection", &Bench::ph_ecc);
  phase("decerr", &Bench::ph_decerr);
  phase("subordinate rate", &Bench::ph_sub_rate);
  phase("reset under traffic", &Bench::ph_reset);
  phase("final memory compare", &Bench::ph_final_compare);

  bool cov_ok = cov_vec_in_sub_rmw_ && cov_vec_read_in_sub_rmw_ && cov_post_ && cov_held_after_sub_;
  std::printf("seed %llu coverage: vector write inside sub rmw %llu, vector read inside sub rmw %llu, "
              "vector write in the slot %llu, held-word write after a sub write %llu\n",
              (unsigned long long)seed_, (unsigned long long)cov_vec_in_sub_rmw_,
              (unsigned long long)cov_vec_read_in_sub_rmw_, (unsigned long long)cov_post_,
              (unsigned long long)cov_held_after_sub_);
  std::printf("seed %llu burst start slot offsets (read/write):", (unsigned long long)seed_);
  for (int k = 0; k < 8; k++) {
    std::printf(" %d:%llu/%llu", k, (unsigned long long)cov_start_[0][k], (unsigned long long)cov_start_[1][k]);
    cov_ok = cov_ok && cov_start_[0][k] && cov_start_[1][k];
  }
  std::printf("\n");
  if (!cov_ok) {
    std::printf("ERROR: same-word interleavings not covered\n");
    failed_++;
  } else {
    passed_++;
  }
  std::printf("seed %llu stats: %llu vector accepts, stalls %llu in slot, %llu after a write in the slot and %llu "
              "for held words, %llu axi reads, "
              "%llu axi writes, worst subordinate slot wait %d cycles\n",
              (unsigned long long)seed_, (unsigned long long)vec_accepts_, (unsigned long long)vec_stalls_slot_,
              (unsigned long long)vec_stalls_post_, (unsigned long long)vec_stalls_held_,
              (unsigned long long)axi_reads_done_,
              (unsigned long long)axi_writes_done_, max_sub_wait_);
  top_->final();
  if (errors_ > 20) std::printf("seed %llu: %d errors, first 20 shown\n", (unsigned long long)seed_, errors_);
  std::printf("test-tcm seed %llu: %d passed, %d failed\n", (unsigned long long)seed_, passed_, failed_);
  return failed_;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 10);
  Bench bench(seed);
  int failed = bench.run();
  return failed ? 1 : 0;
}
