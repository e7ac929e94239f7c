#include "tb_bound.h"

#include "Valy_vpu__Dpi.h"
#include "tb_decode.h"

#include <algorithm>
#include <cstdarg>
#include <set>
#include <string>
#include <vector>

namespace tb {

bool store_answers_bound = false;

namespace {

StoreWatch* watch = nullptr;

// results are checked a few cycles late, so the last write's response is in even if it trails the result
constexpr uint64_t SETTLE_CYCLES = 8;
constexpr uint64_t RESPONSE_LATENCY = 2;

bool is_vector_memory(uint32_t insn) {
  unsigned opcode = insn & 0x7f;
  unsigned width = field(insn, 14, 12);
  return (opcode == 0x07 || opcode == 0x27) && (width == 0 || width >= 5);
}

std::string printed(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string printed(const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  return text;
}

bool is_indexed(uint32_t insn) { return is_vector_memory(insn) && (field(insn, 26, 26) == 1); }

}  // namespace

const PortOrder::Entry* PortOrder::sample(Valy_vpu* top) {
  if (top->i_cp_issue_valid && top->o_cp_issue_ready)
    entries_.push_back({top->i_cp_issue_id, top->i_cp_issue_insn, top->i_cp_issue_rs1, cycle});

  // a commit names the oldest uncommitted instruction; a kill also drops every younger one
  if (top->i_cp_commit_valid)
    for (size_t i = 0; i < entries_.size(); i++) {
      if (entries_[i].committed) continue;
      if (entries_[i].id != top->i_cp_commit_id) break;
      if (top->i_cp_commit_kill)
        entries_.erase(entries_.begin() + i, entries_.end());
      else
        entries_[i].committed = true;
      break;
    }

  if (!top->o_cp_result_valid || entries_.empty()) return nullptr;
  if (!entries_.front().presented) entries_.front().presented = cycle;
  if (!top->i_cp_result_ready) return nullptr;
  taken_ = entries_.front();
  entries_.pop_front();
  if (top->o_cp_result_exc) entries_.clear();
  return &taken_;
}

StoreWatch::StoreWatch(Reference& reference) : ref_(reference) { watch = this; }

StoreWatch::~StoreWatch() {
  if (watch == this) watch = nullptr;
}

void StoreWatch::reset() {
  order_.clear();
  for (auto& queue : pending_) queue.clear();
  for (auto& queue : responded_) queue.clear();
  for (auto& queue : answers_) queue.clear();
  performed_.clear();
  performed_answers_.clear();
  expected_.clear();
}

void StoreWatch::grant(unsigned bank, bool write, unsigned word, uint64_t data, uint8_t strb) {
  if (on_grant) on_grant(TCM_BASE + (uint64_t(word) << 6) + (uint64_t(bank) << 3));
  if (!write) return;
  writes_seen++;
  BankWrite entry;
  entry.cycle = cycle;
  entry.bank = bank;
  entry.addr = TCM_BASE + (uint64_t(word) << 6) + (uint64_t(bank) << 3);
  entry.data = data;
  entry.strb = strb;
  pending_[bank].push_back(entry);
  note("tcm write bank %u word %#llx strb %02x data %016llx", bank, (unsigned long long)entry.addr, strb, (unsigned long long)data);
}

void StoreWatch::response(unsigned bank, bool write, bool err) {
  if (!write) return;
  if (pending_[bank].empty()) {
    fail("TCM bank %u: write response with no write granted", bank);
    return;
  }
  BankWrite entry = pending_[bank].front();
  pending_[bank].pop_front();
  if (cycle - entry.cycle != RESPONSE_LATENCY)
    fail("TCM bank %u: write response %llu cycles after its grant", bank, (unsigned long long)(cycle - entry.cycle));
  entry.err = err;
  if (err) writes_failed++;
  responded_[bank].push_back(entry);
}

void StoreWatch::answer(unsigned bank, const StoreAnswer& answer) {
  if (answer.dropped) return;
  answers_[bank].push_back(answer);
  answers_[bank].back().cycle = cycle;
}

// each TCM write response meets the store unit's answer for it, in order per bank, which names its elements
void StoreWatch::pair_answers() {
  if (!store_answers_bound) {
    for (unsigned bank = 0; bank < 8; bank++) {
      for (auto& write : responded_[bank])
        if (!write.err) {
          performed_.push_back(write);
          performed_answers_.push_back(StoreAnswer{});
        }
      responded_[bank].clear();
    }
    return;
  }
  for (unsigned bank = 0; bank < 8; bank++) {
    auto& writes = responded_[bank];
    auto& answers = answers_[bank];
    while (!writes.empty() && !answers.empty()) {
      BankWrite write = writes.front();
      StoreAnswer answer = answers.front();

      // a partial write whose word read fails is answered with an error and never reaches the bank
      if (answer.err && (!write.err || (answer.addr & ~7ull) != write.addr)) {
        answers.pop_front();
        continue;
      }
      writes.pop_front();
      answers.pop_front();
      if ((answer.addr & ~7ull) != write.addr || answer.err != write.err) {
        fail("TCM bank %u: write to %#llx (cycle %llu, err %d) answered by the store unit for %#llx (element %u, err %d)", bank,
             (unsigned long long)write.addr, (unsigned long long)write.cycle, write.err, (unsigned long long)answer.addr,
             answer.elem, answer.err);
        broken_ = true;
      }
      if (write.err) continue;
      performed_.push_back(write);
      performed_answers_.push_back(answer);
      writes_identified++;
    }
    if (!writes.empty() && cycle > writes.front().cycle + RESPONSE_LATENCY + SETTLE_CYCLES && !broken_) {
      fail("TCM bank %u: write to %#llx at cycle %llu has no answer from the store unit", bank, (unsigned long long)writes.front().addr,
           (unsigned long long)writes.front().cycle);
      broken_ = true;
    }
    while (!answers.empty() && answers.front().err && writes.empty()) answers.pop_front();
    if (!answers.empty() && cycle > answers.front().cycle + SETTLE_CYCLES && !broken_) {
      fail("TCM bank %u: store answer for %#llx (element %u) at cycle %llu without a TCM write", bank,
           (unsigned long long)answers.front().addr, answers.front().elem, (unsigned long long)answers.front().cycle);
      broken_ = true;
    }
  }
}

void StoreWatch::waiting(unsigned bank) { bank_waits[bank][cycle % 8]++; }

void StoreWatch::sample(Valy_vpu* top, bool in_reset) {
  if (in_reset) return;
  pair_answers();
  if (!enabled) return;
  const PortOrder::Entry* taken = order_.sample(top);
  if (taken) {
    if ((taken->insn & 0x7f) == 0x27 && is_vector_memory(taken->insn)) {
      Expected entry;
      entry.cycle = cycle;
      entry.insn = taken->insn;
      entry.rs1 = taken->rs1;
      uint32_t insn = entry.insn;
      bool whole = field(insn, 27, 26) == 0 && field(insn, 24, 20) == 8;
      entry.dump = whole && entry.rs1 >= DUMP_BASE && entry.rs1 < DUMP_BASE + DUMP_SIZE;
      // AXI elements keep their place in the numbering, so no merge can reach across one
      if (!entry.dump)
        for (size_t k = 0; k < ref_.mem_writes.size(); k++)
          if (in_tcm(ref_.mem_writes[k].addr)) {
            entry.writes.push_back(ref_.mem_writes[k]);
            entry.places.push_back(unsigned(k));
          }
      expected_.push_back(std::move(entry));
    }
  }
  while (!expected_.empty() && expected_.front().cycle + SETTLE_CYCLES <= cycle) {
    Expected entry = std::move(expected_.front());
    expected_.pop_front();
    if (!broken_) check(entry);
  }
}

void StoreWatch::mismatch(const Expected& expected, const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  fail("store %08x (rs1 %#llx, result at cycle %llu): %s", expected.insn, (unsigned long long)expected.rs1,
       (unsigned long long)expected.cycle, text);
  std::printf("store check stopped after its first mismatch\n");
  broken_ = true;
  performed_.clear();
  performed_answers_.clear();
}

bool StoreWatch::check_exact(const Expected& expected, const std::vector<size_t>& group,
                             std::map<uint64_t, std::pair<uint64_t, uint64_t>>& span, std::string& problem) {
  struct Byte {
    unsigned lane;
    uint8_t value;
    uint64_t key;   // element * 8 + field
  };
  std::map<uint64_t, std::vector<Byte>> words;
  for (const MemWrite& write : expected.writes)
    for (unsigned i = 0; i < write.size; i++) {
      uint64_t addr = write.addr + i;
      words[addr & ~7ull].push_back({unsigned(addr & 7), uint8_t(write.data >> (8 * i)), write.element * 8 + write.field});
    }
  std::vector<uint64_t> active;
  for (const MemWrite& write : expected.writes)
    if (active.empty() || active.back() != write.element) active.push_back(write.element);
  std::sort(active.begin(), active.end());
  active.erase(std::unique(active.begin(), active.end()), active.end());
  auto element_text = [](uint64_t key) { return printed("element %llu field %u", (unsigned long long)(key / 8), unsigned(key % 8)); };

  std::map<uint64_t, std::set<uint64_t>> done;   // per word, the elements written there
  std::map<uint64_t, uint64_t> last_key;          // per word, the last element written, for element order
  span.clear();
  for (size_t index : group) {
    const BankWrite& write = performed_[index];
    const StoreAnswer& answer = performed_answers_[index];
    std::string what = printed("write to %#llx (strobe %02x, bank %u, cycle %llu, element %u joined %u field %u-%u%s)",
                               (unsigned long long)write.addr, write.strb, write.bank, (unsigned long long)write.cycle, answer.elem,
                               answer.joined, answer.field, answer.field_last, answer.seg ? ", segment" : answer.word ? ", whole word" : "");
    auto found = words.find(write.addr);
    if (found == words.end()) {
      problem = what + " that the store does not write";
      return false;
    }
    const std::vector<Byte>& bytes = found->second;

    // the elements the write performs, as the store unit names them
    std::set<uint64_t> claimed;
    if (answer.seg) {
      // fields field to field_last of the first segment, and what the later segments merged into it hold in the word
      auto first = std::lower_bound(active.begin(), active.end(), uint64_t(answer.elem));
      if (first == active.end() || *first != answer.elem || size_t(active.end() - first) <= answer.joined) {
        problem = what + printed(" names segment %u and %u after it, which the store does not write", answer.elem, answer.joined);
        return false;
      }
      for (unsigned f = answer.field; f <= answer.field_last; f++) claimed.insert(uint64_t(answer.elem) * 8 + f);
      for (unsigned j = 1; j <= answer.joined; j++)
        for (const Byte& byte : bytes)
          if (byte.key / 8 == first[j]) claimed.insert(byte.key);
    } else if (answer.word) {
      uint64_t lowest = UINT64_MAX;
      for (const Byte& byte : bytes)
        if (write.strb >> byte.lane & 1) {
          claimed.insert(byte.key);
          lowest = std::min(lowest, byte.key / 8);
        }
      if (claimed.empty() || lowest != answer.elem) {
        problem = what + printed(" names element %u, the first element in its strobe is %lld", answer.elem,
                                 claimed.empty() ? -1ll : (long long)lowest);
        return false;
      }
    } else {
      // a merged write performs consecutive active elements, so masked-off elements are passed over
      auto first = std::lower_bound(active.begin(), active.end(), uint64_t(answer.elem));
      if (first == active.end() || *first != answer.elem || size_t(active.end() - first) <= answer.joined) {
        problem = what + printed(" names element %u and %u after it, which the store does not write", answer.elem, answer.joined);
        return false;
      }
      for (unsigned j = 0; j <= answer.joined; j++) claimed.insert(first[j] * 8 + answer.field);
    }

    // strobe and data from those elements, the later element's bytes winning
    uint8_t mask = 0;
    uint64_t data = 0;
    uint64_t winner[8] = {};
    std::set<uint64_t> present;
    for (const Byte& byte : bytes) {
      if (!claimed.count(byte.key)) continue;
      present.insert(byte.key);
      if ((mask >> byte.lane & 1) && winner[byte.lane] > byte.key) continue;
      mask |= uint8_t(1u << byte.lane);
      winner[byte.lane] = byte.key;
      data = (data & ~(0xffull << (8 * byte.lane))) | (uint64_t(byte.value) << (8 * byte.lane));
    }
    for (uint64_t key : claimed)
      if (!present.count(key)) {
        problem = what + " names " + element_text(key) + ", which the store does not write in that word";
        return false;
      }
    if (mask != write.strb) {
      problem = what + printed(": strobe %02x, its elements write %02x", write.strb, mask);
      return false;
    }
    for (unsigned lane = 0; lane < 8; lane++)
      if ((mask >> lane & 1) && uint8_t(data >> (8 * lane)) != uint8_t(write.data >> (8 * lane))) {
        problem = what + printed(": data %016llx, its elements give %016llx", (unsigned long long)write.data, (unsigned long long)data);
        return false;
      }

    // once each, and in element order within the word
    std::set<uint64_t>& written = done[write.addr];
    for (uint64_t key : claimed)
      if (!written.insert(key).second) {
        problem = what + " writes " + element_text(key) + " a second time";
        return false;
      }
    auto previous = last_key.find(write.addr);
    if (previous != last_key.end() && *claimed.begin() < previous->second) {
      problem = what + " comes after a write of " + element_text(previous->second) + " to that word";
      return false;
    }
    last_key[write.addr] = *claimed.rbegin();
    for (uint64_t key : claimed) {
      auto it = span.find(key / 8);
      if (it == span.end())
        span[key / 8] = {write.cycle, write.cycle};
      else
        it->second = {std::min(it->second.first, write.cycle), std::max(it->second.second, write.cycle)};
    }
  }
  for (auto& word : words)
    for (const Byte& byte : word.second)
      if (!done[word.first].count(byte.key)) {
        problem = printed("word %#llx: ", (unsigned long long)word.first) + element_text(byte.key) + " never written";
        return false;
      }
  return true;
}

void StoreWatch::check(const Expected& expected) {
  if (!expected.dump && store_answers_bound) {
    // the store's writes are granted by its result and carry one issue queue entry. Younger stores follow its
    // words in the bank queues and may write before that result, on other entries, or on the same entry once
    // the store has completed, so after all of its writes; every entry among the writes granted so far is
    // tried, oldest first, and for each the longest run of its writes from the oldest on
    size_t granted = 0;
    while (granted < performed_.size() && performed_[granted].cycle <= expected.cycle) granted++;
    std::vector<unsigned> entries;
    for (size_t i = 0; i < granted; i++)
      if (std::find(entries.begin(), entries.end(), performed_answers_[i].iq) == entries.end()) entries.push_back(performed_answers_[i].iq);
    std::map<uint64_t, std::pair<uint64_t, uint64_t>> span;
    std::string problem, first_problem;
    std::vector<size_t> group;
    bool solved = false;
    if (expected.writes.empty()) {
      solved = true;
    } else if (entries.empty()) {
      solved = check_exact(expected, group, span, first_problem);
    }
    for (unsigned entry : entries) {
      if (solved) break;
      std::vector<size_t> all;
      for (size_t i = 0; i < granted; i++)
        if (performed_answers_[i].iq == entry) all.push_back(i);
      std::string own;
      for (size_t n = all.size(); n > 0 && !solved; n--) {
        group.assign(all.begin(), all.begin() + n);
        solved = check_exact(expected, group, span, problem);
        if (n == all.size()) own = problem;
      }
      if (!solved) first_problem += (first_problem.empty() ? "" : "; ") + printed("issue queue entry %u: ", entry) + own;
    }
    if (!solved) {
      mismatch(expected, "%s", first_problem.c_str());
      return;
    }
    for (size_t k = group.size(); k-- > 0;) {
      performed_.erase(performed_.begin() + group[k]);
      performed_answers_.erase(performed_answers_.begin() + group[k]);
    }
    bool ordered = field(expected.insn, 27, 26) == 3;
    if (ordered) {
      uint64_t latest = 0, latest_element = 0;
      for (auto& entry : span) {
        if (entry.second.first < latest) {
          fail("store %08x (rs1 %#llx, result at cycle %llu): ordered scatter: element %llu taken at cycle %llu, before element %llu "
               "at cycle %llu",
               expected.insn, (unsigned long long)expected.rs1, (unsigned long long)expected.cycle, (unsigned long long)entry.first,
               (unsigned long long)entry.second.first, (unsigned long long)latest_element, (unsigned long long)latest);
          order_failures++;
          break;
        }
        if (entry.second.second >= latest) {
          latest = entry.second.second;
          latest_element = entry.first;
        }
      }
      ordered_checked++;
    }
    stores_checked++;
    for (auto& write : expected.writes) bytes_checked += write.size;
    return;
  }
  check_values(expected);
}

// register dumps of the harness: their bytes are not known to the model, so writes are matched by address
void StoreWatch::check_values(const Expected& expected) {
  struct Byte {
    uint8_t value;
    unsigned element;
  };
  uint32_t insn = expected.insn;
  unsigned fields = field(insn, 31, 29) + 1;
  bool ordered = field(insn, 27, 26) == 3;
  bool whole = field(insn, 27, 26) == 0 && field(insn, 24, 20) == 8;

  // model writes per byte in element order; a segment counts as one element
  std::map<uint64_t, std::deque<Byte>> bytes;
  size_t total = 0;
  if (expected.dump) {
    for (uint64_t addr = expected.rs1; addr < expected.rs1 + 64ull * fields; addr++) bytes[addr].push_back({0, 0});
    total = 64ull * fields;
  } else {
    unsigned group = whole ? 1 : fields;
    for (size_t k = 0; k < expected.writes.size(); k++) {
      const MemWrite& write = expected.writes[k];
      unsigned element = expected.places[k] / group;
      for (unsigned i = 0; i < write.size; i++) bytes[write.addr + i].push_back({uint8_t(write.data >> (8 * i)), element});
      total += write.size;
    }
  }

  // elements of each word in element order, with their bytes in that word
  struct Part {
    unsigned element;
    uint8_t mask;
    uint64_t data;
  };
  std::map<uint64_t, std::vector<Part>> parts;
  for (auto& entry : bytes)
    for (auto& byte : entry.second) {
      std::vector<Part>& list = parts[entry.first & ~7ull];
      unsigned lane = entry.first & 7;
      auto it = list.begin();
      while (it != list.end() && it->element < byte.element) ++it;
      if (it == list.end() || it->element != byte.element) it = list.insert(it, {byte.element, 0, 0});
      it->mask |= uint8_t(1u << lane);
      it->data = (it->data & ~(0xffull << (8 * lane))) | (uint64_t(byte.value) << (8 * lane));
    }

  // a write performs a run of consecutive elements of one word in element order, the later element's
  // bytes winning, so each word's writes must split its elements into such runs; equal values can hide
  // where a run ends, so every split is tried
  std::map<unsigned, std::pair<uint64_t, uint64_t>> span;
  std::string problem;
  auto solve = [&](const std::vector<size_t>& picked) {
    span.clear();
    problem.clear();
    std::map<uint64_t, std::vector<BankWrite>> writes;
    for (size_t i : picked) {
      const BankWrite& write = performed_[i];
      if (!parts.count(write.addr)) {
        problem = printed("write to %#llx (strobe %02x, bank %u, cycle %llu) that the store does not write",
                         (unsigned long long)write.addr, write.strb, write.bank, (unsigned long long)write.cycle);
        return false;
      }
      writes[write.addr].push_back(write);
    }
    for (auto& word : parts) {
      const std::vector<Part>& list = word.second;
      const std::vector<BankWrite>& taken = writes[word.first];
      size_t n = list.size(), m = taken.size();
      if (m == 0) {
        problem = printed("word %#llx never written (%zu of %zu bytes, element %u first)", (unsigned long long)word.first, n,
                         total, list.front().element);
        return false;
      }
      std::vector<std::vector<int>> from(m + 1, std::vector<int>(n + 1, -1));
      from[0][0] = 0;
      for (size_t i = 0; i < m; i++) {
        const BankWrite& write = taken[i];
        for (size_t j = 0; j < n; j++) {
          if (from[i][j] < 0) continue;
          uint8_t mask = 0;
          uint64_t data = 0;
          for (size_t k = j; k < n; k++) {
            if (k > j && list[k].element != list[k - 1].element + 1) break;
            mask |= list[k].mask;
            for (unsigned lane = 0; lane < 8; lane++)
              if (list[k].mask >> lane & 1)
                data = (data & ~(0xffull << (8 * lane))) | (list[k].data & (0xffull << (8 * lane)));
            if (mask & ~write.strb) break;
            bool same = true;
            for (unsigned lane = 0; lane < 8; lane++)
              if ((mask >> lane & 1) && uint8_t(data >> (8 * lane)) != uint8_t(write.data >> (8 * lane))) same = false;
            if (mask == write.strb && (same || expected.dump)) from[i + 1][k + 1] = int(j);
          }
        }
      }
      if (from[m][n] < 0) {
        problem = printed("the %zu writes to %#llx (first at cycle %llu, bank %u) are no split of its %zu elements (element %u "
                         "first) into runs of consecutive elements in element order (order, value, merge or count wrong)",
                         m, (unsigned long long)word.first, (unsigned long long)taken.front().cycle, taken.front().bank, n,
                       list.front().element);
        return false;
      }
      for (size_t i = m, j = n; i > 0; i--) {
        size_t start = size_t(from[i][j]);
        for (size_t k = start; k < j; k++) {
          auto found = span.find(list[k].element);
          if (found == span.end()) {
            span[list[k].element] = {taken[i - 1].cycle, taken[i - 1].cycle};
          } else {
            found->second.first = std::min(found->second.first, taken[i - 1].cycle);
            found->second.second = std::max(found->second.second, taken[i - 1].cycle);
          }
        }
        j = start;
      }
    }
    return true;
  };

  // the store's writes are granted by its result, but later stores follow its words in the bank queues and
  // can write before that result: the writes to the store's own words are taken first, and failing that the
  // longest run of writes from the oldest on that the store accounts for
  size_t granted = 0;
  while (granted < performed_.size() && performed_[granted].cycle <= expected.cycle) granted++;
  auto prefix = [](size_t count) {
    std::vector<size_t> picked;
    for (size_t i = 0; i < count; i++) picked.push_back(i);
    return picked;
  };
  std::vector<size_t> picked;
  for (size_t i = 0; i < granted; i++)
    if (parts.count(performed_[i].addr)) picked.push_back(i);
  bool solved = solve(picked);
  size_t count = granted;
  if (!solved) {
    picked = prefix(count);
    solved = solve(picked);
  }
  while (!solved && count) {
    picked = prefix(--count);
    solved = solve(picked);
  }
  if (!solved) {
    solve(prefix(granted));
    mismatch(expected, "%s", problem.c_str());
    return;
  }
  for (size_t k = picked.size(); k-- > 0;) {
    performed_.erase(performed_.begin() + picked[k]);
    performed_answers_.erase(performed_answers_.begin() + picked[k]);
  }

  // ordered scatter: no byte of an element is taken before every earlier element is taken
  if (ordered && !expected.dump) {
    uint64_t latest = 0;
    unsigned latest_element = 0;
    for (auto& entry : span) {
      if (entry.second.first < latest) {
        // the writes themselves matched, so the check goes on with the next store
        fail("store %08x (rs1 %#llx, result at cycle %llu): ordered scatter: element %u taken at cycle %llu, before element %u at "
             "cycle %llu",
             insn, (unsigned long long)expected.rs1, (unsigned long long)expected.cycle, entry.first,
             (unsigned long long)entry.second.first, latest_element, (unsigned long long)latest);
        order_failures++;
        break;
      }
      if (entry.second.second >= latest) {
        latest = entry.second.second;
        latest_element = entry.first;
      }
    }
    ordered_checked++;
  }
  stores_checked++;
  bytes_checked += total;
}

void StoreWatch::finish(bool bank_report) {
  pair_answers();
  for (unsigned bank = 0; bank < 8; bank++)
    if (!broken_ && (!responded_[bank].empty() || !answers_[bank].empty()))
      fail("TCM bank %u: %zu writes and %zu store answers left unpaired", bank, responded_[bank].size(), answers_[bank].size());
  while (!expected_.empty()) {
    Expected entry = std::move(expected_.front());
    expected_.pop_front();
    if (!broken_) check(entry);
  }
  if (!broken_ && !performed_.empty())
    fail("%zu vector TCM writes that no store accounts for, first %#llx at cycle %llu", performed_.size(),
         (unsigned long long)performed_.front().addr, (unsigned long long)performed_.front().cycle);
  for (unsigned bank = 0; bank < 8; bank++)
    if (!pending_[bank].empty()) fail("TCM bank %u: %zu writes granted without a response", bank, pending_[bank].size());
  if (bank_report) {
    // a bank's waits gather on the phase of the subordinate slot when the port holds it
    for (unsigned bank = 0; bank < 8; bank++) {
      std::printf("bank %u vector waits by cycle mod 8:", bank);
      for (unsigned phase = 0; phase < 8; phase++) std::printf(" %llu", (unsigned long long)bank_waits[bank][phase]);
      std::printf("\n");
    }
  }
  std::printf("store check: %llu stores, %llu bytes, %llu ordered scatters (%llu out of order), %llu TCM writes (%llu named by element), "
              "%llu not performed\n",
              (unsigned long long)stores_checked, (unsigned long long)bytes_checked, (unsigned long long)ordered_checked,
              (unsigned long long)order_failures, (unsigned long long)writes_seen, (unsigned long long)writes_identified,
              (unsigned long long)writes_failed);
}

BoundLog::BoundLog(Reference& reference, const std::string& path) : ref_(reference) {
  if (path.empty()) return;
  file_ = std::fopen(path.c_str(), "w");
  if (!file_) fail("cannot write %s", path.c_str());
}

BoundLog::~BoundLog() {
  if (file_) std::fclose(file_);
}

void BoundLog::sample(Valy_vpu* top, bool in_reset) {
  if (in_reset || !file_) return;
  const PortOrder::Entry* taken = order_.sample(top);
  if (!taken || !is_indexed(taken->insn) || top->o_cp_result_exc) return;
  uint32_t insn = taken->insn;
  uint64_t retired = taken->presented;

  // active elements moved: every field of an active segment is an element of its own register group
  uint64_t vl = ref_.vl();
  uint64_t vtype = ref_.vtype();
  bool masked = !field(insn, 25, 25);
  uint64_t active = 0;
  const uint8_t* mask = ref_.vreg(0);
  for (uint64_t e = 0; e < vl; e++)
    if (!masked || (mask[e / 8] >> (e % 8) & 1)) active++;
  static const unsigned INDEX_EEW[8] = {8, 0, 0, 0, 0, 16, 32, 64};
  unsigned fields = field(insn, 31, 29) + 1;
  std::fprintf(file_,
               "insn %08x store %u ordered %u sew %u lmul %llu eew %u nf %u vl %llu segments %llu n %llu issue %llu retire %llu "
               "latency %llu\n",
               insn, (insn & 0x7f) == 0x27, field(insn, 27, 26) == 3, 8u << ((vtype >> 3) & 7), (unsigned long long)(vtype & 7),
               INDEX_EEW[field(insn, 14, 12)], fields, (unsigned long long)vl, (unsigned long long)active,
               (unsigned long long)(active * fields),
               (unsigned long long)taken->issued, (unsigned long long)retired, (unsigned long long)(retired - taken->issued));
  measured++;
}

}  // namespace tb

void aly_tcm_watch_grant(int bank, int write, int word, long long data, int strb) {
  if (tb::watch) tb::watch->grant(unsigned(bank), write != 0, unsigned(word), uint64_t(data), uint8_t(strb));
}

void aly_tcm_watch_response(int bank, int write, int err) {
  if (tb::watch) tb::watch->response(unsigned(bank), write != 0, err != 0);
}

void aly_tcm_watch_wait(int bank) {
  if (tb::watch) tb::watch->waiting(unsigned(bank));
}

void aly_store_watch_grant(int, int, int) {}

// a netlist build has no store unit to bind to, and its stores are then matched by address and value
void aly_store_watch_register() { tb::store_answers_bound = true; }

void aly_store_watch_answer(int bank, int err, int dropped, int iq, int elem, int joined, int field, int field_last, int flags,
                            int size, long long addr) {
  tb::StoreAnswer answer{};
  answer.err = err != 0;
  answer.dropped = dropped != 0;
  answer.iq = unsigned(iq);
  answer.elem = unsigned(elem);
  answer.joined = unsigned(joined);
  answer.field = unsigned(field);
  answer.field_last = unsigned(field_last);
  answer.word = flags & 1;
  answer.seg = flags >> 1 & 1;
  answer.size = unsigned(size);
  answer.addr = uint64_t(addr);
  if (tb::watch) tb::watch->answer(unsigned(bank), answer);
}
