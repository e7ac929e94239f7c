Alytus-VPU interface
====================

Alytus-VPU (module ``aly_vpu``) sits beside an RV64 scalar core. It receives vector
instructions over a coprocessor port, reads and writes memory through its own
tightly coupled memory (TCM) and a 128-bit AXI4 manager, lets the scalar core and DMA
reach the TCM through a 64-bit AXI4 subordinate, and exposes control and status
registers on APB4. Everything runs on one clock.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - ``TCM_BASE``
     - ``0x10000000``
     - Physical base of the 128 KiB TCM. Must be 128 KiB aligned.

Fixed sizes: VLEN 512, ELEN 64, 40-bit physical addresses, 16-entry window,
4-entry instruction buffer, 5-bit instruction id.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Single clock, rising edge.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.

Reset clears all control state, the vector register file, the vector CSRs
(vtype = vill, vl = 0, vstart = 0, vxrm = 0, vxsat = 0), the buffers and queues, the
APB registers and the counters. TCM contents are kept. While ``i_rst_n`` is low
every ready and valid output is low and no port accepts a transfer. A transfer
presented in the first cycle after ``i_rst_n`` rises is handled normally.

The same reset serves as ARESETn and PRESETn of the AXI and APB interfaces. The
interconnect must reset its side of these interfaces together with the VPU, as
AXI requires. Resetting the VPU alone while an AXI transaction is open is not
supported.

Coprocessor port
----------------

The scalar core offers every vector instruction (OP-V, vector loads and stores,
and CSR instructions on the vector CSRs) on the issue channel, and later tells
the VPU whether the instruction commits. The VPU answers with exactly one result
message per committed instruction, in program order.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_cp_issue_valid``
     - in
     - 1
     - Issue request.
   * - ``o_cp_issue_ready``
     - out
     - 1
     - The instruction buffer has a free entry.
   * - ``i_cp_issue_insn``
     - in
     - 32
     - Instruction bits.
   * - ``i_cp_issue_rs1``
     - in
     - 64
     - Value of rs1, or the FP scalar NaN-boxed to 64 bits.
   * - ``i_cp_issue_rs2``
     - in
     - 64
     - Value of rs2 (stride, vsetvl vtype).
   * - ``i_cp_issue_frm``
     - in
     - 3
     - The scalar core's frm at the instruction.
   * - ``i_cp_issue_id``
     - in
     - 5
     - Tag chosen by the core, returned in the result.
   * - ``i_cp_commit_valid``
     - in
     - 1
     - Commit message. Always accepted.
   * - ``i_cp_commit_id``
     - in
     - 5
     - Id of the oldest issued, uncommitted instruction.
   * - ``i_cp_commit_kill``
     - in
     - 1
     - 1 removes that instruction and every younger uncommitted one.
   * - ``o_cp_result_valid``
     - out
     - 1
     - Result message.
   * - ``i_cp_result_ready``
     - in
     - 1
     - The core takes the result.
   * - ``o_cp_result_id``
     - out
     - 5
     - Id of the instruction.
   * - ``o_cp_result_rd_kind``
     - out
     - 2
     - Scalar destination: 0 none, 1 integer register, 2 FP register.
   * - ``o_cp_result_rd``
     - out
     - 5
     - Destination register number.
   * - ``o_cp_result_data``
     - out
     - 64
     - Scalar result. An FP32 result is NaN-boxed.
   * - ``o_cp_result_fflags``
     - out
     - 5
     - IEEE flags raised by the instruction (NV, DZ, OF, UF, NX in fcsr order).
   * - ``o_cp_result_exc``
     - out
     - 1
     - The instruction trapped.
   * - ``o_cp_result_cause``
     - out
     - 4
     - mcause value when ``exc`` is set.
   * - ``o_cp_result_vstart``
     - out
     - 10
     - vstart after the trap (the faulting element).
   * - ``o_cp_result_tval``
     - out
     - 64
     - Faulting address, or the instruction bits for an illegal instruction.
   * - ``o_cp_store_drained``
     - out
     - 1
     - No vector store is pending in the VPU.

Issue and commit
~~~~~~~~~~~~~~~~

An instruction is issued when ``i_cp_issue_valid`` and ``o_cp_issue_ready`` are
both high. The core sends one commit message per issued instruction, in issue
order, no earlier than the cycle after its issue. A commit with kill = 0 lets the
instruction proceed. A commit with kill = 1 removes that instruction and every
younger instruction that is issued and not yet committed, and the core sends no
commit for the removed ones. An instruction issued in the same cycle as a kill is
younger than the killed one and is removed too. Commit messages are always accepted. The
buffer holds at most four instructions, so ``o_cp_issue_ready`` is low while four
are held, and a commit never finds the buffer full because it frees no entry and
needs none. A commit whose id does not match the oldest uncommitted instruction is
a protocol error and is ignored.

An instruction leaves the buffer for decode only after its commit with kill = 0, so
nothing killed by the core ever reaches the window.

Result
~~~~~~

The result channel carries one message per committed instruction in program order.
The message is held, with all fields stable, until ``i_cp_result_ready`` is high.
While it waits, the instruction stays in the window and younger instructions may
execute but none retires. Integer and CSR-reading instructions return their value
with ``rd_kind`` = 1, vfmv.f.s with ``rd_kind`` = 2, and vset{i}vl{i} return the new
vl. fflags accrue in the core from the result messages. vxsat and vxrm live in the
VPU.

A trapped instruction reports ``exc`` = 1 with the standard cause:

.. list-table::
   :header-rows: 1

   * - cause
     - Meaning
   * - 2
     - Illegal instruction, including reserved vtype use and illegal register-group overlaps
   * - 4
     - Load address misaligned
   * - 5
     - Load access fault: PMP, address at or above 2^40, double-bit error, AXI SLVERR or DECERR, AXI timeout, watchdog abort
   * - 6
     - Store address misaligned
   * - 7
     - Store access fault, for the same reasons as cause 5

The report is presented within 16 cycles of the later of two moments: the
instruction becoming the oldest in the window, and the fault being detected.
A fault at element k of a memory instruction counts as detected once its response
has returned and every element before k has its outcome, because those elements
must be written first.
When the message has been taken, the VPU discards every younger instruction it
holds (in the buffer or the window), restores its speculative vtype, vl, vxrm and
vstart from the architectural state, and sets vstart to the faulting element.
Elements before the faulting one have been written, the faulting element and all
later ones have not, and no younger instruction has written a register or memory.
The core sends no commit for instructions it issued after the faulting one and
resumes at its trap handler. A fault-only-first load that faults at an element
above 0 does not trap: it reports normally and vl becomes that element.

Store drained
~~~~~~~~~~~~~

``o_cp_store_drained`` is low from the cycle after a vector store's issue handshake
until that store retires, is killed or is flushed, wherever it is in the VPU. A
store retires only when every write is performed in the TCM or acknowledged on
AXI. AXI transactions abandoned when their instruction ends (see AXI4 manager) are
not counted; STATUS.QUARANTINE shows them. A fence in the core waits for this flag.

PMP mirror and interrupt
------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_pmp_cfg``
     - in
     - 8 x 8
     - pmpcfg0..7 of the scalar core (R, W, X, A, L fields as in the privileged spec).
   * - ``i_pmp_addr``
     - in
     - 8 x 54
     - pmpaddr0..7 (address bits 55:2).
   * - ``i_priv``
     - in
     - 2
     - Privilege mode of the core (0 U, 1 S, 3 M).
   * - ``o_irq_error``
     - out
     - 1
     - Level interrupt: IRQ_STATUS and IRQ_ENABLE have a common bit set.

The PMP inputs pass through three register stages before the address generator
checks an element against them. A value that the core first presents in cycle t
is therefore used by every vector load or store whose issue handshake is in cycle
t + 3 or later, and the core must not complete the issue handshake of a vector
load or store in cycles t to t + 2. The inputs must not change from the issue
handshake of a vector load or store until its result message has been taken or it
has been killed, so they change only while the VPU holds no memory instruction.
The rule covers ``i_priv`` as well, so a vector access right after a change of
privilege mode waits three cycles too.

Each active element is checked against the regions in order: the lowest-numbered
region that matches any byte of the element decides, and the element passes when
that region contains the whole element and grants the access. In M mode an
unlocked region's permissions are not applied. When no region matches, the access
is denied in S and U mode and allowed in M mode. Masked-off elements are never
checked and never fault.

AXI4 manager
------------

A 128-bit AXI4 manager carries every vector access outside the TCM.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_maxi_aw*``
     - out
     - id 4, addr 40, len 8, size 3, burst 2, lock 1, cache 4, prot 3, qos 4
     - Write address, with ``o_maxi_awvalid`` / ``i_maxi_awready``.
   * - ``o_maxi_w*``
     - out
     - data 128, strb 16, last 1
     - Write data, with ``o_maxi_wvalid`` / ``i_maxi_wready``.
   * - ``i_maxi_b*``
     - in
     - id 4, resp 2
     - Write response, with ``i_maxi_bvalid`` / ``o_maxi_bready``.
   * - ``o_maxi_ar*``
     - out
     - as AW
     - Read address, with ``o_maxi_arvalid`` / ``i_maxi_arready``.
   * - ``i_maxi_r*``
     - in
     - id 4, data 128, resp 2, last 1
     - Read data, with ``i_maxi_rvalid`` / ``o_maxi_rready``.

Every read uses ID 0 and every write uses ID 0, so responses return in order.
Bursts are INCR. AxCACHE is 0000 (device, non-bufferable), AxPROT is 010, AxLOCK
and AxQOS are 0. Strided, indexed and segment accesses become single transfers of
the element size (a segment load word is read as the smallest aligned transfer that
holds its bytes). At most 8 reads and 8 writes are in flight. An AXI access is
issued only when no older memory instruction can still fault, because targets may
have read side effects.

Unit-stride accesses, whole-register and mask accesses included, move 8-byte words.
A word of the access is sent only when it holds a byte of an active element. The
words of one instruction that follow each other at consecutive addresses form a
run, and a run ends at a word that is not sent (a masked-off stretch of one word or
more, or a word in the TCM), at a 4 KiB boundary and at the last word of the
instruction. Each run is cut into INCR bursts of 128-bit beats (AxSIZE 4) from its
first word on, every burst but the last of a run covering exactly 8 beats, so a
burst never crosses a 4 KiB boundary. A burst's first beat holds one word when the
burst starts at an odd word. A run of a single word is a single 8-byte transfer
(AxSIZE 3). Bursts are never split for any other reason, and the number of cycles
between the words of a run does not change them. A store word that holds bytes of
two element groups (a unit-stride store whose base is not a multiple of 8) is one
word of its run and is written once, in one beat, with the strobes of both groups.

Bytes of inactive elements (below vstart, masked off, or in the tail) are never
written: WSTRB is set exactly for the bytes of active elements. A read always
covers whole 4-byte halves of a word. A word whose active bytes lie in both of its
halves is read whole within its burst, and the bytes of inactive elements in it are
read and discarded. A word whose active bytes all lie in one half is read on its own
as a 4-byte transfer of that half (ARSIZE 2), which also ends the run before it and
starts a new one after it. The PMP check of a word covers the bytes from its first
to its last active byte, and regions are aligned to 4 bytes, so every byte that is
read lies in a half that the PMP granted, and a word holding only masked-off
elements is never checked, read or written.

.. list-table::
   :header-rows: 1

   * - Access (every element active unless stated)
     - Transactions
   * - vle64.v at 0x8000_0000, vl = 64 (512 bytes)
     - 4 reads at 0x8000_0000 + 128 i, ARLEN 7, ARSIZE 4
   * - vle32.v at 0x8000_0FF0, vl = 16
     - 0x8000_0FF0 ARLEN 0, then 0x8000_1000 ARLEN 2, both ARSIZE 4
   * - vle64.v at 0x8000_0008, vl = 16
     - 0x8000_0008 ARLEN 7 (15 words), then 0x8000_0080 ARSIZE 3
   * - vle64.v at 0x8000_0000, vl = 48, mask 0x0000_FFFF_00FF_00FF
     - 0x8000_0000 ARLEN 3, 0x8000_0080 ARLEN 3, 0x8000_0100 ARLEN 7
   * - vle16.v at 0x8000_0006, vl = 8
     - 0x8000_0004 ARSIZE 2, then 0x8000_0008 ARLEN 1, ARSIZE 4
   * - vse8.v at 0x8000_0000, vl = 256
     - 2 writes at 0x8000_0000 + 128 i, AWLEN 7, AWSIZE 4, every strobe set
   * - vse32.v at 0x8000_0004, vl = 16
     - 0x8000_0000 AWLEN 4, AWSIZE 4, WSTRB 0xFFF0 on the first beat and 0x000F on the last
   * - vse32.v at 0x8000_001C, vl = 40, element 0 masked off
     - 0x8000_0020 AWLEN 7, then 0x8000_00A0 AWLEN 1, both AWSIZE 4

RRESP is checked on every beat, so a load error is precise at the element: the
elements of earlier beats are written, the load faults at the first active element
of the failing beat, and vstart is that element. A resumed load starts a new run at
vstart. The reported tval is the address of the first active byte of the faulting
element, for a failing write burst that of its first active element. Writes are
precise by default, with one write transaction in flight per store instruction. A
failing strided or indexed element faults with vstart at that element, and a failing
burst faults at its first active element. With CTRL.POSTED_WRITES set, up to 8
writes are in flight, and a write error can leave up to 7 later transactions of the
store performed. A later transaction of the store is sent whole, with its data and
strobes, exactly when the manager took its address before the error ended the store,
and one not taken by then is withdrawn and never sent.

A store takes its write mode from CTRL.POSTED_WRITES as the bit is in the cycle its
first AXI element is released from the store data queue, and keeps the mode until it
ends. Writing the bit therefore affects only stores whose first AXI element is
released afterwards. The release comes 3 cycles before the store's first AWVALID
when the first transaction is released in one cycle (a single transfer, or a burst
of up to four words) and the manager has room for its address, and earlier
otherwise, for example for a longer burst, which is released four words a cycle as
its words are queued. A value of the bit that first holds in one of the two cycles
before the store's first AWVALID, or later, never sets the mode of that store. In
either mode a TCM element of a store is written only after every earlier AXI write
of the same store has been answered OKAY, so a store that faults on an AXI write has
written none of its later TCM elements. A store without AXI elements never waits for
AXI writes.

Every transaction has a response timeout (AXI_TIMEOUT cycles). A read's count starts
at the latest of its ARVALID rising, its address handshake and the last R beat
before it, and each R beat of its own starts it again. The address handshake of a
younger read does not, because read responses return in order. A write's count starts
at the latest of its AWVALID rising, its own address and W handshakes and the last B
response before it, and the handshakes of a younger write do not restart it. A
handshake in the cycle in which the count runs out does not save the transaction. On a
timeout the transaction ends as an access fault and the port enters quarantine. The port also
enters quarantine when an instruction ends through a fault or a watchdog abort with
transactions still open, which are then abandoned. In quarantine the manager
completes the handshakes it has started (every asserted valid and its payload is
held until accepted, and every burst whose address was taken gets all its W beats),
keeps RREADY and BREADY high, drops late responses, and fails every new AXI access
at once. The owed W beats are sent with WSTRB = 0 after a timeout or a watchdog
abort, and with their data and strobes after an error response or a refusal.
Quarantine ends when every abandoned transaction has been answered and every owed
beat has been sent. A target that never answers or never takes the owed beats keeps
the port in quarantine until reset. This also holds for a transaction whose
instruction has already ended, such as the read of a later element that was issued
before an earlier element's error response returned. Its timeout raises no fault of
its own, because the instruction has already trapped at the earlier element, but the
port enters quarantine.

An access refused in quarantine sends nothing and is a fault of its element with
FLOG_INFO.SOURCE 10. It ends its instruction as an error response at that element
would, with the refusal as the element's response for the report bound (see
Result): the instruction traps there, or a fault-only-first load above element 0
trims vl. No later transaction of the instruction is issued, also when the
quarantine ends before the instruction does. A refusal counts in no ERRCNT entry and
sets no IRQ_STATUS bit, because the event that started the quarantine was counted.

AXI4 subordinate
----------------

A 64-bit AXI4 subordinate gives the scalar core and DMA access to the TCM.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_saxi_aw*``
     - in
     - id 8, addr 40, len 8, size 3, burst 2
     - Write address, with ``i_saxi_awvalid`` / ``o_saxi_awready``.
   * - ``i_saxi_w*``
     - in
     - data 64, strb 8, last 1
     - Write data, with ``i_saxi_wvalid`` / ``o_saxi_wready``.
   * - ``o_saxi_b*``
     - out
     - id 8, resp 2
     - Write response, with ``o_saxi_bvalid`` / ``i_saxi_bready``.
   * - ``i_saxi_ar*``
     - in
     - as AW
     - Read address, with ``i_saxi_arvalid`` / ``o_saxi_arready``.
   * - ``o_saxi_r*``
     - out
     - id 8, data 64, resp 2, last 1
     - Read data, with ``o_saxi_rvalid`` / ``i_saxi_rready``.

FIXED, INCR and WRAP bursts of any length and sizes up to 8 bytes are supported,
with byte strobes. Beats outside [TCM_BASE, TCM_BASE + 128 KiB) get DECERR, and a
beat that reads a word with a double-bit error gets SLVERR (a partial write to such
a word is not performed and gets SLVERR). Other beats get OKAY. IDs are returned
unchanged.

The port registers addresses and write beats when it accepts them and sends read
beats from a register. A burst therefore starts one cycle after its address
handshake, and read data takes one more cycle to reach the R channel. Each address
channel can accept the next address while a burst is in progress. The first read
beat is on the R channel 6 cycles after the address handshake plus the wait for its
bank's slot (up to 7 cycles).

The TCM has eight banks of 64-bit words, interleaved by word (bank = address bits
5:3). In every cycle t, bank t mod 8 belongs to the subordinate port if it has a
request for that bank. The vector side uses the bank in every other cycle, so it
gets at least 7 of every 8 cycles on every bank, and a subordinate burst of
consecutive words moves one beat per cycle. A write burst's W channel takes up to
three beats and then waits, up to 7 cycles, for the first beat's bank slot; from
then on consecutive words move one beat per cycle.

Accesses that meet on one word
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A vector access and a subordinate access to the same 64-bit word are served in the
order in which the bank takes them, and that order is free. Each access is atomic
on the word: a partial write (read-modify-write) by either side is never
interleaved with another access to that word, so a read sees the word entirely
before or entirely after the write, and bytes written by one side are never lost
to the other. A vector store becomes visible to the subordinate port only once the
store can no longer fault. Vector loads and stores of one program see memory in
program order (a younger load never reads ahead of an older store's write to the
same word).

APB4 registers
--------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1
     - APB4 control.
   * - ``i_apb_paddr``
     - in
     - 12
     - Byte address; bits 1:0 are ignored.
   * - ``i_apb_pwdata``, ``i_apb_pstrb``
     - in
     - 32, 4
     - Write data and byte strobes.
   * - ``i_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``o_apb_pready``
     - out
     - 1
     - Low in the first cycle of every access phase and high in the second, which completes the transfer. Low in reset.
   * - ``o_apb_prdata``
     - out
     - 32
     - Read data.
   * - ``o_apb_pslverr``
     - out
     - 1
     - Unmapped address.

Every transfer takes one wait state, and PRDATA and PSLVERR are driven from registers
in the completing cycle. An access to an unmapped offset completes with PSLVERR and
reads as zero. Writes
to read-only registers are ignored without error. Byte strobes apply to RW fields.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x414C5901
     - Block identifier.
   * - 0x004
     - CTRL
     - RW
     - 0x00000002
     - bit 0 POSTED_WRITES (taken by each store at its first AXI element, see AXI4 manager), bit 1 PERF_EN (performance counters run).
   * - 0x008
     - STATUS
     - RO
     - 0x00000006
     - bit 0 QUARANTINE, bit 1 IDLE (nothing held), bit 2 STORE_DRAINED.
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 WATCHDOG, bit 1 AXI_TIMEOUT, bit 2 ECC_UNCORRECTED, bit 3 ECC_CORRECTED, bit 4 AXI_ERROR (SLVERR or DECERR), bit 5 SUB_ERROR (subordinate SLVERR).
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0x00000007
     - Same bits as IRQ_STATUS.
   * - 0x014
     - WDOG_BUDGET
     - RW
     - 4096
     - Watchdog budget in cycles.
   * - 0x018
     - AXI_TIMEOUT
     - RW
     - 1024
     - AXI response timeout in cycles.
   * - 0x020
     - FLOG_INFO
     - RO, W1C bit 0
     - 0
     - bit 0 VALID, bits 7:4 CAUSE, bits 11:8 SOURCE. Writing 1 to bit 0 clears every field of the log.
   * - 0x024
     - FLOG_ELEM
     - RO
     - 0
     - bits 9:0 faulting element (first element not acknowledged).
   * - 0x028
     - FLOG_ADDR_LO
     - RO
     - 0
     - tval bits 31:0.
   * - 0x02C
     - FLOG_ADDR_HI
     - RO
     - 0
     - tval bits 63:32.
   * - 0x030
     - FLOG_WRITTEN
     - RO
     - 0
     - Elements at or after FLOG_ELEM that may have been written, counted in fields for a segment access. Only transactions that reached the bus count: the active elements of a failing unit-stride transaction, of a failing single transfer that a timeout or a watchdog abort abandoned, and of every later transaction of the store whose address the manager took. A refused transaction never counts.
   * - 0x040 + 4k
     - ERRCNT[k]
     - RO, write clears
     - 0
     - Saturating 32-bit count per cause k: 0 illegal, 1 misaligned, 2 PMP, 3 address range, 4 ECC corrected, 5 ECC uncorrected, 6 SLVERR, 7 DECERR, 8 AXI timeout, 9 watchdog, 10 subordinate error (a cycle in which the subordinate port returns SLVERR on R or B). 6 SLVERR and 7 DECERR count each R beat and B response that carries it, except responses dropped in quarantine.
   * - 0x080
     - WCL_GATHER
     - RO, write clears
     - 0
     - Worst cycles from the issue handshake to the first cycle of the result message of an indexed load that accessed only the TCM and ended without a fault.
   * - 0x084
     - WCL_SCATTER
     - RO, write clears
     - 0
     - The same for indexed stores.
   * - 0x088
     - WCL_SUB
     - RO, write clears
     - 0
     - Worst cycles a subordinate beat waited for its bank slot.
   * - 0x08C
     - WCL_FAULT
     - RO, write clears
     - 0
     - Worst cycles from the later of becoming oldest and fault detection to the first cycle of the fault's result message. A double-bit error of a load with elements on AXI and an AXI fault of a segment load past its first segment are counted from their response, also while an earlier element still waits for its outcome, so the figure is never below the one Result bounds. An entry becomes oldest once every older result message has been taken.
   * - 0x0C0
     - CYCLE_LO
     - RO, write clears all
     - 0
     - Cycle counter bits 31:0. Reading it, FMA_BUSY_LO or RETIRED_LO captures the high halves of all three counters.
   * - 0x0C4
     - CYCLE_HI
     - RO
     - 0
     - Captured bits 63:32.
   * - 0x0C8
     - FMA_BUSY_LO
     - RO
     - 0
     - Cycles in which any FMA lane started an operation, bits 31:0.
   * - 0x0CC
     - FMA_BUSY_HI
     - RO
     - 0
     - Captured bits 63:32.
   * - 0x0D0
     - RETIRED_LO
     - RO
     - 0
     - Retired instructions, bits 31:0.
   * - 0x0D4
     - RETIRED_HI
     - RO
     - 0
     - Captured bits 63:32.

FLOG_INFO.SOURCE gives the reason of the logged fault: 1 illegal instruction,
2 misaligned, 3 PMP, 4 address at or above 2^40, 5 double-bit error, 6 SLVERR,
7 DECERR, 8 AXI timeout, 9 watchdog, 10 AXI access refused during quarantine.

The fault log holds the first exception reported on the result channel since it
was last cleared. ERRCNT entries count every event, including corrected ECC errors
that raise no exception.

Watchdog
~~~~~~~~

A counter runs while a memory instruction is the oldest in the window and can
still fault. When it reaches WDOG_BUDGET the instruction is aborted: address
generation stops, no further element is started, TCM writes already released
complete, and AXI transactions still open are abandoned as for a timeout. The
instruction ends with an access fault (tval 0) at the first element not performed,
or completes without an exception if every element was performed. The fault log
records that element and the number of elements at or after it that may have been
written, IRQ_STATUS.WATCHDOG is set and ERRCNT[9] counts. The abort ends within
WDOG_BUDGET + 32 cycles of the instruction becoming oldest, also when the AXI
target never responds. Nothing is retried, so no element is written twice. An
aborted fault-only-first load faults rather than trimming vl.

The watchdog stays armed while a memory instruction ends early after a response
fault, so an instruction whose early end does not drain is still ended at its
budget. When the fault ends the instruction in the cycle the budget runs out, the
fault's own report is given.

An aborted instruction ends at the first element not performed. When a fault of its
own (an address check fault, a double-bit error, SLVERR, DECERR or an AXI access
refused in quarantine) is found at that element or at an earlier one, before the
abort or while it drains, that fault ends the instruction. Its own source and tval
are reported, and the abort is neither counted in ERRCNT[9] nor flagged in
IRQ_STATUS.WATCHDOG. Otherwise the instruction ends as a watchdog abort, counted and
flagged as above. An AXI timeout at such an element is reported as the watchdog
abort, because the abort ends the transactions it abandons as timeouts.
