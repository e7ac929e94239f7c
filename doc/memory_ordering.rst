Memory ordering
===============

The vector side and the AXI subordinate port share the eight TCM banks. Vector
memory instructions pass the address generator in program order, but their
elements reach the banks through separate queues and are performed out of order
across banks, while the subordinate port takes its slot on every bank. This
section gives the rules that keep traps precise, every element written exactly
once and every word consistent for both ports. It refines the Memory system and
Write barrier sections of the Alytus-VPU architecture and the section Accesses
that meet on one word of the Alytus-VPU interface specification. Three Murphi
models check the rules.

Normal operation
----------------

Loads. A TCM load element takes a slot in the hold buffer when it passes the address
generator and only then enters its bank queue, so a granted read always finds space
for its data. A segment load takes the slots of every field of a group at the first
beat of its walk, because each word feeds the slots of the fields it holds, possibly
before those fields' ops have taken them. A word of an aborted load never merges
into a slot that a younger load has taken since. An element whose word is held by an
older store in the store data queue waits in the address generator until that store
element has entered its bank queue. A load beat enters the bank queues only in a
cycle in which the word at the head of the store data queue is not cleared to leave,
so the words of one store normally enter a bank queue with no load between them. The
release of a store that follows an older store pauses while the older store is
aborted by the watchdog, and a younger load of the store's last released word can
then enter between that word and the next. The bank may serve a load ahead of older
queue entries for other words, never ahead of an older entry for the same word. Load
data waits in the hold buffer and is written to the register file in element order,
only when no older memory instruction is unchecked. The slot is freed by that write.

Stores. Store elements leave the store data queue in element order once no older
memory instruction is unchecked, up to four a cycle. Consecutive TCM elements of
one store that land in the same 64-bit word leave as one write, the later
element's bytes winning (strided, indexed, ordered and segment forms alike). An
element whose address check faults is never in the queue, so it ends a merge. AXI
elements are never merged. Each TCM word entering a bank queue takes the next
number of one store sequence, which runs on from one store to the next.

A store's TCM elements leave the store data queue when no older memory instruction
is unchecked, or when every older unchecked one is a store that may be followed and
no older instruction has faulted (the store barrier of the architecture). A store
may be followed once its address walk is done, when it has no AXI element, is not an
ordered scatter, has no fault and is not aborted. Its words are then all in the bank
queues or the holds ahead of the words of the store behind it, so several stores can
have words in the bank queues at a time. An ordered scatter is not followed because
the bank queues find the turn of an ordered word by counting the words written before
it, and words of a later store written first would be counted in their place. A load
between two stores stops the second store until the load is checked. No store
follows another from the cycle a watchdog abort is raised until the aborted
instruction has completed. AXI elements always wait for the write barrier.

Each bank holds up to four words of the store (``aly_store_hold``). A word enters
the hold from the head of its bank queue: a partial word with a read of the SRAM,
a full word without one, and the next word of the sequence for a word already held
merges into it without a bank slot. A held word keeps memory's own value (the
base, filled by the read) apart from the store's pending bytes and their strobes.
Every subordinate write to the SRAM is reported to the vector side two cycles
later and replaces the base of a held word that has been read, so a subordinate
access never waits for the vector side. A held word is written as its base under
its pending bytes, whole, with fresh check bits, and the bank refuses that write
while the subordinate port holds the same word for its own read-modify-write or
wrote it in the two cycles before.

The commit point is the first word of the sequence without an outcome, whichever
store it belongs to. A full word
has its outcome when it enters the hold, a partial word when its read returns
without a double-bit error, or when the elements merged into it cover the whole
word, whatever its read returned. The commit point is computed from registered per-bank
results and lags by two cycles, so it never passes a word early. A held word is
written only when the commit point has reached it (rule M1). A word of an
ordered scatter is written only when every earlier word of the store has been
written, or is written in the same cycle in another bank. The words written in one
cycle are a run of consecutive words of the sequence, up to four. A later request
of a bank queue, load or store, that matches a held word waits until that word is
written, unless it is the next word of the sequence from the same instruction and
merges (rule M11). A word of a later store never merges into a word of an earlier
one, because each held word is answered for one instruction. A full
store word is the other exception: it needs no read, so it takes an entry of its own
behind the held copy and is written after it. A partial store word whose only held
copy is a partial word at the head of the hold enters in the cycle that word is
written, with the written value as its base and no read. That value is what a read
would return, because the bank refuses the partial write while a subordinate write
to the word is still to be reported, and a later subordinate write replaces the
base as for any held word. A full word is written without that wait, so a partial
word behind a full one reads the SRAM after the write as before. A store element is performed when
the bank takes its write, and a store is checked when all its elements are
performed. The hold answers a write in the cycle the bank takes it. When the bank
returns a response in that cycle, or an earlier write of the bank is still to be
answered, the answer waits for the write's own response two cycles later, so a
bank gives at most one answer a cycle and answers its writes in order.

AXI elements of a store go one transaction at a time in precise mode. An AXI
element is released only when every earlier TCM word of the store is written, and
a TCM element behind an AXI element waits for that element's response, so no word
is held across an AXI round trip.

Reads of a held word. A vector read of a held word waits for its write, so it
never sees pending bytes. A subordinate read is served from the SRAM, which holds
the base, and never returns a pending byte (rule M6). A subordinate write response
is sent when its bytes are in the SRAM.

Subordinate slot. In every cycle t with t mod 8 = b the subordinate port owns bank
b when it has a request for it. A vector write that meets the slot is taken into
the bank's write register, unless the slot's access or the subordinate's held
word is the same word, and is written to the SRAM in cycle t + 1. The vector port
of that bank stalls in t + 1, and the subordinate has no slot there, so no access
of either port finds the SRAM without the write, and the write is performed when
the register takes it. Without this register an ordered scatter whose words run
through consecutive banks meets the slot moving with it and writes one word a
cycle. The other stalls the vector side sees on a bank are the slot itself for a
read, the write-back of a subordinate read-modify-write and, for the write of a
held word, a subordinate write to that word in the two cycles before. A word held
only for the subordinate port is written back in a cycle that the vector side
leaves idle, or in the next subordinate slot (rule M8). The vector side writes
whole words only (a held word carries its base) and never starts a
read-modify-write, so the subordinate's merge register is never busy with a
vector word and rule M9 holds without a wait. The cycle model keeps a single
register for which the vector side starts no read-modify-write on another word
while the subordinate write waits.

Bank pipeline timing
--------------------

The cycle model uses the following timing for a partial write and a read of the
same word. In the bank the partial write is the subordinate's, and the read is a
vector read. A grant in cycle t returns its data in t + 2, after the registered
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

The bank queues keep two cuts of the store sequence: a failure cut, which drops
every word from it on, and an abort cut, which drops only the words of the aborted
instruction from it on. A held word is written only when it lies before both.

A held word whose read returns a double-bit error is written whole, with fresh
check bits and no fault, when the elements merged into it cover all eight bytes,
whether they merged before the read returned or after. While the word is still
partial it waits for the next word of the store sequence, and it faults at its
first element once it is sealed, which is when that next word can no longer merge
into it:

- the next word has entered another bank queue, or belongs to a later store;
- the next word reaches the head of the bank queue and cannot merge, because it is
  for another word or the merge count of the word is full;
- a load of the word reaches the head of the bank queue, because the load waits
  for the word to be written and every later word of that queue waits behind the
  load;
- a later word has entered the hold of the bank;
- a cut lies after the word;
- the store data queue reports that nothing follows the words released so far,
  because the store's last element has left it, the store's last beat arrived after
  its elements had left, or an AXI element waits at its head.

Such a fault is detected, for the report bound of the interface specification,
in the cycle the sealed word faults, not in the cycle of its read.

A held word with a failed read at or after a cut is dropped like any other word,
so an error returned after the word was cut is never reported. A cut that lies
after a word with a failed read, from a later word's fault in another bank, seals
that word, and both fault; the instruction reports the lower element. A watchdog
abort cuts the store at its commit point, which lies at or below a word with a
failed read that is still partial, so that word is dropped and the abort reports
it as the first element not performed. A word with a failed read of a later store
behind an abort cut is not dropped by it. It waits while the abort cut stands, and
faults once it is sealed and the cut has ended, or is dropped when the cut becomes a
failure cut.

A word that faults sets the failure cut after it, or keeps an earlier one: every
later held word drops its pending bytes and leaves without a write, every later word
still in a bank queue is dropped, and the store data queue drops the rest of the
store. Words of a later store are dropped alike, and the flush removes that store.
Earlier held words are written. Each dropped word is answered as a fault at its own
element, so the instruction reports the lowest element that ended unperformed, and
the window then flushes (rule M2). The failure cut stays until the flush. The base
values of dropped words stay in memory as they are.

The store data queue compares its entries with the fault records of the cycle
before, so its release starts from registers. A word of the failing store can
therefore still enter its bank queue in the cycle after the fault is recorded.
That word lies after the cut and is dropped there like any other. A store whose
AXI write failed is held for one more cycle after its response, so no later TCM
element of it passes before its record is seen. In either mode a TCM element
waits two cycles after the last open AXI write of its own store closes, and an AXI
element checks the record of its own cycle. A newly queued entry starts
without a fault, so it never sees the record left by the instruction that held its
issue-queue slot before.

From the cycle after a watchdog abort, the words in the bank queues and holds are
frozen for three cycles, and the abort cut is set at the commit point of that frozen
state, which can lie inside a later store. Held words before the cut are written.
Words of the aborted instruction from the cut on are dropped as above, together with
its elements still in the address generator and the store data queue. Words of later
stores from the cut on wait, neither written nor merged into, while the abort cut
stands.

The abort cut ends in the first cycle in which no word of the aborted instruction is
in any bank queue or hold and none is pushed, unless it has dropped one. A dropped
word is recorded at the latest in the cycle it leaves its queue or hold, before its
answer, so the
cut never ends between the drop and the fault that the drop causes. An abort cut that
has dropped a word of its instruction becomes a failure cut at the same word, because
that instruction will fault, and a later store's word written before the flush would
break the precise trap. Elements dropped in the store data queue or killed in the
address generator take no number of the sequence and need no such record: a store
is followed only once every element of it has left the store data queue, and no
store follows another from the abort until the aborted one completes. A double-bit
error under a word of a later store while an abort cut stands sets the failure cut
after that word and leaves the abort cut as it is, so the later store faults at its own
element.

The address
generator drops every op of the aborted instruction that waits in it at the abort or
reaches it later, until the instruction retires or is flushed, so a later instruction
on the same window tag loses none of its own. An aborted segment load faults at the
first element after the last group whose field ops have all taken their slots, so a
group that was walked but has fields without a slot is read again on the resume.
Granted reads finish, and AXI transactions still open are abandoned as for a timeout. The
instruction faults at the first element not performed. If no element is left, it
completes without an exception, but only after the freeze has passed and the abort
cut has ended or become a failure cut, so an abort cut never names an issue-queue
entry that a later instruction holds. The waiting words of later stores then go on.
The abort is counted and
sets the watchdog status as usual (rule M3). Nothing is retried, and no element
before the cut is written twice on the resume from vstart.

A fault cut (architecture, Traps and flush) uses the same abort without the bank
queues. They are neither frozen nor given an abort cut, and no waiting read is
dropped. For a store the commit point can lie below the faulting word, so the abort
cut would drop earlier words. A double-bit error has already set the failure cut
after its word, and after an AXI error the later elements are still in the store
data queue, which drops the rest of the store. A load's reads at or after
the fault return and are not written, because its fault record masks them.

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
     - A store element is performed only when every earlier element of the same
       store has its outcome: written, or read back clean and waiting only for its
       own write. Later partial words may be read ahead and wait in the hold.
     - A store has element 0 as a partial write to word 1 and element 1 to word 0
       of the same bank. Element 0's read returns a double-bit error, element 1 is
       granted and written back, and the fault is reported with vstart = 0 while
       element 1 is already in memory.
   * - M2
     - When element k ends unperformed for any reason (double-bit error, AXI error
       or timeout, watchdog abort), the pending bytes of every later element are
       dropped, the base values stay, and the fault reports vstart = k.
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
       the response is known as stale by its place in the read queue: each flush
       marks every word the AXI manager has taken, whatever number of flushes
       follow, and a stale answer is counted nowhere.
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
   * - M11
     - A later request that matches a word held for an earlier element of the
       store waits until that word is written, unless it is the next word of the
       sequence, which merges, or a full store word, which takes an entry of its
       own behind it. A partial word held only by a partial word at the head of the
       hold enters with the head's written value as its base, in the cycle of that
       write. Words enter each bank queue in element order.
     - vsuxei8 with vl = 3 and indices {0, 64, 1}: elements 0 and 2 land in word A,
       element 1 in word B of the same bank, which holds a double-bit error.
       Element 2 merged into A is written with A, B then faults at vstart = 1, and
       the resume writes element 2 again (the ordered form performs it before
       element 1).
   * - M12
     - A held word keeps memory's base apart from the pending bytes. Subordinate
       writes update the base, and a drop removes only the pending bytes.
     - Word A is held for element 1 while element 0 faults in another bank. A
       subordinate full-word write to A merged into the held word is acknowledged
       and then lost when the held bytes are dropped.
   * - M10
     - After an AXI response timeout or a watchdog abort, the manager holds every
       address and write beat it has offered until the target takes it, and sends
       the remaining beats of the burst with WSTRB = 0. The quarantine ends with
       the write response.
     - A store burst times out while its address and first beat are offered. The
       manager withdraws them, the target never sees the burst, no response comes
       and the quarantine never ends. The same holds for a burst whose target has
       taken the address and some beats.
   * - M13
     - An abort cut drops only the words of the aborted instruction. It ends when
       no word of that instruction is left in a bank queue or hold and none is
       pushed, and words of later stores behind it wait until then.
     - Store S1 is aborted after its last word is held, while the first read of a
       following store S2 is in flight, so the cut lies inside S2. A cut that drops
       every later word makes S2 lose elements without a fault of its own, and a cut
       that ends only when the queues are idle never ends, because S2's words stay
       behind it.
   * - M14
     - A double-bit error sets a failure cut of its own and leaves an abort cut as
       it is.
     - With the abort cut inside S2 at element 2, element 2 reads clean and element
       3 fails. A failure cut that replaces the abort cut at element 2 makes S2
       fault at element 2, whose word is sound, instead of element 3.
   * - M15
     - An abort cut that has dropped a word of its instruction becomes a failure
       cut and stays until the flush.
     - S1's element 0 is dropped by the cut at 0 while S2's element 2 is held.
       The cut ends once no S1 word is left, element 2 is written, and then S1
       reports its fault, so a younger store wrote memory before an older trap.
   * - M16
     - No store follows another from the cycle of a watchdog abort until the
       aborted instruction has completed.
     - S1 is aborted with elements still in the store data queue, which are
       dropped there and take no number of the sequence. S2 follows, the cut drops
       nothing of S1 and ends, S2 is written, and S1 faults.

The models also checked these rules of the plan, which held without change:
reads issued before the write barrier with data held back, hold-buffer credits
taken before the bank queue (no deadlock with a younger load ahead of an older
store in one queue of two entries), the overlap wait against the store data queue,
per-word program order in the bank queue, the compare-and-merge atomicity of a
read-modify-write against both ports, and the write barrier for stores and load
writes.

Models
------

The models are in ``dv/formal/murphi`` and ``make model`` runs all three (Debian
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
       queue of 2, hold buffer of 2, 2 held store words, subordinate slot every 4
       cycles
     - One SRAM access per cycle, no lost or stale data through the merge
       register, the bypass and the held store words (every held word is written
       over the latest value of its other bytes, one that took the written value
       of its word included), hold-buffer credits, the subordinate served within
       two slots, vector stalls only for the subordinate slot or its own
       write-back, deadlock
     - 2,962,342
     - 47 to 60 s

   * - ``store_commit.m``, step level
     - Two stores of 2 elements each over 2 banks of 2 words of 2 halves, the
       second following the first in the bank queues, bank queues of 2, 2 held
       words per bank, one word with a double-bit error, each store ordered or not,
       one watchdog abort at any step of the oldest store
     - Commit point over both stores (no write before every earlier word of the
       sequence has its outcome, ordered words in element order), no held word
       across a cut or of two stores, each element written at most once, each store
       ends with exactly the elements before its first lost one written and loses
       an element only to its own failing read or abort, a younger store writes only
       behind an older one that ends without a fault, no word with a failed read
       faults while its store's next element can still cover it, deadlock
     - 6,911,087
     - 27 s on 2 threads

Times are for the checker runs alone, measured on an 8-core machine shared with
other builds (load average about 35), so they vary from run to run. ``make model``
runs each checker on two threads (``MURPHI_THREADS``). On two threads at a load
average of about 29 the message and bank pipeline models took 279 and 58 s, and at
a load average of about 10 the three models took 43, 9 and 27 s, so the message
model is the one nearest the 300-second limit.

The store commit model leaves out the subordinate port. With one subordinate write
of any word at any step, and also with one partial write to a single fixed word, it
ran past five minutes. The held bases under subordinate writes, a partial word that
takes the written value of the held word before it included, are checked by the bank
pipeline model for the words of one store; the same rule applies when the two words
belong to consecutive stores, and that case is run only by the top-level programs.

The message model leaves out masks, segments, more than two instructions and more
than one subordinate access. Its AXI part is one store burst on its own, so AXI
loads, posted writes, the fault log and AXI accesses mixed with TCM instructions are
left out. Its first element is fixed to
word 0 and vector writes cover the low half or the whole word, since the other
choices are symmetric. Younger arithmetic instructions are left out because the
write barrier holds them at issue. A double-bit error, a PMP denial and a watchdog
abort are injected at most once per run, so every resume completes. The cycle model
runs the subordinate slot every 4 cycles instead of 8, which keeps every
interleaving of one read-modify-write with a slot. Its vector store words enter the
held words as in the design (a partial word with a read, a full word without, and a
partial word held only by the partial head with that head's written value), and a
held word is written as soon as it is ready, since the commit point across banks
is covered by the step model. It leaves out the merging of the next element into a
held word and the bank's write register, so a vector write that meets the slot
waits instead. The model fails when a full head passes its written value on, or
when a partial head is written within two cycles of a subordinate write to its
word, which is why only a partial head does so.

Proofs
------

The bank queues and the store release (``aly_bank_queue`` with one
``aly_store_hold`` per bank) are proved with SymbiYosys on the harness in
``dv/formal/bank`` at a reduced size. Every size below is a parameter of the RTL
or of the harness, and the sequence number width follows from the sizes as in the
design.

.. list-table::
   :header-rows: 1

   * - Size
     - Proofs
     - Design
   * - Banks
     - 2
     - 8
   * - Bank queue entries per bank
     - 2
     - 8
   * - Held words per bank
     - 2
     - 4
   * - Pushes per cycle
     - 2
     - 4
   * - Store sequence number
     - 5 bits
     - 9 bits
   * - Subordinate slot on each bank
     - every second cycle
     - every eighth cycle

The harness drives only the request fields that the queues read: bank, write
enable, word, whole or partial strobes, instruction index and merge count. A
bank is taken from the queues in its subordinate slot and, after a partial write,
for the write-back, and returns a response two cycles after the grant, with a
double-bit error on any read. Every store word carries its element number in its
data, and every store word of a run is ordered, or none is (an unordered word
written ahead of an earlier ordered one would take its place in the write
sequence). One request, a load or a store word, is tracked from its push.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``granted_once_a``, ``answered_once_a``, ``dropped_once_a``, ``cut_once_a``
     - No duplication. The tracked request is granted at most once, only while it
       waits and is not dropped, and in its own bank. It is answered once after its
       grant, reported dropped once after an abort of its instruction, or reported
       unperformed once after a cut
   * - ``kept_pending_a``, ``kept_granted_a``
     - No loss. While the tracked request waits for its grant or its answer it is
       held in exactly one place: a queue entry, a held word, a read in the bank
       pipe or a write whose answer is on its way
   * - ``ordered_in_order_a``, ``ordered_distinct_a``
     - Element order. The ordered words written in a cycle are the next elements,
       each once
   * - ``grant_bound_a``, ``answer_bound_a``
     - Grant bound. The tracked request is granted within ``MAX_AGE`` cycles of its
       push, and answered within ``MAX_AGE`` cycles of its grant

``MAX_AGE`` is 2 x banks x (queue entries + held words) x (slot period + 2): the
request can wait for a read and a write of every word queued or held in every bank,
each held back by one subordinate slot and one write-back. It is 64 cycles at the
proof size. The induction proofs carry strengthening invariants (names ending in
``_h``, in ``fv_bank_inv.svh``) on the queue pointers and entry flags, the reads
in the bank pipe, the held words and the place of the tracked request, and for
ordered runs on the set of store words between the next write and the next push.
They are proved in the same task as the properties. The bounded sequence proofs
take them as assumptions only from the task that proves them with the same sizes
and inputs.

.. list-table::
   :header-rows: 1
   :widths: 14 36 28 12 10

   * - Task
     - Properties
     - Method
     - Result
     - Time
   * - ``bank/prove``
     - No loss, no duplication, the queue and hold assertions other than the
       sequence ones, and the invariants, with aborts and read errors
     - 3-induction (bitwuzla)
     - Unbounded
     - 21 s
   * - ``bank/order``
     - Element order and ``ordered_run_a`` with the above, in runs without aborts
       or read errors
     - 2-induction (bitwuzla)
     - Unbounded
     - 98 s
   * - ``store/prove``
     - As ``bank/prove``, with later elements merged into held words
     - 3-induction (bitwuzla)
     - Unbounded
     - 19 s
   * - ``bank/bound``
     - Grant bound, without aborts or read errors
     - BMC (abc bmc3)
     - Depth 68
     - 19 s
   * - ``bank/bmc``
     - ``seq_window_a``, ``resolved_monotonic_a``, ``held_in_order_a``,
       ``cut_side_a``, ``abort_cut_a``, ``ordered_run_a``, with aborts and read
       errors
     - BMC (abc bmc3)
     - Depth 10
     - 56 s
   * - ``store/bmc``
     - As ``bank/bmc``, with merging
     - BMC (abc bmc3)
     - Depth 10
     - 61 s
   * - ``bank/seq``
     - As ``bank/bmc``, and element order with aborts and read errors
     - pdr, one property at a time, the invariants of ``bank/prove`` assumed
     - ``ordered_run_a`` on both banks, ``abort_cut_once_a``,
       ``drop_when_idle_a`` and ``lost_in_abort_a`` proved, the other twelve
       undecided
     - 3600 s limit
   * - ``bank/retire``
     - ``entry_retires_a``: an issued store entry has its outcome
     - BMC (abc bmc3)
     - Depth 8
     - 5 s
   * - ``bank/errors``
     - Grant bound with read errors, one bank
     - BMC (abc bmc3)
     - Fails at step 38
     - 15 s

``make formal`` runs every task but ``bank/seq`` and ``bank/errors``, and
``make formal-prove`` runs the three induction tasks, ``bank/seq``,
``bank/retire`` and ``bank/errors`` outside CI. The times are from one run of
``make formal`` with three tasks at a time on a shared machine, which took 243 s
for all ten tasks of the target, from one run of ``bank/errors`` alone and from
one run of ``make formal-prove`` with one task at a time for ``bank/seq``. Under
heavier load the same tasks took up to four times longer (``bank/bound`` 69 s).
The two 3-inductions run on bitwuzla, because yices took 1,178 s and 368 s for
them under that load.

``bank/retire`` checks that a store entry which has left the queue head has its
outcome. A flush in the cycle that a partial store word at the head has its read
granted moves the issue pointer past the entry while the read returns to the hold,
so the entry takes its outcome in that cycle, or it would never retire and the bank
would lose an entry for good. The invariants of the other tasks still let such an
entry sit, so they do not depend on it.

The grant bound is bounded, not proved. The tracked request can be pushed in step
1, the cycle after reset, and granted in the cycle after its push, so its bound
can first be missed in step ``MAX_AGE`` + 2 (step 66). Depth 68 checks steps 0 to
67, so the grant bound is covered for a request pushed in step 1 or 2 and the
answer bound for a request pushed in step 1 and granted in step 2. In both the
queues hold no more than two cycles of pushes put there, and a request pushed
later is not covered. Step 68 ran for more than three minutes without an answer,
so the depth stays at 68.

No induction proof of the grant bound has closed. A 26-induction of a 24-cycle
bound in ordered runs without aborts or read errors ended with a counterexample to
induction in which every bank keeps moving, slowed only by subordinate slots and
write-backs. That suggests a wait above 24 cycles at this size, but the trace was
not reached from reset. pdr on the 64-cycle bound alone, with the strengthening
invariants assumed, was stopped undecided after 27 minutes. A bounded run from any
state that the invariants and the assertions proved by ``bank/prove`` and
``bank/order`` allow, with the tracked request at age 0, would cover a request
pushed in any cycle, but it had not finished step 64 after 42 minutes.

The bounded task (``BOUND``) drives the queues as the load-store unit does and
adds what a bound needs from the store unit:

- every store word presented is pushed, and none is presented while the queues
  are busy with an abort;
- after a store word is lost to a fault no further store word is pushed until the
  flush, as the window does, so that one store's sequence stays within half its
  range;
- the store unit pushes another store word or seals the words pushed so far
  within two cycles, because a partial word whose read failed waits for that seal.

``bank/bound`` runs without aborts and read errors. An abort freezes the store for
three cycles, so aborts in a row would stall it without end, and the watchdog's
own bound covers an aborted instruction instead. A run with at most one abort had
not finished step 67 after 14 minutes.

With read errors the bound fails (``bank/errors``, at one bank with ``MAX_AGE``
32, so that the trace is short). A partial store word whose read fails waits, as
the last held word, for the next word of the sequence. When a load of the same word enters the queue ahead of that
next word, the load waits for the held word and the held word for the next word
behind the load, and the bank stalls until a flush or the watchdog. The next
word's push carries the seal, but the seal names the words after the next word,
so it does not seal the held word.

Element order is proved for runs without aborts and read errors. With them
``ordered_run_a`` is proved by ``bank/seq``, and ``ordered_in_order_a`` and
``ordered_distinct_a`` are left undecided. The sequence
properties need the window of store sequence numbers, which depends on every word
being written in bounded time, so no invariant here carries them, and ``bank/seq``
leaves them undecided and fails.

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
   * - T12
     - ``dv/tests/cases/store_seq_abort.S``
   * - T13
     - ``dv/tests/cases/store_seq_abort_ecc.S``
   * - T14
     - ``dv/tests/cases/store_seq_dbe_first.S``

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
   * - T12
     - M13, M15, M16
     - A vsse64.v of 64 full words in one bank followed by a vse8.v whose words
       are in two other banks, aborted at every budget from 30 to 109 cycles. Some
       aborts cut inside the first store, which traps with tval 0 and is resumed,
       and some land after its last word is held while the vse8.v reads, and
       complete without an exception. The vse8.v never traps and every abort counts
       once in ERRCNT[9].
     - ``make test-top``
   * - T13
     - M14
     - The same with a double-bit error under the vse8.v's first word. The vse8.v
       traps there at element 0 in every round, also when the abort of the first
       store completes without an exception. The fault log holds the round's first
       trap with its own source, element and tval.
     - ``make test-top``
   * - T14
     - M2
     - A vsse32.v with one partial word per element and a double-bit error under
       word 5, followed by a vse64.v and a vse8.v. The first store faults at
       element 5 with nothing of the later stores in memory.
     - ``make test-top``
