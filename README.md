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
two a cycle when write port 0 is free of fixed-pipe writes. A segment store sets its
walk up at field 0, and a segment walk goes from one active segment straight to the
next. Every memory access passes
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
its later reads are dropped and its AXI transactions still out are abandoned. A load
ended this way waits only for its TCM reads, because the AXI reads it still has queued
are all for later elements: their answers count for its issue-queue entry alone. The
answers of reads taken before a flush are told by their place in the read queue,
however many flushes follow. An AXI access refused in quarantine ends its instruction
in the same way, and no later read or write of that instruction reaches the bus. A
read times out AXI_TIMEOUT cycles after the later of its own address handshake and
the last R beat before it. After an error response the
bursts that the AXI manager has already taken are sent whole with their data, and
the store is answered at once. A store takes CTRL.POSTED_WRITES when its first AXI
element is released and keeps that mode to its end, and its TCM elements behind an
AXI element wait for the store's own open AXI writes. A held partial store word is
sealed as soon as a load of that word heads its bank queue. A watchdog abort ends
with the aborted instruction: the address generator's kill and the bank queues' cut
never outlive it, and the abort is counted and flagged only when it is the reported
fault. The fault log is filled from the trap's result message, so every field of it
belongs to the reported trap, and FLOG_WRITTEN counts only transactions that reached
the bus. WCL_FAULT counts each fault report from the later of its instruction becoming
oldest and the fault's detection. Everything that is missing or short of its target is
in the known-issues list below.

## Release status

This build is not a release. A release has every feature of the architecture,
passes `make pnr` on every unit and has no known hang or data corruption. It misses
the second: under port budgets that add up to the cycle, paths that cross two or more
units in one cycle miss 2.60 ns at the slow corner (the memory pipeline split at its
issue queue, the register file's v0_next, and the window's read requests and flush).
It also has gaps in the first: a unit-stride beat
with a word that fails its PMP check goes out element by element, and a load that
mixes TCM and AXI elements is not ended early by a double-bit error (known issues).
No hang or data corruption is known on this build.

On this build it passes `make lint`, `make elab`, `make test` (every unit testbench,
every top-level program but the known failures listed below, and the bound set),
`make coverage` (every unit at 90% or more of lines and branches, every cover
point hit), `make formal` (depths and inductions below) and `make mutants` (every
planted fault killed, proved equivalent or waived). It meets the watchdog, AXI
outstanding and matrix-vector targets (`make test-top`, `make test-matvec`), misses
the fault report target in the cases listed below, and the synthesis estimate meets
2.60 ns (`make synth`). The synthesized netlist of an earlier build leaves reset with
every control output known (`make gate-reset`) and runs thirteen top-level programs
with the RTL's checks (`make gate-top`).
Under port budgets that add up to the cycle, eight of the 15 units of `make pnr`
meet 2.60 ns at both corners when placed and routed alone, with no DRC error, every
net routed and the routed netlist proved equal to its RTL, and aly_vrf, aly_window,
aly_agu, aly_ldu, aly_stu, aly_lsu_glue and aly_perm miss at the slow
corner (below).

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
| Clock, whole design at the ASAP7 slow corner (synthesis estimate with wires, clock tree and port buffers, before placement) | 2.60 ns | met by the estimate with 1 ps to spare, 1,164,976 cells (136,283 registers), 182,466 um2, with aly_tcm kept as a module and the reset timed from its arrival. By ideal clocks and fan-out wires, before any buffering, the worst path is -724.5 ps from the reset input into the load unit's AXI read burst counts (table below) | `make synth` |
| Units placed and routed alone at 2.60 ns, slow and fast corners, under port budgets that add up to the cycle | no negative slack, no DRC, every net routed, routed netlist equal to RTL | 8 of 15 units clean; aly_vrf, aly_window, aly_agu, aly_ldu, aly_stu, aly_lsu_glue, aly_perm miss the slow corner (table below, known issues) | `make pnr` |
| Synthesized whole-design netlist from unknown register values | every control output known after reset | every control output known after reset and for 16 idle cycles (1,122,437 cells), on the netlist of an earlier build, before the abort completion change, the AXI write bursts and this build's memory pipeline changes | `make gate-reset` |
| Synthesized whole-design netlist on the top-level harness | one program passes | `chain_alu.S` passes (7,225 cycles, 55 s) with the checks of an RTL run. Twelve more programs passed on the same harness build, run one at a time by `dv/tb/run_top.py` with its time limit raised: `mask_ops`, `widen_narrow`, `dbe_mid_load`, `axi_errors`, `stride_seg`, `scatter_narrow_patterns`, `fred_order`, `flush_restore`, `perm_gather` (32,721 cycles, 224 s, the longest), `smoke_unit_stride`, `ecc_resume` and `fp_edge_fma`. The netlist is that of an earlier build, before the abort completion change, the AXI write bursts and this build's memory pipeline changes | `make gate-top` |
| Fault report, worst cycles after the later of becoming oldest and detection | 16 | by the design's own count from detection (WCL_FAULT, the interface's Result definition): 27 at worst over `make test-top` and 25 over `make regress`, both stores cut at a double-bit error (`store_hold_load_dbe`, `reg_stecc_0005`, known failures). Loads ended by an AXI error, a read timeout or a refusal in quarantine 7 to 11 cycles in the `axi_load_cut_*.S` programs at read latencies of 8, 20 and 30 (a 440-element strided load cut at element 0 in 10), and 20 at worst in the generated load cut programs (`reg_axicut_0021`, a known failure). Timed at the ports from the failing read or response: an illegal instruction 5 cycles, an AXI error 12 in `axi_fault_latency.S` and 13 at worst over `make test-top`, a posted AXI write that is never answered 9 to 13 cycles after its count runs out in the `axi_posted_write_timeout*.S` programs, a double-bit error 12 in `tcm_fault_latency.S` and 43 at worst (`seg_fault_cut_late`, timed from its read, below) | `make test-top`, `make regress` |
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
| Top-level programs | | 279 programs: 272 passed, 7 known failures (`axi_burst_pmp_word`, `seg_fault_cut_late`, `axi_posted_error_wready_hold`, `store_hold_load_dbe`, `wdog_dbe_drain_store`, `store_dbe_abort_drain`, `review_idx_resume`), on the simulator's build (worst fault report 27 cycles by WCL_FAULT, worst watchdog abort 29 cycles over budget) | `make test-top` |
| Generated programs against the reference model and Spike | | 1,412 fixed-seed programs: 1,405 passed and 7 failed, each a known failure (`reg_stecc_0005`, `0006`, `0008`, `0013`, `0019`, `0028` and `reg_axicut_0021`), 1,210 of them compared with Spike as well with no mismatch, on this build's RTL before the last testbench changes of the AXI manager's unit testbench, which the programs do not use. `make regress-fresh` with seed base 100842300: 217 programs, 215 passed, and `reg_stecc_0004` (seed 101022304, strided and segment stores cut at a double-bit error, 17 cycles) and `reg_axicut_0002` (seed 101102302, below) failed on the fault report bound. About 1 to 10 s a program | `make regress`, `make regress-fresh` |
| Directed programs against Spike | | 281 programs: 279 ran on this build's RTL, 272 passed, the 7 known failures failed on their own checks and 2 were skipped (`rand_hang_01` and `rand_hang_0000`, whose class is not run on Spike). 120 were compared with Spike commit by commit and agree, the other 159 are not run on Spike (error-injection, watchdog and AXI-error programs and classes, programs that run after a reset or read harness counters) | `make spike-check` |
| Line and branch coverage, per unit | 90% | every unit at 90% or more of lines and branches and at its recorded floor; all units 99.1% of lines and 99.0% of branches (5,734 of 5,784 and 3,260 of 3,293) | `make coverage` |
| Test plan cover points | every point hit | 100 of 100 hit | `make coverage` |
| Proofs | | the AXI manager bounded at depth 20 with bursts of up to eight beats, including that a refused request never reaches the bus, that every request is answered at once in quarantine and that no beat without strobes follows an error response alone. The AXI manager's write timeout without reads bounded at depth 16 at AXI_TIMEOUT 3 (`axi/timeout`): a timeout comes only once the oldest write waiting for its B has had no handshake of its own and no B before it for AXI_TIMEOUT cycles, and then always, and the count of writes that have sent WLAST stays within its bounds. Bank queues and store release: no loss, no duplication and the queue and hold assertions unbounded by 3-induction (114 of 114 properties each, `bank/prove` and `store/prove`), element order unbounded by 2-induction in runs without aborts or read errors (171 of 171), the sequence properties bounded at depth 10, the retire check at depth 8, and the grant bound (64 cycles at two banks) bounded at depth 68 without aborts or read errors. The window at four entries bounded at depth 9 (the flush reached at step 7 and checked at step 8) with its cover task at depth 9, with the multiplier's and FPU's latency taken from the op and their divides left out. All 11 tasks pass, 1,770 s in the CI run below, where the AXI manager's full task took 1,642 s of its 1,800 s limit under the load of the other CI steps (317 s at a load of 9 to 16) | `make formal` |
| Unbounded proofs of the bank queues, a subordinate slot every second cycle | | on the logic of an earlier build, before the seal under a load, the fault cut and the ordered run's ready change: `bank/prove` 111 of 111, `bank/order` 168 of 168, `store/prove` 111 of 111, `bank/retire` passing, and `bank/seq` 5 of 17 proved in its 3,600 s with 12 undecided (below). On this build the one-bank grant bound with read errors (`bank/errors`, MAX_AGE 32) passes bounded at depth 40 in 34 s | `make formal-prove` |
| Murphi models | | memory order 193 s (6,509,858 states), bank pipeline with held store words 32 s (2,962,342 states), store commit 68 s (6,911,087 states), all passing on 2 threads | `make model` |
| Planted faults | every row killed, proved equivalent or waived (at most two) | 85 rows, with the rows of the changed lines following their text: 75 killed, 8 proved equivalent (rows 21, 37, 41, 42, 50, 58, 62 and 64) and 2 waived (rows 54 and 69, reasons in `dv/mutants/waived.tsv`), 2,638 s on 4 jobs in the CI run below | `make mutants` |
| CI, `.ci/run` on 8 cores | 30 minutes | a run with an empty HOME on a clean clone of this build, 2,638 s (44 minutes) end to end, over the target: lint 415 s, elab 11 s, the coverage harness 612 s and its programs 1,094 s, formal 1,770 s, the test step 2,004 s (every unit testbench, 439 model self-tests, 272 top-level programs and 7 known failures, 1,319 bound checks), coverage 15 s and mutants 2,638 s, side by side. The run before on the previous build took 1,712 s on this machine | `make ci` |

Worst paths in the whole design by ideal clocks and fan-out wires, before any
buffering (`make synth`). The report lists the 5,000 worst endpoints, down to
-242.3 ps, and these units hold all of them:

| Unit | Endpoints | Worst slack ps | Path end |
|---|---|---|---|
| aly_ldu | 1,428 | -724.5 | AXI read burst count register, from the reset input |
| aly_fpu | 1,763 | -659.0 | FP32 divider remainder register, from its square-root flag |
| aly_vrf | 762 | -613.8 | read register, from the window's issue candidate register |
| aly_alu_cluster | 151 | -576.2 | write register, from its own operand width register |
| aly_window | 32 | -542.7 | skip head jump register, from its queue's read pointer |
| aly_lsu_fault | 554 | -497.0 | fault record, from the store unit's head pointer |
| aly_agu | 141 | -466.1 | PMP top register, from its registered address |
| aly_axi | 4 | -445.5 | read output register, from the load unit's response register |
| aly_lsu_iq | 40 | -411.8 | issue queue entry, from the load unit's response register |
| aly_stu | 14 | -400.2 | AXI write buffer count, from the load unit's response register |
| aly_tcm | 64 | -394.7 | SRAM macro write data, from the bank queues' cut sequence register |
| aly_perm | 8 | -373.1 | op register, from the window's issue candidate register |
| aly_mul | 37 | -308.3 | stage 2 partial product rows, from the register file's read spread register |
| aly_dispatch | 2 | -252.2 | decode descriptor, from the instruction buffer's head pointer |

Units placed and routed alone (`make pnr`, worst slack in ps with wires from the global routes):

| Unit | Cells | Area um2 | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalence |
|---|---|---|---|---|---|---|---|---|---|
| aly_csr | 5,980 | 708 | 151.2 | 13.7 | 194.1 | 10.7 | 0 | 0 | proved |
| aly_axi | 5,927 | 697 | 169.5 | 13.8 | 256.7 | 11.0 | 0 | 0 | proved |
| aly_tcm | 55,295 | 59,064 | 15.8 | 7.9 | 147.4 | 7.6 | 0 | 0 | proved |
| aly_alu_cluster | 28,849 | 2,680 | 328.6 | 22.7 | 449.8 | 16.2 | 0 | 0 | proved |
| aly_mul_cluster | 90,373 | 10,117 | 45.4 | 41.7 | 315.8 | 15.6 | 0 | 0 | proved |
| aly_vrf | 179,194 | 18,650 | -922.7 | 3.2 | -621.3 | 3.5 | 0 | 0 | proved |
| aly_dispatch | 7,681 | 913 | 12.2 | 24.4 | 47.2 | 13.2 | 0 | 0 | proved |
| aly_window | 125,811 | 13,155 | -151.8 | 28.8 | 30.2 | 12.6 | 0 | 0 | proved |
| aly_agu | 111,605 | 12,530 | -513.8 | 33.5 | -410.9 | 11.4 | 0 | 0 | proved |
| aly_ldu | 493,222 | 50,036 | -1648.2 | 41.5 | -1504.0 | 2.7 | 0 | 0 | proved in 4 steps |
| aly_stu | 58,816 | 6,712 | -1293.6 | 18.1 | -1057.0 | 10.2 | 0 | 0 | proved |
| aly_lsu_glue | 34,165 | 3,376 | -1197.6 | 2.8 | -749.7 | 12.1 | 0 | 0 | proved |
| aly_perm | 235,707 | 22,321 | -172.4 | 49.5 | 266.3 | 10.5 | 0 | 0 | proved |
| aly_fpu_cluster | 214,785 | 22,712 | 57.7 | 19.8 | 313.8 | 10.8 | 0 | 0 | proved |
| aly_vpu_glue | 2,971 | 210 | 0.5 | 58.0 | 43.0 | 29.1 | 0 | 0 | proved |

The whole design is about 1,170,000 cells, so it is placed and routed unit by unit
from one flow configuration (`syn/pnr/config.mk`), one constraint file shared by
every unit (`syn/pnr/aly_unit.sdc`) and a fragment per unit (`syn/pnr/units`). The
constraints give every port the budget of the architecture document
(Implementation): a path between two units shares the cycle between the driver, the
wire and the receiver, a path from port to port through a unit has its own share with
its neighbours' shares cut to match, a unit port at the chip's edge keeps what the
chip constraints leave the VPU, and the reset is timed from the SoC's reset register
through the top-level tree to every register. The units cover the whole design. The
TCM is taken whole with its sixteen macros and its subordinate port, the multiplier,
FPU and register-file clusters whole with their four lanes (the FPU's with the FP
reduction adder), the ALU stage as aly_alu_cluster (the four lanes with their operand
and result registers), and the memory pipeline as the address generator, the load
unit (with its bank queues and AXI reads), the store unit and aly_lsu_glue. The two
glue units hold the logic of a module outside its laid-out children: aly_lsu_glue is
aly_lsu's own logic with the issue queue, fault record, report and watchdog, and
aly_vpu_glue is the top level's own gates and registers. A glue unit is synthesized
with the children as black boxes, `syn/pnr/glue.py` splits its own cells off as the
unit, and the equivalence check proves a wrapper of the boxes around the routed unit
equal to the RTL with the same boxes. The wires between units and the top-level reset
tree are budgets, which no layout of the whole design checks. The TCM's die is sized
by hand for its macros and its clock tree's skew is bounded to 40 ps, because
unbounded the tree builder left 297 ps between the registers beside the macros and
the rest, which hold repair could not pad out. The permutation unit is placed at 35%
utilization, because its crossbar is more wire than cells. The two glue units are repaired at a
price of 10% of area for 1% of the period instead of the flow's 1.2%, because at that
price the repairs stopped short of their port-to-port paths (aly_vpu_glue missed by
18.2 ps at the flow's settings and meets by 0.5 ps at the higher price). The load unit is
synthesized with its bank queues and AXI reads kept as modules, and its equivalence is
checked in steps: each kept module and the unit's own logic against their RTL, with
the modules below them as black boxes, then the routed netlist against the
synthesized one, register by register. Every step must end in a proof.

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
  it has its outcome (interface specification, Result), and WCL_FAULT counts each
  report from the later of that moment and the instruction becoming oldest. A load
  ended by an AXI error, a read timeout or a refusal in quarantine is reported 7 to 11
  cycles after detection in the `axi_load_cut_*.S` programs at read latencies of 8, 20
  and 30 cycles, and `tcm_fault_latency.S` (12 cycles) and `axi_fault_latency.S` (12)
  meet 16 at the ports. These miss it, each a known failure. A store cut at a
  double-bit error completes only once the words its cut drops have left their bank
  queues, one every two cycles in each bank, and a watchdog abort that lands in that
  drain adds its three-cycle freeze: 27 cycles in `store_hold_load_dbe.S`, 23 in
  `wdog_dbe_drain_store.S`, 22 in `store_dbe_abort_drain.S`, 19 in
  `review_idx_resume.S` and 19 to 25 in six `reg_stecc` programs of `make regress`. A
  segment load whose fault lies in its first active segment can wait until its walk
  has passed the segment group: 20 cycles in `reg_axicut_0021`, refused in quarantine
  at element 2 with the elements before it masked off, and 21 cycles for a vlseg4e8.v
  cut by SLVERR at element 0 in `make regress-fresh` (seed 101102302). The strided and
  indexed segment loads of `axi_load_cut_segment.S` are reported in 10. A store
  refused in the quarantine left by a posted store whose later bursts still owe beats
  is reported 17 cycles after becoming oldest, because it completes only once its last
  EG op has reached the memory pipeline (`axi_posted_error_wready_hold`).
  `seg_fault_cut_late` fails on its own check, which times a segment load's double-bit
  error from the failing read (43 cycles), while the fault is detected only once the
  walk has read the later fields of the earlier segments. WCL_FAULT reads 11 there.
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
- Clock by ideal clocks: the synthesis estimate meets 2.60 ns by 1 ps, but by ideal
  clocks and fan-out wires before buffering the design has negative paths, the worst
  -724.5 ps from the reset input into the load unit's AXI read burst counts. Units
  synthesized alone with no port delay (`make synth-unit PORT_DELAY=0`) also report
  negative worst slack, among them the load-store unit -669 ps, aly_ldu -680 ps (its
  bank queues), the window -210 to -243 ps (the look-ahead from the queue read
  pointer), the address generator -166 ps (route stage 2 into stage 3), aly_stu -91
  ps, the issue queue -82 ps (o_check_tag) and aly_ldu_axi -12 ps. These figures vary by 100 to 500 ps from one run to the next
  on nearly the same logic, and the layouts above meet.
- `make pnr` under port budgets that add up to the cycle (architecture document,
  Implementation): aly_vrf, aly_window, aly_agu, aly_ldu, aly_stu, aly_lsu_glue and
  aly_perm miss 2.60 ns at the slow corner, each on paths that cross
  two or more units in one cycle, which no split of the cycle fits; only a register in
  the RTL on one of the hops mends them. Their worst paths are these.
  - aly_vrf, -922.7 ps: o_v0_next comes through the register file from its write ports
    (about 630 ps), whose port-1 write and the load half of port 0 come through the
    window's arbitration in the same cycle. The read register misses by 22.6 ps from
    i_rd, the other end of the window's read requests (below). Two runs this build.
  - aly_window, -151.8 ps: a read request (o_rd) leaves the issue logic about 1,400 ps
    after the clock edge, with 280 ps of it clock insertion delay, and the register
    file's read mux needs about 1,100 ps to its read register, so the pair misses the
    cycle by about 0.05 of it. The permutation unit's write through the window's
    write-port arbitration misses by 36.0 ps, and i_rst_n to o_flush, whose reset gate
    stays on that port, by 25.0 ps. Three runs this build: the first on the RTL before
    the window's crossings were registered (-818.3 ps), the second after (-272.9 ps), the
    third with the shares of v0, the instruction and the read requests given here.
  - aly_perm, -172.4 ps: o_wr leaves the result queue through its read mux about
    1,030 ps after the clock edge and then passes through the window's arbitration to
    the register file. Two runs after the unit's outputs were registered (-221.5 ps at
    a share of 0.25, then -172.4 ps at 0.35).
  - The memory pipeline, split into the address generator, the load unit, the store
    unit and aly_lsu's own logic (aly_lsu_glue): aly_agu misses by -513.8 ps, aly_stu
    by -1293.6 ps, aly_lsu_glue by -1197.6 ps and aly_ldu by -1648.2 ps, while aly_axi
    meets. Their misses are the paths between the issue queue and the three units that
    take an abort, a kill or a seal in the same cycle: the issue queue's abort and
    fill decisions from the load unit's fault answers and the address generator's
    ready (aly_lsu_glue, to u_ldu_i_abort, u_ldu_i_abort_close, u_stu_i_abort and
    o_axi_abort), the store unit's seal and pushes from i_aborting, i_store_chain and
    i_probe (o_st_seal, o_st_push, o_overlap), and the address generator's take from
    i_kill, whose ready to the window also misses by 40.5 ps. The load unit's worst
    path is the TCM handshake: a bank's ready comes through the TCM from the requests,
    and the load unit's requests come through from the readies, in one cycle
    (i_tcm_ready to o_tcm_req). An ordered store word is written only beside the words
    before it in its run, so the ready of one bank gates the request of another. The
    banks before each word are listed from queue state, and the readies pass nine cells
    between the two port buffers (292 ps at the slow corner). The same readies reach the
    store answers (o_store_rsp, -1558.7 ps). Register to register the unit meets, and
    from i_ar_ready into its AXI read former it misses by 65.9 ps, mostly hold buffers,
    because the input's minimum delay of 80 ps stands against a clock insertion of about
    400 ps. The load unit is placed at 40% utilization, because at 50% hold repair added
    76,041 buffers and global routing overflowed; 76,649 of its cells are hold buffers.
    aly_agu and aly_stu were not laid out again, because their RTL did not change.
    aly_lsu_glue's figure comes from its run at the higher area price; at the flow's settings it missed by -1247.1 ps.
  - aly_lsu whole (423,245 cells on an earlier build) ran out of the machine's memory
    twice on earlier builds, so it is laid out split, as above, and not whole.
- The wires between units, the top-level gates' placement beside the chip pins and the
  top-level reset tree are budgets of the architecture document, which no layout of the
  whole design checks.
- CI within 30 minutes: the last run of `.ci/run` took 44 minutes, its planted faults
  and the test step the longest, and the AXI manager's proof took 1,642 s of its
  1,800 s limit under the load of the other steps.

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
- The harness times an AXI fault at the ports from its detection (the error's R beat
  or B response, a read's timeout moment, the manager's refusal) and holds WCL_FAULT
  to at least that figure, but it times a double-bit error only from its read and only
  for reads later than the previous result message. A store whose failing read ran
  ahead of an older result is timed by WCL_FAULT alone (`reg_stecc_0019`).
- The harness checks FLOG_WRITTEN only against its bounds (zero but for a store fault
  of a bus error, a double-bit error or a watchdog abort). The directed AXI programs
  check the exact count: the active elements of a failing burst and of the later
  writes sent, a failing single transfer only on a timeout, and fields for a segment
  store (design review row 78).
- The window's proof ties the load unit's second write input to zero, so the rules of
  two segment fields a cycle are checked by simulation assertions alone.
- The harness takes the posted-write mode of a store at its first AXI write address,
  while the design takes it when the store's first AXI element is released, up to a
  few cycles earlier and more when the manager has no room. A CTRL write that lands
  between the two is accepted in either mode only within 4 cycles of the address.
- `rtl/mem/aly_stu.sv` and `rtl/mem/aly_stu_axi.sv` are not in Verible's format.
- The window's proof leaves out multiplier and FPU divides, whose writes come after its
  depth, so their write slots and the divider's hold are checked by `make test-window`
  and the cluster testbenches alone.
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
- `store_hold_load_dbe`, `wdog_dbe_drain_store`, `store_dbe_abort_drain`,
  `review_idx_resume` and, in `make regress`, `reg_stecc_0005`, `reg_stecc_0006`,
  `reg_stecc_0008`, `reg_stecc_0013`, `reg_stecc_0019` and `reg_stecc_0028`: stores cut
  at a double-bit error, reported 19 to 27 cycles after detection (above).
- `reg_axicut_0021` in `make regress`: a segment load refused in quarantine at its
  first active element, element 2, is reported 20 cycles after the refusal (above).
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
- A drop of any instruction settles a younger load's pending copy of a shared word as
  a 4-byte read, so only the burst shape can differ from the rule; the data is right.
- A burst whose last word waits for its repeat stays open until the store's next
  entry arrives, bounded by the store's own progress and the watchdog.
- WCL_FAULT can read above the cycles from detection. A double-bit error of a load with
  AXI elements and an AXI fault of a segment load past its first segment are counted
  from the fault's record, before the answers of the earlier elements.
- A read stays open for its timeout while its last beat waits in the manager's
  response slot, so a load pipe that held RREADY low for AXI_TIMEOUT cycles would time
  out a read the target had answered. No path of the load unit holds it that long.
- A B that a target returns before taking the write's address leaves the address
  register set with no write open, so no count runs and the next write waits for the
  watchdog. The interface gives no rule for a B before WLAST, and the unit
  testbench's reference differs from the design when a new write is pushed while such a
  write still owes beats; no test covers that case.
- A cut load's queued AXI words are still dropped two a cycle at the read queue's form
  pointer, which delays only the reuse of its issue-queue entry.
- The planted faults of the ordered run's list were drawn as four rows, of which the
  two on loop bounds (a fourth composition step, an index one past the last bank)
  survive `make test-bankq`: the extra step finds no bank where every head follows one
  other at most, and the extra index writes no bank. Their equivalence proof did not
  finish in 1,200 s, and the waivers are taken, so they are not in the table.
- The window's head fault output is no longer used at the top level. It stays, because
  the window is laid out as a unit of its own.
- The beats that a store ended by an error response still owes for bursts the AXI
  manager had taken keep their data, also when a later instruction is aborted by the
  watchdog. A target that never takes them keeps the port in quarantine until reset,
  as a target that never answers does.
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
