#include "tb_ecc.h"

#include <map>

namespace tb {

namespace {

std::map<uint64_t, uint64_t> flips;
uint64_t reads = 0;
uint64_t corrected = 0;
uint64_t uncorrected = 0;

uint64_t key(uint32_t instance, uint32_t word) { return uint64_t(instance) << 32 | word; }

}  // namespace

// bank (offset >> 3) & 7, word offset >> 6, instance 2 * bank + half, with the flips in half 0
void ecc_inject(uint64_t tcm_offset, bool double_bit) {
  uint32_t bank = (tcm_offset >> 3) & 7;
  uint32_t word = uint32_t(tcm_offset >> 6);
  flips[key(2 * bank, word)] = double_bit ? 0x3 : 0x1;
}

void ecc_clear() { flips.clear(); }

void ecc_written(uint32_t macro_number, uint32_t word) { flips.erase(key(macro_number & ~1u, word)); }

bool ecc_double_at(uint64_t tcm_offset) {
  auto it = flips.find(key(2 * ((tcm_offset >> 3) & 7), uint32_t(tcm_offset >> 6)));
  return it != flips.end() && it->second == 0x3;
}

uint64_t ecc_reads() { return reads; }
uint64_t ecc_corrected_reads() { return corrected; }
uint64_t ecc_uncorrected_reads() { return uncorrected; }

}  // namespace tb

extern "C" unsigned long long aly_ram_xor(unsigned int inst, unsigned int addr) {
  tb::reads++;
  auto it = tb::flips.find(tb::key(inst, addr));
  if (it == tb::flips.end()) return 0;
  if (it->second == 0x1) tb::corrected++;
  if (it->second == 0x3) tb::uncorrected++;
  return it->second & ((1ull << 39) - 1);
}
