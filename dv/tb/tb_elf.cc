#include "tb_elf.h"

#include <elf.h>

#include <cstring>
#include <fstream>
#include <iterator>

namespace tb {

bool ElfImage::load(const std::string& path, std::string& error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (data.size() < sizeof(Elf64_Ehdr) || std::memcmp(data.data(), ELFMAG, SELFMAG) || data[EI_CLASS] != ELFCLASS64) {
    error = path + " is not a 64-bit ELF file";
    return false;
  }
  Elf64_Ehdr header;
  std::memcpy(&header, data.data(), sizeof header);
  if (header.e_machine != EM_RISCV) {
    error = path + " is not a RISC-V ELF file";
    return false;
  }
  entry = header.e_entry;

  auto in_range = [&](uint64_t offset, uint64_t size) { return offset <= data.size() && size <= data.size() - offset; };

  // loadable segments
  for (unsigned i = 0; i < header.e_phnum; i++) {
    Elf64_Phdr program;
    uint64_t offset = header.e_phoff + uint64_t(i) * header.e_phentsize;
    if (!in_range(offset, sizeof program)) break;
    std::memcpy(&program, data.data() + offset, sizeof program);
    if (program.p_type != PT_LOAD || program.p_memsz == 0) continue;
    if (!in_range(program.p_offset, program.p_filesz)) {
      error = path + ": segment outside the file";
      return false;
    }
    Segment segment;
    segment.addr = program.p_paddr;
    segment.bytes.assign(program.p_memsz, 0);
    std::memcpy(segment.bytes.data(), data.data() + program.p_offset, program.p_filesz);
    segments.push_back(std::move(segment));
  }

  // sections: symbols and harness configuration
  std::vector<Elf64_Shdr> sections_list(header.e_shnum);
  for (unsigned i = 0; i < header.e_shnum; i++) {
    uint64_t offset = header.e_shoff + uint64_t(i) * header.e_shentsize;
    if (!in_range(offset, sizeof(Elf64_Shdr))) return true;
    std::memcpy(&sections_list[i], data.data() + offset, sizeof(Elf64_Shdr));
  }
  if (header.e_shstrndx >= sections_list.size()) return true;
  const Elf64_Shdr& names = sections_list[header.e_shstrndx];
  for (auto& section : sections_list) {
    if (section.sh_type == SHT_NOBITS || !in_range(section.sh_offset, section.sh_size)) continue;
    if (section.sh_name < names.sh_size && !(section.sh_flags & SHF_ALLOC)) {
      std::string name(reinterpret_cast<const char*>(data.data() + names.sh_offset + section.sh_name));
      sections[name] = std::string(reinterpret_cast<const char*>(data.data() + section.sh_offset), section.sh_size);
    }
    if (section.sh_type != SHT_SYMTAB || section.sh_link >= sections_list.size()) continue;
    const Elf64_Shdr& strings = sections_list[section.sh_link];
    for (uint64_t offset = 0; offset + sizeof(Elf64_Sym) <= section.sh_size; offset += sizeof(Elf64_Sym)) {
      Elf64_Sym symbol;
      std::memcpy(&symbol, data.data() + section.sh_offset + offset, sizeof symbol);
      if (symbol.st_name >= strings.sh_size) continue;
      std::string name(reinterpret_cast<const char*>(data.data() + strings.sh_offset + symbol.st_name));
      if (!name.empty()) symbols[name] = symbol.st_value;
    }
  }
  return true;
}

}  // namespace tb
