#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "aly_model.h"

namespace {

struct Logged {
  uint64_t pc = 0;
  uint32_t insn = 0;
  std::map<int, uint64_t> x;
  std::map<int, uint64_t> f;
  std::map<int, std::string> v;
  std::map<int, uint64_t> csr;
  std::vector<std::pair<uint64_t, std::string>> stores;
};

uint64_t hex(const std::string& text) { return std::stoull(text, nullptr, 16); }

bool parse(const std::string& line, Logged& out) {
  std::istringstream in(line);
  std::string word;
  if (!(in >> word) || word != "core") return false;
  in >> word >> word;
  std::string pc, insn;
  in >> pc >> insn;
  if (insn.size() < 3 || insn[0] != '(') return false;
  out = Logged();
  out.pc = hex(pc);
  out.insn = static_cast<uint32_t>(hex(insn.substr(1, insn.size() - 2)));
  std::vector<std::string> words;
  while (in >> word) words.push_back(word);
  for (size_t i = 0; i < words.size(); ++i) {
    const std::string& w = words[i];
    if (w == "mem") {
      uint64_t addr = hex(words[i + 1]);
      if (i + 2 < words.size() && words[i + 2].rfind("0x", 0) == 0) {
        out.stores.push_back({addr, words[i + 2].substr(2)});
        i += 2;
      } else {
        i += 1;
      }
    } else if (w.size() >= 2 && (w[0] == 'x' || w[0] == 'f' || w[0] == 'v') && isdigit(w[1]) &&
               i + 1 < words.size()) {
      int index = std::stoi(w.substr(1));
      if (w[0] == 'x') out.x[index] = hex(words[i + 1]);
      if (w[0] == 'f') out.f[index] = hex(words[i + 1]);
      if (w[0] == 'v') out.v[index] = words[i + 1].substr(2);
      ++i;
    } else if (w[0] == 'c' && w.find('_') != std::string::npos && i + 1 < words.size()) {
      out.csr[std::stoi(w.substr(1, w.find('_') - 1))] = hex(words[i + 1]);
      ++i;
    }
  }
  return true;
}

bool is_vector_csr(unsigned number) {
  return number == 0x008 || number == 0x009 || number == 0x00a || number == 0x00f ||
         number == 0xc20 || number == 0xc21 || number == 0xc22;
}

bool is_vector(uint32_t insn) {
  unsigned opcode = insn & 0x7f;
  unsigned width = (insn >> 12) & 7;
  if (opcode == 0x57) return true;
  if (opcode == 0x07 || opcode == 0x27) return width == 0 || width >= 5;
  if (opcode == 0x73) return ((insn >> 12) & 3) != 0 && is_vector_csr(insn >> 20);
  return false;
}

std::string reg_hex(const uint8_t* bytes) {
  std::string text;
  char digits[3];
  for (int i = 63; i >= 0; --i) {
    std::snprintf(digits, sizeof(digits), "%02x", bytes[i]);
    text += digits;
  }
  return text;
}

bool load_elf(const char* path, aly::Model& model) {
  std::ifstream file(path, std::ios::binary);
  std::vector<uint8_t> image((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (image.size() < 64 || std::memcmp(image.data(), "\x7f" "ELF", 4) != 0) return false;
  uint64_t phoff;
  uint16_t phentsize, phnum;
  std::memcpy(&phoff, &image[32], 8);
  std::memcpy(&phentsize, &image[54], 2);
  std::memcpy(&phnum, &image[56], 2);
  for (unsigned i = 0; i < phnum; ++i) {
    const uint8_t* header = &image[phoff + i * phentsize];
    uint32_t type;
    uint64_t offset, paddr, filesz;
    std::memcpy(&type, header, 4);
    std::memcpy(&offset, header + 8, 8);
    std::memcpy(&paddr, header + 24, 8);
    std::memcpy(&filesz, header + 32, 8);
    if (type != 1) continue;
    for (uint64_t b = 0; b < filesz; ++b) model.write8(paddr + b, image[offset + b]);
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 4) {
    std::fprintf(stderr, "usage: spike_compare program.elf commits.log trap_pc\n");
    return 2;
  }
  aly::ModelConfig config;
  config.tcm_base = 0x80000000ull;
  config.spike_legality = true;
  // outside the simulator's memory every access faults
  config.regions.push_back({0, 0x1000, aly::RegionKind::kAxiDecerr});
  config.regions.push_back({0x3000, 0x80000000ull - 0x3000, aly::RegionKind::kAxiDecerr});
  config.regions.push_back({0x100000000ull, ~0ull - 0x100000000ull, aly::RegionKind::kAxiDecerr});
  aly::Model model(config);
  if (!load_elf(argv[1], model)) {
    std::fprintf(stderr, "cannot read %s\n", argv[1]);
    return 2;
  }
  uint64_t trap_pc = std::stoull(argv[3], nullptr, 16);

  std::vector<int> written;
  std::vector<std::pair<uint64_t, uint64_t>> stores;
  std::vector<unsigned> store_sizes;
  aly::Observer observer;
  observer.on_vreg_write = [&](int reg, const uint8_t*) { written.push_back(reg); };
  observer.on_mem_write = [&](uint64_t addr, unsigned size, uint64_t data) {
    stores.push_back({addr, data});
    store_sizes.push_back(size);
  };
  model.set_observer(observer);

  uint64_t x[32] = {}, f[32] = {};
  uint8_t frm = 0, fflags = 0;
  int checked = 0, mismatches = 0, traps = 0;
  bool fault_pending = false;
  aly::Result fault;
  std::ifstream log(argv[2]);
  std::string line;
  auto fail = [&](const Logged& entry, const std::string& what) {
    if (mismatches++ < 20) {
      std::printf("  pc %" PRIx64 " insn %08x: %s\n", entry.pc, entry.insn, what.c_str());
    }
  };

  std::vector<Logged> entries;
  while (std::getline(log, line)) {
    Logged entry;
    if (parse(line, entry)) entries.push_back(entry);
  }

  uint64_t last_vector_pc = ~0ull;
  for (size_t n = 0; n < entries.size(); ++n) {
    Logged& entry = entries[n];
    bool traps_next = n + 1 < entries.size() && entries[n + 1].pc == trap_pc &&
                      entries[n + 1].x.count(28) && entries[n + 1].x[28] == entry.pc;

    // an illegal instruction is missing from the log, so replay it at the handler
    if (entry.pc == trap_pc && entry.x.count(28) && entry.x[28] != last_vector_pc) {
      uint64_t epc = entry.x[28];
      uint32_t insn = 0;
      for (int b = 0; b < 4; ++b) insn |= static_cast<uint32_t>(model.read8(epc + b)) << (8 * b);
      if (is_vector(insn)) {
        unsigned rs1 = (insn >> 15) & 31, rs2 = (insn >> 20) & 31;
        bool fp_scalar = (insn & 0x7f) == 0x57 && ((insn >> 12) & 7) == 5;
        written.clear();
        stores.clear();
        store_sizes.clear();
        fault = model.execute({insn, fp_scalar ? f[rs1] : x[rs1], x[rs2], frm});
        ++checked;
        Logged at = entry;
        at.pc = epc;
        at.insn = insn;
        if (!fault.exc) {
          fail(at, "simulator trapped, model completed");
        } else {
          fault_pending = true;
        }
      }
    }
    if (entry.pc == trap_pc) last_vector_pc = ~0ull;
    if (fault_pending && entry.x.count(31)) {
      ++traps;
      if (entry.x[31] != fault.cause) fail(entry, "cause " + std::to_string(fault.cause));
    }
    if (fault_pending && entry.x.count(30)) {
      if (entry.x[30] != fault.tval) fail(entry, "tval");
      fault_pending = false;
    }

    if ((entry.insn & 3) == 3 && is_vector(entry.insn)) {
      uint32_t insn = entry.insn;
      unsigned rs1 = (insn >> 15) & 31, rs2 = (insn >> 20) & 31, rd = (insn >> 7) & 31;
      bool fp_scalar = (insn & 0x7f) == 0x57 && ((insn >> 12) & 7) == 5;
      written.clear();
      stores.clear();
      store_sizes.clear();
      aly::Result result = model.execute({insn, fp_scalar ? f[rs1] : x[rs1], x[rs2], frm});
      ++checked;
      last_vector_pc = entry.pc;
      if (traps_next) {
        if (!result.exc) {
          fail(entry, "simulator trapped, model completed");
        } else {
          fault = result;
          fault_pending = true;
        }
      }
      if (result.exc != traps_next) {
        if (result.exc) fail(entry, "model raised cause " + std::to_string(result.cause));
      } else {
        for (int reg : written) {
          if (!entry.v.count(reg)) fail(entry, "model wrote v" + std::to_string(reg));
        }
        for (const auto& [reg, text] : entry.v) {
          std::string mine = reg_hex(model.vreg(reg));
          if (mine != text) fail(entry, "v" + std::to_string(reg) + " model " + mine + " sim " + text);
        }
        if (entry.stores.size() != stores.size()) {
          fail(entry, "store count " + std::to_string(stores.size()) + " against " +
                          std::to_string(entry.stores.size()));
        } else {
          for (size_t i = 0; i < stores.size(); ++i) {
            if (entry.stores[i].first != stores[i].first || hex(entry.stores[i].second) != stores[i].second ||
                entry.stores[i].second.size() != 2 * store_sizes[i]) {
              fail(entry, "store " + std::to_string(i));
            }
          }
        }
        if (result.rd_kind == 1 && rd != 0 && (!entry.x.count(rd) || entry.x[rd] != result.data)) {
          fail(entry, "x result " + std::to_string(result.data));
        }
        if (result.rd_kind == 2 && (!entry.f.count(rd) || entry.f[rd] != result.data)) {
          fail(entry, "f result");
        }
        if (entry.csr.count(0xc20) && entry.csr[0xc20] != model.vl()) fail(entry, "vl");
        if (entry.csr.count(0xc21) && entry.csr[0xc21] != model.vtype()) fail(entry, "vtype");
        uint8_t accrued = fflags | result.fflags;
        uint64_t logged_flags = entry.csr.count(1) ? entry.csr[1] : entry.csr.count(3) ? entry.csr[3] & 31 : fflags;
        if (logged_flags != accrued) fail(entry, "fflags " + std::to_string(accrued));
      }
    } else {
      for (const auto& [addr, text] : entry.stores) {
        uint64_t value = hex(text);
        for (size_t b = 0; b < text.size() / 2; ++b) model.write8(addr + b, static_cast<uint8_t>(value >> (8 * b)));
      }
    }
    for (const auto& [index, value] : entry.x) x[index] = value;
    for (const auto& [index, value] : entry.f) f[index] = value;
    if (entry.csr.count(2)) frm = static_cast<uint8_t>(entry.csr[2]);
    if (entry.csr.count(3)) {
      frm = static_cast<uint8_t>((entry.csr[3] >> 5) & 7);
      fflags = static_cast<uint8_t>(entry.csr[3] & 31);
    }
    if (entry.csr.count(1)) fflags = static_cast<uint8_t>(entry.csr[1]);
  }
  std::printf("%s: %d vector instructions compared, %d of them trapped, %d mismatches\n", argv[1], checked,
              traps, mismatches);
  return mismatches == 0 && checked > 0 ? 0 : 1;
}
