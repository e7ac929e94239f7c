Design review
=============

The plan was worked through concrete cases before design work started, and again
later by a second pass over the same plan. Each row gives a case that failed
against the plan as it then stood, its severity, the fix or the reason for none,
and the test or run that covers it. Rows 1 to 12 come from the first pass, rows
13 to 18 from the second, rows 19 to 24 from the review of the pipelined
store writes, same-word merging and the FP reduction order, and rows 25 to 34 from
the review of the registered chunk summary, the sixteen-entry load hold buffer, the
long AXI read bursts, the address generator's kill rule and a store sequence that
spans consecutive stores, and rows 35 to 51 from the review and the models of the
store sequence as built, the segment walk under field 0, the window's retire on a
memory completion and a double-bit error under a store that covers its word. Rows 52,
53, 55 and 56 come from the review of the word shared by two element groups of an
unaligned unit-stride AXI store, and row 54 from the review of the jump to the first
active chunk and of the segment walk over inactive segments. The review of segment
loads that write two fields a cycle found no failing case. Rows 57 and 58 come from the
grant bound of the bank queue proofs and the programs written for it, rows 59 to 65
from the review of the fault cut (architecture, Traps and flush), and rows 66 and 67
from the review of the word shared by two element groups of an unaligned unit-stride
AXI load. Rows 68 to 80 come from the review of the rules proposed for the AXI manager
and the store unit before their RTL: a refusal in quarantine ends its instruction,
posted-write mode is held per store, an error response leaves offered bursts whole, and
a refused write never counts as possibly written. Those cases were worked by hand
against the rules and the RTL of that time. Rows 81 to 84 come from the review of the fault
report count taken from fault detection and row 85 from the review of a cut load that
completes before its queued AXI reads are answered, while the review of the per-transaction
AXI read timeout found no failing case. Rows 86 to 89 come from the review of the write
timeout of the AXI manager restarted only by the oldest write's own handshakes, and row 90
from the review of the ready path of the ordered store run. Their cases were worked by hand
and simulated on a copy of each module with the proposed logic. Rows 91 and 92 come from the
review of the AXI timeout under which a handshake in the cycle the count runs out no longer
saves the transaction. Its cases were simulated against the manager with that rule, on a
directed bench and on a copy of the unit testbench. Sections named here are those of the
Alytus-VPU architecture, the Alytus-VPU interface specification and the Memory ordering
specification. A test marked planned does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - 1
     - With the write barrier applied before every unit starts an op, each load of the
       matrix-vector loop waits for the previous load's check, so a column takes 22
       cycles instead of 16 and the FMA lanes are busy about 70% of the time.
       Exempting loads instead lets a TCM gather indexed by the destination of a
       failing AXI load write before the SLVERR is reported.
     - High
     - The barrier gates writes. Arithmetic EG ops wait before their pipes, TCM loads read
       at once and hold their data in the hold buffer until no older memory
       instruction is unchecked, and stores and AXI accesses wait for the same
       condition (Write barrier).
     - ``dv/tests/cases/axi_slverr_stride.S``. Matrix-vector utilization in
       ``make test-top``: planned.
   * - 2
     - vluxei64 v8, (a0), v8 faults at element 5. The flush leaves dispatch's
       speculative vstart at 0, so the load sent again restarts at element 0 with
       loaded data as indices, and a scatter would write elements 0 to 4 twice.
     - High
     - The flush restores vstart together with vtype, vl and vxrm (Traps and
       flush).
     - ``dv/tests/cases/scatter_one_address.S``,
       ``dv/tests/cases/ecc_resume.S``, ``dv/tests/cases/review_idx_resume.S``
       (indexed load over its own index register, resumed at element 5),
       ``dv/tests/cases/resume_vstart.S``.
   * - 3
     - A subordinate write to a word lands between the read and the write-back of
       a vector read-modify-write of that word, or the other way round. The
       write-back restores stale bytes and both sides get OKAY.
     - High
     - A read-modify-write is atomic per word against both ports. Every request is
       compared with the held word, matching writes merge into it and matching
       reads are served from it (Accesses that meet on one word).
     - ``make test-tcm`` (port interleavings on one word), ``make model``.
   * - 4
     - vmflt v0, then vadd at LMUL 4 masked by v0, then vmfgt v0. The second
       compare writes v0 after the add has read it once, and the add's later EG
       ops use the new mask.
     - High
     - Whole-group sources, masks included, count as read only when the reader's
       last EG op has left the window (Scoreboard and chaining).
     - ``make test-window`` (mask producer, masked consumer, next mask producer),
       ``dv/tests/cases/mask_hazard.S``.
   * - 5
     - With vill set or vl = 0, vs8r.v saves nothing or traps and vmv.x.s returns
       nothing. A resumed vs8r.v with vstart 40 and vl 16 stores nothing.
     - Medium
     - vset{i}vl{i} and whole-register loads, stores and moves are legal with vill
       set. Early completion uses each instruction's own element count, and scalar
       reads of element 0 ignore vl (Traps and flush).
     - ``dv/tests/cases/vtype_reserved.S``, ``dv/tests/cases/whole_mask_vill.S``.
   * - 6
     - A watchdog counting from the first request reports a load to a hung AXI
       target behind 240 cycles of FMAs (budget 64) after about 256 cycles instead
       of 96, and aborts a healthy store that waits for data from a slow divide
       after younger instructions have written.
     - High
     - The counter runs only while the instruction is the oldest and unchecked,
       and a store is checked only when all its writes are performed or
       acknowledged (Watchdog).
     - Abort time against budget + 32 with a silent AXI target behind long
       arithmetic in ``make test-lsu`` (loads, a strided store, a gather, budget 0,
       slow TCM with random budgets, each resumed and checked for exactly-once
       writes). At the top level ``dv/tests/cases/axi_watchdog_behind.S`` (hung
       load behind a divide chain, budget 64), ``axi_watchdog_load.S`` and
       ``axi_watchdog_store.S``, with the abort time checked by the harness.
   * - 7
     - vsoxei16 at SEW 16 with 256 elements in distinct words of bank 0 needs a
       read and a write slot per element, 586 cycles against a bound of 313.
       With the pipelined partial-word writes of rows 20 to 22 this case takes
       604 cycles, inside the design's own figure of ceil(16n/7) + 20 = 606.
     - High
     - None. One-port macros with a 64 + 8 bit word cannot merge a narrow element
       without a read. The miss is listed among the known target misses with its measured
       figure.
     - ``make test-bound``, worst case for every element width and pattern.
       The narrow scatter classes are listed misses.
   * - 8
     - vluxseg8ei16 at SEW 8 with 64 segments of 8 bytes in bank 0 makes one
       request per field, 512 bank requests and 586 cycles against 94.
     - Medium
     - Segment accesses request once per 64-bit word a segment touches, so each
       segment uses each bank at most once (n is counted as row 19 says). Built
       for segment loads and stores.
     - ``make test-lsu`` (requests per word for segment stores, precise field
       faults of segment loads and stores), ``make test-lsu-segload`` (requests per
       word for segment loads), ``make test-bound`` (segment classes).
   * - 9
     - A store to an AXI target that never answers is aborted, but the abandoned
       write keeps store drained low and the core's next fence never completes.
     - Medium
     - Abandoned transactions are not counted in store drained, and a quarantine
       status bit shows them (Store drained).
     - ``make test-axi`` (quarantine). At the top level
       ``dv/tests/cases/axi_watchdog_store.S`` and ``axi_timeout.S`` (abort on a
       hung target, fence, TCM work during the quarantine, its end).
   * - 10
     - The VPU is reset after 6 of 16 W beats of a burst. After reset the beats of
       a new burst complete the old one at the old address.
     - High
     - The VPU reset is also the reset of its AXI and APB interfaces, and the
       interconnect resets its side together with the VPU (Clock and reset).
     - ``dv/tests/cases/reset_busy.S``, ``dv/tests/cases/reset_first.S``.
   * - 11
     - The rule that a store writes only as the oldest unchecked memory
       instruction never lets a store behind a checked one drain.
     - Low
     - A store writes when no older memory instruction is unchecked (Write
       barrier).
     - ``dv/tests/cases/smoke_unit_stride.S``, ``make model``.
   * - 12
     - A double-bit error on the last element of a long load is detected after the
       load became the oldest, so it cannot be reported within 16 cycles of that
       moment.
     - Medium
     - The 16 cycles count from the later of the instruction becoming the oldest
       and the fault being detected (Result).
     - WCL_FAULT read and checked against 16 cycles at the end of every
       ``make test-top`` program.
   * - 13
     - A slow vfdiv writes v8 at LMUL 1 and a vadd writes v9. A reader of v8-v9 at
       LMUL 2 records only the vadd as its writer and reads v8 before the divide
       has written it. Likewise a vl = 1 vadd into the first EG of a divide's group
       hides the divide from a reader of the whole group.
     - High
     - Each source and destination group records every older writer in flight
       that overlaps it, one bit per window entry, and the read-after-write and
       write-after-write rules apply to all of them (Scoreboard and chaining).
     - ``make test-window`` (both directed hazards), ``dv/tests/cases/chain_alu.S``.
   * - 14
     - vse32 with vl = 7 starts at byte 4 of a bank-0 word. Banks 1 to 3 are
       written while bank 0 still reads for its read-modify-write, whose read then
       finds a double-bit error, so the fault at vstart 0 leaves elements 1 to 6 in
       memory. A watchdog abort that drops element 0 from a busy bank queue after
       element 1 has landed makes the resume write element 1 twice.
     - High
     - A store element is performed only when no earlier element of the store can
       still fault, and the flush and the abort drop held store bytes that are not
       released (rules M1 and M2 of Memory ordering).
     - ``make model``, ``dv/tests/cases/store_ecc_first_word.S`` (T1),
       ``dv/tests/cases/review_idx_resume.S`` (T2), aborted scatters resumed and
       checked for exactly-once writes in ``make test-lsu``.
   * - 15
     - A store sent behind a slow divide is still in the instruction buffer or
       the window when the core's fence samples store drained. A flag built from
       the store queue and the AXI responses is high, the fence completes and a DMA
       reads the old buffer.
     - High
     - Store drained is low from the cycle after the core hands a store over until
       that store retires, is killed or is flushed (Store drained, rule M5).
     - ``dv/tests/cases/store_fence_dma.S``, ``make model``.
   * - 16
     - Region 0 is a 4 KiB NAPOT range without W inside region 1, a larger range
       with R and W. A U-mode vector store to the page passes because region 1
       grants it, while the scalar core would fault. In M mode an unlocked region
       without W would wrongly deny a store.
     - High
     - The lowest-numbered region that matches any byte of the element decides. It
       must contain the whole element and grant the access, and in M mode an
       unlocked region's permissions are not applied (PMP mirror and interrupt).
     - ``make test-lsu`` (a hole inside an open region, locked region in machine
       mode), ``dv/tests/cases/pmp_last_active.S``,
       ``dv/tests/cases/pmp_priority_m.S``.
   * - 17
     - A four-beat write burst to AXI, the target takes AW and two beats and holds
       WREADY low until the timeout. Dropping the transaction withdraws WVALID and
       never sends WLAST, so a recovering target and the interconnect's write path
       stay blocked and the response that would end the quarantine never comes.
     - High
     - After a timeout or an abort every asserted valid and its payload are held
       until accepted, the remaining W beats are sent with WSTRB = 0, and the
       write counts as possibly written (AXI4 manager).
     - ``make test-axi`` (WREADY held low after two beats), ``make model``.
   * - 18
     - vluxei8 at SEW 8, LMUL 8 and vl = 512 with only element 511 active. The
       address generator walks every index group and reaches the element after
       about 128 cycles against a bound of 22.
     - High
     - The address generator selects up to four next active elements from the
       mask and passes over inactive index groups. The window sends a memory
       access of any form only in the chunks that hold an active element and
       moves from one such chunk straight to the next, so an access with one
       active element sends one op, and a strided or segment op starts at its
       first active element (Memory system).
     - ``dv/tests/cases/review_sparse_gather.S`` checks the result and
       ``dv/tests/cases/masked_sparse_cycles.S`` the other forms.
       ``make test-lsu`` measures gathers with 1 to 16 active elements at the end
       of the group (11 cycles from the first op for one active element), and
       ``make test-bound-full`` measures gathers with only the last element
       active at 19 or 20 cycles and scatters at 21 to 24 cycles against 22. The
       scatter classes over 22 stay listed in ``dv/tests/bound_known.txt``.
   * - 19
     - vluxseg8ei8 at SEW 64: each segment is eight words, two cycles at four requests a
       cycle, against 8/7 of a cycle when n counts segments. Counting segments made the
       bound unreachable for every segment of more than four words.
     - High
     - n counts every active element moved, s x nf for a segment access of s active
       segments with nf fields (Budgets, Indexed access). This replaces the count of row 8.
     - ``make test-bound`` counts n that way for every segment class; the
       segment classes that miss are listed in ``dv/tests/bound_known.txt``.
   * - 20
     - vsuxei8 with vl = 3 and indices 0, 64 and 1. Elements 0 and 2 land in word A,
       element 1 in word B of the same bank, which holds a double-bit error. Element 2
       merges into A while A is held for element 0, A is written with it, and B then
       faults at vstart 1. Memory holds element 2 and the resume writes it again, and the
       ordered form performs element 2 before element 1.
     - High
     - A later request of a store that matches a word held for an earlier element waits
       until that word is written, unless it is the next element of a consecutive merge
       (Stores).
     - ``dv/tests/cases/store_merge_held_dbe.S`` (unordered and ordered forms,
       double-bit error injected on word B, resumed), ``make test-bankq``.
   * - 21
     - vsuxei64 with vl = 2, element 0 to AXI and element 1 a full TCM word. Element 1 is
       written while element 0's write is in flight, and element 0 then gets SLVERR at
       vstart 0. Likewise a watchdog abort drops elements 2 and 3 from bank 1 while
       element 4 is held in bank 0 waiting for them, so the abort never ends or the word
       stays held.
     - High
     - The commit point waits for each earlier element's final outcome, partial reads
       start only while every earlier element is in TCM, and the pending bytes of later
       elements are dropped whatever way an element ends unperformed, aborts included
       (rule M2).
     - ``dv/tests/cases/scatter_axi_slverr_tcm.S``,
       ``dv/tests/cases/store_abort_held_merge.S`` (abort time checked against
       budget + 32, resumed from vstart), ``make test-bankq`` (aborts and cuts), ``make model``.
   * - 22
     - Word A is held for element 1 while element 0's read in another bank finds a
       double-bit error. A DMA full-word write to A in its slot is merged into the held
       word and acknowledged, and dropping the held merge then loses the DMA's data. A DMA
       read returns element 1's uncommitted byte.
     - High
     - A held word keeps memory's base value apart from the store's pending bytes.
       Subordinate accesses read and update the base in their own slot, a commit writes
       base plus pending bytes, and a fault drops only the pending bytes.
     - ``dv/tests/cases/dma_held_word.S`` (memory compared byte by byte),
       ``make test-bankq`` (subordinate writes to held words), ``make model``.
   * - 23
     - vsoxei64 with every index 0 to a device FIFO register on AXI and vl = 8. Same-word
       merging makes one write of the last element instead of eight, and vsse64 with
       stride 0 does the same.
     - High
     - Merging applies to TCM elements only, and every strided or indexed AXI element is
       a transfer of its own. A merged TCM write performs its elements in element order.
     - ``dv/tests/cases/axi_one_address_stores.S`` (the L2 model counts eight
       writes in element order for each form).
   * - 24
     - vfredusum at FP64 with round to nearest even and vs2 = {1e16, 1, 1, 1, -1e16, 1,
       1, 1}. Element order gives 3.0 with NX, while any lane tree gives 6.0 exactly, and
       every register write is compared with Spike.
     - High
     - vfredusum and vfwredusum follow the ordered sequence at one element per adder
       latency. Only vfredmin and vfredmax, whose result and flags do not depend on order,
       reduce as a tree.
     - ``dv/tests/cases/fred_order.S``, compared with Spike by ``make spike-check``;
       ``dv/tests/cases/fred_edges.S`` and ``fred_cycles.S`` (``make test-fred``).
   * - 25
     - A masked access whose mask becomes final while it is already the memory
       candidate (vlm.v v0 followed at once by a masked vsuxei8). With the chunk summary
       registered from the v0 shadow, the first op issues one cycle later than from raw
       v0, so every masked class of the bound harness gets one cycle longer and a
       one-element scatter at 22 cycles goes over.
     - High
     - The summary is formed from v0 after the cycle's writes and counts once the mask is
       final in that cycle, so it serves in the cycle raw v0 did.
     - ``make test-bound`` (figures unchanged by the summary), window testbench cycle
       counts unchanged on its eight seeds.
   * - 26
     - The registered summary stays valid for a cycle after the candidate's last op
       issues with the memory queue empty.
     - Low
     - The summary is cleared on a last issue and on a drop without a load.
     - ``a_chunks_current`` in ``make test-window`` and in the window proof (``make formal``).
   * - 27
     - vluxseg8ei64 with two groups of eight fields in the sixteen-entry hold buffer and
       a double-bit error on the first word of the second group. Seven entries of the
       first group are written and eight of the second skipped one a cycle, so the
       result message comes about 18 cycles after detection against 16.
     - High
     - A load that traps reports done at its first skipped EG and the later EGs are
       skipped by a flag, so the queue completes it once its reads are back (6 cycles
       from the error to done). When every field EG of the second group holds an
       earlier segment, all 16 are still written, since segment fields are written two
       a cycle in 8 cycles, and the result message comes at most 10 cycles after the later
       of the fault record and the load becoming oldest.
     - ``dv/tests/cases/seg_dbe_two_groups.S``, ``seg_fault_report_worst.S`` and
       ``seg_pair_dbe_fields.S`` with the fault report bound of the testbench
       (``make test-top``).
   * - 28
     - A watchdog abort of an eight-field segment load with two groups in the hold
       buffer has up to eight more EGs to drain, against a watchdog margin of 3 cycles
       measured before the change.
     - Medium
     - No change beyond the early done of row 27. The worst abort measured over the
       top-level programs stays at 29 cycles over budget (limit 32).
     - Planned: a directed abort of a two-group segment load.
   * - 29
     - vle64 vl 64 at an address whose first element group is outside TCM and the rest
       inside it: the AXI read burst of the first group never closes, because no later
       AXI word of the run arrives, and the load waits for its watchdog.
     - High
     - A run also ends at an accepted beat that has no AXI load word, at a store beat and
       at a beat whose last word is in TCM.
     - ``dv/tests/cases/axi_run_tcm_edge.S``.
   * - 30
     - vle32 vl 128 at an address 4 bytes past a word boundary with an L2 latency of
       100 cycles: eight unaligned element groups of five words do not fit the 32-word
       read queue.
     - High
     - No fault: an address generator beat is taken only when the queue has room for its
       words, so the queue limits the AXI load words in flight to 32.
     - ``queue_room_a`` in every run, ``dv/tests/cases/axi_run_tcm_edge.S``.
   * - 31
     - The AXI manager proof at depth 20 covers one padded eight-beat burst and part of
       the next transaction, not two whole eight-beat bursts.
     - Low
     - None. The depth is stated with the proof.
     - ``make formal`` (AXI manager, depth 20, bursts of up to eight beats).
   * - 32
     - A watchdog abort reaches the address generator after the aborted instruction's
       last op has left stage 1 and the instruction completes without a trap. The kill
       state, cleared only by that last op, stays set and the next instruction on the
       same window tag loses its ops.
     - High
     - Ops already queued are marked at the kill, later ops as they are captured while the
       instruction is the oldest, and the kill ends when the instruction retires or is
       flushed.
     - ``tb_agu_kill`` (``make test-lsu``), ``dv/tests/cases/wdog_kill_tcm_tag_reuse.S``
       and ``wdog_kill_axi_tag_reuse.S``.
   * - 33
     - A store sequence that spans consecutive stores S1 and S2: a watchdog abort of S1
       after its last word is held, with the first read of S2 in flight, puts the abort
       cut inside S2. The cut never ends while S2's words are held, so S2 ends with a
       watchdog fault of its own. A double-bit error in S2 under S1's cut has the same
       gap.
     - High
     - The abort cut keeps the aborted instruction's issue-queue entry, drops only its
       words and ends when none of them is left. A double-bit error sets a failure cut
       of its own (row 35).
     - ``make model`` (store commit), ``store_seq_abort.S``, ``store_seq_abort_ecc.S``,
       ``store_chain_abort.S``.
   * - 34
     - The same change checked against the bank pipeline model, which has no commit
       point, instead of the store commit model.
     - Medium
     - The store commit model has two stores of 2 + 2 elements, and the end of each
       store is checked on its own.
     - ``make model``.
   * - 35
     - With one cut register, a double-bit error in S2 replaces S1's abort cut at the
       abort cut's word, so S2 faults at an element whose word was read clean.
     - Medium
     - Two cuts: a failure cut from the lowest failing word, and the abort cut that
       drops only the aborted instruction's words. A head is written only when behind
       neither.
     - ``make model``, ``store_chain_abort.S`` (double-bit error on the second store's second word).
   * - 36
     - An abort cut that ends once no word of the aborted store is left also ends
       after it has dropped one of them, so S2's held words are written before S1's
       trap.
     - High
     - An abort cut that drops a word of its own instruction becomes a failure cut, with
       the loss recorded in the cycle of the drop.
     - ``make model``, ``store_seq_abort.S``, assertion ``abort_drop_lost_a``.
   * - 37
     - A store chained while an abort is in progress, after elements of the aborted
       store were dropped in the store data queue, writes before the aborted store's
       trap.
     - High
     - No store follows another from the abort until the aborted instruction
       completes.
     - ``make model``, assertion ``tcm_barrier_a``.
   * - 38
     - An unordered store chained behind an ordered scatter is written through the
       commit point while the scatter's next ordered word waits for its turn, and that
       word is never written (hang).
     - High
     - An ordered scatter is never followed by a chained store. The proofs keep every
       word of a run ordered or none.
     - ``make test-lsu``, ``store_seq_ordered.S``, ``store_chain_scatter.S``.
   * - 39
     - A flush in the cycle a partial store word's read is granted leaves its bank
       queue entry with neither outcome, and after as many such flushes as the queue
       has entries the bank takes no push (found by ``make formal``).
     - Medium
     - The entry retires when its read is granted in the flush cycle.
     - ``make formal`` (bank tasks, ``entry_retires_a``).
   * - 40
     - After a double-bit error cut the store keeps pushing words that are dropped,
       the commit point stays at the cut and the push sequence runs more than half its
       range ahead, so sequence comparisons wrap (``seq_window_a``).
     - Medium
     - Store words pushed under a failure cut take no new numbers, and the cut drops
       them.
     - Generated programs ``reg_stecc`` (``make regress-store``), assertion ``seq_window_a``.
   * - 41
     - The two-store model leaves out the subordinate port's writes.
     - Low
     - Not changed, because one fixed subordinate write takes the model past five minutes.
       The subordinate write rule rests on the bank pipeline model.
     - ``make model`` (bank pipeline), ``store_chain_dma.S``.
   * - 42
     - A segment load walked under field 0: a watchdog abort inside a group's walk, or
       between its walk and its last field op, loses fields 1 to nf - 1 of the walked
       segments and reports vstart past them.
     - High
     - The fault position moves to the walk's end only at the group's last field op,
       which also closes field 0's entry. An abort closes every entry of the load.
     - ``tb_lsu`` abort sweep at every budget from 4 to 40 (``make test-lsu``), ``seg_abort_sweep.S``.
   * - 43
     - The assertion that a segment word merges only into its own entries contradicts
       the case of an aborted load's late words landing in reserved entries.
     - Medium
     - A segment word never merges into another queue entry's hold entry. The
       assertion is kept.
     - ``seg_owner_a`` in every run, ``seg_abort_sweep.S``.
   * - 44
     - A segment load op without an active element has no walk beat to allocate field
       0's entry.
     - Low
     - It sends one empty beat and reserves nothing.
     - ``seg_field_faults.S``.
   * - 45
     - A segment store's last field op sends its walk beats in its first cycle, with
       its own data bypassed into the word, which adds a path.
     - Low
     - None needed: the path is not the address generator's worst (``make synth-unit``).
     - ``make synth-unit``.
   * - 46
     - Writing two fields a cycle, on the register file's second write port, is not in
       the change.
     - Question
     - Built later, after a review of its own: the load unit writes the next field of the
       head's group on write port 0 in a cycle that no fixed pipe has reserved, granted
       from the registered reservation (Register-file ports).
     - ``seg_pair_port0.S``, ``seg_pair_dbe_fields.S``, ``seg_pair_mask_flush.S``,
       ``seg_fault_report_worst.S``, ``make test-lsu``.
   * - 47
     - An access allocated in the cycle its v0-writing load completes takes its
       allocation-time chunk summary from v0 before that cycle's write.
     - Medium
     - A mask counts as final at allocation only in a cycle without a memory
       completion.
     - ``make formal`` (window, ``a_first_lowest``), ``mask_alloc_load.S``, ``a_chunks_current``.
   * - 48
     - The memory candidate loaded at allocation uses a second copy of the first-op
       logic, which can drift from the queue path's copy.
     - Medium
     - One function serves both paths, and ``a_alloc_load_same`` checks the loaded
       candidate against the entry's record.
     - ``make test-window``, ``make test-top``.
   * - 49
     - Retire on the memory completion and the allocation-time candidate add logic
       beside the window's worst paths.
     - Low
     - None needed: no new worst path in ``make synth-unit``.
     - ``make synth-unit``, ``make pnr`` (window).
   * - 50
     - Once stores chain, a word of S2 could merge into S1's failing held word (S1
       vse8 vl 1 to byte 0 of a word, S2 vse8 vl 7 to its bytes 1 to 7).
     - High
     - Merges join only words of the same store.
     - ``store_chain_dbe.S``.
   * - 51
     - The cycle in which a double-bit error under a store counts as detected is not
       stated once a failed word waits for later elements.
     - Low
     - It counts as detected when the sealed word faults (memory ordering, Faults,
       aborts and flush).
     - ``ecc_split_word_partial.S``, the fault report check of every top-level program.
   * - 52
     - A store's first entry could link to the last entry of an older store that held
       the same issue-queue slot and window tag (S1 vse32.v vl 8 at 0x8000_0004, seven
       TCM loads, eight vadd, S2 vse32.v vl 8 at 0x8000_0024) and start a burst as the
       repeat of S1's last word, keeping stale strobes of the W buffer slot.
     - High
     - The record of the last pushed entry is cleared by the store's last beat, the
       flush and reset, and a burst start always writes its first word whole.
     - ``axi_unaligned_store_reuse.S``, assertion ``repeat_joins_a``.
   * - 53
     - A unit-stride beat that fails its PMP or range check on one word is replayed by
       element, and its earlier words then go out as single transfers instead of the
       bursts of the interface specification.
     - Low
     - None in this change, which leaves the address generator as it is. Listed among
       the known issues.
     - ``axi_burst_pmp_word.S``, a known failure.
   * - 54
     - The assertions on the first op and on enabled elements read the candidate
       register, so a correct jump (vmseq writes v0 with element 40 of a SEW 32 vle32
       alone active, the op is offered at chunk 5 while the register holds chunk 0)
       fires them.
     - Low
     - They are restated on the offered op: a fresh memory op issues at the lowest
       chunk of the summary, and every memory op but the lone one has an enabled
       element.
     - ``make test-window``, ``make formal`` (window), ``empty_first_chunk.S``.
   * - 55
     - A vse32.v with vl = 9 at 0x8000_0004 and v0 = 0x180 waits behind an older TCM
       load, so the tail copy of 0x8000_0020 (element 7) and its repeat (element 8) leave
       in the release that starts the burst. If every slot of that release were tested
       against the open burst, the repeat would be written as a new word over its first
       copy and element 7 would be lost with OKAY.
     - High
     - Only the first slot of a release is tested against the open burst. A later slot
       joins the word before it by its own repeat bit (architecture, Memory system).
     - Planned: a top-level program with both copies queued behind the write barrier,
       expecting one 8-byte write at 0x8000_0020 with every strobe of the word set.
   * - 56
     - With posted writes, an error recorded while a later burst of the same store is
       open closes that burst short and sends it. A vse16.v with vl = 255 at 0x800E_18D8
       and SLVERR on the first burst sends 6 beats at 0x800E_1A50 instead of 8, all after
       the faulting element.
     - Medium
     - An open burst of a store whose fault is recorded is withdrawn whole, so a burst
       goes out whole or not at all (interface specification, AXI4 manager).
     - ``axi_posted_burst_shape.S``.
   * - 57
     - A partial store word whose read returns a double-bit error is the last held
       word of its bank, and a younger load of that word enters the bank queue ahead
       of the store's next word, which happens when the release pauses for a watchdog
       abort of an older store that the store follows. The load waits for the held
       word, the held word waits for its seal and the next word waits behind the
       load, so the bank stalls until the store's own watchdog abort, which reports
       an abort instead of the double-bit error.
     - High
     - The last held word is sealed when a load of its word is at the head of the
       bank queue (Memory ordering, Faults, aborts and flush).
     - ``dv/tests/cases/store_hold_load_dbe.S``, ``make test-bankq`` (a load between a
       failing word and the next).
   * - 58
     - A watchdog abort of a store lands while the failure cut of the store's own
       failed word is still dropping its later words. The dropped words are answered
       without a recorded loss of the abort, and the bank queue's assertion stops the
       simulation, although the store faults at the failed element as it must.
     - Low
     - The assertion accepts a failure cut at or before the abort cut, because that
       cut stands until the flush.
     - ``dv/tests/cases/store_dbe_abort_drain.S``.
   * - 59
     - A fault cut of a store with a check fault waits on a failed word below it that is
       never sealed, and a cut that blocks the watchdog leaves it hanging.
     - High
     - Only response faults are cut, since a check fault stops the walk. The watchdog
       stays armed during a cut and takes over as a normal abort at its budget.
     - Not exercised: the bank-queue stall it needs no longer occurs.
   * - 60
     - A store cut while its store data queue still holds elements below the fault would
       drop them.
     - High
     - A store is cut only once its store data queue holds no element below the fault.
     - ``store_fault_cut.S``.
   * - 61
     - A cut load that waits for its later reads, up to a full bank queue of them, misses
       the report bound.
     - High
     - A cut load completes without waiting for its reads. Its queue entry is not taken
       again until they are back, so none reaches a younger load.
     - ``tcm_fault_latency.S``, ``sub_fault_cut.S``, ``make test-lsu``.
   * - 62
     - The planned cycle count from the macro read to the result message was one cycle
       short.
     - Low
     - Figures are taken from the testbench instead.
     - ``tcm_fault_latency.S``, ``axi_fault_latency.S``.
   * - 63
     - A load whose earlier elements wait in one bank queue cannot report within 16 cycles
       of the failing read while keeping the trap precise.
     - Medium
     - A fault counts as detected once every earlier element has its outcome (interface
       specification, Result).
     - ``store_fault_cut.S``.
   * - 64
     - A cut and a watchdog budget that runs out in the same cycle give different fault
       log, interrupt and counter results.
     - Low
     - The cut wins, as the interface specification (Watchdog) states. After such a
       tie the watchdog is not armed again for that instruction, so that cut has no
       watchdog behind it (listed among the known issues).
     - None.
   * - 65
     - A segment cut that waits for every field op of the group also waits for fields
       above the fault.
     - Medium
     - In the first segment of a group only the field ops below the fault are waited for.
       A fault in a later segment still waits for the whole group, listed among the known
       issues.
     - ``tcm_fault_latency.S``, ``seg_dbe_two_groups.S``, ``seg_fault_cut_late.S`` (a known
       failure).
   * - 66
     - A beat that carries three queue entries is held for one cycle, and the read timer
       restarts only when the load unit takes a beat. Every shared word of a load whose
       base lies 1 to 4 bytes past a word now makes such a beat (vle32.v vl 32 at
       0x8000_0004: the beat of word 0x20 holds both copies and word 0x28), so a target
       that answers that beat in the last cycle AXI_TIMEOUT allows gets a timeout, and
       the load traps at element 9 with elements 7 and 8 written from the beat.
     - Low
     - None in this change. The timer should also restart when a beat enters the
       response slot. Listed among the known issues.
     - Planned: a response in the last allowed cycle into a held beat.
   * - 67
     - The first copy of a shared word whose bytes lie in one half is placed
       provisionally and rewritten when the next word, the end of the run or a drop
       arrives, while the architecture said that a queued word's burst and beat are
       fixed from the word queued before it and described the shared word for stores
       only.
     - Low
     - The architecture (Memory system) describes the pending copy, the repeat that
       joins it and the 4-byte read that otherwise ends the run.
     - Document check.
   * - 68
     - Posted vse64.v with vl = 64 at 0x8000_0000 (four bursts of 8 beats). Burst 0 gets
       SLVERR after the addresses of bursts 1 and 2 are taken, and the target then holds
       WREADY low. If the beats of offered bursts keep coming from the store unit, an
       abandoned write is answered to the store only after its beats have gone, so the
       store never drains. The watchdog that stays armed during the cut fires, but the
       manager is already in quarantine and ignores the abort, so the store hangs. With
       one beat a cycle the 16 owed beats still put the report past 16 cycles.
     - High
     - The manager answers an abandoned or refused write to the store unit at once,
       not after its beats. The store unit's W buffer sends the offered bursts on its
       own, across completion and flush, and the count of possibly written elements
       is taken from the transactions the manager had taken at the cut.
     - ``axi_posted_error_wready_hold.S`` (WREADY held low for good) and the AXI manager
       testbench's abort_keep_data (WREADY held low, then released). Planned: WREADY held
       low for 200 cycles at the top level.
   * - 69
     - The same store is resumed at vstart 0 while the beats of the dead bursts are still
       owed. They fill the 16-beat W buffer and the write tracker, so the resumed store's
       first AXI write is never offered and never refused. It ends as a watchdog abort
       (source 9, tval 0) at its budget instead of a refusal (source 10) within the
       report bound.
     - High
     - In quarantine the store unit refuses an AXI element at its release, without a W
       buffer slot or a tracker slot. Alternatively room ignores dead transactions, and
       a refused entry is answered without waiting for the entries ahead of it.
     - ``axi_posted_error_wready_hold.S``, a known failure: the resumed store is reported
       17 cycles after becoming oldest, 12 after its refusal.
   * - 70
     - "Offered" is not defined for the bursts that an error response leaves whole. A
       burst whose address waits in the store unit's address register when burst 0's
       SLVERR arrives is withdrawn at the cut, and in quarantine the manager would refuse
       it. A burst taken by the manager in the cycles between the error reaching the
       store unit and the cut goes out whole, although it was offered after the error.
     - Medium
     - A later burst that the manager has taken before the cut is sent whole and counted
       in FLOG_WRITTEN. A burst not taken by then is withdrawn with its beats and never
       sent. The store unit's address register checks the fault record of its own cycle,
       as the head AXI element does, so nothing is taken after the error is recorded.
     - ``axi_posted_burst_tear.S`` (a burst offered in the cycle of the error),
       ``axi_posted_burst_tear_stalls.S`` (AWREADY stalled at random) and
       ``axi_posted_error_taken.S`` (the third of four bursts offered when the first
       fails: sent whole, the fourth never, FLOG_WRITTEN 192). Planned: AWREADY delayed
       so that the error arrives with a burst in each of the two address registers.
   * - 71
     - After a write timeout in burst 0, bursts 1 to 3 whose addresses the interconnect
       has accepted still owe 8 beats each, but the rule allows WSTRB = 0 only for the open
       burst. A watchdog abort between an error response and its cut zero-fills a burst
       that the rule promises whole.
     - Medium
     - After a timeout or a watchdog abort every owed W beat is sent with WSTRB = 0, for
       the open burst and every later burst whose address the manager has taken. After an
       error response alone the owed beats carry their data, and a timeout or abort before
       the cut switches the rest to WSTRB = 0. Every such burst is counted.
     - ``make test-axi``, planned: a timeout with three later bursts taken, and an abort
       timed between an error response and its cut.
   * - 72
     - vle64.v on AXI is refused at element 0 and the quarantine ends three cycles later.
       The flush resets the issue queue, so the resumed load takes the same index. If the
       manager keeps the refusal mark of that index, every read of the resumed load is
       dropped and the load traps with source 10 on every resume while the bus is
       healthy.
     - High
     - The mark is set at the refusal and cleared when its instruction completes or is
       flushed, and by reset, so every request carries its instruction index.
       Alternatively the load and store units refuse at release from the quarantine flag
       and stop the instruction's AXI release in the same cycle.
     - ``axi_quarantine_resume.S`` (the quarantine ending 6 to 10 cycles before the
       report of the refusal, resumed loads and stores) and ``axi_quarantine_load_stop.S``
       (the quarantine ending in the walk of a refused load, then a load that completes).
   * - 73
     - vle64ff.v with vl = 8, elements 0 to 3 in the last 32 bytes of the TCM and 4 to 7
       on AXI, port in quarantine. Element 4 is refused. A fault-only-first load that
       faults above element 0 trims vl and is never cut, while the rule says the refusal
       ends it through the fault cut. No flush follows, yet the reads of elements 5 to 7
       must still stay off the bus.
     - Medium
     - A refusal ends the instruction as an error response at that element does, through
       the fault cut or, for a fault-only-first load above element 0, by trimming vl. The
       refusal mark is cleared at completion.
     - ``axi_quarantine_refused.S`` checks the trim of a fault-only-first load refused at
       element 2. Planned: the same with the quarantine ending during the load, expecting
       no read at or beyond the trimmed vl on the bus.
   * - 74
     - A report "within the bound counted from the refusal" cannot be met. A vle64.v
       refused while an older vfredosum.vs at SEW 64, LMUL 8, vl = 64 still runs (326
       cycles) can only report after the sum retires.
     - Low
     - The refusal counts as the element's response for the report bound (interface
       specification, Result).
     - The fault report check of every top-level program.
   * - 75
     - A refusal counts in no error counter and sets no interrupt bit, while "a fault like
       an error response" suggests ERRCNT[6] and AXI_ERROR, and would also send later
       bursts whole.
     - Low
     - A refusal is a fault of its element with source 10. It counts in no ERRCNT entry
       and sets no IRQ_STATUS bit, because the timeout or abort that started the
       quarantine was counted, and no later transaction of its instruction reaches the
       bus.
     - ``axi_quarantine_store_written.S`` checks that ERRCNT[6] to ERRCNT[8] and
       IRQ_STATUS stay unchanged over nine refusals.
   * - 76
     - vsse64.v in precise mode. Element 3's address and data are taken by the target
       and no response has come when the watchdog aborts. "A failing single transfer
       counts only on a timeout" gives FLOG_WRITTEN = 0, yet element 3 may have been
       written.
     - Medium
     - A failing single transfer counts when it was abandoned, by a timeout or a watchdog
       abort.
     - ``axi_watchdog_store.S`` (strided store aborted with element 3 open) expects
       FLOG_WRITTEN = 1.
   * - 77
     - Posted vsse64.v with vl = 8, all on AXI, while a quarantine left by an earlier trap
       stands. Every write is refused, or dropped after the quarantine ends.
       FLOG_WRITTEN must be 0. The present count gives 8, because a refused answer is
       counted as a timeout and marks every later answer of the store, and "later writes
       that were offered" would count the dropped ones as well.
     - Medium
     - FLOG_WRITTEN counts the active elements of transactions that reached the bus. That
       is a failing unit-stride transaction, a failing single transfer that was abandoned,
       and every later transaction of the store that reached the bus. A refused or dropped
       transaction never counts, and no refused answer marks later ones.
     - ``axi_quarantine_store_written.S`` (every store form refused in a quarantine that
       does not end, a posted vsse64.v with vl = 8 among them) and the posted store of
       ``axi_quarantine_load_stop.S`` (the quarantine ending during the store) expect
       FLOG_WRITTEN = 0.
   * - 78
     - A vse16.v with vl = 4 at 0x8000_0000 is one 8-byte transfer carrying four elements.
       On SLVERR a model written from the rule counts none as possibly written, while the
       store unit counts every unit-stride transaction as a burst. For segment accesses
       FLOG_ELEM is a segment index, but the transfers are fields.
     - Low
     - Every unit-stride transaction counts as a burst. For segment accesses FLOG_WRITTEN
       counts fields, from the faulting field of segment FLOG_ELEM on.
     - ``axi_posted_element_error.S`` (SLVERR on a segment field, posted). Planned:
       SLVERR on a one-word run.
   * - 79
     - CTRL.POSTED_WRITES is 1 and vsuxei64.v with vl = 2 sends element 0 to AXI and
       element 1 to a full TCM word. Element 0's transfer closes in posted mode, so it is
       not marked as a precise write in flight. A register write clears the bit in the
       next cycle, in which the address is offered and the store latches precise mode.
       Element 1 then passes both the precise hold and the posted wait, is written before
       element 0's response, and stays in memory when element 0 gets SLVERR.
     - High
     - The mode is latched when the store's first AXI element leaves the store data
       queue, before any decision that reads it. Room, the precise hold at close, the TCM
       wait and the precise-write assertion read the latched bit.
     - ``axi_posted_ctrl_sweep.S`` (CTRL written 0 to 23 cycles after the issue, both
       ways). ``axi_posted_switch_offsets.S`` writes CTRL.POSTED_WRITES at every delay
       from before to well after the first AXI release, both ways, with SLVERR on element
       0, and element 1 is never in memory. ``axi_posted_switch_tcm.S``,
       ``axi_posted_switch_stride.S``, ``axi_posted_switch_precise.S`` and
       ``axi_posted_switch_between.S`` switch the bit during a store and between two
       stores.
   * - 80
     - A TCM element waits, with posted writes, for every open AXI write, whichever store
       it belongs to. A store without AXI elements latches no mode. After a posted store
       traps on SLVERR with beats still owed to a slow target, the handler's TCM-only store
       waits for those dead writes and is aborted by the watchdog.
     - Medium
     - A TCM element waits only for the live AXI writes of its own store, under that
       store's latched mode. A store without AXI elements never waits for AXI writes.
     - ``axi_posted_error_wready_hold.S``. ``axi_posted_dead_tcm.S``: SLVERR on burst 0
       with WREADY held low for the later bursts, followed by a vse64.v to the TCM, which
       completes without a fault.
   * - 81
     - A vle64.v on AXI is followed by a vle32.v at 0x1000_0002 that faults at its address
       check. On the testbench the misaligned load completes in the issue queue in cycle
       210, the cycle it becomes the queue head, becomes the oldest in the window in 211,
       has its fault flag in the window entry in 212 and is reported in 213. The load
       unit's fault register names it only while the older load is oldest, so the count
       starts at the window's fault flag and WCL_FAULT reads one cycle less than the count
       from becoming oldest.
     - Low
     - A memory instruction whose fault reaches the window head without a match in the load
       unit's register is counted from becoming oldest, because its fault was found no later
       than its completion in the issue queue. The start at the window's fault flag is kept
       for faults found outside the memory pipeline.
     - ``make test-csr`` (``fault_latency``: an entry detected before it became oldest, and
       one never flagged while oldest, count from becoming oldest).
       ``misalign_behind_axi.S`` runs the two loads on the top-level testbench and holds
       WCL_FAULT to the count from becoming oldest, but its timing does not reach the
       one-cycle case, on the build before the fix either.
   * - 82
     - A response fault is counted from its own response while an earlier element is still
       out. A vluxei64.v with vl = 2 whose element 0 reads AXI in 30 cycles and whose element
       1 reads a TCM word with a double-bit error is not cut, completes after element 0's beat
       and reports a few cycles after it, which is the detection of the interface
       specification (Result). The count starts at the macro read about 35 cycles earlier and
       WCL_FAULT exceeds 16. The long store whose earlier elements wait in one bank queue
       (row 63) reads about 30 the same way.
     - Medium
     - The count starts once the fault has its record and every read or write of the
       instruction issued up to the faulting element has been answered. The issue-queue entry
       keeps the number issued up to the faulting beat, and the start waits until that many
       answers have come, which is never after the detection.
     - Built as the cut's own test instead of a count of answers: a fault counts as
       detected once the cut could take it, which for a segment load is after the walk has
       passed the group. A double-bit error of a load with AXI elements is never cut and is
       counted from its record, which can read high (known issues). ``seg_dbe_sweep_78.S``,
       ``seg_dbe_sweep_56.S`` and ``seg_dbe_two_groups.S`` read 10 to 12. The mixed indexed
       load is planned.
   * - 83
     - Every program whose WCL_FAULT exceeds 16 fails, and the change names as new failures
       only the strided AXI load cut with many reads queued and ``seg_fault_cut_late.S``.
       Programs that pass now and report above 16 at the ports (``seg_dbe_sweep_78.S``,
       ``seg_dbe_sweep_56.S``, ``seg_dbe_sweep_mixed.S``, ``store_dbe_abort_drain.S``,
       ``review_idx_resume.S``, ``axi_posted_burst_shape.S``, ``seg_axi_fields.S``) fail as
       well, and the change to the load unit mends only the last of them.
     - Medium
     - Each program still above 16 once row 82 is fixed is listed in the known failures and
       the known issues with its figure, in the same change as the check.
     - ``make test-top``. The store programs still above 16 are in the known failures.
   * - 84
     - The probe requires the design's count to be at least the testbench's figure at the
       ports, which takes becoming oldest from the commit message. That moment precedes the
       window's oldest by the buffer, decode and allocation cycles. An illegal instruction is
       reported 5 cycles after its commit at the ports while WCL_FAULT reads at most 3, so
       the probe fails on a correct count.
     - Low
     - The probe compares with the port figure only when the detection seen at the ports is
       later than the instruction's commit, and otherwise with a count from the window's
       oldest taken from the window trace.
     - The testbench's ``fault_detection`` check of the ``axi_load_cut_*.S`` programs,
       which compares WCL_FAULT with the port figure only where detection is the later
       moment.
   * - 85
     - A vle64.v at SEW 64, LMUL 8 and vl = 64 on AXI (8-beat bursts, reads answered after 30
       cycles) gets SLVERR on its first beat with its three later bursts taken. On the
       top-level testbench it completes after its first EG and traps in cycle 209, while the
       manager answers the abandoned beats one a cycle. The handler skips it and the next
       instruction, vadd.vv v1, v2, v3 at LMUL 8, traps in cycle 218. Every flush clears the issue queue's read counts and flips
       the one-bit epoch, so after the second flush the remaining beats count as answers of
       issue-queue entry 0. Its read count wraps below zero and holds the entry, the next TCM
       load never gets a queue entry, and the watchdog ends it at its budget (cause 5, tval 0)
       where the model completes it. With that trap in cycle 241 the program passes. The
       change rests on the epoch and on the read count holding the entry, and leaves more
       answers of a cut strided, indexed or segment load outstanding at its flush.
     - High
     - Stale answers are told by queue position, not by the epoch. A flush flags every place
       of the read queue as stale, whatever the number of flushes since, and a flag is
       cleared only when its place is pushed again. The issue queue
       and the hold buffer count no stale answer.
     - ``axi_flush_twice_owed.S``: the second trap 9 to 41 cycles after the first at read
       latencies 8, 20 and 30, then TCM and AXI accesses that must complete. It hung at the
       watchdog for gaps of 9 to 21 cycles before the change.
   * - 86
     - The unit testbench of the AXI manager still takes every AW, W and B handshake as
       progress of the write timer. With the count restarted only by the oldest write's
       own handshakes and the B before it, ``random_hang`` (AXI_TIMEOUT 150, every B held
       while later posted bursts take their beats) fails at seeds 2 and 3, for example with
       a timeout reported after 73 idle write cycles at cycle 6994, although the oldest
       write's own last handshake is more than 150 cycles back. The plan also named no test
       of the posted store whose first burst is never answered.
     - Medium
     - The testbench keeps the last handshake of the oldest write on the bus (its AWVALID
       rising, its address handshake while it is the only one open, its own W beats, the B
       before it) and checks the timeout against that. A directed test and a top-level
       program of the posted store are added, and both fail on the design before the change.
     - ``make test-axi`` (``random_hang`` with the reference changed, and
       ``write_timeout_posted``), ``axi_posted_write_timeout.S`` and its variants in
       ``make test-top``.
   * - 87
     - A target answers a write before its WLAST. The count of bursts whose WLAST has gone
       out and whose B has not, held at zero by the B, goes to one at the late WLAST and
       stays there. A later write of AWLEN 7 whose beats the target takes every 40 cycles
       at AXI_TIMEOUT 60 is then timed from its address handshake alone, because its own
       beats no longer count, and times out 61 cycles after the earlier WLAST while its
       beats are still being taken.
     - Low
     - The count is the difference of WLASTs sent and Bs taken, kept in two's complement
       and never held at zero, and a W beat is the oldest write's own while the difference
       is zero or below. The late beats of the answered write then restart the count and
       its WLAST brings the difference back to zero.
     - ``make test-axi`` (``early_b_drift``): a B after the second of four beats, then a
       write whose beats go every 40 cycles, which must not time out.
   * - 88
     - A target takes the address and three beats of an AWLEN 7 write, answers with B and
       then holds WREADY low. The B waits in the response slot until the store has sent its
       last beat, so with the timer open only for writes whose B has not arrived, no count
       runs and the store waits for its watchdog.
     - Low
     - The write timer is also open while W beats are owed (a beat in the W register or a
       burst whose beats are not all sent). For a target that keeps the protocol such a
       write is always waiting for its B, so nothing else changes.
     - ``make test-axi`` (``early_b_stall``): the timeout AXI_TIMEOUT + 1 cycles after the
       B.
   * - 89
     - The posted store with AXI_TIMEOUT 60, whose first burst sends WLAST in cycle 8
       counted from its address handshake, was to time out in cycle 68. The count reaches
       AXI_TIMEOUT in cycle 69 and the timeout is raised there, as for reads, so a test
       written to cycle 68 fails on a correct design.
     - Low
     - None to the logic, so reads and writes keep one count. The timeout is raised in the
       cycle after AXI_TIMEOUT cycles without a handshake of the write, and the test
       expects it in cycle 69 and the trap by cycle 85.
     - ``make test-axi`` (``write_timeout_posted``) and ``axi_posted_write_timeout.S``.
   * - 90
     - The ordered run's ready path is rebuilt as a ready-free reach and a mask of the banks
       before each bank in the run, and no check compares the result with the run it
       replaces. A mask that also holds the banks after a bank in the run writes later than
       the run today and never out of order, and passes ``make test-bankq`` at every seed
       with the assertion that each bank has at most one predecessor. That assertion
       cannot fail in the bank queue proofs, which have two banks, and the two forms differ
       on states that cannot be reached (two order heads that end at one number), so an
       equivalence check of the old against the new logic cannot decide it.
     - Low
     - Today's run is kept in the assertions as a reference and the new ready term is
       asserted equal to it, beside the one-predecessor assertion. Every order head has its
       own numbers, because the words that share a number are those pushed under a failure
       cut, which are never order heads.
     - The assertions ``order_chain_a`` and ``order_one_before_a`` in ``make test-bankq``
       and ``make test-top``.
   * - 91
     - The unit testbench of the AXI manager takes the handshakes of a cycle before it checks
       the timeout of that cycle. When the B of the only open write arrives in the cycle in
       which the count reaches AXI_TIMEOUT, the write no longer counts as open, and
       ``reset_under_traffic`` at seed 27 (AXI_TIMEOUT 200, WLAST in cycle 70282, B in cycle
       70483) fails with a timeout reported after 201 idle write cycles. An R beat in that
       cycle sets the read's idle count to zero, so a read answered 65 cycles after its
       address at AXI_TIMEOUT 64 fails with a timeout after 0 idle read cycles. Both pass on
       the manager before the change, the two seeds that ``make test-axi`` runs pass on both,
       and no test has a handshake in that cycle, so a manager whose late handshake still
       saved the transaction would pass every test.
     - Medium
     - The testbench checks a timeout against the open transactions and the count starts as
       they stood before the handshakes of that cycle, and a response taken in the cycle of
       its abandon counts as late. Directed tests put an R beat, a last R beat, a B, an
       address handshake and a W beat in the cycle the count runs out, each of which must end
       as TIMEOUT, and the same one cycle earlier, which must complete, at AXI_TIMEOUT 64 and 1.
     - ``make test-axi`` (``timeout_tie``, 24 cases, and ``reset_under_traffic`` at 27
       seeds).
   * - 92
     - At AXI_TIMEOUT 8, a read whose ARVALID rises in cycle 2 and is held times out when
       ARREADY first comes in cycle 10. A read whose ARVALID rises and is accepted in cycle 2
       completes with an R beat in cycle 10 and times out with one in cycle 11. The
       specification starts the count at the valid rising and at the address handshake
       alike and does not say in which cycle it runs out. Because a handshake in that cycle
       no longer saves the transaction, a test written from the specification can expect an
       access fault where the design completes the access, or the reverse.
     - Low
     - The specification gives the cycle. The count is zero in the cycle in which ARVALID or
       AWVALID rises and in the cycle after each handshake that restarts it, grows by one a
       cycle, and the transaction times out in the cycle in which it reaches AXI_TIMEOUT. An
       address handshake is in time within AXI_TIMEOUT cycles of the valid rising, that cycle
       included, and a response within AXI_TIMEOUT cycles after the handshake before it. At
       AXI_TIMEOUT 0 every AXI access times out in the cycle its valid rises.
     - ``make test-axi`` (``timeout_tie``).
