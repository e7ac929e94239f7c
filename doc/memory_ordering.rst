Memory ordering
===============

The vector side and the AXI subordinate port share the eight TCM banks. Vector
memory instructions pass the address generator in program order, but their
elements reach the banks through separate queues and are performed out of order
across banks, while the subordinate port takes its slot on every bank. This
section gives the rules that keep traps precise, every element written exactly
once and every word consistent for both ports. It refines the Memory system and
Write barrier sections of the Alytus-VPU architecture and the section Accesses
that meet on one word of the Alytus-VPU interface specification. Two Murphi
models check the rules.

Normal operation
----------------

Loads. A TCM load element takes a slot in the hold buffer when it passes the
address generator and only then enters its bank queue, so a granted read always
finds space for its data. An element whose word is held by an older store in the
store data queue waits in the address generator until that store element has
entered its bank queue. The bank may serve a load ahead of older queue entries for
other words, never ahead of an older entry for the same word. Load data waits in
the hold buffer and is written to the register file in element order, only when
no older memory instruction is unchecked. The slot is freed by that write.

Stores. Store elements leave the store data queue in element order once no older
memory instruction is unchecked. A partial-word write reads its word into the
merge register of the bank, and a full-word write goes straight to the SRAM unless
the word is held. Later writes to a held word, from either port, are merged into
it in the order the bank takes them. A store write is released, and may be written
back to the SRAM, only when no earlier element of the same store can still fault
(rule M1). An element can no longer fault once it is performed, or once it sits in
a merge register whose read returned without a double-bit error. The store data
queue keeps to this rule by releasing no later element of a store while a
partial-word write or an AXI write of that store is in flight, so every word that
reaches a merge register is already released. The message model checks the wider
form of the rule, in which later elements may be merged early and wait in the
merge register for their release, and it passes full-word writes through the
register too. A store element is performed when its bytes are written to the SRAM,
and a store is checked when all its elements are performed. An element of an
ordered scatter is granted by its bank no earlier than the cycle in which the
element before it is granted, and every element of one store takes the same time
from grant to SRAM write, so no element is performed before an earlier one. Two
elements of one store that meet in one register are written in element order by
the same write-back.

Reads of a held word. A vector load of a word held in the merge register is served
from the register, because such a load is younger than the store and is flushed
with it if the store's bytes are dropped. A subordinate read never returns store
bytes that are not released (rule M6). It may be served from a merge register that
holds only released bytes, and otherwise reads the SRAM. A subordinate write
response is sent when its bytes have been written back.

Subordinate slot. In every cycle t with t mod 8 = b the subordinate port owns bank
b when it has a request for it. The only other stall the vector side sees on a
bank is the write-back of a word that holds its own bytes. A word held only for
the subordinate port is written back in a cycle that the vector side leaves idle,
or in the next subordinate slot (rule M8). A subordinate partial write that finds
the merge register busy with another word may lose that slot only once (rule M9).
The bank meets this with a merge register for each port, and the cycle model with a
single register for which the vector side starts no read-modify-write on another
word while the subordinate write waits.

Bank pipeline timing
--------------------

The cycle model uses the following timing for a partial write and a read of the
same word. A grant in cycle t returns its data in t + 2, after the registered
decode.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Partial write to word W
     - Read of W granted one cycle later
   * - t
     - Grant, SRAM read of W, merge register allocated for W
     -
   * - t + 1
     - Decode register
     - Grant, matches the held word, no SRAM access
   * - t + 2
     - Read data merged under the new bytes
     - Decode stage
   * - t + 3
     - Earliest write-back of the held word
     - Data taken from the merge register
   * - t + 4
     - Register free for another word
     -

A read of W granted at t + 2 or later finds the merged word complete and takes it
in its grant cycle. The read granted at t + 1 takes its data in t + 3, so the
merged word must still be there in that cycle (rule M7). A write-back in t + 3 at
the earliest meets this, and so does a register whose data stays unchanged until
the read has taken it.

Faults, aborts and flush
------------------------

A store element whose partial-word read returns a double-bit error takes no merge
register and faults. The window reports the fault once the instruction is the
oldest and every earlier element has been performed. At that moment no later
element has been performed, because none was released.

The flush that follows a fault, and the end of a watchdog abort, drop every store
byte that is held in a merge register and not released (rule M2). Bytes merged
into the same register by the subordinate port are still written back, and the
dropped bytes take the value read from the SRAM. Released writes always complete.
The response to a read of a flushed load never reaches a hold-buffer slot
(rule M4).

An abort drops the elements still in the address generator, the store data queue
and the bank queues. Granted reads and released writes finish, and the instruction
then faults at the first element not performed, or for a load the first element
whose data has not returned. If no such element is left, the instruction completes
without an exception. The abort is counted and sets the watchdog status as usual
(rule M3).

Rules from the models
---------------------

Each rule below answers a counterexample that a model produced against the rules
of the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 44 50

   * - Rule
     - Statement
     - Counterexample
   * - M1
     - A store element is performed only when no earlier element of the same store
       can still fault. Later elements wait in the store data queue or, merged, in
       the merge register.
     - A store has element 0 as a partial write to word 1 and element 1 to word 0
       of the same bank. Element 0's read returns a double-bit error, element 1 is
       granted and written back, and the fault is reported with vstart = 0 while
       element 1 is already in memory.
   * - M2
     - The flush and the end of an abort drop unreleased store bytes held in a
       merge register. Subordinate bytes in that register are still written.
     - A watchdog abort removes element 0 from its bank queue while element 1 is
       merged in another bank. Completing every granted write puts element 1 in
       memory, and the resume from vstart = 0 writes it a second time.
   * - M3
     - An abort after which every element is performed, or has its data, ends
       without an exception. The abort is still counted.
     - An ordered scatter is aborted while its last element is merged and
       released. The drain performs it, and the rule "fault at the first element
       not performed" names no element.
   * - M4
     - The read response of a flushed load never reaches a hold-buffer slot. The
       slot stays reserved until the response has returned and been discarded, or
       the response carries an epoch bit that the flush toggles, which is enough
       only while no response can be in flight across two flushes.
     - An older load is aborted while a younger load's read is in flight. The
       flush frees the slot, and the late response arrives for a slot that is
       free or already given to another element.
   * - M5
     - Store drained is low from the cycle after a store's issue handshake until
       the store retires, is killed or is flushed.
     - A store has been issued and waits in the instruction buffer. The store data
       queue is empty and no response is due, so a flag built from the store unit
       is high and a fence in the core completes before the store.
   * - M6
     - A subordinate read never returns store bytes that are not released. It is
       served from the SRAM, or from a merge register that holds only released
       bytes.
     - A subordinate read served from the merge register returns a vector store
       element that is merged but not performed. When such bytes are not yet
       released, a flush can still drop them under M2, and the read has returned a
       value that memory never holds.
   * - M7
     - A read served from a held word gets the merged word, even when the
       write-back would free the register before the read takes its data.
     - A partial write to W is granted at t and a read of W at t + 1. The read
       data returns at t + 2 and the write-back in the same cycle frees the
       register, so the read finds no register at t + 3.
   * - M8
     - A word held only for the subordinate port is written back in a cycle the
       vector side leaves idle or in the subordinate's next slot.
     - A subordinate partial write in its slot is written back while a vector load
       is ready. The vector side then gets 6 of 8 cycles on the bank and the gather
       bound of the specification fails.
   * - M9
     - A subordinate partial write loses at most one slot to a merge register held
       for another word. Either each port has its own merge register (never both
       holding one word), or after a missed slot the vector side starts no
       read-modify-write on another word until the subordinate write is granted.
     - A subordinate partial write to word 0 meets a vector read-modify-write of
       word 1 at its slot. The vector side starts another read-modify-write before
       the next slot, so the subordinate misses it too, and a stream of narrow
       vector stores can hold it off for good.
   * - M10
     - After an AXI response timeout or a watchdog abort, the manager holds every
       address and write beat it has offered until the target takes it, and sends
       the remaining beats of the burst with WSTRB = 0. The quarantine ends with
       the write response.
     - A store burst times out while its address and first beat are offered. The
       manager withdraws them, the target never sees the burst, no response comes
       and the quarantine never ends. The same holds for a burst whose target has
       taken the address and some beats.

The models also checked these rules of the plan, which held without change:
reads issued before the write barrier with data held back, hold-buffer credits
taken before the bank queue (no deadlock with a younger load ahead of an older
store in one queue of two entries), the overlap wait against the store data queue,
per-word program order in the bank queue, the compare-and-merge atomicity of a
read-modify-write against both ports, and the write barrier for stores and load
writes.

Models
------

The models are in ``dv/formal/murphi`` and ``make model`` runs both (Debian
package rumur). It builds in ``build/model`` and fails on any error, on a run past
300 seconds, and on a log without the checker's success line. Deadlock is checked
as a state other than the completed program with no rule enabled. Both state
graphs are acyclic, so this also shows that every run completes.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - Checks
     - States
     - Time
   * - ``memory_order.m``, message level
     - 2 memory instructions of 2 elements, 2 words of 2 halves, 1 or 2 banks,
       bank queues of 2, hold buffer of 2, one subordinate access, one fault or
       abort. Separately, one AXI store burst of two beats with one target stall
       and one response timeout
     - Ownership (atomic read-modify-write against both ports), data (a load sees
       the latest older store, no lost write, final memory in program order),
       order (ordered scatter, per-word order), precise faults, exactly-once
       element writes across a fault or abort and the resume, the write barrier,
       store drained, AXI handshakes completed after a timeout, deadlock
     - 6,509,858
     - 36 to 129 s
   * - ``bank_pipeline.m``, cycle level
     - One bank, 2 words of 2 halves, 3 vector and 2 subordinate requests, bank
       queue of 2, hold buffer of 2, subordinate slot every 4 cycles
     - One SRAM access per cycle, no lost or stale data through the merge register
       and the bypass, hold-buffer credits, the subordinate served within two
       slots, vector stalls only for the subordinate slot or its own write-back,
       deadlock
     - 2,543,014
     - 7 to 20 s

Times are for the checker runs alone, measured on an 8-core machine shared with
other builds (load average about 35), so they vary from run to run.

The message model leaves out masks, segments, more than two instructions and more
than one subordinate access. Its AXI part is one store burst on its own, so AXI
loads, posted writes, the fault log and AXI accesses mixed with TCM instructions are
left out. Its first element is fixed to
word 0 and vector writes cover the low half or the whole word, since the other
choices are symmetric. Younger arithmetic instructions are left out because the
write barrier holds them at issue. A double-bit error, a PMP denial and a watchdog
abort are injected at most once per run, so every resume completes. The cycle model
runs the subordinate slot every 4 cycles instead of 8, which keeps every
interleaving of one read-modify-write with a slot, and it releases a vector write
as soon as its data is merged, since the release across banks is covered by the
message model.

Tests derived from the models
-----------------------------

The tests marked planned do not exist yet. T9 needs the gather bound harness.

.. list-table::
   :header-rows: 1

   * - Test
     - Status
   * - T1
     - ``dv/tests/cases/store_ecc_first_word.S``
   * - T2
     - ``dv/tests/cases/review_idx_resume.S`` (indexed load resumed over its index register); the scatter form is planned
   * - T3, T4
     - Watchdog aborts with resume and exactly-once checks in ``make test-lsu``; the subordinate write of T3 and the exact timing of T4 are planned
   * - T5
     - ``dv/tests/cases/load_fault_younger_loads.S``
   * - T6
     - ``dv/tests/cases/store_fence_dma.S``, ``dv/tests/cases/store_fence_immediate.S``
   * - T7
     - ``dv/tests/cases/store_fault_shadow_reads.S`` (scalar reads through the subordinate port)
   * - T8, T10
     - Planned as directed cases of ``make test-tcm``
   * - T9
     - Planned
   * - T11
     - ``make test-axi``

The stimulus of each test is as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 8 54 30

   * - Test
     - Rule
     - Stimulus and expected result
     - Where
   * - T1
     - M1
     - vse32 with vl = 7 starting at byte 4 of a bank-0 word that holds a
       double-bit error. The store faults with vstart = 0 and the words in banks 1
       to 3 are unchanged. After the handler clears the error and resumes, each
       element has been written once.
     - ``dv/tests/cases/store_ecc_first_word.S``
   * - T2
     - M1
     - Unordered vsuxei16 whose element 0 writes a word with a double-bit error and
       whose element 1 goes to another bank, also with element 1 in the same bank.
       Element 1 is not in memory when the fault is reported.
     - ``make test-lsu``
   * - T3
     - M2
     - Unordered scatter with a small watchdog budget, element 0 queued behind
       subordinate traffic on its bank and element 1 merged in another bank, with a
       subordinate partial write to element 1's word in between. The abort faults at
       element 0, element 1 is not in memory, the subordinate bytes are, and the
       resume writes every element once.
     - Top-level program, planned
   * - T4
     - M3
     - Watchdog abort timed to land while the last element's write is released but
       not written back, and while the last read of a load is in flight. The
       instruction retires without an exception and the watchdog error counter
       advances by one.
     - ``make test-lsu``
   * - T5
     - M4
     - Fault or abort of an older load while a younger load's reads are in flight,
       then resume. The younger load reuses the same slots and its destination
       matches the reference model.
     - ``make test-lsu``
   * - T6
     - M5
     - Store issued behind a long divide, fence sampled while the store is still in
       the instruction buffer, then subordinate reads of the stored words.
     - ``dv/tests/cases/store_fence_dma.S``, ``dv/tests/cases/store_fence_immediate.S``
   * - T7
     - M6
     - Subordinate reads in every slot of the words of a narrow store whose
       element 0 then faults on a double-bit error. No read returns a byte of a
       later element, before or after the fault.
     - ``make test-top``, subordinate traffic source
   * - T8
     - M7
     - Vector partial write to W and a vector read of W one, two and three cycles
       later, at every subordinate slot offset. Each read returns the merged word.
     - ``make test-tcm``
   * - T9
     - M8
     - Gather of n elements in one bank while the subordinate port sends a partial
       write in every slot of every bank. The gather retires within
       ceil(8n/7) + 20 cycles.
     - ``make test-top``, bound harness
   * - T10
     - M9
     - Subordinate partial writes to one word while the vector side streams narrow
       stores to other words of the same bank. The worst subordinate wait printed
       by the harness is at most 16 cycles plus the bus latency.
     - ``make test-tcm``
   * - T11
     - M10
     - Four-beat write burst whose target takes the address and two beats and then
       holds WREADY low past the timeout. The remaining beats follow with
       WSTRB = 0 and WLAST on the fourth, and the quarantine ends with the
       response.
     - ``make test-axi``
