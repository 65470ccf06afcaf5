Reorder buffer (jc_rob)
=======================

jc_rob keeps every dispatched instruction of both harts in program order, commits up to
four of them a cycle, takes precise traps and interrupts, holds the machine-mode CSRs of
each hart and drives the commit trace. It also sequences FENCE, FENCE.I and SFENCE.VMA at
the head of a hart, holds interrupts off while an I/O load or an atomic is performed, and
pseudo-retires instructions of a hart in runahead.

Structure
---------

The ROB has 32 rows of four slots, 128 entries in all. Rename writes one row a cycle for one
hart, and the ROB ID of an instruction is its row and its slot (lane) in the row. The rows
of a hart form a list in program order. Each hart has a head row and a tail row, a row-link
table gives the next row of a list, and each row carries its hart and a 6-bit sequence
number. The sequence numbers order the rows of one hart, so that a mispredict can drop
every younger row in one cycle and the count of rows a hart holds is the difference of two
numbers. Rows that leave a list return to the free rows, and the lowest free row is offered
to rename.

.. list-table:: Storage
   :header-rows: 1

   * - State
     - Kept in
     - Content
   * - control bits of each slot
     - flops, 128 entries
     - valid, complete, exception, replay, INV, kind, FP-state use, dynamic rounding,
       destination written, FP destination, branch taken
   * - cause, trap-value source and fflags of each slot
     - flops, 128 entries
     - written at dispatch and by completions
   * - payload of each slot
     - one 1R1W RAM of 32 rows per hart
     - PC, instruction bits, RVC flag, rd, new and previous physical register, LQ and SQ
       index, predictor queue index and branch kind (117 bits a slot)
   * - branch targets
     - one 1R1W RAM of 128 entries of 64 bits
     - the whole target address, written by the branch unit at resolution, read when the
       branch commits
   * - oldest memory exception of each hart
     - flops
     - ROB ID, the trap value (virtual address) and the physical line from the LSU

Every copy of the payload RAM is written at dispatch and read at its hart's head row every
cycle, so both head rows are available in the cycle after the commit decision. The trap
value of a memory exception is kept only for the oldest such exception of each hart: a
newer completion replaces it only if it is older in program order, and a kill that reaches
it drops it.

A trap with cause 24 sends POISON_TRAP to jc_biu with the physical line that found the
error. For a load, store, LR or AMO, this is the line that the LSU gave with the completion
(``mem_cmp_line_i``): the poisoned word's line, or the PTE's line when its walk read a
poisoned PTE. It is kept with the oldest memory exception of the hart, so a younger access
never replaces it. For a fetch, it is the PTE's line that jc_fe keeps for the hart
(``fetch_fault_line_i``).

Commit pipeline
---------------

Commit is decided in cycle CM from flops only and leaves the unit in the following
cycles.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - CM
     - choice of the slots that leave each head row, trap and flush decision, CSR updates of
       commits (minstret, fflags, FS, CSR writes, MRET), row and list updates
   * - CM+1
     - payload of the head rows from the RAM, lanes packed, redirect PC, trap PC and trap value
       formed, branch target RAM read
   * - CM+2
     - commit lanes to rename, the LSU and the predictor, hart flush, trap entry written to the
       CSRs, register file and store queue reads for the trace
   * - CM+3
     - commit trace on ``trc_*``, with the read data that returns from jc_iq and the LSU

A hart commits only from its head row, in slot order, at most one row a cycle. The choice
takes the completed slots from the oldest one on, up to the hart's commit cap, until the
first slot that is not complete or needs an action at the head. The hart with priority
alternates every cycle and chooses first. The other hart takes what is left of the four
lanes. At most one branch commits a cycle (the predictor's commit port takes one), and
at most one flush is decided a cycle. A cap of zero or above four acts as four.

An instruction that acts at the head commits alone: a CSR instruction, MRET, WFI, FENCE,
FENCE.I and SFENCE.VMA. A trap, a replay and a runahead exit also use the whole hart for
the cycle. From the decision of a flush until the flush leaves in CM+2 the hart decides
nothing, and rows dispatched for it in that time are dropped by the flush.

Commit lanes are packed: the priority hart's slots come first, in slot order, then the
other hart's. A trap takes one lane and is the last lane of its hart.

Head operations
---------------

jc_ren dispatches CSR and SYS micro-ops to issue queue B. jc_iq issues such a micro-op
on the head port (``hx_*``) when ``head_id_o`` of its hart names it, no earlier than the
cycle after ``head_id_o`` first showed it, with the values of rs1 and rs2. The ROB marks it
complete. For a CSR instruction the ROB reads the CSR in that cycle E and returns the old
value on ``hx_wb_*`` in E+1, from a register; jc_iq puts it into the write slot of the port
that issued it, which no other operation uses in E+1. The new value waits in a per-hart
register and is written when the instruction commits. ECALL, EBREAK and SRET complete at
dispatch with their exception and still pass the head port when jc_iq issues them.

A CSR instruction that writes mstatus, frm or fcsr flushes its hart when it commits and
refetches the next instruction, so that no younger instruction used the old FP rounding
mode or FP state. The other CSR writes take effect at commit without a flush.

Traps
-----

The head slot traps when it completes with an exception, or when it needs the FP state while
mstatus.FS is Off, or uses the dynamic rounding mode while frm holds 5, 6 or 7 (both
illegal instruction). A replay mark from the LSU, or an INV completion outside runahead,
flushes the hart and refetches the instruction itself without a trap. The trap value is
zero for ECALL and interrupts, the PC for EBREAK, the instruction bits for illegal
instructions, and the virtual address from the LSU for memory exceptions. For a fetch fault it
is the PC plus the offset that jc_fe puts in the micro-op's instruction field (0, or 2 when only
the second half of a 32-bit instruction faulted), which is the address of the faulting part
that the jc_core interface document asks for.

.. list-table:: Precedence at the head slot
   :header-rows: 1

   * - Case
     - Outcome
   * - enabled interrupt pending and not held off
     - interrupt, before anything at the head
   * - replay mark, or INV outside runahead
     - refetch of the head instruction
   * - exception recorded at dispatch (fetch fault, illegal encoding, ECALL, EBREAK, a system
       instruction that the hart's mode forbids)
     - that exception
   * - FP state off or reserved dynamic rounding mode
     - illegal instruction, ahead of an exception from a unit
   * - exception from the LSU or the FP unit
     - that exception

A trap taken in S or U mode goes to S mode when its bit is set in medeleg (exceptions) or
mideleg (interrupts). Every other trap goes to M mode. The choice is made in CM from the
hart's mode and the cause. A trap flushes the hart in CM+2 and redirects it to the trap
vector of the mode that takes it, stvec or mtvec (base plus four times the cause for an
interrupt in vectored mode). In the same cycle that mode's registers are written:

.. list-table::
   :header-rows: 1

   * - Taken to
     - Updates
   * - M mode
     - mepc, mcause and mtval; mstatus.MPIE gets MIE, MIE becomes zero, MPP gets the old
       mode, and the hart enters M mode
   * - S mode
     - sepc, scause and stval; sstatus.SPIE gets SIE, SIE becomes zero, SPP gets the old
       mode, and the hart enters S mode

A redirect address that no PC can hold is turned into a PC as jc_ex does, so that fetching
from it faults. Such a PC has 10 in its top two bits and keeps address bits 38:0. Beside the
next PC of each hart the ROB keeps address bits 63:39, taken from the committed jump's
whole target (the branch target RAM), from the 64-bit mtvec, stvec, mepc or sepc of a
redirect, or from the PC itself. A trap at such a PC (the fetch fault, or an interrupt taken
while the hart is empty) reports the whole address as its trace PC, as mepc or sepc, and for
the fetch fault as the trap value. Because only committed jumps write these bits, a jump on a
wrong path never changes them. Page faults (causes 12, 13 and 15) and access faults reach the ROB from
jc_fe and the LSU like any other exception, with the virtual address as the trap value.

Interrupts
----------

mip.MEIP, MTIP and MSIP follow the inputs, registered once. mip.SEIP reads as the OR of its
software bit and ``irq_seip_i``, and CSRRS and CSRRC on mip start from the software bit only.
An interrupt of mip and mie that mideleg does not delegate is taken below M mode, and in M
mode when mstatus.MIE is set. A delegated one is taken in U mode, and in S mode when
sstatus.SIE is set, never in M mode. When both kinds could be taken, the non-delegated ones
win. Within a kind the order is MEI, MSI, MTI, SEI, SSI, STI. It is taken at the
head instruction, complete or not, with mepc pointing to it. When the hart holds no rows and
nothing of it is in the commit pipeline, it is taken at once with mepc set to the PC that the
hart will fetch next: the PC after its last commit, or the PC of its last redirect.

The choice in CM reads mip, mie and the enable bits of that cycle, so an interrupt is taken
only while it is pending and enabled at the boundary where it is taken. Its trap slot leaves
on the trace in CM+3. An input that falls after CM does not withdraw an interrupt already
decided, and a checker that compares the trace with the inputs must look at mip as it stood
three cycles before the trap slot.

Before the LSU sends an I/O load or jc_dc accepts an LR, SC or AMO, the LSU raises
``lsu_hold_req_i`` for the hart and waits for ``hold_ack_o``. The ROB grants the hold only if it
decides no interrupt for the hart in that cycle, and from then on takes no interrupt of the
hart until the hart commits or decides a trap or flush. The LSU lowers the request in the
cycle after the grant at the latest. So an interrupt either flushes the instruction before
it is performed or waits until it has committed.

An interrupt is also not taken while the hart's fence operation owns the caches or the
TLBs (see below), nor in a cycle in which ``ra_head_valid_o`` offers the hart to the
runahead controller, nor in runahead. The L1D clean of a FENCE.I takes as long as the write
back of every dirty line, which no fixed number of cycles bounds, so the jc_core interface
document counts its 100-cycle interrupt bound from the end of a cache or TLB step. The
testbench checks that bound (``IRQ_BOUND``) with every hold-off excluded.

MRET, WFI and fences
--------------------

MRET commits, sets MIE to MPIE and MPIE to one, moves the hart to the mode in MPP, sets MPP
to U, clears MPRV when that mode is not M, and flushes the hart to mepc. SRET does the same
with SIE, SPIE and SPP, always clears MPRV, and flushes the hart to sepc. The following
raise an illegal instruction exception at dispatch, decided from the hart's mode and
mstatus when the instruction is dispatched. Every change of either flushes the hart, so the
decision holds at commit.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Illegal in
   * - MRET
     - S and U mode
   * - SRET
     - U mode, and S mode with mstatus.TSR set
   * - WFI
     - U mode, and S mode with mstatus.TW set
   * - SFENCE.VMA
     - U mode, and S mode with mstatus.TVM set

WFI commits, flushes the hart to the next instruction and raises ``sleep_o`` of the hart
in the cycle after the flush. ``wfi_stop_o`` of the hart is high in the cycle of the flush
and while ``sleep_o`` is high. The front end must not fetch for the hart while
``wfi_stop_o`` is high, because a block fetched at the flush's redirect would otherwise be
dispatched into a sleeping hart. ``sleep_o`` falls when an interrupt is pending and enabled
in mie, whatever mstatus.MIE and mideleg say, and the hart then fetches the next instruction
or takes the interrupt. ``sleep_next_o`` gives the value that ``sleep_o`` takes in the next
cycle, so that jc_dc can register it for its MSHR share and still follow ``sleep_o`` cycle
for cycle.

FENCE (and FENCE.TSO), FENCE.I and SFENCE.VMA run one at a time on a sequencer shared by
both harts. Such an instruction waits at the head until its hart's ``drain_done_i`` is high
in its second cycle there or later, and only then claims the sequencer, so that a fence of one
hart never waits for the fills of the other hart's stores. The drain step below still checks
``drain_done_i`` and normally ends in its first cycle. The steps are:

.. list-table::
   :header-rows: 1

   * - Instruction
     - Steps, each waiting for its done signal
   * - FENCE
     - drain the hart's committed stores (``drain_req_o``)
   * - FENCE.I
     - drain, write back every dirty L1D line (``dc_clean_req_o``), invalidate the L1I
       (``ic_inval_req_o``)
   * - SFENCE.VMA
     - drain, fence the hart's TLB and walk-cache entries (``sfence_req_o`` with rs1, rs2
       and whether each is x0)
   * - CSR write of satp
     - drain, write satp, fence every TLB and walk-cache entry of the hart (``sfence_req_o``
       with both x0 flags set)

Then the instruction commits and flushes the hart to the next instruction. An interrupt may
take the hart while the stores drain or after the last step; the sequencer then drops the
operation. It cannot while a cache or TLB step is in progress.

A satp write changes satp when the drain ends, before the TLB step, so that no walk that
starts after the fence uses the old root. A younger instruction of the hart that walks in
the meantime fills the TLB with the new translation and is then flushed by the write's own
commit. From the satp change until the write commits the hart takes no interrupt, so that
satp never changes without its write committing.

Kills
-----

A mispredict (``brk_valid_i`` and ``brk_mispredict_i`` with ``res_rob_id_i``) invalidates the
slots after the branch in its row and frees every younger row of the hart in the same cycle,
and the branch's row becomes the tail. The branch itself completes in that cycle, so no slot
after it has committed. A resolution also records the branch's outcome and target for the
predictor. A hart flush (``flush_valid_o``) frees every row of the hart. A dispatch of the
flushed or truncated hart in the same cycle is dropped. A completion counts only if its row
is held by its hart, so a late completion of a killed instruction never marks a reused row.

Runahead
--------

While ``ra_mode_i`` of a hart is high, every completed slot of its head row pseudo-retires, at
up to the commit cap a cycle, in order, whatever its exception, kind or INV mark. The lanes
carry ``cm_ra_o``, free registers and LQ and SQ entries as usual, go to the predictor with
``cm_br_train_o`` low, change no CSR and never reach the trace. No trap, interrupt or head
action is taken. ``ra_head_valid_o`` reports a hart whose oldest instruction is a load that has
not completed, with no flush pending and no interrupt pending and enabled, together with its
ROB ID, PC, LQ index and renamed destination. The runahead controller must enter runahead (raise ``ra_mode_i``) only
in a cycle in which it sees ``ra_head_valid_o`` high, or in the next cycle. To leave, it raises
``ra_exit_req_i`` with the blocking load's PC on ``ra_exit_pc_i``. The ROB answers with a flush
of the hart to that PC, marked by ``flush_ra_exit_o``, and the controller keeps ``ra_mode_i`` high
until that flush. ``irq_pending_o`` tells it that an interrupt waits.

CSRs
----

Each hart has the CSRs below. hpmcounter3 to 31, the odd pmpcfg registers and the debug CSRs
are not implemented: an access to them raises an illegal instruction exception, as does an
access to any other address, an access from a mode below the CSR's (address bits 9:8), a write
to a read-only CSR, and a satp access in S mode while mstatus.TVM is set. cycle, time and
instret are accessible in S mode only when their mcounteren bit is set, and in U mode only
when both their mcounteren and scounteren bits are set. A write is an access with
CSRRW, or CSRRS or CSRRC with an rs1 field (or immediate) other than zero.

Writes of mstatus, sstatus, frm, fcsr, satp and the PMP CSRs flush the hart when they
commit, so that no younger instruction ran under the old mode, translation or PMP state.

.. list-table::
   :header-rows: 1

   * - CSR
     - Access
     - Reset
     - Behaviour
   * - fflags, frm, fcsr
     - RW
     - 0
     - illegal while FS is Off; writes set FS to Dirty; commits OR in the flags of FP
       operations
   * - cycle, time, instret
     - RO
     - \-
     - mcycle, the registered ``mtime_i``, minstret
   * - mstatus
     - RW
     - MPP=U, others 0
     - SIE, MIE, SPIE, MPIE, SPP, MPP, FS, MPRV, SUM, MXR, TVM, TW and TSR writable; a write
       of 2 to MPP leaves it unchanged; UXL and SXL read 2; SD is FS Dirty; the other fields
       read zero
   * - sstatus
     - RW
     - 0
     - the SIE, SPIE, SPP, FS, SUM, MXR, UXL and SD fields of mstatus
   * - sie, sip
     - RW
     - 0
     - the bits of mie and mip that mideleg delegates; only SSIP is writable in sip
   * - stvec
     - RW
     - 0
     - bit 1 reads zero
   * - scounteren
     - RW
     - 0
     - bits 0 to 2 (CY, TM, IR)
   * - sscratch, scause, stval
     - RW
     - 0
     - all bits kept
   * - sepc
     - RW
     - 0
     - bit 0 reads zero
   * - satp
     - RW
     - 0
     - MODE Bare (0) or Sv39 (8), 16-bit ASID, 44-bit PPN; a write with another MODE changes
       nothing; written through the fence sequencer, see `MRET, WFI and fences`_
   * - pmpcfg0, pmpcfg2, pmpaddr0 to 15
     - RW
     - 0
     - kept in jc_mmu, which applies their rules; read through ``pmp_rd_*``, written through
       ``pmp_wr_*`` when the instruction commits
   * - pmpcfg4 to 14 (even), pmpaddr16 to 63
     - RW, writes ignored
     - 0
     - read as zero
   * - misa
     - RW, writes ignored
     - 0x8000_0000_0014_112D
     - RV64 with A, C, D, F, I, M, S, U
   * - medeleg
     - RW
     - 0
     - bits 1 to 9, 12, 13, 15; bit 0 reads zero, because no fetch is ever misaligned with C
   * - mideleg
     - RW
     - 0
     - SSI, STI, SEI bits; delegated interrupts are not taken in M mode
   * - mie
     - RW
     - 0
     - SSIE, MSIE, STIE, MTIE, SEIE, MEIE
   * - mip
     - RW
     - 0
     - SSIP, STIP and SEIP software bits writable, see `Interrupts`_
   * - mtvec
     - RW
     - 0
     - bit 1 reads zero, so the modes are direct and vectored
   * - mcounteren
     - RW
     - 0
     - bits 0 to 2 (CY, TM, IR)
   * - mcountinhibit
     - RW
     - 0
     - bits 0 (CY) and 2 (IR); a set bit stops mcycle or minstret
   * - mscratch, mcause, mtval
     - RW
     - 0
     - all bits kept
   * - menvcfg, senvcfg
     - RW, writes ignored
     - 0
     - read as zero
   * - mepc
     - RW
     - 0
     - bit 0 reads zero
   * - mcycle, minstret
     - RW
     - 0
     - count cycles and commits of the hart; a write wins over the count of its cycle
   * - mhpmcounter3 to 31, mhpmevent3 to 31
     - RW, writes ignored
     - 0
     - read as zero
   * - mvendorid, marchid, mimpid, mconfigptr, mhartid
     - RO
     - \-
     - zero, zero, zero, zero, ``hart_id_base_i`` plus the hart number

FS becomes Dirty when an instruction that writes an FP register or raises an FP flag
commits. ECALL raises cause 8 plus the privilege mode (11 in M mode).

Commit trace
------------

The trace follows the jc_core interface document, section "Commit trace". A commit lane that
writes a register sends the physical register on ``rf_rd_*`` to jc_iq in CM+2, and jc_iq returns
its value on ``rf_rd_data_i`` in CM+3 from a register. A lane that commits a store, AMO or SC
sends its SQ index on ``sq_lk_*`` to the LSU in CM+2. The LSU returns in CM+3 whether the
instruction performs a store (clear for a failed SC), its virtual address, byte mask and data in
the trace format. Both reads happen before rename or the LSU can reuse the register or the SQ
entry, because those are freed by the commit lanes of CM+2 at the earliest. The lanes of the
trace are registered in CM+3. The register and store values are the registered read data of
jc_iq and the LSU, passed through with only the lane's write enable or store flag gating them,
so every ``trc_*`` output comes from a flop and an AND gate at most.

``trc_fflags_o`` is formed in CM, where fflags is updated. Each slot of an F or D instruction
(marked at allocation, as for the FS check) takes the hart's fflags before the cycle ORed with
the flags of its own slot and of the hart's earlier slots that leave in the same cycle. A
write of fflags or fcsr commits alone, so no FP slot meets it in one cycle. The value travels
with the lane through CM+1 and CM+2 and is registered with the other trace fields in CM+3.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - dispatch and flush or mispredict of the same hart
     - the dispatch is dropped
   * - completion of a slot and dispatch into its row
     - the dispatch wins, the row starts afresh
   * - commit of a hart's head row and a mispredict of that hart
     - both; the mispredicted branch is not complete yet, so nothing after it commits
   * - exceptions from both memory ports for one hart
     - the older in program order is recorded
   * - flushes wanted by both harts
     - the priority hart flushes, the other waits
   * - fences of both harts
     - one at a time
   * - hold request and interrupt decision of the same hart
     - the interrupt; the hold is not granted
   * - WFI flush and an interrupt pending and enabled in mie (mip as registered) in that cycle
     - the hart does not sleep, and ``wfi_stop_o`` is still high in the flush cycle
   * - runahead exit request and a pending flush of the hart
     - the exit waits for the flush

Ports
-----

``NUM_HARTS`` is 2 for smt2 and 1 for st1; H is ``NUM_HARTS``. Widths name the constants of
``jc_params.vh``, ``jc_isa.vh`` and ``jc_uop.vh``. Lane or slot s of a vector sits at
``[W*s+W-1:W*s]``, hart h at ``[W*h+W-1:W*h]``.

.. list-table:: Clock, reset, configuration, interrupts
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
     - Timing
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, active-low asynchronous reset
     -
   * - ``boot_addr_i``
     - in
     - H*40
     - boot address, the next PC of each hart after reset
     - stable
   * - ``hart_id_base_i``
     - in
     - 64
     - mhartid of hart 0, registered before use
     - stable
   * - ``irq_mtip_i``, ``irq_msip_i``, ``irq_meip_i``, ``irq_seip_i``
     - in
     - H
     - interrupt lines
     - level, registered once
   * - ``mtime_i``
     - in
     - 64
     - platform timer
     - registered once
   * - ``cap_commit_i``
     - in
     - H*3
     - commit cap of each hart (0 or above 4 acts as 4)
     - used in CM

.. list-table:: Rename
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
     - Timing
   * - ``rob_row_valid_o``, ``rob_row_o``
     - out
     - 1, 5
     - a free row is offered, and which
     - from flops
   * - ``rob_used_o``
     - out
     - H*6
     - rows each hart holds, counting a dispatch from the next cycle
     - from flops
   * - ``ds_rob_alloc_i``, ``ds_hart_i``, ``ds_rob_row_i``
     - in
     - 1, 1, 5
     - a row is dispatched for a hart; the row must be the offered one
     - DS
   * - ``ds_valid_i``, ``ds_uop_i``
     - in
     - 4, 4*DU_W
     - lanes and their decoded micro-ops
     - DS
   * - ``ds_pdst_we_i``, ``ds_pdst_i``, ``ds_pdst_old_i``
     - in
     - 4, 4*8, 4*8
     - renamed destination, its register and the previous mapping
     - DS
   * - ``ds_done_i``, ``ds_inv_i``
     - in
     - 4, 4
     - the lane completes at dispatch, and completes INV
     - DS
   * - ``ds_lq_i``, ``ds_lq_idx_i``, ``ds_sq_i``, ``ds_sq_idx_i``
     - in
     - 4, 4*5, 4, 4*5
     - LQ and SQ entries of the lanes
     - DS

.. list-table:: Completions and branch resolution
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
     - Timing
   * - ``ex_cmp_valid_i``, ``ex_cmp_hart_i``, ``ex_cmp_rob_id_i``
     - in
     - 4, 4, 4*7
     - completions of jc_ex ports P0 to P3 (``pN_cmp_valid_o``, ``pN_hart_o``,
       ``pN_rob_id_o``)
     - W
   * - ``mem_cmp_valid_i``, ``mem_cmp_hart_i``, ``mem_cmp_rob_id_i``
     - in
     - 2, 2, 2*7
     - completions of the LSU
     - W
   * - ``mem_cmp_exc_i``, ``mem_cmp_cause_i``, ``mem_cmp_tval_i``
     - in
     - 2, 2*6, 2*64
     - exception, cause and virtual address
     - W
   * - ``mem_cmp_line_i``
     - in
     - 2*34
     - physical line of the access, or of the PTE whose walk failed (read only for a cause
       24)
     - W
   * - ``mem_cmp_inv_i``, ``mem_cmp_replay_i``
     - in
     - 2, 2
     - completes INV; marks a replay (also for a load that completed earlier)
     - W
   * - ``fp_cmp_valid_i``, ``fp_cmp_hart_i``, ``fp_cmp_rob_id_i``
     - in
     - 2, 2, 2*7
     - completions of jc_fp (port 0 ``p6_fp``, port 1 ``p6_int``)
     - W
   * - ``fp_cmp_exc_i``, ``fp_cmp_fflags_i``
     - in
     - 2, 2*5
     - illegal instruction (``pfx_illegal_o``), flags
     - W
   * - ``iq_inv_valid_i``, ``iq_inv_hart_i``, ``iq_inv_rob_id_i``
     - in
     - 2, 2, 2*7
     - micro-ops that leave an integer or memory queue INV in runahead
     - any cycle
   * - ``fq_inv_valid_i``, ``fq_inv_hart_i``, ``fq_inv_rob_id_i``
     - in
     - 1, 1, 7
     - a micro-op that leaves the FP queue INV in runahead
     - any cycle
   * - ``brk_valid_i``, ``brk_mispredict_i``
     - in
     - 1, 1
     - kill bus: a branch resolved, it mispredicted
     - W of the branch
   * - ``res_hart_i``, ``res_rob_id_i``, ``res_taken_i``, ``res_address_i``
     - in
     - 1, 7, 1, 64
     - the resolved branch and its whole target address (jc_ex ``res_*``)
     - with ``brk_valid_i``

.. list-table:: Head operations
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
     - Timing
   * - ``head_valid_o``, ``head_id_o``
     - out
     - H, H*7
     - the hart's oldest instruction, low while a flush of the hart is pending
     - from flops
   * - ``hx_valid_i``, ``hx_hart_i``, ``hx_rob_id_i``
     - in
     - 1, 1, 7
     - a CSR or SYS micro-op issued at the head
     - E
   * - ``hx_rd_we_i``, ``hx_prd_i``, ``hx_rs1_i``, ``hx_rs2_i``
     - in
     - 1, 8, 64, 64
     - its destination and operand values
     - E
   * - ``hx_wb_valid_o``, ``hx_wb_prd_o``, ``hx_wb_data_o``, ``hx_wb_inv_o``
     - out
     - 1, 8, 64, 1
     - write-back of the old CSR value (zero for SYS and illegal accesses)
     - E+1, from flops

.. list-table:: Flush and commit lanes
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
     - Timing
   * - ``flush_valid_o``, ``flush_hart_o``, ``flush_pc_o``
     - out
     - 1, 1, PC_W
     - hart flush of the kill bus and its redirect
     - CM+2, from flops
   * - ``flush_ra_exit_o``
     - out
     - 1
     - the flush ends runahead (drives ``ra_exit_i`` of rename)
     - with the flush
   * - ``cm_valid_o``, ``cm_hart_o``, ``cm_ra_o``
     - out
     - 4, 4, 4
     - a lane commits or pseudo-retires, its hart, pseudo-retirement
     - CM+2
   * - ``cm_pdst_we_o``, ``cm_fp_o``, ``cm_rd_o``, ``cm_pdst_o``, ``cm_pdst_old_o``
     - out
     - 4, 4, 4*5, 4*8, 4*8
     - rename commit bus (``cm_valid_i`` of rename is ``cm_pdst_we_o``)
     - CM+2
   * - ``cm_lq_o``, ``cm_lq_idx_o``, ``cm_sq_o``, ``cm_sq_idx_o``
     - out
     - 4, 4*5, 4, 4*5
     - LQ entry to free, SQ entry committed (or pseudo-retired with ``cm_ra_o``)
     - CM+2
   * - ``cm_br_valid_o``, ``cm_br_hart_o``, ``cm_br_bpq_o``
     - out
     - 1, 1, 6
     - predictor commit port: a branch commits or pseudo-retires
     - CM+2
   * - ``cm_br_taken_o``, ``cm_br_target_o``, ``cm_br_kind_o``, ``cm_br_train_o``
     - out
     - 1, PC_W, 2, 1
     - outcome, target, kind (cond, jump, call, ret), train (low in runahead)
     - CM+2

.. list-table:: Trace reads and trace
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
     - Timing
   * - ``rf_rd_valid_o``, ``rf_rd_fp_o``, ``rf_rd_preg_o``
     - out
     - 4, 4, 4*8
     - read of a committed destination register in the integer or FP file
     - CM+2
   * - ``rf_rd_data_i``
     - in
     - 4*64
     - its value
     - CM+3
   * - ``sq_lk_valid_o``, ``sq_lk_idx_o``
     - out
     - 4, 4*5
     - lookup of a committed store's SQ entry
     - CM+2
   * - ``sq_lk_store_i``, ``sq_lk_addr_i``, ``sq_lk_mask_i``, ``sq_lk_data_i``
     - in
     - 4, 4*64, 4*8, 4*64
     - the entry performs a store, its address, mask and data
     - CM+3
   * - ``trc_*``
     - out
     - as the core's trace ports
     - commit trace
     - CM+3

.. list-table:: Hold, fences, hart state and runahead
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
     - Timing
   * - ``lsu_hold_req_i``, ``hold_ack_o``
     - in, out
     - H, H
     - hold of interrupts for an I/O load or atomic at the head
     - level; grant from a flop
   * - ``drain_req_o``, ``drain_done_i``
     - out, in
     - H, H
     - drain the hart's committed stores; no committed store of the hart is left, and none
       waits in an MSHR for its fill
     - level
   * - ``dc_clean_req_o``, ``dc_clean_hart_o``, ``dc_clean_done_i``
     - out, out, in
     - 1, 1, 1
     - write back every dirty L1D line for the FENCE.I of that hart; done pulse
     - request level until done
   * - ``ic_inval_req_o``, ``ic_inval_done_i``
     - out, in
     - 1, 1
     - invalidate the L1I and drop its fills in flight; done pulse
     - request level until done
   * - ``sfence_req_o``, ``sfence_hart_o``, ``sfence_done_i``
     - out, out, in
     - 1, 1, 1
     - fence the hart's translations; done pulse
     - request level until done
   * - ``sfence_vaddr_o``, ``sfence_asid_o``, ``sfence_all_addr_o``, ``sfence_all_asid_o``
     - out
     - 64, 16, 1, 1
     - rs1 and rs2 values, rs1 is x0, rs2 is x0
     - with the request
   * - ``sleep_o``
     - out
     - H
     - the hart waits in WFI
     - from flops
   * - ``sleep_next_o``
     - out
     - H
     - ``sleep_o`` of the next cycle
     - from flops, through the WFI flush and the pending interrupts
   * - ``wfi_stop_o``
     - out
     - H
     - do not fetch for the hart; the WFI flush or ``sleep_o``
     - from flops, through one OR
   * - ``frm_o``
     - out
     - H*3
     - rounding mode for jc_fp
     - from flops
   * - ``csr_priv_o``, ``csr_mprv_o``, ``csr_mpp_o``
     - out
     - H*2, H, H*2
     - privilege of each hart, mstatus.MPRV and mstatus.MPP, for jc_mmu and jc_fe
     - from flops
   * - ``csr_sum_o``, ``csr_mxr_o``, ``csr_satp_sv39_o``, ``csr_satp_asid_o``, ``csr_satp_ppn_o``
     - out
     - H, H, H, H*16, H*44
     - mstatus.SUM and MXR and satp
     - from flops
   * - ``pmp_wr_valid_o``, ``pmp_wr_hart_o``, ``pmp_wr_addr_o``, ``pmp_wr_data_o``
     - out
     - 1, 1, 12, 64
     - PMP CSR write for jc_mmu, when the CSR instruction commits (CM)
     - from the commit choice
   * - ``pmp_rd_hart_o``, ``pmp_rd_addr_o``
     - out
     - 1, 12
     - PMP CSR read address for jc_mmu, the hart and CSR of ``hx_valid_i``
     - from ``hx_hart_i`` and the payload RAM
   * - ``pmp_rd_data_i``
     - in
     - 64
     - PMP CSR value from jc_mmu, in the same cycle
     - combinational from ``pmp_rd_*``
   * - ``err_evt_valid_o``, ``err_evt_code_o``, ``err_evt_array_o``, ``err_evt_hart_o``,
       ``err_evt_addr_o``
     - out
     - 1, 4, 3, 1, 40
     - a trap with cause 24 was taken: event POISON_TRAP of array L1D data, with the hart and
       the physical line that found the error, for jc_biu's error source 3
     - from flops, the cycle after the trap
   * - ``fetch_fault_line_i``
     - in
     - H*34
     - line of the PTE that failed each hart's last fetch walk, from jc_fe
     - level
   * - ``ra_mode_i``, ``ra_exit_req_i``, ``ra_exit_pc_i``
     - in
     - H, H, H*PC_W
     - runahead mode, exit request, restart PC
     - level
   * - ``ra_head_valid_o``, ``ra_head_id_o``, ``ra_head_pc_o``, ``ra_head_lq_o``
     - out
     - H, H*7, H*PC_W, H*5
     - oldest instruction is a waiting load, its ROB ID, PC and LQ index
     - from flops and the payload RAM
   * - ``ra_head_dst_we_o``, ``ra_head_dst_fp_o``, ``ra_head_dst_preg_o``
     - out
     - H, H, H*8
     - the load's renamed destination, to be marked INV at entry
     - with ``ra_head_valid_o``
   * - ``irq_pending_o``
     - out
     - H
     - an interrupt is pending and enabled
     - from flops

Requirements on the neighbours
------------------------------

* jc_ren offers nothing but what it dispatches: ``ds_rob_row_i`` is the offered row, and
  ``cm_valid_i`` of rename is ``cm_pdst_we_o``. The ROB does not apply the row cap; rename does,
  with ``rob_used_o``.
* jc_iq issues CSR and SYS micro-ops only on the head port, puts ``hx_wb_*`` into a free write
  slot in E+1, and provides four trace read ports into the integer and FP register files with
  the data registered one cycle after the request. A micro-op that leaves a queue INV in runahead
  completes on ``iq_inv_*`` or ``fq_inv_*``.
* The LSU completes loads, stores and atomics on two ports, performs an I/O load, LR, SC or AMO
  only after ``hold_ack_o``, answers store lookups for the trace, and keeps ``drain_done_i`` high
  only when no committed store of the hart waits.
* jc_bp takes the branch commit port as it is. jc_fp takes ``frm_o``, raises no exception but
  the illegal instruction exception, and never completes INV, because an INV micro-op of the
  FP queue completes on ``fq_inv_*`` and never reaches jc_fp.
* jc_fe stops fetching a hart while ``wfi_stop_o`` is high, and takes ``flush_pc_o``.
* jc_ra raises ``ra_mode_i`` in a cycle where it sees ``ra_head_valid_o`` or in the next, keeps it
  until the exit flush, and drives ``ra_exit_i`` of rename and ``ra_restore_i`` of the predictor
  from ``flush_valid_o`` with ``flush_ra_exit_o``.

Verification
------------

``make test-jc_rob`` runs the unit testbench with one and two harts together, on Verilator and
on the simulator, with seeds 1 and 2 and from random register contents. The testbench plays
rename, jc_ex, jc_fp, the LSU, jc_iq, the fence units and the runahead controller. It generates
random instruction streams of both harts with wrong paths after mispredicted branches,
completes them out of order after random delays, injects unit exceptions and replay marks,
raises interrupt lines at random times, and performs I/O loads and atomics only after the hold
is granted. An architectural model of each hart, written from the RISC-V privileged and
unprivileged specifications and this page, checks every commit lane and every trace slot: program
order, every instruction once, no killed instruction, commit cap and width, alternating priority,
one branch a cycle, register and store values, trap causes, values and vectors, CSR read values
and the redirect of every flush. It fails if an I/O load or atomic that was performed is flushed
by anything but its own exception, if an enabled interrupt waits for more than 100 cycles while
nothing holds it off,
if a hart makes no progress, if a sleeping hart does not wake within 16 cycles of an enabled
pending interrupt, if ``wfi_stop_o`` differs from ``sleep_o`` outside the cycle of a WFI flush
or is low in that cycle, or if a listed feature was never exercised. The checker
``jc_rob_checker`` is bound to the unit and asserts the row bookkeeping, the hold, the head
port, the caps and the fence handshakes.

Besides random traffic the testbench plays short directed sequences with interrupts enabled: an
I/O load or atomic whose hold request races a rising interrupt line; a fence whose cache or TLB
step meets a rising line; a few plain instructions after which the front end stalls, so that an
interrupt finds the hart empty and its ``mepc`` comes from the last commit; FP instructions with
``mstatus.FS`` off; WFI; and a drop to S or U mode by MRET after medeleg, mideleg, stvec and the
counter enables are written, followed by a CSR access, a counter read and SRET or ECALL in that
mode. Some JALR instructions jump to an address that no PC can hold, and the next instruction
then faults there; the model expects the whole address as the trap PC, mepc and mtval. The
model also checks the PMP CSR writes on ``pmp_wr_*`` against committed values, answers
``pmp_rd_*`` from what was written, and compares the mode, MPRV, MPP, SUM, MXR and satp
outputs with its own state at every commit. Instructions of these sequences that a flush kills are fetched again.
One phase raises the rate of memory exceptions so that an older one often completes after a
younger one. A memory exception with cause 24 carries a random physical line, three in ten of
the fetch faults that would be page faults take cause 24, and ``fetch_fault_line_i`` holds a
random line per hart. Every
POISON_TRAP event on ``err_evt_*`` must name the trap's hart and the completion's line, or the
hart's fetch line for a fetch. The report counts each of these, and the run fails if any count
is zero.

Measured on the shared build host (8 cores, load average 11 to 20 from other work):

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make lint UNITS=jc_rob HARTED_UNITS=jc_rob``
     - passed, Verilator ``-Wall`` and slang, one and two harts
   * - ``make elab UNITS=jc_rob HARTED_UNITS=jc_rob``
     - passed, no warnings
   * - ``make test-jc_rob``
     - passed; 76 s to 94 s wall time, of which the Verilator C++ build (``-O0``, four jobs)
       takes 57 s to 72 s, each Verilator seed 6 s and each simulator seed 5 s
   * - simulator seeds 3 to 34 at 12000 cycles, 3 to 32 at 20000 cycles
     - all passed, measured before the S and U modes and the whole trap address were added,
       and not run again since
   * - ``make test-jc_rob ROB_SEEDS="1 2 3"`` with the S and U modes and the whole trap address
     - passed on Verilator and the simulator

For the S and U modes and the whole trap address, three more one-line changes were run on
Verilator with seed 1 or seeds 1 and 2: no counter-enable check, no delegation to S mode, and
the marker PC reported instead of the whole address. All three are caught.

To check that the testbench finds faults, 24 one-line changes to the RTL were each run on the
simulator with seed 1 (priority encoding of the interrupts, trap vector offset, truncation age,
oldest memory exception age, the hold grant against a flush decided in the same cycle, FP flag
capture, the next PC after a compressed instruction, MPIE and MIE on trap entry and MRET, one
branch a cycle, the fence step order, store trace valid, the wake from WFI, the ``minstret``
increment, CSR side effects in runahead, ``rd`` write enable on the trace, the priority
alternation, pseudo-retirement on the trace, the kill of the branch's own slot, ``misa``, the
``mtval`` of an illegal instruction, and the interrupt block during a hold and during a fence
lock). All 24 are caught.
