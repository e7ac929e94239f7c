#pragma once

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <tuple>
#include <vector>

#include "aly_model.h"
#include "encode.h"

struct Tally {
  int passed = 0;
  int failed = 0;
  std::string group;
};

extern Tally tally;

inline void expect(bool condition, const char* what, uint64_t got = 0, uint64_t want = 0) {
  if (condition) {
    ++tally.passed;
    return;
  }
  ++tally.failed;
  std::printf("FAIL %s: %s (got 0x%" PRIx64 ", want 0x%" PRIx64 ")\n", tally.group.c_str(), what,
              got, want);
}

inline void expect_eq(uint64_t got, uint64_t want, const char* what) {
  expect(got == want, what, got, want);
}

struct MemWrite {
  uint64_t addr;
  unsigned size;
  uint64_t data;
};

struct Env {
  aly::ModelConfig config;
  std::unique_ptr<aly::Model> model;
  std::vector<MemWrite> mem_writes;
  std::vector<int> reg_writes;

  explicit Env(const aly::ModelConfig& c = aly::ModelConfig()) : config(c) {
    model = std::make_unique<aly::Model>(config);
    aly::Observer observer;
    observer.on_mem_write = [this](uint64_t addr, unsigned size, uint64_t data) {
      mem_writes.push_back({addr, size, data});
    };
    observer.on_vreg_write = [this](int reg, const uint8_t*) { reg_writes.push_back(reg); };
    model->set_observer(observer);
  }

  aly::Result run(uint32_t insn, uint64_t rs1 = 0, uint64_t rs2 = 0, uint8_t frm = 0) {
    return model->execute({insn, rs1, rs2, frm});
  }

  // vsetvli x1, x1 with the given AVL
  uint64_t vset(unsigned sew, int lmul_log2, uint64_t avl) {
    return run(enc::vsetvli(1, 1, enc::vtypei(sew, lmul_log2)), avl).data;
  }

  void set_vstart(uint64_t value) { run(enc::csr(1, 0, 1, 0x008), value); }

  uint64_t get(unsigned reg, uint64_t index, unsigned eew) const {
    uint64_t offset = index * (eew / 8);
    uint64_t value = 0;
    std::memcpy(&value, model->vreg(static_cast<int>(reg + offset / 64)) + offset % 64, eew / 8);
    return value;
  }

  void set(unsigned reg, uint64_t index, unsigned eew, uint64_t value) {
    uint64_t offset = index * (eew / 8);
    int r = static_cast<int>(reg + offset / 64);
    uint8_t bytes[64];
    std::memcpy(bytes, model->vreg(r), 64);
    std::memcpy(bytes + offset % 64, &value, eew / 8);
    model->set_vreg(r, bytes);
  }

  void fill(unsigned reg, unsigned count, uint8_t byte) {
    uint8_t bytes[64];
    std::memset(bytes, byte, 64);
    for (unsigned r = 0; r < count; ++r) model->set_vreg(static_cast<int>(reg + r), bytes);
  }

  bool bit(unsigned reg, uint64_t index) const { return (get(reg, index / 8, 8) >> (index % 8)) & 1; }

  void set_mask(unsigned reg, uint64_t bits) {
    fill(reg, 1, 0);
    for (unsigned i = 0; i < 8; ++i) set(reg, i, 8, (bits >> (8 * i)) & 0xff);
  }

  uint64_t load(uint64_t addr, unsigned size) const {
    uint64_t value = 0;
    for (unsigned b = 0; b < size; ++b) value |= static_cast<uint64_t>(model->read8(addr + b)) << (8 * b);
    return value;
  }

  void store(uint64_t addr, unsigned size, uint64_t value) {
    for (unsigned b = 0; b < size; ++b) model->write8(addr + b, static_cast<uint8_t>(value >> (8 * b)));
  }
};

void test_config();
void test_integer();
void test_fixed_point();
void test_widening();
void test_mask();
void test_permute();
void test_reduction();
void test_perm_rules();
void test_memory();
void test_faults();
void test_quarantine();
void test_pmp();
void test_fp();
void test_softfp_random();
