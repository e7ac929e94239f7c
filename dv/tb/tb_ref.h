#pragma once

#include "../model/aly_model.h"
#include "tb_util.h"

namespace tb {

struct MemWrite {
  uint64_t addr;
  unsigned size;
  uint64_t data;
  uint64_t element = 0;
  unsigned field = 0;
};

struct VregWrite {
  int index;
  uint8_t bytes[64];
};

// the reference model behind a thin wrapper; built without it, every check that needs it fails
class Reference {
 public:
  Reference() = default;
  Reference(const Reference&) = delete;
  Reference& operator=(const Reference&) = delete;
  ~Reference();
  bool started() const { return started_; }
  void start(const aly::ModelConfig& config, const SparseMemory& image, const std::vector<std::pair<uint64_t, uint64_t>>& ranges);
  aly::Result execute(const aly::Issue& issue);
  void reset();

  std::vector<VregWrite> vreg_writes;   // of the last execute
  std::vector<MemWrite> mem_writes;
  aly::ModelConfig config;

  const uint8_t* vreg(int index) const;
  uint64_t vl() const;
  uint64_t vtype() const;
  uint64_t vstart() const;
  uint8_t vxrm() const;
  bool vxsat() const;
  uint8_t read8(uint64_t addr) const;
  void write8(uint64_t addr, uint8_t value);
  void inject_ecc_error(uint64_t addr);
  void clear_ecc_errors();
  void clear_ecc_error(uint64_t addr);
  void set_pmp(const aly::ModelConfig& mirror);
  void abort_next(uint32_t element);
  void release_hang(uint64_t addr);
  void abandon(uint64_t addr);
  void set_port_quarantine(bool on);

 private:
  bool started_ = false;
  aly::Model* model_ = nullptr;
  SparseMemory pending_;   // writes before the model starts
  uint64_t next_element_ = 0;
  unsigned next_field_ = 0;
  std::vector<uint64_t> pending_ecc_;
};

}  // namespace tb
