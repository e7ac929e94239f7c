#pragma once

#include <cstdint>

namespace tb {

// bit flips applied to TCM macro reads through the error-injection hook
void ecc_inject(uint64_t tcm_offset, bool double_bit);
void ecc_clear();
void ecc_written(uint32_t macro_number, uint32_t word);   // the macro stored a word with fresh check bits
bool ecc_double_at(uint64_t tcm_offset);
uint64_t ecc_reads();
uint64_t ecc_corrected_reads();     // macro reads that returned a single flipped bit
uint64_t ecc_uncorrected_reads();

}  // namespace tb
