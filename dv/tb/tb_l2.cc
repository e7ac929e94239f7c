#include "tb_l2.h"

#include <algorithm>

#include "Valy_vpu__Dpi.h"

namespace tb {

namespace {

constexpr int RESP_OKAY = 0;
constexpr int RESP_SLVERR = 2;
constexpr int RESP_DECERR = 3;

void set_wide(VlWide<4>& wide, const uint8_t* bytes) {
  for (int word = 0; word < 4; word++) {
    uint32_t value = 0;
    for (int i = 0; i < 4; i++) value |= uint32_t(bytes[word * 4 + i]) << (8 * i);
    wide[word] = value;
  }
}

uint8_t wide_byte(const VlWide<4>& wide, int index) { return uint8_t(wide[index / 4] >> (8 * (index % 4))); }

}  // namespace

L2Kind L2Model::kind_at(uint64_t addr) const {
  for (auto& region : regions_)
    if (addr >= region.base && addr < region.base + region.size) return region.kind;
  return L2Kind::kOkay;
}

// a hung target never performs a write, and answers with SLVERR once released
int L2Model::resp_of(uint64_t addr) const {
  switch (kind_at(addr)) {
    case L2Kind::kSlverr:
    case L2Kind::kHang:
    case L2Kind::kHangData: return RESP_SLVERR;
    case L2Kind::kDecerr: return RESP_DECERR;
    default: return RESP_OKAY;
  }
}

uint64_t L2Model::beat_addr(const Burst& burst, unsigned beat) {
  uint64_t bytes = 1ull << burst.size;
  if (burst.burst == 0) return burst.addr;
  uint64_t aligned = burst.addr & ~(bytes - 1);
  return beat == 0 ? burst.addr : aligned + beat * bytes;
}

void L2Model::release_hang(uint64_t addr) {
  for (auto& region : regions_)
    if (addr >= region.base && addr < region.base + region.size &&
        (region.kind == L2Kind::kHang || region.kind == L2Kind::kHangData)) {
      region.kind = L2Kind::kSlverr;
      note("hung AXI target at %#llx released", (unsigned long long)region.base);
      for (auto& burst : writes_)
        if (!burst.data_done && !burst.keeps_data && burst.addr >= region.base && burst.addr < region.base + region.size) {
          burst.released = true;
          burst.held_beat = true;
        }
      return;
    }
  fail("no hung AXI target at %#llx to release", (unsigned long long)addr);
}

L2Model* L2Model::current = nullptr;

void L2Model::refused(bool write) {
  note("axi %s refused in quarantine", write ? "write" : "read");
  if (!first_refusal_at) first_refusal_at = cycle;
  refusals.push_back(cycle);
}

void L2Model::clear_detections() {
  error_responses.clear();
  refusals.clear();
  silent_reads.clear();
  waiting_writes.clear();
}

L2Model::WaitingWrite* L2Model::waiting_write(uint64_t serial) {
  for (auto& write : waiting_writes)
    if (write.serial == serial) return &write;
  return nullptr;
}

unsigned L2Model::latency_at(uint64_t addr) {
  for (auto& range : latency_ranges)
    if (addr >= range.base && addr - range.base < range.size) return unsigned(rng_.range(range.min, range.max));
  return unsigned(rng_.range(settings.latency_min, settings.latency_max));
}

void L2Model::abandon_open() {
  // the manager pads the owed beats with zero strobes only after a timeout or a watchdog abort
  bool error = first_error_at || first_refusal_at;
  for (auto& burst : writes_)
    if (!burst.abandoned) burst.keeps_data = error;
  for (auto* queue : {&reads_, &writes_})
    for (auto& burst : *queue) burst.abandoned = true;
  abandoning_ = true;
  abandon_keeps_data_ = error;
}

// the trap is taken before this cycle's address handshakes are sampled, so an address taken in its cycle, or
// held across it and taken later, is the trapped instruction's and abandoned with the rest
void L2Model::close_error() {
  if (abandoning_) {
    for (auto& burst : writes_)
      if (!burst.abandoned) burst.keeps_data = abandon_keeps_data_;
    for (auto* queue : {&reads_, &writes_})
      for (auto& burst : *queue) burst.abandoned = true;
    abandon_ar_ = ar_pending_;
    abandon_aw_ = aw_pending_;
    abandoning_ = false;
  }
  if (aw_pending_)
    close_pending_ = true;
  else
    error_open_ = false;
}

bool L2Model::quarantine() const {
  if (abandon_ar_ || abandon_aw_) return true;
  for (auto* queue : {&reads_, &writes_})
    for (auto& burst : *queue)
      if (burst.abandoned) return true;
  return false;
}

void L2Model::require_whole() {
  if (!check_whole) return;
  for (auto& handshake : since_result) {
    if (handshake.channel != 'W') continue;
    whole_serials_.insert(handshake.serial);
    if (zero_beat_serials_.count(handshake.serial))
      fail("axi write burst at %#llx sent a beat without strobes, though its store ended without a timeout or an abort",
           (unsigned long long)handshake.addr);
  }
}

void L2Model::reset() {
  since_result.clear();
  posted_open_ = true;
  aw_offered_ = false;
  hung_issued.clear();
  failed_bursts.clear();
  read_counts_.clear();
  reads_.clear();
  writes_.clear();
  error_open_ = close_pending_ = false;
  abandoning_ = abandon_ar_ = abandon_aw_ = abandon_keeps_data_ = false;
  first_error_at = 0;
  first_refusal_at = 0;
  clear_detections();
  zero_strobes_from = 0;
  w_offered_at_ = last_b_at_ = 0;
  ar_pending_ = aw_pending_ = w_pending_ = false;
  r_valid_ = b_valid_ = false;
}

void L2Model::check_expected(const char* channel, uint64_t addr, unsigned len, unsigned size) {
  Window* window = nullptr;
  for (auto& candidate : expect_windows)
    if (addr >= candidate.base && addr < candidate.base + candidate.size) window = &candidate;
  if (!window || (channel[1] == 'R' && !window->reads)) return;
  auto& expected = channel[1] == 'R' ? window->ar : window->aw;
  if (expected.empty()) {
    fail("axi %s %#llx len %u size %u: no further request expected in the window", channel, (unsigned long long)addr, len, size);
    return;
  }
  Request next = expected.front();
  expected.pop_front();
  if (next.addr != addr || next.len != len || next.size != size)
    fail("axi %s %#llx len %u size %u, expected %#llx len %u size %u", channel, (unsigned long long)addr, len, size,
         (unsigned long long)next.addr, next.len, next.size);
}

void L2Model::check_expected_left() {
  for (auto& window : expect_windows) {
    if (window.prefix) continue;
    for (auto* left : {&window.ar, &window.aw})
      if (!left->empty())
        fail("axi %s %#llx len %u size %u expected but never sent (%zu left)", left == &window.ar ? "AR" : "AW",
             (unsigned long long)left->front().addr, left->front().len, left->front().size, left->size());
  }
}

void L2Model::check_request(const char* channel, uint64_t addr, unsigned len, unsigned size, unsigned burst) {
  if (size > 4) fail("axi %s: size %u wider than the 128-bit bus", channel, size);

  // unit-stride runs move in bursts of at most 8 beats of 16 bytes, the other forms in single transfers
  if (size == 4 ? len > 7 : len != 0) fail("axi %s at %#llx: len %u with size %u", channel, (unsigned long long)addr, len, size);
  if (burst != 1 && !(burst == 0 && len == 0)) fail("axi %s: burst type %u with len %u", channel, burst, len);
  uint64_t bytes = 1ull << size;
  uint64_t last = (addr & ~(bytes - 1)) + uint64_t(len) * bytes + bytes - 1;
  if ((addr >> 12) != (last >> 12)) fail("axi %s: burst at %#llx len %u crosses 4 KiB", channel, (unsigned long long)addr, len);
  if (addr >> 40) fail("axi %s: address %#llx above PA_WIDTH", channel, (unsigned long long)addr);
  if (in_tcm(addr)) fail("axi %s: address %#llx is inside the TCM", channel, (unsigned long long)addr);
}

void L2Model::drive(Valy_vpu* top, bool in_reset) {
  if (in_reset) {
    top->i_maxi_arready = 0;
    top->i_maxi_awready = 0;
    top->i_maxi_wready = 0;
    top->i_maxi_rvalid = 0;
    top->i_maxi_bvalid = 0;
    return;
  }

  ar_ready_ = rng_.chance(settings.ready_probability);
  aw_ready_ = rng_.chance(settings.ready_probability);
  if (top->o_maxi_awvalid && !writes_.empty())
    for (auto& [base, size] : awready_holds)
      if (top->o_maxi_awaddr >= base && top->o_maxi_awaddr - base < size) aw_ready_ = false;

  // data only for an accepted address
  w_ready_ = false;
  for (auto& burst : writes_) {
    if (burst.data_done) continue;
    bool stuck = kind_at(burst.addr) == L2Kind::kHangData && burst.beat >= 2;
    w_ready_ = !stuck && rng_.chance(settings.ready_probability);
    break;
  }
  for (auto& duty : wready_duties)
    if (duty.from && !duty.done && (cycle - duty.from) % duty.period) w_ready_ = false;
  top->i_maxi_arready = ar_ready_;
  top->i_maxi_awready = aw_ready_;
  top->i_maxi_wready = w_ready_;

  // read data, held until taken
  if (!r_valid_ && !reads_.empty()) {
    Burst& burst = reads_.front();
    L2Kind kind = kind_at(burst.addr);
    bool hung = kind == L2Kind::kHang || kind == L2Kind::kHangData;
    r_valid_ = !hung && burst.due <= cycle && rng_.chance(settings.valid_probability);
  }
  top->i_maxi_rvalid = r_valid_;
  if (r_valid_) {
    Burst& burst = reads_.front();
    uint64_t addr = beat_addr(burst, burst.beat);
    uint8_t bytes[16];
    for (int i = 0; i < 16; i++) bytes[i] = memory_.read8((addr & ~15ull) + i);
    set_wide(top->i_maxi_rdata, bytes);
    top->i_maxi_rid = burst.id;
    top->i_maxi_rresp = resp_of(addr);
    top->i_maxi_rlast = burst.beat == burst.len;
  } else {
    top->i_maxi_rid = rng_.next() & 15;
    top->i_maxi_rresp = rng_.next() & 3;
    top->i_maxi_rlast = rng_.next() & 1;
  }

  // write response, held until taken
  if (!b_valid_ && !writes_.empty()) {
    Burst& burst = writes_.front();
    L2Kind kind = kind_at(burst.addr);
    bool hung = kind == L2Kind::kHang || kind == L2Kind::kHangData;
    b_valid_ = !hung && burst.data_done && burst.due <= cycle && rng_.chance(settings.valid_probability);
  }
  top->i_maxi_bvalid = b_valid_;
  top->i_maxi_bid = b_valid_ ? writes_.front().id : rng_.next() & 15;
  top->i_maxi_bresp = b_valid_ ? writes_.front().resp : rng_.next() & 3;
}

void L2Model::sample(Valy_vpu* top, bool in_reset) {
  if (in_reset) {
    if (!reset_settled) return;
    if (top->o_maxi_arvalid || top->o_maxi_awvalid || top->o_maxi_wvalid) fail("axi manager valid asserted during reset");
    if (top->o_maxi_rready || top->o_maxi_bready) fail("axi manager ready asserted during reset");
    return;
  }

  // payload held while valid waits
  uint64_t ar_now[4] = {top->o_maxi_araddr, top->o_maxi_arlen, top->o_maxi_arsize,
                        uint64_t(top->o_maxi_arburst) | uint64_t(top->o_maxi_arid) << 8};
  uint64_t aw_now[4] = {top->o_maxi_awaddr, top->o_maxi_awlen, top->o_maxi_awsize,
                        uint64_t(top->o_maxi_awburst) | uint64_t(top->o_maxi_awid) << 8};
  uint32_t w_now[9];
  for (int i = 0; i < 4; i++) w_now[i] = top->o_maxi_wdata[i];
  w_now[4] = top->o_maxi_wstrb;
  w_now[5] = top->o_maxi_wlast;
  for (int i = 6; i < 9; i++) w_now[i] = 0;
  if (ar_pending_ && (!top->o_maxi_arvalid || std::memcmp(ar_now, ar_seen_, sizeof ar_now)))
    fail("axi AR dropped or changed before ARREADY");
  if (aw_pending_ && (!top->o_maxi_awvalid || std::memcmp(aw_now, aw_seen_, sizeof aw_now)))
    fail("axi AW dropped or changed before AWREADY");
  if (w_pending_ && (!top->o_maxi_wvalid || std::memcmp(w_now, w_seen_, sizeof w_now)))
    fail("axi W dropped or changed before WREADY");
  if (top->o_maxi_awvalid && !aw_offered_ && writes_.empty() && posted_open_) {
    if (posted != posted_setting) note("axi writes %s from %#llx on", posted_setting ? "posted" : "precise", (unsigned long long)top->o_maxi_awaddr);
    posted = posted_setting;
    posted_open_ = false;
  }
  aw_offered_ = top->o_maxi_awvalid && !aw_ready_;

  // a new write address or beat on offer
  if (top->o_maxi_awvalid && !aw_pending_) {
    uint64_t bytes = 1ull << top->o_maxi_awsize;
    uint64_t last = (top->o_maxi_awaddr & ~(bytes - 1)) + uint64_t(top->o_maxi_awlen) * bytes + bytes - 1;
    waiting_writes.push_back({top->o_maxi_awaddr, last, cycle, 0, std::max(cycle, last_b_at_)});
  }
  if (top->o_maxi_wvalid && !w_pending_) w_offered_at_ = cycle;
  ar_pending_ = top->o_maxi_arvalid && !ar_ready_;
  aw_pending_ = top->o_maxi_awvalid && !aw_ready_;
  w_pending_ = top->o_maxi_wvalid && !w_ready_;
  std::memcpy(ar_seen_, ar_now, sizeof ar_now);
  std::memcpy(aw_seen_, aw_now, sizeof aw_now);
  std::memcpy(w_seen_, w_now, sizeof w_now);

  // read address
  if (top->o_maxi_arvalid && ar_ready_) {
    Burst burst;
    burst.addr = top->o_maxi_araddr;
    burst.len = top->o_maxi_arlen;
    burst.size = top->o_maxi_arsize;
    burst.burst = top->o_maxi_arburst;
    burst.id = top->o_maxi_arid;
    burst.due = cycle + latency_at(burst.addr);
    burst.abandoned = abandon_ar_;
    abandon_ar_ = false;
    check_request("AR", burst.addr, burst.len, burst.size, burst.burst);
    check_expected("AR", burst.addr, burst.len, burst.size);
    note("axi AR %#llx len %u size %u", (unsigned long long)burst.addr, burst.len, burst.size);
    if (kind_at(burst.addr) == L2Kind::kHang || kind_at(burst.addr) == L2Kind::kHangData) {
      hung_issued.push_back(burst.addr);
      burst.hung = true;
      uint64_t bytes = 1ull << burst.size;
      uint64_t last = (burst.addr & ~(bytes - 1)) + uint64_t(burst.len) * bytes + bytes - 1;
      silent_reads.push_back({burst.addr, last, cycle, cycle});
    }
    reads_.push_back(burst);
    since_result.push_back({'R', burst.addr, 0});
    counts[burst.addr].reads++;
    if (on_address) on_address('R', burst.addr);
    for (unsigned beat = 0; beat <= burst.len && !read_once.empty(); beat++) {
      uint64_t addr = beat_addr(burst, beat) & ~((1ull << burst.size) - 1);
      for (auto& [base, size] : read_once)
        if (addr >= base && addr < base + size && ++read_counts_[addr] > 1)
          fail("axi read of %#llx issued a second time in a range the program reads once", (unsigned long long)addr);
    }
    if (reads_.size() > max_reads) max_reads = reads_.size();
    if (reads_.size() > MAXI_OUTSTANDING) fail("axi: %zu reads in flight", reads_.size());
  }

  // write address
  if (top->o_maxi_awvalid && aw_ready_) {
    Burst burst;
    burst.addr = top->o_maxi_awaddr;
    burst.len = top->o_maxi_awlen;
    burst.size = top->o_maxi_awsize;
    burst.burst = top->o_maxi_awburst;
    burst.id = top->o_maxi_awid;
    burst.serial = ++serial_;
    burst.address_at = cycle;
    burst.after_error = error_open_;
    if (burst.after_error) posted_bursts++;
    if (close_pending_) error_open_ = close_pending_ = false;
    burst.abandoned = abandon_aw_;
    burst.keeps_data = abandon_aw_ && abandon_keeps_data_;
    abandon_aw_ = false;
    check_request("AW", burst.addr, burst.len, burst.size, burst.burst);
    check_expected("AW", burst.addr, burst.len, burst.size);
    note("axi AW %#llx len %u size %u", (unsigned long long)burst.addr, burst.len, burst.size);
    if (kind_at(burst.addr) == L2Kind::kHang || kind_at(burst.addr) == L2Kind::kHangData) {
      hung_issued.push_back(burst.addr);
      burst.hung = true;
    }
    for (auto it = waiting_writes.rbegin(); it != waiting_writes.rend(); ++it)
      if (!it->serial) {
        it->serial = burst.serial;
        it->waiting_since = std::max(it->waiting_since, cycle);
        break;
      }
    for (auto& duty : wready_duties)
      if (duty.event == 'A' && duty.addr == burst.addr && !duty.from) duty.from = cycle;
    writes_.push_back(burst);
    since_result.push_back({'W', burst.addr, burst.serial});
    counts[burst.addr].writes++;
    if (on_address) on_address('W', burst.addr);
    if (writes_.size() > max_writes) max_writes = writes_.size();
    if (writes_.size() > MAXI_OUTSTANDING) fail("axi: %zu writes in flight", writes_.size());
  }

  // write data
  if (top->o_maxi_wvalid && w_ready_) {
    Burst* target = nullptr;
    for (auto& burst : writes_)
      if (!burst.data_done) {
        target = &burst;
        break;
      }
    if (!target) {
      fail("axi W beat without a write address");
    } else {
      uint64_t addr = beat_addr(*target, target->beat);
      unsigned bytes = 1u << target->size;
      unsigned low = addr & 15 & ~(bytes - 1);
      unsigned first = addr & 15;
      uint32_t strb = top->o_maxi_wstrb;
      for (unsigned lane = 0; lane < 16; lane++)
        if ((strb >> lane & 1) && (lane < first || lane >= low + bytes))
          fail("axi W strobe lane %u outside the beat at %#llx size %u", lane, (unsigned long long)addr, target->size);
      // an abandoned burst is finished with its held beat and then beats without strobes
      if (target->released) {
        if (target->held_beat)
          target->held_beat = false;
        else if (strb)
          fail("axi W beat %u of an abandoned burst at %#llx has strobes %04x", target->beat, (unsigned long long)target->addr, strb);
      }
      if (zero_strobes_from && strb && target->abandoned && !target->keeps_data && w_offered_at_ >= zero_strobes_from)
        fail("axi W beat %u of the burst at %#llx offered at cycle %llu has strobes %04x after its store timed out",
             target->beat, (unsigned long long)target->addr, (unsigned long long)w_offered_at_, strb);
      if (auto* waiting = waiting_write(target->serial)) waiting->waiting_since = std::max(waiting->waiting_since, cycle);
      if (check_whole && !strb && !target->released) {
        if (whole_serials_.count(target->serial))
          fail("axi W beat %u of the burst at %#llx has no strobes, though its store ended without a timeout or an abort",
               target->beat, (unsigned long long)target->addr);
        zero_beat_serials_.insert(target->serial);
      }
      bool last = target->beat == target->len;
      if (bool(top->o_maxi_wlast) != last) fail("axi WLAST %d on beat %u of len %u", top->o_maxi_wlast, target->beat, target->len);
      int resp = resp_of(addr);
      if (resp > target->resp) target->resp = resp;
      if (resp == RESP_OKAY) {
        for (unsigned lane = 0; lane < 16; lane++)
          if (strb >> lane & 1) {
            uint64_t byte_addr = (addr & ~15ull) + lane;
            uint8_t value = wide_byte(top->o_maxi_wdata, lane);
            memory_.write8(byte_addr, value);
            // a beat of an abandoned burst belongs to an instruction that has trapped already
            (target->after_error || target->abandoned ? posted_bytes : written)
                .push_back({byte_addr, value, target->serial, w_offered_at_, target->address_at});
          }
      }
      beats_written++;
      counts[target->addr].beats++;
      if (strb) counts[target->addr].strobed_beats++;
      target->beat++;
      if (last) {
        target->data_done = true;
        target->due = cycle + latency_at(target->addr);
        for (auto& duty : wready_duties)
          if (duty.event == 'L' && duty.addr == target->addr && !duty.from) duty.from = cycle;
      }
    }
  }

  // read data taken
  if (r_valid_ && top->o_maxi_rready) {
    Burst& burst = reads_.front();
    beats_read++;
    if (resp_of(beat_addr(burst, burst.beat)) != RESP_OKAY && !burst.hung && !burst.abandoned && !first_error_at)
      first_error_at = cycle;
    if (resp_of(beat_addr(burst, burst.beat)) != RESP_OKAY && !burst.hung && !burst.abandoned) {
      uint64_t bytes = 1ull << burst.size;
      uint64_t first = beat_addr(burst, burst.beat) & ~(bytes - 1);
      error_responses.push_back({cycle, first, first + bytes - 1});
    }

    // reads ahead of a silent one answer first, so its silence starts at the last of their beats
    if (!burst.hung)
      for (auto& silent : silent_reads) silent.silent_since = std::max(silent.silent_since, cycle);
    if (burst.beat == burst.len) {
      bool abandoned = burst.abandoned;
      reads_.pop_front();
      if (abandoned && !quarantine()) {
        quarantine_ended_at = cycle;
        zero_strobes_from = 0;
      }
    }
    else
      burst.beat++;
    r_valid_ = false;
  }

  // write response taken
  if (b_valid_ && top->o_maxi_bready) {
    Burst failed = writes_.front();
    writes_.pop_front();
    b_valid_ = false;
    if (failed.abandoned && !quarantine()) {
      quarantine_ended_at = cycle;
      zero_strobes_from = 0;
    }

    // the next write in order waits from this response on
    last_b_at_ = cycle;
    waiting_writes.erase(std::remove_if(waiting_writes.begin(), waiting_writes.end(),
                                        [&](const WaitingWrite& write) { return write.serial == failed.serial; }),
                         waiting_writes.end());
    WaitingWrite* next = writes_.empty() ? nullptr : waiting_write(writes_.front().serial);
    if (writes_.empty())
      for (auto it = waiting_writes.rbegin(); it != waiting_writes.rend() && !next; ++it)
        if (!it->serial) next = &*it;
    if (next) next->waiting_since = std::max(next->waiting_since, cycle);
    if (writes_.empty())
      for (auto& duty : wready_duties)
        if (duty.from) duty.done = true;
    if (failed.resp != RESP_OKAY) failed_bursts.push_back(failed.serial);
    // the late response of an abandoned write belongs to an instruction that has trapped already
    if (failed.resp != RESP_OKAY && !failed.hung && !failed.abandoned && !first_error_at) first_error_at = cycle;
    if (failed.resp != RESP_OKAY && !failed.hung && !failed.abandoned) {
      uint64_t bytes = 1ull << failed.size;
      uint64_t first = failed.addr & ~(bytes - 1);
      error_responses.push_back({cycle, first, first + uint64_t(failed.len + 1) * bytes - 1});
    }
    if (failed.resp != RESP_OKAY && posted && !failed.abandoned) {
      error_open_ = true;
      for (auto& burst : writes_)
        if (!burst.after_error) {
          burst.after_error = true;
          posted_bursts++;
        }
      for (size_t i = 0; i < written.size();)
        if (written[i].burst > failed.serial) {
          posted_bytes.push_back(written[i]);
          written.erase(written.begin() + i);
        } else {
          i++;
        }
    }
  }
}

}  // namespace tb

// a netlist build has no manager or store unit to bind to, and refusals are then not timed
void aly_axi_watch_refused(int write) {
  if (tb::L2Model::current) tb::L2Model::current->refused(write != 0);
}
