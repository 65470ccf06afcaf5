Memory management unit (jc_mmu)
===============================

jc_mmu translates the virtual addresses of loads and stores, walks the Sv39 page tables for
both L1 TLBs, and checks PMA and PMP on every physical address. It holds the 32-entry DTLB
with one read port per memory pipe, the 1,024-entry 4-way L2 TLB, two page-table walkers
with a 16-entry walk cache, the PMP registers of every hart and the table of requesters that
wait for a walk. The ITLB is the same L1 TLB module (jc_mmu_tlb) with one read port, placed
inside jc_fe, and jc_mmu fills it and checks PMP for it.

Every entry of the L1 TLBs, the L2 TLB and the walk cache carries the hart ID, the ASID and
the global bit, so a hart never hits another hart's entry, and an SFENCE.VMA touches the
entries of its own hart only. The core never writes a PTE (Svade).

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - EX
     - jc_lsu presents the page of the base register, the final address, the access size and
       the requester's ROB ID, hart and branch mask. The DTLB compares every entry with the
       page, selects the hit and checks its permissions, all in parallel with the address add
       in jc_lsu.
   * - TG
     - The registered DTLB result is joined with the page offset of the final address. PMA
       and PMP are checked on the physical address, and the result is returned. A miss is
       handed to the waiter table in the same cycle.
   * - L2 issue
     - The waiter table picks one waiting requester a cycle, round robin, and reads its set
       in the L2 TLB. The hart's ASID and satp root are captured with the request.
   * - L2 result
     - The four ways are compared. A hit fills the DTLB or the ITLB. A miss joins a walk of
       the same hart, ASID and page, starts an idle walker from the walk cache or from satp,
       or waits for a walker.
   * - Walk
     - Each level checks the PTE address against PMA and PMP (one shared checker), reads the
       PTE through jc_dc's third port and checks it. A non-leaf PTE is put into the walk
       cache. A leaf fills the L2 TLB and the L1 TLBs that still want it, all in one cycle.
   * - Answer
     - Waiters of the walk are answered one a cycle, at the earliest in the cycle after the
       fill, so that a replay hits.

A load or store whose final address lies in another page than its base register gets
``dtlb_cross_o`` set. Its result then describes the base page, no waiter is taken for it,
and jc_lsu replays it with the computed page.

Translation
-----------

Translation is on for an access when satp.MODE of its hart is Sv39 and the privilege of
the access is S or U. Fetches use the current privilege, and loads and stores use MPP when
the hart is in M mode with MPRV set. Otherwise the access is bare: the physical address is
the address itself, and an address with bit 40 set (any bit above 39 of the 64-bit address)
raises an access fault.

Addresses enter as 41-bit values in the form of a PC. jc_lsu turns a 64-bit address into
this form as jc_ex does for branch targets: a 64-bit address that is not the sign extension
of its low 41 bits becomes bits 38:0 with bits 40:39 set to 2'b10. Under Sv39 an address
whose bits 40:39 differ from bit 38 raises a page fault.

The walk follows the RISC-V privileged specification, section "Virtual Address Translation
Process", with these outcomes:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Condition
     - Outcome
   * - PTE address in the I/O region, above bit 39 (table PPN wider than 28 bits), denied
       by PMP (read, privilege S), or the PTE read ends with a bus error
     - Access fault of the access type
   * - The PTE read finds an uncorrectable error in a dirty L1D line (``ptw_rsp_poison_i``)
     - Cause 24 for every access type
   * - V clear, W set with R clear, or any of bits 63:54 set
     - Page fault
   * - Non-leaf PTE at level 0, or a non-leaf PTE with D, A or U set
     - Page fault
   * - Leaf at level 1 or 2 with a misaligned PPN
     - Page fault
   * - Leaf that passes these checks
     - Filled into the TLBs, also with A or D clear and with a PPN wider than 28 bits

The permission check runs on every L1 TLB hit. A fetch needs X, a load R (or X with
mstatus.MXR), a store or AMO W. U mode needs U set. S mode needs U clear, except for loads
and stores with mstatus.SUM set. A clear, or D clear on a store, raises a page fault. A leaf
whose PPN sets a bit above 39 is kept with a flag and raises an access fault once the
permission check has passed, so a page fault takes precedence, as the specification's order
of steps requires. Causes are 12, 13 and 15 for page faults and 1, 5 and 7 for access faults.

A poisoned PTE is never used. The walk ends at once, fills nothing and answers every
requester that waits on it with cause 24, the cause a load takes when it consumes a poisoned
word, whether the requester is a load, a store, an AMO or a fetch. jc_lsu and jc_fe pass the
cause on unchanged, so the access traps with cause 24 at commit, tval holds its virtual
address (for a fetch, the address of the instruction part whose walk failed), and the trap
logs POISON_TRAP as a poisoned load does. The address of that record is the physical line
of the PTE, the access that found the error. Each waiting requester keeps the line of the
PTE that ended its walk with a fault, and the answer carries it (``dans_line_o`` to jc_lsu,
``itw_rsp_line_o`` to jc_fe), so every access brings the line of its own walk to its trap.

PMA and PMP
-----------

Physical addresses below 0x8000_0000 are I/O. Loads and stores report the I/O attribute on
``dtlb_io_o``, a fetch from I/O fails on ``fe_pmp_ok_o``, and a walk never reads a PTE
there. The rest is cacheable memory.

Each hart has 16 PMP entries with OFF, TOR, NA4 and NAPOT at a granularity of 4 bytes. The
lowest-numbered entry that matches any byte of an access decides, and it must match every
byte. A locked entry also applies to M mode and ignores writes to its configuration and
address, and a locked TOR entry also protects the address register below it. An access that
no entry matches is allowed in M mode and denied in S and U mode. The checks are:

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Access
     - Privilege
     - Where
   * - Load, store, AMO
     - data privilege
     - TG, on the 4 or 8 bytes of the access
   * - Fetch
     - current privilege
     - ``fe_pmp_ok_o``, one bit per 4-byte word of a 16-byte block
   * - PTE read
     - S
     - Before each read, on 8 bytes

The registers are written through ``pmp_wr_*`` and read back combinationally through
``pmp_rd_*``. pmpcfg0 holds entries 0 to 7 and pmpcfg2 entries 8 to 15. A write clears the
reserved bits 6:5 of each configuration byte and clears W when R is clear. pmpaddr keeps
bits 37:0 (physical address bits 39:2), and higher bits read as zero. Any other address
reads as zero and ignores writes. Reset turns every entry off. Software must execute
SFENCE.VMA with rs1 and rs2 zero after changing PMP, as the specification requires, and
jc_mmu relies on that for the walks in flight.

Walks, kills and answers
------------------------

The waiter table has eight data slots and one fetch slot per hart. A data slot holds the
requester's hart, ROB ID, branch mask and access type. A data slot that is answered RETRY
after a fill stays taken (parked) until its requester replays, as described below. Both
kills apply to the slots in the cycle they arrive: a mispredict kills the slots whose mask
has the tag, a correctly predicted branch clears the tag from every mask, and a hart flush
frees the hart's data and fetch slots. ``itw_cancel_i`` frees a fetch slot. A killed
requester is never answered, but its walk is never cancelled: it completes, fills the L2 TLB
and, when data requesters asked for it, the DTLB, and answers only the requesters still
waiting.

.. list-table:: Answers on dans_kind_o
   :header-rows: 1
   :widths: 16 84

   * - Kind
     - Meaning
   * - 0 RETRY
     - The translation is in the DTLB and stays there until the replay (or the walk was
       stale). Replay the access.
   * - 1 FAULT
     - The walk ended in a fault. ``dans_cause_o`` holds 5, 7, 13, 15 or 24.
   * - 2 INV
     - The hart is in runahead and the walk needed a line that is not in the L1D. The access
       completes INV.

A requester that misses the L2 TLB joins a walk in flight of the same hart, ASID and
4 KiB page, unless that walk is stale. Pages of one superpage can walk at once and fill the
same translation twice, and the L1 TLB then replaces the older entry.

A RETRY answer promises that the replay finds its translation. When a fill answers a data
requester, the requester's slot records the DTLB entry that the fill wrote, and that entry is
pinned: no later fill takes it as its victim. After the answer the slot is parked. It is freed
when a lookup with the requester's hart and ROB ID reaches TG without ``dtlb_cross_o``, or when
the requester is killed. Every access that jc_lsu receives a RETRY for must therefore replay
or be killed on the kill bus, and until then it holds its slot. Several slots can pin one
entry.

The L1 TLB also pins the last entry that it filled for each hart, until a lookup of that hart
hits it. In the ITLB this entry belongs to the fetch that waits for it, because jc_mmu fills
the ITLB from a walk only while a fetch of that walk still waits. A walk whose fetch was
cancelled fills the L2 TLB, and the DTLB when data requesters joined it.

A fill picks its victim in this order: an entry that the same lookup could hit, a free entry,
an entry neither pinned nor recently used, an entry not pinned. At most ten entries are
pinned (eight slots and two harts), so the last choice always exists. An overlapping fill
replaces its entry in place and so keeps the pin. A fence or a parity error still removes a
pinned entry. The hart is flushed with every fence, and a parity error costs its access one
more answer. A PTE changed without the fence that the specification requires can give an
overlapping fill of another page size, and the replay may then miss again.

Translation generations
-----------------------

jc_rob drives ``sfence_*`` when an SFENCE.VMA or a satp write reaches the ROB head, after
the hart's stores have drained and in a cycle in which no translation of the hart is
requested (the hart is flushed). A satp write is sent as a fence of the hart with neither an
address nor an ASID. The satp inputs may change in that cycle or before it. Each fence ends
the hart's translation generation: every walk of the hart in flight is marked stale, and a
stale walk fills nothing and answers RETRY. An L2 TLB result of the hart in the cycle of the
fence is discarded and looked up again, and a read of the L2 TLB in that cycle already sees
the fence. A fill of a hart is also dropped in the cycle of its fence.

.. list-table:: What an SFENCE.VMA of hart h invalidates
   :header-rows: 1
   :widths: 20 28 26 26

   * - Operands
     - L1 TLBs
     - L2 TLB
     - Walk cache
   * - none
     - every entry of h
     - every entry of h
     - every entry of h
   * - ASID
     - non-global entries of h with the ASID
     - non-global entries of h
     - non-global entries of h with the ASID
   * - address
     - entries of h that map the address
     - entries of h in the address's set and every superpage entry of h
     - every entry of h
   * - address and ASID
     - non-global entries of h with the ASID that map the address
     - non-global entries of h in the address's set and non-global superpage entries of h
     - non-global entries of h with the ASID

The L2 TLB and the walk cache invalidate more than the fence names, which the specification
allows. Global entries are kept whenever an ASID is given.

Runahead
--------

A hart in runahead (``ra_active_i``) waits for a walk only while its PTE reads hit the L1D.
A PTE read of a walk whose hart is in runahead and that has no waiting fetch goes out with
``ptw_req_nomiss_o`` set. jc_dc answers it with ``ptw_rsp_miss_i`` instead of starting a
miss. The walker then answers every data requester of the walk with INV and sends the read
again without the flag, so the walk goes on and fills the TLBs. A data requester of a
runahead hart that joins a walk that has already met such a miss is answered INV at once.
``ptw_req_ra_o`` marks reads made only for a hart in runahead, so that jc_dc counts their
bus errors as runahead drops. The flags are decided when a read is first presented and held
until it is taken.

Errors
------

Every L1 TLB entry and every L2 TLB entry carries one even parity bit over the whole entry.
A lookup that matches an entry with a parity error invalidates the entry and reports a miss,
so the access is served again from the L2 TLB or by a walk. jc_mmu reports a DTLB or L2 TLB
parity error on ``err_evt_*`` as REFETCHED with the virtual page address (bits 38:12) and
the hart. The L2 TLB, DTLB port 0 and DTLB port 1 are three sources of events, and one event
is reported a cycle. Events found in one cycle go out in that order, one a cycle, and an event
that is not reported in its cycle waits in a register of its source. Waiting events go out
before new ones. A bad entry that both DTLB ports find in one cycle is one error and is
reported once, by the lower port that does not hold it (see below).

A source whose register still holds an event cannot record another, and its next error is
held instead. The bad entry stays valid and no event is made, a DTLB access gets REPLAY
instead of a miss, and an L2 TLB result is looked up again. The error is recorded when a
later lookup finds the entry while the register is free. For the DTLB this is decided in EX
from the registers as they will be in TG, so that the entry is invalidated only when its
event is taken. An error in an entry that a fill replaces or evicts before a lookup records
it is not reported, as with an entry that is never looked up. jc_fe reports ITLB errors from
``rs_perr_o`` of its instance. A double-bit error in a TLB entry is outside the parity
scheme. The entry can then hit and return a wrong translation, and only a fence or a
replacement removes it.

When ``inj_arm_i`` is set and ``inj_target_i`` names the DTLB (5) or the L2 TLB (6), the next
entry written to that array is stored with bit ``inj_bit0_i`` and, with ``inj_double_i``,
bit ``inj_bit1_i`` inverted, and ``inj_done_o`` pulses in the cycle of that write. A position
beyond the entry flips nothing. The ITLB instance in jc_fe takes the same fields with its
own arm (target 4).

.. list-table:: Entry word of the L1 TLBs, also the fill format and the injection positions
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 27:0
     - PPN
     - Physical page number, bits 39:12
   * - 54:28
     - VPN
     - Virtual page number
   * - 70:55
     - ASID
     - ASID of the walk
   * - 71
     - HART
     - Hart
   * - 72
     - G
     - Global
   * - 74:73
     - LEVEL
     - 0 for 4 KiB, 1 for 2 MiB, 2 for 1 GiB
   * - 80:75
     - PERM
     - R, W, X, U, A, D from bit 75 up
   * - 81
     - WIDE
     - The PTE's PPN sets a bit above 27
   * - 82
     - PARITY
     - Even parity over bits 81:0 (not part of a fill)

The L2 TLB word is the same with the VPN replaced by its tag (bits 26:8 of the VPN) in bits
46:28, so ASID sits in 62:47, HART in 63, G in 64, LEVEL in 66:65, PERM in 72:67, WIDE in
73 and parity in 74.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Events in one cycle
     - Outcome
   * - L1 TLB fill and lookup
     - The lookup sees the TLB before the fill.
   * - Fence and lookup of the same hart
     - The lookup sees the TLB before the fence. The hart is flushed in that cycle.
   * - Fence and fill of the same hart
     - The fill is dropped.
   * - L2 TLB write and read of the same set
     - The read skips the way being written and may miss.
   * - Kill and answer of one requester
     - No answer.
   * - Walker done and a new requester of its page
     - The requester does not join the ending walk. It starts another walk if a walker is
       idle, else it waits for one and looks the L2 TLB up again.
   * - Two TG misses and one free slot
     - Port 0 takes the slot, port 1 gets REPLAY.
   * - Parity errors on both DTLB ports
     - When neither port holds, both entries are invalidated, both accesses miss, and both
       events are reported, port 0 first, in consecutive cycles.
   * - Both DTLB ports find the same bad entry
     - The entry is invalidated, both accesses miss, and one event is reported.
   * - A DTLB port finds a parity error while its previous event waits
     - The entry stays, the access gets REPLAY, and the error is reported when a lookup finds
       it again.
   * - Fetch request and ``itw_cancel_i`` of that hart
     - The cancel applies to the request already waiting, and the new request is taken if
       the slot is free.

Ports
-----

Unless the table says otherwise, inputs are sampled at the rising edge of clk_i and outputs
come from registers. Per-port and per-hart fields are packed with port or hart 0 in the low
bits.

.. list-table:: Clock, kills and hart state
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - clk_i, rst_ni
     - in
     - 1, 1
     - Clock and active-low asynchronous reset (synchronized outside).
   * - brk_valid_i, brk_mispredict_i, brk_tag_i
     - in
     - 1, 1, 4
     - Branch resolution of the kill bus.
   * - flush_valid_i, flush_hart_i
     - in
     - 1, 1
     - Hart flush of the kill bus.
   * - csr_priv_i, csr_mprv_i, csr_mpp_i
     - in
     - 2, 1, 2 per hart
     - Privilege, mstatus.MPRV and mstatus.MPP, from jc_rob.
   * - csr_sum_i, csr_mxr_i
     - in
     - 1, 1 per hart
     - mstatus.SUM and mstatus.MXR.
   * - csr_satp_sv39_i, csr_satp_asid_i, csr_satp_ppn_i
     - in
     - 1, 16, 44 per hart
     - satp.MODE is Sv39, satp.ASID, satp.PPN.
   * - ra_active_i
     - in
     - 1 per hart
     - The hart is in runahead, from jc_ra.

.. list-table:: Fences and PMP registers, from jc_rob
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - sfence_valid_i, sfence_hart_i
     - in
     - 1, 1
     - An SFENCE.VMA or a satp write of the hart (see `Translation generations`_).
   * - sfence_addr_valid_i, sfence_vpn_i
     - in
     - 1, 27
     - rs1 is not x0, and bits 38:12 of its address.
   * - sfence_asid_valid_i, sfence_asid_i
     - in
     - 1, 16
     - rs2 is not x0, and its ASID.
   * - sfence_done_o
     - out
     - 1
     - From a flop, high in the cycle after a cycle with sfence_valid_i, for jc_rob's
       ``sfence_done_i``. A request held into that cycle is not answered again.
   * - pmp_wr_valid_i, pmp_wr_hart_i, pmp_wr_addr_i, pmp_wr_data_i
     - in
     - 1, 1, 12, 64
     - CSR write of pmpcfg0, pmpcfg2 or pmpaddr0 to 15, taking effect at the edge.
   * - pmp_rd_hart_i, pmp_rd_addr_i
     - in
     - 1, 12
     - CSR read address.
   * - pmp_rd_data_o
     - out
     - 64
     - Value of that CSR, combinational from the read address.

.. list-table:: DTLB, from and to jc_lsu
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - dtlb_valid_i
     - in
     - 2
     - A load or store of port 0 (P4) or 1 (P5) is in EX.
   * - dtlb_hart_i, dtlb_rob_id_i, dtlb_br_mask_i
     - in
     - 1, 7, 16 per port
     - The requester, as the kill bus names it.
   * - dtlb_vpage_i
     - in
     - 29 per port
     - Bits 40:12 of the base register, early in EX.
   * - dtlb_addr_i
     - in
     - 41 per port
     - Final address, late in EX (only registered).
   * - dtlb_size_i, dtlb_store_i
     - in
     - 2, 1 per port
     - Log2 of the access size, and store or AMO.
   * - dtlb_status_o
     - out
     - 2 per port
     - TG result of the request presented in the cycle before: 0 OK, 1 FAULT, 2 WAIT for an
       answer, 3 REPLAY later (no free waiter slot, or a held parity error). Meaningless for
       a request killed on the way.
   * - dtlb_cause_o
     - out
     - 6 per port
     - Cause with FAULT: 5, 7, 13 or 15.
   * - dtlb_paddr_o, dtlb_io_o
     - out
     - 40, 1 per port
     - Physical address and I/O attribute with OK.
   * - dtlb_cross_o
     - out
     - 1 per port
     - The final address lies in another page than the base register.
   * - dans_valid_o, dans_hart_o, dans_rob_id_o
     - out
     - 1, 1, 7
     - Answer to a waiting requester. Combinational kill gating on top of registers.
   * - dans_kind_o, dans_cause_o
     - out
     - 2, 6
     - Kind of the answer and its cause (see `Walks, kills and answers`_).
   * - dans_line_o
     - out
     - 34
     - With FAULT, the physical line of the PTE that ended the walk.

.. list-table:: ITLB and fetch checks, from and to jc_fe
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - itw_req_valid_i, itw_req_hart_i, itw_req_vpn_i
     - in
     - 1, 1, 27
     - Walk request after an ITLB miss. It may be withdrawn before it is taken.
   * - itw_req_ready_o
     - out
     - 1
     - The hart's fetch slot is free, combinational from the hart and the flush bus.
   * - itw_cancel_i
     - in
     - 1 per hart
     - The waiting fetch request is no longer wanted.
   * - itw_rsp_valid_o, itw_rsp_hart_o
     - out
     - 1, 1
     - Answer to the hart's fetch request.
   * - itw_rsp_fault_o, itw_rsp_cause_o
     - out
     - 1, 6
     - The walk faulted, with cause 1, 12 or 24. Without a fault, look the ITLB up again.
   * - itw_rsp_line_o
     - out
     - 34
     - With a fault, the physical line of the PTE that ended the walk.
   * - itlb_fill_valid_o, itlb_fill_entry_o
     - out
     - 1, 82
     - Fill of the ITLB, in the entry format above. Connect it directly to the ITLB's fill
       port, which drops a fill of a hart in the cycle of that hart's fence.
   * - fe_pmp_hart_i, fe_pmp_block_i
     - in
     - 1, 36
     - Hart and physical address bits 39:4 of a fetch block.
   * - fe_pmp_ok_o
     - out
     - 4
     - Bit w allows the fetch of the 4-byte word w of the block (PMA and PMP at the current
       privilege), combinational.

.. list-table:: PTE reads, to and from jc_dc's third port
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ptw_req_valid_o, ptw_req_ready_i
     - out, in
     - 1, 1
     - Read of one 8-byte PTE, taken when both are high. Held stable until taken.
   * - ptw_req_id_o, ptw_req_hart_o, ptw_req_paddr_o
     - out
     - 1, 1, 40
     - Walker, hart and the PTE's physical address (8-byte aligned, PMP-checked).
   * - ptw_req_nomiss_o, ptw_req_ra_o
     - out
     - 1, 1
     - Answer a miss with ``ptw_rsp_miss_i`` instead of starting it, and the read is made
       only for a hart in runahead.
   * - ptw_rsp_valid_i, ptw_rsp_id_i
     - in
     - 1, 1
     - Response to the walker's one outstanding read, in any order between walkers.
   * - ptw_rsp_data_i, ptw_rsp_err_i, ptw_rsp_miss_i
     - in
     - 64, 1, 1
     - The PTE, a bus error, or the line would miss (only for a no-miss read).
   * - ptw_rsp_poison_i
     - in
     - 1
     - The PTE word has an uncorrectable error in a dirty line. The data is not used.

.. list-table:: Errors, to and from jc_biu
   :header-rows: 1
   :widths: 24 6 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - err_evt_valid_o, err_evt_code_o, err_evt_array_o
     - out
     - 1, 4, 3
     - A parity error was found: code 2 (REFETCHED), array 5 (DTLB) or 6 (L2 TLB).
   * - err_evt_hart_o, err_evt_addr_o
     - out
     - 1, 40
     - Hart and virtual page address (bits 38:12 in place).
   * - inj_arm_i, inj_double_i, inj_target_i, inj_bit0_i, inj_bit1_i
     - in
     - 1, 1, 3, 8, 8
     - ERR_INJ fields.
   * - inj_done_o
     - out
     - 1
     - The armed injection was applied at this edge, combinational.

The L1 TLB module
-----------------

jc_mmu_tlb has the parameters NUM_HARTS, PORTS and ENTRIES (32). jc_fe instantiates it
with one port, drives ``lk_acc_i`` with 0 (fetch), and connects ``csr_priv_i`` to the
current privilege. Its file list must add rtl/jc_mmu/jc_mmu_tlb_entry.v and
rtl/jc_mmu/jc_mmu_tlb.v and the include directory rtl/jc_mmu.

.. list-table:: jc_mmu_tlb ports
   :header-rows: 1
   :widths: 24 6 14 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - csr_priv_i, csr_sum_i, csr_mxr_i
     - in
     - 2, 1, 1 per hart
     - Privilege of the accesses looked up, SUM and MXR.
   * - csr_sv39_i, csr_asid_i
     - in
     - 1, 16 per hart
     - satp.MODE is Sv39, and satp.ASID.
   * - lk_valid_i, lk_hart_i, lk_vpage_i, lk_acc_i
     - in
     - 1, 1, 29, 2 per port
     - Lookup of address bits 40:12 for an access kind (0 fetch, 1 load, 2 store).
   * - rs_valid_o, rs_hit_o, rs_miss_o
     - out
     - 1 each per port
     - Registered result the cycle after the lookup. Hit means translated or faulted.
   * - rs_pfault_o, rs_afault_o, rs_ppn_o
     - out
     - 1, 1, 28 per port
     - Page fault, access fault, and physical page bits 39:12.
   * - rs_perr_o
     - out
     - 1 per port
     - The lookup found a parity error. It reports a miss and the entry is invalidated,
       unless the port's ``perr_hold_i`` was set. A bad entry that several ports find in one
       cycle sets the bit of the lowest port that does not hold, and of every holding port
       below it.
   * - perr_hold_i
     - in
     - 1 per port
     - Leave a bad entry that the port finds in place (tie to 0 in the ITLB).
   * - fill_valid_i, fill_entry_i
     - in
     - 1, 82
     - Fill, with the victim chosen as in `Walks, kills and answers`_.
   * - fill_idx_o
     - out
     - 5
     - Entry that a fill in this cycle writes, combinational.
   * - pin_i
     - in
     - 32
     - Entries that no fill may take as victims, besides the TLB's own pins (tie to 0 in the
       ITLB).
   * - sf_valid_i, sf_hart_i, sf_addr_valid_i, sf_vpn_i, sf_asid_valid_i, sf_asid_i
     - in
     - 1, 1, 1, 27, 1, 16
     - SFENCE.VMA, as on jc_mmu.
   * - inj_arm_i, inj_double_i, inj_bit0_i, inj_bit1_i, inj_done_o
     - in, out
     - 1, 1, 8, 8, 1
     - Injection into the next fill, arm already qualified by the target.

Verification
------------

The unit test in dv/units/jc_mmu runs the smt2 and st1 builds side by side, each with an
ITLB instance beside jc_mmu. Its reference model is written from the RISC-V privileged
specification: an Sv39 walk that reads the bench's memory, the PMP rules and the PMA of this
document. The bench builds random page tables for three address spaces per hart with every
page size, global and private regions, invalid and reserved encodings, misaligned
superpages, PPNs above bit 39, tables in the I/O region or in pages that answer with bus
errors, and pointers with D, A or U set. The harts share one virtual layout with their own
tables and equal ASIDs. The PTE port model answers with random latency and backpressure,
bus errors and would-miss answers for lines outside the L1D.

Random traffic on both DTLB ports and the ITLB runs with branch kills, hart flushes, fetch
cancels, runahead periods, privilege and satp changes (with and without a fence), PTE
changes fenced by a random fitting SFENCE.VMA variant while walks are in flight, PMP
reconfigurations with TOR, NA4, NAPOT and locked entries followed by register read-back, and
a reset with requests in flight. Every DTLB result, answer, ITLB result, fetch PMP result
and PTE read is checked against the model. Directed sequences check that an ASID fence keeps
global entries, that an address fence removes that page only, that a fence with another
address of a superpage reaches its L2 TLB entry, that two address spaces never share an
entry, that a walk whose leaf changes under it fills nothing, that a killed requester's walk
still fills the DTLB, that a runahead walk answers INV and goes on to fill, and that single
flips in the DTLB, the L2 TLB and the ITLB are caught and refetched. A double flip is only
checked for being applied and for the recovery after a fence.

A privilege sequence runs for every hart with pages built for each rule and checks the cause
of every outcome directly, besides the model: a clear A on loads, stores and fetches, a clear
D on stores only, stores to read-only pages, fetches without X, U pages from U and S mode
with and without SUM (S-mode fetches from U pages always fault), MXR on execute-only pages,
MPRV with MPP of S, U and M, aligned and misaligned 2 MiB and 1 GiB pages, leaves and table
pointers above bit 39 of the physical address (a page fault still comes first), a satp root
above it, PTE reads that PMP denies (access faults for loads, stores and fetches), a leaf
page that PMP lets S mode read only, addresses that are not canonical, and poisoned PTEs
(a leaf and a root pointer, cause 24 for loads, stores and fetches, each answer naming the
poisoned PTE's line, and a translation once the word is written whole).

Four further directed sequences check the forward-progress and error rules. In the DTLB
thrash, the harts (one in st1) keep 16 loads in flight over 48 fresh 4 KiB pages, more than
the 32 DTLB entries hold, for 1,200 loads, and each answered load replays 0 to 60 cycles
after its answer. Beside them every hart keeps one fetch going over its own pages of the
pool, which looks again 0 to 60 cycles after its answer, so that the ITLB thrashes as well.
Every load must end translated, after at most one RETRY answer, and within 400 cycles of its
first lookup. The DTLB is fully associative, so its one set is the one that thrashes. In the
ITLB pin check (smt2 only, because it needs a second hart to fill the ITLB), hart 0's fetch
holds its second lookup after its RETRY answer while hart 1 makes 96 fetches over 40 pages,
and the held fetch must then hit. In the parity pair, two DTLB entries of different pages
(of both harts in smt2) are filled with one flipped bit each by walks whose requesters were
flushed, and then looked up on port 0 and port 1 in the same cycle. Both loads must miss, end
translated, and give exactly two events with the right hart and page. The same sequence then
has both ports find one bad entry in one cycle and expects one event. Last, port 1 finds a
third bad entry in the cycle after the pair, while its first event still waits. That load must
get REPLAY, and the three errors must give three events.

The bound on retries holds for all traffic, random and directed: an access may be answered
RETRY a second time only after an injected flip or a parity event since its issue (a flip in
the page or context fields hides an entry without an event), or for a page with a double flip.
Fetches are held to the same bound.

The bound checker dv/sva/jc_mmu_checker.sv checks the PTE port handshake, one read per walker,
the no-miss flag, answers only to live requesters, fills never in their hart's fence cycle, at
most one good DTLB hit per lookup, that a DTLB fill never evicts a pinned entry of another
translation, that no parity error is found by a source whose event still waits, error events
and a bound on every waiter's stay, parked slots included.

.. list-table:: Results of make test-jc_mmu
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - Cycles
     - Checks passed
     - Failed
   * - Verilator, smt2 and st1
     - 36,847
     - 103,152
     - 0
   * - Simulator, smt2 and st1
     - 36,847
     - 103,152
     - 0

Both simulators draw the same stimulus from the bench's own generator, so their counts
agree. In that run the two builds together gave 4,397 translated DTLB results, 2,703 TG
faults, 7,069 misses handed to the waiter table, 2,583 walk faults, 439 INV answers, 4,868
PTE reads (1,202 of them no-miss reads) and 23 parity events from 33 injections. No access
was answered RETRY more than twice, and every second answer came after an injected flip or a
parity event, as the bench requires. In the DTLB thrash no load was answered RETRY twice (346
of 1,200 loads in st1 and 333 in smt2 went through one RETRY), and the slowest load took 343
cycles against the bound of 400. The fetches beside it were answered RETRY 38 times in st1
and 68 times in smt2, never twice for one fetch. In the ITLB pin check hart 1 made 70 fills
while hart 0's entry stayed.

make synth UNITS=jc_mmu HARTED_UNITS=jc_mmu meets the 2,780 ps clock with 71 ps to spare by
the layout estimate (81,462 cells).

Known issues
------------

* A held parity error waits only while its own source's register is full, which empties
  within three cycles. Under an unbroken stream of errors found by other lookups of the same
  source, one access can still find its error held again at every replay, until the stream
  stops. No test makes such a stream.
* The unit test was written by the unit's designer from the specification. No second
  engineer has checked jc_mmu.
