Front end (jc_fe)
=================

The front end fetches 16 bytes a cycle for one hart, expands compressed
parcels in F3 and decodes up to four instructions a cycle into per-hart
instruction queues that rename reads. This page describes the fetch part and
the decode part.

Fetch
-----

Fetch is a four-stage pipeline that handles one 16-byte block of one hart a
cycle. F0 picks the hart and its fetch address. F1 reads the four L1I data
ways, the ITLB and the predictor tables. F2 compares the tags, selects the way,
checks parity, the physical memory attributes and PMP, and takes the predictor's
first answer. F3 finds the instruction boundaries, expands compressed parcels,
sends the predecode vectors to ``jc_bp`` and registers up to four instructions,
which ``jc_fe_decode`` decodes in DE in the next cycle. The top ``jc_fe`` holds
``jc_fe_f0``, ``jc_fe_f2``, ``jc_fe_f3``, the arrays in ``jc_fe_l1i``, the misses in ``jc_fe_miss``, the
ITLB (``jc_mmu_tlb`` from ``rtl/jc_mmu``) and ``jc_fe_decode``.

Hart choice and fetch address
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each hart has its own fetch address. After reset it is the hart's
``boot_pc_i``. F0 works from the first cycle after reset, so the first F1
request is made in the second cycle. F0 picks among the harts that may fetch.
A hart may not fetch while its L1I miss or ITLB miss is outstanding, after it has delivered a fetch fault and
until it is flushed or redirected, while ``ra_fetch_stop_i`` or ``wfi_stop_i`` is
set for it, while its instruction queue holds more than 20 entries, and no hart fetches in
a cycle in which ``fe_fill_valid_i`` is high, because the fill beat is written
into the data array in the next cycle.

Between two harts that may fetch, three rules decide in this order:

1. Taken block. F0 keeps for each hart the block address of the last block of
   that hart in which F2 found a predicted-taken branch (``bp_f2_taken_i``), with
   a valid bit. A hart whose block in F1 is that block loses, because F2 will
   redirect it in the next cycle and squash what it would fetch now. When F2
   finds the hart's taken block without a predicted-taken branch, the valid bit
   is cleared. The taken block is a hint only: a wrong one costs a cycle of
   fetch and never changes what is fetched.
2. Runahead yield. A counter runs from 0 to ``smt_ra_yield_i`` - 1, and in every
   cycle in which it is not 0 a hart with ``ra_active_i`` set loses to a hart
   without it, unless rule 1 already took the cycle from that hart. With
   ``smt_ra_yield_i`` at 1 a runahead hart never yields.
3. ICOUNT. The hart with the lower count wins. The count is the hart's
   ``iq_count_o`` plus its ``be_icount_i``, the instructions it holds in rename
   and the issue queues. Equal counts alternate.

Rules 1 and 2 act as enables of the two harts, taken from flops, so that the
ICOUNT compare passes only the last select of the pick. F1 holds one block of
one hart, so at most one hart loses in rule 1. RA_YIELD resets to 15 (the
jc_core interface, SMT_CTRL).

The address of the chosen hart passes through a priority multiplexer of this
cycle's redirects, so a redirect and the first request from its target share a
cycle:

.. list-table::
   :header-rows: 1
   :widths: 8 42 50

   * - Order
     - Source
     - Next address of the hart
   * - 1
     - ``flush_valid_i``
     - ``flush_pc_i``
   * - 2
     - ``brk_valid_i`` with ``brk_mispredict_i``
     - ``rs_pc_i``
   * - 3
     - F3 block not delivered
     - The block's own address, fetched again
   * - 3
     - F3 block delivered with ``f3_redirect_o``
     - ``f3_npc_o``
   * - 4
     - F2 block that must be fetched again (L1I or ITLB miss, parity error,
       wrong set index)
     - The block's own address, with no request in this cycle
   * - 4
     - F2 block with ``f2_taken_o``
     - ``f2_target_o``
   * - 5
     - None
     - The next block

Every redirect of a hart drops that hart's younger blocks in F1 and F2 in the
same cycle. A flush or a mispredict also drops its F3 block, the straddle
state and the leftover group, and empties its instruction queue
(``jc_fe_decode`` takes ``brk_valid_i && brk_mispredict_i`` as its redirect).
The blocks that fetch drops are exactly those that ``jc_bp`` drops, because a
block dropped in F2 for a miss suppresses the hart's request in that cycle.

L1I
~~~

The L1I holds 32 KiB in four ways of 128 sets of 64-byte lines. Each way is one
``jc_ram_sp`` of 512 rows (set and 16-byte beat) by 132 bits, 128 data bits
and one even parity bit per 32 bits (bit 128+k covers bits 32k+31 to 32k). The
tags are physical address bits 39 to 13 with one parity bit, and they and the
valid bits are flops. F1 reads the row of the block from all four ways. F2
compares the four tags of the set with the translated address.

The set index uses address bit 12, which lies above the 4 KiB page offset.
F1 indexes with the virtual bit 12, flipped when the hart's last translation
had a physical bit 12 different from the virtual one on the same page. If F2
finds that the set read was not the physical set, the block is fetched again
with the corrected index. In bare mode the two are always equal.

A parity error on the tag of a valid way of the set, or on any word of the
row that hit, invalidates the way (every way with a tag error) and fetches the
block again, which then misses and refetches the line. The error is reported on
``err_evt_*`` with code 2 (REFETCHED), array 0 for the tag or 1 for the data and
the physical line address. A parity error in an ITLB entry is reported the same
way with array 4 and the virtual page.

Misses
~~~~~~

An F2 block that misses starts the hart's miss and takes its victim way: an
invalid way of the set, otherwise the round-robin way, never the way that the
other hart's outstanding miss holds in the same set. The request goes to
``jc_biu`` on ``fe_rd_req``, lowest hart first, and is held until it is taken.
The hart fetches nothing until the last beat of its fill. The other hart keeps
fetching.

Fill beats are always taken (``fe_fill_ready_o`` is high from the first cycle
after reset). Each beat is registered and written into its row of the victim
way in the next cycle. The write of beat 0 invalidates the victim. After the
last beat the tag is written and the line made valid, unless a beat had an
error, the line was marked not to be installed, or the set already holds the
line (both harts can miss on one line). A line is marked not to be installed
when a back-invalidate of it or a FENCE.I arrives while its miss is outstanding,
including the cycle of the last beat.

A fill that is not installed for that reason still serves the fetch that
started the miss, once. The miss keeps the fetch block that missed (the beat
with the block's index), and after the last beat the hart holds that block with
its line and index. Its next F2 lookup of that block that misses in every way
takes the kept block as a hit, with the usual PMP check, and the block is
dropped when F3 delivers it. A block that F3 fetches again is found again, so
the block is dropped only once it has been delivered. A flush or mispredict of
the hart after the miss started detaches the fetch from the miss: the fill is
then dropped as before and nothing is kept, and a kill also drops a kept block.
A new miss of the hart replaces it. A fill with an error keeps nothing. So a
fetch needs one read of its line whatever the L2 does with the line after
answering it, as long as no flush of its hart intervenes.

A fill that ends with an error is not installed. The hart remembers the line,
and its next fetch that misses on that line delivers an instruction access fault
instead of a new request. A flush or a mispredict of the hart forgets the line.

Back-invalidates and FENCE.I
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the cycle of ``bi_inv_valid_i`` every valid way that holds the line is
invalidated, and an outstanding miss of either hart for the line is marked not
to be installed. Its fill then serves only the fetch that started the miss (see
`Misses`_). ``bi_fe_done_valid_o`` follows in the next cycle with the same
slot, as ``jc_biu`` expects.

FENCE.I uses a request and completion pair with ``jc_rob``. ``jc_rob`` raises
``fencei_req_i`` for one cycle once the hart's stores have drained and
``jc_dc`` has written back its dirty lines. In that cycle every L1I valid bit is
cleared and every outstanding miss is marked not to be installed.
``fencei_done_o`` is high for one cycle in the next cycle. ``jc_rob`` then
flushes the hart with the address after the FENCE.I, in the cycle of the request
or later, never earlier. The flush detaches the hart's miss, so no block of a
fill read before the FENCE.I reaches the instructions after it. The other hart
keeps fetching and may still hold instructions fetched before the FENCE.I, and
its own miss may still serve it, which the ISA allows.

Translation and checks
~~~~~~~~~~~~~~~~~~~~~~

The ITLB is ``jc_mmu_tlb`` with 32 entries and one lookup port, looked up in F1
with bits 40 to 12 of the fetch address. It answers in F2. In bare mode (or in
M mode) the physical address is the fetch address and an address with bit 40
set takes an instruction access fault. A physical address below 0x8000_0000 is
I/O and takes an instruction access fault at once, without a miss. PMP is
checked in F2 through ``fe_pmp_*``, which gives one bit for each 4-byte word of
the physical block. PMP is checked on hits. A miss fetches the line before the
check, because the line lies in cacheable memory, and the refetched block is
checked.

An ITLB miss puts the hart on the ``itw_req`` channel to ``jc_mmu`` with its
page number and stops the hart until ``itw_rsp_valid_i`` names it. Exactly one
answer must come for every request. ``jc_mmu`` fills the ITLB through
``itlb_fill_*`` before or with the answer. An answer with ``itw_rsp_fault_i``
makes the hart's next ITLB miss deliver a fetch fault with ``itw_rsp_cause_i``.
The hart keeps the answer's ``itw_rsp_line_i``, the line of the PTE that ended
the walk, on ``fault_line_o`` for ``jc_rob``, which logs it with a cause 24
trap. The hart fetches nothing after the fault until its next kill, so no
younger walk of the hart replaces the line before the trap.

A flush or mispredict of a waiting hart ends its wait at once, and the hart
fetches from the new address in the next cycle. ``jc_mmu`` never answers a
cancelled request, so the hart must not wait for that answer. A request that
``jc_mmu`` has already taken is cancelled with ``itw_cancel_o`` in the cycle of
the kill. A request still in the request register cannot be withdrawn, because
it is held until taken. The hart then stays stopped until the request is taken,
and it is cancelled in the next cycle. A kill in the cycle in which the request
is taken is handled the same way, because ``jc_mmu`` takes a request in spite
of a cancel in that cycle.

Alignment, predecode and delivery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

F3 walks the eight halfwords of the block from the offset. A 32-bit instruction
that starts in halfword 7 leaves its first half in the hart's straddle register,
and the next block of the hart, which then starts at offset 0, completes it at
position 0. Each instruction is known by the position of its last halfword,
which is also its position for ``jc_bp``. F3 marks conditional branches, jumps,
calls and returns by position as ``jc_bp`` defines them. Compressed parcels go
through one ``jc_fe_rvc`` per halfword.

A fetch fault stops the block at the first instruction that has a faulting
halfword. That instruction is delivered with ``de_exc_i`` set and its cause,
and no later instruction of the block is delivered. The hart then stops until
it is flushed or redirected. A fetch fault carries in ``de_insn_i``, and so in
``DU_INSN``, the offset of the faulting part from the PC: 0 when the first
halfword faulted and 2 when only the second half of a 32-bit instruction did.
The trap value is PC plus that offset. ``de_rvc_i`` is clear for a fault.

A block is offered to ``jc_bp`` (``f3_valid_i``) when the hart has room and
either no leftover group is waiting or the leftover belongs to the same hart and
the leftover and the block together hold at most eight instructions. The room
rule counts the hart's ``iq_count_o``, the group of the hart in DE and the
leftover. Their sum must be at most 28 when the leftover and the block together
hold at most four instructions, and at most 24 otherwise. A block is delivered
when ``f3_stall_o`` is low and no kill of its hart arrives. The leftover takes
the lowest slots of the next DE group and the block's instructions follow it in
program order, so a DE group can hold the end of one block and the start of the
next. The instructions that do not fit into that group become the new leftover,
which enters DE one cycle later. A block in F3 that cannot join the leftover is
fetched again. The room rule makes every group in DE fit its queue, so DE never
holds a group back and ``de_ready_o`` is not used. A kill of the leftover's hart
drops it before DE, and a kill in DE is applied by ``jc_fe_decode``. Each branch instruction carries
``f3_bpq_o`` plus the number of branches before it in the block. The
instruction at ``f3_pos_o`` of a taken block is marked predicted taken, and
every instruction carries ``f3_npc_o`` as its predicted target.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Same cycle or same line
     - Outcome
   * - Flush and mispredict of one hart
     - The flush address is used.
   * - Kill of a hart and its block in F3
     - The block is not delivered and the kill's address is fetched.
   * - Back-invalidate and the last fill beat of its line
     - The line is not installed.
   * - Back-invalidate and a hit on its line in F2
     - The hit is delivered. The line is invalid from the next cycle.
   * - FENCE.I and the last beat of any fill
     - The line is not installed.
   * - FENCE.I or back-invalidate during a miss of the line
     - The fill completes and is not installed. The fetch that missed takes its
       block from the fill once, unless its hart was flushed or redirected by a
       mispredict since the miss started.
   * - Kept block and an F2 hit on its line in a way
     - The way is used and the block stays kept.
   * - Fill beat and an F1 read
     - No F1 request is made in the cycle before a fill write.
   * - Both harts miss on one line
     - Both read it. The second install finds the line present and is dropped.
   * - Two misses in one set
     - They take different victim ways.
   * - ``inj_arm_i`` and the next L1I install (target 0)
     - The tag word is written with the chosen bits inverted and ``inj_done_o``
       is high in that cycle.
   * - ``inj_arm_i`` and the next fill (target 1)
     - Beat 0 of the fill is written with the chosen bits inverted and
       ``inj_done_o`` is high in that cycle.

Ports of jc_fe
~~~~~~~~~~~~~~

``jc_fe`` has the parameter ``NUM_HARTS`` (2 for smt2, 1 for st1). Per-hart
vectors hold hart *h* in bits ``[W*h+W-1:W*h]``. Inputs are sampled at the
rising edge of ``clk_i``. The decode ports ``iq_*`` and ``ren_pop_*`` are those
of ``jc_fe_decode`` above.

.. list-table::
   :header-rows: 1
   :widths: 24 6 14 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - Core clock and active-low asynchronous reset.
   * - ``boot_pc_i``
     - in
     - NUM_HARTSx41
     - Address of each hart's first fetch after reset. Must be stable.
   * - ``be_icount_i``
     - in
     - NUM_HARTSx7
     - Instructions of the hart in rename and the issue queues, for ICOUNT.
   * - ``ra_active_i``
     - in
     - NUM_HARTS
     - The hart is in runahead (``jc_ra``).
   * - ``ra_fetch_stop_i``
     - in
     - NUM_HARTS
     - The hart is in runahead at the prefetch cap. No request is made for it in
       the next cycle.
   * - ``wfi_stop_i``
     - in
     - NUM_HARTS
     - The hart is in WFI (``jc_rob``), from the cycle of its WFI flush until it
       wakes. No request is made for it in the next cycle. A flush in the same cycle
       still sets the hart's fetch address.
   * - ``smt_ra_yield_i``
     - in
     - 4
     - RA_YIELD from ``jc_biu``, 1 to 15.
   * - ``brk_valid_i``, ``brk_mispredict_i``
     - in
     - 1, 1
     - Kill bus. A mispredict redirects hart ``rs_hart_i``.
   * - ``rs_hart_i``, ``rs_pc_i``
     - in
     - 1, 41
     - Hart and correct next address of the resolved branch (``res_hart_o``
       and ``res_redirect_pc_o`` of ``jc_ex``).
   * - ``flush_valid_i``, ``flush_hart_i``, ``flush_pc_i``
     - in
     - 1, 1, 41
     - Kill bus hart flush and the address to fetch from (``jc_rob``).
   * - ``fencei_req_i``
     - in
     - 1
     - One-cycle FENCE.I request from ``jc_rob``.
   * - ``fencei_done_o``
     - out
     - 1
     - One-cycle completion, the cycle after the request. A flop.
   * - ``bp_f1_valid_o``, ``bp_f1_hart_o``, ``bp_f1_pc_o``
     - out
     - 1, 1, 40
     - To ``f1_valid_i``, ``f1_hart_i`` and ``f1_pc_i`` of ``jc_bp``. Flops.
   * - ``bp_f2_taken_i``, ``bp_f2_target_i``
     - in
     - 1, 41
     - From ``f2_taken_o`` and ``f2_target_o``.
   * - ``bp_f3_valid_o``, ``bp_f3_pd_cond_o``, ``bp_f3_pd_jump_o``,
       ``bp_f3_pd_call_o``, ``bp_f3_pd_ret_o``
     - out
     - 1, 8 each
     - To ``f3_valid_i`` and the predecode inputs.
   * - ``bp_f3_taken_i``, ``bp_f3_pos_i``, ``bp_f3_npc_i``,
       ``bp_f3_redirect_i``, ``bp_f3_stall_i``, ``bp_f3_bpq_i``
     - in
     - 1, 3, 41, 1, 1, 6
     - From the F3 outputs of ``jc_bp``.
   * - ``fe_rd_req_valid_o``, ``fe_rd_req_hart_o``, ``fe_rd_req_line_o``
     - out
     - 1, 1, 34
     - L1I line read to ``jc_biu``. Flops, held until ready.
   * - ``fe_rd_req_ready_i``
     - in
     - 1
     - ``jc_biu`` takes the request.
   * - ``fe_fill_valid_i``, ``fe_fill_hart_i``, ``fe_fill_beat_i``,
       ``fe_fill_last_i``, ``fe_fill_data_i``, ``fe_fill_err_i``
     - in
     - 1, 1, 2, 1, 128, 1
     - Fill beats from ``jc_biu``.
   * - ``fe_fill_ready_o``
     - out
     - 1
     - A flop, low in reset and high from the first cycle after it.
   * - ``bi_inv_valid_i``, ``bi_inv_slot_i``, ``bi_inv_line_i``
     - in
     - 1, 2, 34
     - Back-invalidate pulse from ``jc_biu``.
   * - ``bi_fe_done_valid_o``, ``bi_fe_done_slot_o``
     - out
     - 1, 2
     - Completion, the cycle after the pulse. Flops.
   * - ``inj_arm_i``, ``inj_double_i``, ``inj_target_i``, ``inj_bit0_i``,
       ``inj_bit1_i``
     - in
     - 1, 1, 3, 8, 8
     - ERR_INJ fields. Targets 0 (L1I tag), 1 (L1I data) and 4 (ITLB) are
       applied here.
   * - ``inj_done_o``
     - out
     - 1
     - The armed flip is applied at this edge. Combinational.
   * - ``err_evt_valid_o``, ``err_evt_code_o``, ``err_evt_array_o``,
       ``err_evt_hart_o``, ``err_evt_addr_o``
     - out
     - 1, 4, 3, 1, 40
     - Error event, source 1 of ``jc_biu``. Flops.
   * - ``csr_priv_i``, ``csr_sum_i``, ``csr_mxr_i``, ``csr_sv39_i``,
       ``csr_asid_i``
     - in
     - NUM_HARTSx2, NUM_HARTS, NUM_HARTS, NUM_HARTS, NUM_HARTSx16
     - Translation state per hart for the ITLB.
   * - ``itlb_fill_valid_i``, ``itlb_fill_entry_i``
     - in
     - 1, ``TE_DATA_W``
     - ITLB fill from ``jc_mmu``.
   * - ``sf_valid_i``, ``sf_hart_i``, ``sf_addr_valid_i``, ``sf_vpn_i``,
       ``sf_asid_valid_i``, ``sf_asid_i``
     - in
     - 1, 1, 1, 27, 1, 16
     - SFENCE.VMA of one hart for the ITLB.
   * - ``itw_req_valid_o``, ``itw_req_hart_o``, ``itw_req_vpn_o``
     - out
     - 1, 1, 27
     - ITLB miss to ``jc_mmu``. Flops, held until ready.
   * - ``itw_req_ready_i``
     - in
     - 1
     - ``jc_mmu`` takes the miss.
   * - ``itw_cancel_o``
     - out
     - NUM_HARTS
     - The hart's request, taken in an earlier cycle and not yet answered,
       is no longer wanted. No answer follows.
   * - ``itw_rsp_valid_i``, ``itw_rsp_hart_i``, ``itw_rsp_fault_i``,
       ``itw_rsp_cause_i``
     - in
     - 1, 1, 1, 6
     - Answer to an ITLB miss, one per request.
   * - ``itw_rsp_line_i``
     - in
     - 34
     - With a fault, the physical line of the PTE that ended the walk.
   * - ``fault_line_o``
     - out
     - NUM_HARTS*34
     - Per hart, the line of the last faulting answer. Flop.
   * - ``fe_pmp_hart_o``, ``fe_pmp_block_o``
     - out
     - 1, 36
     - Hart and physical block (address bits 39 to 4) of the block in F2.
   * - ``fe_pmp_ok_i``
     - in
     - 4
     - PMP allows execution in word *k* of the block. Combinational from
       ``fe_pmp_block_o``.

Verification of fetch
~~~~~~~~~~~~~~~~~~~~~

``make test-jc_fe`` runs ``jc_fe`` with ``jc_bp`` beside it, one environment
with one hart and one with two, on Verilator and twice on the simulator (from
unknown and from random start state). Each environment generates a program of
84 functions and about 36 KiB of mixed 16-bit and 32-bit code (calls chained
deeper than 16, conditional branches, forward jumps, indirect jumps and calls,
returns) and answers L1I misses from its memory image with random latency and
interleaved beats. Six lines return bus errors, six 4-byte words are denied by
PMP, and some indirect jumps go to I/O or to an address with bit 40 set. A model
of each hart's true path, written from the ISA, decides every branch outcome and
indirect target, checks every instruction that rename pops (PC, bits, RVC flag,
fault, cause and offset, predicted target against its own next address, and
queue index), resolves mispredicts through ``brk_*`` and ``ex_*`` and commits
branches in order. It also sends random flushes, back-invalidates of code lines
and of lines being filled, changes code followed by FENCE.I or by
back-invalidates of the changed lines and a flush, arms L1I tag and data
injections, drives runahead, the prefetch-cap stop and WFI stops that begin with a
flush and last up to 124 cycles, and resets in
mid-traffic. An indirect jump that picks a faulting target goes to I/O or above
bit 39 at random. At four fifths of the run a back-invalidate storm starts with
a FENCE.I and a flush of every hart, and for 6,000 cycles every L1I read is
back-invalidated in the cycle it is taken, so that no fill is installed. Every
hart must deliver an instruction at least every 2,000 cycles in the storm and
more than 200 in all, which fails on a front end that does not serve the fetch
from its fill. The checkers ``jc_fe_checker``, ``jc_fe_decode_checker`` and
``jc_bp_checker`` are bound. ``jc_fe_checker`` also checks that a block is kept
only from a fill marked not to be installed whose hart had no kill since its
miss started, that it is delivered at most once, and that a kill drops it.

A directed environment, again with one hart and with two, runs fetch under Sv39
in S mode (dv/units/jc_fe/jc_fe_itw_env.sv). Its model of ``jc_mmu`` keeps one
walk per hart, fills the ITLB with an identity-mapped 4 KiB page together with
the answer, and never answers a walk that was cancelled or whose hart was
flushed. A loop ends 24 bytes before the end of its page with a branch back to
its start, which the cold predictor takes as not taken, so fetch runs into the
next page and waits for its walk. The branch is then resolved as mispredicted,
or the hart is flushed, in seven cases: at least 2, 5 and 22 cycles after the
walk was taken, in the cycle in which it is taken, five cycles before it is
taken, and flushes at least 2 and 12 cycles after it was taken. The first instruction that the hart
delivers after the kill must be the loop's first, within 500 cycles. A flush
back to the last block of the page then checks that the next page is walked
again and its first instruction delivered. With two harts the other hart fetches
through fresh pages meanwhile, so both harts share the request register. Each
case runs on every hart after a reset.

.. list-table:: Results of make test-jc_fe (SEED=1), identical on Verilator and the simulator
   :header-rows: 1
   :widths: 52 24 24

   * - Measure
     - One hart
     - Two harts
   * - Cycles run
     - 80,000
     - 60,000
   * - Instructions checked on the true path
     - 27,591
     - 26,578
   * - Compressed instructions
     - 13,303
     - 14,628
   * - 32-bit instructions across blocks, across lines
     - 2,650, 755
     - 1,878, 405
   * - Calls, returns, returns deeper than 16, deepest call
     - 1,647, 1,341, 842, 42
     - 1,121, 715, 208, 44
   * - Indirect jumps, mispredicts resolved, flushes
     - 690, 1,760, 430
     - 834, 2,977, 467
   * - L1I misses, failed fills, back-invalidates
     - 1,413, 102, 1,037
     - 1,974, 419, 1,041
   * - Bus error faults on the first half, on the second half
     - 14, 43
     - 128, 122
   * - PMP faults on the first half, on the second half
     - 145, 0
     - 0, 18
   * - I/O fetch faults, faults above bit 39
     - 28, 34
     - 20, 21
   * - Code changes published by FENCE.I, by back-invalidates
     - 18, 10
     - 12, 9
   * - Back-invalidate storm: reads, instructions checked
     - 214, 382
     - 396, 601
   * - Tag and data injections, parity events
     - 23 and 23, 20 and 12
     - 16 and 16, 16 and 4
   * - Kill sequence under Sv39: cycles, walks answered, walks cancelled,
       kills before the take
     - 2,133, 14, 14, 2
     - 4,428, 42, 27, 4
   * - Checks passed, all four environments and the two fault-kind checks
     - 558,440
     -
   * - Checks failed, assertion failures
     - 0, 0
     -

Twelve deliberate test bugs, each applied to a copy of ``rtl/jc_fe`` and run on
the simulator, were all caught: no install block on a back-invalidate, the fault
offset forced to 0, no data parity check, ICOUNT reversed, no back-invalidate of
a valid line, no FENCE.I invalidation, the wrong straddle half, no queue index
increment, no victim exclusion between the harts, no duplicate-line check, no
room check before DE and no kill of the leftover group. The script that applied
them is not part of the project.

Limitations
~~~~~~~~~~~

* A block that would bring the leftover and the block above eight
  instructions, or that belongs to another hart than the leftover, costs a
  refetch in F3. A hart that misses fetches nothing until its fill ends.
* ``make sim VARIANT=st1 ELF0=intkernel.elf MEMLAT=300`` measures an IPC of
  2.50 against the target of 2.0. ``make synth UNITS=jc_fe HARTED_UNITS=jc_fe``
  meets the 2,780 ps clock with 5 ps to spare by the layout estimate.
* The random environments run in bare mode. Sv39 is exercised only by the
  directed kill sequence above, with one identity-mapped page size. Walk faults,
  the set-index correction, ITLB fences and a kill in the cycle between the
  miss and the loading of the request register are not exercised by
  ``make test-jc_fe``.
* PMP is checked on hits only, and a line is filled before the check.
* A back-invalidate marks every outstanding miss of its line, also one whose
  read has not yet been issued on AR and would read the line after the
  back-invalidate's response. Such a fill serves its fetch once and is not
  installed, where the line could have been installed. This costs another
  read for the next block of the line and never returns older data than the
  rule allows.

Decode and instruction queues
-----------------------------

F3 passes each 16-bit parcel through ``jc_fe_rvc``, which gives the equivalent
32-bit instruction. In the DE stage, ``jc_fe_decode`` takes a group of up to four
instructions of one hart, decodes each one with its own ``jc_fe_dec`` and writes
the micro-ops into that hart's 32-entry instruction queue. Rename sees the four
oldest entries of every queue and pops up to four entries of one hart a cycle.
The micro-op layout is the ``DU_*`` layout of ``jc_uop.vh``.

Each queue is four banks of eight entries. Entry position *p* lives in bank
*p* mod 4, so the four entries of a group fall in four banks and each bank
needs one write and one read port a cycle. The banks are flops, because each
one holds 1,656 bits and no SRAM macro offers four writes and four reads a
cycle. A queue keeps a head pointer, a tail pointer and a count, and every
entry between head and tail is valid.

Fetch groups
~~~~~~~~~~~~

A group transfers in a cycle where ``de_valid_i[0]`` is set and
``de_ready_o`` is set for ``de_hart_i``. The valid bits must fill from slot 0
(``0001``, ``0011``, ``0111`` or ``1111``) and slot 0 is the oldest
instruction. A hart is ready while its queue holds at most 28 entries, so a
group always fits. Ready comes from flops only. It does not count the entries
that rename pops in the same cycle. It is low while ``rst_ni`` is low and at
the first clock edge after reset ends, so the first group can transfer at the
second edge. A group that does not transfer must be
presented again unless a kill of its hart takes it away.

Kills
~~~~~

A hart flush (``flush_valid_i`` for ``flush_hart_i``) and a front-end redirect
(``redirect_valid_i`` for ``redirect_hart_i``) empty that hart's queue at the
next clock edge and drop a group of that hart that is in DE in the same cycle.
The other hart's queue and group are not touched. Branch kills never reach the
queues. No queued instruction has a branch mask yet, and every queued
instruction is younger than any branch rename has seen, so the fetch logic must
raise ``redirect_valid_i`` for a hart whenever a mispredict redirects it.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Same cycle
     - Outcome
   * - Push and pop on one hart
     - Both take effect. The count changes by pushed minus popped.
   * - Push to a hart with more than 28 entries
     - The group does not transfer, even if rename pops in that cycle.
   * - Kill and push on one hart
     - The kill wins. The queue is empty and the group is dropped.
   * - Kill and pop on one hart
     - The queue is empty. Rename must apply the same kill to the entries it pops.
   * - Kill of one hart, push or pop on the other
     - The other hart's push and pop take effect.
   * - Flush and redirect of the same or different harts
     - Every named hart is emptied.
   * - Fetch fault and an illegal encoding in one slot
     - The micro-op carries the fetch fault's cause.

Ports of jc_fe_decode
~~~~~~~~~~~~~~~~~~~~~

``jc_fe_decode`` has the parameter ``NUM_HARTS`` (2 for smt2, 1 for st1). Slot
*s* of a per-slot vector is in bits ``[W*s+W-1:W*s]``, hart *h* of a per-hart
vector in bits ``[W*h+W-1:W*h]``, and slot *s* of hart *h* of the head window
at index ``4*h+s``. Inputs are sampled at the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Core clock.
   * - ``rst_ni``
     - in
     - 1
     - Active-low asynchronous reset. It empties every queue.
   * - ``de_valid_i``
     - in
     - 4
     - Slot holds an instruction. Fills from slot 0.
   * - ``de_hart_i``
     - in
     - 1
     - Hart of the group.
   * - ``de_insn_i``
     - in
     - 4x32
     - Instruction, after expansion for a compressed parcel.
   * - ``de_rvc_i``
     - in
     - 4
     - Instruction came from a 16-bit parcel.
   * - ``de_cinsn_i``
     - in
     - 4x16
     - The 16-bit parcel as fetched. Ignored when ``de_rvc_i`` is clear.
   * - ``de_pc_i``
     - in
     - 4x41
     - PC of the instruction.
   * - ``de_exc_i``
     - in
     - 4
     - Fetch fault on this instruction.
   * - ``de_cause_i``
     - in
     - 4x6
     - Cause of the fetch fault.
   * - ``de_pred_taken_i``
     - in
     - 4
     - Predicted taken.
   * - ``de_pred_target_i``
     - in
     - 4x41
     - Predicted target.
   * - ``de_bpq_i``
     - in
     - 4x6
     - Branch prediction queue index.
   * - ``de_ready_o``
     - out
     - NUM_HARTS
     - Hart accepts a group this cycle. From flops.
   * - ``redirect_valid_i``
     - in
     - 1
     - Front-end redirect, which empties the hart's queue.
   * - ``redirect_hart_i``
     - in
     - 1
     - Hart of the redirect.
   * - ``flush_valid_i``
     - in
     - 1
     - Hart flush, which empties the hart's queue.
   * - ``flush_hart_i``
     - in
     - 1
     - Hart being flushed.
   * - ``iq_count_o``
     - out
     - NUM_HARTSx6
     - Entries in the queue, 0 to 32. From flops. Fetch uses it for ICOUNT.
   * - ``iq_full_o``
     - out
     - NUM_HARTS
     - Queue holds 32 entries. From flops.
   * - ``iq_valid_o``
     - out
     - NUM_HARTSx4
     - Head window slot holds an entry. Slot 0 is the oldest. From flops.
   * - ``iq_uop_o``
     - out
     - NUM_HARTSx4x207
     - Micro-ops of the head window (``DU_W`` bits each). From flops.
   * - ``ren_pop_hart_i``
     - in
     - 1
     - Hart that rename pops from.
   * - ``ren_pop_count_i``
     - in
     - 3
     - Entries popped from that hart's head, 0 to 4. Must not exceed the valid window.

With ``NUM_HARTS`` set to 1, hart inputs must be 0.

Ports of jc_fe_rvc and jc_fe_dec
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both modules are combinational.

.. list-table::
   :header-rows: 1
   :widths: 22 14 6 8 50

   * - Module
     - Port
     - Dir
     - Width
     - Meaning
   * - ``jc_fe_rvc``
     - ``cinsn_i``
     - in
     - 16
     - Parcel.
   * - ``jc_fe_rvc``
     - ``insn_o``
     - out
     - 32
     - Equivalent 32-bit instruction, or zero for an illegal parcel.
   * - ``jc_fe_rvc``
     - ``illegal_o``
     - out
     - 1
     - Parcel is reserved or illegal in RV64C.
   * - ``jc_fe_dec``
     - ``insn_i``
     - in
     - 32
     - Instruction, expanded when compressed.
   * - ``jc_fe_dec``
     - ``rvc_i``
     - in
     - 1
     - Instruction came from a parcel.
   * - ``jc_fe_dec``
     - ``cinsn_i``
     - in
     - 16
     - Parcel as fetched.
   * - ``jc_fe_dec``
     - ``pc_i``, ``pred_taken_i``, ``pred_target_i``, ``bpq_i``
     - in
     - 41, 1, 41, 6
     - Passed to the micro-op.
   * - ``jc_fe_dec``
     - ``exc_i``, ``cause_i``
     - in
     - 1, 6
     - Fetch fault and its cause.
   * - ``jc_fe_dec``
     - ``uop_o``
     - out
     - 207
     - Micro-op in the ``DU_*`` layout.

Compressed parcels
~~~~~~~~~~~~~~~~~~

``jc_fe_rvc`` expands every RV64C parcel of quadrants 0, 1 and 2 to the
instruction the C chapter of the unprivileged ISA manual names for it. The
RV32-only codes take their RV64 meaning, so the C.FLW, C.FSW, C.FLWSP, C.FSWSP
and C.JAL bit patterns expand as C.LD, C.SD, C.LDSP, C.SDSP and C.ADDIW. HINTs
expand to their 32-bit HINT and are legal, for example C.NOP with a nonzero
immediate, C.ADDI with a zero immediate, C.LI, C.LUI, C.MV, C.ADD and C.SLLI
with rd=x0, and the shifts with a zero shift amount. The expander sets
``illegal_o`` and gives the all-zero word for these parcels:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parcel
     - Reason
   * - ``0000``
     - The all-zero parcel is defined illegal.
   * - C.ADDI4SPN with nzuimm=0
     - Reserved.
   * - Quadrant 0, funct3=100
     - Reserved.
   * - C.ADDIW with rd=x0
     - Reserved.
   * - C.LUI and C.ADDI16SP with a zero immediate
     - Reserved, for every rd.
   * - Quadrant 1, funct3=100, bit 12 set, bits 6:5 = 10 or 11
     - Reserved.
   * - C.LWSP and C.LDSP with rd=x0
     - Reserved.
   * - C.JR with rs1=x0
     - Reserved.
   * - Bits 1:0 = 11
     - Not a compressed parcel.

The decoder rejects the all-zero word because its bits 1:0 are not 11, so F3
can carry the expansion alone.

Legal encodings
~~~~~~~~~~~~~~~

``jc_fe_dec`` accepts every RV64I, M, A, F, D, Zicsr and Zifencei instruction
and ECALL, EBREAK, MRET, SRET, WFI and SFENCE.VMA. It marks every other encoding
illegal, with ``DU_EXC`` set and ``DU_CAUSE`` equal to ``CAUSE_ILLEGAL``. The
following encodings are illegal:

- Any word whose bits 1:0 are not 11 or whose bits 4:2 are 111.
- A static rounding mode of 101 or 110 in any instruction that has an rm
  field, FCVT.D.S, FCVT.D.W and FCVT.D.WU included.
- FP instructions with fmt H or Q, and FP loads and stores other than FLW,
  FLD, FSW and FSD.
- SLLIW, SRLIW and SRAIW with bit 25 set, and SLLI, SRLI and SRAI with bits
  31:26 other than those of the base encodings.
- FSQRT, FCLASS and the FMV instructions with a nonzero rs2 field.
- FCVT between formats other than S from D and D from S, and FCVT to or from
  an integer with rs2 above 3.
- LR with a nonzero rs2 field.
- ECALL, EBREAK, MRET, SRET and WFI with any other field set, and SFENCE.VMA
  with a nonzero rd.
- Every encoding of an extension the core does not implement, for example
  URET, DRET and the encodings of Zba, Zbb, Zfa, Zfh, Zicbom, Zabha and Zacas.

FENCE with any fm, rs1 and rd, and FENCE.I with any imm, rs1 and rd, are legal,
because the ISA asks base implementations to ignore these fields. FENCE.TSO is
FENCE with fm=1000. The decoder does not check the privilege mode, the CSR
address, mstatus.FS or a dynamic rounding mode. The ROB raises those exceptions
when the instruction reaches its head.

A fetch fault takes priority over an illegal encoding. The micro-op then carries
the fetch cause.

Micro-op fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Rule
   * - ``DU_FU``, ``DU_OP``
     - Class and operation of ``jc_uop.vh``. Loads and stores give
       ``{unsigned, size}`` in ``DU_OP``. An illegal or faulting instruction
       has ``FU_NONE`` and operation 0.
   * - ``DU_WORD``
     - Set for the W forms of OP-IMM-32 and OP-32 (M included) and for the .W
       atomics.
   * - ``DU_FMT``
     - 1 for double. For FCVT between formats it names the result, and the
       source is the other format. For FCVT to or from an integer it names the
       FP side. It selects FMV.X.W (0) or FMV.X.D (1), FMV.W.X (0) or FMV.D.X (1),
       FLW or FLD and FSW or FSD. Zero for non-FP instructions.
   * - ``DU_RM``
     - The rm field for instructions that have one (FMA, FADD, FSUB, FMUL, FDIV,
       FSQRT and every FCVT). Zero otherwise.
   * - ``DU_CVT``
     - For FCVT to or from an integer, the integer type (W, WU, L, LU) from
       rs2 bits 1:0. Zero otherwise.
   * - ``DU_USE_IMM``
     - Set for OP-IMM, OP-IMM-32, LUI, AUIPC, JAL, JALR, loads and stores
       (FP included) and the CSR immediate forms.
   * - ``DU_IMM``
     - The immediate sign-extended to 32 bits: I and S immediates, B and J
       offsets in bytes, U immediates as imm[31:12] shifted left by 12. Shifts
       by an immediate hold the shift amount alone, zero-extended. CSR
       instructions hold the CSR address, FENCE holds fm, pred and succ
       (instruction bits 31:20) zero-extended, atomics hold aq in bit 1 and rl
       in bit 0. Zero otherwise.
   * - ``DU_RD``, ``DU_RD_WE``, ``DU_RD_FP``
     - ``DU_RD_WE`` is set when the instruction writes rd, except for an
       integer rd of x0. FP rd f0 is written. ``DU_RD`` is zero when
       ``DU_RD_WE`` is clear.
   * - ``DU_RS1``, ``DU_RS2``, ``DU_RS3`` and their enables
     - An enable is set when the instruction reads that register, also for x0
       (rename treats x0 as zero). SFENCE.VMA reads rs1 and rs2, and the unit
       that executes it tells x0 apart from the number. LR reads no rs2. The
       CSR immediate forms put zimm in ``DU_RS1`` with ``DU_RS1_EN`` clear.
       ``DU_RS3`` is always an FP register. An unused register field is zero.
   * - ``DU_RVC``, ``DU_PC``, ``DU_PRED_*``, ``DU_BPQ``
     - Copied from the inputs, also for faults.
   * - ``DU_INSN``
     - The bits as fetched. A compressed instruction has its parcel zero-extended.
   * - ``DU_EXC``, ``DU_CAUSE``
     - Fetch fault and its cause, else ``CAUSE_ILLEGAL`` for an illegal
       encoding, else zero.
   * - ``DU_CALL``, ``DU_RET``
     - The return-address stack hints of the unprivileged ISA manual. JAL and
       JALR with rd of x1 or x5 push (``DU_CALL``). JALR with rs1 of x1 or x5
       pops (``DU_RET``) unless rd is also x1 or x5 and equal to rs1. Both are
       set for pop then push.

Verification
~~~~~~~~~~~~

``make test-jc_fe_dec`` builds the test vectors with the GNU assembler and
disassembler and runs one testbench on Verilator and on the simulator. The
case lists in ``dv/tests/cases/decode`` hold one assembly line per case. The
generator in ``dv/units/jc_fe_dec`` assembles each 32-bit line without
compression, each compressed line with compression and its written 32-bit
equivalent without it, and derives the expected fields from the assembly text
through its own table of the ISA. It adds every parcel of quadrants 0 to 2,
judged by the disassembler, and a seeded sweep of 32-bit words, judged by the
disassembler and reassembled from its text to prove that the text holds the
whole encoding. Where the disassembler and the ISA disagree, the generator
applies the rule above: FENCE and FENCE.I with reserved fields and the exact
conversions with a nonzero rm are legal, URET, DRET, C.ADDI16SP with a zero
immediate and the all-zero parcel are illegal. Three percent of the vectors
carry a fetch fault. The testbench then drives random groups, pops, flushes,
redirects and resets into ``jc_fe_decode`` with two harts and with one,
compares every output with a reference queue, and checks the queue invariants
with bound assertions.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Result of ``make test-jc_fe_dec`` (SEED=1)
     - Count
   * - Vectors
     - 70,097
   * - Case list lines (compressed, illegal)
     - 809 (134, 128)
   * - Parcels of quadrants 0 to 2 (illegal)
     - 49,152 (2,409)
   * - Parcels with bits 1:0 = 11
     - 64
   * - 32-bit words, directed and random (illegal)
     - 72 and 20,000 (8,961)
   * - Random words judged by the rules above
     - 188
   * - Vectors with a fetch fault
     - 2,106
   * - Queue cycles, two harts and one hart
     - 20,000 each
   * - Failures on either simulator
     - 0
