#pragma once

#include <cstdint>

namespace enc {

inline uint32_t opv(unsigned funct6, unsigned funct3, unsigned vd, unsigned vs2, unsigned vs1,
                    bool vm = true) {
  return (funct6 << 26) | (static_cast<unsigned>(vm) << 25) | (vs2 << 20) | (vs1 << 15) |
         (funct3 << 12) | (vd << 7) | 0x57;
}

constexpr unsigned IVV = 0, FVV = 1, MVV = 2, IVI = 3, IVX = 4, FVF = 5, MVX = 6;

// vtype immediate
inline unsigned vtypei(unsigned sew, int lmul_log2, bool ta = false, bool ma = false) {
  unsigned s = sew == 8 ? 0 : sew == 16 ? 1 : sew == 32 ? 2 : 3;
  unsigned l = static_cast<unsigned>(lmul_log2) & 7;
  return (static_cast<unsigned>(ma) << 7) | (static_cast<unsigned>(ta) << 6) | (s << 3) | l;
}

inline uint32_t vsetvli(unsigned rd, unsigned rs1, unsigned zimm) {
  return ((zimm & 0x7ff) << 20) | (rs1 << 15) | (7u << 12) | (rd << 7) | 0x57;
}
inline uint32_t vsetivli(unsigned rd, unsigned uimm, unsigned zimm) {
  return (3u << 30) | ((zimm & 0x3ff) << 20) | (uimm << 15) | (7u << 12) | (rd << 7) | 0x57;
}
inline uint32_t vsetvl(unsigned rd, unsigned rs1, unsigned rs2) {
  return (0x40u << 25) | (rs2 << 20) | (rs1 << 15) | (7u << 12) | (rd << 7) | 0x57;
}

inline unsigned width_of(unsigned eew) {
  return eew == 8 ? 0 : eew == 16 ? 5 : eew == 32 ? 6 : 7;
}

// mop 0 unit (lumop in rs2 field), 1 indexed unordered, 2 strided, 3 indexed ordered
inline uint32_t mem(bool store, unsigned nf, unsigned mop, bool vm, unsigned rs2, unsigned rs1,
                    unsigned eew, unsigned vd) {
  return ((nf - 1) << 29) | (mop << 26) | (static_cast<unsigned>(vm) << 25) | (rs2 << 20) |
         (rs1 << 15) | (width_of(eew) << 12) | (vd << 7) | (store ? 0x27u : 0x07u);
}

inline uint32_t csr(unsigned funct3, unsigned rd, unsigned rs1, unsigned number) {
  return (number << 20) | (rs1 << 15) | (funct3 << 12) | (rd << 7) | 0x73;
}

}  // namespace enc
