jc_ra runahead controller
=========================

jc_ra decides when a hart runs ahead of a load that waits on DRAM, starts and ends each
runahead period, and reports what it decided to the APB counters. It holds one controller
per hart, each with an overlap mark per MSHR, and three small structures that the harts
share: a miss mark per load queue entry, the age of every MSHR, and the window that paces
the rename yield. The top module ``jc_ra`` has ``parameter NUM_HARTS = 2`` (1 for st1).

jc_ra issues no operation of its own. It drives the hart's mode and the entry and exit
strobes, and every other unit does the work of a period: jc_rob pseudo-retires, jc_ren
keeps and restores the checkpoint, jc_bp keeps and restores the history and return stack,
jc_dc detaches the waiting loads and turns misses into prefetches, and jc_lsu writes and
clears the runahead cache. The mechanism follows "Efficient Runahead Execution:
Power-Efficient Memory Latency Tolerance", section "Background on runahead execution", and
"Runahead Threads", section "The approach: Runahead Threads".

Pipeline
--------

A decision takes one cycle, the cycle D in which jc_rob shows the load at the hart's head
(``ra_head_*_i``). In D jc_ra reads the miss mark of the head's LQ entry, counts how long
the load has waited, and applies the filters. It registers the outcome, so every strobe
that the decision causes leaves jc_ra from a flop in the next cycle E, and the hart is in
runahead from E. jc_rob requires that its runahead mode rise no later than the cycle after
the one in which it shows the head, and E is that cycle.

=======  ================================================================================
cycle    work
=======  ================================================================================
D        read the head's miss mark (32 to 1), the selected MSHR's age compare and overlap
         mark (16 to 1 each) and the useless table (64 to 1), count the waiting cycles,
         compare with RA_ENTRY, apply the filters in order, update the decided bit and the
         blocked count
E        the outcome leaves on ``ra_enter_o``, ``ra_dst_*_o`` and the ``evt_ra_*_o`` pulses,
         and ``ra_active_o`` rises
=======  ================================================================================

Miss marks and MSHR ages
------------------------

jc_ra finds out by itself that the head load waits on an L1D miss, because only jc_dc
knows which MSHR serves a load and only jc_rob knows which load is at the head. Each of
the 32 LQ entries has a mark with a waiting bit, the hart, the MSHR and a decided bit.

* A dispatch into the entry (``ds_valid_i``, ``ds_lq_i`` and ``ds_lq_idx_i`` of a lane)
  clears the waiting and decided bits. The entry now holds a new load.
* A load result for the entry sets the waiting bit when it is a miss on an MSHR that is
  outstanding or allocated in the same cycle and that does not fill in the same cycle, and
  clears it otherwise. It also records the hart and the MSHR.
* A fill of the entry's MSHR clears the waiting bit.
* An entry decision on the entry sets the decided bit, and so does the refetch of a
  blocking load that keeps its decision (see Keeping the decision across the exit).

A dispatch goes ahead of a result, and a result goes ahead of a fill of the entry's old
MSHR. The decided bit therefore belongs to one dynamic load and is never cleared by a
fill or a replay. The exit flush refetches the blocking load into a new LQ entry, so the
hart carries its decision across the exit, and the decision is taken once per blocking
load. LR, SC, AMOs and I/O
loads never produce a miss result from the load pipes, so they never wait in this sense
and never start a period.

An MSHR is outstanding from the cycle after its ``mshr_alloc_i`` pulse up to and including
its ``fill_valid_i`` pulse. Its age in cycle t is t minus the cycle of its latest
allocation pulse, and it saturates at 65,535.

Entry decision
--------------

The head of hart h counts as waiting in a cycle when ``ra_head_valid_i[h]`` is high, the
mark of ``ra_head_lq_i[h]`` is waiting for hart h, hart h is not in runahead, no interrupt
is pending for it (``irq_pending_i[h]``) and it is not flushed in that cycle. The waited
count of a cycle is the number of directly preceding cycles in which the head counted as
waiting, saturated at 65,535. A waiting load leaves the head only through a cycle in which
it does not wait (its fill clears the mark first, and a flush is such a cycle), so the count
always belongs to one load. The interrupt rule lets jc_rob take the interrupt before any
period starts. jc_rob already hides a head whose hart has an interrupt pending.

The decision is taken in the first cycle in which the head counts as waiting, its waited
count is RA_ENTRY.THRESHOLD or more, and the decided bit of its mark is clear. With a
threshold of 0 the decision comes in the first waiting cycle. The outcome is the first
that applies:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Condition in the decision cycle
     - Outcome
   * - RA_CTRL.EN clear
     - Nothing, no counter.
   * - ``fill_valid_i`` names the load's MSHR
     - Nothing, no counter.
   * - Short enabled, MSHR age above RA_SHORT.LIMIT
     - Blocked, ``evt_ra_flt_short_o``.
   * - Overlap enabled, the load's MSHR carries the hart's overlap mark
     - Blocked, ``evt_ra_flt_overlap_o``.
   * - Useless enabled, counter below 2, blocked count not 7
     - Blocked, ``evt_ra_flt_useless_o``.
   * - Otherwise
     - Entry, ``evt_ra_entered_o`` and ``ra_enter_o``.

Only the first filter that blocks is counted, and a later filter is not evaluated. A
decision with EN clear is still taken, so the same load gets no second decision when EN is
set again. RA_ENTRY, RA_SHORT and the enables are read in the decision cycle, so a value
that you write takes effect from the next decision.

Keeping the decision across the exit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The exit flush of hart h arms a carry. In the first later cycle in which
``ra_head_valid_i[h]`` is high, the carry ends: if ``ra_head_pc_i`` equals the exit PC,
the head is the blocking load refetched, jc_ra sets the decided bit of its LQ entry in
that cycle and takes no decision for it. A head with another PC takes its decision as
usual. Any other flush of the hart also ends the carry, so a load that runs again after a
trap handler (an interrupt that ended the period, for example) is a new blocking load with
a decision of its own. jc_rob shows no head while a flush of the hart is pending, so the
first head after the exit is the oldest instruction that was fetched again.

Overlap filter
~~~~~~~~~~~~~~

The filter blocks a period that would only run over ground that the hart's last period
covered. This is the case when the load waits on a line that the last period prefetched
early: the last period ran on past the load for as long as the prefetch's MSHR had been
allocated at its exit, and a new period can run only for what is left of that miss. When
the prefetch's age at the exit is at least half the age of the blocking MSHR at its fill,
what is left of the miss is no longer than the time that the last period ran past the
load, provided both misses take about equally long, as misses to DRAM do. A load that
waits on a miss that no period prefetched is not blocked by this filter, because its whole
latency is left.

Each hart has one overlap mark per MSHR, all clear after reset. The marks of hart h change
as follows:

* The entry decision that starts a period clears every mark of the hart.
* An MSHR reported on ``mshr_alloc_i`` gets the mark when its bit of
  ``mshr_alloc_pf_i`` for hart h is set, hart h is in runahead and its exit cause has not
  been seen yet. Every other report of the MSHR on ``mshr_alloc_i`` clears the mark.
* In the cycle in which the period's exit cause is seen, a mark stays only when the cause
  is the fill of the blocking MSHR and the marked MSHR's age is at least half, rounded
  down, the blocking MSHR's age in that cycle. An interrupt or EN cleared as the cause
  clears every mark of the hart. An allocation report in that cycle clears its mark.

Both ages in this compare are the registered ages, taken before any allocation report of
the same cycle. When jc_dc frees the blocking MSHR and allocates it again, so that
``fill_valid_i`` and ``mshr_alloc_i`` name it in the same cycle, the half is taken from the
age of the allocation that is being filled and not from the new allocation, whose age
would be 0. When the blocking fill comes in the same cycle as an interrupt or with EN
clear, the fill governs the marks, and they are kept or cleared by their age as above.

The filter blocks a decision when the MSHR of the head's miss mark carries the mark of the
head's hart. A mark is never set by the other hart's prefetches, so in smt2 a line that
the other hart prefetched never blocks a period here (the short filter still sees its
age).

Useless filter
~~~~~~~~~~~~~~

Each hart has a table of 64 entries indexed by bits 6:1 of the load's PC. An entry holds a
2-bit counter, reset to 2, and a 3-bit blocked count, reset to 0. A decision that reaches
the useless filter (not stopped by EN, the fill, short or overlap) with the filter enabled
and the counter below 2 updates the blocked count. If the count is below 7 the decision is
blocked and the count rises by one. If it is 7, the decision enters, which is the eighth
blocked decision of the entry, and the count returns to 0.

The entry that started a period is trained at its exit. The counter rises (up to 3) when a
prefetch was reported in any cycle of the period. Otherwise it falls (down to 0) when, in at
least one cycle from the entry cycle up to the cycle in which the exit cause was seen, an
MSHR was free for the hart (``mshr_busy_i`` below 16 and ``mshr_kept_i`` of the hart low) and
``pf_busy_i`` was below PF_CAP. A period that never had such a cycle leaves the counter
unchanged. Training happens whether or not the
filter is enabled, so the table keeps learning while software has the filter off.

Period
------

In the entry cycle E, ``ra_enter_o`` pulses and ``ra_active_o`` rises. jc_ren copies the
committed map into the checkpoint and marks ``ra_dst_preg_o`` INV when ``ra_dst_valid_o``
is high, jc_bp saves the committed history and return stack (``ra_checkpoint_i``), and
jc_dc and jc_lsu detach every waiting load of the hart. jc_ra keeps the blocking MSHR and
the load's PC, and ``ra_exit_pc_o`` holds the PC until the exit. ``ra_active_o`` is the
hart's runahead mode for jc_rob (``ra_mode_i``), jc_fe, jc_dc, jc_lsu, jc_mmu and jc_biu.

The hart leaves runahead for the first of these causes seen in a cycle of the period:

* ``fill_valid_i`` names the blocking MSHR, whether the fill was installed or not and
  whether it had an error response,
* ``irq_pending_i`` of the hart is high,
* ``ra_en_i`` of the hart is low.

From the next cycle ``ra_exit_req_o`` is high and holds until jc_rob puts the exit flush on
the kill bus (``flush_valid_i`` for the hart with ``flush_ra_exit_i``). In that cycle X
``ra_exit_o`` is high, decoded from the kill bus, and jc_ren restores the
checkpoint, jc_bp restores (``ra_restore_i``) and jc_lsu clears the hart's runahead cache
words. ``ra_active_o`` is high through X and low from X+1. jc_rob refetches from
``ra_exit_pc_o``. The other hart is not touched. A fill in cycle E ends the period at once,
with ``ra_exit_req_o`` from E+1.

If you clear RA_CTRL.EN during a period, the exit request follows in the next cycle. The
interface specification bounds the exit at 16 cycles, so jc_rob must put the exit flush on
the kill bus within 15 cycles of the request.

Bus error of the blocking fill
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

jc_dc detaches the blocking load from its MSHR at the entry, so the fill that ends the
period serves no instruction. Its error must still reach the load, because with runahead
off the load would have taken a load access fault from that fill and never read the line
again. jc_ra therefore follows the blocking MSHR from the entry cycle up to its next
``fill_valid_i``, also past the exit when an interrupt or EN cleared ended the period
first. jc_dc reports a fill one cycle after its last beat, so jc_ra registers the last
beat's error (``dc_fill_valid_i``, ``dc_fill_last_i`` and ``dc_fill_err_i`` from jc_biu)
beside it. ``ra_blk_err_o`` of the hart rises in the cycle after a followed fill with an
error and stays high until the next entry. A fill without an error leaves it low.
The L1D also marks the failed line for the hart (jc_dc document, Error marks), so a
refetched load that looks the line up before ``ra_blk_err_o`` has reached jc_lsu, and every
younger load that the entry detached, takes the fault as well.

jc_lsu gives the first LQ entry that the hart takes after the exit flush, the refetched
blocking load, a load access fault (cause 5, tval its address) in TG while
``ra_blk_err_o`` of the hart, registered once in jc_lsu, is high. The load does not reach
jc_dc, so there is no second read. Any other flush of the hart before that dispatch
cancels this. A refetched load that passed TG before the error arrived joins the MSHR if it
is still outstanding and takes the error from the fill. Fills never carry poison, so a
poisoned line reaches the refetched load only through its own L1D access, as without
runahead.

Fetch stop and yield
--------------------

``fetch_stop_o`` of a hart in runahead is high in a cycle when ``pf_busy_i`` was at or
above ``smt_pf_cap_i``, or ``mshr_kept_i`` of the hart was high, in the cycle before. A hart
that is not in runahead never stops.

A window counter runs from 0 to RA_YIELD-1 and wraps, with RA_YIELD read every cycle and 0
taken as 1. ``hart_yield_o`` of a hart in runahead is high in every cycle in which the
counter is not 0, so the hart yields in all but one cycle of each window. When both harts
yield, rename chooses by ICOUNT as if neither did. jc_fe paces fetch with a window of its
own.

Counters
--------

jc_ra drives the increment inputs of jc_biu. ``evt_ra_entered_o`` and the three filter
pulses come in cycle E of their decision, at most one of them per hart and cycle.
``ra_active_o`` is what RA_CTRL.ACTIVE reads and RA_CYCLES counts. ``evt_pf_issued_o`` and
``evt_pf_dropped_o`` are ``pf_issued_i`` and ``pf_dropped_i`` one cycle later. With jc_dc's
registered report and jc_biu's two edges, a prefetch reaches PF_ISSUED four cycles after
its MSHR is allocated, within the 8 cycles that the interface specification allows.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in one cycle
     - Outcome
   * - The decision and the fill of the load's MSHR
     - No entry and no counter.
   * - A fill of the blocking MSHR in the entry cycle
     - The period starts and the exit is requested from the next cycle.
   * - A miss result and the fill of its MSHR
     - The entry is not waiting.
   * - A dispatch and a result for one entry
     - The dispatch.
   * - Two exit causes
     - One exit request.
   * - An exit cause while the exit is requested
     - Nothing more.
   * - The exit flush and a flush of the other hart
     - The kill bus carries one flush a cycle, so they come one after the other.
   * - An interrupt and a decision
     - No decision, and the interrupt is taken first.
   * - An MSHR allocation and a fill of it
     - The allocation.
   * - The exit cause and an allocation report of a marked MSHR
     - The mark is cleared.
   * - The blocking fill and a new allocation of the blocking MSHR
     - The marks are compared with half the age of the allocation being filled.
   * - The blocking fill and an interrupt or EN cleared
     - The fill governs the marks.
   * - A prefetch allocation reported after the exit cause, up to the exit flush
     - No mark is set.
   * - The decision and the refetched blocking load at the head after the exit
     - No decision, the decided bit of the new entry is set.
   * - An entry and a fill of the last period's blocking MSHR
     - The entry, and the new blocking MSHR is followed.

Interfaces
----------

jc_ra relies on these rules of its neighbours. The checker in ``dv/sva/jc_ra_checker.sv``
asserts those that its ports show.

* jc_rob shows on ``ra_head_*`` the oldest instruction of the hart when it is a load that
  has not completed, with its LQ entry, PC and destination. It flushes a hart in runahead
  only for the exit, only while ``ra_exit_req_o`` is high, and then with
  ``flush_ra_exit_i``. While the hart is in runahead its commit lanes carry ``cm_ra_o``.
  It takes no trap and writes no CSR for a hart in runahead.
* jc_dc pulses ``mshr_alloc_i`` for an MSHR no later than the first miss result that names
  it, and ``fill_valid_i`` once per allocation, after the last beat, installed or not.
  ``ld_res_miss_i`` is high for a load result that waits on the named MSHR. Its locked
  read-modify-write path accepts nothing from a hart in runahead.
* jc_ren's dispatch lanes name every LQ entry that a new load takes.
* jc_lsu faults the first load that the hart dispatches after the exit flush while
  ``ra_blk_err_o`` is high, and jc_rob fetches the blocking load first after the exit.
* jc_bp copies its committed history and return stack at ``ra_enter_o``, including every
  branch that reached its commit port before that cycle. jc_rob's commit lanes come two
  cycles after a commit is chosen and its head ports one cycle after the head moves, so
  the last branch older than the blocking load reaches jc_bp at least one cycle before E.
  A change that shortens this distance must keep it.

.. list-table:: Connections
   :header-rows: 1
   :widths: 30 70

   * - jc_ra ports
     - Connected to
   * - ra_head_*_i, irq_pending_i, flush_ra_exit_i
     - jc_rob outputs of the same names (``ra_head_*_o``, ``irq_pending_o``,
       ``flush_ra_exit_o``).
   * - ra_active_o, ra_exit_req_o, ra_exit_pc_o
     - jc_rob ``ra_mode_i``, ``ra_exit_req_i``, ``ra_exit_pc_i``.
   * - ds_valid_i, ds_lq_i, ds_lq_idx_i
     - jc_ren ``ds_valid_o``, ``ds_lq_o``, ``ds_lq_idx_o``.
   * - ra_enter_o, ra_exit_o, ra_dst_*_o, hart_yield_o
     - jc_ren ``ra_enter_i``, ``ra_exit_i``, ``ra_dst_*_i``, ``hart_yield_i``. jc_fe keeps its
       own yield window from ``ra_active_o`` and RA_YIELD, so the two windows need not be
       in step.
   * - ra_enter_o, ra_exit_o
     - jc_bp ``ra_checkpoint_i``, ``ra_restore_i``, and jc_lsu ``ra_enter_i``, ``ra_exit_i``.
   * - ld_res_*_i, mshr_alloc_i, mshr_alloc_pf_i, fill_valid_i, fill_mshr_i, mshr_busy_i,
       mshr_kept_i, pf_busy_i
     - jc_dc ``ld_res_valid_o``, ``ld_res_miss_o``, ``ld_res_hart_o``, ``ld_res_lq_idx_o``,
       ``ld_res_mshr_o``, ``mshr_alloc_o``, ``mshr_alloc_pf_o``, ``fill_valid_o``,
       ``fill_mshr_o``, ``mshr_busy_o``, ``mshr_kept_o``, ``pf_busy_o``. jc_dc's allocation bits come one
       cycle after the allocation, so the ages that jc_ra keeps are one cycle short of the
       MSHR's true age.
   * - dc_fill_valid_i, dc_fill_last_i, dc_fill_err_i
     - jc_biu ``dc_fill_valid_o``, ``dc_fill_last_o`` and ``dc_fill_err_o``, the L1D fill
       beats that jc_dc takes.
   * - ra_blk_err_o
     - jc_lsu ``ra_blk_err_i``.
   * - pf_issued_i, pf_dropped_i
     - jc_dc ``evt_pf_issued_o`` and ``evt_pf_dropped_o``. jc_biu takes its prefetch
       increments from jc_ra, not from jc_dc.
   * - fetch_stop_o
     - jc_fe ``ra_fetch_stop_i``.
   * - controls, ra_active_o, evt_*_o
     - jc_biu control outputs of the same names, ``ra_active_i`` and the ``evt_*_i``
       increments. jc_dc takes ``pf_cap_i`` from jc_biu directly.

Ports
-----

H is ``NUM_HARTS``. Per-hart vectors hold hart h in slice h. All ports are synchronous to
``clk_i``. Every output is a flop except ``ra_exit_o``.

.. list-table:: Clock, reset, controls and kill bus
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - clk_i
     - in
     - 1
     - Core clock.
   * - rst_ni
     - in
     - 1
     - Synchronized active-low reset, asserted asynchronously. Every flop resets, and
       every output is low in reset.
   * - ra_en_i, ra_short_en_i, ra_overlap_en_i, ra_useless_en_i
     - in
     - H each
     - RA_CTRL enables from jc_biu.
   * - ra_threshold_i, ra_short_limit_i
     - in
     - H*16 each
     - RA_ENTRY.THRESHOLD and RA_SHORT.LIMIT from jc_biu.
   * - smt_ra_yield_i
     - in
     - 4
     - SMT_CTRL.RA_YIELD, 1 to 15 (0 acts as 1).
   * - smt_pf_cap_i
     - in
     - 5
     - SMT_CTRL.PF_CAP, 0 to 16.
   * - flush_valid_i, flush_hart_i
     - in
     - 1, 1
     - Hart flush of the kill bus.
   * - flush_ra_exit_i
     - in
     - 1
     - The flush is a runahead exit (jc_rob ``flush_ra_exit_o``).

.. list-table:: From jc_rob and jc_ren
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - ra_head_valid_i
     - in
     - H
     - The hart's ROB head is a load that has not completed.
   * - ra_head_lq_i
     - in
     - H*5
     - Its LQ entry.
   * - ra_head_pc_i
     - in
     - H*41
     - Its PC.
   * - ra_head_dst_we_i, ra_head_dst_fp_i
     - in
     - H each
     - It renamed a destination, and the destination is an FP register.
   * - ra_head_dst_preg_i
     - in
     - H*8
     - Its destination physical register.
   * - irq_pending_i
     - in
     - H
     - An enabled interrupt is pending for the hart (jc_rob ``irq_pending_o``).
   * - ds_valid_i, ds_lq_i
     - in
     - 4 each
     - Dispatch lanes of jc_ren and the lanes that take an LQ entry.
   * - ds_lq_idx_i
     - in
     - 4*5
     - LQ entry of each lane.

.. list-table:: From jc_dc
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - ld_res_valid_i
     - in
     - 2
     - Load result of pipe P4 (slice 0) and P5 (slice 1).
   * - ld_res_miss_i
     - in
     - 2
     - The load missed and waits on the MSHR named with it.
   * - ld_res_hart_i, ld_res_lq_idx_i, ld_res_mshr_i
     - in
     - 2, 2*5, 2*4
     - Hart, LQ entry and MSHR of the result.
   * - mshr_alloc_i
     - in
     - 16
     - MSHRs allocated in this cycle, one bit per MSHR.
   * - mshr_alloc_pf_i
     - in
     - H*16
     - Of ``mshr_alloc_i``, the MSHRs that a runahead load of the hart allocated as a
       prefetch.
   * - fill_valid_i, fill_mshr_i
     - in
     - 1, 4
     - The fill of an MSHR has ended, installed or not.
   * - mshr_busy_i
     - in
     - 5
     - MSHRs in use, 0 to 16.
   * - mshr_kept_i
     - in
     - H
     - Some MSHR is free, but none that a prefetch of the hart may take (jc_dc, MSHR
       share).
   * - pf_busy_i
     - in
     - 5
     - MSHRs held by runahead prefetches of both harts, 0 to 16.
   * - pf_issued_i
     - in
     - H*2
     - MSHRs allocated by runahead loads of the hart in this cycle.
   * - pf_dropped_i
     - in
     - H*2
     - Runahead loads dropped and prefetch fills failed in this cycle.

.. list-table:: From jc_biu
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - dc_fill_valid_i, dc_fill_last_i
     - in
     - 1, 1
     - An L1D fill beat, and its last beat.
   * - dc_fill_err_i
     - in
     - 1
     - The fill ended with SLVERR or DECERR, valid with the last beat.

.. list-table:: Outputs
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - ra_enter_o
     - out
     - H
     - Entry strobe in cycle E, to jc_ren ``ra_enter_i``, jc_bp ``ra_checkpoint_i``, jc_dc and
       jc_lsu ``ra_enter_i``.
   * - ra_active_o
     - out
     - H
     - The hart is in runahead, from E through the exit flush cycle. To jc_rob
       ``ra_mode_i`` and ``ra_active_i`` of jc_fe, jc_dc, jc_lsu, jc_mmu and jc_biu.
   * - ra_exit_o
     - out
     - H
     - Exit strobe in the cycle of the exit flush, combinational from the kill bus. To
       jc_ren ``ra_exit_i``, jc_bp ``ra_restore_i`` and jc_lsu ``ra_exit_i``.
   * - ra_dst_valid_o
     - out
     - H
     - With ``ra_enter_o``, the blocking load has a destination to mark INV.
   * - ra_dst_fp_o, ra_dst_preg_o
     - out
     - H, H*8
     - That destination, valid with ``ra_dst_valid_o``. To jc_ren.
   * - ra_exit_req_o
     - out
     - H
     - Exit request to jc_rob, from the cycle after the cause through the exit flush.
   * - ra_exit_pc_o
     - out
     - H*41
     - PC of the blocking load, valid while ``ra_active_o`` is high. jc_rob refetches from it.
   * - ra_blk_err_o
     - out
     - H
     - To jc_lsu ``ra_blk_err_i``, the blocking fill of the hart's last period ended with an
       error, from the cycle after its report to the next entry.
   * - fetch_stop_o
     - out
     - H
     - To jc_fe ``ra_fetch_stop_i``, the hart in runahead stops fetching because the
       prefetch cap is reached or an MSHR is free but the hart may take none.
   * - hart_yield_o
     - out
     - H
     - To jc_ren ``hart_yield_i``, the hart in runahead yields in this cycle.
   * - evt_ra_entered_o, evt_ra_flt_short_o, evt_ra_flt_overlap_o, evt_ra_flt_useless_o
     - out
     - H each
     - Counter increments to jc_biu, one decision outcome in cycle E.
   * - evt_pf_issued_o, evt_pf_dropped_o
     - out
     - H*2 each
     - ``pf_issued_i`` and ``pf_dropped_i`` one cycle later, to jc_biu.

Timing
------

The decision path starts at jc_rob's head ports, which come from its head registers and
payload. It reads the miss mark through a 32-to-1 multiplexer, selects one of 16 age
compares that run beside it (each a 16-bit compare of a registered age with RA_SHORT) and
the hart's overlap mark of the same MSHR, and in parallel reads the useless table through a
64-to-1 multiplexer from the PC bits. The mark update at the exit cause selects the
blocking MSHR's age through a 16-to-1 multiplexer and compares every age with half of it,
from registers to the mark flops. The filter priority then feeds the output flops. The
waited count is a registered count and a 16-bit compare with RA_ENTRY. The kept decision
compares the head's PC with the registered exit PC beside the mark lookup. ``ra_exit_o`` is a
decode of the kill bus.

``make synth-units UNITS=jc_ra HARTED_UNITS=jc_ra`` (NUM_HARTS=2, the unit constraints)
misses the 2,780 ps clock by 50 ps by the layout estimate. The late paths run from
``flush_hart_i`` and ``flush_ra_exit_i`` to ``ra_exit_o``, the kill bus decode, which the unit
constraints give 0 ps between an input and an output. The decision path from
``ra_head_lq_i`` to the useless table has 60 ps to spare. The unit has not been placed and
routed.

Verification
------------

``make test-jc_ra`` (about 45 s) builds one testbench, ``dv/units/jc_ra/tb_jc_ra.sv``,
that runs an smt2 and an st1 instance side by side, each in its own harness
(``dv/units/jc_ra/jc_ra_harness.sv``), on Verilator and on the simulator with seed 1 and
from random register contents. The harness plays jc_rob (head loads with their PC and LQ
entry, commits, pseudo-retirements, exit and trap flushes after a random delay), jc_dc
(MSHR allocations, merged and fresh misses, fills with random and directed latency, free
MSHR and prefetch counts, prefetches), jc_ren's dispatch lanes, interrupts and the APB
controls. Background loads keep taking LQ entries, missing and leaving stale marks behind.

A reference model in the harness, written from this page, compares every output of both
harts in every cycle. The directed part runs entries and exits by fill, interrupt and EN
clear, the fill in the decision cycle and in the entry cycle, decisions with EN clear and at
threshold 0, head loads with no miss and new loads in stale entries, a useless sequence
that lowers a counter, blocks seven decisions, runs the eighth, raises the counter again
and keeps it through a period with every MSHR taken, the short and overlap filters counted
ahead of a blocking useless filter, and both harts in runahead with all 16 MSHRs taken.
Head loads join the prefetches of their hart's last period, so decisions meet marked and
unmarked prefetches. A random part with changing controls, interrupts and a reset in
traffic follows. Both parts also aim at the edges of the rules: the short limit set to the
MSHR's age or one below it in the decision cycle, a prefetch timed to be half the blocking
MSHR's age or one below it at the exit and then joined by the next head load, an interrupt
raised in the decision cycle, and a miss result in the cycle of its own fill. After the
random part, a directed sequence on each hart has jc_dc allocate the blocking MSHR again in
the cycle of its fill while a prefetch is timed at half the blocking age. The directed
filter sequence also has a load join a prefetch timed a few cycles before half the blocking
age, so that the overlap filter blocks it ahead of a low useless entry. The run fails if
any of 34 scenarios never occurred. A 35th, the blocking fill together with an interrupt or
EN cleared, is counted but not required. The harness drives the L1D fill beats with random
errors from a second random generator, so the rest of the stimulus does not change with
them, and the model checks ``ra_blk_err_o`` in every cycle and keeps the decision of each
refetched blocking load. The run also fails if no refetched load kept its decision or no
blocking fill had an error on a hart.

The checkers ``jc_ra_checker`` (bound into the harness) and ``jc_ra_hart_checker`` (bound
into each hart's controller) assert the period rules and the guarantees. The guarantees
take the other units' events as inputs. jc_ra itself does not read jc_rob's commit lanes,
so ``jc_ra_checker`` takes them from the harness, which plays jc_rob, and in the top-level
builds ``jc_ra_inv_checker`` is bound into jc_core and takes jc_rob's ``cm_*_o`` there.
``make test-jc_ra`` also runs the Verilator model six times with a planted violation of one
guarantee each, and each run must end with its assertion.

.. list-table:: Guarantee assertions
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - A hart in runahead never
   * - a_no_commit
     - commits (a commit lane without ``cm_ra_i``, CM_LAG cycles into the period)
   * - a_no_trace
     - shows a slot on the commit trace (TRC_LAG cycles into the period)
   * - a_no_csr
     - writes a CSR
   * - a_no_trap
     - is flushed other than by its exit, so it takes no trap or interrupt
   * - a_no_drain
     - drains a store that was not committed (drains never exceed committed stores)
   * - a_no_locked
     - has a request accepted by the locked read-modify-write path

.. list-table:: Results of make test-jc_ra (seed 1)
   :header-rows: 1
   :widths: 50 25 25

   * - Measure
     - Verilator
     - Simulator
   * - Checks passed, both instances
     - 1,882,250
     - 1,882,250
   * - Checks failed
     - 0
     - 0
   * - Entry decisions, smt2 and st1
     - 318 and 152
     - 318 and 152
   * - Periods entered, smt2 and st1
     - 145 and 64
     - 145 and 64
   * - Decisions blocked by short, overlap and useless, smt2
     - 61, 3 and 76
     - 61, 3 and 76
   * - Eighth blocked decisions that ran, smt2 and st1
     - 5 and 3
     - 5 and 3
   * - Blocking fills in the decision cycle and in the entry cycle, smt2
     - 15 and 6
     - 15 and 6
   * - Exits on the fill, an interrupt and EN cleared, smt2
     - 102, 29 and 13
     - 102, 29 and 13
   * - Blocking fills with their MSHR allocated again, smt2 and st1
     - 2 and 2
     - 2 and 2
   * - Refetched blocking loads that kept their decision, smt2 (both harts) and st1
     - 60 and 30
     - 60 and 30
   * - Followed blocking fills with an error, smt2 (both harts) and st1
     - 11 and 8
     - 11 and 8
   * - Blocking fills with an interrupt or EN cleared, smt2 and st1
     - 0 and 0
     - 0 and 0
   * - Periods without a free MSHR, counter kept, smt2 and st1
     - 17 and 2
     - 17 and 2
   * - Cycles with both harts in runahead and 16 MSHRs in use
     - 680
     - 680
   * - Planted violations caught
     - 6 of 6
     - not run

Known issues
------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Issue
     - Reason
   * - The unit misses the clock by 50 ps in synthesis, on the input-to-output path from
       the kill bus to ``ra_exit_o``.
     - ``ra_exit_o`` is combinational from the kill bus by design, and the unit constraints
       leave no time for a path from an input to an output.
   * - A miss result that joins an MSHR which jc_dc reads again for a store, after its
       first fill, counts as waiting, although jc_dc serves the load from its buffer.
     - The new read gives the MSHR a new allocation bit. The worst outcome is one short
       period that ends on the second fill, and only at a threshold of a few cycles.
   * - The planted violations run on Verilator only.
     - One model is enough to show that each assertion can fail.
   * - A load refetched after an exit on EN cleared reads its line again when its L1D
       lookup comes within about four cycles after the last beat of a failed blocking fill.
     - The MSHR is done by then, but ``ra_blk_err_o`` and its register in jc_lsu have not
       risen yet. With a one-shot error the load then commits data. Found by reasoning, not
       by a run.
   * - A load younger than the blocking load that waited on a demand miss at the entry reads
       its line again after the exit when that fill failed during the period. With a
       one-shot error it then commits data, where with runahead off it would take a load
       access fault.
     - The error is kept for the blocking load only. jc_dc detaches every waiting load of the
       hart at the entry, and nothing records which refetched load belongs to which failed
       fill. Found by reasoning, not by a run.
   * - ``make test-jc_ra`` passes at seed 1 only. Seeds 2 and 3 were run by hand and each
       misses one required scenario in st1 (a period without room, the overlap filter
       ahead of useless), as seed 2 did before the refetch rules.
     - The random part reaches some scenarios only a few times a run.
   * - The unit test never drives the blocking fill in the same cycle as an interrupt or
       EN cleared, so the rule that the fill governs the marks is not exercised.
     - The harness holds the blocking fill of a period that is to end on an interrupt or
       EN, and a directed case for the pairing has not been written yet.
