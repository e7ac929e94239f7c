#pragma once

#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Valy_vpu.h"
#include "tb_ref.h"
#include "tb_util.h"

namespace tb {

// vector-side TCM writes as the bank takes them, reported by aly_tcm_watch
struct BankWrite {
  uint64_t cycle;
  unsigned bank;
  uint64_t addr;    // byte address of the word
  uint64_t data;
  uint8_t strb;
  bool err = false;
};

extern bool store_answers_bound;

// the store unit's answer to one TCM write, with the elements the write performs
struct StoreAnswer {
  uint64_t cycle;
  bool err;
  bool dropped;
  unsigned iq;
  unsigned elem;
  unsigned joined;
  unsigned field;
  unsigned field_last;
  bool word;        // a whole word of a unit-stride group
  bool seg;         // fields of one segment
  unsigned size;
  uint64_t addr;
};

// instructions between issue and result in program order, as the coprocessor port shows them; ids can
// repeat among them after kills, so results are matched by order
class PortOrder {
 public:
  struct Entry {
    unsigned id;
    uint32_t insn;
    uint64_t rs1;
    uint64_t issued;
    uint64_t presented = 0;
    bool committed = false;
  };
  // the oldest entry once its result is taken this cycle, else null
  const Entry* sample(Valy_vpu* top);
  void clear() { entries_.clear(); }

 private:
  std::deque<Entry> entries_;
  Entry taken_;
};

// checks every vector store against the reference model's element writes: the writes to each TCM word
// perform its elements once each, as runs of consecutive elements in element order with the later
// element's bytes winning, and ordered scatters keep element order across words
class StoreWatch {
 public:
  explicit StoreWatch(Reference& reference);
  ~StoreWatch();
  void sample(Valy_vpu* top, bool in_reset);
  void reset();
  void finish(bool bank_report);

  void grant(unsigned bank, bool write, unsigned word, uint64_t data, uint8_t strb);
  void response(unsigned bank, bool write, bool err);
  void waiting(unsigned bank);
  void answer(unsigned bank, const StoreAnswer& answer);

  bool enabled = true;
  std::function<void(uint64_t word_addr)> on_grant;   // every vector-side grant, reads included
  uint64_t stores_checked = 0, bytes_checked = 0, ordered_checked = 0, order_failures = 0, writes_seen = 0, writes_failed = 0;
  uint64_t writes_identified = 0;
  uint64_t bank_waits[8][8] = {};   // vector request not taken, by bank and cycle mod 8

 private:
  struct Expected {
    uint64_t cycle;
    uint32_t insn;
    uint64_t rs1;
    bool dump;
    std::vector<MemWrite> writes;
    std::vector<unsigned> places;   // each write's place among all the model's writes of the store
  };
  struct Identified {
    BankWrite write;
    StoreAnswer answer;
  };
  void check(const Expected& expected);
  void check_values(const Expected& expected);
  bool check_exact(const Expected& expected, const std::vector<size_t>& group, std::map<uint64_t, std::pair<uint64_t, uint64_t>>& span,
                   std::string& problem);
  void pair_answers();
  void mismatch(const Expected& expected, const char* format, ...) __attribute__((format(printf, 3, 4)));

  Reference& ref_;
  PortOrder order_;
  std::deque<BankWrite> pending_[8];
  std::deque<BankWrite> responded_[8];
  std::deque<StoreAnswer> answers_[8];
  std::deque<BankWrite> performed_;
  std::deque<StoreAnswer> performed_answers_;   // beside performed_, one each
  std::deque<Expected> expected_;
  bool broken_ = false;
};

// issue-to-result latency of every indexed access, one line per instruction
class BoundLog {
 public:
  BoundLog(Reference& reference, const std::string& path);
  ~BoundLog();
  bool active() const { return file_ != nullptr; }
  void sample(Valy_vpu* top, bool in_reset);
  uint64_t measured = 0;

 private:
  Reference& ref_;
  FILE* file_ = nullptr;
  PortOrder order_;
};

}  // namespace tb
