#include <algorithm>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <sstream>

#include "Valy_vpu.h"
#include "tb_core.h"
#include "tb_ecc.h"
#include "tb_elf.h"
#include "tb_l2.h"
#include "tb_bound.h"
#include "tb_sub.h"
#include "tb_tcm.h"
#include "verilated.h"

using namespace tb;

namespace {

struct Options {
  std::string elf;
  std::string then_elf;
  uint64_t reset_at = 0;
  uint64_t seed = 1;
  uint64_t max_cycles = 400000;
  uint64_t stall_cycles = 20000;
  std::string log;
  bool traffic = true;
  bool quiet_bus = false;
  bool saturate = false;
  std::string bound;
};

struct ProgramConfig {
  std::vector<L2Region> regions;
  std::vector<std::pair<uint64_t, uint64_t>> checks;
  std::vector<std::pair<uint64_t, uint64_t>> fault_checks;
  std::vector<std::pair<uint64_t, uint64_t>> read_once;
  uint64_t max_cycles = 0;
  int traffic = -1;
  double traffic_rate = -1;
  uint64_t scratch_base = 0, scratch_size = 0;   // range of the random subordinate traffic, if not the default
  unsigned axi_burst_beats = AXI_BURST_BEATS;   // the write bursts the reference model expects
  std::vector<L2Model::Window> expect_windows;   // AXI requests there must be those listed after the window, in order
  int latency_min = -1, latency_max = -1;
  unsigned watchdog = 0;                  // the first access faults of the program are watchdog aborts to be timed
  bool axi_fault_latency = false;         // AXI error and refusal faults must be reported within the fault report limit
  bool tcm_fault_latency = false;         // and double-bit errors, from the macro read that returned them
  unsigned min_reads = 0, min_writes = 0; // AXI transactions the program must have in flight at some point
  double ready_probability = -1, valid_probability = -1;
  bool eager = false;                     // the core offers, commits and takes results at once
  bool watchdog_tcm = false;              // TCM accesses are aborted at an element only the design knows
  unsigned mirror_edge = 0;               // vector memory issues expected in the first cycle the PMP rule allows
  uint32_t wdog_budget = 0;               // WDOG_BUDGET written before the program starts
  bool reset_on_trap = false;             // the reset of --reset-at waits for a trap message that the core holds off
  bool reset_noise = false;               // every port is offered transfers while the design is in reset
  std::vector<std::pair<std::string, double>> core;        // core model settings of the program
  std::vector<std::pair<std::string, uint64_t>> witness;   // port events the program must show at least so often
  struct ApbTrigger {
    char channel;          // 'R' or 'W': at the address handshake of addr; 'N': once count writes are in flight;
                           // 'S': at the issue handshake of a vector store
    uint64_t addr = 0;
    unsigned count = 0;
    unsigned delay = 0;    // cycles from the event to the start of the register write
    uint32_t offset = 0, value = 0;
    bool fired = false;
  };
  std::vector<ApbTrigger> apb_triggers;   // register writes made by the harness at a bus event
  int max_writes = -1;                    // AXI writes the program may have in flight at most
  bool whole_bursts = false;              // write bursts of stores that end without a timeout or an abort have strobes on every beat
  int refusal_from_oldest = -1;           // cycles from becoming oldest within which a refusal must be reported
  bool fault_detection = false;           // AXI faults timed from their detection, and WCL_FAULT at least that figure
  bool check_fault_from_oldest = false;   // address check faults, found while an older instruction runs, timed alike
  std::vector<L2Model::LatencyRange> latency_ranges;
  std::vector<L2Model::WreadyDuty> wready_duties;
  std::vector<std::pair<uint64_t, uint64_t>> awready_holds;
};

ProgramConfig parse_config(const ElfImage& image) {
  ProgramConfig config;
  auto it = image.sections.find(".tbcfg");
  if (it == image.sections.end()) return config;
  std::istringstream text(it->second);
  std::string line;
  while (std::getline(text, line)) {
    std::istringstream words(line);
    std::string key;
    words >> key;
    if (key == "region") {
      std::string base, size, kind;
      words >> base >> size >> kind;
      L2Kind value = kind == "slverr" ? L2Kind::kSlverr : kind == "decerr" ? L2Kind::kDecerr
                     : kind == "hang" ? L2Kind::kHang : kind == "hangdata" ? L2Kind::kHangData : L2Kind::kOkay;
      config.regions.push_back({std::stoull(base, nullptr, 0), std::stoull(size, nullptr, 0), value});
    } else if (key == "check") {
      std::string base, size;
      words >> base >> size;
      config.checks.push_back({std::stoull(base, nullptr, 0), std::stoull(size, nullptr, 0)});
    } else if (key == "read_once") {
      std::string base, size;
      words >> base >> size;
      config.read_once.push_back({std::stoull(base, nullptr, 0), std::stoull(size, nullptr, 0)});
    } else if (key == "fault_check") {
      std::string base, size;
      words >> base >> size;
      config.fault_checks.push_back({std::stoull(base, nullptr, 0), std::stoull(size, nullptr, 0)});
    } else if (key == "max_cycles") {
      words >> config.max_cycles;
    } else if (key == "traffic") {
      words >> config.traffic;
    } else if (key == "latency") {
      words >> config.latency_min >> config.latency_max;
    } else if (key == "watchdog") {
      config.watchdog = 1;
      words >> config.watchdog;
    } else if (key == "outstanding") {
      words >> config.min_reads >> config.min_writes;
    } else if (key == "stalls") {
      words >> config.ready_probability >> config.valid_probability;
    } else if (key == "axi_fault_latency") {
      config.axi_fault_latency = true;
    } else if (key == "tcm_fault_latency") {
      config.tcm_fault_latency = true;
    } else if (key == "reset_noise") {
      config.reset_noise = true;
    } else if (key == "reset_on_trap") {
      config.reset_on_trap = true;
    } else if (key == "eager") {
      config.eager = true;
    } else if (key == "watchdog_tcm") {
      config.watchdog_tcm = true;
    } else if (key == "mirror_edge") {
      words >> config.mirror_edge;
    } else if (key == "core") {
      std::string name;
      double value = 0;
      words >> name >> value;
      config.core.push_back({name, value});
    } else if (key == "witness") {
      std::string name;
      uint64_t count = 1;
      words >> name >> count;
      config.witness.push_back({name, count});
    } else if (key == "axi_window") {
      std::string base, size, mode;
      words >> base >> size;
      L2Model::Window window;
      window.base = std::stoull(base, nullptr, 0);
      window.size = std::stoull(size, nullptr, 0);
      // prefix: the requests may stop early; writes: only the write requests are listed
      while (words >> mode) {
        if (mode == "prefix")
          window.prefix = true;
        else if (mode == "writes")
          window.reads = false;
        else
          fail("axi_window: unknown mode %s", mode.c_str());
      }
      config.expect_windows.push_back(window);
    } else if (key == "ar" || key == "aw") {
      std::string addr;
      L2Model::Request request{};
      words >> addr >> request.len >> request.size;
      request.addr = std::stoull(addr, nullptr, 0);
      if (config.expect_windows.empty())
        fail("tbcfg: %s request before any axi_window", key.c_str());
      else
        (key == "ar" ? config.expect_windows.back().ar : config.expect_windows.back().aw).push_back(request);
    } else if (key == "axi_burst_beats") {
      words >> config.axi_burst_beats;
    } else if (key == "traffic_rate") {
      words >> config.traffic_rate;
    } else if (key == "scratch") {
      // WRAP bursts of 16 beats need a range of 128 aligned bytes
      std::string base, size;
      words >> base >> size;
      config.scratch_base = std::stoull(base, nullptr, 0);
      config.scratch_size = std::stoull(size, nullptr, 0);
      if (config.scratch_size < 128 || (config.scratch_base | config.scratch_size) & 127 || !in_tcm(config.scratch_base) ||
          !in_tcm(config.scratch_base + config.scratch_size - 1))
        fail("scratch %s %s: not a TCM range of 128-byte blocks", base.c_str(), size.c_str());
    } else if (key == "apb_on") {
      unsigned trigger_delay = 0;
      // apb_on ar|aw ADDR OFFSET VALUE [DELAY], apb_on writes COUNT OFFSET VALUE [DELAY], or
      // apb_on store DELAY OFFSET VALUE
      std::string event, what, offset, value;
      words >> event >> what >> offset >> value >> trigger_delay;
      ProgramConfig::ApbTrigger trigger;
      trigger.channel = event == "ar" ? 'R' : event == "aw" ? 'W' : event == "writes" ? 'N' : event == "store" ? 'S' : 0;
      if (!trigger.channel || value.empty()) fail("apb_on: cannot parse '%s'", line.c_str());
      trigger.delay = trigger_delay;
      if (trigger.channel == 'N')
        trigger.count = unsigned(std::stoul(what, nullptr, 0));
      else if (trigger.channel == 'S')
        trigger.delay = unsigned(std::stoul(what, nullptr, 0));
      else if (trigger.channel)
        trigger.addr = std::stoull(what, nullptr, 0);
      if (trigger.channel) {
        trigger.offset = uint32_t(std::stoul(offset, nullptr, 0));
        trigger.value = uint32_t(std::stoul(value, nullptr, 0));
        config.apb_triggers.push_back(trigger);
      }
    } else if (key == "latency_range") {
      std::string base, size;
      L2Model::LatencyRange range{};
      words >> base >> size >> range.min >> range.max;
      range.base = std::stoull(base, nullptr, 0);
      range.size = std::stoull(size, nullptr, 0);
      config.latency_ranges.push_back(range);
    } else if (key == "wready_duty") {
      // wready_duty aw|wlast ADDR PERIOD
      std::string event, addr;
      L2Model::WreadyDuty duty{};
      words >> event >> addr >> duty.period;
      duty.event = event == "aw" ? 'A' : event == "wlast" ? 'L' : 0;
      if (!duty.event || addr.empty() || !duty.period) fail("wready_duty: cannot parse '%s'", line.c_str());
      duty.addr = std::stoull(addr, nullptr, 0);
      config.wready_duties.push_back(duty);
    } else if (key == "awready_hold") {
      std::string base, size;
      words >> base >> size;
      config.awready_holds.push_back({std::stoull(base, nullptr, 0), std::stoull(size, nullptr, 0)});
    } else if (key == "whole_bursts") {
      config.whole_bursts = true;
    } else if (key == "fault_detection") {
      config.fault_detection = true;
    } else if (key == "check_fault_from_oldest") {
      config.check_fault_from_oldest = true;
    } else if (key == "refusal_from_oldest") {
      words >> config.refusal_from_oldest;
    } else if (key == "max_writes") {
      words >> config.max_writes;
    } else if (key == "wdog_budget") {
      std::string value;
      words >> value;
      config.wdog_budget = uint32_t(std::stoul(value, nullptr, 0));
    }
  }
  return config;
}

constexpr uint32_t APB_CTRL = 0x004;
constexpr uint32_t CTRL_RESET = 0x2;
constexpr uint32_t CTRL_POSTED_WRITES = 0x1;
constexpr uint32_t APB_IRQ_STATUS = 0x00C;
constexpr uint32_t APB_IRQ_ENABLE = 0x010;
constexpr uint32_t APB_WDOG_BUDGET = 0x014;
constexpr uint32_t APB_AXI_TIMEOUT = 0x018;
constexpr uint32_t AXI_TIMEOUT_RESET = 1024;
constexpr uint32_t IRQ_BITS = 0x3f;
constexpr uint32_t IRQ_ENABLE_RESET = 0x7;
constexpr uint32_t WDOG_BUDGET_RESET = 4096;

// APB manager: one transfer at a time, each access phase held until PREADY
class Apb {
 public:
  explicit Apb(Rng& rng) : rng_(rng) {}
  void read(uint32_t addr, uint32_t expected) {
    queue_.push_back({addr, expected, nullptr});
  }
  void read(uint32_t addr, std::function<void(uint32_t)> done) {
    queue_.push_back({addr, 0, std::move(done)});
  }
  void access(RegisterAccess request) {
    Transfer transfer{request.addr, 0, nullptr};
    transfer.write = request.write;
    transfer.wdata = request.data;
    transfer.strb = request.strb;
    transfer.program = std::move(request.done);
    queue_.push_back(std::move(transfer));
  }
  void reset() {
    active_ = false;
    queue_.clear();
    wdog_budget = WDOG_BUDGET_RESET;
    axi_timeout = AXI_TIMEOUT_RESET;
    irq_enable = IRQ_ENABLE_RESET;
    ctrl = CTRL_RESET;
  }
  void drive(Valy_vpu* top, bool in_reset) {
    if (!in_reset && !active_ && !queue_.empty()) {
      current_ = queue_.front();
      queue_.pop_front();
      active_ = true;
      access_ = false;
      started_ = cycle;
    }
    top->i_apb_psel = active_ && !in_reset;
    top->i_apb_penable = active_ && access_ && !in_reset;
    top->i_apb_pwrite = active_ ? current_.write : rng_.next() & 1;
    top->i_apb_paddr = active_ ? current_.addr : rng_.next() & 0xfff;
    top->i_apb_pwdata = active_ && current_.write ? current_.wdata : uint32_t(rng_.next());
    top->i_apb_pstrb = active_ && current_.write ? current_.strb : 0;
    top->i_apb_pprot = 0;
  }
  void sample(Valy_vpu* top, bool in_reset) {
    if (in_reset) {
      if (reset_settled && top->o_apb_pready) fail("APB PREADY asserted during reset");
      return;
    }
    if (!active_) return;
    if (!access_) {
      access_ = true;
      access_cycles_ = 0;
      return;
    }

    // exactly one wait state
    access_cycles_++;
    if (bool(top->o_apb_pready) != (access_cycles_ == 2))
      fail("APB %s %03x: PREADY %d in access cycle %u", current_.write ? "write" : "read", current_.addr, top->o_apb_pready,
           access_cycles_);
    if (top->o_apb_pready && current_.program) {
      // the program sees PSLVERR as an access fault and checks it itself
      bool error = top->o_apb_pslverr;
      if (current_.write && !error) written(current_.addr, current_.wdata, current_.strb);
      if (error && !current_.write && top->o_apb_prdata != 0)
        fail("APB read %03x: PSLVERR with data %08x, expected zero", current_.addr, top->o_apb_prdata);

      // the interrupt level follows the status just read, since nothing else runs during a program access
      if (!current_.write && !error && (current_.addr & ~3u) == APB_IRQ_STATUS) {
        bool expected = (top->o_apb_prdata & irq_enable & IRQ_BITS) != 0;
        irq_checks++;
        if (bool(top->o_irq_error) != expected)
          fail("o_irq_error %d with IRQ_STATUS %02x and IRQ_ENABLE %02x", top->o_irq_error, top->o_apb_prdata, irq_enable);
      }
      note("apb %s %03x data %08x%s", current_.write ? "write" : "read", current_.addr,
           current_.write ? current_.wdata : uint32_t(top->o_apb_prdata), error ? " PSLVERR" : "");
      auto program = std::move(current_.program);
      active_ = false;
      done++;
      program(top->o_apb_prdata, error);
    } else if (top->o_apb_pready) {
      if (top->o_apb_pslverr) fail("APB read %03x: PSLVERR", current_.addr);
      if (current_.done)
        current_.done(top->o_apb_prdata);
      else if (top->o_apb_prdata != current_.expected)
        fail("APB read %03x: %08x, expected %08x", current_.addr, top->o_apb_prdata, current_.expected);
      active_ = false;
      done++;
    } else if (cycle - started_ > 1000) {
      fail("APB read %03x: no PREADY in 1000 cycles", current_.addr);
      active_ = false;
    }
  }
  uint64_t done = 0;
  bool idle() const { return !active_ && queue_.empty(); }
  uint32_t wdog_budget = WDOG_BUDGET_RESET;
  uint32_t axi_timeout = AXI_TIMEOUT_RESET;
  uint32_t irq_enable = IRQ_ENABLE_RESET;
  uint32_t ctrl = CTRL_RESET;
  uint64_t irq_checks = 0;
  std::function<void(uint32_t addr, uint32_t data, uint8_t strb)> on_write;   // after a completed program write

 private:
  struct Transfer {
    uint32_t addr;
    uint32_t expected;
    std::function<void(uint32_t)> done;
    bool write = false;
    uint32_t wdata = 0;
    uint8_t strb = 0;
    std::function<void(uint32_t, bool)> program;
  };
  void written(uint32_t addr, uint32_t data, uint8_t strb) {
    if ((addr & ~3u) == APB_CTRL && (strb & 1)) ctrl = data & 0xff;
    if ((addr & ~3u) == APB_IRQ_ENABLE)
      for (unsigned i = 0; i < 4; i++)
        if (strb >> i & 1) irq_enable = (irq_enable & ~(0xffu << (8 * i))) | (data & (0xffu << (8 * i)));
    if ((addr & ~3u) == APB_WDOG_BUDGET)
      for (unsigned i = 0; i < 4; i++)
        if (strb >> i & 1) wdog_budget = (wdog_budget & ~(0xffu << (8 * i))) | (data & (0xffu << (8 * i)));
    if ((addr & ~3u) == APB_AXI_TIMEOUT)
      for (unsigned i = 0; i < 4; i++)
        if (strb >> i & 1) axi_timeout = (axi_timeout & ~(0xffu << (8 * i))) | (data & (0xffu << (8 * i)));
    if (on_write) on_write(addr & ~3u, data, strb);
  }
  Rng& rng_;
  std::deque<Transfer> queue_;
  Transfer current_{};
  bool active_ = false, access_ = false;
  unsigned access_cycles_ = 0;
  uint64_t started_ = 0;
};

constexpr uint32_t APB_FLOG_INFO = 0x020;
constexpr uint32_t APB_FLOG_ELEM = 0x024;
constexpr uint32_t APB_FLOG_ADDR_LO = 0x028;
constexpr uint32_t APB_FLOG_ADDR_HI = 0x02C;
constexpr uint32_t APB_FLOG_WRITTEN = 0x030;
constexpr uint32_t VLMAX_MAX = 512;
constexpr uint8_t SOURCE_MISALIGNED = 2;
constexpr uint8_t SOURCE_RANGE = 4;
constexpr uint8_t SOURCE_SLVERR = 6;
constexpr uint8_t SOURCE_DECERR = 7;
constexpr uint8_t SOURCE_TIMEOUT = 8;
constexpr uint8_t SOURCE_QUARANTINE = 10;

// The fault log as the first program trap since the last clear or reset leaves it, from the model's
// cause, source, element and tval. FLOG_WRITTEN is only bounded: no element of a load, an illegal
// instruction, an element refused by its address check or by the quarantine, and no more than the
// elements from FLOG_ELEM on for a store.
struct FaultLogModel {
  bool valid = false;
  uint32_t info = 0, elem = 0, written_max = 0;
  int64_t written_exact = -1;   // known from the bus for a single-transfer store that ended on an error response
  uint64_t addr = 0;
  uint64_t checked = 0, skipped = 0;

  void trap(const aly::Result& trap, bool store) {
    if (valid) return;
    valid = true;
    info = uint32_t(trap.source) << 8 | uint32_t(trap.cause) << 4 | 1;
    elem = trap.vstart;
    addr = trap.tval;
    // an element refused by its address check or by the quarantine ends the walk there, so nothing from it on
    // is written
    written_exact = -1;
    bool walk_stopped = trap.source <= SOURCE_RANGE || trap.source == SOURCE_QUARANTINE;
    written_max = store && trap.cause == 7 && !walk_stopped ? VLMAX_MAX - trap.vstart : 0;
  }
  void clear() { valid = false; }

  // a read is compared only when no trap can have landed during it
  void read(uint32_t word, uint32_t data, bool settled) {
    if (!settled) {
      skipped++;
      return;
    }
    checked++;
    uint32_t want = 0;
    switch (word) {
      case APB_FLOG_INFO: want = valid ? info : 0; break;
      case APB_FLOG_ELEM: want = valid ? elem : 0; break;
      case APB_FLOG_ADDR_LO: want = valid ? uint32_t(addr) : 0; break;
      case APB_FLOG_ADDR_HI: want = valid ? uint32_t(addr >> 32) : 0; break;
      default:
        if (data > (valid ? written_max : 0))
          fail("FLOG_WRITTEN %u, expected at most %u", data, valid ? written_max : 0);
        else if (valid && written_exact >= 0 && data != uint64_t(written_exact))
          fail("FLOG_WRITTEN %u, expected %lld: the transfers of the store that reached the bus after its failing one", data,
               (long long)written_exact);
        return;
    }
    if (data != want) fail("fault log register %03x: %08x, expected %08x", word, data, want);
  }
};
constexpr uint32_t APB_ERRCNT = 0x040;
constexpr uint32_t APB_WCL = 0x080;
constexpr unsigned ERRCNT_CAUSES = 11;
constexpr unsigned ERRCNT_ILLEGAL = 0;
constexpr unsigned ERRCNT_ECC_CORRECTED = 4;
constexpr unsigned ERRCNT_ECC_UNCORRECTED = 5;
constexpr unsigned ERRCNT_SUBORDINATE = 10;
constexpr uint32_t FAULT_REPORT_LIMIT = 16;
constexpr uint32_t WATCHDOG_SLACK = 32;
const char* const ERRCNT_NAMES[ERRCNT_CAUSES] = {"illegal", "misaligned", "pmp", "range", "ecc_corrected", "ecc_uncorrected",
                                                 "slverr", "decerr", "axi_timeout", "watchdog", "subordinate"};

void usage() {
  std::printf(
      "usage: Valy_vpu --elf PROGRAM [--then PROGRAM --reset-at CYCLE] [--seed N] [--max-cycles N]\n"
      "                [--stall-cycles N] [--log FILE] [--no-traffic] [--verbose]\n"
      "                [--saturate] [--bound FILE]\n");
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--elf") options.elf = value();
    else if (arg == "--then") options.then_elf = value();
    else if (arg == "--reset-at") options.reset_at = std::stoull(value(), nullptr, 0);
    else if (arg == "--seed") options.seed = std::stoull(value(), nullptr, 0);
    else if (arg == "--max-cycles") options.max_cycles = std::stoull(value(), nullptr, 0);
    else if (arg == "--stall-cycles") options.stall_cycles = std::stoull(value(), nullptr, 0);
    else if (arg == "--log") options.log = value();
    else if (arg == "--no-traffic") options.traffic = false;
    else if (arg == "--saturate") options.saturate = true;
    else if (arg == "--bound") options.bound = value();
    else if (arg == "--verbose") verbose = true;
    else if (arg[0] == '+') continue;
    else {
      usage();
      return 2;
    }
  }
  if (options.elf.empty() || (!options.then_elf.empty() && !options.reset_at)) {
    usage();
    return 2;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(int(options.seed & 0x7fffffff));
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Valy_vpu>(context.get(), "top");
  Rng rng(options.seed * 0x9e3779b97f4a7c15ull + 1);

  // programs
  ElfImage first, second;
  std::string error;
  if (!first.load(options.elf, error) || (!options.then_elf.empty() && !second.load(options.then_elf, error))) {
    std::printf("FAIL: %s\n", error.c_str());
    return 1;
  }
  ProgramConfig config = parse_config(first);
  ProgramConfig second_config = options.then_elf.empty() ? ProgramConfig() : parse_config(second);
  if (config.max_cycles) options.max_cycles = config.max_cycles;

  SparseMemory memory;
  SparseMemory core_image;
  std::vector<uint8_t> tcm_image(TCM_SIZE, 0);
  std::vector<std::pair<uint64_t, uint64_t>> image_ranges = {{TCM_BASE, TCM_SIZE}};
  for (ElfImage* image : {&first, &second})
    for (auto& segment : image->segments) {
      for (uint64_t i = 0; i < segment.bytes.size(); i++) {
        uint64_t addr = segment.addr + i;
        core_image.write8(addr, segment.bytes[i]);
        if (in_tcm(addr))
          tcm_image[addr - TCM_BASE] = segment.bytes[i];
        else
          memory.write8(addr, segment.bytes[i]);
      }
      if (!in_tcm(segment.addr)) image_ranges.push_back({segment.addr, segment.bytes.size()});
    }

  // models
  L2Model l2(memory, rng);
  SubDriver sub(rng);
  Reference reference;
  Apb apb(rng);
  Core core(memory, sub, l2, reference, rng);
  reference.config.tcm_base = TCM_BASE;
  reference.config.axi_burst_beats = config.axi_burst_beats;
  for (auto& region : config.regions) {
    l2.add_region(region);
    aly::RegionKind kind = region.kind == L2Kind::kSlverr ? aly::RegionKind::kAxiSlverr
                           : region.kind == L2Kind::kDecerr ? aly::RegionKind::kAxiDecerr
                           : region.kind == L2Kind::kOkay ? aly::RegionKind::kAxiOkay : aly::RegionKind::kAxiHang;
    reference.config.regions.push_back({region.base, region.size, kind});
  }
  l2.read_once = config.read_once;
  l2.latency_ranges = config.latency_ranges;
  l2.wready_duties = config.wready_duties;
  l2.awready_holds = config.awready_holds;
  l2.check_whole = config.whole_bursts;
  l2.expect_windows = config.expect_windows;
  if (config.latency_min >= 0) {
    l2.settings.latency_min = config.latency_min;
    l2.settings.latency_max = config.latency_max;
  }
  if (config.ready_probability >= 0) {
    l2.settings.ready_probability = config.ready_probability;
    l2.settings.valid_probability = config.valid_probability;
  }
  bool traffic_wanted = options.traffic && config.traffic != 0;
  sub.traffic = false;
  sub.saturate = options.saturate;
  if (config.traffic_rate >= 0) sub.traffic_probability = config.traffic_rate;
  if (config.scratch_size) {
    sub.scratch_base = config.scratch_base;
    sub.scratch_size = config.scratch_size;
  }
  StoreWatch store_watch(reference);
  BoundLog bound_log(reference, options.bound);
  store_watch.on_grant = [&sub](uint64_t word_addr) { sub.vector_grant(word_addr); };
  core.watchdog_tcm = config.watchdog_tcm;
  if (bound_log.active() || config.eager) {
    // the core takes every transfer at once, so a latency holds only the design's own cycles
    core.settings.issue_valid_probability = 1;
    core.settings.commit_delay_max = 0;
    core.settings.result_ready_probability = 1;
    core.settings.junk_probability = 0;
    core.settings.rekill_probability = 0;
  }
  for (auto& [name, value] : config.core) {
    if (name == "issue_valid") core.settings.issue_valid_probability = value;
    else if (name == "commit_delay") core.settings.commit_delay_max = unsigned(value);
    else if (name == "result_ready") core.settings.result_ready_probability = value;
    else if (name == "junk") core.settings.junk_probability = value;
    else if (name == "rekill") core.settings.rekill_probability = value;
    else if (name == "bad_commit") core.settings.bad_commit_probability = value;
    else if (name == "fault_dump") core.settings.fault_dump = value != 0;
    else fail("unknown core setting %s", name.c_str());
  }
  core.check_ranges = config.checks;
  if (core.check_ranges.empty()) core.check_ranges = {{TCM_BASE, 0x18000}, {TCM_BASE + 0x1C000, 0x3800}};
  // the macros are read directly, so a memory fault compares the whole checked image
  core.fault_ranges = config.fault_checks.empty() ? core.check_ranges : config.fault_checks;
  core.image_ranges = image_ranges;
  core.initial = core_image;
  FILE* log = nullptr;
  if (!options.log.empty()) {
    log = std::fopen(options.log.c_str(), "w");
    core.log = log;
  }

  // TCM contents written into the macros once the check bits are learned from a few subordinate writes
  bool preload_done = false;
  uint64_t learned_at = 0;
  auto queue_preload = [&]() {
    auto writes = tcm_backdoor().learning_writes(rng);
    writes.back().done = [&](const SubTransfer&, const std::vector<uint64_t>&, const std::vector<int>&) { learned_at = cycle + 4; };
    for (auto& transfer : writes) sub.push(std::move(transfer));
  };

  bool started = false;
  uint64_t start_cycle = 0;
  bool second_started = false;
  uint64_t reset_left = rng.range(5, 12);
  uint64_t reset_edges = 0;
  bool reset_taken = false;
  bool irq_last = false;
  uint64_t irq_edges = 0;

  // coprocessor port events where requests meet, counted as the program's witnesses
  std::map<std::string, uint64_t> events = {{"kill_full", 0}, {"commit_full", 0}, {"issue_kill", 0},
                                            {"trap_held", 0}, {"bad_commit", 0}, {"offer_full", 0},
                                            {"reset_trap_held", 0}, {"reset_buffer_full", 0}};
  uint64_t committed_at[32] = {};
  uint64_t last_result = 0, access_faults = 0;
  uint64_t axi_fault_reports = 0, axi_fault_worst = 0;
  uint64_t illegal_reports = 0, illegal_worst = 0;
  uint64_t dbe_reads_seen = 0, last_dbe_read_at = 0, dbe_fault_reports = 0, dbe_fault_worst = 0;
  int64_t worst_over = 0, best_over = 0;
  queue_preload();
  apb.read(0x000, 0x414C5901);
  if (config.wdog_budget) {
    RegisterAccess budget;
    budget.addr = APB_WDOG_BUDGET;
    budget.write = true;
    budget.data = config.wdog_budget;
    budget.done = [](uint32_t, bool error) {
      if (error) fail("WDOG_BUDGET write refused");
    };
    apb.access(std::move(budget));
  }

  // status registers read after the run, and the injected-error reads they must count since the last reset
  uint32_t errcnt[ERRCNT_CAUSES] = {};
  uint32_t worst[4] = {};
  bool status_queued = false;
  uint64_t quiet_since = 0;
  uint64_t corrected_base = 0, uncorrected_base = 0;
  uint64_t corrected_seen = 0, uncorrected_seen = 0, sub_errors = 0;

  // program register accesses; a write to an error counter clears it, so the end-of-run check starts again there
  FaultLogModel flog;
  uint64_t result_first_at = 0, refusal_reports = 0, refusal_worst = 0;
  bool result_shown = false;
  uint64_t detection_reports = 0, detection_worst = 0, detection_since_clear = 0;
  auto record_detection = [&](const aly::Result& trap, const char* what, uint64_t detected, uint64_t oldest, uint64_t shown) {
    uint64_t latency = shown - std::max(oldest, detected);
    std::printf("fault detection: element %u tval %#llx source %u, %s at %llu, oldest at %llu, result message at %llu: %llu cycles\n",
                trap.vstart, (unsigned long long)trap.tval, trap.source, what, (unsigned long long)detected,
                (unsigned long long)oldest, (unsigned long long)shown, (unsigned long long)latency);
    detection_worst = std::max(detection_worst, latency);
    detection_since_clear = std::max(detection_since_clear, latency);
    detection_reports++;
    if (latency > FAULT_REPORT_LIMIT)
      fail("fault at element %u reported %llu cycles after the later of its %s and becoming oldest, above %u", trap.vstart,
           (unsigned long long)latency, what, FAULT_REPORT_LIMIT);
  };
  auto time_from_detection = [&](const aly::Result& trap) {
    uint64_t shown = result_shown ? result_first_at : cycle;
    uint64_t committed = committed_at[top->o_cp_result_id & 31];
    uint64_t oldest = std::max(committed, last_result);

    // the program puts each address check fault behind an older instruction that runs longer, so the fault is
    // found before its instruction becomes oldest
    bool check_source = trap.source >= SOURCE_MISALIGNED && trap.source <= SOURCE_RANGE;
    if (check_source && config.check_fault_from_oldest) {
      record_detection(trap, "commit, with the address check before becoming oldest,", committed, oldest, shown);
      return;
    }
    bool axi_source = trap.source == SOURCE_SLVERR || trap.source == SOURCE_DECERR || trap.source == SOURCE_TIMEOUT ||
                      trap.source == SOURCE_QUARANTINE;
    if (!config.fault_detection || !axi_source || (trap.cause != 5 && trap.cause != 7)) return;

    // responses return in order on the single ID, so the failing beat comes after the beats of every earlier element
    uint64_t detected = 0;
    const char* what = trap.source == SOURCE_TIMEOUT ? "timeout" : trap.source == SOURCE_QUARANTINE ? "refusal" : "error response";
    if (trap.source == SOURCE_SLVERR || trap.source == SOURCE_DECERR) {
      for (auto& response : l2.error_responses)
        if (response.cycle >= committed && response.cycle <= shown && trap.tval >= response.first && trap.tval <= response.last) {
          detected = response.cycle;
          break;
        }
    } else if (trap.source == SOURCE_TIMEOUT && trap.cause == 7) {
      for (auto& waiting : l2.waiting_writes)
        if (waiting.offered_at >= committed && trap.tval >= waiting.first && trap.tval <= waiting.last) {
          detected = waiting.waiting_since + apb.axi_timeout;
          break;
        }
      if (detected && detected > shown) {
        fail("write timeout at element %u tval %#llx reported at cycle %llu, before its deadline at cycle %llu", trap.vstart,
             (unsigned long long)trap.tval, (unsigned long long)shown, (unsigned long long)detected);
        return;
      }

      // the owed beats of the store go out without strobes once the timeout has ended it, and a beat may still
      // be offered with its data in the cycle after the deadline
      if (detected) {
        l2.zero_strobes_from = detected + 2;
        for (auto& byte : l2.written)
          if (byte.address_at >= committed && byte.offered_at >= l2.zero_strobes_from) {
            fail("axi byte %#llx of the timed-out store written by a beat offered at cycle %llu, after its deadline at cycle %llu",
                 (unsigned long long)byte.addr, (unsigned long long)byte.offered_at, (unsigned long long)detected);
            break;
          }
      }
    } else if (trap.source == SOURCE_TIMEOUT) {
      for (auto& silent : l2.silent_reads)
        if (silent.address_at >= committed && trap.tval >= silent.first && trap.tval <= silent.last) {
          detected = silent.silent_since + apb.axi_timeout;
          break;
        }
    } else {
      for (uint64_t refused_at : l2.refusals)
        if (refused_at >= committed && refused_at <= shown) {
          detected = refused_at;
          break;
        }
    }
    if (!detected || detected > shown) {
      fail("fault at element %u tval %#llx (source %u): no %s of its own on the bus before its result message", trap.vstart,
           (unsigned long long)trap.tval, trap.source, what);
      return;
    }
    record_detection(trap, what, detected, oldest, shown);
  };
  core.on_trap = [&](const aly::Result& trap, bool store) {
    bool first_trap = !flog.valid;
    flog.trap(trap, store);
    if (config.fault_detection || config.check_fault_from_oldest) time_from_detection(trap);

    // a refusal ends its instruction, so none of its reads or writes reaches the bus, also when the quarantine
    // ends before the instruction does
    if (trap.source == SOURCE_QUARANTINE)
      for (auto& handshake : l2.since_result) {
        fail("axi A%c %#llx taken for instruction %08x, which was refused in quarantine", handshake.channel,
             (unsigned long long)handshake.addr, core.last_trap_insn);
        break;
      }

    // strided, indexed and segment stores move one element or field per transfer, so the fault log counts the
    // transfers of the store taken after the one that failed
    uint32_t insn = core.last_trap_insn;
    bool single = ((insn >> 26) & 3) != 0 || (insn >> 29) != 0;
    if (first_trap && store && single && (trap.source == SOURCE_SLVERR || trap.source == SOURCE_DECERR)) {
      uint64_t failed = 0;
      for (auto& handshake : l2.since_result)
        if (handshake.channel == 'W' && !failed &&
            std::find(l2.failed_bursts.begin(), l2.failed_bursts.end(), handshake.serial) != l2.failed_bursts.end())
          failed = handshake.serial;
      if (failed) {
        int64_t later = 0;
        for (auto& handshake : l2.since_result)
          if (handshake.channel == 'W' && handshake.serial > failed) later++;
        flog.written_exact = later;
      }
    }

    if (trap.source == SOURCE_QUARANTINE && config.refusal_from_oldest >= 0) {
      uint64_t shown = result_shown ? result_first_at : cycle;
      uint64_t oldest = std::max(committed_at[top->o_cp_result_id & 31], last_result);
      note("access refused in quarantine reported %llu cycles after becoming oldest", (unsigned long long)(shown - oldest));
      if (shown - oldest > uint64_t(config.refusal_from_oldest))
        fail("access refused in quarantine reported %llu cycles after becoming oldest, above %d", (unsigned long long)(shown - oldest),
             config.refusal_from_oldest);
    }

    // a refusal happens while the port is in quarantine, so a port that left it at Q reports it by 16 cycles after
    // the later of Q and the instruction becoming oldest
    if (trap.source == SOURCE_QUARANTINE && !l2.quarantine() && l2.quarantine_ended_at) {
      uint64_t shown = result_shown ? result_first_at : cycle;
      uint64_t from = std::max({l2.quarantine_ended_at, committed_at[top->o_cp_result_id & 31], last_result});
      uint64_t after = shown > from ? shown - from : 0;
      note("access refused in quarantine reported %llu cycles after the later of the quarantine ending and becoming oldest",
           (unsigned long long)after);
      refusal_worst = std::max(refusal_worst, after);
      refusal_reports++;
    }
  };
  // triggers are armed one at a time, in the order listed
  std::vector<std::pair<uint64_t, const ProgramConfig::ApbTrigger*>> trigger_writes;
  auto trigger_event = [&](char channel, uint64_t addr) {
    for (auto& trigger : config.apb_triggers) {
      if (trigger.fired) continue;
      bool hit = trigger.channel == 'N' ? channel == 'W' && l2.writes_in_flight() >= trigger.count
                 : trigger.channel == 'S' ? channel == 'S'
                                          : trigger.channel == channel && trigger.addr == addr;
      if (!hit) break;
      trigger.fired = true;
      trigger_writes.push_back({cycle + trigger.delay, &trigger});
      break;
    }
  };
  auto trigger_start = [&]() {
    for (size_t i = 0; i < trigger_writes.size();) {
      if (trigger_writes[i].first > cycle) {
        i++;
        continue;
      }
      const auto& trigger = *trigger_writes[i].second;
      trigger_writes.erase(trigger_writes.begin() + i);
      note("harness writes %08x to register %03x", trigger.value, trigger.offset);
      RegisterAccess access;
      access.addr = trigger.offset;
      access.write = true;
      access.data = trigger.value;
      access.done = [offset = trigger.offset](uint32_t, bool error) {
        if (error) fail("harness register write %03x refused", offset);
        note("harness register write %03x done", offset);
      };
      apb.access(std::move(access));
    }
  };
  l2.on_address = trigger_event;
  sub.registers = [&](RegisterAccess access) {
    uint32_t word = access.addr & ~3u;
    if (!access.write && word >= APB_FLOG_INFO && word <= APB_FLOG_WRITTEN) {
      uint64_t asked = cycle;
      bool quiet = !core.waiting_on_vpu();
      auto done = std::move(access.done);
      access.done = [&flog, &core, word, asked, quiet, done](uint32_t data, bool error) {
        if (!error)
          flog.read(word, data, quiet && !core.waiting_on_vpu() && core.last_trap_cycle + 4 < asked);
        done(data, error);
      };
    }
    apb.access(std::move(access));
  };
  apb.on_write = [&](uint32_t addr, uint32_t data, uint8_t strb) {
    if (addr == APB_FLOG_INFO && (data & 1) && (strb & 1)) flog.clear();
    if (addr == APB_ERRCNT + 4 * ERRCNT_ILLEGAL) core.illegal_reported = 0;
    if (addr == APB_ERRCNT + 4 * ERRCNT_ECC_CORRECTED) corrected_base = ecc_corrected_reads();
    if (addr == APB_ERRCNT + 4 * ERRCNT_ECC_UNCORRECTED) uncorrected_base = ecc_uncorrected_reads();
    if (addr == APB_ERRCNT + 4 * ERRCNT_SUBORDINATE) sub.slverr_responses = 0;
    if (addr == APB_WDOG_BUDGET) core.wdog_budget = apb.wdog_budget;
    if (addr == APB_AXI_TIMEOUT) core.axi_timeout = apb.axi_timeout;
    if (addr == APB_WCL + 12) detection_since_clear = 0;
  };

  while (true) {
    bool in_reset = reset_left > 0;
    top->i_rst_n = !in_reset;
    if (in_reset) flog.clear();

    // inputs for this cycle
    core.drive(top.get(), in_reset);
    l2.drive(top.get(), in_reset);
    sub.drive(top.get(), in_reset);
    apb.drive(top.get(), in_reset);

    // transfers offered in reset, from the first clock edge in reset on; any that is taken shows up later as a
    // stray response, a changed TCM word or a register away from its reset value
    if (in_reset && reset_edges > 0 && config.reset_noise) {
      top->i_cp_issue_valid = 1;
      top->i_cp_commit_valid = 1;
      top->i_cp_result_ready = 1;
      top->i_saxi_awvalid = 1;
      top->i_saxi_awaddr = TCM_BASE + (rng.next() & 0x17ff8);
      top->i_saxi_awlen = rng.next() & 3;
      top->i_saxi_awsize = 3;
      top->i_saxi_awburst = 1;
      top->i_saxi_wvalid = 1;
      top->i_saxi_wdata = rng.next();
      top->i_saxi_wstrb = 0xff;
      top->i_saxi_wlast = rng.next() & 1;
      top->i_saxi_arvalid = 1;
      top->i_saxi_araddr = TCM_BASE + (rng.next() & 0x17ff8);
      top->i_saxi_bready = 1;
      top->i_saxi_rready = 1;
      top->i_maxi_arready = 1;
      top->i_maxi_awready = 1;
      top->i_maxi_wready = 1;
      top->i_maxi_rvalid = 1;
      top->i_maxi_rid = 0;
      top->i_maxi_rresp = rng.next() & 3;
      top->i_maxi_rlast = 1;
      top->i_maxi_bvalid = 1;
      top->i_maxi_bid = 0;
      top->i_maxi_bresp = rng.next() & 3;
      top->i_apb_psel = 1;
      top->i_apb_penable = rng.next() & 1;
      top->i_apb_pwrite = 1;
      top->i_apb_paddr = 0x004 + 4 * (rng.next() % 6);
      top->i_apb_pwdata = uint32_t(rng.next());
      top->i_apb_pstrb = 0xf;
    }
    top->i_clk = 0;
    top->eval();
    core.settle(top.get());
    context->timeInc(1);

    // transfers of this cycle; outputs are checked for reset values from the first clock edge in reset
    reset_settled = reset_edges > 0;
    core.sample(top.get(), in_reset);
    store_watch.sample(top.get(), in_reset);
    bound_log.sample(top.get(), in_reset);
    l2.posted_setting = apb.ctrl & CTRL_POSTED_WRITES;
    l2.sample(top.get(), in_reset);
    for (auto& byte : l2.posted_bytes) reference.write8(byte.addr, byte.data);
    l2.posted_bytes.clear();
    sub.sample(top.get(), in_reset);
    apb.sample(top.get(), in_reset);
    if (top->o_irq_error && !irq_last) irq_edges++;
    if (!in_reset) {
      if (top->i_cp_issue_valid && top->o_cp_issue_ready && (top->i_cp_issue_insn & 0x7f) == 0x27) trigger_event('S', 0);
      trigger_start();
      bool commit = top->i_cp_commit_valid, kill = commit && top->i_cp_commit_kill;
      if (kill && !top->o_cp_issue_ready) events["kill_full"]++;
      if (commit && !kill && !top->o_cp_issue_ready) events["commit_full"]++;
      if (kill && top->i_cp_issue_valid && top->o_cp_issue_ready) events["issue_kill"]++;
      if (top->i_cp_issue_valid && !top->o_cp_issue_ready) events["offer_full"]++;
      if (top->o_cp_result_valid && top->o_cp_result_exc && !top->i_cp_result_ready) events["trap_held"]++;
    }

    // watchdog timing from the ports: an instruction is oldest once committed and every older result is taken
    if (!in_reset) {
      if (top->i_cp_commit_valid && !top->i_cp_commit_kill) committed_at[top->i_cp_commit_id & 31] = cycle;
      if (top->o_cp_result_valid && top->o_cp_result_exc && !result_shown &&
          (top->o_cp_result_cause == 5 || top->o_cp_result_cause == 7)) {
        uint64_t oldest = std::max(committed_at[top->o_cp_result_id & 31], last_result);
        int64_t over = int64_t(cycle - oldest) - int64_t(apb.wdog_budget);
        note("access fault %llu cycles after becoming oldest, budget %u", (unsigned long long)(cycle - oldest), apb.wdog_budget);
        if (access_faults < config.watchdog) {
          if (!access_faults || over > worst_over) worst_over = over;
          if (!access_faults || over < best_over) best_over = over;
        }
        access_faults++;
      }
      // an AXI error is detected at its response handshake, which the harness sees at the port, and a refusal
      // in quarantine where the design takes the access, which its watcher reports
      uint64_t detected = l2.first_error_at;
      if (l2.first_refusal_at && (!detected || l2.first_refusal_at < detected)) detected = l2.first_refusal_at;
      if (top->o_cp_result_valid && top->o_cp_result_exc && !result_shown && detected &&
          (top->o_cp_result_cause == 5 || top->o_cp_result_cause == 7)) {
        uint64_t oldest = std::max(committed_at[top->o_cp_result_id & 31], last_result);
        uint64_t latency = cycle - std::max(oldest, detected);
        note("AXI fault reported %llu cycles after its error response or refusal, or becoming oldest", (unsigned long long)latency);
        axi_fault_worst = std::max(axi_fault_worst, latency);
        axi_fault_reports++;
      }
      // a double-bit error is timed from the last macro read that returned one, so a younger access's read
      // can only shorten the figure
      if (ecc_uncorrected_reads() != dbe_reads_seen) {
        dbe_reads_seen = ecc_uncorrected_reads();
        last_dbe_read_at = cycle;
      }
      if (top->o_cp_result_valid && top->o_cp_result_exc && !result_shown && last_dbe_read_at > last_result &&
          in_tcm(top->o_cp_result_tval) && (top->o_cp_result_cause == 5 || top->o_cp_result_cause == 7)) {
        uint64_t oldest = std::max(committed_at[top->o_cp_result_id & 31], last_result);
        uint64_t latency = cycle - std::max(oldest, last_dbe_read_at);
        note("TCM fault reported %llu cycles after the error was read or the instruction became oldest", (unsigned long long)latency);
        dbe_fault_worst = std::max(dbe_fault_worst, latency);
        dbe_fault_reports++;
      }
      // an illegal instruction is known at decode, before it can become oldest
      if (top->o_cp_result_valid && top->o_cp_result_exc && !result_shown && top->o_cp_result_cause == 2) {
        uint64_t latency = cycle - std::max(committed_at[top->o_cp_result_id & 31], last_result);
        illegal_worst = std::max(illegal_worst, latency);
        illegal_reports++;
      }
      if (top->o_cp_result_valid && top->i_cp_result_ready) l2.first_error_at = l2.first_refusal_at = 0;
      if (top->o_cp_result_valid && !result_shown) result_first_at = cycle;
      result_shown = top->o_cp_result_valid && !top->i_cp_result_ready;
      if (top->o_cp_result_valid && top->i_cp_result_ready && top->o_cp_result_exc) {
        l2.close_error();
        l2.clear_detections();
      }
      if (top->o_cp_result_valid && top->i_cp_result_ready) last_result = cycle;
    } else {
      result_shown = false;
    }
    irq_last = top->o_irq_error;

    top->i_clk = 1;
    top->eval();
    context->timeInc(1);
    core.step(in_reset);
    if (in_reset) {
      corrected_base = ecc_corrected_reads();
      uncorrected_base = ecc_uncorrected_reads();
    }

    // A store still in flight at the reset may have written some of its TCM words, which the specification
    // leaves open, so the model takes the TCM as the design keeps it once the last write has landed
    if (in_reset && reset_left == 1 && reset_taken) {
      for (auto& range : core.check_ranges)
        for (uint64_t addr = range.first & ~7ull; addr < range.first + range.second; addr += 8) {
          uint64_t word = 0;
          if (!tcm_backdoor().read(addr - TCM_BASE, word)) continue;
          for (unsigned i = 0; i < 8; i++) reference.write8(addr + i, uint8_t(word >> (8 * i)));
        }
    }

    // the last reset cycle: the second program's first instruction is offered in the first cycle after reset
    if (in_reset && reset_left == 1 && started && !second_started && !options.then_elf.empty()) {
      second_started = true;
      core.start(second, false);
      if (!second_config.checks.empty()) core.check_ranges = second_config.checks;
      core.prime();
      apb.read(0x000, 0x414C5901);
      SubTransfer probe;
      probe.addr = TCM_BASE + 0x1C000;
      probe.data = {0};
      probe.strb = {0};
      probe.expect = {0};
      sub.push(probe);
    }
    reset_edges = in_reset ? reset_edges + 1 : 0;
    if (reset_left) reset_left--;
    cycle++;

    if (!preload_done && learned_at && cycle >= learned_at) {
      std::string reason;
      if (!tcm_backdoor().learn(reason)) {
        fail("%s", reason.c_str());
        break;
      }
      tcm_backdoor().load(tcm_image);
      preload_done = true;
      sub.traffic = traffic_wanted;
    }
    if (!started && preload_done && sub.idle() && apb.idle()) {
      started = true;
      start_cycle = cycle;
      core.start(first);
      note("program start");
    }

    // reset under traffic, with the bus models reset together with the design
    bool reset_due = options.reset_at && started && !reset_taken && cycle >= start_cycle + options.reset_at;
    if (reset_due && config.reset_on_trap) reset_due = top->o_cp_result_valid && top->o_cp_result_exc;
    if (reset_due) {
      reset_taken = true;
      if (top->o_cp_result_valid && top->o_cp_result_exc) events["reset_trap_held"]++;
      if (!top->o_cp_issue_ready) events["reset_buffer_full"]++;
      reset_left = rng.range(3, 10);
      l2.reset();
      sub.reset();
      apb.reset();
      core.vpu_reset();
      core.wdog_budget = WDOG_BUDGET_RESET;
      core.axi_timeout = AXI_TIMEOUT_RESET;
      store_watch.reset();
      reference.reset();
      detection_since_clear = 0;
      ecc_clear();
      reference.clear_ecc_errors();
      for (uint64_t page : memory.page_numbers())
        for (uint64_t addr = page * SparseMemory::PAGE; addr < (page + 1) * SparseMemory::PAGE; addr++)
          reference.write8(addr, memory.read8(addr));
      note("reset asserted for %llu cycles", (unsigned long long)reset_left);
    }

    bool waiting_for_second = !options.then_elf.empty() && !second_started;
    if (core.done() && !waiting_for_second && !status_queued) {
      // background traffic stops first, so no TCM read is still on its way to the counters
      sub.traffic = false;
      if (!sub.idle() || !apb.idle() || !quiet_since) quiet_since = cycle;
      if (cycle - quiet_since >= 32) {
        status_queued = true;
        corrected_seen = ecc_corrected_reads() - corrected_base;
        uncorrected_seen = ecc_uncorrected_reads() - uncorrected_base;
        sub_errors = sub.slverr_responses;
        for (unsigned k = 0; k < ERRCNT_CAUSES; k++)
          apb.read(APB_ERRCNT + 4 * k, [&errcnt, k](uint32_t value) { errcnt[k] = value; });
        for (unsigned k = 0; k < 4; k++) apb.read(APB_WCL + 4 * k, [&worst, k](uint32_t value) { worst[k] = value; });

        // the fault log's cause and source are visible only here, so the coverage run counts them from this read
        apb.read(APB_FLOG_INFO, [&flog](uint32_t value) { flog.read(APB_FLOG_INFO, value, true); });
      }
    }
    if (core.done() && !waiting_for_second && status_queued && apb.idle()) break;
    if (core.done() && waiting_for_second) {
      fail("first program ended before the reset point");
      break;
    }
    if (sub.hung) {
      fail("watchdog: subordinate port hung");
      break;
    }
    if (cycle >= options.max_cycles) {
      fail("watchdog: %llu cycles reached", (unsigned long long)options.max_cycles);
      break;
    }
    if (started && core.waiting_on_vpu() && cycle - core.last_progress() > options.stall_cycles) {
      fail("watchdog: no coprocessor transfer for %llu cycles", (unsigned long long)options.stall_cycles);
      break;
    }
  }

  if (core.done() && core.exit_code() != 1)
    fail("program reported failure code %llu", (unsigned long long)(core.exit_code() >> 1));
  if (apb.done == 0) fail("no APB transfer completed");
  if (config.watchdog) {
    // the count starts no earlier than the harness sees the instruction become oldest, so an abort below the budget is early
    if (access_faults < config.watchdog) {
      fail("%llu access faults, expected at least %u watchdog aborts", (unsigned long long)access_faults, config.watchdog);
    } else {
      std::printf("watchdog bound: worst %lld cycles over budget\n", (long long)worst_over);
      if (worst_over > WATCHDOG_SLACK) fail("watchdog abort %lld cycles over budget, above %u", (long long)worst_over, WATCHDOG_SLACK);
      if (best_over < 0) fail("watchdog abort %lld cycles before the budget ran out", (long long)-best_over);
    }
  }
  if (config.min_reads || config.min_writes) {
    std::printf("axi in flight: at most %u reads and %u writes\n", l2.max_reads, l2.max_writes);
    if (l2.max_reads < config.min_reads) fail("at most %u AXI reads in flight, expected %u", l2.max_reads, config.min_reads);
    if (l2.max_writes < config.min_writes) fail("at most %u AXI writes in flight, expected %u", l2.max_writes, config.min_writes);
  }
  events["bad_commit"] = core.bad_commits;
  if (!config.witness.empty()) {
    std::printf("port events:");
    for (auto& [name, count] : events) std::printf(" %s %llu", name.c_str(), (unsigned long long)count);
    std::printf("\n");
  }
  for (auto& [name, count] : config.witness) {
    auto it = events.find(name);
    if (it == events.end())
      fail("unknown witness %s", name.c_str());
    else if (it->second < count)
      fail("port event %s seen %llu times, expected at least %llu", name.c_str(), (unsigned long long)it->second,
           (unsigned long long)count);
  }
  if (core.done()) l2.check_expected_left();
  if (sub.armed_left()) fail("%zu subordinate transfers armed by the program never started", sub.armed_left());
  if (config.mirror_edge) {
    std::printf("pmp mirror: %llu vector memory issues in the first cycle after the setup time\n",
                (unsigned long long)core.mirror_issues_at_edge);
    if (core.mirror_issues_at_edge < config.mirror_edge)
      fail("%llu vector memory issues at the PMP setup edge, expected at least %u", (unsigned long long)core.mirror_issues_at_edge,
           config.mirror_edge);
  }
  if (axi_fault_reports) {
    std::printf("axi fault report latency: worst %llu cycles over %llu faults\n", (unsigned long long)axi_fault_worst,
                (unsigned long long)axi_fault_reports);
    if (config.axi_fault_latency && axi_fault_worst > FAULT_REPORT_LIMIT)
      fail("AXI fault reported %llu cycles after the later of its error response or refusal and becoming oldest, above %u",
           (unsigned long long)axi_fault_worst, FAULT_REPORT_LIMIT);
  }
  if (config.fault_detection || config.check_fault_from_oldest) {
    std::printf("fault detection: worst %llu cycles over %llu faults\n", (unsigned long long)detection_worst,
                (unsigned long long)detection_reports);
    if (!detection_reports) fail("no fault timed from its detection");
  }
  for (auto& trigger : config.apb_triggers)
    if (!trigger.fired) fail("apb_on trigger at %c %#llx count %u never fired", trigger.channel, (unsigned long long)trigger.addr, trigger.count);
  if (config.max_writes >= 0 && l2.max_writes > unsigned(config.max_writes))
    fail("%u AXI writes in flight, at most %d allowed", l2.max_writes, config.max_writes);
  if (refusal_reports) {
    std::printf("quarantine refusal report: worst %llu cycles after the later of the port leaving quarantine and becoming oldest, over %llu reports\n",
                (unsigned long long)refusal_worst, (unsigned long long)refusal_reports);
    if (refusal_worst > FAULT_REPORT_LIMIT)
      fail("access refused in quarantine reported %llu cycles after the later of the port leaving quarantine and becoming oldest, above %u",
           (unsigned long long)refusal_worst, FAULT_REPORT_LIMIT);
  }
  if (illegal_reports) {
    std::printf("illegal instruction report latency: worst %llu cycles over %llu faults\n", (unsigned long long)illegal_worst,
                (unsigned long long)illegal_reports);
    if (illegal_worst > FAULT_REPORT_LIMIT)
      fail("illegal instruction reported %llu cycles after it became oldest, above %u", (unsigned long long)illegal_worst,
           FAULT_REPORT_LIMIT);
  }
  if (dbe_fault_reports) {
    std::printf("tcm fault report latency: worst %llu cycles over %llu faults, from the macro read of the error\n",
                (unsigned long long)dbe_fault_worst, (unsigned long long)dbe_fault_reports);
    if (config.tcm_fault_latency && dbe_fault_worst > FAULT_REPORT_LIMIT)
      fail("double-bit error reported %llu cycles after the later of its macro read and becoming oldest, above %u",
           (unsigned long long)dbe_fault_worst, FAULT_REPORT_LIMIT);
  }
  if (l2.posted_bursts) std::printf("posted writes: %llu bursts performed behind a failed one\n", (unsigned long long)l2.posted_bursts);
  if (apb.irq_checks) std::printf("interrupt level checked at %llu IRQ_STATUS reads\n", (unsigned long long)apb.irq_checks);
  if (flog.checked || flog.skipped)
    std::printf("fault log compared with the model at %llu reads, %llu program reads left out because a vector instruction was in flight\n",
                (unsigned long long)flog.checked, (unsigned long long)flog.skipped);

  // worst-case latencies and error counters
  if (status_queued && apb.idle()) {
    std::printf("worst gather %u cycles, worst scatter %u cycles, worst subordinate slot wait %u cycles\n", worst[0], worst[1],
                worst[2]);
    std::printf("worst fault report latency: %u cycles\n", worst[3]);
    if (worst[3] > FAULT_REPORT_LIMIT)
      fail("worst fault report latency %u cycles, above %u", worst[3], FAULT_REPORT_LIMIT);
    if ((config.fault_detection || config.check_fault_from_oldest) && worst[3] < detection_since_clear)
      fail("WCL_FAULT %u, below the %llu cycles from detection to result message seen since it was last cleared", worst[3],
           (unsigned long long)detection_since_clear);
    std::printf("error counters:");
    for (unsigned k = 0; k < ERRCNT_CAUSES; k++) std::printf(" %s %u", ERRCNT_NAMES[k], errcnt[k]);
    std::printf("\n");
    if (errcnt[ERRCNT_ILLEGAL] != core.illegal_reported)
      fail("ERRCNT illegal %u, illegal-instruction exceptions reported %llu", errcnt[ERRCNT_ILLEGAL],
           (unsigned long long)core.illegal_reported);
    if (errcnt[ERRCNT_ECC_CORRECTED] != std::min<uint64_t>(corrected_seen, UINT32_MAX))
      fail("ERRCNT ECC corrected %u, TCM reads of single-bit errors %llu", errcnt[ERRCNT_ECC_CORRECTED],
           (unsigned long long)corrected_seen);
    if (errcnt[ERRCNT_ECC_UNCORRECTED] != std::min<uint64_t>(uncorrected_seen, UINT32_MAX))
      fail("ERRCNT ECC uncorrected %u, TCM reads of double-bit errors %llu", errcnt[ERRCNT_ECC_UNCORRECTED],
           (unsigned long long)uncorrected_seen);

    // whether a burst counts once or per beat is not specified, so only bounds are checked
    if ((errcnt[ERRCNT_SUBORDINATE] != 0) != (sub_errors != 0) || errcnt[ERRCNT_SUBORDINATE] > sub_errors)
      fail("ERRCNT subordinate %u, subordinate SLVERR beats %llu", errcnt[ERRCNT_SUBORDINATE], (unsigned long long)sub_errors);
  } else {
    fail("status registers not read at the end of the run");
  }

  store_watch.finish(options.saturate);
  if (core.done() && !sub.hung) sub.compare_scratch();
  if (sub.bursts_by_kind[0] + sub.bursts_by_kind[1] + sub.bursts_by_kind[2])
    std::printf("subordinate traffic: %llu INCR, %llu WRAP and %llu FIXED bursts, %llu of them narrow\n",
                (unsigned long long)sub.bursts_by_kind[1], (unsigned long long)sub.bursts_by_kind[2],
                (unsigned long long)sub.bursts_by_kind[0], (unsigned long long)sub.narrow_bursts);
  top->final();
  if (log) std::fclose(log);
  std::printf(
      "cycles %llu, instructions %llu, vector issued %llu (killed on purpose %llu, re-issued after kill %llu), results %llu, "
      "traps %llu, dumps %llu, axi max reads %u writes %u, subordinate transfers %llu worst %llu cycles, "
      "ecc reads %llu, irq edges %llu, worst exception result latency %llu cycles\n",
      (unsigned long long)cycle, (unsigned long long)core.instructions, (unsigned long long)core.vector_issued,
      (unsigned long long)core.junk_issued, (unsigned long long)core.rekills, (unsigned long long)core.results,
      (unsigned long long)core.traps, (unsigned long long)core.dumps, l2.max_reads, l2.max_writes,
      (unsigned long long)sub.transfers_done, (unsigned long long)sub.worst_wait, (unsigned long long)ecc_reads(),
      (unsigned long long)irq_edges, (unsigned long long)core.fault_latency_worst);
  int failures = failure_count();
  std::printf("%s %s (%d failure%s)\n", failures ? "FAIL" : "PASS", options.elf.c_str(), failures, failures == 1 ? "" : "s");
  return failures ? 1 : 0;
}
