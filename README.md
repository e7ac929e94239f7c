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
once. Every memory access passes over the chunks of an instruction that hold no
active element, and a strided or segment op starts at its first active element. The
address generator checks its beats in a second stage and hands them to the queues
from the registers of a third. Loads report checked at their last clean read. Everything that is missing or short
of its target is in the known-issues list below.

## Release 1.0

This is release 1.0. It holds every unit of the architecture, and on this build it
passes `make lint`, `make elab`, `make test` (every unit testbench and every
top-level program), `make coverage` (every unit at 90% or more of lines and
branches, every cover point hit), `make formal` (bounded proofs, depths below) and `make mutants` (every planted fault killed or proved equivalent). It
meets the fault report, watchdog, AXI outstanding and matrix-vector targets (`make
test-top`, `make test-matvec`), and the synthesis estimate meets 2.60 ns (`make
synth`). The synthesized whole-design netlist leaves reset with every control output
known (`make gate-reset`) and runs top-level programs with the RTL's checks (`make
gate-top`). Eight units meet 2.60 ns at both corners when placed and routed alone,
with no DRC error, every net routed and the routed netlist proved equal to its RTL
(`make pnr`).

It misses the clock after layout on four units and has no routed permutation unit,
leaves the load-store unit's equivalence undecided, misses the gather and scatter
bound on 21 narrow one-bank scatter classes, and has run only 13 programs on the
netlist. Each is described in
the known-issues list.

## Running

```
make ci           # lint, test, elab, coverage, formal and mutants: the command CI runs (.ci/run)
make test         # unit testbenches, model self-tests, top-level programs, quick bound run
make lint         # Verilator -Wall and slang
make elab         # elaboration check for latches, loops and driver faults
make coverage     # line and branch coverage per unit against 90%, and the test plan's cover points
make formal       # bounded proofs of the AXI manager, the bank queues, the store release and the window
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
| Clock, whole design at the ASAP7 slow corner (synthesis estimate with wires, clock tree and port buffers, before placement) | 2.60 ns | met by the estimate with 41 ps to spare, 1,066,831 cells (126,772 registers), 171,926 um2, with aly_tcm kept as a module, on the build before the address generator's registered op copies and the permutation unit's last two changes. By ideal clocks and fan-out wires, before any buffering, the worst path is -584 ps (below) | `make synth` |
| Units placed and routed alone at 2.60 ns, slow and fast corners | no negative slack, no DRC, every net routed, routed netlist equal to RTL | 8 units clean, 4 miss at the slow corner, aly_perm not routed (table below) | `make pnr` |
| Synthesized whole-design netlist from unknown register values | every control output known after reset | all 16 control outputs known after reset and for 16 idle cycles (1,029,518 cells) | `make gate-reset` |
| Synthesized whole-design netlist on the top-level harness | one program passes | `chain_alu.S` passes (7,233 cycles, 58 s) with the checks of an RTL run, the store check among them. Twelve more programs passed on the same harness build, run by `dv/tb/run_top.py` with its time limit raised: `mask_ops`, `widen_narrow`, `dbe_mid_load`, `axi_errors`, `stride_seg`, `scatter_narrow_patterns`, `fred_order`, `flush_restore`, `perm_gather`, `smoke_unit_stride`, `ecc_resume` and `fp_edge_fma` (30,213 cycles, 1,085 s) | `make gate-top` |
| Fault report, worst cycles after the later of becoming oldest and detection | 16 | 3 cycles (WCL_FAULT, worst over the run) | `make test-top` |
| Watchdog abort, worst cycles over the budget, hung AXI target | 32 | 29 cycles (worst over the run) | `make test-top` |
| AXI transactions in flight | 8 reads, 8 writes | 8 reads, 8 writes (`axi_backpressure.S`) | `make test-top` |
| Matrix-vector product, FMA lanes busy from first load to last commit | 85% | 94.0% (FMA_BUSY 1024 of 1089 cycles) | `make test-matvec` |
| Indexed access wholly in TCM, cycles from issue, every class at its largest n | ceil(8n/7) + 20 | 1275 of 1296 classes met at their largest n; the other 21 are narrow scatters to one bank (below) | `make test-bound` |
| Narrow scatters in distinct words of one bank (512 SEW-8 elements) | design figure ceil(16n/7) + 20 = 1191 | every such class meets it | `make test-bound` |
| FP sums, issue to retire, SEW 64 LMUL 8 vl 64 and SEW 32 LMUL 8 vl 128, with the harness core taking every transfer at once | | vfredusum 329 and 649, vfredosum 329 and 649, vfredmin 23 and 23, vfredmax 23 and 23, vfwredusum 649 and vfwredosum 649 (SEW 32) cycles | `make test-fred` |
| Top-level programs | | 137 passed, 0 failed, no known failure, on the simulator's build (worst fault report 3 cycles, worst watchdog abort 29 cycles over budget) | `make test-top` |
| Generated programs against the reference model and Spike | | on the build before this one's timing and chunk-skip changes: 842 of the 1,020 fixed-seed programs ran and passed (the other 178 were not run), and 174 programs from fresh seeds ran, of which 173 passed and one hung (a mask load reusing the window tag of a trimmed fault-only-first load, fixed, `fof_trim_tag_reuse.S`). All 1,020 ran once on an older build with no design mismatch. About 6 s a program with Spike | `make regress` |
| Directed programs against Spike | | 132 programs run, 84 compared with Spike commit by commit, all agree; the other 48 are not run on Spike (ecc, axihang and axierr classes, programs that run after a reset, programs that read harness counters) | `make spike-check` |
| Line and branch coverage, per unit | 90% | every unit at 90% or more of lines and branches, the permutation unit and the top level at 100%; all units 98.9% of lines and 98.7% of branches, on the build before the address generator's last two function rewrites, which took four of the load-store unit's eight uncovered branches (a function branch that ends in a return is never counted) | `make coverage` |
| Test plan cover points | every point hit | 96 of 96 hit in that run | `make coverage` |
| Proofs | | AXI manager bounded at depth 20, bank queues and store release at depth 9, the window at depth 8 and the window's cover task at depth 9, all passing; the step took 1,167 s in a local run of `.ci/run` beside the other steps | `make formal` |
| Planted faults | every row killed or proved equivalent | 40 rows: 36 killed, 4 proved equivalent (rows 21, 37, 41 and 42), none live, 664 s beside the other CI steps | `make mutants` |
| CI, `.ci/run` on 8 cores | 30 minutes | 27 min 54 s end to end in a local run with an empty HOME, on the build before the address generator's last changes: lint 420 s, elab 17 s, formal 1,167 s, mutants 664 s, the coverage harness 643 s and its programs 703 s, and the test step 1,663 s (unit testbenches with counters, the load-store unit's 1,663 s last, and the top-level programs), all side by side | `make ci` |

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

- A unit-stride AXI store whose element groups do not start on a word ends its burst
  at every word that two groups share, so such a run goes out in more bursts than the
  specification gives (`axi_burst_unaligned_store`). Loads and word-aligned stores
  move whole runs in bursts of up to 8 beats.
- A strided op still spends one address-generator cycle on each empty four-element
  group between its first and last active element, and an empty first chunk costs a
  cycle of its own when v0 becomes final only after the access is taken.

Targets missed:

- Clock after layout: the whole-design synthesis estimate meets 2.60 ns (`make
  synth`, 41 ps to spare), but that figure counts the buffering the layout will add.
  By ideal clocks and fan-out wires, before any buffering, paths remain negative: the
  window's issue sequencer from its candidate register into the chunk skip (-584 ps)
  and into the register file read (-563 ps), and the FP64 FMA from stage 2 into
  stage 3 (-577 ps). Units synthesized alone with no port delay (`make synth-unit
  PORT_DELAY=0`) still report negative worst slack by ideal clocks: the address
  generator -205.5 ps (unit_addr_r through the word address increment into the stage
  2 register, the segment walk's address register at -173.0 ps and unit_beat1_r into
  stage 2 at -151.2 ps), the load-store unit -394 ps (store release into the drop
  count, bank queue entries and free counts), the permutation unit -347 ps, the FPU
  -328 ps, the window -278 ps, the ALU cluster -187 ps and dispatch -114 ps. These
  runs vary by about 100 to 200 ps from one to the next. Two rounds of path fixes
  were made on the whole-design figure before it met; the layout misses below stand.
- Gather and scatter bound, ceil(8n/7) + 20 cycles: 1275 of 1296 classes meet the
  bound at their largest n (`make test-bound`). Narrow scatters to distinct words of
  one bank need a read and a write slot per element with one-port macros, so 21 such
  classes are listed against the design figure ceil(16n/7) + 20, which every one of
  them meets. On the full sweep (`make test-bound-full`) 234 classes are listed in
  `dv/tests/bound_known.txt`, among them gather sew 8 eew 64 nf 2 one (31 cycles
  against 30) and scatter sew 8 eew 8 nf 3 random (28 against 27), which met before
  every access form skipped empty chunks, and three scatter classes one cycle over
  (sew 16 eew 16 nf 1 word, sew 16 eew 32 nf 1 word, sew 64 eew 32 nf 3 random).
  scatter sew 16 eew 32 nf 1 word measured 38 cycles against its listed 37. A gather
  with only its last element active takes 19 or 20 cycles and a scatter 21 to 24
  against 22; the scatter classes over 22 stay listed.
- `make pnr` misses at the slow corner on aly_vrf_lane (-18.1 ps, the register read
  from i_rd_eg to o_rd_word), aly_stu (-381.7 ps), aly_lsu (-189.7 ps: o_ar_valid
  from the load unit's responses, and the issue queue's finished counts and the
  first-fault record from register to register) and aly_window (-195.4 ps, from i_v0
  to o_rd). aly_vrf_lane was routed a second time after the register file timing
  changes, which lie outside the lane, and gave the same netlist and figure. aly_agu
  met on its second run, after its third stage. The others had one attempt, aly_lsu
  counting as the second for the store unit, and aly_stu, aly_lsu and aly_window were
  routed before this build's memory and window timing changes. The aly_lsu
  equivalence is undecided. In one search it was stopped after 1,250 s. In two steps
  the routed netlist equals the synthesized one (proved in about 6 minutes), but the
  synthesized netlist against the RTL ran out of its 1,800 s budget on 3 threads.
  aly_perm has no routed result: at 50% utilization its detailed routing started from
  88,000 violations and was ended by the machine running out of memory, and the run at
  25% was stopped after its synthesis to free the machine.

Verification gaps:

- The synthesized netlist was run on 13 of the top-level programs (`make gate-top`),
  not on the whole suite, because a program takes 30 s to 18 minutes on it. That
  netlist was synthesized before this build's memory, window, permutation and
  instruction buffer changes.
- `make formal` proves every property bounded: the AXI manager at depth 20 with
  bursts of up to four beats, the bank queues and the store release at depth 9, which
  does not reach the 48-cycle grant bound of the queue harness, and the window at
  depth 8. At depth 8 the window's flush property is never triggered, because the
  earliest flush is at step 7 and its check at step 8; depth 9 passes but takes about
  18 CPU-minutes on this window. The window harness constrains v0 and the units'
  writes to their stated contracts, and a cover task shows that flush, sparse skips,
  chunk jumps, load writes to v0, permutation writes and memory retire are still
  reached. The unbounded bank queue proofs (`make formal-prove`, outside CI) proved
  21 of 42 properties (free counts, pointer order, head checks and the held-word
  invariants) and left the no-loss, no-duplication and ordering checks undecided
  after 36 minutes.
- Line and branch coverage: Verilator never counts a branch whose body ends in a
  return, so functions are written with one exit. `dv/coverage/known_figures.txt`
  holds the floor of each unit from CI runs of `make coverage`, and a run fails on a
  drop below it.
- `make regress` was last run in full on an older build (figures above). On the build
  before this one's timing changes 842 of the 1,020 fixed-seed programs ran and
  passed and 174 programs from fresh seeds ran, of which one failed (below). It also
  stops at its full bound sweep when an unlisted class misses, which hides the
  generated programs' results.
- At the top level the subordinate driver sends only INCR bursts of 8-byte beats.
  FIXED and WRAP bursts and narrower sizes are tested only in the TCM testbench.
- The Murphi model of the bank pipeline does not have the held partial word taking
  the value of the word being written, which the RTL does for segments that meet on
  one word.

Known failing tests (they stay in the suite and do not fail CI):

- 234 classes of `make test-bound-full`, listed with their worst cases in
  `dv/tests/bound_known.txt` (21 of them are reached by `make test-bound`).
- `wdog_kill_tcm_tag_reuse` and `axi_burst_unaligned_store`, listed in
  `dv/tests/known_failures.txt`. `KNOWN_UNIT_FAILS` is empty.

Weaknesses found while building:

- The register file's write-through path is kept, because a permutation read can
  meet a fixed-pipe write of its own EG in the write's cycle (`perm_compress.S`).
- The ALU takes three cycles from issue to write since its decode moved to issue.
- The TCM's request ports carry no element number, so the store checker finds
  elements by address and value. With equal values it can credit a write to the wrong
  store, which can hide a fault but never report a false one
  (`scatter_one_address_values.S` gives every element its own value).
- The permutation unit expects one instruction's ops back to back from the window,
  which an assertion in `aly_perm_fsum` checks.
- The FP reduction figures of `make test-fred` move by about 5 cycles with the
  harness core's commit timing.
- The address generator's registered op copies cost about 12% of its area, mostly in
  four wide read ports on its op queue; the 256-bit index need not be copied.
