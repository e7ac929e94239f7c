#pragma once

#include <deque>
#include <functional>

#include "Valy_vpu.h"
#include "tb_util.h"

namespace tb {

// APB register block as the scalar core sees it
constexpr uint64_t TB_APB_BASE = 0x03010000ull;
constexpr uint64_t TB_APB_SIZE = 0x1000ull;

// a 32-bit register access of the scalar core, carried out by the harness as one APB transfer
struct RegisterAccess {
  uint32_t addr = 0;
  bool write = false;
  uint32_t data = 0;
  uint8_t strb = 0xf;
  std::function<void(uint32_t data, bool error)> done;
};

// one transaction on the AXI subordinate port of the TCM
struct SubTransfer {
  bool write = false;
  uint64_t addr = 0;
  unsigned beats = 1;
  unsigned size = 3;
  unsigned burst = 1;                   // 0 FIXED, 1 INCR, 2 WRAP
  std::vector<uint64_t> data;           // one per beat, in the 64-bit lane
  std::vector<uint8_t> strb;            // one per beat
  std::vector<int> expect;              // expected response per beat (write: first entry), -1 not checked
  uint64_t queued_at = 0;
  std::function<void(const SubTransfer&, const std::vector<uint64_t>&, const std::vector<int>&)> done;
};

// address of one beat of an AXI burst
uint64_t sub_beat_addr(const SubTransfer& transfer, unsigned beat);
// byte lanes of one beat on the 64-bit bus
uint8_t sub_beat_lanes(const SubTransfer& transfer, unsigned beat);

// AXI manager driving the subordinate port: harness loads and dumps, scalar core accesses to the TCM and
// random DMA traffic into a scratch range that the programs leave alone
class SubDriver {
 public:
  explicit SubDriver(Rng& rng) : rng_(rng) {}

  void push(SubTransfer transfer, bool urgent = false) {
    if (urgent)
      queue_.push_front(std::move(transfer));
    else
      queue_.push_back(std::move(transfer));
  }
  bool idle() const { return queue_.empty() && !active_ && !triggered(); }
  // a transfer started when the vector side is granted an access to its word, after delay cycles
  void arm(SubTransfer transfer, unsigned delay);
  void vector_grant(uint64_t word_addr);
  size_t armed_left() const { return armed_.size(); }
  void reset();
  void drive(Valy_vpu* top, bool in_reset);
  void sample(Valy_vpu* top, bool in_reset);

  // random traffic
  bool traffic = false;
  double traffic_probability = 0.02;
  bool saturate = false;   // back-to-back long bursts of partial writes, so the port wants its slot on every bank
  uint64_t scratch_base = TCM_BASE + 0x18000;
  uint64_t scratch_size = 0x4000;
  double ready_probability = 0.8;
  uint64_t timeout = 4000;
  uint64_t transfers_done = 0;
  uint64_t worst_wait = 0;
  uint64_t slverr_responses = 0;   // beats since the last reset
  uint64_t bursts_by_kind[3] = {}, narrow_bursts = 0;
  // the scratch range in the TCM against what the random traffic wrote there
  void compare_scratch();
  bool hung = false;
  std::function<void(RegisterAccess)> registers;   // the harness's APB manager

 private:
  void start_traffic();
  bool triggered() const;
  struct Armed {
    SubTransfer transfer;
    unsigned delay;
    uint64_t due = 0;
  };
  std::vector<Armed> armed_;

  Rng& rng_;
  std::deque<SubTransfer> queue_;
  bool active_ = false;
  SubTransfer current_;
  unsigned id_ = 0;
  bool addr_done_ = false;
  unsigned beat_ = 0;
  std::vector<uint64_t> rdata_;
  std::vector<int> resp_;
  uint64_t started_ = 0;
  uint64_t last_progress_ = 0;
  bool r_ready_ = false, b_ready_ = false;
  SparseMemory scratch_;
  SparseMemory known_;
  bool traffic_write_pending_ = false;
};

}  // namespace tb
