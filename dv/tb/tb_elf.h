#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace tb {

struct ElfImage {
  struct Segment {
    uint64_t addr;
    std::vector<uint8_t> bytes;
  };
  uint64_t entry = 0;
  std::vector<Segment> segments;
  std::map<std::string, uint64_t> symbols;
  std::map<std::string, std::string> sections;   // contents of non-loaded sections, by name

  bool load(const std::string& path, std::string& error);
  uint64_t symbol(const std::string& name, uint64_t fallback = 0) const {
    auto it = symbols.find(name);
    return it == symbols.end() ? fallback : it->second;
  }
};

}  // namespace tb
