#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>

#include "Valy_csr.h"
#include "verilated.h"

namespace {

constexpr uint32_t REG_ID = 0x000;
constexpr uint32_t REG_IRQ_STATUS = 0x00C;
constexpr uint32_t REG_ERRCNT_SUB = 0x068;
constexpr uint32_t REG_ERRCNT_SLVERR = 0x058;
constexpr uint32_t REG_CYCLE_LO = 0x0C0;
constexpr uint32_t REG_CYCLE_HI = 0x0C4;
constexpr uint32_t REG_FMA_LO = 0x0C8;
constexpr uint32_t REG_FMA_HI = 0x0CC;
constexpr uint32_t REG_RETIRED_LO = 0x0D0;
constexpr uint32_t REG_RETIRED_HI = 0x0D4;

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Valy_csr> dut;
int failures = 0;

void tick() {
  dut->i_clk = 0;
  dut->eval();
  dut->i_clk = 1;
  dut->eval();
}

uint32_t apb_read(uint32_t addr) {
  dut->i_apb_psel = 1;
  dut->i_apb_penable = 0;
  dut->i_apb_pwrite = 0;
  dut->i_apb_paddr = addr;
  dut->i_apb_pstrb = 0;
  tick();
  dut->i_apb_penable = 1;
  dut->i_clk = 0;
  dut->eval();
  if (!dut->o_apb_pready) {
    std::printf("  FAIL PREADY low in the access phase reading 0x%03x\n", addr);
    failures++;
  }
  for (int waited = 0; !dut->o_apb_pready && waited < 4; waited++) {
    tick();
    dut->i_clk = 0;
    dut->eval();
  }
  uint32_t data = dut->o_apb_prdata;
  tick();
  dut->i_apb_psel = 0;
  dut->i_apb_penable = 0;
  return data;
}

void expect(const char* what, uint32_t addr, uint64_t low, uint64_t high) {
  uint32_t data = apb_read(addr);
  if (data < low || data > high) {
    std::printf("  FAIL %s: 0x%03x read 0x%08x, expected 0x%08llx..0x%08llx\n", what, addr, data,
                static_cast<unsigned long long>(low), static_cast<unsigned long long>(high));
    failures++;
  }
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t cycles = (1ULL << 32) + 1000;
  const char* count = context->commandArgsPlusMatch("cycles=");
  if (count[0]) cycles = std::strtoull(count + 8, nullptr, 0);

  dut = std::make_unique<Valy_csr>(context.get());
  dut->i_rst_n = 0;
  dut->i_idle = 1;
  dut->i_store_drained = 1;
  for (int i = 0; i < 3; i++) tick();
  dut->i_rst_n = 1;

  // every counter and one error counter advance in every cycle
  dut->i_sub_error = 1;
  dut->i_fma_busy = 1;
  dut->i_result_fire = 1;
  for (uint64_t i = 0; i < cycles; i++) tick();
  dut->i_sub_error = 0;
  dut->i_fma_busy = 0;
  dut->i_result_fire = 0;

  // the high halves read what the last CYCLE_LO read captured, here nothing yet
  expect("ID", REG_ID, 0x414C5901, 0x414C5901);
  expect("CYCLE_HI before a CYCLE_LO read", REG_CYCLE_HI, 0, 0);
  expect("FMA_BUSY_HI before a CYCLE_LO read", REG_FMA_HI, 0, 0);
  expect("RETIRED_HI before a CYCLE_LO read", REG_RETIRED_HI, 0, 0);
  expect("ERRCNT[10] saturated", REG_ERRCNT_SUB, 0xFFFFFFFF, 0xFFFFFFFF);
  expect("ERRCNT[6] untouched", REG_ERRCNT_SLVERR, 0, 0);
  expect("IRQ_STATUS.SUB_ERROR", REG_IRQ_STATUS, 0x20, 0x20);

  // the counters passed 2^32 a little over 1000 cycles ago
  uint64_t elapsed = cycles + 16;
  uint64_t low = (elapsed & 0xFFFFFFFFULL);
  expect("CYCLE_LO", REG_CYCLE_LO, low - 4, low + 20);
  expect("CYCLE_HI after the CYCLE_LO read", REG_CYCLE_HI, elapsed >> 32, elapsed >> 32);
  expect("FMA_BUSY_LO", REG_FMA_LO, (cycles & 0xFFFFFFFFULL) - 4, (cycles & 0xFFFFFFFFULL) + 4);
  expect("FMA_BUSY_HI after the CYCLE_LO read", REG_FMA_HI, cycles >> 32, cycles >> 32);
  expect("RETIRED_LO", REG_RETIRED_LO, (cycles & 0xFFFFFFFFULL) - 4,
         (cycles & 0xFFFFFFFFULL) + 4);
  expect("RETIRED_HI after the CYCLE_LO read", REG_RETIRED_HI, cycles >> 32, cycles >> 32);

  std::printf("%s csr_long (%llu cycles)\n", failures ? "FAIL" : "PASS",
              static_cast<unsigned long long>(cycles));
  std::printf("%d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  dut->final();
  return failures ? 1 : 0;
}
