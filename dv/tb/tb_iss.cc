#include "tb_core.h"
#include "tb_decode.h"
#include "tb_ecc.h"
#include "tb_fp.h"

namespace tb {

namespace {

int64_t imm_i(uint32_t insn) { return int32_t(insn) >> 20; }
int64_t imm_s(uint32_t insn) { return (int32_t(insn) >> 25 << 5) | field(insn, 11, 7); }
int64_t imm_b(uint32_t insn) {
  return sext((field(insn, 31, 31) << 12) | (field(insn, 7, 7) << 11) | (field(insn, 30, 25) << 5) | (field(insn, 11, 8) << 1), 13);
}
int64_t imm_j(uint32_t insn) {
  return sext((field(insn, 31, 31) << 20) | (field(insn, 19, 12) << 12) | (field(insn, 20, 20) << 11) | (field(insn, 30, 21) << 1), 21);
}

bool vector_csr(unsigned csr) {
  return csr == 0x008 || csr == 0x009 || csr == 0x00A || csr == 0x00F || csr == 0xC20 || csr == 0xC21 || csr == 0xC22;
}

uint64_t mulhu(uint64_t a, uint64_t b) { return uint64_t((unsigned __int128)a * b >> 64); }
int64_t mulh(int64_t a, int64_t b) { return int64_t((__int128)a * b >> 64); }
int64_t mulhsu(int64_t a, uint64_t b) { return int64_t((__int128)a * (unsigned __int128)b >> 64); }

}  // namespace

bool Core::is_vector(uint32_t insn) const {
  unsigned opcode = insn & 0x7f;
  unsigned width = field(insn, 14, 12);
  if (opcode == 0x57) return true;
  if (opcode == 0x07 || opcode == 0x27) return width == 0 || width >= 5;
  if (opcode == 0x73 && (width & 3)) return vector_csr(insn >> 20);
  return false;
}

int Core::vector_rd_kind(uint32_t insn) const {
  unsigned opcode = insn & 0x7f;
  unsigned funct3 = field(insn, 14, 12);
  unsigned funct6 = insn >> 26;
  if (opcode == 0x73) return 1;
  if (opcode != 0x57) return 0;
  if (funct3 == 7) return 1;
  if (funct3 == 2 && funct6 == 0x10) return 1;
  if (funct3 == 1 && funct6 == 0x10) return 2;
  return 0;
}

Core::Step Core::offer_vector(uint32_t insn) {
  if (inflight_.size() >= settings.max_inflight) return Step::kStall;
  if (state_ == State::kRun && !junk_cooldown_ && rng_.chance(settings.junk_probability)) {
    junk_left_ = int(rng_.range(1, 3));
    junk_cooldown_ = true;
    return Step::kStall;
  }
  unsigned opcode = insn & 0x7f;
  unsigned funct3 = field(insn, 14, 12);
  unsigned rs1 = field(insn, 19, 15);
  Entry entry;
  entry.kind = Kind::kProgram;
  entry.insn = insn;
  if (opcode == 0x57 && funct3 == 5)
    entry.rs1 = s_.f[rs1];
  else if (opcode == 0x73 && funct3 >= 5)
    entry.rs1 = rs1;
  else
    entry.rs1 = s_.x[rs1];
  entry.rs2 = s_.x[field(insn, 24, 20)];
  entry.frm = s_.frm;
  entry.pc = s_.pc;
  entry.checkpoint = s_;
  entry.store = opcode == 0x27;
  entry.rd_kind = vector_rd_kind(insn);
  unsigned rd = field(insn, 11, 7);
  if (entry.rd_kind == 2 || (entry.rd_kind == 1 && rd != 0)) waiting_result_ = true;
  entry.id = next_id_;
  next_id_ = (next_id_ + 1) & 31;
  offer_ = entry;
  offer_shown_ = false;
  junk_cooldown_ = false;
  s_.pc += 4;
  instructions++;
  return Step::kOffered;
}

void Core::make_junk() {
  Entry entry;
  entry.kind = Kind::kJunk;
  unsigned vd = rng_.range(0, 31), vs1 = rng_.range(0, 31), vs2 = rng_.range(0, 31);
  uint64_t address = check_ranges.empty() ? TCM_BASE : check_ranges[0].first + (rng_.range(0, 63) << 6);
  switch (rng_.range(0, 4)) {
    case 0:  // vsetvli x0, x5, random vtype
      entry.insn = (uint32_t(rng_.range(0, 0x7ff)) << 20) | (5u << 15) | (7u << 12) | 0x57;
      entry.rs1 = rng_.range(0, 600);
      break;
    case 1:  // vadd.vv or vsub.vv
      entry.insn = (uint32_t(rng_.chance(0.5) ? 0 : 2) << 26) | (uint32_t(rng_.range(0, 1)) << 25) | (vs2 << 20) | (vs1 << 15) | (vd << 7) | 0x57;
      break;
    case 2: {  // unit-stride store
      static const unsigned widths[] = {0, 5, 6, 7};
      entry.insn = (1u << 25) | (10u << 15) | (widths[rng_.range(0, 3)] << 12) | (vd << 7) | 0x27;
      entry.rs1 = address;
      entry.store = true;
      break;
    }
    case 3:  // whole-register store of v0
      entry.insn = whole_store(0, 1);
      entry.rs1 = address;
      entry.store = true;
      break;
    default:
      entry.insn = (uint32_t(rng_.next()) & ~0x7fu) | 0x57;
      break;
  }
  if (!entry.rs1) entry.rs1 = rng_.next();
  entry.rs2 = rng_.next();
  entry.frm = rng_.range(0, 4);
  entry.pc = s_.pc;
  entry.id = next_id_;
  next_id_ = (next_id_ + 1) & 31;
  offer_ = entry;
  offer_shown_ = false;
  if (--junk_left_ == 0) junk_kill_pending_ = true;
}

void Core::trap(uint64_t cause, uint64_t tval, uint64_t pc) {
  mepc_ = pc;
  mcause_ = cause;
  mtval_ = tval;
  uint64_t mie = mstatus_ >> 3 & 1;
  mstatus_ = (mstatus_ & ~((1ull << 7) | (1ull << 3) | (3ull << 11))) | (mie << 7) | (uint64_t(priv_) << 11);
  priv_ = 3;
  s_.pc = mtvec_ & ~3ull;
  traps++;
}

bool Core::csr_read(unsigned csr, uint64_t& value) {
  switch (csr) {
    case 0x001: value = s_.fflags | vector_fflags_; return true;
    case 0x002: value = s_.frm; return true;
    case 0x003: value = (uint64_t(s_.frm) << 5) | s_.fflags | vector_fflags_; return true;
    case 0x300: value = mstatus_ | (2ull << 32); return true;
    case 0x301: value = (2ull << 62) | (1 << 0) | (1 << 3) | (1 << 5) | (1 << 8) | (1 << 12) | (1 << 20) | (1 << 21); return true;
    case 0x302: case 0x303: case 0x306: case 0x30A: case 0x344: case 0x180: value = 0; return true;
    case 0x304: value = mie_; return true;
    case 0x305: value = mtvec_; return true;
    case 0x340: value = mscratch_; return true;
    case 0x341: value = mepc_; return true;
    case 0x342: value = mcause_; return true;
    case 0x343: value = mtval_; return true;
    case 0x3A0: {
      value = 0;
      for (int i = 0; i < 8; i++) value |= uint64_t(pmp_cfg_[i]) << (8 * i);
      return true;
    }
    case 0x3A2: value = 0; return true;
    case 0xB00: case 0xC00: case 0xC01: value = cycle; return true;
    case 0xB02: case 0xC02: value = instructions; return true;
    case 0xF11: case 0xF12: case 0xF13: case 0xF14: value = 0; return true;
    default:
      if (csr >= 0x3B0 && csr <= 0x3BF) {
        value = csr < 0x3B8 ? pmp_addr_[csr - 0x3B0] : 0;
        return true;
      }
      return false;
  }
}

bool Core::csr_write(unsigned csr, uint64_t value) {
  switch (csr) {
    case 0x001: s_.fflags = value & 31; vector_fflags_ = 0; return true;
    case 0x002: s_.frm = value & 7; return true;
    case 0x003: s_.frm = (value >> 5) & 7; s_.fflags = value & 31; vector_fflags_ = 0; return true;
    case 0x300: {
      uint64_t mask = (1ull << 3) | (1ull << 7) | (3ull << 11) | (3ull << 13) | (3ull << 9);
      mstatus_ = (mstatus_ & ~mask) | (value & mask);
      if (((mstatus_ >> 11) & 3) == 1 || ((mstatus_ >> 11) & 3) == 2) mstatus_ &= ~(3ull << 11);
      return true;
    }
    case 0x301: case 0x302: case 0x303: case 0x306: case 0x30A: case 0x344: case 0x180: case 0x3A2: return true;
    case 0x304: mie_ = value; return true;
    case 0x305: mtvec_ = value & ~3ull; return true;
    case 0x340: mscratch_ = value; return true;
    case 0x341: mepc_ = value & ~3ull; return true;
    case 0x342: mcause_ = value; return true;
    case 0x343: mtval_ = value; return true;
    case 0x3A0:
      for (int i = 0; i < 8; i++)
        if (!(pmp_cfg_[i] & 0x80)) pmp_cfg_[i] = uint8_t(value >> (8 * i)) & 0x9f;
      return true;
    default:
      if (csr >= 0x3B0 && csr <= 0x3BF) {
        unsigned index = csr - 0x3B0;
        if (index < 8 && !(pmp_cfg_[index] & 0x80)) pmp_addr_[index] = value & ((1ull << 54) - 1);
        return true;
      }
      return false;
  }
}

void Core::control_write(uint64_t offset, uint64_t value) {
  switch (offset) {
    case 0x00:
    case 0x08:
      if (!in_tcm(value)) {
        fail("error injection outside the TCM at %#llx", (unsigned long long)value);
        return;
      }
      ecc_inject(value - TCM_BASE, offset == 0x00);
      if (offset == 0x00) ref_.inject_ecc_error(value);
      note("ecc %s error at %#llx", offset == 0 ? "double" : "single", (unsigned long long)value);
      return;
    case 0x10:
      ecc_clear();
      ref_.clear_ecc_errors();
      return;
    case 0x18:
      note("program marker %llu", (unsigned long long)value);
      return;
    case 0x20:
      l2_.release_hang(value);
      ref_.release_hang(value);
      return;
    case 0x28:
      dma_data_ = value;
      return;
    case 0x40:
      count_addr_ = value;
      return;
    case 0x48:
      // a register write made by the harness after a delay: cycles in bits 63:44, register offset in bits 43:32,
      // data in bits 31:0
      delayed_writes_.push_back({cycle + (value >> 44), uint32_t(value >> 32) & 0xfff, uint32_t(value)});
      return;
    case 0x88:
      // the hung target at bits 39:0 is released bits 63:48 cycles later, while the program goes on
      release_addr_ = value & ((1ull << 40) - 1);
      release_at_ = cycle + (value >> 48);
      release_pending_ = true;
      return;
    case 0x30:
    case 0x38: {
      // DMA on the subordinate port, started when the vector side is granted the word: address in bits 39:0,
      // write strobes in bits 47:40 (0 for all), delay after the grant in bits 63:48
      SubTransfer transfer;
      transfer.write = offset == 0x30;
      transfer.addr = value & ((1ull << 40) - 1) & ~7ull;
      uint8_t strb = uint8_t(value >> 40);
      transfer.data = {transfer.write ? dma_data_ : 0};
      transfer.strb = {uint8_t(transfer.write ? (strb ? strb : 0xff) : 0)};
      transfer.expect = {0};
      transfer.done = [this](const SubTransfer& t, const std::vector<uint64_t>& data, const std::vector<int>& resp) {
        dma_cycles_ = cycle - t.queued_at;
        dma_done_++;
        bool okay = !resp.empty() && resp[0] == 0;
        if (t.write && okay)
          for (unsigned i = 0; i < 8; i++)
            if (t.strb[0] >> i & 1) ref_.write8(t.addr + i, uint8_t(t.data[0] >> (8 * i)));
        if (!t.write && !data.empty()) dma_read_data_ = data[0];
        std::printf("dma %s %#llx: %s %016llx, response %llu cycles after the vector grant that started it\n", t.write ? "write" : "read",
                    (unsigned long long)t.addr, t.write ? "wrote" : "read", (unsigned long long)(t.write ? t.data[0] : dma_read_data_),
                    (unsigned long long)dma_cycles_);
      };
      sub_.arm(std::move(transfer), unsigned(value >> 48));
      return;
    }
    default:
      return;
  }
}

// the write is queued behind any register access of the program and does not hold the core
void Core::issue_delayed_writes() {
  for (size_t i = 0; i < delayed_writes_.size();) {
    DelayedWrite write = delayed_writes_[i];
    if (cycle < write.due || !sub_.registers) {
      i++;
      continue;
    }
    delayed_writes_.erase(delayed_writes_.begin() + i);
    note("harness writes %08x to register %03x after a delay", write.data, write.addr);
    RegisterAccess access;
    access.addr = write.addr;
    access.write = true;
    access.data = write.data;
    access.done = [addr = write.addr](uint32_t, bool error) {
      if (error) fail("delayed register write %03x refused", addr);
    };
    sub_.registers(std::move(access));
  }
}

uint64_t Core::control_read(uint64_t offset) const {
  switch (offset) {
    case 0x40: return dma_read_data_;
    case 0x48: return dma_cycles_;
    case 0x50: return dma_done_;
    case 0x58: return mirror_issues_at_edge;
    case 0x60: return l2_.beats_written;
    case 0x68:
    case 0x70:
    case 0x78:
    case 0x80: {
      // AXI address handshakes at the address written to 0x40, and the W beats of those writes
      auto it = l2_.counts.find(count_addr_);
      if (it == l2_.counts.end()) return 0;
      return offset == 0x68 ? it->second.reads : offset == 0x70 ? it->second.writes : offset == 0x78 ? it->second.beats : it->second.strobed_beats;
    }
    default: return 0;
  }
}

bool Core::load(uint64_t addr, unsigned size, uint64_t& value, bool& blocked) {
  blocked = false;

  // register block: PSLVERR and any load but an aligned word trap as access faults with the address in tval
  if (addr >= TB_APB_BASE && addr < TB_APB_BASE + TB_APB_SIZE) {
    blocked = true;
    if (size != 4 || (addr & 3) || !sub_.registers) {
      if (!sub_.registers) fail("register load at %#llx with no APB manager", (unsigned long long)addr);
      trap(5, addr, s_.pc);
      return true;
    }
    uint32_t insn = uint32_t(memory_.read(s_.pc, 4));
    RegisterAccess access;
    access.addr = uint32_t(addr - TB_APB_BASE);
    access.done = [this, insn, addr](uint32_t data, bool error) {
      sub_wait_ = false;
      if (error) {
        trap(5, addr, s_.pc);
        return;
      }
      unsigned rd = field(insn, 11, 7);
      if ((insn & 0x7f) == 0x07)
        s_.f[rd] = 0xffffffff00000000ull | data;
      else if (rd)
        s_.x[rd] = field(insn, 14, 12) & 4 ? uint64_t(data) : uint64_t(int64_t(int32_t(data)));
      s_.pc += 4;
      instructions++;
    };
    sub_.registers(std::move(access));
    sub_wait_ = true;
    return true;
  }

  if (addr >= TB_CTRL_BASE && addr < TB_CTRL_BASE + TB_CTRL_SIZE) {
    value = control_read(addr - TB_CTRL_BASE);
    return true;
  }
  if (!in_tcm(addr)) {
    value = memory_.read(addr, size);
    return true;
  }
  if ((addr & (size - 1)) != 0) return false;
  SubTransfer transfer;
  transfer.addr = addr;
  transfer.size = size == 8 ? 3 : size == 4 ? 2 : size == 2 ? 1 : 0;
  transfer.data = {0};
  transfer.strb = {0};
  transfer.expect = {ecc_double_at((addr - TCM_BASE) & ~7ull) ? 2 : 0};
  uint32_t insn = uint32_t(memory_.read(s_.pc, 4));
  transfer.done = [this, insn, addr, size](const SubTransfer&, const std::vector<uint64_t>& data, const std::vector<int>& resp) {
    sub_wait_ = false;
    if (data.empty() || resp.empty()) return;
    if (resp[0] != 0) {
      trap((insn & 0x7f) == 0x23 ? 7 : 5, addr, s_.pc);
      return;
    }
    uint64_t lane = data[0] >> (8 * (addr & 7));
    uint64_t raw = size == 8 ? lane : lane & ((1ull << (8 * size)) - 1);
    if (ref_.started()) {
      uint64_t expected = 0;
      for (unsigned i = 0; i < size; i++) expected |= uint64_t(ref_.read8(addr + i)) << (8 * i);
      if (expected != raw)
        fail("scalar load from TCM %#llx: %#llx, model %#llx", (unsigned long long)addr, (unsigned long long)raw,
             (unsigned long long)expected);
    }
    unsigned rd = field(insn, 11, 7);
    unsigned funct3 = field(insn, 14, 12);
    if ((insn & 0x7f) == 0x07) {
      s_.f[rd] = size == 4 ? (0xffffffff00000000ull | raw) : raw;
    } else if (rd) {
      bool unsigned_load = funct3 & 4;
      s_.x[rd] = unsigned_load ? raw : uint64_t(sext(raw, 8 * size));
    }
    s_.pc += 4;
    instructions++;
  };
  sub_.push(std::move(transfer), true);
  sub_wait_ = true;
  blocked = true;
  return true;
}

bool Core::store(uint64_t addr, unsigned size, uint64_t value, bool& blocked) {
  blocked = false;
  // narrow stores become one transfer with the strobes of their bytes
  if (addr >= TB_APB_BASE && addr < TB_APB_BASE + TB_APB_SIZE) {
    blocked = true;
    if (size > 4 || (addr & (size - 1)) || !sub_.registers) {
      if (!sub_.registers) fail("register store at %#llx with no APB manager", (unsigned long long)addr);
      trap(7, addr, s_.pc);
      return true;
    }
    RegisterAccess access;
    access.addr = uint32_t(addr - TB_APB_BASE) & ~3u;
    access.write = true;
    access.data = uint32_t(value << (8 * (addr & 3)));
    access.strb = uint8_t(((1u << size) - 1) << (addr & 3));
    access.done = [this, addr](uint32_t, bool error) {
      sub_wait_ = false;
      if (error) {
        trap(7, addr, s_.pc);
        return;
      }
      s_.pc += 4;
      instructions++;
    };
    sub_.registers(std::move(access));
    sub_wait_ = true;
    return true;
  }
  // a partial write to a TCM word with a double-bit error is refused, and a full-word write replaces the word
  bool refused = in_tcm(addr) && size != 8 && ecc_double_at((addr - TCM_BASE) & ~7ull);
  if (!refused)
    for (unsigned i = 0; i < size; i++) ref_.write8(addr + i, uint8_t(value >> (8 * i)));
  if (in_tcm(addr) && size == 8 && !(addr & 7)) ref_.clear_ecc_error(addr);
  if (tohost_ && addr == tohost_) {
    exit_code_ = value;
    state_ = State::kDrain;
    memory_.write(addr, size, value);
    return true;
  }
  if (addr >= TB_CTRL_BASE && addr < TB_CTRL_BASE + TB_CTRL_SIZE) {
    control_write(addr - TB_CTRL_BASE, value);
    return true;
  }
  if (!in_tcm(addr)) {
    memory_.write(addr, size, value);
    return true;
  }
  if ((addr & (size - 1)) != 0) return false;
  SubTransfer transfer;
  transfer.write = true;
  transfer.addr = addr;
  transfer.size = size == 8 ? 3 : size == 4 ? 2 : size == 2 ? 1 : 0;
  transfer.data = {value << (8 * (addr & 7))};
  transfer.strb = {uint8_t(((1u << size) - 1) << (addr & 7))};
  transfer.expect = {refused ? 2 : 0};
  transfer.done = [this](const SubTransfer&, const std::vector<uint64_t>&, const std::vector<int>&) {
    sub_wait_ = false;
    s_.pc += 4;
    instructions++;
  };
  sub_.push(std::move(transfer), true);
  sub_wait_ = true;
  blocked = true;
  return true;
}

Core::Step Core::execute_one() {
  uint64_t pc = s_.pc;
  uint32_t insn = uint32_t(memory_.read(pc, 4));
  unsigned opcode = insn & 0x7f;
  unsigned rd = field(insn, 11, 7);
  unsigned funct3 = field(insn, 14, 12);
  unsigned rs1 = field(insn, 19, 15);
  unsigned rs2 = field(insn, 24, 20);
  unsigned funct7 = insn >> 25;
  uint64_t a = s_.x[rs1], b = s_.x[rs2];
  uint64_t result = 0;
  bool write = false;
  bool illegal = false;
  uint64_t next_pc = pc + 4;
  bool fp_on = (mstatus_ >> 13 & 3) != 0;

  if (in_tcm(pc)) {
    fail("instruction fetch from the TCM at %#llx", (unsigned long long)pc);
    state_ = State::kDone;
    return Step::kStall;
  }

  if (is_vector(insn)) {
    if ((mstatus_ >> 9 & 3) == 0 || ((opcode == 0x57) && (funct3 == 1 || funct3 == 5) && !fp_on)) {
      trap(2, insn, pc);
      return Step::kNext;
    }
    return offer_vector(insn);
  }

  // side effects wait until every vector instruction has returned its result
  bool side_effect = opcode == 0x03 || opcode == 0x23 || opcode == 0x73 || opcode == 0x0f ||
                     ((opcode == 0x07 || opcode == 0x27) && fp_on);
  if (side_effect && !vector_idle()) return Step::kStall;
  if (opcode == 0x0f && !store_drained_) return Step::kStall;

  switch (opcode) {
    case 0x37: result = uint64_t(int64_t(int32_t(insn & 0xfffff000u))); write = true; break;
    case 0x17: result = pc + int64_t(int32_t(insn & 0xfffff000u)); write = true; break;
    case 0x6f: result = pc + 4; write = true; next_pc = pc + imm_j(insn); break;
    case 0x67: result = pc + 4; write = true; next_pc = (a + imm_i(insn)) & ~1ull; break;
    case 0x63: {
      bool taken = false;
      switch (funct3) {
        case 0: taken = a == b; break;
        case 1: taken = a != b; break;
        case 4: taken = int64_t(a) < int64_t(b); break;
        case 5: taken = int64_t(a) >= int64_t(b); break;
        case 6: taken = a < b; break;
        case 7: taken = a >= b; break;
        default: illegal = true;
      }
      if (taken) next_pc = pc + imm_b(insn);
      break;
    }
    case 0x03:
    case 0x07: {
      if (opcode == 0x07 && !fp_on) {
        illegal = true;
        break;
      }
      static const unsigned sizes[] = {1, 2, 4, 8, 1, 2, 4, 0};
      unsigned size = sizes[funct3];
      if (!size || (opcode == 0x07 && funct3 != 2 && funct3 != 3)) {
        illegal = true;
        break;
      }
      uint64_t addr = a + imm_i(insn);
      uint64_t value = 0;
      bool blocked = false;
      if (!load(addr, size, value, blocked)) {
        trap(4, addr, pc);
        return Step::kNext;
      }
      if (blocked) return Step::kStall;
      if (opcode == 0x07) {
        s_.f[rd] = size == 4 ? (0xffffffff00000000ull | value) : value;
      } else {
        result = (funct3 & 4) ? value : uint64_t(sext(value, 8 * size));
        write = true;
      }
      break;
    }
    case 0x23:
    case 0x27: {
      if (opcode == 0x27 && (!fp_on || (funct3 != 2 && funct3 != 3))) {
        illegal = true;
        break;
      }
      unsigned size = 1u << (funct3 & 3);
      uint64_t addr = a + imm_s(insn);
      uint64_t value = opcode == 0x27 ? s_.f[rs2] : b;
      bool blocked = false;
      if (!store(addr, size, size == 8 ? value : value & ((1ull << (8 * size)) - 1), blocked)) {
        trap(6, addr, pc);
        return Step::kNext;
      }
      if (blocked) return Step::kStall;
      if (state_ == State::kDrain) {
        s_.pc = next_pc;
        instructions++;
        return Step::kStall;
      }
      break;
    }
    case 0x13:
    case 0x1b: {
      int64_t imm = imm_i(insn);
      bool word = opcode == 0x1b;
      unsigned shamt = word ? rs2 : field(insn, 25, 20);
      switch (funct3) {
        case 0: result = a + imm; break;
        case 1: result = a << shamt; break;
        case 2: result = int64_t(a) < imm; break;
        case 3: result = a < uint64_t(imm); break;
        case 4: result = a ^ imm; break;
        case 5:
          if (word)
            result = (insn >> 30 & 1) ? uint64_t(int64_t(int32_t(a) >> shamt)) : uint64_t(uint32_t(a) >> shamt);
          else
            result = (insn >> 30 & 1) ? uint64_t(int64_t(a) >> shamt) : a >> shamt;
          break;
        case 6: result = a | imm; break;
        case 7: result = a & imm; break;
      }
      if (word) {
        if (funct3 != 0 && funct3 != 1 && funct3 != 5) illegal = true;
        result = uint64_t(int64_t(int32_t(result)));
      }
      write = true;
      break;
    }
    case 0x33:
    case 0x3b: {
      bool word = opcode == 0x3b;
      if (funct7 == 1) {
        if (word) {
          int32_t x = int32_t(a), y = int32_t(b);
          uint32_t ux = uint32_t(a), uy = uint32_t(b);
          switch (funct3) {
            case 0: result = uint64_t(int64_t(int32_t(ux * uy))); break;
            case 4: result = uint64_t(int64_t(y == 0 ? -1 : (x == INT32_MIN && y == -1) ? x : x / y)); break;
            case 5: result = uint64_t(int64_t(int32_t(uy == 0 ? ~0u : ux / uy))); break;
            case 6: result = uint64_t(int64_t(y == 0 ? x : (x == INT32_MIN && y == -1) ? 0 : x % y)); break;
            case 7: result = uint64_t(int64_t(int32_t(uy == 0 ? ux : ux % uy))); break;
            default: illegal = true;
          }
        } else {
          int64_t x = int64_t(a), y = int64_t(b);
          switch (funct3) {
            case 0: result = a * b; break;
            case 1: result = uint64_t(mulh(x, y)); break;
            case 2: result = uint64_t(mulhsu(x, b)); break;
            case 3: result = mulhu(a, b); break;
            case 4: result = uint64_t(y == 0 ? -1 : (x == INT64_MIN && y == -1) ? x : x / y); break;
            case 5: result = b == 0 ? ~0ull : a / b; break;
            case 6: result = uint64_t(y == 0 ? x : (x == INT64_MIN && y == -1) ? 0 : x % y); break;
            case 7: result = b == 0 ? a : a % b; break;
          }
        }
      } else if (funct7 == 0 || funct7 == 0x20) {
        bool alt = funct7 == 0x20;
        unsigned shamt = word ? (b & 31) : (b & 63);
        switch (funct3) {
          case 0: result = alt ? a - b : a + b; break;
          case 1: result = a << shamt; break;
          case 2: result = int64_t(a) < int64_t(b); break;
          case 3: result = a < b; break;
          case 4: result = a ^ b; break;
          case 5:
            if (word)
              result = alt ? uint64_t(int64_t(int32_t(a) >> shamt)) : uint64_t(uint32_t(a) >> shamt);
            else
              result = alt ? uint64_t(int64_t(a) >> shamt) : a >> shamt;
            break;
          case 6: result = a | b; break;
          case 7: result = a & b; break;
        }
        if (alt && funct3 != 0 && funct3 != 5) illegal = true;
      } else {
        illegal = true;
      }
      if (word) result = uint64_t(int64_t(int32_t(result)));
      write = true;
      break;
    }
    case 0x0f:
      break;
    case 0x73: {
      if (funct3 == 0) {
        if (insn == 0x00000073) {
          trap(priv_ == 3 ? 11 : 8, 0, pc);
          return Step::kNext;
        }
        if (insn == 0x00100073) {
          trap(3, pc, pc);
          return Step::kNext;
        }
        if (insn == 0x30200073 && priv_ == 3) {
          unsigned mpp = (mstatus_ >> 11) & 3;
          uint64_t mpie = (mstatus_ >> 7) & 1;
          mstatus_ = (mstatus_ & ~((1ull << 3) | (3ull << 11))) | (mpie << 3) | (1ull << 7);
          priv_ = mpp;
          next_pc = mepc_;
          break;
        }
        if (insn == 0x10500073 || (insn & 0xfe007fff) == 0x12000073) break;
        illegal = true;
        break;
      }
      unsigned csr = insn >> 20;
      if (priv_ < ((csr >> 8) & 3) || (csr <= 3 && !fp_on)) {
        illegal = true;
        break;
      }
      uint64_t old = 0;
      if (!csr_read(csr, old)) {
        illegal = true;
        break;
      }
      uint64_t operand = funct3 >= 5 ? rs1 : a;
      bool writes = (funct3 & 3) == 1 || rs1 != 0;
      uint64_t value = (funct3 & 3) == 1 ? operand : (funct3 & 3) == 2 ? old | operand : old & ~operand;
      if (writes && ((csr >> 10) == 3 || !csr_write(csr, value))) {
        illegal = true;
        break;
      }
      result = old;
      write = true;
      break;
    }
    case 0x43: case 0x47: case 0x4b: case 0x4f: case 0x53:
      if (!fp_on) {
        illegal = true;
        break;
      }
      execute_fp(insn, illegal);
      if (!illegal && opcode == 0x53) {
        unsigned funct5 = insn >> 27;
        bool to_x = funct5 == 0x14 || funct5 == 0x18 || (funct5 == 0x1c);
        if (to_x) {
          write = true;
          result = s_.x[0];
          s_.x[0] = 0;
        }
      }
      break;
    default:
      illegal = true;
  }

  if (illegal) {
    trap(2, insn, pc);
    return Step::kNext;
  }
  if (write && rd) s_.x[rd] = result;
  s_.x[0] = 0;
  s_.pc = next_pc;
  instructions++;
  return Step::kNext;
}

// results that go to an integer register are left in x0 for execute_one to move
void Core::execute_fp(uint32_t insn, bool& illegal) {
  unsigned opcode = insn & 0x7f;
  unsigned rd = field(insn, 11, 7);
  unsigned rs1 = field(insn, 19, 15);
  unsigned rs2 = field(insn, 24, 20);
  unsigned rs3 = insn >> 27;
  unsigned fmt = field(insn, 26, 25);
  unsigned rm = field(insn, 14, 12);
  if (rm == 7) rm = s_.frm;
  if (fmt > 1) {
    illegal = true;
    return;
  }
  bool single = fmt == 0;
  uint64_t out = 0;
  uint8_t flags = 0;

  if (opcode != 0x53) {
    // fused multiply-add family
    if (rm > 4) {
      illegal = true;
      return;
    }
    host_round(rm);
    bool negate_product = opcode == 0x4b || opcode == 0x4f;
    bool negate_addend = opcode == 0x47 || opcode == 0x4f;
    if (single) {
      volatile float x = unbox(s_.f[rs1]), y = unbox(s_.f[rs2]), z = unbox(s_.f[rs3]);
      float r = std::fma(negate_product ? -x : x, y, negate_addend ? -z : z);
      out = box(r);
    } else {
      volatile double x = as_double(s_.f[rs1]), y = as_double(s_.f[rs2]), z = as_double(s_.f[rs3]);
      double r = std::fma(negate_product ? -x : x, y, negate_addend ? -z : z);
      out = from_double(r);
    }
    flags = host_flags();
    host_round(0);
    s_.f[rd] = out;
    s_.fflags |= flags;
    return;
  }

  unsigned funct5 = insn >> 27;
  uint64_t raw1 = s_.f[rs1], raw2 = s_.f[rs2];
  bool nan1 = single ? std::isnan(unbox(raw1)) : std::isnan(as_double(raw1));
  bool nan2 = single ? std::isnan(unbox(raw2)) : std::isnan(as_double(raw2));
  bool snan1 = single ? is_snan32(raw1) : is_snan64(raw1);
  bool snan2 = single ? is_snan32(raw2) : is_snan64(raw2);
  switch (funct5) {
    case 0x00: case 0x01: case 0x02: case 0x03: case 0x0b: {
      if (rm > 4) {
        illegal = true;
        return;
      }
      host_round(rm);
      if (single) {
        volatile float x = unbox(raw1), y = unbox(raw2);
        float r = funct5 == 0 ? x + y : funct5 == 1 ? x - y : funct5 == 2 ? x * y : funct5 == 3 ? x / y : std::sqrt((float)x);
        out = box(r);
      } else {
        volatile double x = as_double(raw1), y = as_double(raw2);
        double r = funct5 == 0 ? x + y : funct5 == 1 ? x - y : funct5 == 2 ? x * y : funct5 == 3 ? x / y : std::sqrt((double)x);
        out = from_double(r);
      }
      flags = host_flags();
      host_round(0);
      break;
    }
    case 0x04: {
      uint64_t sign_bit = single ? 1ull << 31 : 1ull << 63;
      uint64_t x = single ? ((raw1 >> 32) == 0xffffffffu ? uint32_t(raw1) : 0x7fc00000u) : raw1;
      uint64_t y = single ? ((raw2 >> 32) == 0xffffffffu ? uint32_t(raw2) : 0x7fc00000u) : raw2;
      uint64_t sign;
      if (rm == 0) sign = y & sign_bit;
      else if (rm == 1) sign = ~y & sign_bit;
      else if (rm == 2) sign = (x ^ y) & sign_bit;
      else {
        illegal = true;
        return;
      }
      uint64_t value = (x & ~sign_bit) | sign;
      out = single ? 0xffffffff00000000ull | uint32_t(value) : value;
      break;
    }
    case 0x05: {
      if (rm > 1) {
        illegal = true;
        return;
      }
      if (snan1 || snan2) flags |= 16;
      if (nan1 && nan2) {
        out = single ? 0xffffffff7fc00000ull : 0x7ff8000000000000ull;
      } else if (nan1) {
        out = single ? box(unbox(raw2)) : raw2;
      } else if (nan2) {
        out = single ? box(unbox(raw1)) : raw1;
      } else {
        long double x = single ? (long double)unbox(raw1) : (long double)as_double(raw1);
        long double y = single ? (long double)unbox(raw2) : (long double)as_double(raw2);
        bool pick_first;
        if (x == y) {
          bool x_negative = single ? (uint32_t(raw1) >> 31) : (raw1 >> 63);
          pick_first = rm == 0 ? x_negative : !x_negative;
        } else {
          pick_first = rm == 0 ? x < y : x > y;
        }
        out = pick_first ? (single ? box(unbox(raw1)) : raw1) : (single ? box(unbox(raw2)) : raw2);
      }
      break;
    }
    case 0x08: {
      if (rs2 == (single ? 1u : 0u) || rs2 > 1) {
        illegal = true;
        return;
      }
      host_round(rm);
      if (single) {
        volatile double x = as_double(raw2);
        out = box(float(x));
      } else {
        volatile float x = unbox(raw2);
        out = from_double(double(x));
      }
      flags = host_flags();
      host_round(0);
      break;
    }
    case 0x14: {
      long double x = single ? (long double)unbox(raw1) : (long double)as_double(raw1);
      long double y = single ? (long double)unbox(raw2) : (long double)as_double(raw2);
      bool value = false;
      if (rm == 2) {
        value = !nan1 && !nan2 && x == y;
        if (snan1 || snan2) flags |= 16;
      } else if (rm == 1 || rm == 0) {
        if (nan1 || nan2) flags |= 16;
        value = !nan1 && !nan2 && (rm == 1 ? x < y : x <= y);
      } else {
        illegal = true;
        return;
      }
      s_.x[0] = value;
      s_.fflags |= flags;
      return;
    }
    case 0x18: {
      if (rm > 4 || rs2 > 3) {
        illegal = true;
        return;
      }
      long double x = single ? (long double)unbox(raw1) : (long double)as_double(raw1);
      host_round(0);
      FpResult converted = to_integer(std::isnan(x) ? 0 : x, std::isnan((double)x), rm, !(rs2 & 1), rs2 >= 2 ? 64 : 32);
      s_.x[0] = converted.value;
      s_.fflags |= converted.flags;
      return;
    }
    case 0x1a: {
      if (rm > 4 || rs2 > 3) {
        illegal = true;
        return;
      }
      uint64_t source = s_.x[rs1];
      host_round(rm);
      if (single) {
        volatile float r = 0;
        switch (rs2) {
          case 0: r = float(int32_t(source)); break;
          case 1: r = float(uint32_t(source)); break;
          case 2: r = float(int64_t(source)); break;
          default: r = float(source); break;
        }
        out = box(r);
      } else {
        volatile double r = 0;
        switch (rs2) {
          case 0: r = double(int32_t(source)); break;
          case 1: r = double(uint32_t(source)); break;
          case 2: r = double(int64_t(source)); break;
          default: r = double(source); break;
        }
        out = from_double(r);
      }
      flags = host_flags();
      host_round(0);
      break;
    }
    case 0x1c: {
      if (rs2 != 0) {
        illegal = true;
        return;
      }
      if (rm == 0) {
        s_.x[0] = single ? uint64_t(int64_t(int32_t(uint32_t(raw1)))) : raw1;
      } else if (rm == 1) {
        bool negative;
        int category;
        if (single) {
          uint32_t bits = (raw1 >> 32) == 0xffffffffu ? uint32_t(raw1) : 0x7fc00000u;
          negative = bits >> 31;
          category = std::fpclassify(unbox(raw1));
          s_.x[0] = fclass_bits(negative, category == FP_INFINITE, category == FP_NORMAL, category == FP_SUBNORMAL,
                                category == FP_ZERO, is_snan32(raw1), category == FP_NAN && !is_snan32(raw1));
        } else {
          negative = raw1 >> 63;
          category = std::fpclassify(as_double(raw1));
          s_.x[0] = fclass_bits(negative, category == FP_INFINITE, category == FP_NORMAL, category == FP_SUBNORMAL,
                                category == FP_ZERO, is_snan64(raw1), category == FP_NAN && !is_snan64(raw1));
        }
      } else {
        illegal = true;
      }
      return;
    }
    case 0x1e: {
      if (rs2 != 0 || rm != 0) {
        illegal = true;
        return;
      }
      out = single ? 0xffffffff00000000ull | uint32_t(s_.x[rs1]) : s_.x[rs1];
      break;
    }
    default:
      illegal = true;
      return;
  }
  s_.f[rd] = out;
  s_.fflags |= flags;
}

}  // namespace tb
