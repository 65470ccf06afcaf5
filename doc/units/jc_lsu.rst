jc_lsu load/store unit
======================

jc_lsu holds the 32-entry load queue (LQ) and the 24-entry store queue (SQ) shared by the harts,
generates the addresses of both memory pipes, searches older stores for forwarding, checks memory
ordering, drains committed stores into jc_dc, performs I/O loads, LR, SC and AMOs at the ROB head and
keeps the 512-byte runahead cache. It owns the two register write ports of the memory pipes. The top
module has ``parameter NUM_HARTS = 2`` (1 for st1).

Pipeline
--------

=====  ======================================================================================
stage  work
=====  ======================================================================================
EX     address add (rs1 plus the immediate, rs1 alone for an atomic, whose immediate holds
       aq and rl), fold of the 64-bit address to 41 bits,
       misalignment check, DTLB request with the base register's page, page-offset match of
       older stores, runahead cache word read, store data alignment and SQ data write
TG     DTLB result, page-crossing check, PMA I/O check, full SQ match and youngest older
       store, outcome of the load or store address, LQ or SQ address write, request to jc_dc
DA     forwarding mask, data and stall to jc_dc
LW     early outcome of jc_dc (``dc_lw_ok_i``), cancel to jc_iq
RES    result of jc_dc, register write, LQ state update
=====  ======================================================================================

A load on P4 or P5 reaches jc_dc in TG only when translation passed, the address stays in the
base register's page, it is not I/O and no older atomic or predicted store blocks it. The SQ search
runs in two halves: EX compares the page offset (address bits 11:3) and byte masks of the older
stores, and TG compares the physical page and picks the youngest match with the SQ age matrix. What
TG finds later (a store that must be waited for, a runahead INV) reaches jc_dc in DA as a forwarding
stall, so jc_dc drops the load without an MSHR request.

A load or store address whose address falls in another page than its base register replays. Every
replay is made by jc_lsu itself from the address kept in its queue entry, so the replayed access
uses the computed page and cannot cross again. jc_iq frees a memory micro-op once it has issued.

Cancel and register write
~~~~~~~~~~~~~~~~~~~~~~~~~

A load writes its register in RES (E+4) on its own pipe's write port exactly when it went to jc_dc
without a forwarding stall and jc_dc raised ``dc_lw_ok_i`` for it in LW (E+3). For a load that jc_iq
issued, ``ld_cancel_o`` of the pipe is high in LW in every other case, so the dependents that jc_iq
woke in E+2 are dropped before their EX in E+4. A wakeup carries no INV, so a load of a hart in
runahead keeps its wakeup only when jc_dc also raised ``dc_lw_hit_i``: it hit the L1D or took every
byte from an older store or the runahead cache. Its dependents then run at the load-to-use latency
of a normal load. Every other runahead load is cancelled and writes its INV value later. When jc_dc
finds a data error in LW after promising the outcome, the load still writes in E+4 and completes
with ``mem_cmp_replay_o`` (REPLAY) or with cause 24 (POISON), so the hart flush at the ROB head
removes every dependent. A runahead load that kept its wakeup and then meets an uncorrectable word
completes INV but writes the word valid, as the wakeup promised. Pseudo-retirement takes no flush,
so its dependents keep the value, which can only misdirect a prefetch. A cancelled load writes in
E+4 or later, in the later case through a write port that no pipe claims in that cycle (a fill, an
INV completion or the head engine).

The pipes claim their write ports from flops, and a kill of the RES cycle only drops the write.
Fills, INV writes and the head engine take the ports that no pipe claims, in that order.

Every completion also carries the physical line of the entry's address (``mem_cmp_line_o``), so
that jc_rob logs POISON_TRAP with the line that found the error. A load that meets a poisoned
word, and an LR or AMO whose locked read returns poison, gives the line of its own access. An
access whose walk ended in a fault has no physical address, so the entry takes the line of the
failed PTE from the walk answer (``dans_line_i``) in its place, and its completion carries that
line.

Loads with an INV source
~~~~~~~~~~~~~~~~~~~~~~~~

jc_iq issues a micro-op whose source is INV with ``p4_src_inv_i`` or ``p5_src_inv_i`` high, and it
makes no access. A load completes INV through an INV register write. A store address part
completes the store INV without an address, so pseudo-retirement does not write the runahead
cache. A store data part marks the data INV, so a load that finds the store returns INV and the
runahead cache takes the bytes as INV.

Replays and issue slots
~~~~~~~~~~~~~~~~~~~~~~~

An entry waits for one of these before it replays: nothing (bank conflict, ECC repair, TLB
replay, page crossing, an older store address of the same hart in TG of the other pipe that is
younger than the load's youngest matching store), the data of the
youngest older overlapping store (full cover), that store leaving the SQ (partial cover), the address
of the store its store set predicts, the walk answer (DTLB miss) or the commit of an older atomic.
Ready entries are picked in turn. The LQ and the SQ each keep a pointer. P4 takes the first
ready LQ entry at or after the LQ pointer, counting up and wrapping, and P5 takes the first ready
SQ entry at or after the SQ pointer or, with none, the last ready LQ entry in the same order, which
differs from P4's whenever two are ready. Each pointer then moves to the entry after its queue's
pick by P4 or by a store. A pick is made in every cycle in which its queue has a ready entry, so
an entry that stays ready is picked within 32 cycles (a load) or 24 cycles (a store address),
whatever the other entries do. This matters because a parked translation waiter of jc_mmu keeps
its slot until its own access replays, and with a fixed priority the entries that find no free
waiter and replay at once could take every pick. The unit picks up to two ready entries a cycle,
raises ``slot_req_o`` of the pipe in the next cycle
and injects the entry into EX two cycles after that. jc_iq must not grant an operation to a pipe in
a cycle in which its ``slot_req_o`` bit is high. The picks are made from flops, and a pick whose
entry is killed in the pick cycle is dropped, because the entry could be allocated again before
the injection.

Queues
------

Rename takes entries from the offers in ``lq_free_idx_o`` and ``sq_free_idx_o``: the j-th lane that
needs an entry takes offer j, and an AMO, LR or SC takes one of each. The offers are registered.
Offers that rename did not take stay at the front of the next list. An entry freed at a clock edge,
by commit, drain, pseudo-retirement or a kill, is offered at the earliest from the cycle after that
edge and never while it is valid. ``lq_used_o`` and ``sq_used_o`` count the entries each hart holds
including the allocations of the cycle before; an entry freed in that cycle may still be counted.

Age is kept per queue with an age matrix within a hart. Each LQ entry also records at dispatch which
SQ entries of its hart are older than it. Loads leave at commit. Stores are marked committed at commit
and leave when jc_dc reports them written (``dr_done_valid_i``), or when the I/O write is accepted.
Atomics leave at commit. Pseudo-retired loads and stores leave at pseudo-retirement.

Both kills apply to every entry and stage in the cycle they arrive. A committed store is never killed.
A killed load is not written in its kill cycle.

Forwarding and ordering
-----------------------

=============================================  ================================================
case                                           outcome
=============================================  ================================================
youngest older overlapping store covers every  the load takes the store's bytes (full forward)
byte and its data is present
it covers every byte, data not present         the load waits for the data and replays
it covers only some bytes                      the load waits until the store leaves the SQ
store of the other hart                        never searched; the load sees it once written
store address meets a younger executed load    the load is marked unless it took its data from
of its hart on an overlapping byte             this store or a younger one still in the SQ;
                                               the store-set predictor is trained
line leaves the L1D (``lev_kind_i`` 0)         every executed uncommitted load of the line is
                                               marked, of both harts, except the load at its
                                               hart's ROB head
other hart's store writes the line (1)         every executed uncommitted load of the line is
                                               marked
load served by a fill that is not installed    marked unless it is at its hart's ROB head
load younger than an uncommitted LR, SC or     waits until the atomic has left the SQ
AMO of its hart
=============================================  ================================================

A load counts as executed from the end of its TG cycle until it is sent back for replay. A load that
is in TG in the cycle of a line event is marked as well. A store address is checked against the
executed loads one cycle after its TG, which is in time because a load beside it in TG replays, and
the store completes no earlier than that check. A store that has left the SQ was committed, so it is
older than any store whose address is still to come, and a load that took its data from it loses the
exemption. A mark is reported on ``mem_cmp`` with ``mem_cmp_replay_o`` high once the load has its
result. Port h carries the oldest unreported mark of hart h and a mark goes ahead of every
completion, so a mark never reaches jc_rob after the completion of an older load that could commit
first. A mark of a load that is still in the pipe, waiting to replay or owing its INV write stays
unreported, because jc_rob counts a mark as a completion and could pseudo-retire the load and free
its entry while the load is in flight. A load that replays before its mark is reported loses the
mark. jc_dc must report line events no later than the cycle after the line changes.

The store-set predictor has a 128-entry SSIT per hart indexed by PC bits 7:1 and a 32-entry LFST per
hart holding the SQ entry of the last dispatched store of each set. A load that finds a set waits for
the address of that store. Training joins the load and the store in the lower set number. All sets are
cleared every 32,768 cycles.

Head operations and drain
-------------------------

Committed stores drain oldest first per hart, one store a cycle into jc_dc. I/O stores go to the I/O
write channel in the same per-hart order, alternating between the harts. Each hart has an output
register for jc_dc, and the I/O write channel has one, each holding a store and its payload until it
is accepted. A hart whose staged store is not accepted stages no other, so the two channels keep the
hart's order. jc_dc has a ready per hart (``dr_ready_i``). The drain port presents the staged store
of a hart whose ready is high, alternating between the harts when both are, and otherwise the
staged store of the hart whose turn it is, so a hart whose drain queue in jc_dc is full never holds
back the other hart's stores. At most eight I/O writes
of a hart wait for their responses. ``drain_done_o`` of a hart is high while it holds no committed
store, no I/O write waits for its response and ``dr_fill_wait_i`` from jc_dc is low for the hart, that
is, no MSHR that holds a store of the hart still waits for its fill. FENCE, SFENCE.VMA, satp
writes, FENCE.I and atomics use it.
A store counts as committed from the cycle its commit arrives on ``cm_*``. That commit arrives
in the second cycle in which the next instruction of the hart is at the ROB head, so
``drain_done_o`` is valid for the head instruction from its second cycle there. jc_rob's
engine reads it no earlier, because it enters its drain phase in the cycle after it starts.

One engine performs I/O loads, LR, SC and AMOs. It starts an operation at the hart's ROB head, from
flops, and does not start one whose entry is killed in that cycle: an
atomic once the hart's stores have drained, an I/O load once the hart has no I/O store left and every
I/O write has its response. jc_rob shows an instruction as the head before the commit of the store
ahead of it reaches ``cm_*``, so the engine also waits while a store older than the operation is
still in the SQ (any store of the hart for an atomic, an I/O store of the hart for an I/O load). It
raises ``lsu_hold_req_o`` and sends the request only after
``hold_ack_i``, so interrupts are held before the request is accepted. SC and AMO send the locked
write in the cycle after the response (mask zero when the SC fails, after an error or when the
operation was killed). The engine computes the AMO result and writes the stored value into the SQ
entry for the commit trace.

Runahead
--------

While ``ra_active_i`` of a hart is high its loads go to jc_dc with ``dc_tg_ra_o`` set, and loads that
would wait on a store, hit INV bytes or fault complete INV. So does a load whose youngest older
overlapping store is an LR, SC or AMO, which writes nothing in runahead. At ``ra_enter_i`` the hart's loads that
wait on an MSHR complete INV, and so does a load whose MISS result arrives in that cycle. jc_dc
must drop them from its MSHRs in the same cycle. LR, SC and AMOs
and I/O loads of the hart complete INV and never reach the locked path or the bus. A completion with
INV is sent only after the INV register write. An LR, SC or AMO that has already completed with an
exception before the hart enters runahead keeps that completion and gets no INV write.

The runahead cache holds 64 direct-mapped words of 8 bytes indexed by physical address bits 8:3 and
tagged with the hart and bits 39:9, with a valid and an INV bit per byte. Stores write it one cycle
after pseudo-retirement if their hart is still in runahead then, bytes of a store without data are
INV, and a word of another address or hart is replaced. A runahead load reads it after the SQ: all its bytes valid and none INV give data, some
bytes give INV, none go to jc_dc. A word of the other hart never hits. ``ra_exit_i`` clears the
hart's words.

The load reads the word in EX and compares the tag in TG. A store reaches the array one cycle after
it leaves the SQ, so the read misses the stores that left the SQ in the cycle before EX and in EX.
TG therefore applies the pseudo-retired stores of its own cycle and of the cycle before to the word
it read, in program order and with the array's replacement rule, and a younger load always finds an
older store of its period either in the SQ or in the word, unless another store replaced it.

The first LQ entry that a hart takes after its ``ra_exit_i`` holds the blocking load, fetched again.
The entry is marked at dispatch, and any other flush of the hart before that dispatch cancels the
mark. ``ra_blk_err_i`` is registered once. While the registered bit of the entry's hart is high,
the marked load completes in TG with a load access fault (cause 5, tval its address) after
translation, and it is not sent to jc_dc, because the fill that ended the period failed and the
load must not read the line again. A translation fault or replay goes ahead of this fault.

A refetched load whose lookup comes before ``ra_blk_err_i`` arrives, and every other load that a
runahead entry detached from a fill that failed, is ended by jc_dc instead: the result status ERR
(5) completes the load with a load access fault (cause 5, tval its address), like POISON with
cause 24.

Ports
-----

H is ``NUM_HARTS``. Per-hart fields hold hart h in slice h, per-lane and per-pipe fields slice k.
Pipe 0 is P4 and pipe 1 is P5. Inputs are sampled at the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning and timing
   * - clk_i, rst_ni
     - in
     - 1 each
     - clock, active-low asynchronous reset
   * - brk_valid_i, brk_mispredict_i, brk_tag_i
     - in
     - 1, 1, 4
     - branch resolution, kill bus
   * - flush_valid_i, flush_hart_i
     - in
     - 1, 1
     - hart flush, kill bus
   * - ra_active_i, ra_enter_i, ra_exit_i
     - in
     - H each
     - runahead level, entry and exit pulses
   * - ra_blk_err_i
     - in
     - H
     - the blocking fill of the hart's last period ended with an error, jc_ra ``ra_blk_err_o``
   * - ds_valid_i, ds_hart_i, ds_rob_row_i
     - in
     - 4, 1, 5
     - dispatched lanes of jc_ren
   * - ds_uop_i, ds_mask_i
     - in
     - 4*DU_W, 4*16
     - decoded micro-ops and branch masks
   * - ds_pdst_we_i, ds_pdst_i
     - in
     - 4, 4*8
     - destination of loads and atomics
   * - ds_lq_i, ds_lq_idx_i, ds_sq_i, ds_sq_idx_i
     - in
     - 4, 20, 4, 20
     - entries taken by the lanes
   * - lq_free_cnt_o, lq_free_idx_o
     - out
     - 3, 4*5
     - LQ offers, registered
   * - sq_free_cnt_o, sq_free_idx_o
     - out
     - 3, 4*5
     - SQ offers, registered
   * - lq_used_o, sq_used_o
     - out
     - H*6 each
     - entries held per hart, registered
   * - p4_valid_i, p4_hart_i, p4_rob_id_i
     - in
     - 1, 1, 7
     - load issued on P4, in EX (jc_iq ``p4_*_o``)
   * - p4_src_inv_i
     - in
     - 1
     - its base register is INV: complete it INV without an access
   * - p4_br_mask_i, p4_lq_idx_i
     - in
     - 16, 5
     - its mask and LQ entry
   * - p4_rs1_i, p4_imm_i
     - in
     - 64, 32
     - base register and immediate
   * - p5_valid_i, p5_kind_i
     - in
     - 1, 2
     - P5 operation in EX (jc_iq ``p5_*_o``): 0 load, 1 store or AMO address, 2 store or AMO
       data
   * - p5_src_inv_i
     - in
     - 1
     - its source is INV: complete it INV without an access
   * - p5_hart_i, p5_rob_id_i, p5_br_mask_i
     - in
     - 1, 7, 16
     - its hart, ROB ID and mask
   * - p5_lq_idx_i, p5_sq_idx_i
     - in
     - 5, 5
     - its LQ and SQ entries
   * - p5_rs1_i, p5_imm_i, p5_rs2_i
     - in
     - 64, 32, 64
     - base, immediate, store data
   * - slot_req_o
     - out
     - 2
     - no grant to the pipe this cycle (jc_iq ``lsu_slot_req_i``), registered
   * - ld_cancel_o
     - out
     - 2
     - in LW (E+3): the load of the pipe that jc_iq issued will not write in E+4 (jc_iq
       ``ld_cancel_i``)
   * - wb_valid_o, wb_fp_o, wb_prd_o
     - out
     - 2, 2, 2*8
     - register write ports of the pipes (jc_iq ``ld4_wb_*``, ``ld5_wb_*``)
   * - wb_data_o, wb_inv_o
     - out
     - 2*64, 2
     - value (FLW NaN-boxed), INV flag
   * - dtlb_valid_o .. dtlb_br_mask_o
     - out
     - per port
     - DTLB request in EX (hart, base page, address, size, store, ROB ID, mask)
   * - dtlb_status_i, dtlb_cause_i, dtlb_paddr_i
     - in
     - 2*2, 2*6, 2*40
     - DTLB result in TG
   * - dans_valid_i, dans_hart_i, dans_rob_id_i
     - in
     - 1, 1, 7
     - walk answer to a waiting requester
   * - dans_kind_i, dans_cause_i
     - in
     - 2, 6
     - retry, fault or INV, and cause
   * - dans_line_i
     - in
     - 34
     - with a fault, the physical line of the PTE that ended the walk
   * - dc_tg_valid_o .. dc_tg_ra_o
     - out
     - per pipe
     - load request to jc_dc in TG (hart, ROB ID, mask, LQ entry, paddr, size, unsigned,
       runahead); jc_dc takes no ROB ID
   * - dc_da_fwd_mask_o, dc_da_fwd_data_o
     - out
     - 2*8, 2*64
     - forwarded bytes in DA
   * - dc_da_fwd_stall_o
     - out
     - 2
     - the load must not use the cache in DA
   * - dc_lw_ok_i
     - in
     - 2
     - in LW: jc_dc will end the load HIT or INV unless LW finds a data error (jc_dc
       ``ld_lw_ok_o``)
   * - dc_lw_hit_i
     - in
     - 2
     - in LW: jc_dc will end the load HIT unless LW finds a data error (jc_dc ``ld_lw_hit_o``)
   * - dc_res_valid_i, dc_res_status_i
     - in
     - 2, 2*3
     - jc_dc result the cycle after LW (jc_dc ``ld_res_*``)
   * - dc_res_data_i
     - in
     - 2*64
     - aligned and extended value
   * - fl_valid_i, fl_ready_o, fl_lq_idx_i
     - in/out
     - 1, 1, 5
     - load served by a fill; ready is combinational
   * - fl_data_i, fl_err_i, fl_poison_i, fl_noinst_i
     - in
     - 64, 1, 1, 1
     - value, bus error, poison, not installed
   * - lev_valid_i, lev_kind_i, lev_hart_i, lev_line_i
     - in
     - 2, 2, 2, 2*34
     - line events: eviction or store of a hart
   * - dr_valid_o, dr_ready_i, dr_hart_o
     - out/in
     - 1, H, 1
     - committed store to jc_dc's drain port, from the harts' stage flops, the hart chosen by
       the ready of each hart; each hart's staged store is held until taken
   * - dr_sq_idx_o, dr_paddr_o, dr_mask_o, dr_data_o
     - out
     - 5, 37, 8, 64
     - its entry, word address (physical address bits 39:3), bytes, data
   * - dr_done_valid_i, dr_done_sq_idx_i
     - in
     - 1, 5
     - the store is written to the L1D
   * - io_rd_req_valid_o .. io_rd_req_size_o
     - out
     - 1, 1, 40, 2
     - I/O read, payload of jc_biu's dc_io_rd_req port
   * - io_rd_req_ready_i
     - in
     - 1
     - accepted
   * - io_rd_rsp_valid_i, io_rd_rsp_data_i, io_rd_rsp_err_i
     - in
     - 1, 64, 1
     - response, taken at once
   * - io_wr_req_valid_o .. io_wr_req_strb_o
     - out
     - 1, 1, 40, 2, 64, 8
     - I/O write, payload of jc_biu's dc_io_wr_req port, from flops, held until ready
   * - io_wr_req_ready_i
     - in
     - 1
     - accepted
   * - io_wr_rsp_valid_i, io_wr_rsp_hart_i
     - in
     - 1, 1
     - write response, taken at once
   * - lk_req_valid_o, lk_req_ready_i
     - out/in
     - 1, 1
     - locked read-modify-write request
   * - lk_req_hart_o, lk_req_kind_o, lk_req_paddr_o, lk_req_size_o
     - out
     - 1, 2, 40, 2
     - hart, kind (0 LR, 1 SC, 2 AMO), address, size; jc_dc takes no size
   * - lk_rsp_valid_i, lk_rsp_data_i
     - in
     - 1, 64
     - old aligned word
   * - lk_rsp_err_i, lk_rsp_poison_i, lk_rsp_resv_i
     - in
     - 1, 1, 1
     - bus error, poison, SC reservation valid
   * - lk_wr_valid_o, lk_wr_data_o, lk_wr_mask_o
     - out
     - 1, 64, 8
     - write and unlock, the cycle after the response of an SC or AMO
   * - head_valid_i, head_id_i
     - in
     - H, H*7
     - ROB head of each hart
   * - cm_valid_i, cm_hart_i, cm_ra_i
     - in
     - 4, 4, 4
     - commit or pseudo-retirement lanes
   * - cm_lq_i, cm_lq_idx_i, cm_sq_i, cm_sq_idx_i
     - in
     - 4, 20, 4, 20
     - entries of the lanes
   * - mem_cmp_valid_o .. mem_cmp_replay_o
     - out
     - 2 ports
     - completion to jc_rob (hart, ROB ID, exception, cause, tval, walk, physical line, INV,
       replay), registered
   * - sq_lk_valid_i, sq_lk_idx_i
     - in
     - 4, 20
     - trace lookup at commit
   * - sq_lk_store_o, sq_lk_addr_o, sq_lk_mask_o, sq_lk_data_o
     - out
     - 4, 4*64, 4*8, 4*64
     - store performed, virtual address, mask and data, the next cycle
   * - lsu_hold_req_o, hold_ack_i
     - out/in
     - H, H
     - interrupt hold request and grant
   * - dr_fill_wait_i
     - in
     - H
     - a store of the hart in jc_dc waits for its line's fill
   * - drain_done_o
     - out
     - H
     - no committed store left, none waiting for a fill

Where requests meet
-------------------

=============================================  ================================================
requests in one cycle                          outcome
=============================================  ================================================
store address in TG and a load in TG of the    the load replays and sees the store address
other pipe, overlapping
store address in TG and a load in EX           the load's page-offset match includes the store
store data in EX and its address in TG         the data is aligned with that address
commit and flush of a store                    the store stays, committed
fill and runahead entry for one load           the load completes INV
MISS result and runahead entry for one load    the load completes INV
mark and replay outcome of one load            the mark is dropped (a mark is reported only
                                               after the load's result)
two marks of one hart                          the older is reported first
replay pick, completion or head-engine start   the pick is dropped, the completion is not
and a kill of its entry                        reported, the operation does not start
register write of RES and a kill of the load   the write port stays claimed and writes nothing
two committed stores of a hart, one I/O        the second is staged only after the first is
                                               accepted
=============================================  ================================================

Verification
------------

``make test-jc_lsu`` runs ``dv/units/jc_lsu/tb_jc_lsu.sv`` on Verilator and on the simulator with
one and with two harts, seed 1, 4,000 cycles of traffic in two halves with a reset in mid-traffic
and traffic from the first cycle after it. The testbench was written by the unit's designer, so it
is not an independent check of the unit. It plays jc_ren, jc_iq (random issue timing, slot requests
honoured, INV sources in runahead), jc_mmu (identity translation by the base page, walks, faults,
retries), jc_dc (hits, misses, replays, the early outcome in LW, data errors after it, poison, fills
with errors and not installed, drains, evictions, line events, the locked path with a reservation of
the whole address), jc_biu's I/O channels and jc_rob (in-order commit with one hart flush a cycle,
traps, replays by flush, random flushes and branch kills, hold grants, pseudo-retirement). An LR is
often followed by an SC to its address or to the next word, so SC succeeds and fails in every run.
Its reference follows each hart in program order from memory, the hart's committed stores and, for
words the other hart writes, the values the word held since the load read it. It checks every
committed load value, every trap cause and tval, every drain and I/O write against the oldest
committed store, every trace lookup, the locked writes against the AMO arithmetic of the ISA, SC
results, I/O read ordering, that a load not cancelled in E+3 writes in E+4 and that no load is
cancelled after jc_dc promised its outcome (a hit, for a runahead load), that a runahead load keeps
its wakeup only with a promised hit, use counts, that every mark has a cause, that every
scenario occurred (SC success and failure among them) and that all entries are free after the
traffic. A runahead load's value is checked against the memory view with the hart's older stores
over it: a store whose address was known at the load's TG must be seen while it was in the SQ then,
or when it had pseudo-retired before that TG and no later store could have replaced or changed its
runahead cache word. Any other store may be missed, and memory may stand as it did at the load's
read. The run counts the runahead loads that kept their wakeup and those owed a store that left
the SQ one or two cycles before their TG. The testbench holds ``ra_blk_err_i`` low, so the fault of a
refetched blocking load is checked only by the top-level tests. ``dv/sva/jc_lsu_rpl_checker.sv`` is bound into the
replay picks and asserts that no entry stays ready and unpicked for 32 cycles (LQ) or 24 (SQ).
It fired on a copy that never picked SQ entry 3. The unit traffic starved no entry with the
former lowest-index pick either (seeds 1 to 6 with two harts, run by hand), so the bench does not
reproduce the smt2 hang that the rotating pick removes. ``dv/sva/jc_lsu_checker.sv``
is bound into the unit (offers, allocation, drain order and held payload, handshakes, the locked
path and I/O reads only under a granted hold and never in runahead).

Seeds 2 to 7 on Verilator, seeds 2 and 3 on the simulator, each with one and with two harts, and
12,000 cycles of traffic on Verilator with two harts were run by hand outside ``make test`` and
passed. With the TG pass of the runahead cache writes, seeds 1 to 24 on Verilator with one and with
two harts were run by hand: all value checks passed, and seeds 4 and 17 with one hart missed one
scenario each (an SC that succeeds, a fill not installed). A copy with that pass removed failed
the runahead value check on 12 of the 24 seeds with two harts. A word access at offset 4 of its doubleword that the unit wrongly took as misaligned was
found by a core-level test, not by this testbench, which then trusted the unit's exception report;
it now checks every exception against the faults it caused itself.

``make synth-units UNITS=jc_lsu HARTED_UNITS=jc_lsu`` (NUM_HARTS=2, the unit constraints, which
give a path from an input to an output 0 ps) misses the 2,780 ps clock by 749 ps by the layout
estimate. The same run on the RTL before the rotating replay picks and the refetch fault missed by
765 ps, so the earlier figure of 42 ps to spare no longer holds for the unit as it stood either.
The latest path runs from ``p5_sq_idx_i`` to ``dtlb_addr_o``, an input-to-output path, and the
paths from ``cm_sq_idx_i`` into the head engine and from ``ra_active_i`` into the runahead cache
follow. No path of the estimate's list starts or ends in the replay picks. The unit has not been
placed and routed.

Known issues
------------

================================================  ================================================
issue                                             state
================================================  ================================================
the unit test is written by the unit's designer   no second engineer has checked the unit
``make test-jc_lsu`` runs seed 1 only             other seeds and longer runs are made by hand
one engine serves I/O loads and atomics of both   atomics of one hart wait for those of the other
harts
a load replayed for a full MSHR file retries at   it can take P4 slots while the MSHRs stay full
once
the runahead cache is 7,232 bits of flops, over   it has two read and four write ports, which no
the 4,096-bit limit for flop arrays               SRAM macro of the PDK offers
``dtlb_addr_o`` is computed from the issue        the unit constraints leave 1,320 ps for a path
inputs in EX                                      from an input to an output; jc_mmu registers
                                                  the address at once
the unit misses the clock by 749 ps in            input-to-output paths and paths from inputs
synthesis                                         into the head engine and the runahead cache
================================================  ================================================
