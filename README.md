# Alytus-VPU

Alytus-VPU is a RISC-V vector coprocessor for an RV64 scalar core: RVV 1.0 with
VLEN 512 and ELEN 64, four 64-bit lanes, a 16-entry out-of-order window with
in-order retire and precise traps, and 128 KiB of eight-bank SECDED tightly coupled
memory. It is written in SystemVerilog for ASAP7 at 384 MHz.

```
               coprocessor port (issue, commit, result, store drained)
                                   |
                           +---------------+
                           | aly_dispatch  |  buffer, decode, legality, vset, CSRs
                           +---------------+
                                   |
   +------------------------ aly_window ------------------------+
   | 16 entries, scoreboard, issue sequencers, barrier, retire   |
   +-------------------------------------------------------------+
      |            |             |               |          |
  aly_alu x4   aly_mul x4    aly_fpu x4      aly_perm    aly_lsu (agu, ldu, stu)
      |            |             |               |          |        |
      +------------+-----+-------+---------------+----------+        |
                         |                                           |
                     aly_vrf (32 x 512, 3R 2W per lane)     aly_tcm  8 x 16 KiB  <- AXI4 subordinate (64-bit)
                                                           aly_axi  AXI4 manager (128-bit)
                                                           aly_csr  APB4 registers, irq
```

The port and register specification is in `doc/interface.rst`, the architecture in
`doc/architecture.rst`, the memory ordering rules in `doc/memory_ordering.rst` and
the review record in `doc/design_review.rst`. Software includes
`sw/include/aly_vpu_regs.h` for the register map. The tools used for each step are listed
in `tools/README.rst`.

## Status

This build integrates every unit: dispatch, the window, the register file, the
integer ALU, the multiplier and divider, the FPU with its reduction adder, the
permutation unit, the memory pipeline with the TCM, the AXI manager and the APB
registers. Everything that is missing or short of its target is in the
known-issues list below.

## Running

```
make ci          # lint, test, elab and mutants: the command CI runs (.ci/run)
make test        # unit testbenches, model self-tests, top-level programs, bound harness
make lint        # Verilator -Wall and slang
make elab        # elaboration check for latches, loops and driver faults
make mutants     # the planted faults of dv/mutants/mutants.tsv against their tests
make synth       # whole-design synthesis and timing at the slow corner
make test-bound  # indexed-access latency per class against ceil(8n/7) + 20
make test-matvec # FMA utilization of the 64x64 FP64 matrix-vector product
make formal-bank # bank arbiter proofs (outside CI)
make model       # Murphi models of the memory ordering rules (outside CI)
make spike-check # top-level programs compared with Spike (outside CI)
```

The top-level testbench needs `gcc-riscv64-unknown-elf` and `device-tree-compiler`
from Debian and the `spike` package from PyPI; `.ci/run` installs them. The Spike
build served by PyPI has no `--varch` option, so it runs with
`--isa=rv64gcv_zvl512b` for VLEN 512.

Unit testbenches exist for dispatch, the window, the register file, the ALU, the
multiplier, the FPU (with separate FMA and reduction-adder checks against the
project's exact software FP and Berkeley SoftFloat vectors), the permutation unit,
the memory pipeline, the bank arbiter, the TCM, the AXI manager and the APB
registers. The top-level harness (`dv/tb`) runs RV64 programs from `dv/tests/cases`
and the generator `dv/gen` on a scalar core model and compares every committed
vector register write, memory write and result message with the reference model in
`dv/model`. Programs reach the APB registers through the harness at `TB_APB`
(`dv/tests/cases/tb.inc`). A checker bound to the TCM's request ports checks in
every run that each store element is written exactly once, and in element order
for ordered scatters.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Clock, whole design at the ASAP7 slow corner (synthesis estimate with wires, clock tree and port buffers, before placement) | 2.60 ns | 2.618 ns estimated (missed by 18 ps) | `make synth` |
| Cells and area after synthesis | | 949,488 cells (108,864 registers), 158,493 um2 | `make synth` |
| Fault report, worst cycles after the later of becoming oldest and detection | 16 | 3 cycles (WCL_FAULT, worst over the run) | `make test-top` |
| Watchdog abort, worst cycles over the budget, hung AXI target | 32 | 23 cycles | `make test-top` |
| AXI transactions in flight | 8 reads, 8 writes | 8 reads, 8 writes (`axi_backpressure.S`) | `make test-top` |
| Matrix-vector product, FMA lanes busy from first load to last commit | 85% | 84.5% (FMA_BUSY 1024 of 1212 cycles) (missed) | `make test-matvec` |
| Indexed access wholly in TCM, cycles from issue | ceil(8n/7) + 20 | 81 of 1296 classes met, worst per class printed (targets missed below) | `make test-bound` |
| Top-level programs | | 85 passed, 0 failed, 1 known failure (`matvec_fp64`) | `make test-top` |
| Planted faults killed by their unit tests | | 25 of 29 killed, 2 proved equivalent by eqy (`dv/mutants/equivalent.tsv`), 2 waived with their reasons (`dv/mutants/waivers.tsv`) | `make mutants` |

## Known issues

Features not built yet:

- Segment loads request once per field, not once per 64-bit word a segment touches
  (segment stores go by word). `make test-lsu-segload` fails on it.
- The window sends every memory op of an instruction even when none of its
  elements is active. The address generator passes such an op in one cycle, but a
  sparse gather or scatter still misses its bound (`make test-lsu-sparse` fails on
  it).
- A load reports checked only together with its completion, after its last register
  write, not once its reads have returned without error. The next load's data then
  waits behind the write barrier and fills the hold buffer, so consecutive
  unit-stride loads take about 18 cycles for 16 EGs (`make test-lsu-stream` fails on
  it), which keeps the matrix-vector product below its target.
- AXI bursts cover at most one element group (four words, up to three 128-bit beats),
  not a whole unit-stride run, and bytes of inactive elements inside an active word
  are read.
- Coverage, place and route, equivalence and the gate-level test are not run yet.
  The bank arbiter's bounded proof passes at depth 9, and its unbounded proof was
  undecided when stopped (`make formal-bank`, outside CI). The simulator builds the
  same harness in its Verilator-compatible mode, but that build is not part of CI.
- `make spike-check` runs outside CI, because it runs every top-level program a
  second time (about 17 minutes for the permutation and FP edge programs on 2 cores).

Targets missed:

- Clock: the whole design misses 2.60 ns by 18 ps in synthesis's layout estimate
  (`make synth`), after two rounds of fixes. Worst setup slack per unit by ideal
  clocks before buffer repair: FPU -0.75 ns (convert result), address generator
  -0.71 ns (stage 2 register), ALU -0.69 ns (element-width decode fan-out), bank
  queues -0.66 ns, memory-pipeline fault selection -0.57 ns, permutation unit
  -0.54 ns, register file -0.41 ns, window -0.37 ns, dispatch -0.37 ns.
- Gather and scatter bound, ceil(8n/7) + 20 cycles (`make test-bound`): full-mask
  single-field gathers and 64-bit scatters meet it with 0 to 4 cycles to spare.
  Narrow scatters take about 5.3 cycles per element for every index pattern (2721
  cycles for 512 SEW-8 elements against 606), beyond even the ceil(16n/7) + 20 that
  one-port macros allow. Segment gathers miss because loads request once per field
  (vluxseg8ei8 with 64 segments at one stride: 615 cycles against 94), 64-bit segment
  scatters miss by up to 68 cycles (98 against 30 for eight fields), and a gather or
  scatter with only its last element active takes 34 or 35 cycles against 22.
- Matrix-vector FMA utilization: 84.5% against 85% (`make test-matvec`), after two
  attempts (a deeper hold buffer, which changed nothing, and the address generator's
  first op set up in advance). The load's late checked report above is the cause.

Known failing tests (they stay in the suite and do not fail CI):

- `matvec_fp64` (`dv/tests/known_failures.txt`), FMA utilization below 85%.
- `make test-lsu-segload`, `make test-lsu-sparse` and `make test-lsu-stream`, run by
  `make test` as known failures (`KNOWN_UNIT_FAILS` in the Makefile).
- 1215 classes of `make test-bound`, listed in `dv/tests/bound_known.txt`.

Weaknesses found while building:

- The window's read-port placement can leave ports idle for a cycle when an older
  unit stalls after placement.
- Partial-word stores of one instruction go one at a time (about 5 cycles each),
  because each must know it cannot fault before the next is written.
- All ordered scatters share one element sequence, so a later ordered scatter also
  waits for the elements of an earlier one.
- FP reductions add one element per round trip through the FPU's adder, up to about
  35 cycles per element (4,441 cycles for a vfwredosum of 128 elements in
  `perm_reduce_fp.S`).
- The TCM's request ports carry no element number, so the store checker finds
  elements by address and value, and checks element order at the bank grant.
- aly_agu, aly_lsu and aly_window are past 600 lines; the segment walk of the
  address generator should move into a module of its own.
