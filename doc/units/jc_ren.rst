jc_ren rename unit
==================

jc_ren renames up to four decoded micro-ops of one hart a cycle. It maps their architectural
registers to physical registers, takes a branch snapshot for each branch, reads the ready and INV
bits of the sources and dispatches the group to a ROB row, the issue queues and the LQ and SQ. It
holds the map tables, the free lists, the ownership vectors, the 16 branch snapshots shared by the
harts and one runahead checkpoint per hart. The top module has ``parameter NUM_HARTS = 2`` (1 for
st1).

Pipeline
--------

=====  =========================================================================================
stage  work
=====  =========================================================================================
R1     pick a hart, take up to four micro-ops from its instruction queue, split its ALU work
       between queues A and B, read its map tables, find the dependences inside the group and
       on the group ahead in R2
R2     allocate destination registers, write the map, take branch snapshots, read ready and INV
       bits, decide which micro-ops complete INV, build the branch masks
DS     check room in the ROB, the issue queues, the LQ and the SQ, then dispatch the group
=====  =========================================================================================

A group moves as a whole. When DS cannot dispatch, the group in R2 and the one in R1 wait, and
the instruction queue is not popped. R1 has no stage register of its own: it works on the head
entries that jc_fe presents and pops them in the cycle the group enters R2.

Hart choice
~~~~~~~~~~~

Each cycle R1 forms a candidate group for every hart from the head of its instruction queue. The
group takes the valid head entries in order, up to four, and stops before a third branch, because a
group takes at most two snapshots. A hart is eligible when its queue shows at least one entry, it
is not being killed this cycle, and its group fits its caps (see Caps). Among eligible harts rename
prefers a hart whose ``hart_yield_i`` is low, then the lower ``icount_i``, then the hart it did
not pick last.

Register files and reset
~~~~~~~~~~~~~~~~~~~~~~~~

There are 192 integer and 128 FP physical registers. Integer register 0 reads as zero, is never
allocated and is the mapping of x0 for every hart. x0 is never renamed. At reset the architectural
registers take these physical registers, and every other register is free.

=====  ============================  ============================
hart   integer x1 to x31             FP f0 to f31
=====  ============================  ============================
0      p1 to p31                     p0 to p31
1      p33 to p63                    p32 to p63
=====  ============================  ============================

In general register i of hart h sits in physical register 32h+i. With two harts 129 integer and 64
FP registers start free, with one hart 160 and 96.

Free lists
~~~~~~~~~~

Each file has a free bit vector, one ownership vector per hart and a 16-entry pool of free
registers. A register is exactly one of free, in the pool, or owned by one hart. The pool is what
R2 allocates from, so no search over the free vector lies in the cycle of the map write.

The free vector is split into four banks by the two low bits of the register number. Each cycle in
which the pool holds 12 or fewer registers, every bank finds its lowest free register, and up to
four registers move from the free vector into the tail of the pool. R2 hands the j-th lane that
needs a register of a file the j-th oldest pool entry, so a group can take four registers of each
file in one cycle. Because a refill happens whenever at most 12 registers are pooled, the pool
keeps four or more registers for as long as the free vector has one in each bank.

A freed register goes back into the free vector, never into the pool directly. Registers are freed
by commit and pseudo-retirement, by a mispredict, by a hart flush and by a runahead exit, and each
of them frees only registers that the hart owns.

Snapshots and branch masks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The 16 snapshots are shared by the harts. A branch (FU class BRU) that does not complete at
dispatch takes the lowest free snapshot tag in R2. The snapshot holds the hart's map tables as they
stand after the branch, including a destination that the branch itself writes, a mask of the older
live snapshots of the same hart, and a record of the registers the hart allocates after the
branch. Every later allocation of the hart is added to the record of each of its live snapshots.

The branch mask of a micro-op names the live snapshots of its hart, plus the snapshots taken by
older branches of the same group. A branch does not carry its own tag in its mask. Its tag is sent
on ``ds_br_tag_o`` with ``ds_br_snap_o`` high.

=============================  =================================================================
event                          effect in rename
=============================  =================================================================
correct resolution of tag t    snapshot t is released and bit t is cleared from every mask held
                               in rename, including the masks dispatched in that cycle
mispredict of tag t            the hart's map is restored from snapshot t, the registers that
                               snapshot t recorded and that the hart still owns are freed, t and
                               every younger snapshot of the hart are released, and the hart's
                               groups in R1, R2 and DS are dropped
hart flush                     the hart's map is restored from its committed map, every register
                               it owns that the committed map does not hold is freed, all its
                               snapshots are released and its groups are dropped
=============================  =================================================================

A register recorded by a snapshot may have been freed by a younger recovery and given to the other
hart since then. The ownership check keeps the older recovery from freeing it a second time. A
resolution on ``brk_tag_i`` of a tag that is not live is ignored.

Commit
~~~~~~

Each slot of the commit bus names the hart, the file, the destination register, the new physical
register and the previous mapping of one micro-op that renamed a destination. Rename writes the new
register into the hart's committed map and frees the previous mapping. Slots of one hart must be in
program order, and a later slot wins where two slots name the same register. A micro-op without a
renamed destination needs no commit slot.

Runahead
~~~~~~~~

``ra_enter_i`` of a hart that is not in runahead copies its committed map, after the commits of that
cycle, into its checkpoint, and marks ``ra_dst_preg_i`` INV and ready when ``ra_dst_valid_i`` is
high. While the hart is in runahead the commit bus carries its pseudo-retirements. They update the
committed map and free the previous mapping like a commit, except that no register the checkpoint
holds is freed by any event during the period.

``ra_exit_i`` of a hart in runahead restores both its map and its committed map from the checkpoint,
frees every register it owns that the checkpoint does not hold, releases its snapshots and drops its
groups. It acts as a flush of the hart in rename, whether or not ``flush_valid_i`` names the hart in
the same cycle. ``ra_enter_i`` of a hart in runahead and ``ra_exit_i`` of a hart that is not are
ignored.

While a hart is in runahead (or enters it in the cycle its group is in R2), CSR, SYS and AMO
micro-ops and micro-ops that carry an exception complete INV at dispatch and change nothing.

Ready and INV bits
~~~~~~~~~~~~~~~~~~

Every physical register has a ready bit and an INV bit. Allocation clears both. A writeback sets
ready, and INV as well when its INV flag is set. A micro-op that completes INV sets both bits of its
destination in the cycle it is allocated, so that later groups see them.

R2 reads the stored bits of each source, which hold the writebacks of the cycles before. A source
produced by an older lane of the same group takes that lane's outcome. A micro-op with an enabled
source that is INV in R2 completes INV at dispatch, so INV passes along a chain of dependent lanes in
one group. DS reads the bits again and adds the writebacks of the dispatch cycle, so a source is
dispatched ready when its register was written back by the end of that cycle. A source whose INV
writeback comes in the R2 cycle or later, up to dispatch, is sent with ``ds_src_inv_o`` high to a
queue, which lets the micro-op leave at its next select. jc_iq must
catch its own wakeups that come before the writeback. An unused source is sent ready and not INV,
and an integer source x0 is p0, ready.

Dispatch
--------

A dispatched group fills one ROB row of hart ``ds_hart_o``. Lane k of ``ds_valid_o`` is slot k of
row ``ds_rob_row_o``, so the ROB ID of a lane is the row and the lane number. The lanes are a prefix.
Every lane carries the decoded micro-op unchanged on ``ds_uop_o``.

A lane completes at dispatch (``ds_done_o``) when it completes INV (``ds_inv_o``), carries an
exception, or has FU class NONE or a class with no unit. Such a lane enters no queue and takes no LQ
or SQ entry. An exception or a class with no unit renames no destination. A lane that completes INV
renames its destination, whose INV and ready bits are then set. Otherwise the FU class decides the
queue.

=================  =================  ======================  ===================================
FU class           queue              queue entries           LQ and SQ
=================  =================  ======================  ===================================
ALU                A or B by balance  1                       none
BRU, MUL           A                  1                       none
DIV, CSR, SYS      B                  1                       none
LOAD               memory             1                       one LQ entry
STORE              memory             2 (address and data)    one SQ entry
AMO                memory             2 (address and data)    one LQ and one SQ entry
FPU, FDIV          FP                 1                       none
=================  =================  ======================  ===================================

R1 decides for each candidate group how many of its ALU micro-ops go to queue A. The first ones in
program order go to A and the rest to B. R1 aims at equal free space in A and B after the group,
taking the free counts less what the groups in R2 and DS will put into each queue, and counting the
lanes that must go to A or B. Ties go to A. It then moves ALU micro-ops from one queue to the other
as far as needed to keep the hart within both of its caps (see Caps). An ALU micro-op that completes
at dispatch keeps its place in this order but enters no queue.

The LQ and SQ offer free entries. The j-th lane of the group that takes an LQ entry takes
``lq_free_idx_i`` entry j, and likewise for the SQ, and the LSU marks the entries named on
``ds_lq_idx_o`` and ``ds_sq_idx_o`` of the lanes with ``ds_lq_o`` and ``ds_sq_o`` high.

DS dispatches a group only when a ROB row is offered, each issue queue reports at least as many free
entries as the group puts into it, and the LQ and SQ offer at least as many entries as it takes.
It does not dispatch a group that is killed in the same cycle.

Caps
~~~~

The caps on ROB rows, queue A entries, queue B entries, memory queue entries, FP queue entries, LQ
entries, SQ entries and snapshots are inputs per hart. R1 admits a hart's group only if, for every
resource, the hart's use plus the groups of that hart in R2 and DS plus the new group stay within
the cap, or the hart holds none of that resource and its groups in R2 and DS take none of it. The
second rule lets a hart whose cap is smaller than one group make progress. For queues A and B the
group is admitted when some split of its ALU micro-ops meets the rule in both queues, and R1 then
uses such a split. The use inputs must count every
entry that a dispatch in an earlier cycle took. R1 also admits a group only when enough snapshots are
free for it and for the group in R2. Checking caps in R1 keeps a hart at its cap from holding the
shared stages.

Where requests meet
-------------------

All events of one cycle take effect at the same clock edge, in this order of precedence.

=============================================  ===============================================
requests in one cycle                          outcome
=============================================  ===============================================
commits and a flush or exit of the same hart   the commits update the committed map first and
                                               the flush restores from the updated map, an exit
                                               restores from the checkpoint
commits and a runahead entry of the same hart  the checkpoint is the committed map after the
                                               commits
exit and flush of the same hart                the exit
flush or exit and a mispredict of that hart    the flush or exit, and the registers the snapshot
                                               recorded are freed as well
mispredict of one hart, rename of the other    both, and the other hart cannot be given a
                                               register freed in that cycle
correct resolution and a dispatch              the dispatched masks have the bit cleared
writeback and a dispatch                       the source is dispatched ready
kill of the hart of a group in R1, R2 or DS    the group is dropped, allocates nothing and is
                                               not dispatched, and the queue is not popped
=============================================  ===============================================

Ports
-----

H is ``NUM_HARTS``. Per-hart fields of a port hold hart h in slice h. Per-lane fields hold lane k in
slice k. All ports are synchronous to ``clk_i``.

Instruction queues, caps and hart choice:

=======================  ====  ===========  ==================================================
port                     dir   width        meaning and timing
=======================  ====  ===========  ==================================================
clk_i                    in    1            core clock
rst_ni                   in    1            active-low reset, asynchronous assertion
inq_valid_i              in    H*4          head entries shown per hart, a prefix
inq_uop_i                in    H*4*DU_W     decoded micro-ops of the head entries (DU layout,
                                            DU_W is 207), entry 0 oldest
inq_pop_o                out   H*3          entries taken this cycle per hart, 0 to 4. They
                                            leave the queue at the clock edge. It depends
                                            combinationally on the room inputs of DS
icount_i                 in    H*8          ICOUNT of each hart
hart_yield_i             in    H            the hart yields to a hart that does not
cap_rob_i                in    H*6          cap on ROB rows
cap_iqa_i, cap_iqb_i     in    H*6 each     caps on integer queue A and B entries
cap_iqm_i                in    H*6          cap on memory queue entries
cap_iqf_i                in    H*6          cap on FP queue entries
cap_lq_i, cap_sq_i       in    H*6 each     caps on LQ and SQ entries
cap_snap_i               in    H*6          cap on snapshots
rob_used_i               in    H*6          ROB rows the hart holds
iqa_used_i, iqb_used_i   in    H*6 each     entries the hart holds in queues A and B
iqm_used_i, iqf_used_i   in    H*6 each     entries the hart holds in the memory and FP queues
lq_used_i, sq_used_i     in    H*6 each     LQ and SQ entries the hart holds
=======================  ====  ===========  ==================================================

Room and dispatch:

=======================  ====  ===========  ==================================================
port                     dir   width        meaning and timing
=======================  ====  ===========  ==================================================
rob_row_valid_i          in    1            the ROB has a free row to give
rob_row_i                in    5            the row it gives
iqa_free_i, iqb_free_i   in    6 each       free entries of queues A and B
iqm_free_i, iqf_free_i   in    6 each       free entries of the memory and FP queues
lq_free_cnt_i            in    3            LQ entries offered, 0 to 4
lq_free_idx_i            in    4*5          offered LQ entries, first offer in slice 0
sq_free_cnt_i            in    3            SQ entries offered, 0 to 4
sq_free_idx_i            in    4*5          offered SQ entries
ds_rob_alloc_o           out   1            a group is dispatched, the offered row is taken
ds_hart_o                out   1            hart of the group
ds_rob_row_o             out   5            its ROB row
ds_valid_o               out   4            lanes dispatched, a prefix
ds_uop_o                 out   4*DU_W       decoded micro-op of each lane
ds_mask_o                out   4*16         branch mask of each lane
ds_br_snap_o             out   4            the lane is a branch with a snapshot
ds_br_tag_o              out   4*4          its snapshot tag
ds_pdst_we_o             out   4            the lane renamed a destination
ds_pdst_o                out   4*8          its physical register
ds_pdst_old_o            out   4*8          previous mapping of the destination, to free at
                                            commit
ds_psrc_o                out   12*8         rs1, rs2 and rs3 of each lane, in that order
ds_src_ready_o           out   12           the source is written back
ds_src_inv_o             out   12           the source is INV
ds_done_o                out   4            the lane completes at dispatch
ds_inv_o                 out   4            it completes INV, its destination is INV
ds_iqa_o, ds_iqb_o       out   4 each       the lane goes to integer queue A or B
ds_iqm_o, ds_iqf_o       out   4 each       the lane goes to the memory or FP queue
ds_lq_o, ds_sq_o         out   4 each       the lane takes an LQ or SQ entry
ds_lq_idx_o              out   4*5          its LQ entry
ds_sq_idx_o              out   4*5          its SQ entry
=======================  ====  ===========  ==================================================

The lane outputs are qualified by ``ds_valid_o``, and all of them depend combinationally on the room
inputs and the kill bus of the same cycle. Registered room inputs keep these paths short.

Writeback, commit, kill bus and runahead:

=======================  ====  ===========  ==================================================
port                     dir   width        meaning and timing
=======================  ====  ===========  ==================================================
wb_int_valid_i           in    6            integer writeback ports
wb_int_preg_i            in    6*8          register written
wb_int_inv_i             in    6            the value is INV
wb_fp_valid_i            in    3            FP writeback ports
wb_fp_preg_i             in    3*8          register written
wb_fp_inv_i              in    3            the value is INV
cm_valid_i               in    4            commit slot frees a previous mapping
cm_hart_i                in    4            hart of each slot
cm_fp_i                  in    4            the destination is an FP register
cm_rd_i                  in    4*5          architectural destination
cm_pdst_i                in    4*8          its new physical register
cm_pdst_old_i            in    4*8          its previous mapping, which is freed
brk_valid_i              in    1            a branch resolved
brk_mispredict_i         in    1            it mispredicted
brk_tag_i                in    4            its snapshot tag
flush_valid_i            in    1            hart flush
flush_hart_i             in    1            hart flushed
ra_enter_i               in    H            the hart enters runahead
ra_exit_i                in    H            the hart leaves runahead
ra_dst_valid_i           in    H            the blocking load has a destination
ra_dst_fp_i              in    H            the destination is an FP register
ra_dst_preg_i            in    H*8          the destination, marked INV and ready
=======================  ====  ===========  ==================================================

Timing
------

The unit is built for the 2.78 ns cycle. R1 classifies the head entries of both harts and compares
each hart's needs with its room under the caps. The room (cap less use and in-flight groups) does
not depend on the head entries, so it is formed while they are classified. R1 then splits the ALU
work and picks a hart. Beside this it reads every hart's map tables with a 32-to-1 multiplexer per
operand and compares every hart's operands with its older lanes and with the group in R2. The hart
choice settles last and only selects among these results. R2 reads registered pool entries and
registered map values, so allocation is a multiplexer and the map write a decoder. Its longest path
reads a ready and INV bit, carries INV through four lanes, and from there sets the snapshot takes and
the masks. DS compares small counts. The stall that DS raises from its room inputs reaches the stage
enables of R2 and R1 and ``inq_pop_o`` in the same cycle.

R2 and DS read the stored ready and INV bits through a multiplexer on the register number. DS
compares the same number with every writeback port beside it, so the writebacks of the cycle pass
through one comparator and an OR gate and not through the multiplexer. R2 leaves them out, which
keeps them off its chain of INV lanes, snapshot takes and allocation records. This matters because
in the core the writeback ports depend on the hart flush of the same cycle and arrive late.

The unit is synthesized at the slow corner with the port budgets of the unit SDC (700 ps at every
input and output). The shorter periods were run with a copy of that SDC whose period alone was
changed, passed to make as ``SYN_SDC``.

=================================================  ==========  ==========  ==========
run (make synth UNITS=jc_ren HARTED_UNITS=jc_ren)  period      slack       cells
=================================================  ==========  ==========  ==========
unit SDC                                           2,780 ps    +22 ps      147,601
period 2,300 ps                                    2,300 ps    +35 ps      148,037
period 2,100 ps                                    2,100 ps    -136 ps     150,357
=================================================  ==========  ==========  ==========

Synthesis trades spare time for area, so the slack at 2,780 ps is what area recovery leaves and says
little about the logic. The runs at shorter periods show the headroom. At 2,100 ps the latest path
runs from ``sq_used_i`` through the cap check and the hart choice to ``inq_pop_o``, so the limit is
set by the input and output budgets of a path that crosses the unit in one cycle.

Verification
------------

``make test-jc_ren`` runs the unit testbench ``dv/units/jc_ren/tb_jc_ren.sv`` on Verilator and on
the simulator, each with one and with two harts, seed 1, starting from random register contents.
The testbench drives random groups from the harts, with backpressure from every room input, random
caps, commits, correct and mispredicted resolutions of random live branches (so younger recoveries
often precede older ones), hart flushes, runahead entries and exits with INV writebacks, and a reset
in the middle of traffic followed by traffic in the first cycle after it. A reference model written
from this page follows the maps, the committed maps, the checkpoints, the snapshots, the ownership,
and the ready and INV bits. It checks every dispatched lane (sources, previous mapping, destination
taken from the free registers only, mask, snapshot, completion, queue, LQ and SQ entries, caps and
room), every pop, and every cycle the conservation and ownership of all registers, the committed
maps, the checkpoints, the maps whenever no group of the hart sits in DS and after every recovery,
and the ready and INV bits of owned registers. The run fails if a scenario never occurred, among
them a register freed by a younger recovery and owned by the other hart at the older recovery, and a
group that fills one integer queue to the hart's cap while the other queue is below its cap. Half
of the small-cap periods leave one of the two integer queues at 15 so that the split must respect
the other.
A run lasts CYCLES cycles of traffic and 1,300 more of draining and of traffic before the reset.

===========================  ======  ========  ======  ==========  =============  =========  ========
run (make test-jc_ren)       harts   CYCLES    groups  mispredict  other hart     one queue  checks
                                                       recoveries  re-owned a     at cap,    passed,
                                                                   freed reg.     other not  failed
===========================  ======  ========  ======  ==========  =============  =========  ========
simulator                    2       30,000    21,520  1,227       95             437        84,120, 0
simulator                    1       30,000    15,052  776         0              130        77,652, 0
Verilator                    2       16,000    12,281  647         37             150        46,881, 0
Verilator                    1       16,000    7,552   394         0              85         42,152, 0
===========================  ======  ========  ======  ==========  =============  =========  ========

The checkers in ``dv/sva/jc_ren_checker.sv`` are bound into every register file (conservation,
exclusive ownership, the pool, allocation, checkpoint, exit, flush and recovery) and into the unit
(pops, dispatch lanes, LQ and SQ room, kills, cleared mask bits, both files allocating together,
snapshot tags and masks). They run in both simulators during the unit test.

``make formal-jc_ren`` proves the free list, ownership, snapshot and checkpoint logic with
SymbiYosys at a small size: two harts, 8 physical registers, two snapshots, two lanes, two commit
slots and a 4-entry pool in 2 banks, once like the integer file (3 architectural registers, register
0 fixed) and once like the FP file (2 architectural registers). The harness in
``dv/formal/jc_ren/jc_ren_formal.sv`` drives every input freely, as R2 would gate a group, and keeps
its own model of the maps, committed maps, checkpoints, snapshots and their records. Each property
is an immediate assertion there and a concurrent assertion in the checker.

=================================================  ===========================  =================
property                                           immediate (proof)            concurrent
=================================================  ===========================  =================
no register owned by two harts, or free and        exclusive ownership          a_exclusive
owned, or pooled twice                             assertions                   a_pool
every register is free, pooled or owned            conservation assertion       a_conserve
a register is handed out only from the pool, once  allocation assertions        a_alloc_once
the checkpoint is the committed map at entry and   checkpoint assertions        a_enter,
does not change during the period                                               a_ckpt_stable
no register the checkpoint holds is freed          kept-register assertion      a_ckpt_kept
exit restores the checkpointed map and frees       exit assertions              a_exit
every other register of the hart
flush restores the committed map and frees what    flush assertions and map     a_flush
it does not hold                                   against the model
mispredict restores the snapshot and frees the     recovery assertions and map  a_recover
recorded registers the hart owns, and no other     against the model
=================================================  ===========================  =================

Both tasks end in a full proof by k-induction with depth 6, with a basecase of 6 steps and an
induction step that holds (``make formal-jc_ren``, about 10 s). The proof covers jc_ren_file (map
tables, free list, pool and ownership) and jc_ren_snap, not the R1, R2 and DS stages.

Known issues
------------

================================================  ================================================
issue                                             reason
================================================  ================================================
the proof does not cover R1, R2 and DS            only the bookkeeping is small enough to prove,
                                                  the stages are covered by the unit test
a hart may exceed a cap by one group when it      the rule keeps a hart with a cap below one group
held none of that resource                        from stalling for ever
a source that turns INV in the R2 cycle or later  the queue must let the micro-op leave at its
is dispatched into a queue                        next select
the testbench enters runahead only in cycles      commits cannot reach past a blocking load, so the
without a commit of that hart                     other order is covered by the proof only
================================================  ================================================
