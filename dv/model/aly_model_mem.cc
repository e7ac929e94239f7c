#include <algorithm>
#include <unordered_map>

#include "aly_model_impl.h"

namespace aly {
namespace {

using u128 = unsigned __int128;

enum class Mode { kUnit, kStride, kIndexed, kWhole, kMask, kFirst };

}  // namespace

const Region* Model::Impl::region_at(uint64_t addr) const {
  for (const Region& region : config.regions) {
    if (addr >= region.base && addr - region.base < region.size) return &region;
  }
  return nullptr;
}

RegionKind Model::Impl::region_of(uint64_t addr) const {
  if (addr >= config.tcm_base && addr - config.tcm_base < kTcmBytes) return RegionKind::kTcm;
  const Region* region = region_at(addr);
  return region ? region->kind : RegionKind::kAxiOkay;
}

// the lowest-numbered region that matches any byte decides
bool Model::Impl::pmp_allows(uint64_t addr, unsigned size, bool store) const {
  for (unsigned i = 0; i < kPmpRegions; ++i) {
    uint8_t cfg = config.pmp_cfg[i];
    unsigned mode = (cfg >> 3) & 3;
    if (mode == 0) continue;
    u128 low, high;
    uint64_t value = config.pmp_addr[i] & ((1ull << 54) - 1);
    if (mode == 1) {
      low = i == 0 ? 0 : static_cast<u128>(config.pmp_addr[i - 1] & ((1ull << 54) - 1)) << 2;
      high = static_cast<u128>(value) << 2;
    } else if (mode == 2) {
      low = static_cast<u128>(value) << 2;
      high = low + 4;
    } else {
      unsigned ones = __builtin_ctzll(~value);
      low = static_cast<u128>(value & ~((1ull << ones) - 1)) << 2;
      high = low + (static_cast<u128>(1) << (ones + 3));
    }
    u128 first = addr, last = static_cast<u128>(addr) + size;
    if (!(first < high && last > low)) continue;
    if (!(first >= low && last <= high)) return false;
    if (config.priv == 3 && !(cfg & 0x80)) return true;
    return store ? (cfg & 2) != 0 : (cfg & 1) != 0;
  }
  return config.priv == 3;
}

void Model::Impl::exec_load_store(bool store) {
  unsigned eew;
  switch (funct3) {
    case 0: eew = 8; break;
    case 5: eew = 16; break;
    case 6: eew = 32; break;
    case 7: eew = 64; break;
    default: illegal();
  }
  unsigned nf = (insn >> 29) + 1;
  bool mew = (insn >> 28) & 1;
  unsigned mop = (insn >> 26) & 3;
  require(!mew);

  Mode mode;
  if (mop == 0) {
    switch (vs2) {
      case 0x00: mode = Mode::kUnit; break;
      case 0x08: mode = Mode::kWhole; break;
      case 0x0b: mode = Mode::kMask; break;
      case 0x10:
        require(!store);
        mode = Mode::kFirst;
        break;
      default: illegal();
    }
  } else {
    mode = mop == 2 ? Mode::kStride : Mode::kIndexed;
  }

  unsigned data_eew = eew;
  unsigned index_eew = 0;
  int field_regs = 1;
  uint64_t evl;
  if (mode == Mode::kWhole) {
    require(vm);
    require(nf == 1 || nf == 2 || nf == 4 || nf == 8);
    require(vd % nf == 0);
    if (store) require(eew == 8);
    evl = nf * kVlenBytes / (eew / 8);
    nf = 1;
  } else if (mode == Mode::kMask) {
    require_vtype();
    require(vm && nf == 1 && eew == 8);
    evl = (vl + 7) / 8;
  } else {
    require_vtype();
    int data_emul8;
    if (mode == Mode::kIndexed) {
      data_eew = sew;
      data_emul8 = lmul8;
      index_eew = eew;
      int index_emul8 = static_cast<int>(eew) * lmul8 / static_cast<int>(sew);
      check_group(vs2, index_emul8);
      field_regs = regs(data_emul8);
      require(static_cast<int>(nf) * field_regs <= 8);
      require(vd + nf * field_regs <= 32);
      check_group(vd, data_emul8);
      if (!store) {
        for (unsigned f = 0; f < nf; ++f) {
          unsigned field = vd + f * field_regs;
          check_overlap(field, data_emul8, data_eew, vs2, index_emul8, index_eew);
          if (nf >= 2) check_no_overlap(field, data_emul8, vs2, index_emul8);
        }
      }
    } else {
      data_emul8 = static_cast<int>(eew) * lmul8 / static_cast<int>(sew);
      check_group(vd, data_emul8);
      field_regs = regs(data_emul8);
      require(static_cast<int>(nf) * field_regs <= 8);
      require(vd + nf * field_regs <= 32);
    }
    if (!store) check_masked_dst(vd);
    evl = vl;
  }
  if (vstart >= evl) return;

  unsigned bytes = data_eew / 8;
  auto address = [&](uint64_t i, unsigned f) -> uint64_t {
    switch (mode) {
      case Mode::kStride: return rs1 + i * rs2 + f * bytes;
      case Mode::kIndexed: return rs1 + src(vs2, i, index_eew) + f * bytes;
      case Mode::kWhole:
      case Mode::kMask: return rs1 + i * bytes;
      default: return rs1 + (i * nf + f) * bytes;
    }
  };
  auto is_active = [&](uint64_t i) { return mode == Mode::kWhole || mode == Mode::kMask || active(i); };

  // bytes each TCM word receives from one merged write, for the double-bit error rule
  std::unordered_map<uint64_t, uint8_t> coverage;
  bool merged = mode == Mode::kUnit || mode == Mode::kWhole || mode == Mode::kMask;
  auto cover = [&](uint64_t i) {
    for (unsigned f = 0; f < nf; ++f) {
      uint64_t addr = address(i, f);
      for (unsigned b = 0; b < bytes; ++b) coverage[(addr + b) & ~7ull] |= 1u << ((addr + b) & 7);
    }
  };
  bool track_ecc = store && !ecc_words.empty();
  if (track_ecc && merged) {
    for (uint64_t i = vstart; i < evl; ++i) {
      if (is_active(i)) cover(i);
    }
  }

  // consecutive active elements of a strided or indexed store that land in one word form one
  // merged write
  auto word_of = [&](uint64_t i) { return address(i, 0) & ~7ull; };
  auto joins = [&](uint64_t i) {
    return nf == 1 && i > vstart && is_active(i) && is_active(i - 1) && word_of(i) == word_of(i - 1) &&
           (address(i, 0) & ~7ull) == ((address(i, 0) + bytes - 1) & ~7ull);
  };
  auto cover_run = [&](uint64_t i) {
    uint64_t first = i, last = i;
    while (joins(first)) --first;
    while (last + 1 < evl && joins(last + 1)) ++last;
    for (uint64_t k = first; k <= last; ++k) cover(k);
  };

  uint8_t misaligned = store ? kCauseStoreMisaligned : kCauseLoadMisaligned;
  uint8_t access = store ? kCauseStoreAccess : kCauseLoadAccess;

  // a unit-stride store to AXI moves in bursts of up to 8 beats of 16 bytes over runs of consecutive words;
  // a burst that fails anywhere faults at its first active element, and earlier bursts are performed
  int64_t burst_fault = -1;
  uint64_t burst_fault_byte = 0;
  if (store && merged && nf == 1 && !in_quarantine()) {
    auto axi_error = [&](uint64_t addr) {
      RegionKind kind = region_of(addr);
      return kind == RegionKind::kAxiSlverr || kind == RegionKind::kAxiDecerr || kind == RegionKind::kAxiHang;
    };
    unsigned beats = config.axi_burst_beats;
    uint64_t per_group = 32 / bytes;
    uint64_t previous_word = 0, run_block = 0, group = 0;
    int64_t burst_first = -1;
    bool have_word = false;
    for (uint64_t i = vstart; i < evl && burst_fault < 0; ++i) {
      if (!is_active(i)) continue;
      uint64_t addr = address(i, 0);
      if (addr % bytes || (addr >> kPaWidth) != 0 || !pmp_allows(addr, bytes, store)) break;
      for (uint64_t word = addr & ~7ull; word < addr + bytes; word += 8) {
        if (region_of(word) == RegionKind::kTcm) {
          have_word = false;
          continue;
        }
        if (beats == 0) {
          if (!have_word || i / per_group != group || (word >> 12) != (previous_word >> 12)) burst_first = static_cast<int64_t>(i);
          group = i / per_group;
        } else if (have_word && word == previous_word) {
          // the same word again, from an element that straddles it
        } else if (!have_word || word != previous_word + 8 || (word >> 12) != (previous_word >> 12) ||
                   (word >> 4) - run_block >= beats) {
          run_block = word >> 4;
          burst_first = static_cast<int64_t>(i);
        }
        have_word = true;
        previous_word = word;
        uint64_t low = std::max(word, addr), high = std::min(word + 8, addr + bytes);
        for (uint64_t b = low; b < high && burst_fault < 0; ++b)
          if (axi_error(b)) {
            burst_fault = burst_first;
            burst_fault_byte = b;
          }
      }
    }
  }

  for (uint64_t i = vstart; i < evl; ++i) {
    if (abort_at >= 0 && i >= static_cast<uint64_t>(abort_at)) {
      vstart = i;
      throw Trap{access, 0, kSourceWatchdog};
    }
    if (burst_fault >= 0 && i == static_cast<uint64_t>(burst_fault)) {
      // a target that never answers leaves the port in quarantine, and tval names the hung byte so that the
      // harness can tell a watchdog abort (tval 0) from a timeout
      vstart = i;
      RegionKind kind = region_of(burst_fault_byte);
      if (kind == RegionKind::kAxiHang) {
        unanswered.insert(region_at(burst_fault_byte)->base);
        throw Trap{access, burst_fault_byte, kSourceTimeout};
      }
      throw Trap{access, address(i, 0), kind == RegionKind::kAxiSlverr ? kSourceSlverr : kSourceDecerr};
    }
    if (!is_active(i)) continue;
    if (track_ecc && !merged) {
      coverage.clear();
      cover_run(i);
    }
    for (unsigned f = 0; f < nf; ++f) {
      uint64_t addr = address(i, f);
      unsigned reg = vd + f * field_regs;
      uint8_t cause = 0;
      uint8_t source = 0;
      if (addr % bytes) {
        cause = misaligned;
        source = kSourceMisaligned;
      } else if ((addr >> kPaWidth) != 0) {
        cause = access;
        source = kSourceRange;
      } else if (!pmp_allows(addr, bytes, store)) {
        cause = access;
        source = kSourcePmp;
      } else if (region_of(addr) != RegionKind::kTcm && in_quarantine()) {
        // quarantine: refused at once, and no transaction is issued
        cause = access;
        source = kSourceQuarantine;
      } else {
        for (unsigned b = 0; b < bytes && !cause; ++b) {
          RegionKind kind = region_of(addr + b);
          if (kind == RegionKind::kAxiSlverr || kind == RegionKind::kAxiDecerr ||
              kind == RegionKind::kAxiHang) {
            cause = access;
            source = kind == RegionKind::kAxiSlverr ? kSourceSlverr
                     : kind == RegionKind::kAxiDecerr ? kSourceDecerr : kSourceTimeout;
          }
          if (kind == RegionKind::kAxiHang) unanswered.insert(region_at(addr + b)->base);
        }
        uint64_t word = addr & ~7ull;
        if (!cause && region_of(addr) == RegionKind::kTcm && ecc_words.count(word)) {
          if (!store || coverage[word] != 0xff) {
            cause = access;
            source = kSourceEcc;
          }
        }
      }
      if (cause) {
        if (mode == Mode::kFirst && i > 0) {
          vl = i;
          return;
        }
        vstart = i;
        throw Trap{cause, addr, source};
      }
      if (store) {
        uint64_t value = src(reg, i, data_eew);
        for (unsigned b = 0; b < bytes; ++b) mem_write8(addr + b, static_cast<uint8_t>(value >> (8 * b)));
        if (track_ecc) ecc_words.erase(addr & ~7ull);
        if (observer.on_mem_element) observer.on_mem_element(i, f);
        if (observer.on_mem_write) observer.on_mem_write(addr, bytes, value);
      } else {
        uint64_t value = 0;
        for (unsigned b = 0; b < bytes; ++b) value |= static_cast<uint64_t>(mem_read8(addr + b)) << (8 * b);
        put(reg, i, data_eew, value);
      }
    }
  }
}

}  // namespace aly
