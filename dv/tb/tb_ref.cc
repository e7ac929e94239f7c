#include "tb_ref.h"

#include <algorithm>

namespace tb {

Reference::~Reference() { delete model_; }

void Reference::start(const aly::ModelConfig& settings, const SparseMemory& image,
                      const std::vector<std::pair<uint64_t, uint64_t>>& ranges) {
  config = settings;
  delete model_;
  model_ = new aly::Model(config);
  for (auto& range : ranges)
    for (uint64_t addr = range.first; addr < range.first + range.second; addr++) model_->write8(addr, image.read8(addr));
  for (uint64_t page : pending_.page_numbers())
    for (uint64_t addr = page * SparseMemory::PAGE; addr < (page + 1) * SparseMemory::PAGE; addr++)
      model_->write8(addr, pending_.read8(addr));
  for (uint64_t addr : pending_ecc_) model_->inject_ecc_error(addr);
  aly::Observer observer;
  observer.on_vreg_write = [this](int index, const uint8_t* bytes) {
    VregWrite write;
    write.index = index;
    std::memcpy(write.bytes, bytes, 64);
    vreg_writes.push_back(write);
  };
  observer.on_mem_element = [this](uint64_t element, unsigned field) {
    next_element_ = element;
    next_field_ = field;
  };
  observer.on_mem_write = [this](uint64_t addr, unsigned size, uint64_t data) {
    mem_writes.push_back({addr, size, data, next_element_, next_field_});
  };
  model_->set_observer(observer);
  started_ = true;
}

aly::Result Reference::execute(const aly::Issue& issue) {
  vreg_writes.clear();
  mem_writes.clear();
  return model_->execute(issue);
}

void Reference::reset() {
  if (model_) model_->reset();
}
const uint8_t* Reference::vreg(int index) const { return model_->vreg(index); }
uint64_t Reference::vl() const { return model_->vl(); }
uint64_t Reference::vtype() const { return model_->vtype(); }
uint64_t Reference::vstart() const { return model_->vstart(); }
uint8_t Reference::vxrm() const { return model_->vxrm(); }
bool Reference::vxsat() const { return model_->vxsat(); }
uint8_t Reference::read8(uint64_t addr) const { return model_ ? model_->read8(addr) : pending_.read8(addr); }
void Reference::write8(uint64_t addr, uint8_t value) {
  if (model_)
    model_->write8(addr, value);
  else
    pending_.write8(addr, value);
}
void Reference::inject_ecc_error(uint64_t addr) {
  if (model_)
    model_->inject_ecc_error(addr);
  else
    pending_ecc_.push_back(addr);
}
void Reference::clear_ecc_error(uint64_t addr) {
  auto word = [addr](uint64_t pending) { return (pending & ~7ull) == (addr & ~7ull); };
  pending_ecc_.erase(std::remove_if(pending_ecc_.begin(), pending_ecc_.end(), word), pending_ecc_.end());
  if (model_) model_->clear_ecc_error(addr);
}
void Reference::clear_ecc_errors() {
  pending_ecc_.clear();
  if (model_) model_->clear_ecc_errors();
}
void Reference::set_pmp(const aly::ModelConfig& mirror) {
  std::memcpy(config.pmp_cfg, mirror.pmp_cfg, sizeof config.pmp_cfg);
  std::memcpy(config.pmp_addr, mirror.pmp_addr, sizeof config.pmp_addr);
  config.priv = mirror.priv;
  if (model_) model_->set_pmp(config.pmp_cfg, config.pmp_addr, config.priv);
}
void Reference::release_hang(uint64_t addr) {
  for (auto& region : config.regions)
    if (region.kind == aly::RegionKind::kAxiHang && addr >= region.base && addr - region.base < region.size)
      region.kind = aly::RegionKind::kAxiSlverr;
  if (model_) model_->release_hang(addr);
}
void Reference::abandon(uint64_t addr) {
  if (model_) model_->abandon(addr);
}
void Reference::set_port_quarantine(bool on) {
  if (model_) model_->set_port_quarantine(on);
}
void Reference::abort_next(uint32_t element) {
  if (model_) model_->abort_next(element);
}

}  // namespace tb
