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

This build integrates dispatch, the window, the register file, the integer ALU, the
multiplier and divider, the FPU, the memory pipeline with the TCM, the AXI manager
and the APB registers. The permutation unit is built and passes its own testbench,
but the window does not yet drive it, so its instructions trap as illegal
instructions in this build. Everything that is missing or short of its target is in
the known-issues list below.

## Running

```
make ci          # lint, test, elab and mutants: the command CI runs (.ci/run)
make test        # unit testbenches and the top-level programs
make lint        # Verilator -Wall and slang
make elab        # elaboration check for latches, loops and driver faults
make mutants     # the planted faults of dv/mutants/mutants.tsv against their tests
make synth       # whole-design synthesis and timing at the slow corner
make model       # Murphi models of the memory ordering rules (outside CI)
make spike-check # top-level programs compared with Spike
```

The top-level testbench needs `gcc-riscv64-unknown-elf` and `device-tree-compiler`
from Debian and the `spike` package from PyPI; `.ci/run` installs them. The Spike
build served by PyPI has no `--varch` option, so it runs with
`--isa=rv64gcv_zvl512b` for VLEN 512.

Unit testbenches exist for dispatch, the window, the register file, the ALU, the
multiplier, the FPU (with a separate FMA testbench against the project's exact
software FP and Berkeley SoftFloat vectors), the permutation unit, the memory
pipeline, the TCM, the AXI manager and the APB registers. The top-level harness
(`dv/tb`) runs RV64 programs from `dv/tests/cases` and the generator `dv/gen` on a
scalar core model and compares every committed vector register write, memory write
and result message with the reference model in `dv/model`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Clock, whole design at the ASAP7 slow corner (synthesis estimate with wires, clock tree and port buffers, before placement) | 2.60 ns | 2.86 ns (missed by 0.26 ns) | `make synth` |
| Cells and area after synthesis | | 725,595 cells (88,403 registers), 135,285 um2 | `make synth` |
| Fault report, worst cycles after the later of becoming oldest and detection | 16 | 3 cycles (WCL_FAULT, worst over the 50 programs) | `make test-top` |
| Top-level programs | | 50 passed, 0 failed (every class except the permutation unit's) | `make test-top` |
| Planted faults killed by their unit tests | | 27 of 28 killed, 1 waived with its reason in `dv/mutants/waivers.tsv` | `make mutants` |

## Known issues

Features not built yet:

- The window does not drive the permutation unit (`aly_perm`), so slides, gathers,
  compress, reductions, vcpop, vfirst, vmsbf/vmsif/vmsof, viota, vid and the scalar
  moves trap as illegal instructions. The unit passes its own testbench
  (`make test-perm`). Its FP reductions also need an FP adder port to the FPU.
- AXI bursts cover at most one element group (four words, up to three 128-bit beats),
  not a whole unit-stride run, and bytes of inactive elements inside an active word
  are read.
- Segment stores release field by field, so field 0 of a later segment can be written
  before an earlier field faults, and an aborted segment access restarts from its
  vstart and rewrites fields already written (they are counted in FLOG_WRITTEN).
- Indexed and segment accesses request once per element, not once per 64-bit word a
  segment touches. Masked-off elements are skipped only within an element group, so
  a sparse mask still walks every index group.
- Coverage, formal proofs, place and route, equivalence and the gate-level test are
  not run yet. The simulator builds the same harness in its Verilator-compatible mode,
  but that build is not part of CI.

Targets not measured or missed:

- Clock: the whole design misses 2.60 ns in synthesis (figure above, after two rounds
  of fixes). Worst setup slack per unit by ideal clocks (`make synth`): FPU -0.81 ns
  (FP32 FMA, stage 3 sum into the stage 4 normalization), memory pipeline -0.65 ns
  (address-generation stage 1 and the bank queues), APB registers -0.56 ns (64-bit
  cycle counter), TCM -0.49 ns (from the subordinate port's address input), register
  file -0.48 ns (the window's read request), window -0.44 ns, ALU -0.42 ns. The ALU,
  multiplier, FPU, register file, TCM and APB blocks each meet 2.60 ns when
  synthesized alone, and the memory pipeline alone misses by 0.61 ns; the
  whole-design figures add the paths between units and the port delays.
- Gather and scatter bound, ceil(8n/7) + 20 cycles: not measured. WCL_GATHER and
  WCL_SCATTER exist, but no bound harness runs yet. Narrow scatters (elements below
  64 bits in distinct words of one bank) cannot meet it with one-port macros and a
  64 + 8 bit word: each element costs a read and a write slot, about ceil(16n/7) + 20.
- Matrix-vector FMA utilization (85%): not measured yet.
- Watchdog bound (budget + 32 cycles): measured only in the memory pipeline's own
  testbench (`make test-lsu`, worst budget + 22 cycles with a never-responding AXI
  target), not yet at the top level. The bound holds only while the TCM gives the
  vector side 7 of every 8 cycles.

Known failing tests (they stay in the suite and are listed in
`dv/tests/known_failures.txt`):

None at present.

Weaknesses found while building:

- The window's read-port placement can leave ports idle for a cycle when an older
  unit stalls after placement.
- A segment is PMP-checked as one range on its first field, so a segment that
  straddles two granting regions faults, with tval at the field-0 address. ECC or
  AXI errors on later fields of a segment store are not precise.
- Ordered scatters keep element order within a word, not across banks.
- Partial-word stores of one instruction go one at a time (about 4 cycles each),
  because each must know it cannot fault before the next is written.
