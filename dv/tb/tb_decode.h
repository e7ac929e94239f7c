#pragma once

#include <cstdint>

namespace tb {

inline int64_t sext(uint64_t value, unsigned bits) { return int64_t(value << (64 - bits)) >> (64 - bits); }
inline uint32_t field(uint32_t insn, unsigned high, unsigned low) { return (insn >> low) & ((1u << (high - low + 1)) - 1); }

constexpr uint32_t CSRRS_X5 = 0x2073;      // csrrs x5, csr, x0 with the csr in bits 31:20
constexpr uint32_t CSRRWI_X0 = 0x5073;     // csrrwi x0, csr, 0
constexpr uint32_t CSRRW_X0_X6 = 0x31073;  // csrrw x0, csr, x6

// vs<regs>r.v vs3, (x10)
inline uint32_t whole_store(unsigned vs3, unsigned regs) {
  return ((regs - 1) << 29) | (1u << 25) | (8u << 20) | (10u << 15) | (vs3 << 7) | 0x27;
}

}  // namespace tb
