#pragma once

#include <cstdint>
#include <cstring>
#include <memory>
#include <set>
#include <unordered_map>

#include "aly_model.h"

namespace aly {

struct Trap {
  uint8_t cause;
  uint64_t tval;
  uint8_t source;
};

// FLOG_INFO.SOURCE of a trap
constexpr uint8_t kSourceIllegal = 1;
constexpr uint8_t kSourceMisaligned = 2;
constexpr uint8_t kSourcePmp = 3;
constexpr uint8_t kSourceRange = 4;
constexpr uint8_t kSourceEcc = 5;
constexpr uint8_t kSourceSlverr = 6;
constexpr uint8_t kSourceDecerr = 7;
constexpr uint8_t kSourceTimeout = 8;
constexpr uint8_t kSourceWatchdog = 9;
constexpr uint8_t kSourceQuarantine = 10;

constexpr uint8_t kCauseIllegal = 2;
constexpr uint8_t kCauseLoadMisaligned = 4;
constexpr uint8_t kCauseLoadAccess = 5;
constexpr uint8_t kCauseStoreMisaligned = 6;
constexpr uint8_t kCauseStoreAccess = 7;

constexpr unsigned kOpIvv = 0, kOpFvv = 1, kOpMvv = 2, kOpIvi = 3, kOpIvx = 4, kOpFvf = 5,
                   kOpMvx = 6, kOpCfg = 7;

inline uint64_t width_mask(unsigned bits) { return bits >= 64 ? ~0ull : (1ull << bits) - 1; }

inline uint64_t sext(uint64_t value, unsigned bits) {
  if (bits >= 64) return value;
  uint64_t m = 1ull << (bits - 1);
  value &= width_mask(bits);
  return (value ^ m) - m;
}

inline int64_t as_signed(uint64_t value, unsigned bits) {
  return static_cast<int64_t>(sext(value, bits));
}

struct Model::Impl {
  explicit Impl(const ModelConfig& c) : config(c) {}

  ModelConfig config;
  Observer observer;

  // architectural state
  uint8_t vrf[32 * kVlenBytes] = {};
  uint64_t vl = 0;
  uint64_t vtype = 1ull << 63;
  uint64_t vstart = 0;
  uint8_t vxrm = 0;
  bool vxsat = false;

  // vtype decoded
  bool vill = true;
  unsigned sew = 8;
  int lmul8 = 8;   // LMUL x 8
  uint64_t vlmax = 0;

  // memory
  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages;
  std::set<uint64_t> ecc_words;
  int64_t abort_at = -1;

  // bases of hung regions that owe a response; the AXI port is in quarantine while any does
  std::set<uint64_t> unanswered;
  bool port_quarantine = false;
  bool in_quarantine() const { return port_quarantine || !unanswered.empty(); }

  // instruction in flight
  uint8_t snapshot[32 * kVlenBytes] = {};
  uint32_t written = 0;
  uint32_t insn = 0;
  uint64_t rs1 = 0;
  uint64_t rs2 = 0;
  uint8_t frm = 0;
  unsigned funct3 = 0, funct6 = 0;
  unsigned vd = 0, vs1 = 0, vs2 = 0;
  bool vm = true;
  uint8_t fflags = 0;
  Result result;

  Result execute(const Issue& issue);
  void reset();
  void decode_vtype(uint64_t value);

  [[noreturn]] void illegal() const { throw Trap{kCauseIllegal, insn, kSourceIllegal}; }
  void require(bool condition) const {
    if (!condition) illegal();
  }

  // element access; sources read the snapshot taken at the start of the instruction
  uint64_t src(unsigned reg, uint64_t index, unsigned eew) const {
    uint64_t offset = reg * kVlenBytes + index * (eew / 8);
    uint64_t value = 0;
    std::memcpy(&value, snapshot + offset, eew / 8);
    return value;
  }
  uint64_t cur(unsigned reg, uint64_t index, unsigned eew) const {
    uint64_t offset = reg * kVlenBytes + index * (eew / 8);
    uint64_t value = 0;
    std::memcpy(&value, vrf + offset, eew / 8);
    return value;
  }
  void put(unsigned reg, uint64_t index, unsigned eew, uint64_t value) {
    uint64_t offset = reg * kVlenBytes + index * (eew / 8);
    std::memcpy(vrf + offset, &value, eew / 8);
    written |= 1u << (offset / kVlenBytes);
  }
  bool src_bit(unsigned reg, uint64_t index) const {
    return (snapshot[reg * kVlenBytes + index / 8] >> (index % 8)) & 1;
  }
  void put_bit(unsigned reg, uint64_t index, bool value) {
    uint8_t& byte = vrf[reg * kVlenBytes + index / 8];
    byte = static_cast<uint8_t>((byte & ~(1u << (index % 8))) | (value ? 1u << (index % 8) : 0));
    written |= 1u << reg;
  }
  bool active(uint64_t index) const { return vm || src_bit(0, index); }

  // legality helpers
  static int regs(int emul8) { return emul8 <= 8 ? 1 : emul8 / 8; }
  void check_group(unsigned reg, int emul8) const {
    require(emul8 >= 1 && emul8 <= 64);
    require(reg % regs(emul8) == 0);
  }
  void check_overlap(unsigned d, int d_emul8, unsigned d_eew, unsigned s, int s_emul8,
                     unsigned s_eew) const;
  void check_no_overlap(unsigned a, int a_emul8, unsigned b, int b_emul8) const;
  void check_masked_dst(unsigned reg) const {
    if (!vm) require(reg != 0);
  }
  void require_vtype() const { require(!vill); }
  void check_fp(unsigned width) const;

  // execution units
  void exec_vset();
  void exec_csr();
  void exec_opv();
  void exec_int();
  void exec_mvx();
  void exec_fp();
  bool exec_perm();
  void exec_perm_int();
  void exec_perm_mask();
  void exec_perm_fp();
  void exec_reduce_int();
  void exec_reduce_fp();
  void exec_load_store(bool store);

  // memory
  uint8_t* page(uint64_t addr, bool create);
  uint8_t mem_read8(uint64_t addr) const;
  void mem_write8(uint64_t addr, uint8_t value);
  RegionKind region_of(uint64_t addr) const;
  const Region* region_at(uint64_t addr) const;
  bool pmp_allows(uint64_t addr, unsigned size, bool store) const;
};

}  // namespace aly
