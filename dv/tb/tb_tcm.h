#pragma once

#include <string>
#include <vector>

#include "tb_sub.h"
#include "tb_util.h"

namespace tb {

// TCM contents read and written in the SRAM macro models, outside the design's ports. The check bits are
// learned from words the design itself writes through the subordinate port, so the harness needs no copy
// of the design's code: every SECDED code is affine over GF(2), so one zero word and the 64 one-hot words
// give every column, and further words at other rows show that the code does not depend on the address.
class TcmBackdoor {
 public:
  std::vector<SubTransfer> learning_writes(Rng& rng);
  bool learn(std::string& error);
  void load(const std::vector<uint8_t>& image);
  // false when the stored word is not the clean code word of its data
  bool read(uint64_t offset, uint64_t& data);
  bool ready() const { return ready_; }

 private:
  using Raw = unsigned __int128;   // half 0 in bits 38:0, half 1 in bits 77:39
  Raw peek(uint64_t offset);
  void poke(uint64_t offset, Raw raw);
  Raw encode(uint64_t data) const;
  uint64_t decode(Raw raw) const;

  Raw base_ = 0;
  Raw columns_[8][256] = {};   // per data byte and value
  unsigned data_bit_[64] = {};
  std::vector<std::pair<uint64_t, uint64_t>> probes_;   // offset and data of the address probes
  bool ready_ = false;
};

TcmBackdoor& tcm_backdoor();

}  // namespace tb
