#pragma once

#include <cstdint>

namespace aly::fp {

enum Rounding : int { kRne = 0, kRtz = 1, kRdn = 2, kRup = 3, kRmm = 4, kRod = 8 };

enum Flag : uint8_t { kNx = 1, kUf = 2, kOf = 4, kDz = 8, kNv = 16 };

struct Format {
  int exp_bits;
  int frac_bits;
};

constexpr Format kF32{8, 23};
constexpr Format kF64{11, 52};

inline Format format_for(unsigned width) { return width == 64 ? kF64 : kF32; }

uint64_t canonical_nan(Format format);
bool is_nan(Format format, uint64_t a);
bool is_signaling(Format format, uint64_t a);

uint64_t add(Format format, uint64_t a, uint64_t b, int rm, uint8_t& flags);
uint64_t sub(Format format, uint64_t a, uint64_t b, int rm, uint8_t& flags);
uint64_t mul(Format format, uint64_t a, uint64_t b, int rm, uint8_t& flags);
// a * b + c with one rounding
uint64_t fma(Format format, uint64_t a, uint64_t b, uint64_t c, int rm, uint8_t& flags);
uint64_t div(Format format, uint64_t a, uint64_t b, int rm, uint8_t& flags);
uint64_t sqrt(Format format, uint64_t a, int rm, uint8_t& flags);

uint64_t convert(Format to, Format from, uint64_t a, int rm, uint8_t& flags);
// value holds a width-bit integer, signed or not
uint64_t from_int(Format format, uint64_t value, bool is_signed, int width, int rm,
                  uint8_t& flags);
// result is a width-bit integer in the low bits, saturated as the F extension defines
uint64_t to_int(Format format, uint64_t a, bool is_signed, int width, int rm, uint8_t& flags);

bool eq(Format format, uint64_t a, uint64_t b, uint8_t& flags);
bool lt(Format format, uint64_t a, uint64_t b, uint8_t& flags);
bool le(Format format, uint64_t a, uint64_t b, uint8_t& flags);
uint64_t min(Format format, uint64_t a, uint64_t b, uint8_t& flags);
uint64_t max(Format format, uint64_t a, uint64_t b, uint8_t& flags);
uint64_t classify(Format format, uint64_t a);

uint64_t rsqrt7(Format format, uint64_t a, uint8_t& flags);
uint64_t rec7(Format format, uint64_t a, int rm, uint8_t& flags);

}  // namespace aly::fp
