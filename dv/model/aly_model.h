#pragma once

#include <cstdint>
#include <functional>
#include <vector>

namespace aly {

constexpr unsigned kVlen = 512;
constexpr unsigned kVlenBytes = kVlen / 8;
constexpr unsigned kElen = 64;
constexpr uint64_t kTcmBytes = 128 * 1024;
constexpr unsigned kPaWidth = 40;
constexpr unsigned kPmpRegions = 8;

enum class RegionKind { kTcm, kAxiOkay, kAxiSlverr, kAxiDecerr, kAxiHang };

// one address range of the memory map as the model and the bus models see it; an element
// with any byte in a SLVERR, DECERR or HANG range faults and writes nothing, and ranges that
// unit-stride accesses reach must be 4 KiB aligned so that a failing burst starts there
struct Region {
  uint64_t base;
  uint64_t size;
  RegionKind kind;
};

// pmp_cfg and pmp_addr are encoded as pmpcfg and pmpaddr; priv is 0 U, 1 S, 3 M
struct ModelConfig {
  uint64_t tcm_base = 0x10000000ull;
  std::vector<Region> regions;        // outside TCM; unlisted addresses read as AXI OKAY
  uint8_t pmp_cfg[8] = {};
  uint64_t pmp_addr[8] = {};
  uint8_t priv = 3;
  bool posted_writes = false;
  // write bursts of unit-stride stores to AXI: 0 for one burst per element group, N for runs of
  // consecutive words cut into bursts of N beats of 16 bytes
  unsigned axi_burst_beats = 0;
  // legality of the ISA simulator: every OP-V instruction but vset{i}vl{i} is illegal
  // with vstart != 0, and vmv<nr>r.v is illegal while vill is set
  bool spike_legality = false;
};

// frm is fcsr.frm, and an FP scalar arrives NaN-boxed in rs1
struct Issue {
  uint32_t insn;
  uint64_t rs1;
  uint64_t rs2;
  uint8_t frm;
};

// rd_kind is x for vset{i}vl{i}, CSR accesses, vmv.x.s, vcpop.m and vfirst.m even when rd
// is x0; vstart is the value left behind (0, the faulting element, or unchanged when
// illegal); fflags collects the active elements only
struct Result {
  uint8_t rd_kind = 0;                // 0 none, 1 x, 2 f
  uint8_t rd = 0;
  uint64_t data = 0;
  uint8_t fflags = 0;
  bool exc = false;
  uint8_t cause = 0;
  uint32_t vstart = 0;
  uint64_t tval = 0;
  uint8_t source = 0;                 // reason of the exception as FLOG_INFO.SOURCE gives it
};

// on_mem_write fires per element as it is performed, fields in order inside a segment, and
// on_mem_element just before it with that write's element and field;
// on_vreg_write fires after the instruction or its fault, once per register holding at
// least one written element, in ascending order, with the whole register
struct Observer {
  std::function<void(int vreg, const uint8_t* bytes)> on_vreg_write;
  std::function<void(uint64_t addr, unsigned size, uint64_t data)> on_mem_write;
  std::function<void(uint64_t element, unsigned field)> on_mem_element;
};

class Model {
 public:
  explicit Model(const ModelConfig& config);
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  void reset();                       // vector state to reset values; memory kept
  Result execute(const Issue& issue); // one committed vector instruction
  void set_observer(const Observer& observer);

  // architectural state
  const uint8_t* vreg(int index) const;   // 64 bytes
  void set_vreg(int index, const uint8_t* bytes);
  uint64_t vl() const;
  uint64_t vtype() const;
  uint64_t vstart() const;
  uint8_t vxrm() const;
  bool vxsat() const;

  // pmp mirror and privilege
  void set_pmp(const uint8_t cfg[8], const uint64_t addr[8], uint8_t priv);
  void set_regions(const std::vector<Region>& regions);
  const ModelConfig& config() const;

  // An element that reaches a HANG range times out and puts the AXI port in quarantine, in
  // which every later AXI element faults at once, until reset or until every hung target that
  // owes a response has answered. Releasing a target makes it answer its abandoned
  // transactions and every later access with SLVERR.
  void release_hang(uint64_t addr);
  bool quarantine() const;
  // A transaction to addr outlived its instruction, as a later element's read issued before an
  // earlier element's error; in a HANG range it keeps the port in quarantine the same way.
  void abandon(uint64_t addr);
  // The port is also in quarantine while transactions abandoned by an earlier instruction's fault or abort
  // are still unanswered, which only the bus knows.
  void set_port_quarantine(bool on);

  // the next memory instruction is aborted by the watchdog at this element (tval 0), when the
  // element is at or after vstart and below the element count; elements before it are performed
  void abort_next(uint32_t element);

  // memory image (TCM and the L2 behind AXI share one byte store)
  uint8_t read8(uint64_t addr) const;
  void write8(uint64_t addr, uint8_t value);
  // double-bit error on the TCM word holding addr; an active load element in that word
  // faults, and so does a store unless its merged writes cover the word, which clears it
  void inject_ecc_error(uint64_t addr);
  void clear_ecc_errors();
  void clear_ecc_error(uint64_t addr);   // a full-word write from the other port replaces the word

 private:
  struct Impl;
  Impl* impl_;
};

}  // namespace aly
