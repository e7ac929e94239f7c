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
into per-bank held words, the stores in the bank queues share one commit point, and
consecutive elements of a store that land in one word are merged before release.
Back-to-back TCM stores follow one another into the bank queues: a store's words may
enter them once every older unchecked memory instruction is a TCM store whose address
walk is done and whose words have all left the store data queue. A double-bit error
sets a failure cut that drops every later word, and a watchdog abort sets a cut that
drops only the aborted store's words while younger stores' words wait behind it. A
store that covers a TCM word whole writes it whole even when the word's read returned
a double-bit error. Ordered scatters write up to four words a cycle as a run across
banks, and a vector write that meets the subordinate port's slot waits one cycle in
the bank's write register instead of losing its turn. Segment loads and stores
request each 64-bit word a segment touches once in the TCM, and a store segment with
a byte outside the TCM sends each of its AXI fields as a transfer of its own. A
segment load walks under its field-0 op and reserves its fields' entries in the
sixteen-entry load hold buffer, and its fields are written as their entries close,
two a cycle when write port 0 is free of fixed-pipe writes. A segment store sets its walk up at field 0, and a segment
walk goes from one active segment straight to the next. Every memory access passes
over the chunks of an instruction that hold no active element, a strided op steps
straight to its next group of four with an active element, and the window takes these
decisions from a chunk summary registered from v0. An access whose summary shows an
empty first chunk issues at its first active chunk in that cycle. A memory access
allocated into an empty memory queue is loaded into the memory candidate in its
allocation cycle, and a memory completion without a fault retires in its own cycle.
The address generator checks its beats in a second stage and hands them to the queues
from the registers of a third. Unit-stride AXI loads and stores move their runs of
words in INCR bursts of up to eight 128-bit beats, split at 4 KiB boundaries and at
words without an active byte, and a word shared by two element groups is read or
written once, inside its burst. A memory instruction whose element faults on a
response (a double-bit error, an AXI error or a timeout) ends as soon as every
earlier element has its outcome: through the watchdog's abort path its walk is cut,
its later reads are dropped and its AXI transactions still out are abandoned. A held partial store word is sealed as soon as a load of that
word heads its bank queue. A watchdog abort ends with the aborted instruction: the
address generator's kill and the bank queues' cut never outlive it. The fault log is
filled from the trap's result message, so every field of it belongs to the reported
trap. Everything that is missing or short of its
target is in the known-issues list below.

## Release status

This build is not a release. A release has every feature of the architecture,
passes `make pnr` on every unit and has no known hang or data corruption. It misses
the second: the memory pipeline (aly_lsu), placed and routed whole, was not routed
on this build, and on earlier builds it missed the clock at the slow corner with one
step of its equivalence undecided. It also has gaps in the first: a unit-stride beat
with a word that fails its PMP check goes out element by element, and a load that
mixes TCM and AXI elements is not ended early by a double-bit error (known issues).
A bank queue stall under a double-bit error, found by the grant-bound proof and
reachable at the top level behind a watchdog abort, is fixed on this build, and no
hang or data corruption is known on it.

On this build it passes `make lint`, `make elab`, `make test` (every unit testbench,
every top-level program but the known failures listed below, and the bound set),
`make coverage` (every unit at 90% or more of lines and branches, every cover
point hit), `make formal` (depths and inductions below) and `make mutants` (every
planted fault killed, proved equivalent or waived). It meets the watchdog, AXI
outstanding and matrix-vector targets (`make test-top`, `make test-matvec`), misses
the fault report target in the cases listed below, and the synthesis estimate meets
2.60 ns (`make synth`). The synthesized netlist of an earlier build leaves reset with
every control output known (`make gate-reset`) and runs thirteen top-level programs
with the RTL's checks (`make gate-top`). Twelve units meet 2.60 ns at both corners
when placed and routed alone, with no DRC error, every net routed and the routed
netlist proved equal to its RTL (`make pnr`); aly_lsu was not routed (below).

## Running

```
make ci            # lint, test, elab, coverage, formal and mutants: the command CI runs (.ci/run)
make test          # unit testbenches, model self-tests, top-level programs, the bound set
make test-top      # the top-level programs alone (TB_ONLY=regex picks some of them)
make lint          # Verilator -Wall and slang
make elab          # elaboration check for latches, loops and driver faults
make coverage      # line and branch coverage per unit against 90%, and the test plan's cover points
make formal        # proofs of the AXI manager, the bank queues, the store release and the window
make formal-prove  # unbounded proofs of the bank queues at a reduced size (outside CI)
make mutants       # the planted faults of dv/mutants/mutants.tsv against their tests
make synth         # whole-design synthesis and timing at the slow corner
make pnr           # synthesis, place and route and equivalence of each unit (outside CI)
make gate-reset    # the synthesized whole-design netlist leaving reset from unknown register values
make gate-top      # one top-level program on the synthesized whole-design netlist (GATE_PROGRAM)
make test-bound    # indexed-access latency: every class at its largest n, at every n to 16 and at its last worst case
make test-bound-full  # the whole sweep of masks and group sizes (outside CI)
make test-matvec   # FMA utilization of the 64x64 FP64 matrix-vector product
make test-fred     # cycles of the FP reductions
make test-stream   # cycles per EG of back-to-back TCM stores and of a TCM copy loop
make test-axi-cycles  # cycles of a 512-byte unit-stride load and store from the L2 model
make regress       # generated programs of the fixed seeds against the reference model and Spike (outside CI)
make regress-fresh # generated programs from fresh seeds, the seed base printed (outside CI)
make regress-store # the store sequence, segment, error and watchdog records of the fixed seeds alone (outside CI)
make regress-all   # make regress, make regress-fresh and make test-bound-full, each result printed
make model         # Murphi models of the memory ordering rules (outside CI)
make spike-check   # top-level programs compared with Spike (outside CI)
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
(`dv/tests/cases/tb.inc`). A store checker bound to the bank queues pairs every
vector TCM write with the queue's answer for it, which names the store's issue-queue
entry and its elements, and checks in every run that each store element is written
exactly once, with its own value and strobe, and in element order within a word and
for ordered scatters. The subordinate traffic sends INCR, WRAP and FIXED bursts of 1-
to 8-byte beats into a scratch range of the TCM, checks the read data per byte lane
and compares that range at the end of each run; generated programs pick one of three
traffic rates.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Clock, whole design at the ASAP7 slow corner (synthesis estimate with wires, clock tree and port buffers, before placement) | 2.60 ns | met by the estimate with 21 ps to spare, 1,170,496 cells (136,028 registers), 182,751 um2, with aly_tcm kept as a module and the reset timed from its arrival. By ideal clocks and fan-out wires, before any buffering, the worst paths are in the table below | `make synth` |
| Units placed and routed alone at 2.60 ns, slow and fast corners | no negative slack, no DRC, every net routed, routed netlist equal to RTL | 12 units clean, aly_lsu not routed (table below) | `make pnr` |
| Synthesized whole-design netlist from unknown register values | every control output known after reset | every control output known after reset and for 16 idle cycles (1,122,437 cells), on the netlist of an earlier build, before the abort completion change, the AXI write bursts and this build's memory pipeline changes | `make gate-reset` |
| Synthesized whole-design netlist on the top-level harness | one program passes | `chain_alu.S` passes (7,225 cycles, 55 s) with the checks of an RTL run. Twelve more programs passed on the same harness build, run one at a time by `dv/tb/run_top.py` with its time limit raised: `mask_ops`, `widen_narrow`, `dbe_mid_load`, `axi_errors`, `stride_seg`, `scatter_narrow_patterns`, `fred_order`, `flush_restore`, `perm_gather` (32,721 cycles, 224 s, the longest), `smoke_unit_stride`, `ecc_resume` and `fp_edge_fma`. The netlist is that of an earlier build, before the abort completion change, the AXI write bursts and this build's memory pipeline changes | `make gate-top` |
| Fault report, worst cycles after the later of becoming oldest and detection | 16 | 3 cycles by the design's own count from detection (WCL_FAULT, worst over the run), where a fault counts as detected once every element before it has its outcome. Timed at the ports from the failing read or response: an illegal instruction 5 cycles, an AXI error 11 to 14 cycles in `axi_fault_latency.S` and 19 at worst over the run (a posted store with later bursts out, a segment load's AXI fields) and 31 in `make regress`, a double-bit error 12 cycles in `tcm_fault_latency.S` and 43 at worst over the run (segment loads whose error lies past the first segment of a group, below) | `make test-top`, `make regress` |
| Watchdog abort, worst cycles over the budget, hung AXI target | 32 | 29 cycles (worst over the run) | `make test-top` |
| AXI transactions in flight | 8 reads, 8 writes | 8 reads, 8 writes (`axi_backpressure.S`) | `make test-top` |
| Matrix-vector product, FMA lanes busy from first load to last commit | 85% | 94.4% (FMA_BUSY 1024 of 1085 cycles, in the top-level run of `matvec_fp64.S`) | `make test-matvec` |
| Indexed access wholly in TCM, cycles from issue to retire | ceil(8n/7) + 20 for every n | every segment class (1,120 of them) meets it at every n measured. Over the CI set (every class at its largest n, at every n up to 16 and at the variant of its worst case in the last full sweep) 1,319 checks pass, and two listed one-field scatters with random indices miss by 2 cycles (27 against 25 at n 4). The full sweep on this build adds sparse and last-element masks: 1,316 checks pass, 1,252 of the 1,280 classes meet at every n, four listed one-field scatters with random indices miss by 1 cycle (worst 31 against 30 at n 8), the three listed SEW 64 gathers meet (35 against 35 at n 13), and the 24 narrow scatters to one bank meet only the design figure (below) | `make test-bound`, `make test-bound-full` |
| Narrow scatters in distinct words of one bank (512 SEW-8 elements) | design figure ceil(16n/7) + 20 = 1191 | every such class meets it (worst 602 cycles against 606 at n 256) | `make test-bound-full` |
| One active element, issue to retire, subordinate port in its slot | 22 | gather 19 to 20 cycles, scatter 17 to 20 cycles (stage tables in the architecture, Indexed access); a one-segment eight-field gather 24 cycles against its bound of 30 | `make test-bound-full`, `make test-bound` |
| Masked strided access, first and last element of one chunk active, issue to retire, with the harness core taking every transfer at once | | vlse8 13, vsse8 14, vluxei8 13, vsuxei8 14, vlse64 13, vsse64 12 cycles. With v0 written by the instruction just before and the first chunk empty, every access takes the cycles it takes with that chunk active (vmseq then vlse8 35 and 35, vsse8 38 and 38). Segment walks with the first and last segment of a chunk active: vlsseg2e16 14, vlseg4e8 15, vsseg4e8 18 cycles (47 on the previous build) | `make test-sparse` |
| Back-to-back TCM stores and a TCM copy loop, 16 EGs each | | eight vse64 of 16 EGs 144 cycles (1.12 cycles per EG, 1.59 before stores chained), eight vle64 and vse64 pairs 307 cycles (2.40 cycles per EG), where each store waits for the load before it to be checked | `make test-stream` |
| Unit-stride AXI, 512 bytes, L2 latency 20, no stalls | | vle64 67 cycles, vse64 158 cycles | `make test-axi-cycles` |
| FP sums, issue to retire, SEW 64 LMUL 8 vl 64 and SEW 32 LMUL 8 vl 128, with the harness core taking every transfer at once | | vfredusum 329 and 649, vfredosum 329 and 649, vfredmin 23 and 23, vfredmax 23 and 23, vfwredusum 649 and vfwredosum 649 (SEW 32) cycles | `make test-fred` |
| Top-level programs | | 248 programs: 233 passed, 15 known failures (`axi_burst_pmp_word`, `seg_fault_cut_late` and the thirteen quarantine, posted-write, watchdog and segment store programs listed in the known issues), on the simulator's build (worst fault report 3 cycles by WCL_FAULT, worst watchdog abort 29 cycles over budget) | `make test-top` |
| Generated programs against the reference model and Spike | | the 1,340 fixed-seed programs (the earlier records and those of the burst classes) ran and passed on this build, 1,210 of them compared with Spike as well and the error-injection and watchdog records with the reference model alone; the run was interrupted after 838 programs and resumed on the same harness binary. 204 programs from fresh seeds (seed base 93000000) passed, 804 s on 2 jobs. About 1 to 10 s a program | `make regress`, `make regress-fresh` |
| Directed programs against Spike | | 235 programs run on this build: 233 passed and the 2 known failures failed on their own checks; 119 were compared with Spike commit by commit and agree, the other 116 are not run on Spike (error-injection, watchdog and AXI-error programs and classes, programs that run after a reset or read harness counters) | `make spike-check` |
| Line and branch coverage, per unit | 90% | every unit at 90% or more of lines and branches and at its recorded floor; all units 99.1% of lines and 99.0% of branches (5,608 of 5,658 and 3,181 of 3,214) | `make coverage` |
| Test plan cover points | every point hit | 100 of 100 hit | `make coverage` |
| Proofs | | the AXI manager bounded at depth 20 with bursts of up to eight beats. Bank queues and store release: no loss, no duplication and the queue and hold assertions unbounded by 3-induction (111 of 111 properties each, `bank/prove` and `store/prove`), element order unbounded by 2-induction in runs without aborts or read errors (168 of 168), the sequence properties bounded at depth 10, the retire check at depth 8, and the grant bound (64 cycles at two banks) bounded at depth 68 without aborts or read errors. The window at four entries bounded at depth 9 (the flush reached at step 7 and checked at step 8) with its cover task at depth 9. All 10 tasks pass, 735 s in the CI run below | `make formal` |
| Unbounded proofs of the bank queues, a subordinate slot every second cycle | | on this build's logic before the seal under a load and the fault cut: `bank/prove` 111 of 111, `bank/order` 168 of 168, `store/prove` 111 of 111, `bank/retire` passing, and `bank/seq` 5 of 17 proved in its 3,600 s with 12 undecided (below). On this build the one-bank grant bound with read errors (`bank/errors`, MAX_AGE 32) passes bounded at depth 40 in 34 s | `make formal-prove` |
| Murphi models | | memory order 193 s (6,509,858 states), bank pipeline with held store words 32 s (2,962,342 states), store commit 68 s (6,911,087 states), all passing on 2 threads | `make model` |
| Planted faults | every row killed, proved equivalent or waived (at most two) | 79 rows (rows 79 to 88 new on this build; rows 46, 78, 82 and 86 drawn again, the first three where their lines left, row 86 because its fault selects past the end of a vector and does not elaborate): 69 killed, 8 proved equivalent (rows 21, 37, 41, 42, 50, 58, 62 and 64) and 2 waived (rows 54 and 69, reasons in `dv/mutants/waived.tsv`), 1,117 s on 4 jobs in the CI run below | `make mutants` |
| CI, `.ci/run` on 8 cores | 30 minutes | a run with an empty HOME on a clean clone of this build, about 23 minutes end to end with the package installs, every step passing: lint 206 s, elab 4 s, the coverage harness 247 s and its programs 444 s, formal 735 s, the test step 955 s (every unit testbench, 439 model self-tests, 233 top-level programs and 2 known failures, 1,319 bound checks) and mutants 1,117 s, side by side | `make ci` |

Worst paths in the whole design by ideal clocks and fan-out wires, before any
buffering (`make synth`, same run as above). The report lists the 5,010 worst
endpoints, down to -451 ps, and these eight units hold all of them:

| Unit | Endpoints | Worst slack ps | Path end |
|---|---|---|---|
| aly_ldu | 4,297 | -1164 | AXI read burst count register |
| aly_fpu | 66 | -706 | FP32 divider remainder register, from its square-root flag |
| aly_agu | 84 | -636 | route stage 2 register, from route stage 3 |
| aly_vrf | 204 | -633 | read register, from the window's issue candidate register |
| aly_window | 6 | -611 | skip head jump register, from the load unit's hold register |
| aly_lsu_iq | 50 | -597 | issue queue entry, from the address generator's route stage 3 |
| aly_stu | 302 | -591 | store data queue, from the address generator's route stage 3 |
| aly_lsu_fault | 1 | -472 | fault record, from the store unit's head pointer |

Units placed and routed alone (`make pnr`, worst slack in ps with wires from the global routes):

| Unit | Cells | Area um2 | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalence |
|---|---|---|---|---|---|---|---|---|---|
| aly_csr | 5,538 | 665 | 1149.8 | 19.2 | 1200.4 | 17.9 | 0 | 0 | proved |
| aly_axi | 5,156 | 635 | 125.3 | 10.8 | 300.9 | 23.0 | 0 | 0 | proved |
| aly_mul | 20,432 | 2,314 | 229.6 | 24.7 | 872.4 | 22.4 | 0 | 0 | proved |
| aly_dispatch | 7,205 | 865 | 335.3 | 24.2 | 404.0 | 15.6 | 0 | 0 | proved |
| aly_tcm_bank | 7,216 | 7,294 | 66.1 | 26.4 | 282.0 | 18.0 | 0 | 0 | proved |
| aly_alu_cluster | 29,329 | 2,713 | 794.3 | 19.3 | 1258.4 | 14.2 | 0 | 0 | proved |
| aly_fpu | 48,091 | 5,094 | 224.1 | 42.9 | 365.2 | 17.4 | 0 | 0 | proved |
| aly_vrf_lane | 36,280 | 3,986 | 38.0 | 24.3 | 256.3 | 22.1 | 0 | 0 | proved |
| aly_agu | 104,454 | 11,850 | 162.7 | 23.8 | 319.3 | 11.4 | 0 | 0 | proved |
| aly_stu | 58,968 | 6,546 | 28.4 | 20.3 | 254.6 | 15.8 | 0 | 0 | proved |
| aly_window | 124,394 | 13,191 | 5.5 | 32.4 | 229.6 | 10.6 | 0 | 0 | proved |
| aly_perm | 228,907 | 21,707 | 97.9 | 37.8 | 272.0 | 10.3 | 0 | 0 | proved |
| aly_lsu | 423,245 (synthesized) | 48,649 (synthesized) | -381.7 (global route) | not run | not run | not run | not run | not run | 9 of 10 synthesis steps proved, the store unit undecided, layout step not run |

The whole design is about 1,120,000 cells, so it is placed and routed unit by unit
from one flow configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/aly_unit.sdc`). The constraints leave 40% of the cycle outside a unit on
each side of it and time the reset, whose buffer tree the layout builds. The ALU
stage holds no registers, so it is taken as aly_alu_cluster, the four lanes with
their operand and result registers. The memory pipeline is also taken whole as
aly_lsu, because its units meet on paths that cross their boundaries. A unit's output
paths carry its clock insertion delay (230 to 385 ps), because the register outside
is taken on the ideal clock. The TCM bank's die is sized by hand around its two
macros, and the permutation unit is placed at 35% utilization, because its crossbar
is more wire than cells: at 50% its detailed routing started from 88,000 violations
and ran out of memory, at 35% it starts from about 30,000 and clears them. aly_lsu is
synthesized with its submodules kept as modules (the address generator, the load
unit with its bank queues and AXI reads, the store unit, the issue queue, the fault
record, the report and the watchdog), each built in place with the timing of the
whole unit. Its equivalence is checked in steps: each kept module and the unit's own
logic against their RTL, with the modules below them as black boxes, then the routed
netlist against the synthesized one, register by register. Every step must end in a
proof.
Each row's equivalence is against the RTL it was synthesized from. The rows of aly_agu,
aly_stu, aly_window and aly_csr were routed on this build's RTL. The other rows were
routed on earlier builds' RTL, which this build does not change for them, except that
the permutation unit's completion record gained the count of elements that may have
been written, which it drives as zero (aly_lsu on an earlier build's joined RTL). The
figures of aly_axi, aly_vrf_lane and aly_perm are from one run each on a shared,
loaded machine. The window's slow-corner slack moved between 5.5 and 30.6 ps from
one layout to the next on nearly the same logic, and a layout of the window with the
fault log's per-entry fields alone missed by 52.7 ps on a port-to-port path
(i_v0 to o_alu_op). aly_stu's worst path is the port-to-port path into the store
seal.

## Known issues

Features not built yet:

- A unit-stride beat with a word that fails its PMP or range check is replayed element
  by element, so the words before the failing one go out as single transfers instead
  of the bursts the specification gives (`axi_burst_pmp_word`). Data, fault element
  and fault log are right.
- A chained store never follows an ordered scatter, and a store behind an AXI store
  or an aborted store waits until that store has completed.
- A load that mixes TCM and AXI elements is not ended early by a double-bit error: it
  runs to the end of its walk before its fault is reported.

Targets missed:

- Fault report within 16 cycles. A fault counts as detected once every element before
  it has its outcome (interface specification, Result), and from there the design
  reports within 3 cycles (WCL_FAULT). Timed at the ports from the failing read or
  response, as the customer's figure from the instruction becoming oldest reads,
  `tcm_fault_latency.S` (12 cycles) and `axi_fault_latency.S` (11 to 14) meet 16, and
  these programs do not: segment loads whose double-bit error lies past the first
  segment of their group, which end only when every field op of the group has its
  hold entry (43 cycles for an eight-field load at EEW 8 in `seg_fault_cut_late`, a
  known failure, and in `seg_dbe_sweep_78`, 39 in `seg_dbe_sweep_56`, 24 in
  `seg_dbe_sweep_mixed`), a store aborted while the later words of its failed word are
  dropped (28 in `store_dbe_abort_drain.S`), an indexed load resumed from vstart (22
  in `review_idx_resume.S`), and the AXI errors of a posted store with later bursts
  out and of a segment load's AXI fields (19 in `axi_posted_burst_shape.S` and
  `seg_axi_fields.S`, and up to 31 in the generated AXI programs of `make regress`,
  `reg_axi_0029`). A long store whose earlier elements wait in one bank queue
  drains them one a cycle and reports about 30 cycles after the failing read (design
  review row 63). Only the two latency programs and `seg_fault_cut_late` fail on
  their figure; the others print it.
- Gather and scatter bound, ceil(8n/7) + 20 cycles at every n. Every segment class
  meets it at every n of the CI set and the full sweep, and so does every one-field
  class but eight, listed in `dv/tests/bound_known.txt` with their recorded worst case
  (W cycles at n N). `make test-bound` fails such a class if at any n it runs further
  over ceil(8n/7) + 20 than W runs over it at N. Five
  are one-field scatters with random indices (sew 8 eew 32 and 64, sew 16 eew 16 and
  32, sew 32 eew 64), which on this build miss by 2 cycles in the CI set (27 against 25
  at n 4) and by 1 in the full sweep (31 against 30 at n 8). Their elements meet in
  distinct words of one bank, where a full word reaches the commit point two cycles
  after its push and a write's answer waits two cycles when its bank returns another
  response in its grant cycle, and they meet ceil(16n/7) + 20. Three are SEW 64
  gathers with sparse masks (eew 8 one, eew 32 one and stride), which missed at 36
  cycles against 35 at n 13 in earlier sweeps and meet in this build's full sweep,
  because stage 1 of the address generator spends a set-up cycle on every indexed op,
  so a sparse gather of one-element chunks takes a beat every second cycle. This is
  the second attempt at these classes. The 24 narrow scatters to distinct words of one
  bank are listed as well and meet the design figure ceil(16n/7) + 20 (design review
  row 7), which `make test-bound` holds them to at every n.
- Clock by ideal clocks: the synthesis estimate meets 2.60 ns by 21 ps, but by ideal
  clocks and fan-out wires before buffering the design has negative paths, the worst
  -1164 ps into the load unit's AXI read burst counts. Units
  synthesized alone with no port delay (`make synth-unit PORT_DELAY=0`) also report
  negative worst slack, among them the load-store unit -669 ps, aly_ldu -680 ps (its
  bank queues), the window -210 to -243 ps (the look-ahead from the queue read
  pointer), the address generator -166 ps (route stage 2 into stage 3), aly_stu -91
  ps, the issue queue -82 ps (o_check_tag) and aly_ldu_axi -12 ps. These figures vary by 100 to 500 ps from one run to the next
  on nearly the same logic, and the layouts above meet.
- `make pnr` on aly_lsu, the memory pipeline taken whole with its submodules kept
  (423,245 cells on the previous build), misses at the slow corner by -381.7 ps after
  global routing, from a held-word head register of the load unit's bank queues to
  o_tcm_req with 423 ps of clock insertion delay; register to register, the address
  generator's group_addr_r into its stage 2 is at -226.0 ps after the clock tree. It
  was not detailed-routed, because the run was stopped twice when the machine ran
  short of memory, so it has no DRC, unrouted, fast-corner or routed equivalence
  figures. Its best figure is still that of an earlier build's layout, -189.7 ps at
  the slow corner with every net routed and no DRC error. Nine of its equivalence
  steps end in a proof; the store unit's step is undecided (25 bits of o_finished open
  after 1,020 s on one thread). This is the second layout attempt of aly_lsu, on an
  earlier build's RTL. It was not run on this build, whose address generator, store
  unit, window and registers were routed alone above.

Verification gaps:

- The synthesized netlist was run on 13 of the top-level programs (`make gate-top`),
  not on the whole suite, because a program takes 17 s to 4 minutes on it and up to
  6 GB, and that netlist was synthesized on an earlier build, before the abort
  completion change, the AXI write bursts and the last two builds' memory pipeline
  changes. `make gate-reset` and `make gate-top` were not run on this build.
- Proofs. No loss, no duplication and the bank queue and hold assertions are proved
  unbounded, by 3-induction at two banks with two entries, two held words and two
  pushes a cycle, under the assumption of the store sequence window, which `bank/bmc`
  and `store/bmc` check to depth 10 only. Element order is proved unbounded only in
  runs without aborts and read errors. The grant bound is bounded, not proved: at
  depth 68 it covers a request pushed in the first two cycles after reset, the answer
  bound only a request granted in step 2, and a request pushed later is not covered.
  The bounded task assumes that the store unit pushes another store word or seals
  within two cycles, and runs without aborts (one abort did not finish step 67 in 14
  minutes) and without read errors. No induction proof of the grant bound closed (pdr
  stopped undecided after 27 minutes, a run from any invariant state had not finished
  step 64 after 42 minutes). `make formal-prove` leaves 12 properties of `bank/seq`
  undecided and lists them by name: `ordered_in_order_a` and `ordered_distinct_a`,
  `abort_drop_lost_a`, `cut_side_a`, `held_in_order_a`, `resolved_monotonic_a`,
  `seq_window_a` and `write_window_a`. `make formal-prove` was run on this build's
  logic before the seal of a held word under a load and the fault cut were merged.
- Line and branch coverage: Verilator never counts a branch whose body ends in a
  return, so functions are written with one exit. `dv/coverage/known_figures.txt`
  holds the floor of each unit from CI runs of `make coverage`, and a run fails on a
  drop below it.
- Generated programs of the error-injection and watchdog classes run against the
  reference model alone, because Spike has neither. Their watchdog budgets stay at 32
  cycles or more, because a shorter budget aborts the register dump that the harness
  makes with whole-register stores at every fault.
- The store checker binds to the bank queues, which the synthesized netlist does not
  keep, so on `make gate-top` stores are still matched by address and value.
- The harness checks FLOG_WRITTEN only against its bounds (zero but for a store fault
  of a bus error, a double-bit error or a watchdog abort). The directed AXI programs
  check the exact count: the active elements of a failing burst and of the later
  writes sent, a failing single transfer only on a timeout, and fields for a segment
  store (design review row 78).
- The window's proof ties the load unit's second write input to zero, so the rules of
  two segment fields a cycle are checked by simulation assertions alone.
- The window's proof leaves out multiplier and FPU divides, whose writes come after its
  depth, so their write slots and the divider's hold are checked by `make test-window`
  and the cluster testbenches alone.
- With posted writes, the harness's AXI target model takes an error response that
  comes after its store has trapped (a later field of that store in the same error
  range) as a new open error, and then files the bytes of every later AXI store as
  written behind an error and reports them missing. `reg_axiscat_0004`, `_0010` and
  `_0015` of `make regress` fail on this alone, and pass when the model ignores the
  error responses of transfers offered before the trap, which a posted store may have
  in flight when its first error returns.
- Review of the fault cut: its plan was worked through while its RTL was being
  written, because no reviewer was free before; the findings (design review rows 59
  to 65) were taken into the RTL before it was merged.

Known failing tests (they stay in the suite and do not fail CI):

- `axi_burst_pmp_word` (`dv/tests/known_failures.txt`): a unit-stride beat whose
  fourth word fails its PMP check goes out element by element (above).
- `seg_fault_cut_late`: a segment load whose double-bit error lies past the first
  segment of its group is reported 43 cycles after the failing read (above).
- `axi_posted_error_wready_hold`: the store resumed in the quarantine left by a posted
  store whose later bursts owe beats to a target that holds WREADY low is reported 17
  cycles after becoming oldest, 12 after its refusal, because it completes only once
  its last EG op has reached the memory pipeline (design review row 69).
- 32 classes of the bound, listed with their figures in `dv/tests/bound_known.txt`
  (above): 24 narrow scatters to one bank at their design figure and 8 one-field
  classes at their recorded worst case. `make test-bound` reports a listed class
  within its figure as known and fails one over it.
  `KNOWN_UNIT_FAILS` is empty.

Weaknesses found while building:

- The register file's write-through path is kept, because a permutation read can
  meet a fixed-pipe write of its own EG in the write's cycle (`perm_compress.S`).
- The ALU takes three cycles from issue to write since its decode moved to issue.
- The window places its read ports from registered state before the units' ready
  signals are known, so an older queue whose unit is not ready leaves its ports idle
  for that cycle. `make test-matvec` and `make test-fred` did not move; the window
  testbench takes about 0.7% more cycles per instruction.
- The window sends each queue's ops of one instruction back to back and never drops
  a permutation with ops unsent (`a_ops_back_to_back`, `a_perm_no_drop_open`), proved
  at depth 9 and checked in every run (`perm_issue_contend.S`); the permutation unit
  keeps its own assertion of it.
- The FP reduction figures of `make test-fred` move by about 5 cycles with the
  harness core's commit timing.
- The address generator's registered op copies cost about 10% of its area; the
  256-bit index is no longer copied (2.6% of the unit).
- A first op taken at the first active chunk in the cycle its summary shows it issues
  only when its data, index and destination groups are free as a whole; a chained
  producer still writing one of them costs that cycle as before. The memory ops' last
  and EG-done flags come from the summary, which relies on dispatch counting an
  access's ops over the same elements (asserted in simulation, assumed in the window's
  proof).
- `seg_pair_dbe_fields.S` meets the fault report bound at exactly 16 cycles, mostly
  the address generator's field ops closing the second group about 7 cycles after its
  walk.
- A cut that starts in the cycle the watchdog budget runs out wins, and the watchdog
  is then not armed again for that instruction (design review row 64).
- `store_hold_load_dbe.S` reaches the seal of a held word under a load at budget 69
  of its sweep on this build; a timing change could move it out of the sweep. The bank
  queue testbench (`make test-bankq`) reaches the case directly.
- The AXI read timer restarts only when the load unit takes a beat, so a beat held
  inside the unit for a cycle counts against the target. Every shared word of a load
  whose base lies 1 to 4 bytes past a word puts three queue entries on one beat, which
  is held, so a response in the last cycle that AXI_TIMEOUT allows times out (design
  review row 66).
- A drop of any instruction settles a younger load's pending copy of a shared word as
  a 4-byte read, so only the burst shape can differ from the rule; the data is right.
- A burst whose last word waits for its repeat stays open until the store's next
  entry arrives, bounded by the store's own progress and the watchdog.
- Abandoned posted AXI writes may already have been performed by the target; they are
  counted in FLOG_WRITTEN, as for the watchdog.
- A DMA write through the subordinate port to a word that a scatter holds was answered
  up to 115 cycles after the vector grant in `sub_dma_scatter_word.S`; no rule of the
  specification bounds it.
- The store commit model has two stores of two elements each and leaves out the
  subordinate port's writes, because one fixed subordinate write takes it past five
  minutes. The subordinate write rule rests on the bank pipeline model and
  `store_chain_dma.S`.
- A failed partial store word faults only once nothing more can merge into it, so a
  double-bit error under a store is detected when the word is sealed, up to the
  store's last release after the SRAM response.
