#include "tb_core.h"

#include <algorithm>
#include <set>

#include "tb_decode.h"
#include "tb_ecc.h"
#include "tb_tcm.h"

namespace tb {

void Core::start(const ElfImage& image, bool fresh) {
  s_ = ScalarState();
  s_.pc = image.entry;
  tohost_ = image.symbol("tohost");
  state_ = State::kRun;
  started_ = true;
  priv_ = 3;
  if (fresh) mstatus_ = 0;
  primed_ = false;
  last_progress_ = cycle;
}

void Core::vpu_reset() {
  inflight_.clear();
  offer_.reset();
  junk_left_ = 0;
  junk_kill_pending_ = false;
  junk_cooldown_ = false;
  waiting_result_ = false;
  result_held_ = false;
  bad_commit_ = false;
  illegal_reported = 0;
  sub_wait_ = false;
  harness_.clear();
  delayed_writes_.clear();
  pins_forced_ = false;
  l2_.written.clear();
  last_progress_ = cycle;
}

void Core::prime() {
  primed_ = true;
  junk_cooldown_ = true;
  for (int i = 0; i < 64 && !offer_ && state_ == State::kRun; i++)
    if (execute_one() == Step::kStall) break;
  if (offer_) offer_shown_ = true;
}

aly::ModelConfig Core::model_config() const {
  aly::ModelConfig config;
  config.tcm_base = TCM_BASE;
  for (int i = 0; i < 8; i++) {
    config.pmp_cfg[i] = pmp_cfg_[i];
    config.pmp_addr[i] = pmp_addr_[i];
  }
  config.priv = priv_;
  config.regions = ref_.config.regions;
  config.axi_burst_beats = ref_.config.axi_burst_beats;
  return config;
}

// coprocessor port

bool Core::is_vector_memory(uint32_t insn) const {
  unsigned opcode = insn & 0x7f, width = field(insn, 14, 12);
  return (opcode == 0x07 || opcode == 0x27) && (width == 0 || width >= 5);
}

void Core::drive(Valy_vpu* top, bool in_reset) {
  // PMP mirror
  uint64_t cfg = 0;
  VlWide<14> addr;
  for (int i = 0; i < 14; i++) addr[i] = 0;
  unsigned priv = pins_forced_ ? 3 : priv_;
  if (!pins_forced_)
    for (int region = 0; region < 8; region++) {
      cfg |= uint64_t(pmp_cfg_[region]) << (8 * region);
      for (int bit = 0; bit < 54; bit++)
        if (pmp_addr_[region] >> bit & 1) {
          int position = region * 54 + bit;
          addr[position / 32] |= 1u << (position % 32);
        }
    }
  uint64_t mirror[10] = {cfg, priv};
  for (int region = 0; region < 8; region++) mirror[2 + region] = pins_forced_ ? 0 : pmp_addr_[region];
  if (std::memcmp(mirror, mirror_last_, sizeof mirror)) {
    std::memcpy(mirror_last_, mirror, sizeof mirror);
    mirror_changed_at_ = cycle;
  }
  top->i_pmp_cfg = cfg;
  for (int i = 0; i < 14; i++) top->i_pmp_addr[i] = addr[i];
  top->i_priv = priv;

  issue_valid_ = commit_valid_ = result_ready_ = false;
  if (!in_reset) {
    // a vector memory instruction is offered only once the pins have held their value for the setup time
    bool mirror_wait = offer_ && !offer_shown_ && is_vector_memory(offer_->insn) && cycle < mirror_changed_at_ + PMP_MIRROR_SETUP;
    if (offer_ && !mirror_wait && (offer_shown_ || rng_.chance(settings.issue_valid_probability))) {
      issue_valid_ = true;
      offer_shown_ = true;
    }
    for (size_t i = 0; i < inflight_.size(); i++) {
      Entry& entry = inflight_[i];
      if (entry.committed) continue;
      if (cycle >= entry.commit_due) {
        commit_valid_ = true;
        commit_index_ = i;
        commit_kill_ = entry.kind == Kind::kJunk ||
                       (entry.kind == Kind::kProgram && state_ == State::kRun && rng_.chance(settings.rekill_probability));
      }
      break;
    }
    result_ready_ = rng_.chance(settings.result_ready_probability);

    // a protocol error: a commit whose id belongs to no instruction the core has issued and not retired
    bad_commit_ = false;
    if (!commit_valid_ && settings.bad_commit_probability > 0 && rng_.chance(settings.bad_commit_probability)) {
      bool uncommitted = false;
      for (auto& entry : inflight_)
        if (!entry.committed && entry.issued_at < cycle) uncommitted = true;
      for (unsigned tries = 0; uncommitted && !bad_commit_ && tries < 8; tries++) {
        unsigned id = rng_.next() & 31;
        bool used = offer_ && offer_->id == id;
        for (auto& entry : inflight_) used = used || entry.id == id;
        if (!used) {
          bad_commit_ = true;
          bad_commit_id_ = id;
        }
      }
    }
  }

  // payloads are random while valid is low
  top->i_cp_issue_valid = issue_valid_;
  top->i_cp_issue_insn = issue_valid_ ? offer_->insn : uint32_t(rng_.next());
  top->i_cp_issue_rs1 = issue_valid_ ? offer_->rs1 : rng_.next();
  top->i_cp_issue_rs2 = issue_valid_ ? offer_->rs2 : rng_.next();
  top->i_cp_issue_frm = issue_valid_ ? offer_->frm : rng_.next() & 7;
  top->i_cp_issue_id = issue_valid_ ? offer_->id : rng_.next() & 31;
  top->i_cp_commit_valid = commit_valid_ || bad_commit_;
  top->i_cp_commit_id = commit_valid_ ? inflight_[commit_index_].id : bad_commit_ ? bad_commit_id_ : rng_.next() & 31;
  top->i_cp_commit_kill = commit_valid_ ? commit_kill_ : rng_.next() & 1;
  top->i_cp_result_ready = result_ready_;
}

void Core::settle(Valy_vpu* top) {
  // the core sees the exception as it takes it, so nothing younger is issued or committed in that cycle
  if (top->o_cp_result_valid && top->o_cp_result_exc && result_ready_ && (issue_valid_ || commit_valid_ || bad_commit_)) {
    issue_valid_ = false;
    commit_valid_ = false;
    bad_commit_ = false;
    top->i_cp_issue_valid = 0;
    top->i_cp_commit_valid = 0;
    top->eval();
  }
}

void Core::drop_from(size_t index) {
  while (inflight_.size() > index) inflight_.pop_back();
}

void Core::restore(const ScalarState& state) {
  s_ = state;
  offer_.reset();
  waiting_result_ = false;
  junk_left_ = 0;
  junk_kill_pending_ = false;
}

void Core::sample(Valy_vpu* top, bool in_reset) {
  if (in_reset) {
    store_seen_at_ = cycle;
    undrained_at_ = cycle;
    result_held_ = false;
    if (!reset_settled) return;
    if (top->o_cp_issue_ready) fail("issue ready asserted during reset");
    if (top->o_cp_result_valid) fail("result valid asserted during reset");
    return;
  }

  // a result message stays, unchanged, until the core takes it
  if (result_held_) {
    aly::Result now = read_result(top);
    if (!top->o_cp_result_valid)
      fail("result id %u withdrawn before the core took it", held_id_);
    else if (top->o_cp_result_id != held_id_ || now.exc != held_result_.exc || now.cause != held_result_.cause ||
             now.vstart != held_result_.vstart || now.tval != held_result_.tval || now.rd_kind != held_result_.rd_kind ||
             now.rd != held_result_.rd || now.data != held_result_.data || now.fflags != held_result_.fflags)
      fail("result id %u changed while held (now id %u)", held_id_, unsigned(top->o_cp_result_id));
  }
  result_held_ = top->o_cp_result_valid && !result_ready_;
  if (result_held_) {
    held_result_ = read_result(top);
    held_id_ = top->o_cp_result_id;
  }
  if (bad_commit_) {
    bad_commits++;
    note("commit id %u with no such instruction (protocol error)", bad_commit_id_);
  }

  // store drained is low while an issued store is uncommitted, and high once none has been around for a while
  bool store_open = false;
  bool store_uncommitted = false;
  for (auto& entry : inflight_)
    if (entry.store) {
      store_open = true;
      if (!entry.committed && entry.issued_at < cycle) store_uncommitted = true;
    }
  if (store_open) store_seen_at_ = cycle;
  store_drained_ = top->o_cp_store_drained;
  if (!store_drained_) undrained_at_ = cycle;
  if (store_uncommitted && store_drained_) fail("store drained high while an issued store is not committed");
  if (!store_open && !store_drained_ && cycle - store_seen_at_ > 64 && vector_idle() && state_ != State::kDone)
    fail("store drained low with no store outstanding for 64 cycles");

  if (l2_.quarantine())
    for (auto& entry : inflight_) entry.saw_quarantine = true;

  // fault reporting latency from the oldest entry's commit
  if (!inflight_.empty() && inflight_.front().committed) {
    if (inflight_.front().id != oldest_id_) {
      oldest_id_ = inflight_.front().id;
      oldest_since_ = cycle;
    }
  }

  if (issue_valid_ && top->o_cp_issue_ready) {
    Entry entry = *offer_;
    offer_.reset();
    entry.issued_at = cycle;
    if (mirror_changed_at_ && is_vector_memory(entry.insn) && cycle == mirror_changed_at_ + PMP_MIRROR_SETUP) mirror_issues_at_edge++;
    entry.commit_due = cycle + 1 + rng_.range(0, settings.commit_delay_max);
    inflight_.push_back(entry);
    note("issue id %u insn %08x pc %#llx%s", entry.id, entry.insn, (unsigned long long)entry.pc,
         entry.kind == Kind::kJunk ? " (wrong path)" : entry.kind == Kind::kHarness ? " (harness)" : "");
    vector_issued++;
    if (entry.kind == Kind::kJunk) junk_issued++;
    last_progress_ = cycle;
  }

  unsigned commit_id = commit_valid_ ? inflight_[commit_index_].id : 0;

  if (top->o_cp_result_valid && result_ready_) {
    aly::Result dut = read_result(top);
    unsigned id = top->o_cp_result_id;
    note("result id %u exc %d cause %u vstart %u rd %u:%u data %#llx", id, dut.exc, dut.cause, dut.vstart, dut.rd_kind, dut.rd,
         (unsigned long long)dut.data);
    last_progress_ = cycle;
    results++;
    if (inflight_.empty()) {
      fail("result id %u with no instruction outstanding", id);
    } else {
      Entry entry = inflight_.front();
      if (entry.id != id) fail("result id %u, expected %u (results must follow program order)", id, entry.id);
      if (!entry.committed) fail("result id %u before its commit", id);
      if (dut.exc && cycle - oldest_since_ > fault_latency_worst) fault_latency_worst = cycle - oldest_since_;
      inflight_.pop_front();
      if (commit_valid_) commit_index_--;
      on_result(entry, dut);
    }
  }

  if (commit_valid_ && commit_index_ < inflight_.size() && inflight_[commit_index_].id == commit_id) {
    Entry& entry = inflight_[commit_index_];
    note("commit id %u%s", entry.id, commit_kill_ ? " kill" : "");
    if (!commit_kill_) {
      entry.committed = true;
    } else if (entry.kind == Kind::kJunk) {
      // the kill ends the whole wrong path, so junk still on offer or not yet made is withdrawn too
      drop_from(commit_index_);
      if (offer_ && offer_->kind == Kind::kJunk) offer_.reset();
      junk_left_ = 0;
      junk_kill_pending_ = false;
    } else {
      ScalarState checkpoint = entry.checkpoint;
      drop_from(commit_index_);
      restore(checkpoint);
      junk_cooldown_ = true;
      rekills++;
    }
  }
}

aly::Result Core::read_result(Valy_vpu* top) const {
  aly::Result result;
  result.rd_kind = top->o_cp_result_rd_kind;
  result.rd = top->o_cp_result_rd;
  result.data = top->o_cp_result_data;
  result.fflags = top->o_cp_result_fflags;
  result.exc = top->o_cp_result_exc;
  result.cause = top->o_cp_result_cause;
  result.vstart = top->o_cp_result_vstart;
  result.tval = top->o_cp_result_tval;
  return result;
}

void Core::on_result(Entry& entry, const aly::Result& dut) {
  if (entry.kind == Kind::kHarness) {
    if (dut.exc) fail("harness instruction %08x faulted with cause %u", entry.insn, dut.cause);
    if (entry.on_result) entry.on_result(dut);
    return;
  }
  if (entry.kind == Kind::kJunk) {
    fail("result for killed instruction %08x", entry.insn);
    return;
  }

  ended_source_ = 0;
  check_program_result(entry, dut);
  if (dut.exc && dut.cause == 2) illegal_reported++;

  // a read or write to a hung target issued for a later element before the fault outlives its instruction, and
  // AXI accesses of younger instructions wait for this one, so every such transaction seen so far is this one's
  if (dut.exc && (dut.cause == 5 || dut.cause == 7)) {
    for (uint64_t addr : l2_.hung_issued) ref_.abandon(addr);
    l2_.hung_issued.clear();
    l2_.abandon_open();
  }
  // a timeout or an abort may leave owed beats without strobes, an error response or a completion never
  if (!dut.exc || ended_source_ == 6 || ended_source_ == 7) l2_.require_whole();
  l2_.instruction_ended();
  // a store's AXI writes all come before its own result, and a trap flushes every younger one
  if (entry.store || dut.exc) l2_.store_ended();
  if (dut.exc) {
    drop_from(0);
    restore(entry.checkpoint);
    trap(dut.cause, dut.tval, entry.pc);
    // the OKAY beats of a write burst that failed elsewhere may have been performed, so the model takes them,
    // and so are the beats that later bursts of a store ended by a timeout or an abort sent before it ended
    size_t stray = 0;
    bool cut = entry.store && (ended_source_ == 8 || ended_source_ == 9);
    for (auto& byte : l2_.written) {
      if (std::find(l2_.failed_bursts.begin(), l2_.failed_bursts.end(), byte.burst) != l2_.failed_bursts.end() ||
          (cut && byte.address_at >= entry.issued_at))
        ref_.write8(byte.addr, byte.data);
      else
        stray++;
    }
    if (stray) fail("%zu AXI bytes written by flushed instructions", stray);
    l2_.written.clear();
    l2_.failed_bursts.clear();
    if (settings.fault_dump) queue_dump(false, settings.fault_memory_check && dut.cause >= 4 && dut.cause <= 7);
    return;
  }
  unsigned rd = field(entry.insn, 11, 7);
  if (entry.rd_kind != dut.rd_kind && !(entry.rd_kind == 1 && dut.rd_kind == 0 && (entry.insn & 0x7f) == 0x73 && rd == 0))
    if (!(entry.rd_kind == 1 && rd == 0))
      fail("instruction %08x: result kind %u, expected %d", entry.insn, dut.rd_kind, entry.rd_kind);
  if (dut.rd_kind != 0 && dut.rd != rd) fail("instruction %08x: result rd %u, expected %u", entry.insn, dut.rd, rd);
  if (entry.rd_kind == 1 && rd != 0) s_.x[rd] = dut.data;
  if (entry.rd_kind == 2) s_.f[rd] = dut.data;
  vector_fflags_ |= dut.fflags;
  bool waited = entry.rd_kind == 2 || (entry.rd_kind == 1 && rd != 0);
  if (waited) waiting_result_ = false;
}

void Core::check_program_result(Entry& entry, const aly::Result& dut) {
  if (log) {
    std::fprintf(log, "C %016llx %08x", (unsigned long long)entry.pc, entry.insn);
    if (dut.exc) std::fprintf(log, " T %u %u %llx", dut.cause, dut.vstart, (unsigned long long)dut.tval);
    else if (dut.rd_kind) std::fprintf(log, " R %u %u %llx", dut.rd_kind, dut.rd, (unsigned long long)dut.data);
    std::fputc('\n', log);
  }
  if (!ref_.started()) ref_.start(model_config(), initial, image_ranges);

  // the mirror is stable while a memory instruction is held, so the setting now is the one it was checked against
  unsigned opcode = entry.insn & 0x7f;
  if (opcode == 0x07 || opcode == 0x27) {
    aly::ModelConfig now = model_config();
    if (std::memcmp(now.pmp_cfg, ref_.config.pmp_cfg, 8) || std::memcmp(now.pmp_addr, ref_.config.pmp_addr, sizeof now.pmp_addr) ||
        now.priv != ref_.config.priv)
      ref_.set_pmp(now);
  }

  // a watchdog abort of a TCM access ends at the first element not performed, which only the design knows;
  // the model performs every element before it, so memory and registers are still checked
  if (watchdog_tcm && dut.exc && (dut.cause == 5 || dut.cause == 7) && dut.tval == 0) ref_.abort_next(dut.vstart);

  // a port still in quarantine refuses the instruction's AXI accesses; one that left quarantine while the
  // instruction was held may have refused them or not, and the design's trap tells which, or for a
  // fault-only-first load that trims vl, a refusal that the watcher saw after its issue
  bool refused = std::any_of(l2_.refusals.begin(), l2_.refusals.end(), [&](uint64_t at) { return at >= entry.issued_at; });
  ref_.set_port_quarantine(l2_.quarantine() || (entry.saw_quarantine && (dut.exc || refused)));
  aly::Issue issue{entry.insn, entry.rs1, entry.rs2, entry.frm};
  aly::Result expected = ref_.execute(issue);
  if (log) {
    for (auto& write : ref_.vreg_writes) {
      std::fprintf(log, "V %d ", write.index);
      for (int i = 63; i >= 0; i--) std::fprintf(log, "%02x", write.bytes[i]);
      std::fputc('\n', log);
    }
    for (auto& write : ref_.mem_writes)
      std::fprintf(log, "M %llx %u %llx\n", (unsigned long long)write.addr, write.size, (unsigned long long)write.data);
  }

  // an access to a target that never answers ends by the watchdog (tval 0) when its budget runs out before the
  // response timeout
  if (expected.exc && (expected.cause == 5 || expected.cause == 7) && wdog_budget < axi_timeout) {
    L2Kind kind = l2_.kind_at(expected.tval);
    if (kind == L2Kind::kHang || kind == L2Kind::kHangData) {
      expected.tval = 0;
      expected.source = 9;
    }
  }

  const char* what = nullptr;
  if (dut.exc != expected.exc) what = "exception";
  else if (dut.exc && (dut.cause != expected.cause || dut.vstart != expected.vstart || dut.tval != expected.tval)) what = "cause, vstart or tval";
  else if (!dut.exc && !(expected.rd_kind == 1 && expected.rd == 0 && dut.rd_kind <= 1 && dut.rd == 0) &&
           (dut.rd_kind != expected.rd_kind || (dut.rd_kind && (dut.rd != expected.rd || dut.data != expected.data))))
    what = "scalar result";
  else if (!dut.exc && dut.fflags != expected.fflags) what = "fflags";
  if (what)
    fail("pc %#llx insn %08x: %s differs: design exc %d cause %u vstart %u tval %#llx rd %u:%u data %#llx fflags %02x; "
         "model exc %d cause %u vstart %u tval %#llx rd %u:%u data %#llx fflags %02x",
         (unsigned long long)entry.pc, entry.insn, what, dut.exc, dut.cause, dut.vstart, (unsigned long long)dut.tval,
         dut.rd_kind, dut.rd, (unsigned long long)dut.data, dut.fflags, expected.exc, expected.cause, expected.vstart,
         (unsigned long long)expected.tval, expected.rd_kind, expected.rd, (unsigned long long)expected.data, expected.fflags);
  if (dut.exc) {
    ended_source_ = expected.source;
    last_trap_cycle = cycle;
    last_trap_insn = entry.insn;
    if (on_trap) on_trap(expected, opcode == 0x27);
  }

  // AXI writes of this instruction, exactly once each, in element order for ordered scatters
  bool ordered = opcode == 0x27 && field(entry.insn, 27, 26) == 3;
  size_t cursor = 0;
  std::set<uint64_t> bursts;
  for (auto& write : ref_.mem_writes) {
    if (in_tcm(write.addr)) continue;
    for (unsigned i = 0; i < write.size; i++) {
      uint64_t addr = write.addr + i;
      uint8_t value = uint8_t(write.data >> (8 * i));
      size_t found = l2_.written.size();
      for (size_t k = ordered ? cursor : 0; k < l2_.written.size(); k++)
        if (l2_.written[k].addr == addr) {
          found = k;
          break;
        }
      if (found == l2_.written.size()) {
        fail("pc %#llx insn %08x: AXI write of byte %#llx missing%s", (unsigned long long)entry.pc, entry.insn,
             (unsigned long long)addr, ordered ? " or out of element order" : "");
        continue;
      }
      if (l2_.written[found].data != value)
        fail("pc %#llx insn %08x: AXI byte %#llx written %02x, model %02x", (unsigned long long)entry.pc, entry.insn,
             (unsigned long long)addr, l2_.written[found].data, value);
      bursts.insert(l2_.written[found].burst);
      l2_.written.erase(l2_.written.begin() + found);
      cursor = found;
    }
  }

  // a burst that carries the instruction's bytes sets no strobe for a byte of an inactive element
  for (auto& byte : l2_.written)
    if (bursts.count(byte.burst)) {
      fail("pc %#llx insn %08x: AXI byte %#llx written %02x in a burst of the instruction, but no active element writes it",
           (unsigned long long)entry.pc, entry.insn, (unsigned long long)byte.addr, byte.data);
      break;
    }
}

// harness sequences: state dumps at faults and at the end, memory compares

void Core::queue_memory_compare(uint64_t base, uint64_t size) {
  Pending step;
  step.wait = true;
  step.drained = true;
  step.action = [this, base, size]() {
    for (uint64_t addr = base & ~7ull; addr < base + size; addr += 8) {
      // a word with a double-bit error reads as SLVERR through the port, so its bytes are not compared
      if (ecc_double_at(addr - TCM_BASE)) continue;
      uint64_t word = 0;
      if (!tcm_backdoor().read(addr - TCM_BASE, word)) {
        fail("TCM word %#llx: check bits are not those of its data %016llx", (unsigned long long)addr, (unsigned long long)word);
        return;
      }
      for (unsigned i = 0; i < 8; i++) {
        uint8_t got = uint8_t(word >> (8 * i)), expected = ref_.read8(addr + i);
        if (got != expected) {
          fail("TCM byte %#llx: %02x, model %02x", (unsigned long long)(addr + i), got, expected);
          return;
        }
      }
    }
  };
  harness_.push_back(step);
}

void Core::queue_dump(bool at_end, bool memory_fault) {
  dumps++;
  auto vector_step = [this](uint32_t insn, uint64_t rs1, std::function<void(const aly::Result&)> check) {
    Pending step;
    step.vector = true;
    step.insn = insn;
    step.rs1 = rs1;
    step.on_result = std::move(check);
    harness_.push_back(step);
  };
  auto csr_check = [this](const char* name, std::function<uint64_t()> expected) {
    return [this, name, expected](const aly::Result& result) {
      if (ref_.started() && result.data != expected())
        fail("%s is %#llx, model %#llx", name, (unsigned long long)result.data, (unsigned long long)expected());
    };
  };

  Pending force;
  force.wait = true;
  force.action = [this]() { pins_forced_ = true; };
  harness_.push_back(force);

  auto saved_vstart = std::make_shared<uint64_t>(0);
  vector_step(CSRRS_X5 | (0xC20u << 20), 0, csr_check("vl", [this]() { return ref_.vl(); }));
  vector_step(CSRRS_X5 | (0xC21u << 20), 0, csr_check("vtype", [this]() { return ref_.vtype(); }));
  vector_step(CSRRS_X5 | (0x00Au << 20), 0, csr_check("vxrm", [this]() { return uint64_t(ref_.vxrm()); }));
  vector_step(CSRRS_X5 | (0x009u << 20), 0, csr_check("vxsat", [this]() { return uint64_t(ref_.vxsat()); }));
  vector_step(CSRRS_X5 | (0x008u << 20), 0, [this, saved_vstart](const aly::Result& result) {
    *saved_vstart = result.data;
    if (ref_.started() && result.data != ref_.vstart())
      fail("vstart is %llu, model %llu", (unsigned long long)result.data, (unsigned long long)ref_.vstart());
  });
  vector_step(CSRRWI_X0 | (0x008u << 20), 0, nullptr);
  for (unsigned group = 0; group < 4; group++) vector_step(whole_store(group * 8, 8), DUMP_BASE + group * 512, nullptr);

  // the restore takes its operand when it is issued, after the read above has returned
  Pending restore_vstart;
  restore_vstart.wait = true;
  restore_vstart.action = [this, saved_vstart]() {
    Entry entry;
    entry.kind = Kind::kHarness;
    entry.insn = CSRRW_X0_X6 | (0x008u << 20);
    entry.rs1 = *saved_vstart;
    entry.id = next_id_;
    next_id_ = (next_id_ + 1) & 31;
    entry.commit_due = 0;
    offer_ = entry;
    offer_shown_ = false;
  };
  harness_.push_back(restore_vstart);

  // registers through the port at the end, where it also reads what the vector side has just stored, and
  // through the backdoor at faults
  auto check_registers = [this](const std::vector<uint64_t>& data) {
    if (!ref_.started()) return;
    for (int index = 0; index < 32; index++) {
      const uint8_t* expected = ref_.vreg(index);
      for (int byte = 0; byte < 64; byte++) {
        unsigned word = index * 8 + byte / 8;
        uint8_t got = word < data.size() ? uint8_t(data[word] >> (8 * (byte % 8))) : 0;
        if (got != expected[byte]) {
          fail("v%d byte %d: %02x, model %02x", index, byte, got, expected[byte]);
          break;
        }
      }
    }
  };
  auto dump = std::make_shared<std::vector<uint64_t>>(DUMP_SIZE / 8, 0);
  if (at_end) {
    for (int part = 0; part < 4; part++) {
      SubTransfer piece;
      piece.addr = DUMP_BASE + part * 512;
      piece.beats = 64;
      for (int i = 0; i < 64; i++) {
        piece.data.push_back(0);
        piece.strb.push_back(0);
        piece.expect.push_back(0);
      }
      piece.done = [dump, part, check_registers](const SubTransfer&, const std::vector<uint64_t>& data, const std::vector<int>&) {
        for (size_t beat = 0; beat < data.size() && beat < 64; beat++) (*dump)[part * 64 + beat] = data[beat];
        if (part == 3) check_registers(*dump);
      };
      Pending step;
      step.wait = part == 0;
      step.action = [this, piece]() { sub_.push(piece); };
      harness_.push_back(step);
    }
  } else {
    Pending step;
    step.wait = true;
    step.drained = true;
    step.action = [this, dump, check_registers]() {
      for (uint64_t word = 0; word < DUMP_SIZE / 8; word++)
        if (!tcm_backdoor().read(DUMP_BASE - TCM_BASE + word * 8, (*dump)[word]))
          fail("TCM word %#llx: check bits are not those of its data", (unsigned long long)(DUMP_BASE + word * 8));
      check_registers(*dump);
    };
    harness_.push_back(step);
  }

  for (auto& range : at_end ? check_ranges : fault_ranges)
    if (at_end || memory_fault) queue_memory_compare(range.first, range.second);

  Pending release;
  release.wait = true;
  release.action = [this, at_end]() {
    pins_forced_ = false;
    if (at_end) {
      if (ref_.started()) {
        for (uint64_t page : memory_.page_numbers())
          for (uint64_t addr = page * SparseMemory::PAGE; addr < (page + 1) * SparseMemory::PAGE; addr++)
            if (memory_.read8(addr) != ref_.read8(addr) && addr != tohost_) {
              fail("L2 byte %#llx: %02x, model %02x", (unsigned long long)addr, memory_.read8(addr), ref_.read8(addr));
              break;
            }
      }
      if (!l2_.written.empty()) fail("%zu AXI bytes written that no committed instruction accounts for", l2_.written.size());
      state_ = State::kDone;
    } else {
      state_ = State::kRun;
    }
  };
  harness_.push_back(release);
  state_ = State::kHarness;
}

void Core::run_harness() {
  while (!harness_.empty()) {
    Pending& step = harness_.front();
    if (step.wait && (!vector_idle() || !sub_.idle())) return;
    if (step.drained && cycle < undrained_at_ + DRAINED_CYCLES) {
      // the macros are read only once every store write has reached them
      if (!drained_wait_from_) drained_wait_from_ = cycle;
      if (cycle - drained_wait_from_ < DRAINED_WAIT_LIMIT) return;
      fail("store drained low for %llu cycles with no vector instruction outstanding", (unsigned long long)DRAINED_WAIT_LIMIT);
    }
    drained_wait_from_ = 0;
    if (step.vector) {
      if (offer_ || inflight_.size() >= settings.max_inflight) return;
      Entry entry;
      entry.kind = Kind::kHarness;
      entry.insn = step.insn;
      entry.rs1 = step.rs1;
      entry.store = (step.insn & 0x7f) == 0x27;
      entry.on_result = step.on_result;
      entry.id = next_id_;
      next_id_ = (next_id_ + 1) & 31;
      offer_ = entry;
      offer_shown_ = false;
      harness_.pop_front();
      return;
    }
    auto action = step.action;
    harness_.pop_front();
    if (action) action();
    if (offer_) return;
  }
}

void Core::step(bool in_reset) {
  if (release_pending_ && !in_reset && cycle >= release_at_) {
    release_pending_ = false;
    l2_.release_hang(release_addr_);
    ref_.release_hang(release_addr_);
  }
  if (in_reset) return;
  issue_delayed_writes();
  if (state_ == State::kDone) return;
  if (sub_wait_) return;
  if (state_ == State::kHarness) {
    run_harness();
    return;
  }
  if (offer_ || junk_kill_pending_) return;
  if (junk_left_ > 0) {
    make_junk();
    return;
  }
  if (waiting_result_) return;
  if (state_ == State::kDrain) {
    if (vector_idle() && sub_.idle()) queue_dump(true);
    return;
  }
  for (unsigned i = 0; i < settings.max_ipc && state_ == State::kRun; i++)
    if (execute_one() != Step::kNext) break;
}

}  // namespace tb
