#include <cinttypes>
#include <cstdarg>
#include <cstring>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_dispatch.h"
#include "dispatch_model.h"
#include "verilated.h"

using namespace dispatch_model;

namespace {

// encoders
uint32_t opv(unsigned f6, unsigned f3, unsigned vd, unsigned vs1, unsigned vs2, unsigned vm) {
  return f6 << 26 | vm << 25 | vs2 << 20 | vs1 << 15 | f3 << 12 | vd << 7 | 0x57;
}
uint32_t vsetvli(unsigned rd, unsigned rs1, unsigned zimm) {
  return (zimm & 0x7ff) << 20 | rs1 << 15 | 7u << 12 | rd << 7 | 0x57;
}
uint32_t vsetivli(unsigned rd, unsigned uimm, unsigned zimm) {
  return 3u << 30 | (zimm & 0x3ff) << 20 | uimm << 15 | 7u << 12 | rd << 7 | 0x57;
}
uint32_t vsetvl(unsigned rd, unsigned rs1, unsigned rs2) {
  return 0x40u << 25 | rs2 << 20 | rs1 << 15 | 7u << 12 | rd << 7 | 0x57;
}
uint32_t vmem(bool store, unsigned nf, unsigned mop, unsigned vm, unsigned umop, unsigned rs1,
              unsigned width, unsigned vd) {
  return nf << 29 | mop << 26 | vm << 25 | umop << 20 | rs1 << 15 | width << 12 | vd << 7 |
         (store ? 0x27u : 0x07u);
}
uint32_t csr_insn(unsigned f3, unsigned csr, unsigned rs1, unsigned rd) {
  return csr << 20 | rs1 << 15 | f3 << 12 | rd << 7 | 0x73;
}
unsigned vt(unsigned sew, int lmul_log2, bool ta = false, bool ma = false) {
  unsigned vsew = sew == 8 ? 0 : sew == 16 ? 1 : sew == 32 ? 2 : 3;
  return (ma ? 0x80 : 0) | (ta ? 0x40 : 0) | vsew << 3 | ((unsigned)lmul_log2 & 7);
}
unsigned pack_vtype(const Vtype& v) {
  if (v.vill) return 0x80;
  return v.vma << 6 | v.vta << 5 | v.vsew << 3 | v.vlmul;
}

struct Out {
  unsigned id;
  uint32_t bits;
  bool illegal;
  unsigned unit, func, vtype, vl, vstart, vxrm, frm;
  uint64_t rs1, rs2;
  bool use_scalar;
  Group src1, src2, src3, dst;
  bool mask_src, mask_dst, wide_dst, wide_src2, narrow_dst;
  unsigned ext_log2, nops, rd_kind, rd, mem_mode, mem_eew, idx_eew, nf, csr, new_vl, new_vtype;
};

Group unpack_grp(unsigned v) {
  Group g;
  g.whole = v & 1;
  g.shift = (v >> 1) & 3;
  g.count = (v >> 3) & 31;
  g.base = (v >> 8) & 63;
  g.valid = (v >> 14) & 1;
  return g;
}

struct Issued {
  uint64_t seq;
  uint32_t bits;
  uint64_t rs1, rs2;
  unsigned frm;
  unsigned id;
  bool kill = false;
  bool manual = false;
};

struct WindowEntry {
  uint64_t seq;
  Out insn;
  int age = 0;
};

struct Hand {
  int illegal = -1;      // expected illegal flag, -1 unchecked
  int vstart = -1;
  int vtype = -1;
  int vl = -1;
  int vxrm = -1;
  int64_t rs1 = -1;
  int new_vl = -1;
  int new_vtype = -1;
  int nops = -1;
};

class Bench {
 public:
  Bench(uint32_t seed, int argc, char** argv) : rng_(seed) {
    ctx_ = new VerilatedContext;
    ctx_->commandArgs(argc, argv);
    top_ = new Vtb_dispatch(ctx_);
  }
  ~Bench() {
    top_->final();
#if VM_COVERAGE
    const char* path = ctx_->commandArgsPlusMatch("coverage=");
    if (path && *path) ctx_->coveragep()->write(path + std::strlen("+coverage="));
#endif
    delete top_;
    delete ctx_;
  }

  int errors = 0;
  int checked = 0;
  int legal_seen = 0;
  int illegal_seen = 0;
  uint64_t cycles = 0;
  std::map<std::string, int> names_seen;

  // knobs
  int ready_pct = 80;
  int commit_delay_max = 3;
  int retire_delay_max = 3;
  int fault_pct = 0;
  int vxsat_pct = 10;
  int kill_pct = 0;
  int same_cycle_pct = 30;
  bool auto_commit = true;
  bool trace = false;

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    ++errors;
    if (errors > 30) return;
    va_list ap;
    va_start(ap, fmt);
    std::printf("ERROR @%" PRIu64 ": ", cycles);
    std::vprintf(fmt, ap);
    std::printf("\n");
    va_end(ap);
  }

  // reset from any state; the bench forgets everything in flight
  void reset() {
    to_issue_.clear();
    to_commit_.clear();
    manual_pending_.clear();
    expected_order_.clear();
    inflight_.clear();
    window_.clear();
    held_.clear();
    csr_pending_.clear();
    spec_ = State();
    arch_ = State();
    seen_current_ = false;
    flush_pending_ = -1;
    top_->i_rst_n = 0;
    clear_inputs();
    top_->i_issue_valid = 1;
    top_->i_commit_valid = 1;
    for (int i = 0; i < 3; ++i) {
      top_->eval();
      if (top_->o_issue_ready) error("issue ready during reset");
      tick_raw();
      if (top_->o_insn_valid || top_->o_busy) error("valid or busy after a reset edge");
    }
    clear_inputs();
    top_->i_rst_n = 1;
    top_->eval();
    if (!top_->o_issue_ready) error("issue not ready in the first cycle after reset");
  }

  // queue an instruction; returns its sequence number
  uint64_t issue(uint32_t bits, uint64_t rs1 = 0, uint64_t rs2 = 0, unsigned frm = 0,
                 const Hand& hand = Hand()) {
    Issued is;
    is.seq = next_seq_++;
    is.bits = bits;
    is.rs1 = rs1;
    is.rs2 = rs2;
    is.frm = frm;
    to_issue_.push_back(is);
    if (hand.illegal >= 0 || hand.vstart >= 0 || hand.vtype >= 0 || hand.vl >= 0 ||
        hand.vxrm >= 0 || hand.rs1 >= 0 || hand.new_vl >= 0 || hand.new_vtype >= 0 ||
        hand.nops >= 0)
      hands_[is.seq] = hand;
    return is.seq;
  }

  void fault_on(uint64_t seq, unsigned elem) { faults_[seq] = elem; }
  void vxsat_on(uint64_t seq) { vxsat_seqs_.insert(seq); }
  void trim_on(uint64_t seq, unsigned vl) { trims_[seq] = vl; }

  // manual commit control for buffer tests
  bool issue_now(uint32_t bits, unsigned& id) {
    check_held();
    top_->i_issue_valid = 1;
    top_->i_issue_insn = bits;
    top_->i_issue_rs1 = 0;
    top_->i_issue_rs2 = 0;
    top_->i_issue_frm = 0;
    top_->i_issue_id = next_id_;
    top_->eval();
    bool ok = top_->o_issue_ready;
    if (ok) {
      Issued is;
      is.seq = next_seq_++;
      is.bits = bits;
      is.id = next_id_;
      is.rs1 = 0;
      is.rs2 = 0;
      is.frm = 0;
      is.manual = true;
      inflight_[is.id] = is;
      held_[is.seq] = (bits & 0x7f) == 0x27;
      manual_pending_.push_back(is);
      id = next_id_;
      next_id_ = (next_id_ + 1) & 31;
    }
    tick_raw();
    top_->i_issue_valid = 0;
    return ok;
  }

  void commit_now(unsigned id, bool kill) {
    check_held();
    top_->i_commit_valid = 1;
    top_->i_commit_id = id;
    top_->i_commit_kill = kill;
    while (!manual_pending_.empty() && manual_pending_.front().id != id) {
      error("manual commit out of order");
      manual_pending_.pop_front();
    }
    if (!manual_pending_.empty()) {
      if (kill) {
        for (const Issued& is : manual_pending_) {
          inflight_.erase(is.id);
          held_.erase(is.seq);
        }
        manual_pending_.clear();
      } else {
        expected_order_.push_back(manual_pending_.front().seq);
        manual_pending_.pop_front();
      }
    }
    tick_raw();
    top_->i_commit_valid = 0;
  }

  // a commit the core should never send: the buffer drops it, and its assertions must hold
  bool stray_commit(unsigned id) {
    const int limit = ctx_->errorLimit();
    const int count = ctx_->errorCount();
    ctx_->errorLimit(count + 1000);
    top_->i_commit_valid = 1;
    top_->i_commit_id = id;
    top_->i_commit_kill = 1;
    tick_raw();
    top_->i_commit_valid = 0;
    tick_raw();
    const bool flagged = ctx_->errorCount() > count;
    ctx_->errorCount(count);
    ctx_->gotError(false);
    ctx_->errorLimit(limit);
    return flagged;
  }

  bool issue_ready() {
    top_->eval();
    return top_->o_issue_ready;
  }

  // run until every queued instruction went through and the window drained
  bool drain(int limit = 20000) {
    for (int i = 0; i < limit; ++i) {
      if (to_issue_.empty() && to_commit_.empty() && expected_order_.empty() &&
          window_.empty() && !top_->o_busy && flush_pending_ < 0 && manual_pending_.empty())
        return true;
      tick();
    }
    error("drain timed out (issue %zu commit %zu order %zu window %zu)", to_issue_.size(),
          to_commit_.size(), expected_order_.size(), window_.size());
    return false;
  }

  void idle(int n) {
    for (int i = 0; i < n; ++i) tick();
  }

  Vtb_dispatch* top() { return top_; }
  const State& arch() const { return arch_; }
  std::mt19937& rng() { return rng_; }
  unsigned rand(unsigned n) { return n ? rng_() % n : 0; }
  bool chance(int pct) { return (int)(rng_() % 100) < pct; }

 private:
  VerilatedContext* ctx_;
  Vtb_dispatch* top_;
  std::mt19937 rng_;
  uint64_t next_seq_ = 1;
  unsigned next_id_ = 0;
  std::deque<Issued> to_issue_;
  std::deque<std::pair<int, Issued>> to_commit_;  // delay, instruction
  std::deque<Issued> manual_pending_;
  std::deque<uint64_t> expected_order_;           // committed, not yet dispatched
  std::map<unsigned, Issued> inflight_;           // by id
  std::map<uint64_t, Hand> hands_;
  std::map<uint64_t, unsigned> faults_;
  std::map<uint64_t, unsigned> trims_;
  std::set<uint64_t> vxsat_seqs_;
  std::map<uint64_t, std::pair<unsigned, uint64_t>> csr_pending_;
  std::map<uint64_t, bool> held_;                 // in the buffer, decode or output, by seq
  std::deque<WindowEntry> window_;
  State spec_;
  State arch_;
  bool seen_current_ = false;
  int flush_pending_ = -1;
  bool csr_retire_ = false;

  void clear_inputs() {
    top_->i_issue_valid = 0;
    top_->i_commit_valid = 0;
    top_->i_insn_ready = 0;
    top_->i_retire_valid = 0;
    top_->i_retire_set_vl = 0;
    top_->i_retire_vtype = 0;
    top_->i_retire_vl = 0;
    top_->i_retire_vstart = 0;
    top_->i_retire_vxsat = 0;
    top_->i_flush = 0;
    top_->i_window_empty = 1;
  }

  void tick_raw() {
    top_->i_clk = 0;
    top_->eval();
    sample_and_check();
    top_->i_clk = 1;
    top_->eval();
    ++cycles;
    top_->i_clk = 0;
    top_->eval();
    clear_pulses();
  }

  void clear_pulses() {
    top_->i_retire_valid = 0;
    top_->i_retire_set_vl = 0;
    top_->i_retire_vxsat = 0;
    top_->i_flush = 0;
  }

  // o_busy and o_ibuf_store against the instructions the bench knows to be held
  void check_held() {
    if (!top_->i_rst_n) return;
    bool store = false;
    for (const auto& h : held_) store = store || h.second;
    if (top_->o_busy != !held_.empty())
      error("o_busy %d with %zu instructions held", top_->o_busy, held_.size());
    if (top_->o_ibuf_store != store) error("o_ibuf_store %d, expected %d", top_->o_ibuf_store, store);
  }

  Out read_out() {
    Out o;
    o.id = top_->o_id;
    o.bits = top_->o_bits;
    o.illegal = top_->o_illegal;
    o.unit = top_->o_unit;
    o.func = top_->o_func;
    o.vtype = top_->o_vtype;
    o.vl = top_->o_vl;
    o.vstart = top_->o_vstart;
    o.vxrm = top_->o_vxrm;
    o.frm = top_->o_frm;
    o.rs1 = top_->o_rs1;
    o.rs2 = top_->o_rs2;
    o.use_scalar = top_->o_use_scalar;
    o.src1 = unpack_grp(top_->o_src1);
    o.src2 = unpack_grp(top_->o_src2);
    o.src3 = unpack_grp(top_->o_src3);
    o.dst = unpack_grp(top_->o_dst);
    o.mask_src = top_->o_mask_src;
    o.mask_dst = top_->o_mask_dst;
    o.wide_dst = top_->o_wide_dst;
    o.wide_src2 = top_->o_wide_src2;
    o.narrow_dst = top_->o_narrow_dst;
    o.ext_log2 = top_->o_ext_log2;
    o.nops = top_->o_nops;
    o.rd_kind = top_->o_rd_kind;
    o.rd = top_->o_rd;
    o.mem_mode = top_->o_mem_mode;
    o.mem_eew = top_->o_mem_eew;
    o.idx_eew = top_->o_idx_eew;
    o.nf = top_->o_nf;
    o.csr = top_->o_csr;
    o.new_vl = top_->o_new_vl;
    o.new_vtype = top_->o_new_vtype;
    return o;
  }

  void cmp(const char* what, uint64_t got, uint64_t want, const Out& o, const Expect& e) {
    if (got != want)
      error("%s: got 0x%" PRIx64 " want 0x%" PRIx64 " (insn %08x %s vtype %02x vl %u vstart %u)",
            what, got, want, o.bits, e.name.c_str(), o.vtype, o.vl, o.vstart);
  }

  void cmp_grp(const char* what, const Group& g, const Group& w, const Out& o, const Expect& e) {
    if (g.valid != w.valid || (w.valid && (g.base != w.base || g.count != w.count ||
                                           g.shift != w.shift || g.whole != w.whole)))
      error("%s: got v%d b%u c%u s%u w%d want v%d b%u c%u s%u w%d (insn %08x %s vtype %02x)",
            what, g.valid, g.base, g.count, g.shift, g.whole, w.valid, w.base, w.count, w.shift,
            w.whole, o.bits, e.name.c_str(), o.vtype);
  }

  void check_insn(const Out& o, const Issued& is) {
    ++checked;
    if (trace) std::printf("%" PRIu64 " dispatch id %u seq %" PRIu64 " %08x vstart %u vl %u vtype %02x ill %d\n", cycles, o.id, is.seq, o.bits, o.vstart, o.vl, o.vtype, o.illegal);
    Expect e = decode(is.bits, is.rs1, is.rs2, is.frm, spec_);
    cmp("bits", o.bits, is.bits, o, e);
    cmp("illegal", o.illegal, e.illegal, o, e);
    cmp("vtype stamp", o.vtype, pack_vtype(spec_.vtype), o, e);
    cmp("vl stamp", o.vl, spec_.vl, o, e);
    cmp("vstart stamp", o.vstart, spec_.vstart, o, e);
    cmp("vxrm stamp", o.vxrm, spec_.vxrm, o, e);
    cmp("frm", o.frm, is.frm, o, e);
    if (e.illegal) {
      ++illegal_seen;
      cmp("illegal unit", o.unit, kNone, o, e);
      cmp("illegal nops", o.nops, 0, o, e);
    } else {
      ++legal_seen;
      ++names_seen[e.name];
      cmp("unit", o.unit, e.unit, o, e);
      cmp("func", o.func, e.func, o, e);
      cmp("rd_kind", o.rd_kind, e.rd_kind, o, e);
      if (e.rd_kind) cmp("rd", o.rd, e.rd, o, e);
      if (!e.is_vset && !e.is_csr) {
        cmp("nops", o.nops, e.nops, o, e);
        cmp("mask_src", o.mask_src, e.mask_src, o, e);
        cmp("mask_dst", o.mask_dst, e.mask_dst, o, e);
        cmp("wide_dst", o.wide_dst, e.wide_dst, o, e);
        cmp("wide_src2", o.wide_src2, e.wide_src2, o, e);
        cmp("narrow_dst", o.narrow_dst, e.narrow_dst, o, e);
        cmp("ext_log2", o.ext_log2, e.ext_log2, o, e);
        cmp("use_scalar", o.use_scalar, e.use_scalar, o, e);
        cmp_grp("src1", o.src1, e.src1, o, e);
        cmp_grp("src2", o.src2, e.src2, o, e);
        cmp_grp("src3", o.src3, e.src3, o, e);
        cmp_grp("dst", o.dst, e.dst, o, e);
      }
      if (e.check_rs1) cmp("rs1", o.rs1, e.rs1, o, e);
      if (e.is_mem) {
        cmp("mem_mode", o.mem_mode, e.mem_mode, o, e);
        cmp("mem_eew", o.mem_eew, e.mem_eew, o, e);
        cmp("idx_eew", o.idx_eew, e.idx_eew, o, e);
        cmp("nf", o.nf, e.nf, o, e);
        if (e.mem_mode == MM_STRIDE) cmp("rs2", o.rs2, is.rs2, o, e);
      }
      if (e.is_vset) {
        cmp("new_vl", o.new_vl, e.new_vl, o, e);
        cmp("new_vtype", o.new_vtype, pack_vtype(e.new_vtype), o, e);
        cmp("nops", o.nops, 0, o, e);
      }
      if (e.is_csr) {
        cmp("csr", o.csr, e.csr, o, e);
        cmp("csr read", o.rs1, csr_read(e.csr, arch_), o, e);
      }
    }
    auto h = hands_.find(is.seq);
    if (h != hands_.end()) {
      const Hand& hd = h->second;
      if (hd.illegal >= 0) cmp("hand illegal", o.illegal, hd.illegal, o, e);
      if (hd.vstart >= 0) cmp("hand vstart", o.vstart, hd.vstart, o, e);
      if (hd.vtype >= 0) cmp("hand vtype", o.vtype, hd.vtype, o, e);
      if (hd.vl >= 0) cmp("hand vl", o.vl, hd.vl, o, e);
      if (hd.vxrm >= 0) cmp("hand vxrm", o.vxrm, hd.vxrm, o, e);
      if (hd.rs1 >= 0) cmp("hand rs1", o.rs1, (uint64_t)hd.rs1, o, e);
      if (hd.new_vl >= 0) cmp("hand new_vl", o.new_vl, hd.new_vl, o, e);
      if (hd.new_vtype >= 0) cmp("hand new_vtype", o.new_vtype, hd.new_vtype, o, e);
      if (hd.nops >= 0) cmp("hand nops", o.nops, hd.nops, o, e);
      hands_.erase(h);
    }

    // speculative state after this instruction
    if (e.illegal) {
      spec_.vstart = 0;
    } else if (e.is_vset) {
      spec_.vtype = e.new_vtype;
      spec_.vl = e.new_vl;
      spec_.vstart = 0;
    } else if (e.is_csr) {
      // the write reaches the architectural copy when the access retires
      if (e.csr_write) {
        const uint64_t old = csr_read(e.csr, arch_);
        uint64_t v = e.csr_operand;
        if (e.func == CSR_RS) v = old | v;
        if (e.func == CSR_RC) v = old & ~v;
        State tmp = arch_;
        csr_write(e.csr, v, tmp);
        spec_.vstart = tmp.vstart;
        spec_.vxrm = tmp.vxrm;
        csr_pending_[is.seq] = {e.csr, v};
      }
    } else {
      spec_.vstart = 0;
    }
  }

  void sample_and_check() {
    if (!top_->i_rst_n) return;
    const bool flush = top_->i_flush;
    const bool insn_valid = top_->o_insn_valid;
    const bool insn_hs = insn_valid && top_->i_insn_ready && !flush;

    if (insn_valid && !seen_current_ && !flush) {
      Out o = read_out();
      auto it = inflight_.find(o.id);
      if (it == inflight_.end()) {
        error("dispatched unknown id %u (bits %08x)", o.id, o.bits);
      } else {
        if (expected_order_.empty() || expected_order_.front() != it->second.seq)
          error("dispatch order: id %u seq %" PRIu64 " not the oldest committed", o.id,
                it->second.seq);
        else
          expected_order_.pop_front();
        check_insn(o, it->second);
      }
      seen_current_ = true;
      current_ = o;
    }
    if (insn_hs) {
      WindowEntry we;
      auto it = inflight_.find(current_.id);
      we.seq = it != inflight_.end() ? it->second.seq : 0;
      we.insn = current_;
      window_.push_back(we);
      inflight_.erase(current_.id);
      held_.erase(we.seq);
      seen_current_ = false;
    }
  }

  Out current_{};

 public:
  // one clock with the automatic core and window models
  void tick() {
    check_held();
    // core: offer the next queued instruction
    if (!to_issue_.empty()) {
      Issued& is = to_issue_.front();
      top_->i_issue_valid = 1;
      top_->i_issue_insn = is.bits;
      top_->i_issue_rs1 = is.rs1;
      top_->i_issue_rs2 = is.rs2;
      top_->i_issue_frm = is.frm;
      top_->i_issue_id = next_id_;
    } else {
      top_->i_issue_valid = 0;
    }

    // core: commit in issue order; a kill also drops every younger uncommitted one
    top_->i_commit_valid = 0;
    top_->i_commit_kill = 0;
    bool killing = false;
    if (auto_commit && !to_commit_.empty()) {
      if (to_commit_.front().first <= 0) {
        const Issued& is = to_commit_.front().second;
        top_->i_commit_valid = 1;
        top_->i_commit_id = is.id;
        if (chance(kill_pct)) {
          top_->i_commit_kill = 1;
          killing = true;
          for (auto& c : to_commit_) {
            inflight_.erase(c.second.id);
            held_.erase(c.second.seq);
          }
          to_commit_.clear();
        } else {
          expected_order_.push_back(is.seq);
          to_commit_.pop_front();
        }
      }
      for (auto& c : to_commit_) --c.first;
    }

    // window: accept, retire, flush
    top_->i_insn_ready = chance(ready_pct) && flush_pending_ < 0;
    top_->i_window_empty = window_.empty();
    for (auto& we : window_) ++we.age;
    bool flush_now = false;
    if (flush_pending_ == 0) {
      flush_now = true;
      flush_pending_ = -1;
    } else if (flush_pending_ > 0) {
      --flush_pending_;
    } else if (!window_.empty() && window_.front().age > (int)rand(retire_delay_max + 1)) {
      retire_front(flush_now);
    }
    if (flush_now) do_flush();

    top_->eval();
    const bool issue_hs = top_->i_issue_valid && top_->o_issue_ready;
    const bool flush = top_->i_flush;
    // an instruction offered in the flush cycle is ignored, so the core offers it again
    if (issue_hs && !flush) {
      Issued is = to_issue_.front();
      to_issue_.pop_front();
      is.id = next_id_;
      next_id_ = (next_id_ + 1) & 31;
      if (killing) {
        // younger than the killed instruction, so it goes too
      } else if (auto_commit && to_commit_.empty() && !top_->i_commit_valid &&
                 chance(same_cycle_pct)) {
        // committed in the cycle it is issued
        inflight_[is.id] = is;
        held_[is.seq] = (is.bits & 0x7f) == 0x27;
        top_->i_commit_valid = 1;
        top_->i_commit_id = is.id;
        top_->i_commit_kill = 0;
        if (chance(kill_pct)) {
          top_->i_commit_kill = 1;
          inflight_.erase(is.id);
          held_.erase(is.seq);
        } else {
          expected_order_.push_back(is.seq);
        }
      } else {
        inflight_[is.id] = is;
        held_[is.seq] = (is.bits & 0x7f) == 0x27;
        to_commit_.push_back({(int)rand(commit_delay_max + 1), is});
      }
    }
    tick_raw();
  }

 private:
  void retire_front(bool& flush_now) {
    WindowEntry we = window_.front();
    window_.pop_front();
    const Out& o = we.insn;
    top_->i_retire_valid = 1;
    top_->i_retire_set_vl = 0;
    top_->i_retire_vstart = 0;
    top_->i_retire_vxsat = 0;
    bool fault = false;
    unsigned vstart = 0;
    const bool is_csr = (o.bits & 0x7f) == 0x73 && !o.illegal;
    if (o.illegal) {
      fault = true;
      vstart = o.vstart;
    } else if (faults_.count(we.seq)) {
      fault = true;
      vstart = faults_[we.seq];
    } else if (o.unit == kLd && fault_pct && chance(fault_pct) && o.vl > 0) {
      fault = true;
      vstart = rand(o.vl);
    }
    if (o.unit == kCsr && !is_csr) {
      top_->i_retire_set_vl = 1;
      top_->i_retire_vtype = o.new_vtype;
      top_->i_retire_vl = o.new_vl;
    }
    if (!fault && o.mem_mode == MM_FOF && o.unit == kLd) {
      unsigned trim = o.vl;
      if (trims_.count(we.seq)) trim = trims_[we.seq];
      else if (o.vl > 1 && chance(50)) trim = 1 + rand(o.vl - 1);
      if (trim != o.vl) {
        top_->i_retire_set_vl = 1;
        top_->i_retire_vtype = o.vtype;
        top_->i_retire_vl = trim;
      }
    }
    if (!fault && (vxsat_seqs_.count(we.seq) || (o.unit == kAlu && chance(vxsat_pct))))
      top_->i_retire_vxsat = 1;
    top_->i_retire_vstart = vstart;

    if (trace) std::printf("%" PRIu64 " retire %08x fault %d vstart %u set_vl %d vl %u csr %d\n", cycles, o.bits, fault, vstart, top_->i_retire_set_vl, top_->i_retire_vl, is_csr);
    // architectural model
    if (is_csr && csr_pending_.count(we.seq)) {
      csr_write(csr_pending_[we.seq].first, csr_pending_[we.seq].second, arch_);
      csr_pending_.erase(we.seq);
    }
    if (!is_csr) arch_.vstart = vstart;
    if (top_->i_retire_set_vl) {
      arch_.vl = top_->i_retire_vl;
      arch_.vtype = unpack_vtype(top_->i_retire_vtype);
    }
    if (top_->i_retire_vxsat) arch_.vxsat = true;
    if (!fault && o.mem_mode == MM_FOF && o.unit == kLd) spec_.vl = arch_.vl;

    if (fault) {
      const int delay = (int)rand(3);
      if (delay == 0) flush_now = true;
      else flush_pending_ = delay - 1;
    }
  }

  static Vtype unpack_vtype(unsigned v) {
    Vtype t;
    t.vill = (v >> 7) & 1;
    t.vma = (v >> 6) & 1;
    t.vta = (v >> 5) & 1;
    t.vsew = (v >> 3) & 3;
    t.vlmul = v & 7;
    if (t.vill) t = Vtype();
    return t;
  }

  void do_flush() {
    held_.clear();
    if (trace) std::printf("%" PRIu64 " flush arch vstart %u vl %u\n", cycles, arch_.vstart, arch_.vl);
    top_->i_flush = 1;
    window_.clear();
    spec_.vtype = arch_.vtype;
    spec_.vl = arch_.vl;
    spec_.vstart = arch_.vstart;
    spec_.vxrm = arch_.vxrm;
    // the core drops what it issued after the faulting instruction
    for (auto& c : to_commit_) inflight_.erase(c.second.id);
    to_commit_.clear();
    for (uint64_t s : expected_order_) {
      for (auto it = inflight_.begin(); it != inflight_.end(); ++it)
        if (it->second.seq == s) {
          inflight_.erase(it);
          break;
        }
    }
    expected_order_.clear();
    seen_current_ = false;
  }
};

// random instruction words with a bias towards legal encodings
struct Gen {
  Bench& b;
  unsigned reg() {
    static const unsigned pool[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 16, 17, 24, 28, 30, 31};
    if (b.chance(40)) return 8 * b.rand(4);
    return b.chance(80) ? pool[b.rand(sizeof(pool) / sizeof(pool[0]))] : b.rand(32);
  }
  unsigned vtypei() {
    static const int lmuls[] = {0, 1, 2, 3, -1, -2, -3, 0, 0, 1};
    unsigned sew = b.chance(50) ? 32u << b.rand(2) : 8u << b.rand(4);
    unsigned v = vt(sew, lmuls[b.rand(7)], b.chance(50), b.chance(50));
    if (b.chance(5)) v |= 1u << (8 + b.rand(3));
    if (b.chance(3)) v = b.rand(2048);
    return v;
  }
  uint64_t scalar() {
    switch (b.rand(4)) {
      case 0: return b.rand(40);
      case 1: return b.rand(600);
      case 2: return 0xffffffff00000000ull | b.rng()();
      default: return ((uint64_t)b.rng()() << 32) | b.rng()();
    }
  }
  uint32_t opv_word() {
    unsigned f3 = b.rand(7);
    unsigned f6 = b.rand(64);
    if (b.chance(30)) {
      // unary groups select the operation with vs1 or vs2
      static const unsigned f6s[] = {0x10, 0x12, 0x13, 0x14, 0x17};
      static const unsigned f3s[] = {1, 2, 5, 6};
      f6 = f6s[b.rand(5)];
      f3 = f3s[b.rand(4)];
      const unsigned code = b.chance(80) ? b.rand(24) : b.rand(32);
      return opv(f6, f3, reg(), code, b.chance(50) ? 0 : reg(), b.chance(70));
    }
    unsigned vs1 = reg();
    unsigned vs2 = reg();
    if (b.chance(20)) vs1 = b.rand(24);
    if (b.chance(15)) vs2 = 0;
    return opv(f6, f3, reg(), vs1, vs2, b.chance(70));
  }
  uint32_t mem_word() {
    static const unsigned widths[] = {0, 5, 6, 7, 0, 5, 6, 7, 1, 2};
    static const unsigned umops[] = {0, 0, 0, 8, 11, 16};
    bool store = b.chance(40);
    unsigned nf = b.chance(60) ? 0 : b.rand(8);
    unsigned mop = b.rand(4);
    unsigned umop = mop == 0 ? (b.chance(90) ? umops[b.rand(6)] : b.rand(32)) : reg();
    uint32_t w = vmem(store, nf, mop, b.chance(70), umop, b.rand(32), widths[b.rand(10)], reg());
    if (b.chance(3)) w |= 1u << 28;
    return w;
  }
  uint32_t cfg_word() {
    switch (b.rand(3)) {
      case 0: return vsetvli(b.rand(3), b.rand(3), vtypei());
      case 1: return vsetivli(b.rand(3), b.rand(32), vtypei());
      default: {
        uint32_t w = vsetvl(b.rand(3), b.rand(3), 5);
        if (b.chance(5)) w |= 1u << (25 + b.rand(6));
        return w;
      }
    }
  }
  uint32_t csr_word() {
    static const unsigned csrs[] = {0x008, 0x009, 0x00a, 0x00f, 0xc20, 0xc21, 0xc22, 0x001, 0x00b};
    unsigned f3 = b.chance(90) ? (1 + b.rand(3)) + (b.chance(40) ? 4 : 0) : b.rand(8);
    unsigned rs1 = b.chance(50) ? 0 : b.rand(32);
    return csr_insn(f3, csrs[b.rand(9)], rs1, b.rand(32));
  }
};

unsigned frm_random(Bench& b) { return b.chance(95) ? b.rand(5) : 5 + b.rand(3); }

// directed legality cases: vtype, AVL, vstart, instruction, frm and the expected flag
struct Case {
  const char* what;
  unsigned vtypei;
  unsigned avl;
  unsigned vstart;
  uint32_t bits;
  uint64_t rs1;
  unsigned frm;
  int illegal;
};

std::vector<Case> legality_cases() {
  const unsigned IVV = 0, FVV = 1, MVV = 2, IVI = 3, IVX = 4, FVF = 5, MVX = 6;
  (void)IVX;
  (void)MVX;
  std::vector<Case> c;
  // reserved encodings
  c.push_back({"opivv funct6 000001 reserved", vt(32, 0), 8, 0, opv(0x01, IVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vsub.vi reserved", vt(32, 0), 8, 0, opv(0x02, IVI, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vadc unmasked reserved", vt(32, 0), 8, 0, opv(0x10, IVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vmv.v.v with vs2 set reserved", vt(32, 0), 8, 0, opv(0x17, IVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vmv.x.s masked reserved", vt(32, 0), 8, 0, opv(0x10, MVV, 2, 0, 6, 0), 0, 0, 1});
  c.push_back({"vmv3r reserved count", vt(32, 0), 8, 0, opv(0x27, IVI, 4, 2, 8, 1), 0, 0, 1});
  c.push_back({"vle with mew", vt(32, 0), 8, 0, vmem(false, 0, 0, 1, 0, 1, 6, 4) | 1u << 28, 0, 0, 1});
  c.push_back({"vle scalar width", vt(32, 0), 8, 0, vmem(false, 0, 0, 1, 0, 1, 2, 4), 0, 0, 1});
  c.push_back({"vse fault-only-first reserved", vt(32, 0), 8, 0, vmem(true, 0, 0, 1, 16, 1, 6, 4), 0, 0, 1});
  c.push_back({"vs2r with width e32 reserved", vt(32, 0), 8, 0, vmem(true, 1, 0, 1, 8, 1, 6, 4), 0, 0, 1});
  c.push_back({"vl3re8 reserved", vt(32, 0), 8, 0, vmem(false, 2, 0, 1, 8, 1, 0, 4), 0, 0, 1});
  c.push_back({"vlm with e16 reserved", vt(32, 0), 8, 0, vmem(false, 0, 0, 1, 11, 1, 5, 4), 0, 0, 1});
  c.push_back({"unknown lumop", vt(32, 0), 8, 0, vmem(false, 0, 0, 1, 3, 1, 6, 4), 0, 0, 1});
  c.push_back({"vfunary0 reserved code", vt(32, 0), 8, 0, opv(0x12, FVV, 2, 0x04, 6, 1), 0, 0, 1});
  // vill
  c.push_back({"vadd under vill", 0x100, 8, 0, opv(0x00, IVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vmv.x.s under vill", 0x100, 8, 0, opv(0x10, MVV, 2, 0, 6, 1), 0, 0, 1});
  c.push_back({"vl1re32 under vill", 0x100, 8, 0, vmem(false, 0, 0, 1, 8, 1, 6, 4), 0, 0, 0});
  c.push_back({"vs4r under vill", 0x100, 8, 0, vmem(true, 3, 0, 1, 8, 1, 0, 4), 0, 0, 0});
  c.push_back({"vmv2r under vill", 0x100, 8, 0, opv(0x27, IVI, 2, 1, 4, 1), 0, 0, 0});
  c.push_back({"vle8 under vill", 0x100, 8, 0, vmem(false, 0, 0, 1, 0, 1, 0, 4), 0, 0, 1});
  // FP element widths
  c.push_back({"vfadd at e16", vt(16, 0), 8, 0, opv(0x00, FVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vfadd at e8", vt(8, 0), 8, 0, opv(0x00, FVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vfadd at e32", vt(32, 0), 8, 0, opv(0x00, FVV, 2, 4, 6, 1), 0, 0, 0});
  c.push_back({"vfwadd at e32", vt(32, 0), 8, 0, opv(0x30, FVV, 2, 4, 6, 1), 0, 0, 0});
  c.push_back({"vfwadd at e64", vt(64, 0), 8, 0, opv(0x30, FVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vfwcvt.f.x at e16", vt(16, 0), 8, 0, opv(0x12, FVV, 2, 0x0b, 6, 1), 0, 0, 0});
  c.push_back({"vfwcvt.f.f at e16", vt(16, 0), 8, 0, opv(0x12, FVV, 2, 0x0c, 6, 1), 0, 0, 1});
  c.push_back({"vfncvt.x.f at e16", vt(16, 0), 8, 0, opv(0x12, FVV, 2, 0x11, 6, 1), 0, 0, 0});
  c.push_back({"vfncvt.f.x at e16", vt(16, 0), 8, 0, opv(0x12, FVV, 2, 0x13, 6, 1), 0, 0, 1});
  c.push_back({"vfmv.f.s at e16", vt(16, 0), 8, 0, opv(0x10, FVV, 2, 0, 6, 1), 0, 0, 1});
  // rounding mode
  c.push_back({"vfadd frm 5", vt(64, 0), 8, 0, opv(0x00, FVV, 2, 4, 6, 1), 0, 5, 1});
  c.push_back({"vfadd frm 7", vt(64, 0), 8, 0, opv(0x00, FVV, 2, 4, 6, 1), 0, 7, 1});
  c.push_back({"vfadd frm 4", vt(64, 0), 8, 0, opv(0x00, FVV, 2, 4, 6, 1), 0, 4, 0});
  c.push_back({"vfsgnj frm 6", vt(64, 0), 8, 0, opv(0x08, FVV, 2, 4, 6, 1), 0, 6, 1});
  c.push_back({"vadd frm 7 ignored", vt(64, 0), 8, 0, opv(0x00, IVV, 2, 4, 6, 1), 0, 7, 0});
  // alignment
  c.push_back({"vadd m2 vd odd", vt(32, 1), 8, 0, opv(0x00, IVV, 3, 4, 6, 1), 0, 0, 1});
  c.push_back({"vadd m4 vs2 misaligned", vt(32, 2), 8, 0, opv(0x00, IVV, 4, 8, 6, 1), 0, 0, 1});
  c.push_back({"vadd m8 aligned", vt(32, 3), 8, 0, opv(0x00, IVV, 8, 16, 24, 1), 0, 0, 0});
  c.push_back({"vwadd m2 vd needs 4", vt(16, 1), 8, 0, opv(0x31, MVV, 2, 8, 10, 1), 0, 0, 1});
  c.push_back({"vle64 e8 m1 emul 8 aligned", vt(8, 0), 8, 0, vmem(false, 0, 0, 1, 0, 1, 7, 8), 0, 0, 0});
  c.push_back({"vle64 e8 m1 emul 8 misaligned", vt(8, 0), 8, 0, vmem(false, 0, 0, 1, 0, 1, 7, 4), 0, 0, 1});
  // EMUL range
  c.push_back({"vwadd at m8", vt(16, 3), 8, 0, opv(0x31, MVV, 0, 8, 16, 1), 0, 0, 1});
  c.push_back({"vle64 e8 m2 emul 16", vt(8, 1), 8, 0, vmem(false, 0, 0, 1, 0, 1, 7, 0), 0, 0, 1});
  c.push_back({"vle8 e64 m1 emul 1/8", vt(64, 0), 8, 0, vmem(false, 0, 0, 1, 0, 1, 0, 5), 0, 0, 0});
  c.push_back({"vle8 e64 mf2 reserved vtype", vt(64, -1), 8, 0, vmem(false, 0, 0, 1, 0, 1, 0, 5), 0, 0, 1});
  c.push_back({"vle8 e32 mf2 emul 1/8", vt(32, -1), 8, 0, vmem(false, 0, 0, 1, 0, 1, 0, 5), 0, 0, 0});
  c.push_back({"vle8 e64 mf? via e32 mf4 emul 1/16", vt(32, -2), 8, 0, vmem(false, 0, 0, 1, 0, 1, 0, 5), 0, 0, 1});
  c.push_back({"vsext.vf8 e64 m1", vt(64, 0), 8, 0, opv(0x12, MVV, 2, 3, 5, 1), 0, 0, 0});
  c.push_back({"vsext.vf8 e32", vt(32, 0), 8, 0, opv(0x12, MVV, 2, 3, 5, 1), 0, 0, 1});
  c.push_back({"vzext.vf2 e16 mf4 src 1/8", vt(16, -2), 8, 0, opv(0x12, MVV, 2, 6, 5, 1), 0, 0, 0});
  c.push_back({"vluxei64 e8 m2 index emul 16", vt(8, 1), 8, 0, vmem(false, 0, 1, 1, 8, 1, 7, 2), 0, 0, 1});
  // widening and narrowing overlap
  c.push_back({"vwadd.vv vd v2 vs2 v3 top half", vt(16, 0), 8, 0, opv(0x31, MVV, 2, 8, 3, 1), 0, 0, 0});
  c.push_back({"vwadd.vv vd v2 vs2 v2 low half", vt(16, 0), 8, 0, opv(0x31, MVV, 2, 8, 2, 1), 0, 0, 1});
  c.push_back({"vwadd.vv vd v4 m2 vs1 v6", vt(16, 1), 8, 0, opv(0x31, MVV, 4, 6, 8, 1), 0, 0, 0});
  c.push_back({"vwadd.vv mf2 any overlap", vt(16, -1), 8, 0, opv(0x31, MVV, 2, 8, 2, 1), 0, 0, 1});
  c.push_back({"vwadd.vv mf2 no overlap", vt(16, -1), 8, 0, opv(0x31, MVV, 2, 8, 3, 1), 0, 0, 0});
  c.push_back({"vwadd.wv vd = vs2", vt(16, 0), 8, 0, opv(0x35, MVV, 2, 8, 2, 1), 0, 0, 0});
  c.push_back({"vnsrl.wv vd v2 vs2 v2", vt(16, 0), 8, 0, opv(0x2c, IVV, 2, 8, 2, 1), 0, 0, 0});
  c.push_back({"vnsrl.wv vd v3 vs2 v2", vt(16, 0), 8, 0, opv(0x2c, IVV, 3, 8, 2, 1), 0, 0, 1});
  c.push_back({"vnsrl.wi vd v4 m2 vs2 v4", vt(16, 1), 8, 0, opv(0x2c, IVI, 4, 3, 4, 1), 0, 0, 0});
  c.push_back({"vnsrl.wi vd v6 m2 vs2 v4", vt(16, 1), 8, 0, opv(0x2c, IVI, 6, 3, 4, 1), 0, 0, 1});
  c.push_back({"vzext.vf2 vd = vs2", vt(32, 0), 8, 0, opv(0x12, MVV, 2, 6, 2, 1), 0, 0, 1});
  c.push_back({"vzext.vf4 m4 vs2 top", vt(32, 2), 8, 0, opv(0x12, MVV, 4, 4, 7, 1), 0, 0, 0});
  // mask destinations
  c.push_back({"vmseq m2 vd = vs2", vt(32, 1), 8, 0, opv(0x18, IVV, 2, 4, 2, 1), 0, 0, 0});
  c.push_back({"vmseq m2 vd in vs2 upper", vt(32, 1), 8, 0, opv(0x18, IVV, 3, 4, 2, 1), 0, 0, 1});
  c.push_back({"vmseq m2 vd in vs1 upper", vt(32, 1), 8, 0, opv(0x18, IVV, 5, 4, 2, 1), 0, 0, 1});
  c.push_back({"vmflt masked vd v0", vt(32, 0), 8, 0, opv(0x1b, FVV, 0, 4, 2, 0), 0, 0, 0});
  c.push_back({"vmadc.vvm vd v0", vt(32, 0), 8, 0, opv(0x11, IVV, 0, 4, 2, 0), 0, 0, 0});
  // v0 overlap of masked destinations
  c.push_back({"vadd masked vd v0", vt(32, 0), 8, 0, opv(0x00, IVV, 0, 4, 2, 0), 0, 0, 1});
  c.push_back({"vadd masked vd v0 m2", vt(32, 1), 8, 0, opv(0x00, IVV, 0, 4, 2, 0), 0, 0, 1});
  c.push_back({"vadd unmasked vd v0", vt(32, 0), 8, 0, opv(0x00, IVV, 0, 4, 2, 1), 0, 0, 0});
  c.push_back({"vmerge vd v0", vt(32, 0), 8, 0, opv(0x17, IVV, 0, 4, 2, 0), 0, 0, 1});
  c.push_back({"vadc vd v0", vt(32, 0), 8, 0, opv(0x10, IVV, 0, 4, 2, 0), 0, 0, 1});
  c.push_back({"vle32 masked vd v0", vt(32, 0), 8, 0, vmem(false, 0, 0, 0, 0, 1, 6, 0), 0, 0, 1});
  c.push_back({"vse32 masked vs3 v0", vt(32, 0), 8, 0, vmem(true, 0, 0, 0, 0, 1, 6, 0), 0, 0, 0});
  c.push_back({"vredsum masked vd v0", vt(32, 0), 8, 0, opv(0x00, MVV, 0, 4, 2, 0), 0, 0, 0});
  c.push_back({"vmsbf masked vd v0", vt(32, 0), 8, 0, opv(0x14, MVV, 0, 1, 2, 0), 0, 0, 1});
  c.push_back({"vid masked vd v0", vt(32, 0), 8, 0, opv(0x14, MVV, 0, 0x11, 0, 0), 0, 0, 1});
  // permutes
  c.push_back({"vrgather.vv vd = vs1", vt(32, 0), 8, 0, opv(0x0c, IVV, 4, 4, 2, 1), 0, 0, 1});
  c.push_back({"vrgather.vv vd = vs2", vt(32, 0), 8, 0, opv(0x0c, IVV, 2, 4, 2, 1), 0, 0, 1});
  c.push_back({"vrgather.vi vd = vs2", vt(32, 0), 8, 0, opv(0x0c, IVI, 2, 4, 2, 1), 0, 0, 1});
  c.push_back({"vrgather.vx ok", vt(32, 0), 8, 0, opv(0x0c, IVX, 4, 4, 2, 1), 0, 0, 0});
  c.push_back({"vrgatherei16 e8 m2 vs1 emul 4", vt(8, 1), 8, 0, opv(0x0e, IVV, 2, 8, 4, 1), 0, 0, 0});
  c.push_back({"vrgatherei16 e8 m2 vs1 misaligned", vt(8, 1), 8, 0, opv(0x0e, IVV, 2, 6, 4, 1), 0, 0, 1});
  c.push_back({"vrgatherei16 e8 m4 vd over vs1", vt(8, 2), 8, 0, opv(0x0e, IVV, 8, 8, 16, 1), 0, 0, 1});
  c.push_back({"vrgatherei16 e8 m8 emul 16", vt(8, 3), 8, 0, opv(0x0e, IVV, 8, 16, 0, 1), 0, 0, 1});
  c.push_back({"vcompress vd = vs2", vt(32, 0), 8, 0, opv(0x17, MVV, 2, 4, 2, 1), 0, 0, 1});
  c.push_back({"vcompress vd over vs1 mask", vt(32, 1), 8, 0, opv(0x17, MVV, 2, 3, 4, 1), 0, 0, 1});
  c.push_back({"vcompress masked reserved", vt(32, 0), 8, 0, opv(0x17, MVV, 2, 3, 4, 0), 0, 0, 1});
  c.push_back({"vcompress ok", vt(32, 0), 8, 0, opv(0x17, MVV, 2, 3, 4, 1), 0, 0, 0});
  c.push_back({"vslideup.vx vd = vs2", vt(32, 0), 8, 0, opv(0x0e, IVX, 2, 4, 2, 1), 0, 0, 1});
  c.push_back({"vslideup.vi m2 vd over vs2", vt(32, 1), 8, 0, opv(0x0e, IVI, 2, 4, 2, 1), 0, 0, 1});
  c.push_back({"vslidedown.vx vd = vs2", vt(32, 0), 8, 0, opv(0x0f, IVX, 2, 4, 2, 1), 0, 0, 0});
  c.push_back({"vslide1up vd = vs2", vt(32, 0), 8, 0, opv(0x0e, MVX, 2, 4, 2, 1), 0, 0, 1});
  c.push_back({"vfslide1up vd = vs2", vt(32, 0), 8, 0, opv(0x0e, FVF, 2, 4, 2, 1), 0, 0, 1});
  c.push_back({"viota vd = vs2", vt(32, 0), 8, 0, opv(0x14, MVV, 2, 0x10, 2, 1), 0, 0, 1});
  c.push_back({"vmsif vd = vs2", vt(32, 0), 8, 0, opv(0x14, MVV, 2, 0x03, 2, 1), 0, 0, 1});
  // segments
  c.push_back({"vlseg8e8 v28", vt(8, 0), 8, 0, vmem(false, 7, 0, 1, 0, 1, 0, 28), 0, 0, 1});
  c.push_back({"vlseg2e8 v30", vt(8, 0), 8, 0, vmem(false, 1, 0, 1, 0, 1, 0, 30), 0, 0, 0});
  c.push_back({"vlseg4e32 m4 emul 4", vt(32, 2), 8, 0, vmem(false, 3, 0, 1, 0, 1, 6, 0), 0, 0, 1});
  c.push_back({"vlseg2e32 m4 v8", vt(32, 2), 8, 0, vmem(false, 1, 0, 1, 0, 1, 6, 8), 0, 0, 0});
  c.push_back({"vsseg8e8 mf2 v24", vt(8, -1), 8, 0, vmem(true, 7, 0, 1, 0, 1, 0, 24), 0, 0, 0});
  c.push_back({"vsseg8e8 mf2 v25", vt(8, -1), 8, 0, vmem(true, 7, 0, 1, 0, 1, 0, 25), 0, 0, 1});
  c.push_back({"vluxseg2ei8 vd over index", vt(8, 0), 8, 0, vmem(false, 1, 1, 1, 3, 1, 0, 2), 0, 0, 1});
  c.push_back({"vluxei8 vd = index same eew", vt(8, 0), 8, 0, vmem(false, 0, 1, 1, 2, 1, 0, 2), 0, 0, 0});
  c.push_back({"vluxei16 e8 vd = index low", vt(8, 0), 8, 0, vmem(false, 0, 1, 1, 2, 1, 5, 2), 0, 0, 0});
  c.push_back({"vluxei16 e8 vd = index high", vt(8, 0), 8, 0, vmem(false, 0, 1, 1, 2, 1, 5, 3), 0, 0, 1});
  c.push_back({"vloxei8 e16 vd top holds index", vt(16, 1), 8, 0, vmem(false, 0, 3, 1, 3, 1, 0, 2), 0, 0, 0});
  c.push_back({"vloxei8 e16 vd low holds index", vt(16, 1), 8, 0, vmem(false, 0, 3, 1, 2, 1, 0, 2), 0, 0, 1});
  c.push_back({"vsuxei8 e16 data over index", vt(16, 1), 8, 0, vmem(true, 0, 1, 1, 2, 1, 0, 2), 0, 0, 0});
  // vstart
  c.push_back({"vredsum vstart 3", vt(32, 0), 8, 3, opv(0x00, MVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vfredosum vstart 3", vt(32, 0), 8, 3, opv(0x03, FVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vwredsum vstart 1", vt(16, 0), 8, 1, opv(0x31, IVV, 2, 4, 6, 1), 0, 0, 1});
  c.push_back({"vcompress vstart 2", vt(32, 0), 8, 2, opv(0x17, MVV, 2, 3, 4, 1), 0, 0, 1});
  c.push_back({"vcpop vstart 2", vt(32, 0), 8, 2, opv(0x10, MVV, 5, 0x10, 4, 1), 0, 0, 1});
  c.push_back({"vfirst vstart 2", vt(32, 0), 8, 2, opv(0x10, MVV, 5, 0x11, 4, 1), 0, 0, 1});
  c.push_back({"vmsbf vstart 2", vt(32, 0), 8, 2, opv(0x14, MVV, 5, 0x01, 4, 1), 0, 0, 1});
  c.push_back({"viota vstart 2", vt(32, 0), 8, 2, opv(0x14, MVV, 8, 0x10, 4, 1), 0, 0, 1});
  c.push_back({"vadd vstart 2", vt(32, 0), 8, 2, opv(0x00, IVV, 8, 4, 2, 1), 0, 0, 0});
  c.push_back({"vredsum vstart 0", vt(32, 0), 8, 0, opv(0x00, MVV, 2, 4, 6, 1), 0, 0, 0});
  c.push_back({"vadd vstart past vl", vt(32, 0), 8, 20, opv(0x00, IVV, 8, 4, 2, 1), 0, 0, 0});
  // whole-register moves, loads and stores
  c.push_back({"vmv4r vd misaligned", vt(32, 0), 8, 0, opv(0x27, IVI, 2, 3, 4, 1), 0, 0, 1});
  c.push_back({"vmv8r ok", vt(32, 0), 8, 0, opv(0x27, IVI, 8, 7, 16, 1), 0, 0, 0});
  c.push_back({"vl2re16 vd odd", vt(32, 0), 8, 0, vmem(false, 1, 0, 1, 8, 1, 5, 3), 0, 0, 1});
  c.push_back({"vl8re64 masked reserved", vt(32, 0), 8, 0, vmem(false, 7, 0, 0, 8, 1, 7, 8), 0, 0, 1});
  // CSR accesses
  c.push_back({"csrr vl", vt(32, 0), 8, 0, csr_insn(2, 0xc20, 0, 5), 0, 0, 0});
  c.push_back({"csrw vl", vt(32, 0), 8, 0, csr_insn(1, 0xc20, 5, 0), 0, 0, 1});
  c.push_back({"csrs vtype x5", vt(32, 0), 8, 0, csr_insn(2, 0xc21, 5, 0), 0, 0, 1});
  c.push_back({"csrrwi vlenb", vt(32, 0), 8, 0, csr_insn(5, 0xc22, 0, 5), 0, 0, 1});
  c.push_back({"csrrci vl 0", vt(32, 0), 8, 0, csr_insn(7, 0xc20, 0, 5), 0, 0, 0});
  c.push_back({"csr fcsr not vector", vt(32, 0), 8, 0, csr_insn(2, 0x003, 0, 5), 0, 0, 1});
  c.push_back({"csrw vstart under vill", 0x100, 8, 0, csr_insn(5, 0x008, 0, 0), 0, 0, 0});
  c.push_back({"ecall is not ours", vt(32, 0), 8, 0, 0x00000073, 0, 0, 1});
  c.push_back({"vsetvl reserved bits", vt(32, 0), 8, 0, vsetvl(1, 2, 3) | 1u << 26, 0, 0, 1});
  c.push_back({"scalar opcode", vt(32, 0), 8, 0, 0x00000013, 0, 0, 1});
  return c;
}

int run_legality(Bench& b) {
  const int before = b.errors;
  int n = 0;
  for (const Case& c : legality_cases()) {
    b.issue(vsetvli(1, 2, c.vtypei), c.avl);
    if (c.vstart) b.issue(csr_insn(5, 0x008, c.vstart, 0));
    Hand h;
    h.illegal = c.illegal;
    b.issue(c.bits, c.rs1, 0x40, c.frm, h);
    if (!b.drain()) break;
    ++n;
  }
  std::printf("legality: %d directed cases, %d errors\n", n, b.errors - before);
  return b.errors - before;
}

// EG op counts worked by hand from the op-count rules
int run_counts(Bench& b) {
  const int before = b.errors;
  b.reset();
  struct Count {
    unsigned vtypei, avl, vstart;
    uint32_t bits;
    int nops;
  };
  const Count counts[] = {
      {vt(32, 0), 16, 0, vmem(false, 0, 0, 1, 0, 1, 6, 8), 2},
      {vt(32, 0), 16, 15, vmem(false, 0, 0, 1, 0, 1, 6, 8), 2},
      {vt(32, 0), 16, 16, vmem(false, 0, 0, 1, 0, 1, 6, 8), 0},
      {vt(16, 0), 20, 0, vmem(false, 2, 0, 1, 0, 1, 5, 8), 6},
      {vt(8, 0), 64, 0, vmem(false, 0, 1, 1, 16, 1, 7, 8), 16},
      {vt(8, 0), 64, 0, vmem(false, 1, 1, 1, 16, 1, 7, 8), 32},
      {vt(8, 0), 64, 0, vmem(false, 7, 3, 1, 16, 1, 7, 8), 128},
      {vt(8, 3), 300, 0, vmem(false, 0, 0, 1, 11, 1, 0, 8), 2},
      {vt(8, 3), 33, 0, vmem(true, 0, 0, 1, 11, 1, 0, 8), 1},
      {vt(32, 0), 0, 0, vmem(false, 7, 0, 1, 8, 1, 7, 8), 16},
      {vt(32, 0), 0, 63, vmem(false, 7, 0, 1, 8, 1, 7, 8), 16},
      {vt(32, 0), 0, 64, vmem(false, 7, 0, 1, 8, 1, 7, 8), 0},
      {vt(16, 2), 100, 0, opv(0x31, 2, 8, 4, 0, 1), 13},
      {vt(16, 2), 100, 0, opv(0x2c, 0, 4, 12, 8, 1), 13},
      {vt(32, 0), 0, 0, opv(0x00, 0, 2, 4, 6, 1), 0},
      {vt(32, 0), 0, 0, opv(0x10, 2, 5, 0, 6, 1), 1},
      {vt(32, 0), 0, 0, opv(0x10, 6, 5, 3, 0, 1), 0},
      {vt(32, 0), 5, 4, opv(0x10, 6, 5, 3, 0, 1), 1},
      {vt(8, 3), 300, 0, opv(0x19, 2, 5, 3, 4, 1), 2},
      {vt(64, 0), 8, 0, opv(0x27, 3, 8, 7, 16, 1), 16},
      {vt(64, 0), 8, 63, opv(0x27, 3, 8, 7, 16, 1), 16},
      {vt(64, 0), 8, 64, opv(0x27, 3, 8, 7, 16, 1), 0},
      {vt(64, 3), 64, 0, opv(0x12, 2, 8, 2, 16, 1), 16},
      {vt(8, 3), 512, 0, opv(0x00, 0, 8, 16, 24, 1), 16},
  };
  for (const Count& c : counts) {
    b.issue(vsetvli(1, 2, c.vtypei), c.avl);
    if (c.vstart) b.issue(csr_insn(5, 0x008, 0, 0) | (c.vstart & 31) << 15);
    if (c.vstart > 31) b.issue(csr_insn(1, 0x008, 5, 0), c.vstart);
    Hand h;
    h.illegal = 0;
    h.nops = c.nops;
    b.issue(c.bits, 0x1000, 0, 0, h);
    b.drain();
  }
  std::printf("counts: %d errors\n", b.errors - before);
  return b.errors - before;
}

// vsetvl family edges, checked against hand values
int run_vset(Bench& b) {
  const int before = b.errors;
  auto expect = [&](uint32_t bits, uint64_t rs1, uint64_t rs2, int vl, int vtype) {
    Hand h;
    h.illegal = 0;
    h.new_vl = vl;
    h.new_vtype = vtype;
    h.rs1 = vl;
    b.issue(bits, rs1, rs2, 0, h);
  };
  expect(vsetvli(1, 2, vt(8, 0)), 1000, 0, 64, 0x00);
  expect(vsetvli(1, 2, vt(64, 3)), 100, 0, 64, 0x1b);
  expect(vsetvli(1, 2, vt(64, 3)), 17, 0, 17, 0x1b);
  expect(vsetvli(1, 2, vt(8, 3)), 1ull << 40, 0, 512, 0x03);
  expect(vsetivli(1, 17, vt(32, 0)), 0, 0, 16, 0x10);
  expect(vsetivli(1, 0, vt(32, 0)), 0, 0, 0, 0x10);
  expect(vsetivli(0, 5, vt(32, 0, true, true)), 0, 0, 5, 0x70);
  expect(vsetvli(1, 0, vt(16, 1)), 999, 0, 64, 0x09);
  expect(vsetvli(0, 2, vt(8, 0)), 10, 0, 10, 0x00);
  // x0, x0 keeps vl while VLMAX holds
  expect(vsetvli(0, 0, vt(16, 1)), 0, 0, 10, 0x09);
  expect(vsetvli(0, 0, vt(32, 2)), 0, 0, 10, 0x12);
  // and sets vill when VLMAX would change
  expect(vsetvli(0, 0, vt(32, 0)), 0, 0, 0, 0x80);
  expect(vsetvli(0, 0, vt(32, 0)), 0, 0, 0, 0x80);
  expect(vsetvli(1, 2, vt(32, 0)), 3, 0, 3, 0x10);
  // reserved vtype
  expect(vsetvli(1, 2, 0x20), 8, 0, 0, 0x80);
  expect(vsetvli(1, 2, vt(8, 0) | 4), 8, 0, 0, 0x80);
  expect(vsetvli(1, 2, vt(64, -1)), 8, 0, 0, 0x80);
  expect(vsetvli(1, 2, vt(32, -2)), 8, 0, 0, 0x80);
  expect(vsetvli(1, 2, vt(16, -3)), 8, 0, 0, 0x80);
  expect(vsetvli(1, 2, vt(8, -3)), 100, 0, 8, 0x05);
  expect(vsetvli(1, 2, vt(8, 0) | 0x100), 8, 0, 0, 0x80);
  expect(vsetivli(1, 8, vt(8, 0) | 0x200), 0, 0, 0, 0x80);
  expect(vsetvl(1, 2, 3), 8, 1ull << 63 | vt(8, 0), 0, 0x80);
  expect(vsetvl(1, 2, 3), 8, 1ull << 8 | vt(8, 0), 0, 0x80);
  expect(vsetvl(1, 2, 3), 8, 1ull << 40, 0, 0x80);
  expect(vsetvl(1, 2, 3), 200, vt(16, 2, true), 128, 0x2a);
  b.drain();
  // a vector instruction after vset sees the new state at once
  b.issue(vsetvli(1, 2, vt(16, 1)), 50);
  Hand h;
  h.vtype = 0x09;
  h.vl = 50;
  b.issue(opv(0x00, 0, 2, 4, 6, 1), 0, 0, 0, h);
  b.drain();
  std::printf("vset: %d errors\n", b.errors - before);
  return b.errors - before;
}

// commit and kill against a full buffer
int run_buffer(Bench& b) {
  const int before = b.errors;
  b.reset();
  b.ready_pct = 100;
  b.auto_commit = false;
  const uint32_t add = opv(0x00, 0, 2, 4, 6, 1);
  unsigned ids[6];
  for (int i = 0; i < 4; ++i)
    if (!b.issue_now(add + (i << 7), ids[i])) b.error("buffer refused entry %d", i);
  if (b.issue_ready()) b.error("issue ready with four uncommitted entries");
  unsigned extra;
  if (b.issue_now(add, extra)) b.error("fifth instruction accepted");
  b.idle(5);
  if (b.top()->o_insn_valid) b.error("uncommitted instruction dispatched");
  // commit the oldest, kill the second: the two youngest go with it
  b.commit_now(ids[0], false);
  b.commit_now(ids[1], true);
  b.idle(6);
  if (!b.issue_ready()) b.error("buffer still full after kill");
  // kill the only pending entry, then issue and commit in one cycle
  if (!b.issue_now(add + (7 << 7), ids[4])) b.error("refused after kill");
  b.commit_now(ids[4], true);
  if (!b.issue_now(add + (9 << 7), ids[5])) b.error("refused after second kill");
  b.commit_now(ids[5], false);
  b.auto_commit = true;
  b.drain();

  // fill, commit all, drain with backpressure
  b.auto_commit = false;
  b.ready_pct = 30;
  for (int round = 0; round < 20; ++round) {
    unsigned got[4];
    int n = 0;
    for (int i = 0; i < 4; ++i)
      if (b.issue_now(add + ((round + i) % 32 << 7), got[n])) ++n;
    int keep = (int)b.rand(n + 1);
    for (int i = 0; i < keep; ++i) b.commit_now(got[i], false);
    if (keep < n) b.commit_now(got[keep], true);
    b.idle(2);
  }
  b.auto_commit = true;
  b.drain();
  b.ready_pct = 80;
  std::printf("buffer: %d errors\n", b.errors - before);
  return b.errors - before;
}

// a commit whose id is not the oldest uncommitted one changes nothing
int run_stray_commit(Bench& b) {
  const int before = b.errors;
  b.reset();
  b.ready_pct = 100;
  b.auto_commit = false;
  unsigned ids[2];
  b.issue_now(vsetvli(1, 2, vt(32, 0)), ids[0]);
  b.issue_now(opv(0x00, 0, 2, 4, 6, 1), ids[1]);
  if (b.stray_commit(ids[1])) b.error("commit of a younger id raised an assertion");
  if (b.stray_commit((ids[0] + 7) & 31)) b.error("commit of an unknown id raised an assertion");
  b.idle(4);
  if (b.top()->o_insn_valid) b.error("stray commit released an instruction");
  b.commit_now(ids[0], false);
  b.commit_now(ids[1], false);
  b.auto_commit = true;
  b.drain();
  b.ready_pct = 80;
  std::printf("stray commit: %d errors\n", b.errors - before);
  return b.errors - before;
}

// fault flush restores the speculative state from the architectural copy
int run_flush(Bench& b) {
  const int before = b.errors;
  b.reset();
  b.issue(vsetvli(1, 2, vt(32, 0)), 8);
  const uint64_t load = b.issue(vmem(false, 0, 0, 1, 0, 1, 6, 8), 0x1000);
  b.fault_on(load, 3);
  // these are flushed
  b.issue(vsetvli(1, 2, vt(8, 1)), 100);
  b.issue(opv(0x00, 0, 2, 4, 6, 1));
  b.drain();
  Hand h;
  h.vtype = 0x10;
  h.vl = 8;
  h.vstart = 3;
  b.issue(vmem(false, 0, 0, 1, 0, 1, 6, 8), 0x1000, 0, 0, h);
  Hand h2;
  h2.vstart = 0;
  h2.vtype = 0x10;
  b.issue(opv(0x00, 0, 2, 4, 6, 1), 0, 0, 0, h2);
  b.drain();

  // illegal instruction: dispatch stops until the flush
  b.issue(vsetvli(1, 2, vt(16, 0)), 5);
  Hand hi;
  hi.illegal = 1;
  b.issue(opv(0x01, 0, 2, 4, 6, 1), 0, 0, 0, hi);
  b.issue(vsetvli(1, 2, vt(64, 0)), 5);
  b.drain();
  Hand h3;
  h3.vtype = 0x08;
  h3.vl = 5;
  b.issue(opv(0x00, 0, 2, 4, 6, 1), 0, 0, 0, h3);
  b.drain();

  // fault-only-first: dispatch waits for the trimmed vl
  b.issue(vsetvli(1, 2, vt(32, 1)), 30);
  const uint64_t fof = b.issue(vmem(false, 0, 0, 1, 16, 1, 6, 8), 0x2000);
  b.trim_on(fof, 7);
  Hand h4;
  h4.vl = 7;
  b.issue(opv(0x00, 0, 2, 4, 6, 1), 0, 0, 0, h4);
  b.drain();
  std::printf("flush: %d errors\n", b.errors - before);
  return b.errors - before;
}

// vector CSR accesses run at an empty window
int run_csr(Bench& b) {
  const int before = b.errors;
  b.reset();
  Hand h;
  h.rs1 = 1ull << 63;
  b.issue(csr_insn(2, 0xc21, 0, 5), 0, 0, 0, h);
  h = Hand();
  h.rs1 = 64;
  b.issue(csr_insn(2, 0xc22, 0, 5), 0, 0, 0, h);
  b.issue(vsetvli(1, 2, vt(32, 1)), 20);
  h = Hand();
  h.rs1 = 20;
  b.issue(csr_insn(2, 0xc20, 0, 5), 0, 0, 0, h);
  h = Hand();
  h.rs1 = 0x11;
  b.issue(csr_insn(2, 0xc21, 0, 5), 0, 0, 0, h);
  b.issue(csr_insn(5, 0x00a, 2, 0));
  h = Hand();
  h.vxrm = 2;
  b.issue(opv(0x00, 0, 2, 4, 6, 1), 0, 0, 0, h);
  b.issue(csr_insn(1, 0x008, 5, 0), 13);
  h = Hand();
  h.vstart = 13;
  b.issue(opv(0x00, 0, 2, 4, 6, 1), 0, 0, 0, h);
  h = Hand();
  h.vstart = 0;
  b.issue(opv(0x00, 0, 2, 4, 6, 1), 0, 0, 0, h);
  b.drain();
  b.vxsat_pct = 0;
  const uint64_t sat = b.issue(opv(0x20, 0, 2, 4, 6, 1));
  b.vxsat_on(sat);
  h = Hand();
  h.rs1 = 1;
  b.issue(csr_insn(2, 0x009, 0, 5), 0, 0, 0, h);
  h = Hand();
  h.rs1 = 5;
  b.issue(csr_insn(2, 0x00f, 0, 5), 0, 0, 0, h);
  b.issue(csr_insn(7, 0x00f, 1, 0));
  h = Hand();
  h.rs1 = 4;
  b.issue(csr_insn(6, 0x00f, 0, 5), 0, 0, 0, h);
  h = Hand();
  h.rs1 = 0;
  b.issue(csr_insn(2, 0x008, 0, 5), 0, 0, 0, h);
  // vstart 600 keeps its low nine bits
  b.issue(csr_insn(1, 0x008, 5, 0), 600);
  h = Hand();
  h.rs1 = 600 & 511;
  b.issue(csr_insn(2, 0x008, 0, 5), 0, 0, 0, h);
  b.issue(csr_insn(1, 0x008, 5, 0), 0);
  b.drain();
  b.vxsat_pct = 10;
  std::printf("csr: %d errors\n", b.errors - before);
  return b.errors - before;
}

// reset in the middle of traffic, then an instruction in the first cycle after it
int run_reset(Bench& b) {
  const int before = b.errors;
  for (int round = 0; round < 20; ++round) {
    b.reset();
    b.issue(vsetvli(1, 2, vt(32, 1)), 9);
    for (int i = 0; i < 12; ++i) b.issue(opv(0x00, 0, 2 * (i % 8), 4, 6, 1));
    b.issue(vmem(true, 0, 0, 1, 0, 1, 6, 8), 0x100);
    b.idle(b.rand(30));
    b.reset();
    Hand h;
    h.illegal = 1;
    h.vtype = 0x80;
    h.vl = 0;
    b.issue(opv(0x00, 0, 2, 4, 6, 1), 0, 0, 0, h);
    b.issue(vsetvli(1, 2, vt(16, 0)), 3);
    Hand h2;
    h2.vtype = 0x08;
    h2.vl = 3;
    h2.illegal = 0;
    b.issue(opv(0x00, 0, 2, 4, 6, 1), 0, 0, 0, h2);
    b.drain();
  }
  std::printf("reset: %d errors\n", b.errors - before);
  return b.errors - before;
}

// random instruction words against the model
int run_random(Bench& b, int count) {
  const int before = b.errors;
  b.reset();
  b.fault_pct = 5;
  b.kill_pct = 3;
  Gen g{b};
  for (int i = 0; i < count; ++i) {
    if (b.chance(15)) b.issue(vsetvli(1, 2, g.vtypei()), g.scalar() & 0x3ff);
    if (b.chance(4)) b.issue(csr_insn(1, 0x008, 5, 0), b.rand(b.chance(50) ? 16 : 600));
    uint32_t w;
    const unsigned pick = b.rand(100);
    if (pick < 55) w = g.opv_word();
    else if (pick < 80) w = g.mem_word();
    else if (pick < 88) w = g.cfg_word();
    else if (pick < 94) w = g.csr_word();
    else w = b.rng()();
    b.issue(w, g.scalar(), b.chance(70) ? g.vtypei() : g.scalar(), frm_random(b));
    if (b.chance(10)) {
      b.ready_pct = 20 + b.rand(81);
      b.retire_delay_max = b.rand(6);
      b.commit_delay_max = b.rand(5);
    }
    if (i % 64 == 63 && !b.drain()) break;
  }
  b.drain();
  b.fault_pct = 0;
  b.kill_pct = 0;
  std::string missing;
  for (const std::string& n : arith_names())
    if (!b.names_seen.count(n)) missing += " " + n;
  if (!missing.empty()) std::printf("random: forms never seen legal:%s\n", missing.c_str());
  std::printf("random: %d instructions, %d legal and %d illegal checked, %zu legal forms, %d errors\n",
              count, b.legal_seen, b.illegal_seen, b.names_seen.size(), b.errors - before);
  return b.errors - before;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  bool trace = false;
  int count = 400000;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = std::stoul(a.substr(6));
    if (a.rfind("+count=", 0) == 0) count = std::stoi(a.substr(7));
    if (a == "+trace") trace = true;
  }
  Bench b(seed, argc, argv);
  b.trace = trace;
  b.reset();
  int failed = 0;
  int passed = 0;
  auto account = [&](int errs) { (errs ? failed : passed)++; };
  account(run_legality(b));
  b.reset();
  account(run_vset(b));
  account(run_counts(b));
  account(run_buffer(b));
  account(run_stray_commit(b));
  account(run_flush(b));
  account(run_csr(b));
  account(run_reset(b));
  account(run_random(b, count));
  std::printf("dispatch: %d instructions checked, %" PRIu64 " cycles, seed %u\n", b.checked,
              b.cycles, seed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
