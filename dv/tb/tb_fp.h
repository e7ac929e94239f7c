#pragma once

#include <cfenv>
#include <cmath>
#include <cstdint>
#include <cstring>

namespace tb {

// scalar FP runs on the host FPU, where RMM rounds as RNE because the host has no such mode
struct FpResult {
  uint64_t value;
  uint8_t flags;
};

inline uint8_t host_flags() {
  int raised = std::fetestexcept(FE_ALL_EXCEPT);
  uint8_t flags = 0;
  if (raised & FE_INEXACT) flags |= 1;
  if (raised & FE_UNDERFLOW) flags |= 2;
  if (raised & FE_OVERFLOW) flags |= 4;
  if (raised & FE_DIVBYZERO) flags |= 8;
  if (raised & FE_INVALID) flags |= 16;
  return flags;
}

inline void host_round(unsigned rm) {
  static const int modes[] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD, FE_TONEAREST};
  std::fesetround(modes[rm < 5 ? rm : 0]);
  std::feclearexcept(FE_ALL_EXCEPT);
}

inline float unbox(uint64_t value) {
  uint32_t bits = (value >> 32) == 0xffffffffu ? uint32_t(value) : 0x7fc00000u;
  float result;
  std::memcpy(&result, &bits, 4);
  return result;
}

inline uint64_t box(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  if (std::isnan(value)) bits = 0x7fc00000u;
  return 0xffffffff00000000ull | bits;
}

inline double as_double(uint64_t value) {
  double result;
  std::memcpy(&result, &value, 8);
  return result;
}

inline uint64_t from_double(double value) {
  uint64_t bits;
  std::memcpy(&bits, &value, 8);
  if (std::isnan(value)) bits = 0x7ff8000000000000ull;
  return bits;
}

inline bool is_snan32(uint64_t boxed) {
  uint32_t bits = (boxed >> 32) == 0xffffffffu ? uint32_t(boxed) : 0x7fc00000u;
  return (bits & 0x7f800000u) == 0x7f800000u && (bits & 0x7fffffu) && !(bits & 0x400000u);
}

inline bool is_snan64(uint64_t bits) {
  return (bits & 0x7ff0000000000000ull) == 0x7ff0000000000000ull && (bits & 0xfffffffffffffull) &&
         !(bits & 0x8000000000000ull);
}

inline unsigned fclass_bits(bool negative, bool infinite, bool normal, bool subnormal, bool zero, bool snan, bool qnan) {
  if (snan) return 1u << 8;
  if (qnan) return 1u << 9;
  if (infinite) return negative ? 1u : 1u << 7;
  if (normal) return negative ? 1u << 1 : 1u << 6;
  if (subnormal) return negative ? 1u << 2 : 1u << 5;
  if (zero) return negative ? 1u << 3 : 1u << 4;
  return 0;
}

// float to integer with RISC-V saturation
inline FpResult to_integer(long double value, bool is_nan, unsigned rm, bool is_signed, unsigned bits) {
  FpResult result{0, 0};
  long double low = is_signed ? -std::ldexp(1.0L, bits - 1) : 0.0L;
  long double high = is_signed ? std::ldexp(1.0L, bits - 1) - 1 : std::ldexp(1.0L, bits) - 1;
  long double rounded;
  switch (rm) {
    case 1: rounded = std::trunc(value); break;
    case 2: rounded = std::floor(value); break;
    case 3: rounded = std::ceil(value); break;
    case 4: rounded = std::round(value); break;
    default: rounded = std::nearbyint(value);
  }
  if (is_nan || rounded > high) {
    result.flags = 16;
    rounded = high;
  } else if (rounded < low) {
    result.flags = 16;
    rounded = low;
  } else if (rounded != value) {
    result.flags = 1;
  }
  if (is_signed) {
    int64_t integer = (int64_t)rounded;
    if (bits == 32) integer = int32_t(integer);
    result.value = uint64_t(integer);
  } else {
    uint64_t integer = (uint64_t)rounded;
    result.value = bits == 32 ? uint64_t(int64_t(int32_t(uint32_t(integer)))) : integer;
  }
  return result;
}

}  // namespace tb
