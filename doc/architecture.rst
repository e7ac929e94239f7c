Alytus-VPU architecture
=======================

Alytus-VPU executes RISC-V V 1.0 instructions for an RV64 scalar core with
VLEN = 512 and ELEN = 64. Instructions arrive in program order, are decoded and
checked in dispatch, wait in a 16-entry window, issue out of order to the
execution units and the memory pipeline one element group at a time, and retire
in order. Vector state is precise at every trap: registers, vstart, vl, vtype and
memory equal the architectural state stopped at the faulting element.

Data layout
-----------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - VLEN
     - 512
     - Bits per vector register
   * - LANES
     - 4
     - 64-bit datapath each
   * - EG
     - 256 bits
     - Element group: one 64-bit word in every lane
   * - EGS_PER_REG
     - 2
     - An LMUL = 8 group has 16 EGs
   * - WINDOW
     - 16
     - Window and reorder-buffer entries
   * - IBUF
     - 4
     - Instruction-buffer entries

A register keeps its architectural byte layout. Word w of register r lies in lane
w mod 4 at row w div 4, so an EG is 256 contiguous bits of a register and EG e of a
group based at vd is register vd + e div 2, row e mod 2. The scoreboard names an
EG by its absolute number 2r + row, which lets instructions that see the same
registers with different EEW or EMUL compare correctly.

Widening operations read one source EG for every two destination EGs. The read
port spreads the source: destination lane l of destination half h takes 32-bit
half l mod 2 of source lane 2h + l div 2. The same spread by 4 and 8 serves the
integer extensions and narrow memory data. Narrowing writes use the inverse
gather, and compares pack one bit per element into the destination through bit
enables in the write path. Any other cross-lane movement belongs to the
permutation unit.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Rate and latency
   * - ``aly_dispatch``
     - Instruction buffer, decode, legality, vset{i}vl{i}, vector CSRs, vtype/vl/vxrm/vstart stamping
     - One instruction per cycle
   * - ``aly_window``
     - Window and reorder buffer, scoreboard, issue sequencers, read-port allocation, write-port reservation, retire, flush
     - One EG op per unit per cycle, one retire per cycle
   * - ``aly_vrf``
     - Four 128-bit lane slices in flops, 3 reads and 2 writes per lane, v0 shadow, spread, gather and mask packing
     - Read data registered, writes visible to reads in the same cycle
   * - ``aly_alu``
     - Per-lane integer and fixed-point ALU with a combinational shifter
     - Write 3 cycles after issue (operand pick and widening, then execution)
   * - ``aly_mul``
     - Per-lane 64x64 multiplier and multiply-add, fixed-point multiply, divider
     - Write 4 cycles after issue; divide latency fixed per SEW
   * - ``aly_fpu``
     - Per-lane FP64 FMA or two FP32 FMAs, converts, compares, classify, sign injection, divide and square root
     - Write 6 cycles after issue; divide and square root fixed per format
   * - ``aly_perm``
     - Slides, gathers, compress, reductions, mask population count and find-first, scalar moves
     - Bounded by vl
   * - ``aly_agu``
     - Addresses for every mode, PMP, alignment and range checks, TCM or AXI routing
     - Three stages; one unit-stride EG or four element addresses per cycle
   * - ``aly_ldu``
     - Bank queues and arbiter, hold buffer, EG assembly, registered realignment, load writeback
     - Fixed latency from grant to writeback
   * - ``aly_stu``
     - Store data queue, unit-stride merging, ordered scatter, release to TCM and AXI, watchdog
     - Four elements or one merged EG per cycle
   * - ``aly_tcm``
     - Eight banks of SRAM macros, SECDED, read-modify-write, subordinate slot, AXI4 subordinate
     - One access per bank per cycle
   * - ``aly_axi``
     - AXI4 manager with timeout and quarantine
     - 8 reads and 8 writes in flight
   * - ``aly_csr``
     - APB4 registers, fault log, error and latency counters, interrupt, performance counters
     -

The ALU, multiplier and FPU are instantiated once per lane. Types, opcodes and the
EG-op record are defined in ``aly_pkg``.

Instruction flow
----------------

#. The core issues an instruction with its scalar operands. Dispatch holds up to
   four in its buffer until the core commits or kills them.
#. A committed instruction is decoded and checked. Dispatch keeps a speculative
   vtype, vl, vxrm and vstart, stamps them on the instruction and allocates a
   window entry. vset{i}vl{i} update the speculative copy at once and enter the
   window to carry their result. An illegal instruction enters the window as a
   faulted entry and dispatch stops until the fault has been reported. Dispatch
   also stops behind a fault-only-first load until its final vl is known, and a
   CSR instruction runs only when the window is empty.
#. Each unit has an in-order queue inside the window. Every cycle the oldest
   active instruction of each unit offers its next EG op. The op issues when its
   source EGs are ready, its destination EGs are free, its write slot and read
   ports are available and, for an arithmetic unit, the write barrier allows it.
   Ties go to the oldest instruction.
#. Units read their operands from the register file in the cycle after issue,
   write results, and report progress, flags, scalar results and faults.
   The permutation unit sends its write, done and ready without a flush gate,
   and the window drops them in its own flush cycle. The window's issue and
   retire carry no reset gate, because every unit they feed takes the same reset
   in that cycle. The ports of the VPU itself keep their reset gates.
#. The oldest entry retires when it is complete. A memory completion without a fault, a
   trimmed vl or a scalar result retires the oldest entry in the cycle it arrives. Retire
   updates the architectural vtype, vl, vstart and vxsat and sends one result message in
   program order in the next cycle.

Scoreboard and chaining
-----------------------

Each window entry counts the EGs it has read and written, in absolute EG numbers.
Every unit reads and writes its EGs in ascending order, so one counter per
direction suffices. When an instruction enters the window it records, for every
source and destination group, each older instruction still in flight whose
destination overlaps the group and each older reader of its destination.

* Read after write: EG e of a source may be read once every recorded writer that
  covers e has written it.
* Write after read: EG e of a destination may be written once every recorded older
  reader has read it.
* Write after write: EG e may be written once every recorded older writer that
  covers e has written it.

Read progress is recorded in the cycle after the op issues, which releases a younger
writer one cycle after the read it waits for.

Recording every overlapping writer, not only the latest, matters when groups of
different LMUL overlap: a vadd to v9 that finishes early must not release a reader
of v8 and v9 while an older divide still owes v8.

Whole-group reads wait for the producer to finish and count as read only when the
reader's last EG op has issued. They are the sources of gathers, slides, compress
and reductions, mask operands and v0 used as a mask, segment accesses, and any
source read with an EEW different from the one it was written with. Mask
destinations count as written only when the instruction completes.

Permutation sequencing
----------------------

Slides down (vslidedown, vslide1down, vfslide1down) and the gathers (vrgather,
vrgatherei16) can need any EG of the source group for any destination EG, so the
window sends them in two passes. The collect pass reads every EG of the vs2 group
into the permutation unit and writes nothing. The emit pass sends one op per
destination EG j, for j from 0 to ceil(vl / E) - 1 with E = 256 / SEW, carrying
the element enables of those elements and, for the gathers with a vector index,
the index EGs that belong to them. Slides up never need a vs2 EG above the one
they write and go in one pass. Widening reductions enable their vs2 elements at
SEW. Masked vcpop.m, vfirst.m, vmsbf.m, vmsif.m and vmsof.m read v0 as an operand,
and the last three also read the old vd, whose masked-off bits they keep.

Each issue queue sends the ops of one instruction back to back: once an
instruction's first op has issued, the next op of that queue is the same
instruction's, up to its last, and a permutation is never dropped with ops unsent.
The FP sums below rely on it.

Reductions take element 0 of vs1 with the first op and write element 0 of vd after
the last. Every permutation finishes in a time bounded by vl.

The integer reductions, vfredmin and vfredmax reduce as a tree in three stages. The
operand stage reduces the active elements of each 64-bit lane of an EG to one
element of the result width. The accumulate stage combines it with the lane's
result of the earlier EGs, and the first op combines lane 0 with the start value and
takes the other lanes as they are. In the cycle after the last op the fold
stage combines the four lanes, so the result enters the output queue three cycles
after the last op issues, as the results of the other permutations do. Each stage
is one level of operations. A sum of more than two elements passes carry-save steps
before its one carry-propagate add, and a minimum or maximum compares every pair of
its inputs at once and selects the element that wins against all the others, the
lower index on a tie. A masked-off element enters as the neutral element, which is
the canonical NaN for FP minimum and maximum, so an empty lane never passes an
infinity. From the operand stage on, a minimum or maximum is carried as an
order key, an unsigned number that puts the wanted end lowest and a NaN highest, so the
accumulate and fold stages compare keys and the fold stage turns the winner back into
its value. The result and flags of vfredmin and vfredmax do not depend on the order,
and the engine takes one EG per cycle. Issue skips the cycle after the last op of a
reduction, because the fold stage reads the accumulator and its control in place.

The FP sums (vfredosum, vfredusum, vfwredosum, vfwredusum) add in element order on
the reduction adder of the FPU, a pipeline of 5 stages beside the FMA lanes. The
permutation unit buffers two source EGs of the sum and sends one active element
every 5 cycles. The adder keeps its last result in its response register and takes
it as the first operand of the next add, so the loop is the adder's own pipeline
and nothing else. Elements of the widening sums are converted from FP32 to FP64
exactly before they are sent, and a signaling NaN stays signaling. vfredusum keeps
the element order because any tree changes the rounding: for FP64 under RNE the sum
of {1e16, 1, 1, 1, -1e16, 1, 1, 1} is 3.0 with NX in element order and 6.0 exactly
from a tree. A sum takes 5 cycles for each active element plus a few cycles to
start and to write its result, whatever the values of the elements.

.. list-table:: FP sums at full issue rate, every element active (``make test-perm``)
   :header-rows: 1

   * - Instruction
     - Shape
     - Cycles from the first op to completion
   * - vfredusum, vfredosum
     - SEW 64, LMUL 8, vl = 64
     - 326
   * - vfredusum, vfredosum
     - SEW 32, LMUL 8, vl = 128
     - 646

Register-file ports
-------------------

Each lane slice has three read and two write ports, so no bank conflict exists.
Read ports are granted per cycle across all units, oldest first, from registered
state alone: a queue's candidate takes its ports before its hazard checks and its
unit's ready signal are known, and an op that then stalls leaves its ports idle for
that cycle. Each lane registers its read words, and the spread for widening and
narrow sources is applied after that register. Write port 0
serves the fixed-latency pipes (ALU, multiplier, divider, FPU), which reserve their
write cycle at issue. Write port 1 serves the load unit and the permutation unit,
oldest first, and both buffer their output.

The window takes the write latency of a multiplier or FPU op from the op's function
and SEW, by the same package functions that the two units use for their own pipes, so
no latency comes back from a unit in the issue cycle. The two units report only
whether their divider is busy, from registers, and the window then holds back a
divide while other ops of the unit still issue. The window also sees the writes of
port 1 and the load half of port 0 from its own arbiter rather than from the
register file's inputs.

The load unit can also write a second EG on write port 0, in a cycle that no fixed
pipe has reserved. It does so only beside its own port-1 write of the hold buffer's
head, and only for the next entry when that entry holds the next field of the same
segment group. No op reserves the cycle in which it issues, so the reservation of a
cycle is final when the cycle starts. The window grants port 0 to the load unit from
that register alone, and the pipes' issue has no path into the grant. A load's write
on port 0 never completes its instruction, which completes on its memory done.

A write on either port is forwarded to a read of the same word in the same cycle.
The v0 shadow feeds the window's element enables. Load data reaches the write ports
only from the load unit's realignment register.

Write barrier
-------------

Traps stay precise because no instruction writes a register or memory while an
older memory instruction can still fault. A load is checked when every active
element has passed the PMP, alignment and range checks and every read has returned
without error. A store is checked when every write has been performed in the TCM
or acknowledged on AXI. The barrier gates writes, not reads:

* An arithmetic EG op does not issue while an older memory instruction is
  unchecked, because a write cannot be held back once it is in a fixed pipe.
* A TCM load reads as soon as the in-order address generator reaches it. Its data
  waits in the load unit's hold buffer, and its register writes start only when no
  older memory instruction is unchecked.
* A store writes memory, and any AXI access is issued, only when no older memory
  instruction is unchecked.

A second barrier, the store barrier, lets a store's TCM words follow older stores
that cannot trap any more except through those words. It is clear for a store when
no older instruction has faulted and every older unchecked memory instruction is a
store that has finished its address walk, has only TCM elements, is not an ordered
scatter, has no fault and is not aborted. The load-store unit reports such stores
per window tag from registers, and the window forms the store barrier beside the
write barrier from the same age matrix. Under it the words enter the bank queues
behind the older stores' words in one store sequence, and a held word is written
only when every earlier word of the sequence has its outcome, so a younger store
never writes memory ahead of an older store's fault. AXI elements, loads and
arithmetic wait for the write barrier as before. The rules of the store sequence are
given in the memory ordering section.

A load reports checked in the cycle its last read returns, when no element has
faulted, and not after its last register write. Nothing later can make such a load
trap: the watchdog stops counting for it, and its writes only drain the hold
buffer. A younger load then writes as soon as write port 1 is free, and arithmetic
behind the load is no longer held by it. A load with a fault, a fault-only-first
load that trims vl and a load aborted by the watchdog report with their
completion instead.

A memory instruction writes its elements in element order and stops at its first
fault. Arithmetic instructions cannot fault after dispatch, so chaining works
between arithmetic units and from any producer into store data and indices, while
a load does not chain into a younger arithmetic consumer.

Memory system
-------------

Memory instructions enter the address generator in program order. Unit-stride,
whole-register and mask accesses produce one EG (up to four bank words) per cycle.
Strided, indexed and segment accesses produce up to four element addresses per
cycle in element order. The second stage checks every active element against the
PMP, its alignment to EEW and the 40-bit address range, and routes it to the TCM
or to AXI. The third stage holds the checked beat with its routing in registers, and
the load-store unit accepts it there when the queues behind it have room, so the
accept and the queue pushes never wait on the checks.

A memory op covers one chunk, 32 bytes of the wider of the data and index EEW, and
carries the chunk number, and the fields of a segment chunk follow each other from
field 0. Every access form sends only the chunks that hold an active element, an
element being active when it lies in the body from vstart and, for a masked access,
its mask bit is set. The window finds the first such chunk of the access at the head
of the memory queue a cycle before the access is loaded, and when the mask is final
by then the first op can issue in the cycle after the load. An access allocated into
an empty memory queue while the candidate is free is loaded in its allocation cycle
instead, at chunk 0, when it is unmasked or its mask is final, so its first op can
issue in the cycle after allocation. At allocation a mask counts as final only in a
cycle without a memory completion, because an instruction that retires on its
completion no longer counts as a writer of v0 in that cycle. The issue decision and
the next chunk come from a per-chunk summary that the window registers from the
value v0 takes after the cycle's writes, so an access whose mask becomes final
issues in that cycle as before. Otherwise the access is loaded at chunk 0.

When the summary of a candidate that has not issued yet shows no active element at
its chunk, the window offers the op of the first active chunk in that same cycle.
The first active chunk is found from the registered summary, behind its register, so
v0's write path feeds nothing new. An empty chunk 0 therefore costs no cycle, whether
v0 became final after the access was loaded, the access was loaded at chunk 0 on
allocation, or vstart lies past chunk 0. The scoreboard checks the EGs of the
candidate register, not those of the offered op, and for the offered op it takes
every source and destination group whole: a writer of the group must have completed,
and a reader of the destination group must have issued its last op. When a producer
still owes one of these groups, the candidate register moves to the first active
chunk instead, and the op issues from the next cycle on under the EG check. The
last and EG-done flags of a memory op come from the summary alone, because dispatch
counts the ops of an access over the same elements, so no sum of the jump lies on
the issue decision.

After the first op the window moves from a chunk straight to the next chunk with an
active element. The last field of the last such chunk carries the last flag, and a
destination EG counts as written when no later op that is sent writes it. An access
with no active element still sends one op without enabled elements, because the
memory pipeline reports completion at the last op, and this op issues in the cycle
the summary is known.

The address generator therefore takes every address from the op itself, never
from the op before it. When an op is captured, the address of its first active
element e is computed as the base plus e times the stride (a unit-stride segment
access strides by its segment size) and kept with the op. The first stage works on
registered copies of the queued op it is on and of the op after it, loaded as it
moves from op to op, so every first-stage sum starts from registers and
consecutive ops follow without a lost cycle. Unit-stride word ops
start at the base plus 32 bytes per chunk. A strided op starts its element groups
at the first active element and a segment walk at the first active segment, so a
chunk with one active element takes one beat. A strided op then steps from one group
of four elements straight to the next group that holds an active element, and takes
no cycle for an empty group between them. An indexed op does the same from its
first active group.

TCM requests enter per-bank queues, up to four per cycle. A load request enters a
queue only with a reserved slot in the hold buffer, so a queued request never waits
for buffer space. Each bank serves one request per cycle through the pipeline:
queue, SRAM access, registered SECDED decode, EG assembly, realignment register,
register write. A single-bit error is corrected and counted. A double-bit error
becomes an access fault on that element.

Segment accesses go by segment. The window sends one op per field for each group
of segments, and the address generator walks the active segments of the group. Each
beat carries the words of one segment, up to four, so a segment requests once per
64-bit word that it touches and uses each bank at most once. The walk starts at the
first active segment and goes from each active segment straight to the next, so no
beat carries an inactive segment. Whenever the walk lands on a segment, the next
active segment and its distance in segments (1 to 31) are found and registered. A
strided or unit-stride walk then adds the distance times the stride to its address,
as up to three rows picked by the registered distance from the stride, twice the
stride and three times the stride (registered at the start of the walk), each also
shifted by two or four bits. An indexed walk reads the index of the registered next
segment. A load walks the group
under its field-0 op, which brings the indices, and each later field op only takes
the hold-buffer entry of its field. The first beat of the walk is accepted only
when the entries of every field of the group are free. A load word counts on the
entry of field 0, and the load unit writes each field of the word into the entry of
that field, which can happen before the field's op has taken the entry. Field 0 is
written back once every word of the group has returned and the group's last field
op has taken its entry, so that a watchdog abort never meets a group whose field 0
is written while a later field has no entry. Each later field follows as soon as its
op has taken its entry, in field order, and two fields leave in one cycle when write
port 0 is free (Register-file ports). A field that the fault cuts leaves beside the
field before it as a skip, which raises the load's done in that cycle when the load
traps. A store sets its walk up at
field 0, collects the data of each field from its op, and sends the walk under its
last field op in the cycle that op arrives, merging the fields of a segment into
each word before the write. A store segment with a byte outside the TCM is walked
field by field instead: each of its AXI fields is a slot of its own, sent as a single
transfer of the element size, and each of its TCM words goes whole under the first
field in it. The walk tells these segments from the address of the segment, so it
sends up to four fields a beat and two beats for a segment of more than four
fields. The hold buffer has 16 entries, one per field op, so a
group of up to eight fields and the group after it fit together. A word below EEW
64 is checked per 4-byte half, which no PMP boundary splits, so a fault is found at
the first field of the failing half. A fault stops the access at that field. The
fields before it in the same segment are performed, and vstart is the segment
index. When the walk of a load faults, the later field ops of its group still take
their entries, because the fields below the fault are written from them, and the
last of them ends the access. On AXI
a load word is read as the smallest aligned transfer that holds its bytes, which can
include bytes of the word outside the segment.

AXI loads enter a read queue in the load unit (``aly_ldu_axi``) with four words for
each hold-buffer entry (32 words). Every queued word already holds its hold-buffer
entry, and a load beat is taken only when the queue has room for its AXI words. When
a word enters the queue, its burst, its beat in that burst and whether it shares a
beat with the word before it are fixed from the word queued before it, and the
burst's word count, last beat and width are kept at its first word, so the head of
the queue reads the next burst from one entry. A burst is sent once it is closed,
which is when a word beyond it is queued, its last beat or the end of its page is
complete, or the run has ended. A run ends at the instruction's last beat, at a
fault, and at any accepted beat whose last word is not an AXI load word. The burst
then waits in the address register ahead of the manager. The response side answers
up to two words a cycle from the beat at the head.

When a unit-stride load does not start on a word, the last word of each 32-byte
group also holds the first bytes of the next group, and the address generator sends
it with both groups. The two copies enter the queue one after the other, and the
second (the repeat) shares the beat of the first, so the word is read once and each
copy writes its own group's hold-buffer entry from that beat. Whether the word is a
whole word of its run or a 4-byte read of its own depends on the active bytes of
both copies, and the repeat is not known when the first copy is queued. A first copy
whose bytes lie in one half is therefore linked as a whole word of its run (pending),
but only the registers of the last queued word carry it. The record of the burst it
joined is left without it, and the copy's own record is written as a read of one
word. The next word queued, or the end of the run, decides it:

.. list-table::
   :header-rows: 1

   * - Next event
     - The pending copy
   * - The repeat, with a byte in the other half
     - Stays a whole word of its run, the repeat joins its beat
   * - The repeat, in the same half
     - Becomes a 4-byte read of its own that also answers the repeat
   * - Any other word, the end of the run or an abort
     - Becomes a 4-byte read of its own

A repeat that makes the copy whole writes the joined burst's record with both
copies. A copy that becomes a 4-byte read keeps its own record (two words with a
repeat in its half), and its queue entry and that of the repeat are rewritten in the
next cycle as the start of a burst and a word on its beat. The last burst of the
queue is not formed while a copy is pending, nor is any burst in the cycle of a
rewrite. The repeat of a group is always word 0 of its first beat, in slot 0, and the first copy
is the only word of the group's second beat, so at most one copy is pending. When the
odd word after a shared even word also shares its beat, three words are answered
from one beat, which is then held for a second cycle.

Stores read their data through the normal port allocation and hold checked
element writes in the store data queue until the store may write memory, under the
write barrier or the store barrier.
Unit-stride stores merge into whole words, so only the first and last words of a
run need a read of their word. Consecutive TCM elements of one store that land in
the same word leave the store data queue as one write, the later element's bytes
winning. Strided, indexed and segment AXI elements are never merged, so a device
register sees one access per active element.

AXI store words leave the head of the store data queue, up to four a cycle, into the
open burst of ``aly_stu_axi``, each into its half of its beat in the W buffer. The
buffer holds 16 beats, so a burst of 8 beats fills while the one before it drains.
Each entry is linked to the entry pushed before it when it enters the queue, as the
next word of the same page or as the same word, and the head reads the run from
these bits. The first entry of a store is never linked. The burst closes once its
last word is known: the queue head holds a word that does not continue it, its 8th
beat or its page is full, or its store's last beat has gone. Its address and beats
are offered to the manager only then. A precise store opens its next burst only
after the previous one is answered, and its TCM elements wait while its burst is
open. A strided, indexed or segment element is a burst of its own, closed when it
enters.

When a unit-stride store does not start on a word, the last word of each 32-byte
group holds the first bytes of the next group as well. The address generator sends
that word with each group, so the queue holds two copies of it one after the other,
with disjoint strobes. The second copy (the repeat) takes no beat slot. A repeat
released in the same cycle as its first copy is merged into it before the W buffer.
A repeat released later is merged with the copy of the burst's last word that
``aly_stu_axi`` keeps, and rewrites that word's half of its beat. Two repeats are at least six linked entries apart, so a
release holds at most one. A burst whose last word is a first copy does not close
at a full burst or a page end. It takes the repeat next, or closes when the head
holds any other entry or the store's last beat has gone. A fault in the address
check always comes with the store's last beat, so the burst never waits for a repeat
that is not sent.

With posted writes, a failing response can arrive while a later burst of the same
store is being filled. The store's remaining entries are then dropped, and the open
burst is withdrawn whole, without a fault of its own, because it would otherwise go
out shorter than the burst rule gives.

Partial-word writes are pipelined. Each bank holds up to four words of the store
being written (``aly_store_hold``): the base, which is memory's value and which
subordinate writes keep current, and the store's pending bytes with their strobes.
A partial word is read into the hold from the head of its bank queue, a full word
enters without a read, and the next element of the same word merges into the held
word. Reads run ahead across banks at up to four elements a cycle. A held word is
written (base under pending bytes, fresh check bits) only when every earlier
element of the store has its outcome, which is the store's commit point. An
ordered scatter also writes its words in element order, up to four a cycle as a
run across banks. A later request for a held word waits until it is written,
unless it is the next element and merges, or a full store word, which takes an
entry of its own behind it. A partial word whose only held copy is a partial word
being written takes that write's value as its base in the same cycle instead of
reading the SRAM again, so segments that meet on one word cost the bank one write
each. A
vector write that meets the subordinate's slot waits
in the bank's write register and reaches the SRAM in the next cycle. A double-bit error on the read of a word that the store leaves partial, an
AXI error or timeout, or a watchdog abort ends the store at that element: later pending bytes are dropped, bases stay,
and the fault reports that element as vstart. An AXI element waits until every
earlier TCM word of its store is written, and a TCM element behind an AXI element
waits for its response. The rules and their models are given in the memory
ordering section. Younger load elements that overlap a word in the
store data queue wait until that store has entered its bank queue, and each bank
queue keeps program order per word. There is no store-to-load forwarding.

Indexed access budget
~~~~~~~~~~~~~~~~~~~~~

An indexed access of n active elements wholly in TCM retires within
ceil(8n/7) + 20 cycles of its issue on the coprocessor port, where n counts every
active element moved (s x nf for a segment access of s active segments). The
fixed part of that budget is spent as follows by a one-element gather
(vluxei64.v at SEW 64, vl = 1), measured on the top-level harness with the
subordinate port taking its slot on every bank (``make test-bound``). Cycle 0 is
the issue handshake, and each row gives the cycle in which the step happens. A
request that meets the subordinate slot of its bank waits one more cycle in its
bank queue.

.. list-table:: One-element gather, issue to retire
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - Issue handshake on the coprocessor port
   * - 4
     - Window entry allocated, after the instruction buffer, the commit, decode and the legality checks
   * - 5
     - EG op issued to the memory pipeline, from the candidate loaded in the allocation cycle
   * - 6
     - Index EG read from the register file, op captured by the address generator
   * - 7
     - Address generator stage 1 sets up the first active element
   * - 8
     - Stage 1 builds the beat
   * - 9
     - Stage 2 checks PMP, alignment and range and routes the element to the TCM
   * - 10
     - Stage 3 hands the beat over, a hold-buffer entry is allocated and the request enters its bank queue
   * - 11
     - Bank request granted, SRAM read
   * - 13
     - SECDED decode registered in the bank
   * - 14
     - Response register of the load unit
   * - 15
     - Realignment register, write on register-file write port 1
   * - 16
     - Load done recorded in the memory instruction queue
   * - 17
     - Completion reported to the window, which retires the instruction in the same cycle
   * - 18
     - Result message on the coprocessor port

A one-element scatter (vsuxei64.v at SEW 64, vl = 1) retires 17 cycles after its
issue under the same conditions. Its element reaches the store data queue from the
address generator's third stage, is released to its bank queue in the next cycle and
is written as a full word two cycles later, at its commit point. The store hold
answers the write in the cycle the bank takes it, the completion reaches the window
three cycles after that and retires the instruction in that cycle, and the result
message follows in the next cycle. A partial word (vsuxei32.v at SEW 32) spends one
more cycle on the read of its read-modify-write and one on the write, and retires
after 19 cycles, as does an ordered scatter at SEW 8.

A one-segment gather of eight fields (vluxseg8ei64.v at SEW 16, vl = 1, n = 8)
retires 24 cycles after its issue, against a budget of 30, under the same conditions
(``make test-bound``). The walk beat carries both words of the segment, and the group
is closed when its last field op reaches stage 3. The fields are then written in
pairs, the lower field of each pair on write port 1 and the next on write port 0.

.. list-table:: One-segment gather of eight fields, issue to retire
   :header-rows: 1

   * - Cycle
     - Step
   * - 5
     - Field-0 op issued to the memory pipeline
   * - 8
     - Stage 1 sends the walk beat with both words of the segment
   * - 9 to 15
     - Field ops 1 to 7 leave stage 1
   * - 13, 14
     - Words of the segment return from their banks
   * - 17
     - Field op 7 reaches stage 3 and closes the group
   * - 18 to 21
     - Fields 0 to 7 written, two a cycle
   * - 23
     - Completion reported to the window, which retires the instruction
   * - 24
     - Result message on the coprocessor port

The matching scatter of four fields (vsuxseg4ei64.v) retires after 19 cycles,
because its walk goes out in the cycle its last field op reaches stage 1.

Traps and flush
---------------

Fault causes and their report are given in the interface specification. When the
faulting entry is the oldest, the window sends its result message, then drops every
younger entry, every younger EG op in the units, every younger TCM read in flight,
held load data and the instruction buffer, and restores dispatch's speculative
vtype, vl, vxrm and vstart from the architectural copy. vstart is set to the
faulting element.

A unit's completion carries its fault whole: cause, element, tval, source and the
number of elements at or after the fault that may have been written. The window
keeps all of them in the instruction's entry, and the result message of a trap
brings the source and that number to the register block beside the cause, vstart
and tval. The fault log is filled from this message alone. The load-store unit also
signals each fault as an event when it completes, but the event feeds only the
error counters and interrupts. A younger memory instruction can complete with a
fault of its own after an older trap has completed and before its result message
is taken, because the core may hold the result back and the flush waits for it. A
younger fault that the flush drops never retires, so it leaves nothing in the log.

The register block measures the fault report latency itself (WCL_FAULT). The
load-store unit flags the fault of the oldest instruction in its queue as detected,
from a register that carries the tag, the fault's source and whether it is a store.
A store's response fault and a load's double-bit error are flagged once the fault
cut could take it, because the cut waits until every element before the fault has
its outcome. A load's AXI fault (an error response, a timeout or a refusal in
quarantine) is flagged at its record, because AXI answers in order and a masked
segment walk can hold the cut past that moment. A double-bit error of a load with
AXI elements is never cut and is flagged at its record as well. Both can come before
the answers of the earlier elements, of the earlier segments' later fields or of an
earlier AXI element. A check fault or a watchdog abort is
flagged once no read of the load is out or the store has drained, and every fault is
flagged by its completion at the latest. The register block follows the window's
oldest entry and keeps two counts: the cycles since the entry became oldest, leaving
out those in which an older result waits for the core, and the cycles since the
flag. The second starts at the delay between the fault's response at the ports and
the flag when nothing before the fault is outstanding, which is three cycles, four
for a double-bit error under a store and for a read timeout, which the AXI manager
declares in the cycle after the read's count reaches AXI_TIMEOUT, and two for a
store refused in quarantine. At
the first cycle of the trap's result message the smaller count is the sample. A
fault that is not flagged while its entry is oldest, such as an illegal instruction
or a load that completed before, counts from the cycle its entry became oldest.

An instruction completes at once, touching no element, when vstart is at or beyond
its own element count: vl for most instructions, ceil(vl / 8) for vlm and vsm, and
NFIELDS x VLEN / EEW for whole-register accesses and moves. vset{i}vl{i} and
whole-register loads, stores and moves do not depend on vtype and are legal with
vill set. vmv.x.s and vfmv.f.s read element 0 whatever vl and vstart are.

Tail and masked-off elements are left undisturbed.

A memory instruction does not run to the end of its walk after a response fault (a
double-bit error, SLVERR, DECERR or an AXI timeout). Once the first fault of the
oldest memory instruction is recorded at element k and every element before k has
its outcome, the load-store unit ends the instruction through the watchdog's abort
path, fired by the fault instead of the budget (the fault cut). The address
generator drops the rest of the walk, the AXI read queue drops the reads it has not
issued, the store data queue drops the rest of a store and AXI transactions still
open are abandoned as for a timeout. The report carries the fault's own cause,
element and address, and it neither counts nor flags a watchdog abort. A check fault
needs no cut, because it stops the walk at its element. The earlier elements are
known to be final as follows:

- AXI responses return in issue order on the single ID, so an AXI error at element k
  comes after the answers of every earlier AXI element of the instruction.
- A load is cut while its walk or its reads are still going. A load that sent an
  element to AXI is cut on an AXI fault only, and after a double-bit error it runs
  to the end of its walk and its reads. Its TCM reads are never dropped. Every AXI
  word of the load still in the read queue at the cut, sent or not, holds only
  elements from k on. From the cut on, the answers of these words count toward the
  load's queue entry alone and no hold-buffer entry waits for them, so the hold
  buffer writes every EG below k once its TCM reads are back and the load completes
  at its first skipped EG. The load's queue entry is not taken again until the
  answers are back.
- A segment load is cut once the fields below the fault have their hold entries:
  every field of the segments before the faulting one, and the fields below the
  faulting field. In the first segment of a group that can be at once, and otherwise
  it is when the group's last field op takes its entry.
- A store is cut once its store data queue holds no element below k. The bank queues
  take no part. A double-bit error has already set the failure cut after its word,
  and the words before it are written.
- A fault-only-first load that trims vl is never cut, because no flush follows it.

The watchdog stays armed during a cut, so a cut store that does not drain is still
ended at its budget. Its report is then still the fault's own whenever the fault lies
at or below the first element not performed, and only a watchdog report counts and
flags an abort (interface specification, Watchdog).

Choices left open by RVV 1.0
----------------------------

Where the vector specification leaves a choice, Alytus-VPU behaves as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - Tail and masked-off elements, mask destination tails
     - Left undisturbed.
   * - AVL above VLMAX
     - vl = VLMAX.
   * - ``vsetvli x0, x0`` that would change VLMAX
     - vill is set and vl becomes 0.
   * - Nonzero vstart
     - Illegal for reductions, vcompress, vcpop, vfirst, vmsbf, vmsif, vmsof and viota. Other instructions resume at vstart.
   * - vill set
     - Illegal for every instruction except vset{i}vl{i} and whole-register loads, stores and moves, which count vstart in bytes while vill is set.
   * - FP legality
     - Follows the width of each FP operand, so vfwcvt.f.x(u).v and vfncvt.(rtz.)x(u).f.w are legal at SEW 16. An invalid frm makes every OPFVV and OPFVF instruction illegal, vfmv.f.s and vfmv.s.f included.
   * - vmv.s.x, vfmv.s.f
     - Write element 0 whenever vstart < vl.
   * - vfredusum, vfwredusum
     - Summed in element order, as vfredosum is. With no active element and a NaN scalar they give the canonical NaN, raising NV if the NaN is signaling. vfredosum, vfredmin and vfredmax return such a scalar unchanged.
   * - Overlaps
     - The rules of RVV 1.0 section 5.2. A mask destination may overlap a source group only at its lowest register.
   * - Segment access fault
     - Fields before the faulting field of the faulting segment are written, and vstart is the segment index.
   * - Fault-only-first
     - vl is trimmed when the faulting element index is above 0, even if element 0 is masked off.
   * - Check order of one element
     - Misalignment (cause 4 or 6), then address bits at or above bit 40, then PMP, then bus errors and double-bit errors (cause 5 or 7).
   * - Double-bit error under a store
     - A store faults on such a word only when its merged writes do not cover the whole word. A full-word write replaces the word and its check bits. Elements that merge into the held word after its read has returned count as well, so the fault waits until no later element can merge (memory ordering, Faults, aborts and flush).
   * - vstart width
     - 9 writable bits. CSR instructions leave vstart unchanged.

Implementation
--------------

The design is placed and routed unit by unit (README, Measured results), so each unit is
timed alone against port budgets that add up to the 2.60 ns cycle on every path between
units. A share below is a fraction of the cycle. A unit's share of a path includes its own
clock insertion delay, and each unit's check also takes off the 50 ps setup uncertainty.
The top level's own gates are laid out as a unit of their own and sit in the wire's share.

.. list-table:: Budgets of the paths between units (``syn/pnr/aly_unit.sdc`` and the unit fragments)
   :header-rows: 1

   * - Path
     - Driver
     - Wire
     - Through unit
     - Receiver
   * - Register to register across a unit boundary
     - 0.45
     - 0.10
     - none
     - 0.45
   * - Through one unit from port to port
     - 0.25
     - 0.10 on each side
     - 0.30
     - 0.25
   * - Chip input to a unit register, or unit register to chip output
     - 0.60 outside the chip
     - 0.05 from the pin
     - none
     - 0.35
   * - Register-file v0 or a unit's busy flag through the window to a unit's op or valid
     - 0.20 (v0) or 0.25 (busy, ready)
     - 0.10 on each side
     - 0.35
     - 0.25
   * - Window read request to the register file's read register
     - 0.50
     - 0.10
     - none
     - 0.40
   * - Unit port through a top-level gate to or from a chip port (result valid, store drained, issue valid, result fire)
     - 0.30 in the unit, or 0.60 outside the chip
     - 0.10 with the gate
     - none
     - 0.60 outside the chip, or 0.30 in the unit
   * - Window flush through dispatch to the issue ready at the chip port
     - 0.25
     - 0.05, then 0.05 with the top-level gate
     - 0.05
     - 0.60 outside the chip
   * - Chip AXI ready or response through the AXI manager to the load or store unit or to the error counters
     - 0.60 outside the chip
     - 0.05, then 0.10
     - 0.15
     - 0.10
   * - Write port 0: the fixed pipes' and the window's writes, joined by the top-level OR
     - 0.25 (fixed pipes), 0.65 (window)
     - 0.10 with the OR
     - none
     - 0.25 (register file), 0.65 (window, from the fixed pipes)

A unit port takes the default unless its unit's fragment names it. The fragment of a unit
with a path through it names the neighbour whose share shrinks: a port that feeds a path
through another unit, or that is fed by one, is given 0.25 of the cycle instead of 0.45.

Some paths cannot fit these sums, because each crosses two or more units in one cycle:
the register file's v0_next, which comes through from its write ports, whose writes come
through the window's arbitration; the window's read requests to the register file's read
register; the permutation unit's write from its result queue through the window's
arbitration; the window's flush, gated by the reset, through dispatch to the issue ready at
the chip port; and in the memory pipeline, the aborts, kills and seals that pass between
the issue queue and the address generator, load and store units in one cycle. Each is given
the sums above, so its unit misses until the RTL registers one of the hops (README, Known
issues).

Reset distribution
~~~~~~~~~~~~~~~~~~

i_rst_n comes from the SoC's reset register and reaches the VPU pin 0.10 of the cycle
after the clock edge, where the chip constraints time it. A buffer tree at the top level
takes it to every unit's pin within another 0.10, so every unit's constraints give i_rst_n
an arrival of 0.20 of the cycle, and each unit's layout builds and times its own tree to
every register from there. Every register of every unit therefore sees the reset by a timed
path in the same cycle, and all units leave reset together, which a transfer in the first
cycle after reset needs. Outputs gated by the reset (o_cp_issue_ready, o_flush and the
other ready and valid outputs) are timed from the same arrival. The top-level tree and the
wires between units are budgets, which no layout of the whole design checks.
