#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

namespace tb {

extern uint64_t cycle;

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t value) { engine_.seed(value); }
  uint64_t next() { return engine_(); }
  uint64_t range(uint64_t low, uint64_t high) { return low + (high > low ? next() % (high - low + 1) : 0); }
  bool chance(double probability) { return probability > 0 && (next() % 1000000) < probability * 1000000.0; }

 private:
  std::mt19937_64 engine_;
};

// failures are counted and the first few printed, the run goes on until the end or the watchdog
void fail(const char* format, ...) __attribute__((format(printf, 1, 2)));
void note(const char* format, ...) __attribute__((format(printf, 1, 2)));
int failure_count();
extern bool verbose;
extern bool reset_settled;   // a clock edge has passed since reset was asserted

class SparseMemory {
 public:
  static constexpr uint64_t PAGE = 4096;

  uint8_t read8(uint64_t addr) const {
    auto it = pages_.find(addr / PAGE);
    return it == pages_.end() ? 0 : it->second[addr % PAGE];
  }
  void write8(uint64_t addr, uint8_t value) { page(addr)[addr % PAGE] = value; }
  uint64_t read(uint64_t addr, unsigned size) const {
    uint64_t value = 0;
    for (unsigned i = 0; i < size; i++) value |= uint64_t(read8(addr + i)) << (8 * i);
    return value;
  }
  void write(uint64_t addr, unsigned size, uint64_t value) {
    for (unsigned i = 0; i < size; i++) write8(addr + i, uint8_t(value >> (8 * i)));
  }
  std::vector<uint64_t> page_numbers() const {
    std::vector<uint64_t> list;
    for (auto& entry : pages_) list.push_back(entry.first);
    return list;
  }

 private:
  uint8_t* page(uint64_t addr) {
    auto& slot = pages_[addr / PAGE];
    if (slot.empty()) slot.assign(PAGE, 0);
    return slot.data();
  }
  std::map<uint64_t, std::vector<uint8_t>> pages_;
};

// address map shared by the scalar core, the bus models and the harness
constexpr uint64_t TCM_BASE = 0x10000000ull;
constexpr uint64_t TCM_SIZE = 0x20000ull;
constexpr uint64_t TB_CTRL_BASE = 0x03000000ull;
// cycles the PMP pins must hold a new value before the issue handshake of a vector memory instruction
constexpr uint64_t PMP_MIRROR_SETUP = 3;
constexpr uint64_t TB_CTRL_SIZE = 0x1000ull;
constexpr uint64_t DUMP_BASE = TCM_BASE + 0x1F800ull;
constexpr uint64_t DUMP_SIZE = 0x800ull;

constexpr unsigned MAXI_OUTSTANDING = 8;
// write bursts of unit-stride AXI stores: 0 for one per element group, 8 for runs cut into bursts of 8 beats
constexpr unsigned AXI_BURST_BEATS = 8;

inline bool in_tcm(uint64_t addr) { return addr >= TCM_BASE && addr < TCM_BASE + TCM_SIZE; }

}  // namespace tb
