#pragma once

#include <deque>
#include <functional>
#include <optional>

#include "Valy_vpu.h"
#include "tb_elf.h"
#include "tb_l2.h"
#include "tb_ref.h"
#include "tb_sub.h"
#include "tb_util.h"

namespace tb {

struct CoreSettings {
  double issue_valid_probability = 0.7;
  unsigned commit_delay_max = 6;
  double result_ready_probability = 0.7;
  double junk_probability = 0.05;
  double rekill_probability = 0.02;
  double bad_commit_probability = 0;   // commit messages whose id matches no instruction held, which the VPU ignores
  unsigned max_inflight = 24;
  unsigned max_ipc = 2;
  bool fault_memory_check = true;
  bool fault_dump = true;             // registers and memory compared at every memory fault, not only at the end
};

struct ScalarState {
  uint64_t x[32] = {};
  uint64_t f[32] = {};
  uint64_t pc = 0;
  uint8_t frm = 0;
  uint8_t fflags = 0;
};

// RV64IMFD + Zicsr core that offloads vector instructions through the coprocessor port
class Core {
 public:
  Core(SparseMemory& memory, SubDriver& sub, L2Model& l2, Reference& reference, Rng& rng)
      : memory_(memory), sub_(sub), l2_(l2), ref_(reference), rng_(rng) {}

  CoreSettings settings;
  std::vector<std::pair<uint64_t, uint64_t>> check_ranges;   // TCM ranges compared at the end
  std::vector<std::pair<uint64_t, uint64_t>> fault_ranges;   // and at memory faults
  std::vector<std::pair<uint64_t, uint64_t>> image_ranges;   // loaded at start, copied into the model
  SparseMemory initial;                                       // program images, TCM included
  FILE* log = nullptr;

  void start(const ElfImage& image, bool fresh = true);
  void vpu_reset();                 // the VPU and the bus models were reset under this core
  void prime();                     // run up to the first vector instruction so it issues at once
  void drive(Valy_vpu* top, bool in_reset);
  void settle(Valy_vpu* top);       // after the first evaluation: withdraw issue and commit on an exception
  void sample(Valy_vpu* top, bool in_reset);
  void step(bool in_reset);

  bool done() const { return started_ && state_ == State::kDone; }
  uint64_t exit_code() const { return exit_code_; }
  uint64_t last_progress() const { return last_progress_; }
  bool waiting_on_vpu() const { return !inflight_.empty() || offer_.has_value() || waiting_result_; }

  // statistics
  uint64_t instructions = 0, vector_issued = 0, results = 0, traps = 0, junk_issued = 0, rekills = 0;
  uint64_t dumps = 0, fault_latency_worst = 0;   // exception result latency from the oldest entry's commit
  uint64_t illegal_reported = 0;                  // since the last reset
  uint64_t mirror_issues_at_edge = 0;             // vector memory issues in the first cycle the PMP mirror rule allows
  uint64_t bad_commits = 0;                       // commit messages with a wrong id, sent on purpose
  bool watchdog_tcm = false;                      // access faults with tval 0 are watchdog aborts at the reported element
  uint32_t wdog_budget = 4096, axi_timeout = 1024;  // as last written over APB
  // every program trap as the model gives it, source included, and whether the instruction is a store
  std::function<void(const aly::Result& trap, bool store)> on_trap;
  uint64_t last_trap_cycle = 0;
  uint32_t last_trap_insn = 0;                    // the instruction of the last program trap

 private:
  enum class Kind { kProgram, kJunk, kHarness };
  enum class State { kRun, kDrain, kHarness, kDone };

  struct Entry {
    unsigned id = 0;
    Kind kind = Kind::kProgram;
    uint32_t insn = 0;
    uint64_t rs1 = 0, rs2 = 0;
    uint8_t frm = 0;
    uint64_t pc = 0;
    ScalarState checkpoint;
    bool committed = false;
    uint64_t commit_due = 0;
    uint64_t issued_at = 0;
    bool store = false;
    bool saw_quarantine = false;     // the AXI port was in quarantine at some point while it was held
    int rd_kind = 0;                 // scalar destination the core expects: 0 none, 1 x, 2 f
    std::function<void(const aly::Result&)> on_result;
  };

  struct Pending {                   // a harness step: vector instruction or callback
    bool vector = false;
    uint32_t insn = 0;
    uint64_t rs1 = 0;
    std::function<void(const aly::Result&)> on_result;
    std::function<void()> action;
    bool wait = false;               // wait for every result and the subordinate port before this step
    bool drained = false;            // and for store drained to have been high for a few cycles
  };

  // execution
  enum class Step { kNext, kStall, kOffered };
  Step execute_one();
  bool is_vector(uint32_t insn) const;
  int vector_rd_kind(uint32_t insn) const;
  Step offer_vector(uint32_t insn);
  void make_junk();
  void trap(uint64_t cause, uint64_t tval, uint64_t pc);
  bool csr_read(unsigned csr, uint64_t& value);
  bool csr_write(unsigned csr, uint64_t value);
  bool load(uint64_t addr, unsigned size, uint64_t& value, bool& blocked);
  bool store(uint64_t addr, unsigned size, uint64_t value, bool& blocked);
  void execute_fp(uint32_t insn, bool& illegal);
  void control_write(uint64_t offset, uint64_t value);
  void issue_delayed_writes();
  uint64_t control_read(uint64_t offset) const;

  // port handling
  void on_result(Entry& entry, const aly::Result& result);
  void check_program_result(Entry& entry, const aly::Result& dut);
  void drop_from(size_t index);
  void restore(const ScalarState& state);
  bool vector_idle() const { return inflight_.empty() && !offer_.has_value(); }
  aly::ModelConfig model_config() const;

  // harness sequences
  void queue_dump(bool at_end, bool memory_fault = false);
  void queue_memory_compare(uint64_t base, uint64_t size);
  void run_harness();

  SparseMemory& memory_;
  SubDriver& sub_;
  L2Model& l2_;
  Reference& ref_;
  Rng& rng_;

  ScalarState s_;
  State state_ = State::kDone;
  bool started_ = false;
  uint64_t tohost_ = 0;
  uint64_t exit_code_ = 0;
  unsigned priv_ = 3;
  uint64_t mstatus_ = 0, mtvec_ = 0, mepc_ = 0, mcause_ = 0, mtval_ = 0, mscratch_ = 0, mie_ = 0;
  uint8_t pmp_cfg_[8] = {};
  uint64_t pmp_addr_[8] = {};
  uint8_t vector_fflags_ = 0;
  bool pins_forced_ = false;
  uint64_t mirror_changed_at_ = 0;   // first cycle the PMP pins show the latest change
  uint64_t mirror_last_[10] = {};
  uint64_t count_addr_ = 0;
  uint64_t release_addr_ = 0, release_at_ = 0;   // a hung target released by the harness at a set cycle
  bool release_pending_ = false;
  uint8_t ended_source_ = 0;                      // fault source of the program instruction that ended last
  uint64_t dma_data_ = 0, dma_read_data_ = 0, dma_cycles_ = 0, dma_done_ = 0;

  // register writes the program asked the harness to make at a later cycle
  struct DelayedWrite {
    uint64_t due;
    uint32_t addr;
    uint32_t data;
  };
  std::vector<DelayedWrite> delayed_writes_;
  bool is_vector_memory(uint32_t insn) const;

  std::deque<Entry> inflight_;
  std::optional<Entry> offer_;
  bool offer_shown_ = false;
  unsigned next_id_ = 0;
  int junk_left_ = 0;
  bool junk_cooldown_ = false;
  bool junk_kill_pending_ = false;
  bool waiting_result_ = false;
  bool sub_wait_ = false;
  bool sub_failed_ = false;
  bool store_drained_ = false;
  uint64_t store_seen_at_ = 0;
  uint64_t undrained_at_ = 0;
  uint64_t drained_wait_from_ = 0;
  static constexpr uint64_t DRAINED_CYCLES = 4;
  static constexpr uint64_t DRAINED_WAIT_LIMIT = 256;
  bool primed_ = false;

  bool issue_valid_ = false, commit_valid_ = false, commit_kill_ = false, result_ready_ = false;
  bool bad_commit_ = false;
  unsigned bad_commit_id_ = 0;

  // result message held while the core is not ready
  bool result_held_ = false;
  aly::Result held_result_;
  unsigned held_id_ = 0;
  aly::Result read_result(Valy_vpu* top) const;
  size_t commit_index_ = 0;
  uint64_t last_progress_ = 0;
  std::deque<Pending> harness_;
  uint64_t oldest_since_ = 0;
  unsigned oldest_id_ = ~0u;
};

}  // namespace tb
