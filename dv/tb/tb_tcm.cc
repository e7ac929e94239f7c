#include "tb_tcm.h"

#include "Valy_vpu__Dpi.h"
#include "svdpi.h"
#include "tb_ecc.h"

namespace tb {

namespace {

constexpr unsigned HALF_BITS = 39;
constexpr unsigned MACROS = 16;          // 2 * bank + half
constexpr unsigned LEARN_WORDS = 65;     // zero, then bit i set in word i + 1
constexpr unsigned PROBE_BURSTS = 2;
constexpr unsigned PROBE_BEATS = 16;

svScope scopes[MACROS] = {};
std::string scope_error;

}  // namespace

TcmBackdoor& tcm_backdoor() {
  static TcmBackdoor instance;
  return instance;
}

TcmBackdoor::Raw TcmBackdoor::peek(uint64_t offset) {
  unsigned bank = (offset >> 3) & 7, row = unsigned(offset >> 6);
  Raw raw = 0;
  for (unsigned half = 0; half < 2; half++) {
    svSetScope(scopes[2 * bank + half]);
    uint64_t bits = aly_ram_peek(row) & ((1ull << HALF_BITS) - 1);
    raw |= Raw(bits) << (HALF_BITS * half);
  }
  return raw;
}

void TcmBackdoor::poke(uint64_t offset, Raw raw) {
  unsigned bank = (offset >> 3) & 7, row = unsigned(offset >> 6);
  for (unsigned half = 0; half < 2; half++) {
    svSetScope(scopes[2 * bank + half]);
    aly_ram_poke(row, uint64_t(raw >> (HALF_BITS * half)) & ((1ull << HALF_BITS) - 1));
  }
}

std::vector<SubTransfer> TcmBackdoor::learning_writes(Rng& rng) {
  std::vector<SubTransfer> list;
  SubTransfer columns;
  columns.write = true;
  columns.addr = TCM_BASE;
  columns.beats = LEARN_WORDS;
  for (unsigned word = 0; word < LEARN_WORDS; word++) {
    columns.data.push_back(word ? 1ull << (word - 1) : 0);
    columns.strb.push_back(0xff);
  }
  columns.expect = {0};
  list.push_back(columns);

  // random words in other pages, with other row bits
  probes_.clear();
  for (unsigned burst = 0; burst < PROBE_BURSTS; burst++) {
    SubTransfer probe;
    probe.write = true;
    probe.addr = TCM_BASE + rng.range(1, TCM_SIZE / 4096 - 1) * 4096 + rng.range(0, 4096 / 8 - PROBE_BEATS) * 8;
    probe.beats = PROBE_BEATS;
    for (unsigned beat = 0; beat < PROBE_BEATS; beat++) {
      uint64_t data = rng.next();
      probe.data.push_back(data);
      probe.strb.push_back(0xff);
      probes_.push_back({probe.addr - TCM_BASE + beat * 8, data});
    }
    probe.expect = {0};
    list.push_back(probe);
  }
  return list;
}

bool TcmBackdoor::learn(std::string& error) {
  if (!scope_error.empty()) {
    error = scope_error;
    return false;
  }
  for (unsigned macro = 0; macro < MACROS; macro++)
    if (!scopes[macro]) {
      error = "TCM backdoor: macro " + std::to_string(macro) + " did not register its scope";
      return false;
    }

  // columns of the code
  base_ = peek(0);
  Raw column[64], any_other[64];
  for (unsigned bit = 0; bit < 64; bit++) column[bit] = peek(8 * (bit + 1)) ^ base_;
  for (unsigned bit = 0; bit < 64; bit++) {
    any_other[bit] = 0;
    for (unsigned other = 0; other < 64; other++)
      if (other != bit) any_other[bit] |= column[other];
  }

  // data bits: the one stored bit that only this data bit moves
  for (unsigned bit = 0; bit < 64; bit++) {
    Raw own = column[bit] & ~any_other[bit];
    unsigned count = 0;
    for (unsigned position = 0; position < 2 * HALF_BITS; position++)
      if (own >> position & 1) {
        data_bit_[bit] = position;
        count++;
      }
    if (count != 1) {
      error = "TCM backdoor: data bit " + std::to_string(bit) + " is stored in " + std::to_string(count) +
              " bits of its own, so the word is not stored as data and check bits";
      return false;
    }
  }
  for (unsigned byte = 0; byte < 8; byte++)
    for (unsigned value = 0; value < 256; value++) {
      Raw sum = 0;
      for (unsigned i = 0; i < 8; i++)
        if (value >> i & 1) sum ^= column[8 * byte + i];
      columns_[byte][value] = sum;
    }

  // the learned code must hold at other rows and banks
  for (auto& probe : probes_) {
    Raw stored = peek(probe.first);
    if (stored != encode(probe.second)) {
      char text[160];
      std::snprintf(text, sizeof text, "TCM backdoor: word at offset %#llx with data %016llx is not stored as the learned code gives",
                    (unsigned long long)probe.first, (unsigned long long)probe.second);
      error = text;
      return false;
    }
  }
  ready_ = true;
  return true;
}

TcmBackdoor::Raw TcmBackdoor::encode(uint64_t data) const {
  Raw raw = base_;
  for (unsigned byte = 0; byte < 8; byte++) raw ^= columns_[byte][(data >> (8 * byte)) & 0xff];
  return raw;
}

uint64_t TcmBackdoor::decode(Raw raw) const {
  uint64_t data = 0;
  for (unsigned bit = 0; bit < 64; bit++)
    data |= uint64_t((raw ^ base_) >> data_bit_[bit] & 1) << bit;
  return data;
}

void TcmBackdoor::load(const std::vector<uint8_t>& image) {
  for (uint64_t offset = 0; offset + 8 <= image.size() && offset < TCM_SIZE; offset += 8) {
    uint64_t word = 0;
    for (unsigned i = 0; i < 8; i++) word |= uint64_t(image[offset + i]) << (8 * i);
    poke(offset, encode(word));
  }
}

bool TcmBackdoor::read(uint64_t offset, uint64_t& data) {
  Raw raw = peek(offset & ~7ull);
  data = decode(raw);
  return raw == encode(data);
}

}  // namespace tb

// one call from each macro model, at time zero, with the path of the instance bound into it
extern "C" int aly_ram_backdoor_register(const char* path) {
  std::string macro(path);
  macro = macro.substr(0, macro.rfind('.'));

  // bank and half are the last two indices of the path, as in the macro model's error injection
  unsigned last = 0, previous = 0, value = 0;
  bool inside = false;
  for (char c : macro) {
    if (c == '[') {
      inside = true;
      value = 0;
    } else if (c == ']' && inside) {
      inside = false;
      previous = last;
      last = value;
    } else if (inside && c >= '0' && c <= '9') {
      value = value * 10 + unsigned(c - '0');
    }
  }
  unsigned macro_number = 2 * previous + last;
  svScope scope = svGetScopeFromName(macro.c_str());
  if (macro_number >= tb::MACROS || !scope) {
    tb::scope_error = "TCM backdoor: no scope for macro " + macro;
    return -1;
  }
  tb::scopes[macro_number] = scope;
  return int(macro_number);
}

extern "C" void aly_ram_backdoor_written(int macro_number, int word) {
  if (macro_number >= 0) tb::ecc_written(unsigned(macro_number), unsigned(word));
}
