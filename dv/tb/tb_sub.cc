#include "tb_sub.h"

#include "tb_tcm.h"

namespace tb {

uint64_t sub_beat_addr(const SubTransfer& transfer, unsigned beat) {
  uint64_t bytes = 1ull << transfer.size;
  uint64_t aligned = transfer.addr & ~(bytes - 1);
  if (transfer.burst == 0 || beat == 0) return transfer.addr;
  if (transfer.burst == 2) {
    uint64_t span = bytes * transfer.beats;
    uint64_t low = transfer.addr & ~(span - 1);
    return low + ((transfer.addr - low + beat * bytes) & (span - 1));
  }
  return aligned + beat * bytes;
}

uint8_t sub_beat_lanes(const SubTransfer& transfer, unsigned beat) {
  uint64_t bytes = 1ull << transfer.size;
  uint64_t addr = sub_beat_addr(transfer, beat);
  unsigned first = addr & 7, end = unsigned((addr & 7 & ~(bytes - 1)) + bytes);
  uint8_t lanes = 0;
  for (unsigned lane = first; lane < end; lane++) lanes |= uint8_t(1u << lane);
  return lanes;
}

void SubDriver::compare_scratch() {
  unsigned shown = 0;
  for (uint64_t addr = scratch_base; addr < scratch_base + scratch_size; addr += 8) {
    uint64_t word = 0;
    bool known = false;
    for (unsigned i = 0; i < 8; i++) known |= known_.read8(addr + i) != 0;
    if (!known) continue;
    if (!tcm_backdoor().read(addr - TCM_BASE, word)) {
      fail("subordinate scratch word %#llx does not hold a valid code word", (unsigned long long)addr);
      return;
    }
    for (unsigned i = 0; i < 8; i++) {
      if (!known_.read8(addr + i)) continue;
      uint8_t got = uint8_t(word >> (8 * i)), expected = scratch_.read8(addr + i);
      if (got != expected && shown++ < 4)
        fail("subordinate scratch byte %#llx: %02x in the TCM, %02x written", (unsigned long long)(addr + i), got, expected);
    }
  }
}

void SubDriver::reset() {
  if (active_ && current_.write) {
    // a write cut by reset leaves its bytes unknown
    for (unsigned beat = 0; beat < current_.beats; beat++)
      for (unsigned i = 0; i < 8; i++) known_.write8((sub_beat_addr(current_, beat) & ~7ull) + i, 0);
  }
  active_ = false;
  queue_.clear();
  armed_.clear();
  slverr_responses = 0;
}

void SubDriver::arm(SubTransfer transfer, unsigned delay) { armed_.push_back({std::move(transfer), delay}); }

void SubDriver::vector_grant(uint64_t word_addr) {
  for (auto& entry : armed_)
    if (!entry.due && (entry.transfer.addr & ~7ull) == word_addr) {
      entry.due = cycle + entry.delay + 1;
      entry.transfer.queued_at = cycle;
    }
}

bool SubDriver::triggered() const {
  for (auto& entry : armed_)
    if (entry.due) return true;
  return false;
}

void SubDriver::start_traffic() {
  SubTransfer transfer;
  if (!saturate && rng_.chance(0.06)) {
    // probe outside the TCM
    transfer.write = rng_.chance(0.5);
    transfer.addr = rng_.chance(0.5) ? TCM_BASE + TCM_SIZE + (rng_.range(0, 0xfff) & ~7ull) : TCM_BASE - 8 * rng_.range(1, 64);
    transfer.beats = 1;
    transfer.data = {rng_.next()};
    transfer.strb = {0xff};
    transfer.expect.assign(1, 3);
  } else {
    transfer.write = rng_.chance(saturate ? 0.75 : 0.5);

    // INCR of 8-byte beats mostly, beside FIXED, WRAP and narrow beats of every kind
    unsigned kind = saturate ? 1 : unsigned(rng_.range(0, 9));
    transfer.burst = kind < 6 ? 1 : kind < 8 ? 2 : 0;
    transfer.size = saturate || rng_.chance(0.6) ? 3 : unsigned(rng_.range(0, 2));
    uint64_t bytes = 1ull << transfer.size;
    if (transfer.burst == 2)
      transfer.beats = 2u << rng_.range(0, 3);
    else if (transfer.burst == 0)
      transfer.beats = unsigned(rng_.range(1, 16));
    else
      transfer.beats = saturate ? 256 : transfer.size == 3 ? unsigned(rng_.range(1, 8)) : unsigned(rng_.range(1, 24));
    uint64_t span = transfer.burst == 0 ? bytes : bytes * transfer.beats;
    uint64_t offset;
    if (saturate)
      offset = rng_.range(0, scratch_size / 2048 - 1) * 2048;
    else if (transfer.burst == 2)
      offset = rng_.range(0, scratch_size / span - 1) * span + rng_.range(0, transfer.beats - 1) * bytes;
    else
      offset = rng_.range(0, (scratch_size - span) / bytes) * bytes + (transfer.size && rng_.chance(0.2) ? rng_.range(1, bytes - 1) : 0);
    uint64_t page_end = ((scratch_base + offset) | 0xfff) + 1;
    if (transfer.burst == 1 && scratch_base + (offset & ~(bytes - 1)) + transfer.beats * bytes > page_end)
      transfer.beats = unsigned((page_end - scratch_base - (offset & ~(bytes - 1))) / bytes);
    transfer.addr = scratch_base + offset;
    for (unsigned beat = 0; beat < transfer.beats; beat++) {
      uint8_t lanes = sub_beat_lanes(transfer, beat);
      transfer.data.push_back(rng_.next());
      uint8_t strb = saturate ? uint8_t((rng_.next() & 0x7e) | 1) : rng_.chance(0.7) ? 0xff : uint8_t(rng_.next());
      transfer.strb.push_back(strb & lanes);
      transfer.expect.push_back(0);
    }
    bursts_by_kind[transfer.burst]++;
    if (transfer.size < 3) narrow_bursts++;
    if (transfer.write) {
      transfer.done = [this](const SubTransfer& t, const std::vector<uint64_t>&, const std::vector<int>& resp) {
        if (resp.empty() || resp[0] != 0) return;
        for (unsigned beat = 0; beat < t.beats; beat++) {
          uint64_t word = sub_beat_addr(t, beat) & ~7ull;
          for (unsigned i = 0; i < 8; i++)
            if (t.strb[beat] >> i & 1) {
              scratch_.write8(word + i, uint8_t(t.data[beat] >> (8 * i)));
              known_.write8(word + i, 1);
            }
        }
      };
    } else {
      transfer.done = [this](const SubTransfer& t, const std::vector<uint64_t>& data, const std::vector<int>&) {
        for (unsigned beat = 0; beat < t.beats && beat < data.size(); beat++) {
          uint64_t word = sub_beat_addr(t, beat) & ~7ull;
          uint8_t lanes = sub_beat_lanes(t, beat);
          for (unsigned i = 0; i < 8; i++) {
            uint64_t addr = word + i;
            if (!(lanes >> i & 1) || !known_.read8(addr)) continue;
            uint8_t got = uint8_t(data[beat] >> (8 * i));
            if (got != scratch_.read8(addr)) {
              fail("subordinate read %#llx (burst %u size %u, beat %u of %u at %#llx): %02x, expected %02x", (unsigned long long)addr,
                   t.burst, t.size, beat, t.beats, (unsigned long long)t.addr, got, scratch_.read8(addr));
              return;
            }
          }
        }
      };
    }
  }
  queue_.push_back(std::move(transfer));
}

void SubDriver::drive(Valy_vpu* top, bool in_reset) {
  if (in_reset) {
    top->i_saxi_awvalid = 0;
    top->i_saxi_wvalid = 0;
    top->i_saxi_arvalid = 0;
    top->i_saxi_bready = 0;
    top->i_saxi_rready = 0;
    b_ready_ = r_ready_ = false;
    return;
  }
  for (size_t i = 0; i < armed_.size(); i++)
    if (armed_[i].due && cycle >= armed_[i].due) {
      queue_.push_front(std::move(armed_[i].transfer));
      armed_.erase(armed_.begin() + i);
      break;
    }
  if (!active_ && queue_.empty() && traffic && !hung && (saturate || rng_.chance(traffic_probability))) start_traffic();
  if (!active_ && !queue_.empty() && !hung) {
    current_ = std::move(queue_.front());
    queue_.pop_front();
    active_ = true;
    addr_done_ = false;
    beat_ = 0;
    rdata_.clear();
    resp_.clear();
    id_ = rng_.next() & 0xff;
    started_ = last_progress_ = cycle;
  }

  bool write = active_ && current_.write;
  bool read = active_ && !current_.write;
  top->i_saxi_awvalid = write && !addr_done_;
  top->i_saxi_awid = id_;
  top->i_saxi_awaddr = current_.addr;
  top->i_saxi_awlen = current_.beats - 1;
  top->i_saxi_awsize = current_.size;
  top->i_saxi_awburst = current_.burst;
  top->i_saxi_wvalid = write && addr_done_ && beat_ < current_.beats;
  top->i_saxi_wdata = write && beat_ < current_.beats ? current_.data[beat_] : rng_.next();
  top->i_saxi_wstrb = write && beat_ < current_.beats ? current_.strb[beat_] : uint8_t(rng_.next());
  top->i_saxi_wlast = write && beat_ + 1 == current_.beats;
  top->i_saxi_arvalid = read && !addr_done_;
  top->i_saxi_arid = id_;
  top->i_saxi_araddr = current_.addr;
  top->i_saxi_arlen = current_.beats - 1;
  top->i_saxi_arsize = current_.size;
  top->i_saxi_arburst = current_.burst;
  b_ready_ = saturate || rng_.chance(ready_probability);
  r_ready_ = saturate || rng_.chance(ready_probability);
  top->i_saxi_bready = b_ready_;
  top->i_saxi_rready = r_ready_;
}

void SubDriver::sample(Valy_vpu* top, bool in_reset) {
  if (in_reset) {
    if (!reset_settled) return;
    if (top->o_saxi_awready || top->o_saxi_wready || top->o_saxi_arready) fail("subordinate ready asserted during reset");
    if (top->o_saxi_bvalid || top->o_saxi_rvalid) fail("subordinate valid asserted during reset");
    return;
  }
  bool finished = false;
  if (active_ && current_.write) {
    if (!addr_done_ && top->o_saxi_awready) {
      addr_done_ = true;
      last_progress_ = cycle;
    } else if (addr_done_ && beat_ < current_.beats && top->o_saxi_wready) {
      beat_++;
      last_progress_ = cycle;
    }
    if (top->o_saxi_bvalid && b_ready_) {
      if (beat_ < current_.beats) fail("subordinate B before the last W beat");
      if (top->o_saxi_bid != id_) fail("subordinate BID %02x, expected %02x", top->o_saxi_bid, id_);
      resp_.push_back(top->o_saxi_bresp);
      if (top->o_saxi_bresp == 2) slverr_responses++;
      finished = true;
    }
  } else if (top->o_saxi_bvalid && b_ready_) {
    fail("subordinate B without a write");
  }
  if (active_ && !current_.write) {
    if (!addr_done_ && top->o_saxi_arready) {
      addr_done_ = true;
      last_progress_ = cycle;
    }
    if (top->o_saxi_rvalid && r_ready_) {
      if (!addr_done_) fail("subordinate R before AR");
      if (top->o_saxi_rid != id_) fail("subordinate RID %02x, expected %02x", top->o_saxi_rid, id_);
      rdata_.push_back(top->o_saxi_rdata);
      resp_.push_back(top->o_saxi_rresp);
      if (top->o_saxi_rresp == 2) slverr_responses++;
      bool last = rdata_.size() == current_.beats;
      if (bool(top->o_saxi_rlast) != last) fail("subordinate RLAST %d on beat %zu of %u", top->o_saxi_rlast, rdata_.size(), current_.beats);
      last_progress_ = cycle;
      finished = last;
    }
  } else if (top->o_saxi_rvalid && r_ready_) {
    fail("subordinate R without a read");
  }

  if (finished) {
    for (size_t i = 0; i < resp_.size() && i < current_.expect.size(); i++)
      if (current_.expect[i] >= 0 && resp_[i] != current_.expect[i]) {
        fail("subordinate %s %#llx beat %zu: resp %d, expected %d", current_.write ? "write" : "read",
             (unsigned long long)current_.addr, i, resp_[i], current_.expect[i]);
        break;
      }
    uint64_t wait = cycle - started_;
    if (wait > worst_wait) worst_wait = wait;
    transfers_done++;
    active_ = false;
    if (current_.done) current_.done(current_, rdata_, resp_);
  } else if (active_ && cycle - last_progress_ > timeout) {
    fail("subordinate port: %s at %#llx made no progress for %llu cycles", current_.write ? "write" : "read",
         (unsigned long long)current_.addr, (unsigned long long)timeout);
    hung = true;
    active_ = false;
  }
}

}  // namespace tb
