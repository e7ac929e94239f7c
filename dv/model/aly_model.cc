#include "aly_model.h"

#include <algorithm>

#include "aly_model_impl.h"

namespace aly {

void Model::Impl::reset() {
  std::memset(vrf, 0, sizeof(vrf));
  vl = 0;
  vstart = 0;
  vxrm = 0;
  vxsat = false;
  unanswered.clear();
  port_quarantine = false;
  decode_vtype(1ull << 63);
}

// vtype as written by vset{i}vl{i}; an unsupported value reads back as vill alone
void Model::Impl::decode_vtype(uint64_t value) {
  unsigned sew_code = (value >> 3) & 7;
  unsigned lmul_code = value & 7;
  bool bad = (value >> 8) != 0 || sew_code > 3 || lmul_code == 4;
  int new_lmul8 = lmul_code < 4 ? 8 << lmul_code : 8 >> (8 - lmul_code);
  unsigned new_sew = 8u << sew_code;
  if (!bad && new_lmul8 < 8) bad = new_sew * 8 > kElen * static_cast<unsigned>(new_lmul8);
  if (bad) {
    vill = true;
    vtype = 1ull << 63;
    vlmax = 0;
    return;
  }
  vill = false;
  vtype = value;
  sew = new_sew;
  lmul8 = new_lmul8;
  vlmax = static_cast<uint64_t>(kVlen / sew) * lmul8 / 8;
}

void Model::Impl::check_overlap(unsigned d, int d_emul8, unsigned d_eew, unsigned s, int s_emul8,
                                unsigned s_eew) const {
  int d_regs = regs(d_emul8), s_regs = regs(s_emul8);
  bool overlap = static_cast<int>(d) < static_cast<int>(s) + s_regs &&
                 static_cast<int>(s) < static_cast<int>(d) + d_regs;
  if (!overlap || d_eew == s_eew) return;
  if (d_eew < s_eew) {
    require(d == s);
    return;
  }
  require(s_emul8 >= 8 && s + s_regs == d + d_regs);
}

void Model::Impl::check_no_overlap(unsigned a, int a_emul8, unsigned b, int b_emul8) const {
  int a_regs = regs(a_emul8), b_regs = regs(b_emul8);
  bool overlap = static_cast<int>(a) < static_cast<int>(b) + b_regs &&
                 static_cast<int>(b) < static_cast<int>(a) + a_regs;
  require(!overlap);
}

void Model::Impl::check_fp(unsigned width) const {
  require(width == 32 || width == 64);
  require(frm < 5);
}

void Model::Impl::exec_vset() {
  uint64_t new_vtype;
  uint64_t avl;
  unsigned rd = vd;
  unsigned rs1_field = vs1;
  bool use_x0_rules = true;
  if (!(insn >> 31)) {
    new_vtype = (insn >> 20) & 0x7ff;
    avl = rs1;
  } else if (((insn >> 30) & 3) == 3) {
    new_vtype = (insn >> 20) & 0x3ff;
    avl = rs1_field;
    use_x0_rules = false;
  } else {
    require(((insn >> 25) & 0x3f) == 0);
    new_vtype = rs2;
    avl = rs1;
  }
  uint64_t old_vl = vl;
  uint64_t old_vlmax = vlmax;
  decode_vtype(new_vtype);
  // keeping vl across a change of VLMAX is reserved, so the result is vill
  if (!vill && use_x0_rules && rs1_field == 0 && rd == 0 && vlmax != old_vlmax) {
    decode_vtype(1ull << 63);
  }
  if (vill) {
    vl = 0;
  } else if (use_x0_rules && rs1_field == 0 && rd == 0) {
    vl = std::min(old_vl, vlmax);
  } else if (use_x0_rules && rs1_field == 0) {
    vl = vlmax;
  } else {
    vl = std::min(avl, vlmax);
  }
  result.rd_kind = 1;
  result.rd = static_cast<uint8_t>(rd);
  result.data = vl;
}

void Model::Impl::exec_csr() {
  unsigned csr = insn >> 20;
  unsigned kind = funct3 & 3;
  bool immediate = funct3 & 4;
  require(kind != 0);
  uint64_t operand = immediate ? vs1 : rs1;
  bool writes = kind == 1 || vs1 != 0;
  uint64_t old_value;
  switch (csr) {
    case 0x008: old_value = vstart; break;
    case 0x009: old_value = vxsat; break;
    case 0x00a: old_value = vxrm; break;
    case 0x00f: old_value = (static_cast<uint64_t>(vxrm) << 1) | vxsat; break;
    case 0xc20: old_value = vl; break;
    case 0xc21: old_value = vtype; break;
    case 0xc22: old_value = kVlenBytes; break;
    default: illegal();
  }
  if (writes) {
    require(csr < 0xc00);
    uint64_t value = kind == 1 ? operand : kind == 2 ? old_value | operand : old_value & ~operand;
    switch (csr) {
      case 0x008: vstart = value & (kVlen - 1); break;
      case 0x009: vxsat = value & 1; break;
      case 0x00a: vxrm = value & 3; break;
      case 0x00f:
        vxsat = value & 1;
        vxrm = (value >> 1) & 3;
        break;
      default: break;
    }
  }
  result.rd_kind = 1;
  result.rd = static_cast<uint8_t>(vd);
  result.data = old_value;
}

void Model::Impl::exec_opv() {
  if (config.spike_legality && funct3 != kOpCfg) {
    require(vstart == 0);
    require(!vill);
  }
  if (funct3 != kOpCfg && exec_perm()) return;
  switch (funct3) {
    case kOpCfg: exec_vset(); break;
    case kOpFvv:
    case kOpFvf: exec_fp(); break;
    case kOpMvv:
    case kOpMvx: exec_mvx(); break;
    default: exec_int(); break;
  }
}

Result Model::Impl::execute(const Issue& issue) {
  result = Result();
  written = 0;
  fflags = 0;
  insn = issue.insn;
  rs1 = issue.rs1;
  rs2 = issue.rs2;
  frm = issue.frm;
  funct3 = (insn >> 12) & 7;
  funct6 = insn >> 26;
  vd = (insn >> 7) & 31;
  vs1 = (insn >> 15) & 31;
  vs2 = (insn >> 20) & 31;
  vm = (insn >> 25) & 1;
  std::memcpy(snapshot, vrf, sizeof(vrf));
  unsigned opcode = insn & 0x7f;
  bool is_csr = opcode == 0x73;
  try {
    switch (opcode) {
      case 0x57: exec_opv(); break;
      case 0x07: exec_load_store(false); break;
      case 0x27: exec_load_store(true); break;
      case 0x73: exec_csr(); break;
      default: illegal();
    }
    if (!is_csr) vstart = 0;
    result.fflags = fflags;
  } catch (const Trap& trap) {
    result = Result();
    result.exc = true;
    result.cause = trap.cause;
    result.tval = trap.tval;
    result.source = trap.source;
  }
  if (observer.on_vreg_write) {
    for (int r = 0; r < 32; ++r) {
      if (written & (1u << r)) observer.on_vreg_write(r, vrf + r * kVlenBytes);
    }
  }
  abort_at = -1;
  result.vstart = static_cast<uint32_t>(vstart);
  return result;
}

uint8_t* Model::Impl::page(uint64_t addr, bool create) {
  uint64_t key = addr >> 12;
  auto it = pages.find(key);
  if (it != pages.end()) return it->second.get();
  if (!create) return nullptr;
  auto fresh = std::make_unique<uint8_t[]>(4096);
  std::memset(fresh.get(), 0, 4096);
  uint8_t* raw = fresh.get();
  pages.emplace(key, std::move(fresh));
  return raw;
}

uint8_t Model::Impl::mem_read8(uint64_t addr) const {
  auto it = pages.find(addr >> 12);
  if (it == pages.end()) return 0;
  return it->second[addr & 4095];
}

void Model::Impl::mem_write8(uint64_t addr, uint8_t value) { page(addr, true)[addr & 4095] = value; }

Model::Model(const ModelConfig& config) : impl_(new Impl(config)) { impl_->reset(); }
Model::~Model() { delete impl_; }
void Model::reset() { impl_->reset(); }
Result Model::execute(const Issue& issue) { return impl_->execute(issue); }
void Model::set_observer(const Observer& observer) { impl_->observer = observer; }
const uint8_t* Model::vreg(int index) const { return impl_->vrf + index * kVlenBytes; }
void Model::set_vreg(int index, const uint8_t* bytes) {
  std::memcpy(impl_->vrf + index * kVlenBytes, bytes, kVlenBytes);
}
uint64_t Model::vl() const { return impl_->vl; }
uint64_t Model::vtype() const { return impl_->vtype; }
uint64_t Model::vstart() const { return impl_->vstart; }
uint8_t Model::vxrm() const { return impl_->vxrm; }
bool Model::vxsat() const { return impl_->vxsat; }
void Model::set_pmp(const uint8_t cfg[8], const uint64_t addr[8], uint8_t priv) {
  for (unsigned i = 0; i < kPmpRegions; ++i) {
    impl_->config.pmp_cfg[i] = cfg[i];
    impl_->config.pmp_addr[i] = addr[i];
  }
  impl_->config.priv = priv;
}
void Model::abort_next(uint32_t element) { impl_->abort_at = element; }
void Model::set_regions(const std::vector<Region>& regions) { impl_->config.regions = regions; }
void Model::release_hang(uint64_t addr) {
  for (Region& region : impl_->config.regions) {
    if (region.kind == RegionKind::kAxiHang && addr >= region.base && addr - region.base < region.size) {
      region.kind = RegionKind::kAxiSlverr;
      impl_->unanswered.erase(region.base);
    }
  }
}
bool Model::quarantine() const { return impl_->in_quarantine(); }
void Model::set_port_quarantine(bool on) { impl_->port_quarantine = on; }
void Model::abandon(uint64_t addr) {
  const Region* region = impl_->region_at(addr);
  if (region && region->kind == RegionKind::kAxiHang) impl_->unanswered.insert(region->base);
}
const ModelConfig& Model::config() const { return impl_->config; }
uint8_t Model::read8(uint64_t addr) const { return impl_->mem_read8(addr); }
void Model::write8(uint64_t addr, uint8_t value) { impl_->mem_write8(addr, value); }
void Model::inject_ecc_error(uint64_t addr) { impl_->ecc_words.insert(addr & ~7ull); }
void Model::clear_ecc_errors() { impl_->ecc_words.clear(); }
void Model::clear_ecc_error(uint64_t addr) { impl_->ecc_words.erase(addr & ~7ull); }

}  // namespace aly
