#pragma once

#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "Valy_vpu.h"
#include "tb_util.h"

namespace tb {

enum class L2Kind { kOkay, kSlverr, kDecerr, kHang, kHangData };

struct L2Region {
  uint64_t base;
  uint64_t size;
  L2Kind kind;
};

struct L2Settings {
  unsigned latency_min = 2;
  unsigned latency_max = 12;
  double ready_probability = 0.7;
  double valid_probability = 0.8;
};

// memory behind the AXI manager, with per-range errors and hangs
class L2Model {
 public:
  L2Model(SparseMemory& memory, Rng& rng) : memory_(memory), rng_(rng) { current = this; }
  static L2Model* current;   // the model the watcher of refusals reports to

  void add_region(const L2Region& region) { regions_.push_back(region); }
  void release_hang(uint64_t addr);   // the hung target at addr answers everything late, with SLVERR
  L2Kind kind_at(uint64_t addr) const;
  L2Settings settings;

  // response latency of the transactions that start in a range, in place of the settings'
  struct LatencyRange {
    uint64_t base, size;
    unsigned min, max;
  };
  std::vector<LatencyRange> latency_ranges;
  unsigned latency_at(uint64_t addr);

  void reset();
  void drive(Valy_vpu* top, bool in_reset);
  void sample(Valy_vpu* top, bool in_reset);

  struct WriteByte {
    uint64_t addr;
    uint8_t data;
    uint64_t burst = 0;
    uint64_t offered_at = 0;   // first cycle its beat was valid
    uint64_t address_at = 0;   // address handshake of its burst
  };
  // bytes written with an OKAY response, in bus order, consumed by the harness checker
  std::deque<WriteByte> written;

  // with posted writes, bursts behind a failed one may still be performed; their bytes are kept apart until the
  // fault has been reported, and the harness copies them into the reference model. A store takes CTRL.POSTED_WRITES
  // when its first write is offered, so the setting is latched at the first AW after a store or a trap has ended
  bool posted_setting = false;
  bool posted = false;
  void instruction_ended() { since_result.clear(); }
  void store_ended() { posted_open_ = true; }
  std::deque<WriteByte> posted_bytes;
  uint64_t posted_bursts = 0;      // bursts performed behind a failed one
  // an address offered before the fault was reported still belongs to the failed instruction
  void close_error();
  // addresses of transactions issued to a hung target, taken by the core model at the next memory fault
  std::vector<uint64_t> hung_issued;
  // ranges the program reads exactly once, so a second read of an address there is a read issued speculatively
  std::vector<std::pair<uint64_t, uint64_t>> read_once;
  unsigned max_reads = 0;
  unsigned max_writes = 0;

  // address requests expected in a window, in order, each channel on its own; every request in the window
  // must be the next one listed. A prefix window may end with requests not sent, because the instruction
  // faulted before it needed them
  struct Request {
    uint64_t addr;
    unsigned len;
    unsigned size;
  };
  struct Window {
    uint64_t base;
    uint64_t size;
    bool prefix = false;
    bool reads = true;   // reads in the window are checked as well as writes
    std::deque<Request> ar, aw;
  };
  std::vector<Window> expect_windows;
  void check_expected_left();

  // write bursts answered with an error, whose OKAY beats the target may still have performed
  std::vector<uint64_t> failed_bursts;

  // transactions still open when an access fault is reported are abandoned, and the port is in quarantine until
  // every one of them has been answered
  void abandon_open();
  bool quarantine() const;
  uint64_t quarantine_ended_at = 0;

  // address handshakes, for programs that act on one or count those of one address
  std::function<void(char channel, uint64_t addr)> on_address;
  size_t writes_in_flight() const { return writes_.size(); }
  size_t reads_in_flight() const { return reads_.size(); }
  struct AddressCount {
    uint64_t reads = 0, writes = 0, beats = 0, strobed_beats = 0;
  };
  std::map<uint64_t, AddressCount> counts;

  // address handshakes since the last program result, for checks made when an instruction ends
  struct Handshake {
    char channel;
    uint64_t addr;
    uint64_t serial;
  };
  std::vector<Handshake> since_result;

  // with check_whole, a write burst of an instruction that ended without a timeout or an abort carries strobes on
  // every beat; require_whole is called as such an instruction ends, for its own bursts
  bool check_whole = false;
  void require_whole();

  // error responses, refusals and reads sent to a silent target since the last trap message was taken, from which
  // the harness places a fault's detection; an error's byte range is that of its R beat or of its whole write burst
  struct ErrorResponse {
    uint64_t cycle, first, last;
  };
  std::vector<ErrorResponse> error_responses;
  std::vector<uint64_t> refusals;
  struct SilentRead {
    uint64_t first, last;
    uint64_t address_at;
    uint64_t silent_since;   // the later of its address handshake and the target's last read beat before it
  };
  std::vector<SilentRead> silent_reads;
  // write addresses offered since the last trap message was taken, in bus order. Responses return in order,
  // so a write waits from the latest of its AWVALID rising, its own address and W handshakes and the B
  // response before it, and nothing of a younger write moves that point
  struct WaitingWrite {
    uint64_t first, last;
    uint64_t offered_at;
    uint64_t serial = 0;     // 0 while its address waits for AWREADY
    uint64_t waiting_since;
  };
  std::vector<WaitingWrite> waiting_writes;
  // beats first offered from this cycle on must carry no strobes, because a write timeout ended their store
  uint64_t zero_strobes_from = 0;
  void clear_detections();

  // WREADY held to one cycle in every period, from the address handshake ('A') or the last beat ('L') of the
  // write burst at addr, until no write is open
  struct WreadyDuty {
    char event;
    uint64_t addr;
    unsigned period;
    uint64_t from = 0;
    bool done = false;
  };
  std::vector<WreadyDuty> wready_duties;
  // AWREADY held low for an address in a range while an older write waits for its response
  std::vector<std::pair<uint64_t, uint64_t>> awready_holds;

  uint64_t beats_read = 0;
  uint64_t beats_written = 0;
  uint64_t first_error_at = 0;   // first SLVERR or DECERR handshake since the harness last cleared it
  uint64_t first_refusal_at = 0; // first access refused in quarantine, seen inside the design, cleared alike
  void refused(bool write);
  bool idle() const { return reads_.empty() && writes_.empty(); }

 private:
  struct Burst {
    uint64_t addr;
    unsigned len;
    unsigned size;
    unsigned burst;
    unsigned id;
    unsigned beat = 0;
    uint64_t due = 0;
    int resp = 0;
    bool data_done = false;
    uint64_t serial = 0;
    uint64_t address_at = 0;
    bool after_error = false;
    bool released = false;    // its target hung and answered late; the manager has abandoned it
    bool held_beat = false;   // the one beat after the release that may still carry data
    bool hung = false;        // sent to a target that did not answer then; its late response is no detection
    bool abandoned = false;
    bool keeps_data = false;  // abandoned after an error response or a refusal, so its owed beats keep their data
  };
  static uint64_t beat_addr(const Burst& burst, unsigned beat);
  void check_request(const char* channel, uint64_t addr, unsigned len, unsigned size, unsigned burst);
  void check_expected(const char* channel, uint64_t addr, unsigned len, unsigned size);
  int resp_of(uint64_t addr) const;

  SparseMemory& memory_;
  Rng& rng_;
  std::vector<L2Region> regions_;
  std::deque<Burst> reads_;
  std::deque<Burst> writes_;       // address accepted, data or response pending
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
  bool r_valid_ = false, b_valid_ = false;
  bool ar_pending_ = false, aw_pending_ = false, w_pending_ = false;
  uint64_t ar_seen_[4] = {}, aw_seen_[4] = {};
  uint32_t w_seen_[9] = {};
  uint64_t w_offered_at_ = 0;
  uint64_t last_b_at_ = 0;
  WaitingWrite* waiting_write(uint64_t serial);
  uint64_t serial_ = 0;
  std::map<uint64_t, unsigned> read_counts_;
  bool error_open_ = false;
  bool close_pending_ = false;
  bool abandoning_ = false;
  bool abandon_ar_ = false, abandon_aw_ = false, abandon_keeps_data_ = false;
  std::set<uint64_t> zero_beat_serials_, whole_serials_;
  bool posted_open_ = true;
  bool aw_offered_ = false;
};

}  // namespace tb
