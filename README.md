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

This build integrates every unit: dispatch, the window, the register file, the
integer ALU, the multiplier and divider, the FPU with its reduction adder, the
permutation unit, the memory pipeline with the TCM, the AXI manager and the APB
registers. Partial-word TCM stores are pipelined: reads of partial words run ahead
into per-bank held words, each store keeps a commit point, and consecutive elements
of a store that land in one word are merged before release. Ordered scatters write
up to four words a cycle as a run across banks, and a vector write that meets the
subordinate port's slot waits one cycle in the bank's write register instead of
losing its turn. Segment loads and stores request each 64-bit word a segment touches
once. Indexed accesses skip the chunks of an instruction that hold no active element.
Loads report checked at their last clean read. Everything that is missing or short
of its target is in the known-issues list below.

## Running

```
make ci           # lint, test, elab, coverage, formal and mutants: the command CI runs (.ci/run)
make test         # unit testbenches, model self-tests, top-level programs, quick bound run
make lint         # Verilator -Wall and slang
make elab         # elaboration check for latches, loops and driver faults
make coverage     # line and branch coverage per unit against 90%, and the test plan's cover points
make formal       # bounded proofs of the AXI manager, the bank queues and the store release
make mutants      # the planted faults of dv/mutants/mutants.tsv against their tests
make synth        # whole-design synthesis and timing at the slow corner
make pnr          # synthesis, place and route and equivalence of each unit (outside CI)
make gate-reset   # the synthesized whole-design netlist leaving reset from unknown register values
make gate-top     # one top-level program on the synthesized whole-design netlist (GATE_PROGRAM)
make test-bound   # indexed-access latency, every class at its largest n (make test-bound-full: every n)
make test-matvec  # FMA utilization of the 64x64 FP64 matrix-vector product
make test-fred    # cycles of the FP reductions
make regress      # generated programs compared with the reference model and Spike (outside CI)
make model        # Murphi models of the memory ordering rules (outside CI)
make spike-check  # top-level programs compared with Spike (outside CI)
```

The top-level testbench needs `gcc-riscv64-unknown-elf` and `device-tree-compiler`
from Debian and the `spike` package from PyPI; `.ci/run` installs them. The Spike
build served by PyPI has no `--varch` option, so it runs with
`--isa=rv64gcv_zvl512b` for VLEN 512.

`make ci` runs its steps side by side on all cores (`CI_CORES=N` changes that) and
prints the time of each. The unit testbenches are built once, with coverage
counters, and the coverage harness is built while the tests run.

Unit testbenches exist for dispatch, the window, the register file, the ALU, the
multiplier, the FPU (with separate FMA and reduction-adder checks against the
project's exact software FP and Berkeley SoftFloat vectors), the permutation unit,
the memory pipeline, the bank queues, the TCM, the AXI manager and the APB
registers. The top-level harness (`dv/tb`) runs RV64 programs from `dv/tests/cases`
and the generator `dv/gen` on a scalar core model and compares every committed
vector register write, memory write and result message with the reference model in
`dv/model`. `make test` runs these programs on the simulator's build of the harness,
and `make coverage` runs them again on a Verilator build with coverage counters. That
build keeps the RTL's loops as loops (`--unroll-count 8`), because unrolled, with a
counter in every copy, the harness was 450 MB of C++; as loops it is 57 MB. The
harness writes each program's TCM image into the SRAM macro models and compares the
TCM from them at every memory fault and at the end, with the check bits learned from
a few words that the design itself writes through the subordinate port, so a
program's cycles are its own (`smoke_unit_stride.S` takes 1,107 cycles, against
about 49,500 with the image loaded and read through the port). The vector registers
at the end of a program are still read through the subordinate port.
Programs reach the APB registers through the harness at `TB_APB`
(`dv/tests/cases/tb.inc`). A checker bound to the TCM's request ports checks in
every run that each store element is performed exactly once (a merged write performs
a run of consecutive elements in element order), and in element order for ordered
scatters.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Clock, whole design at the ASAP7 slow corner (synthesis estimate with wires, clock tree and port buffers, before placement) | 2.60 ns | 4.126 ns estimated (missed by 1,526 ps), 1,029,518 cells (120,151 registers), 167,197 um2, with aly_tcm kept as a module; the worst path runs inside the address generator from its unit-stride beat register through the slot logic into stage 2 (-2,496 ps by ideal clocks) | `make synth` |
| Units placed and routed alone at 2.60 ns, slow and fast corners | no negative slack, no DRC, every net routed, routed netlist equal to RTL | 8 units clean, 4 miss at the slow corner, aly_perm not routed (table below) | `make pnr` |
| Synthesized whole-design netlist from unknown register values | every control output known after reset | all 16 control outputs known after reset and for 16 idle cycles (1,029,518 cells) | `make gate-reset` |
| Synthesized whole-design netlist on the top-level harness | one program passes | `chain_alu.S` passes (7,233 cycles, 58 s) with the checks of an RTL run, the store check among them. Twelve more programs passed on the same harness build, run by `dv/tb/run_top.py` with its time limit raised: `mask_ops`, `widen_narrow`, `dbe_mid_load`, `axi_errors`, `stride_seg`, `scatter_narrow_patterns`, `fred_order`, `flush_restore`, `perm_gather`, `smoke_unit_stride`, `ecc_resume` and `fp_edge_fma` (30,213 cycles, 1,085 s) | `make gate-top` |
| Fault report, worst cycles after the later of becoming oldest and detection | 16 | 3 cycles (WCL_FAULT, worst over the run) | `make test-top` |
| Watchdog abort, worst cycles over the budget, hung AXI target | 32 | 29 cycles (worst over the run) | `make test-top` |
| AXI transactions in flight | 8 reads, 8 writes | 8 reads, 8 writes (`axi_backpressure.S`) | `make test-top` |
| Matrix-vector product, FMA lanes busy from first load to last commit | 85% | 94.2% (FMA_BUSY 1024 of 1087 cycles) | `make test-matvec` |
| Indexed access wholly in TCM, cycles from issue, every class at its largest n | ceil(8n/7) + 20 | 1264 of 1296 classes met at their largest n, the other 32 listed: 24 narrow scatters to one bank (below) and 8 SEW-32 segment scatters (worst 151 cycles at n 96 against 130) | `make test-bound` |
| Narrow scatters in distinct words of one bank (512 SEW-8 elements) | design figure ceil(16n/7) + 20 = 1191 | every such class meets it | `make test-bound` |
| FP sums, issue to retire, SEW 64 LMUL 8 vl 64 and SEW 32 LMUL 8 vl 128 | | vfredusum 329 and 649, vfredosum 331 and 645, vfredmin 28 and 28, vfredmax 30 and 24, vfwredusum 650 and vfwredosum 654 (SEW 32) cycles | `make test-fred` |
| Top-level programs | | 137 passed, 0 failed, no known failure, on the simulator's build; the coverage build last ran an earlier set of 123, all passing | `make test-top` |
| Generated programs against the reference model and Spike | | 1,020 of 1,020 run once (980 against the model and Spike, 40 of the ecc and axihang classes against the model only), on the build before the last harness fixes: 1,010 passed and 10 failed in the testbench, not the design (7 in the Spike comparison of a register whose elements were all masked off, 3 in the harness's check-bit probes); those 10 pass with the fixes. A later sample of 204 programs passed. About 6 s a program with Spike, 2,055 s on 3 jobs | `make regress` |
| Directed programs against Spike | | 80 of 123 compared, all agree; the other 43 are not run on Spike (ecc, axihang and axierr classes, reset pairs, programs that read harness counters) | `make spike-check` |
| Line and branch coverage, per unit | 90% | every unit at 90% or more of lines and branches except the permutation unit's branches (88.8%, 5 short) and the top level's (85.7%, 1 short); all units 97.9% of lines and 97.3% of branches. Merged from the top-level programs of one run on the coverage build and the unit testbenches of a second run of the same RTL | `make coverage` |
| Test plan cover points | every point hit | 80 of 80 hit in that merge | `make coverage` |
| Proofs | | AXI manager bounded at depth 20 (776 s), bank queues at depth 9 (471 s), store release at depth 9 (77 s), all passing, side by side with the other CI steps | `make formal` |
| Planted faults | every row killed or proved equivalent | 40 rows: 36 killed, 4 proved equivalent (rows 21, 37, 41 and 42), none live, 438 s with 4 jobs beside the other CI steps | `make mutants` |
| CI, `.ci/run` on 8 cores | 30 minutes | not measured end to end on this build. The full run before the last change took over 80 minutes, nearly all of it in the FPU testbench's coverage build (two 35 MB files at -Os); with the unit builds compiled file by file at -O1 the unit testbenches with counters took 1,530 s on a shared machine (the permutation unit last), the coverage harness 377 s, the top-level programs on it 580 s, lint 431 s and formal 777 s, side by side | `make ci` |

Units placed and routed alone (`make pnr`, worst slack in ps with wires from the global routes):

| Unit | Cells | Area um2 | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalence |
|---|---|---|---|---|---|---|---|---|---|
| aly_csr | 5,455 | 667 | 1158.9 | 16.5 | 1204.3 | 14.8 | 0 | 0 | proved |
| aly_axi | 5,164 | 635 | 124.0 | 10.4 | 300.7 | 23.0 | 0 | 0 | proved |
| aly_mul | 20,444 | 2,312 | 210.9 | 26.5 | 862.0 | 20.7 | 0 | 0 | proved |
| aly_dispatch | 7,179 | 864 | 335.1 | 24.7 | 404.0 | 20.5 | 0 | 0 | proved |
| aly_tcm_bank | 6,878 | 7,267 | 156.0 | 40.6 | 324.5 | 18.3 | 0 | 0 | proved |
| aly_alu_cluster | 29,344 | 2,570 | 724.6 | 16.2 | 1285.5 | 14.6 | 0 | 0 | proved |
| aly_fpu | 47,101 | 4,949 | 215.7 | 50.5 | 371.6 | 15.6 | 0 | 0 | proved |
| aly_vrf_lane | 37,577 | 4,117 | -18.1 | 29.1 | 212.2 | 26.8 | 0 | 0 | proved |
| aly_agu | 99,718 | 11,178 | 170.2 | 28.2 | 326.0 | 10.8 | 0 | 0 | proved |
| aly_stu | 39,741 | 4,445 | -381.7 | 20.4 | 48.5 | 19.7 | 0 | 0 | proved |
| aly_window | 111,247 | 12,062 | -195.4 | 41.6 | 133.8 | 14.1 | 0 | 0 | proved |
| aly_lsu | 355,761 | 39,890 | -189.7 | 30.4 | 197.5 | 10.2 | 0 | 0 | undecided in the synthesis step |

The whole design is about 1,030,000 cells, so it is placed and routed unit by unit
from one flow configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/aly_unit.sdc`). The constraints leave 40% of the cycle outside a unit on
each side of it and time the reset, whose buffer tree the layout builds. The ALU
stage holds no registers, so it is taken as aly_alu_cluster, the four lanes with
their operand and result registers. The store unit misses alone because its slowest
paths run from port to port (from the issue queue's fault records and the bank
queues' free counts to the store release), so the memory pipeline is also taken
together as aly_lsu. The address generator meets alone since its third stage. A
unit's output paths carry its clock insertion delay (230 to 385 ps), because the
register outside is taken on the ideal clock.
The TCM bank's die is sized by hand around its two macros, and the permutation
unit is placed at 25% utilization, because its crossbar is more wire than cells and
overflowed the global routes by about 17,000 at 50%. The window misses only on the
port-to-port path from i_v0 to o_rd, which keeps 20% of the cycle under these
constraints. aly_axi, aly_mul and aly_dispatch were routed before the pin-spacing
change and not rerun. aly_lsu is too large for one equivalence search, so it is
checked in two steps: the synthesized netlist against the RTL, and the routed
netlist against the synthesized one, register by register. The rows of aly_stu and
aly_lsu were routed before the store unit's AXI write tracking moved into its own
module, and the window's row before its one-hot head and order matrix. Each row's equivalence is
against the RTL it was synthesized from.

## Known issues

Features not built yet:

- AXI bursts cover at most one element group (four words, up to three 128-bit beats),
  not a whole unit-stride run, and bytes of inactive elements inside an active word
  are read.
- Only indexed accesses skip chunks without an active element. Unit-stride, strided,
  whole-register and mask accesses still send every chunk, so a masked strided access
  with few active elements spends one address-generator cycle on each empty chunk.
  An empty first chunk of an indexed access costs a cycle of its own once v0 is final.

Targets missed:

- Clock: `make synth` estimates 4.126 ns against 2.60 ns. The path that sets the
  figure runs inside the address generator, from its unit-stride beat register
  through the unit-stride slot logic into stage 2 (-2,496 ps by ideal clocks),
  followed by the load unit's bank queue pointers (-2,335 ps) and the issue queue's
  finished counts from the store unit (-2,320 ps). Because one path misses so far,
  synthesis relaxes the whole clock. This run was made before the latest merges of
  the permutation unit and the instruction buffer. In the run before (worst path
  -2,469 ps, from the address generator's stage 2 through the load accept into the
  queue pushes), the rest of the design met 2.60 ns with 10 ps to spare once the
  memory pipeline's paths were set aside, and the worst paths by ideal
  clocks were the FPU divider (-763 ps), the permutation unit's fold (-611 ps), the
  ALU width fan-out (-566 ps), the window's head pointer into the queue count
  (-411 ps) and into the register file read (-401 ps), and dispatch (-389 ps). Run on
  their own (`make synth-unit PORT_DELAY=0`), the permutation unit reaches -412 ps,
  the FPU -298 ps (FP32 FMA stage 4 normalization), the ALU -184 ps and the register
  file +234 ps. Two rounds of path fixes have been made on this figure, so it is
  listed as missed.
- Gather and scatter bound, ceil(8n/7) + 20 cycles: 1264 of 1296 classes meet the bound at their largest n (`make test-bound`). Eight SEW-32 segment scatter classes miss (worst 151 cycles at n 96 against 130, three fields at one address, 64-bit indices). Narrow scatters to
  distinct words of one bank need a read and a write slot per element with one-port
  macros, so they are listed against the design figure ceil(16n/7) + 20, which every
  such class meets. A gather with only its last element active takes 20 or 21 cycles
  and a scatter 20 to 25 cycles against 22 (`make test-bound-full`); the scatter
  classes over 22 stay listed. On the last full sweep, 18 listed segment gather
  classes measured above their listed figures, because the list was written from an
  older generator program (for example gather sew 8 eew 64 nf 6 stride: 130 cycles
  against 62), and some segment gathers with a few active segments among many empty
  groups still miss.
- `make pnr` misses at the slow corner on aly_vrf_lane (-18.1 ps, the register read
  from i_rd_eg to o_rd_word), aly_stu (-381.7 ps), aly_lsu
  (-189.7 ps: o_ar_valid from the load unit's responses, and the issue queue's
  finished counts and the first-fault record from register to register) and
  aly_window (-195.4 ps, from i_v0 to o_rd). aly_vrf_lane was routed a second time
  after the register-file timing changes, which lie outside the lane, and gave the
  same netlist and figure. aly_agu met on its second run, after its third stage. The
  others had one attempt, aly_lsu counting as the second for the store unit. The aly_lsu equivalence
  is undecided. In one search it was stopped after 1,250 s. In two steps the routed
  netlist equals the synthesized one (proved in about 6 minutes), but the synthesized
  netlist against the RTL ran out of its 1,800 s budget on 3 threads.
  aly_perm has no routed result: at 50%
  utilization its detailed routing started from 88,000 violations and was ended by
  the machine running out of memory, and the run at 25% was stopped after its
  synthesis to free the machine.
- CI time: the half-hour aim is not met. The unit testbenches' coverage builds (about 25 minutes, the permutation unit's two builds last) set the test step; `make ci` was not timed end to end after the file-by-file unit builds.

Verification gaps:

- The synthesized netlist was run on 13 of the top-level programs (`make gate-top`),
  not on the whole suite, because a program takes 30 s to 18 minutes on it. It was
  synthesized before the last instruction-buffer change of dispatch.
- `make formal` proves every property bounded: the AXI manager at depth 20 with
  bursts of up to four beats, the bank queues and the store release at depth 9, which
  does not reach the 48-cycle grant bound of the queue harness. Unbounded proofs were
  undecided after 30 minutes. The window's proof harness (`dv/formal/window`, retire
  in program order, each entry once, no register write behind a trap) passed bounded
  at depth 9 before the window was split; after the split it did not finish within
  900 s on a loaded machine, so it is not in `make formal`.
- Line and branch coverage: the permutation unit is 5 branches short of 90% and the
  top level one branch short; the uncovered lines and branches are listed in the
  report that `make coverage` writes. `dv/coverage/known_figures.txt` holds the figures
  of the last CI run of `make coverage`, and a later run fails on a drop below them.
- `make regress` and `make spike-check` were last run on the build before the final
  harness and design merges (figures above); the full 1,020 programs were not rerun
  after them.

Known failing tests (they stay in the suite and do not fail CI):

- 333 classes of `make test-bound-full`, listed with their worst cases in
  `dv/tests/bound_known.txt` (32 of them are reached by `make test-bound`).
  `dv/tests/known_failures.txt` and `KNOWN_UNIT_FAILS` are empty.

Weaknesses found while building:

- The register file's write-through path is kept, because a permutation read can
  meet a fixed-pipe write of its own EG in the write's cycle (`perm_compress.S`).
- The ALU takes three cycles from issue to write since its decode moved to issue.
- vfredmin and vfredmax take 28 to 30 cycles on this build, against 16 to 25 on the
  build before; the cause was not isolated.
- The TCM's request ports carry no element number, so the store checker finds
  elements by address and value. With equal values it can credit a write to the wrong
  store, which can hide a fault but never report a false one
  (`scatter_one_address_values.S` gives every element its own value).
- The permutation unit expects one instruction's ops back to back from the window,
  which an assertion in `aly_perm_fsum` checks.
- The ordered run of the bank queues now passes through the other banks' TCM ready,
  and a bank's ready compares the subordinate slot's address; neither path has been
  synthesized.
- Synthesized alone with all of rtl/aly_vpu.f and no port delay (`make synth-unit
  UNIT=aly_agu PORT_DELAY=0`), aly_agu misses by 205.5 ps. The worst paths run from
  unit_addr_r through the word address increment of the unit-stride beat into the
  stage 2 register (-205.5 ps), around the segment walk address register in
  aly_agu_seg (-173.0 ps) and from unit_beat1_r into the stage 2 register
  (-151.2 ps).
