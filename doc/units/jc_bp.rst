Branch predictor (jc_bp)
========================

The branch predictor sits beside the fetch pipeline. You give it the address of a
16-byte fetch block in F1. It answers in F2 from the branch target buffer (BTB) and
the bimodal table, which costs one bubble on a taken branch. In F3 it combines the
tagged TAGE tables, the return stack and the predecode information that jc_fe
gives it, and may override the F2 answer, which costs two bubbles. When a block is
delivered in F3, the predictor updates the hart's global history and return stack
speculatively and records the block in the hart's prediction queue. The branch unit
reports mispredicts, which restore the history and the return stack. The reorder
buffer reports committed branches, which train the tables and advance the committed
history and return stack that a hart flush restores.

Storage
-------

The direction tables hold 8,192 entries: 4,096 bimodal counters and four tagged
tables of 1,024 entries. The tagged tables use 8, 16, 32 and 64 bits of global
history. The ratio of two between lengths covers the inner loops of the team's
kernels with the 8-bit table and correlation across a few dozen branches with the
64-bit table, which is also the whole history register, so the longest table costs
no extra history storage.

.. list-table::
   :header-rows: 1

   * - structure
     - organization
     - entry
     - storage
   * - bimodal table
     - 512 fetch blocks of 8 two-bit counters, 4 blocks a row
     - 2 bits
     - one 128 x 64 RAM
   * - tagged tables T1 to T4
     - 512 rows of 2 ways each
     - valid, 10-bit tag, position, 3-bit counter, 2-bit usefulness (19 bits)
     - 512 x 38 RAM each
   * - BTB
     - 256 sets of 4 ways, one RAM per way
     - valid, 12-bit tag, position, kind, 41-bit target (59 bits)
     - 256 x 59 RAM per way
   * - return stacks
     - 16 entries, speculative, committed and checkpoint copy per hart
     - 41-bit return address
     - flops
   * - global histories
     - speculative (with the two before it), committed and checkpoint per hart
     - 64 bits
     - flops
   * - prediction queue, branch entries
     - 64 per hart
     - rank in its block, position, older conditionals (9 bits)
     - flops
   * - prediction queue, repair records
     - 64 per hart, one per block
     - history, return stack pointer and top entry, block address (146 bits)
     - RAM
   * - prediction queue, training records
     - 64 per hart, one per block
     - block address, table indices, tags and rows as read, BTB ways as read (350 bits)
     - RAM

Every RAM is a jc_ram_1r1w. Prediction owns the read port of each table and
training owns the write port, so training never blocks a prediction.

Fetch blocks and positions
--------------------------

A fetch address splits into the block address (bits 40 to 4) and the offset, the
halfword where fetch starts (bits 3 to 1). A branch is identified by the block that
holds its last halfword and by that halfword's number, its position (0 to 7). A
32-bit branch that starts in halfword 7 of one block therefore belongs to the next
block at position 0. The address after a branch at position *q* of block *B* is
*B* x 16 + 2 *q* + 2, which is also the return address of a call.

Only branches whose position is at or after the offset belong to a fetch.

Interface with the fetch unit
-----------------------------

Requests and answers
~~~~~~~~~~~~~~~~~~~~

You send a request in F1 with ``f1_valid_i``, the hart and the fetch address. The
predictor answers it in the next cycle (F2) with ``f2_taken_o`` and ``f2_target_o``.
When ``f2_taken_o`` is set you fetch ``f2_target_o`` next and drop the request of
the same hart that you sent in F2's cycle.

In the cycle after F2 (F3) you drive ``f3_valid_i`` and the four predecode vectors
for the same block. Bit *q* of ``f3_pd_cond_i``, ``f3_pd_jump_i``,
``f3_pd_call_i`` and ``f3_pd_ret_i`` marks a conditional branch, a jump (JAL or JALR
that neither links nor returns), a call (JAL or JALR that writes x1 or x5) or a
return (JALR that reads x1 or x5 and is not a call) at position *q*. A JALR that is
both a call and a return is reported as a call. Mark at most one kind a position.
Bits below the offset are ignored.

The predictor answers in the same cycle. ``f3_taken_o`` says whether the block ends
in a taken branch, ``f3_pos_o`` is the position of the last halfword you deliver
(the taken branch, or 7), and ``f3_npc_o`` is the next fetch address (the target,
or the next block). ``f3_redirect_o`` is set when ``f3_npc_o`` differs from the
address that F2 sent fetch to, that is the F2 target or the next block. Then you
fetch ``f3_npc_o`` next and drop the same hart's requests in F1 and F2.

Delivery
~~~~~~~~

A block is delivered in F3 when ``f3_valid_i`` is high, ``f3_stall_o`` is low and no
kill of its hart arrives in that cycle (a mispredict with ``rs_hart_i`` equal to
the hart, or a flush of the hart). Raise ``f3_valid_i`` only for a block that you
requested two cycles earlier and that you have not dropped. Deliver the halfwords
from the offset through ``f3_pos_o``, or nothing. If you cannot take a block, or
``f3_stall_o`` is high, leave it undelivered and fetch it again, dropping the same
hart's younger requests. The predictor pipeline never stalls, so a block that you
hold back must be requested again in F1.

``f3_stall_o`` is high while the hart's prediction queue has fewer than eight free
entries. The branches of a delivered block take queue entries in program order. The
first one gets ``f3_bpq_o`` and the *i*-th one ``f3_bpq_o`` + *i*, modulo 64. You
carry this index in ``DU_BPQ`` of each branch micro-op.

Predictions
~~~~~~~~~~~

F2 takes the BTB ways that hit the block at or after the offset. A way holding a
jump, call or return is taken, and a way holding a conditional branch is taken when
the bimodal counter of its position is 2 or 3. The first taken position wins, the
lower way among ways of one position. The target is the way's target, or the top of
the hart's return stack for a return.

F3 uses your predecode. A return is always taken, to the top of the return stack. A
jump or call is taken when the BTB holds a way for its position. A conditional
branch is taken when the BTB holds a way for its position and the tagged
prediction for that position is taken. The target of a jump, call or conditional
branch is the BTB target of its position. The first taken position ends the block.
A BTB way at a position that predecode marks as no branch is ignored, and the kind
comes from predecode.

The tagged prediction of a position is the counter of the longest table that hits,
where a hit needs a valid entry with the lookup's tag and the position. If that
entry's counter is 3 or 4 and its usefulness is 0, the prediction of the next
shorter hit (or the bimodal counter) is taken instead. Without a hit the bimodal
counter predicts.

Speculative update at delivery
------------------------------

When a block is delivered, the hart's history shifts left by the number of
delivered conditional branches, and the new bit 0 is 1 when the block ends in a
taken conditional branch. Every other bit shifted in is 0, because every earlier
conditional branch of the block was predicted not taken. A taken call pushes its
return address, a taken return pops. The block's history, return stack pointer and
top entry before this update go into its repair record.

Lookup history
~~~~~~~~~~~~~~

A lookup uses the history that excludes the hart's two youngest live blocks, so that
a prediction never depends on how far the blocks ahead of it have moved. A block
counts as live from its request until its delivery, unless the F2 taken prediction
or the F3 redirect or non-delivery of an older block of its hart, or a kill of its
hart, drops it. With two live blocks ahead the lookup uses the current history,
with one the history before the last delivery, with none the history before the
last two deliveries. A repair, flush or restore sets all three to the restored
history. You must drop exactly the requests that these rules drop. A request that
you drop for another reason (an L1I miss, for example) only changes which history a
later lookup of the hart uses.

Prediction queue
----------------

Each hart has 64 queue entries. A block takes one entry per delivered branch, and
the block's repair and training records sit at the index of its first branch. The
records are written in the cycle after delivery. A branch may therefore enter EX or
commit no earlier than the second cycle after its block was delivered.

Commit frees the oldest entry. A mispredict frees every entry after the branch. A
flush of the hart frees every entry.

Resolution and repair
---------------------

The branch unit drives ``ex_valid_i``, ``ex_hart_i`` and ``ex_bpq_i`` for the branch
in EX, and the predictor reads the repair record of its block. In the next cycle
the resolution arrives with ``brk_valid_i``. When ``brk_mispredict_i`` is set,
``rs_hart_i``, ``rs_bpq_i``, ``rs_taken_i`` and ``rs_kind_i`` describe the branch,
which must be the one that was in EX in the cycle before. A correctly predicted
branch needs nothing from the predictor.

A mispredict restores, at the end of its cycle, the state just after the branch with
its real outcome.

* The history becomes the block's saved history shifted left by the number of
  older conditional branches of the block, then by one more bit, the outcome, if the
  branch is conditional.
* The return stack pointer and top entry take their saved values. Then a call
  pushes its return address and a return pops.
* The queue ends after the branch.

The next lookup of the hart can be in the following cycle.

Return stack repair is exact when the wrong path overwrote at most the entry that
was the top at the block, which covers any number of wrong-path calls and a
wrong-path return followed by calls. A wrong path that returns twice and then calls
overwrites an older entry, which is not restored. A call while the stack already
holds 16 entries overwrites the oldest one, on the right path or the wrong one, so
with 16 live entries even one wrong-path call corrupts the bottom of the stack.

Commit and training
-------------------

The reorder buffer sends at most one branch a cycle with ``cm_valid_i``. It gives
the hart, the queue index (always the hart's oldest entry), the outcome, the target
and the kind. Branches that pseudo-retire in runahead are sent as well, because
they free entries. Clear ``cm_train_i`` for those whose outcome should not train
the tables. In the commit cycle a conditional branch shifts its outcome into the
committed history. In the next cycle the training record has been read, a call
pushes onto the committed return stack and a return pops.

Training uses the records of the branch's block. It writes nothing for a block that
was looked up during the table initialization.

BTB training
~~~~~~~~~~~~

A taken branch of any kind writes its BTB entry (tag, position, kind and target) in
the second cycle after its commit. The way is the way that hit at the lookup,
otherwise a way recorded among the last four allocations for the same set, tag and
position, otherwise the lowest way that was invalid at the lookup, otherwise the
round-robin way, which then advances. The recorded allocations prevent a branch that
commits several times before its first allocation is visible from taking several
ways. A write clears the recorded allocations of its set and way that name another
branch, and an allocation records itself as the newest.

Direction training
~~~~~~~~~~~~~~~~~~

A conditional branch trains the tables that its lookup read. Each table row is taken
from the last training write of that table if it went to the same row, otherwise
from the copy read at the lookup. The bimodal row is chosen the same way. The
provider, the alternate and the tagged prediction are recomputed from these rows.

* The bimodal counter of the position moves towards the outcome.
* The provider counter moves towards the outcome. When the provider and alternate
  predictions differ, the provider's usefulness rises if the provider was right and
  falls if it was wrong.
* When the tagged prediction was wrong and the provider is not T4, a new entry goes
  into the shortest longer table with a way that is invalid or has usefulness 0, an
  invalid way first, then way 0. It holds the tag, the position, a counter of 4
  (taken) or 3 (not taken) and usefulness 0. When no longer table has such a way,
  every way of the longer tables loses one usefulness point.

A row is written in the second cycle after the commit, and only when it changes.

Because rows are written whole, an update can undo a newer write of the same row
by another branch when a write to another row came in between.

Flush and runahead
------------------

A flush of a hart (``flush_valid_i``) sets the speculative history to the committed
history, including a branch committed in the same cycle, at the end of that cycle.
The speculative return stack follows at the end of the next cycle, before the first
F2 of a refetched block can read it. The flush empties the hart's queue.

``ra_checkpoint_i[h]`` saves the committed history and return stack of hart *h* as
they stand after every branch committed before that cycle. ``ra_restore_i[h]`` sets
the committed and speculative history and return stack of the hart to the
checkpoint. Branches committed up to and including the restore cycle no longer
change the committed state. Send the restore together with the flush of the hart
that ends the runahead period.

Where events meet
~~~~~~~~~~~~~~~~~

For one hart in one cycle, a restore wins over a flush, a flush over a mispredict,
and a mispredict over a delivery. A delivery of another hart, commits and training
go on independently. Training and prediction of the same row in one cycle is
allowed: the prediction reads the row before the write.

Reset
-----

``rst_ni`` clears every pointer, history, return stack and pipeline valid bit. The
table RAMs are not reset. For 512 cycles after reset the predictor writes one row of
every table a cycle with its initial value (invalid entries, bimodal counters of 1).
During that time lookups find no BTB hit and no tagged hit and the bimodal counters
read 1, so every block is predicted not taken, while history, return stack and queue
work as usual. Requests are accepted from the first cycle after reset.

Hashes
------

For block address *B* and lookup history *H*, let fold(*H*, *L*, *W*) be the
exclusive or of the *W*-bit chunks of the *L* youngest history bits (bit *i* goes to
bit *i* mod *W*). For tagged table *t* with history length *L*:

* row = *B*\[8:0] xor *B*\[17:9] xor fold(*H*, *L*, 9)
* tag = *B*\[18:9] xor fold(*H*, *L*, 10) xor (fold(*H*, *L*, 9) shifted left by one)

The bimodal counter of position *q* is counter 8 *B*\[1:0] + *q* of row *B*\[8:2].
The BTB set is *B*\[7:0] and its tag is *B*\[19:8] xor *B*\[31:20] xor
*B*\[36:32].

Kinds
-----

``rs_kind_i`` and ``cm_kind_i`` use this encoding.

.. list-table::
   :header-rows: 1

   * - kind
     - code
   * - conditional branch
     - 0
   * - jump
     - 1
   * - call
     - 2
   * - return
     - 3

Ports
-----

``NUM_HARTS`` is 2 or 1. Every signal is synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - clk_i
     - in
     - 1
     - core clock
   * - rst_ni
     - in
     - 1
     - active-low reset
   * - f1_valid_i
     - in
     - 1
     - F1 request
   * - f1_hart_i
     - in
     - HART_W
     - hart of the request
   * - f1_pc_i
     - in
     - PC_W-1 (bits 40 to 1)
     - fetch address
   * - f2_taken_o
     - out
     - 1
     - F2, the request of the previous cycle ends in a taken branch
   * - f2_target_o
     - out
     - PC_W
     - F2 target, valid with f2_taken_o
   * - f3_valid_i
     - in
     - 1
     - F3 block offered for delivery
   * - f3_pd_cond_i, f3_pd_jump_i, f3_pd_call_i, f3_pd_ret_i
     - in
     - 8 each
     - F3 predecode by position
   * - f3_taken_o
     - out
     - 1
     - F3, the block ends in a taken branch
   * - f3_pos_o
     - out
     - 3
     - F3, position of the last halfword to deliver
   * - f3_npc_o
     - out
     - PC_W
     - F3 next fetch address
   * - f3_redirect_o
     - out
     - 1
     - F3 next fetch address differs from the one F2 chose
   * - f3_stall_o
     - out
     - 1
     - F3, the hart's queue has fewer than eight free entries
   * - f3_bpq_o
     - out
     - BPQ_IDX_W
     - F3, queue index of the first delivered branch
   * - ex_valid_i
     - in
     - 1
     - a branch is in EX
   * - ex_hart_i
     - in
     - HART_W
     - its hart
   * - ex_bpq_i
     - in
     - BPQ_IDX_W
     - its queue index
   * - brk_valid_i
     - in
     - 1
     - a branch resolved (kill bus)
   * - brk_mispredict_i
     - in
     - 1
     - it mispredicted (kill bus)
   * - flush_valid_i
     - in
     - 1
     - hart flush (kill bus)
   * - flush_hart_i
     - in
     - HART_W
     - flushed hart (kill bus)
   * - rs_hart_i
     - in
     - HART_W
     - hart of the resolved branch
   * - rs_bpq_i
     - in
     - BPQ_IDX_W
     - its queue index
   * - rs_taken_i
     - in
     - 1
     - its outcome
   * - rs_kind_i
     - in
     - 2
     - its kind
   * - cm_valid_i
     - in
     - 1
     - a branch commits or pseudo-retires
   * - cm_hart_i
     - in
     - HART_W
     - its hart
   * - cm_bpq_i
     - in
     - BPQ_IDX_W
     - its queue index, the hart's oldest
   * - cm_taken_i
     - in
     - 1
     - its outcome
   * - cm_target_i
     - in
     - PC_W
     - its target, used when taken
   * - cm_kind_i
     - in
     - 2
     - its kind
   * - cm_train_i
     - in
     - 1
     - train the tables with it
   * - ra_checkpoint_i
     - in
     - NUM_HARTS
     - save the committed history and return stack of a hart
   * - ra_restore_i
     - in
     - NUM_HARTS
     - restore a hart's history and return stack from its checkpoint

The predictor takes no branch mask and no ``brk_tag_i``, because it keeps no
operation that a mask names. The queue index identifies the branch.

Verification
------------

``make test-jc_bp`` runs one testbench with a one-hart and a two-hart predictor, on
Verilator and on the simulator (once from unknown and once from random start
state), with fixed seeds. A cycle-level driver plays synthetic programs through the
ports as fetch unit, branch unit and reorder buffer. It follows the predictions,
executes the real path to find mispredicts, resolves branches out of order, commits
in order, and adds flushes, runahead periods, undelivered blocks, queue stalls and
a reset in mid-traffic. A reference model written from this page predicts every
output in every cycle and the histories and queue pointers inside the design. On
top of the model, the driver checks the committed history of each hart against the
outcomes of its own real path, the speculative history after every mispredict and
flush against the real path, return addresses against the program's own call stack,
and BTB targets after training. The bound checkers in ``dv/sva/jc_bp_checker.sv``
check the fetch and branch contract, the table sweep and the queue pointers.

Accuracies measured by ``make test-jc_bp`` after 600 warm-up executions of the
branch, with the lookup rule above. The harts column gives ``NUM_HARTS``.

.. list-table::
   :header-rows: 1

   * - pattern
     - harts
     - TAGE
     - bimodal
   * - loop branch of period 7
     - 1
     - 100.0%
     - 85.7%
   * - loop branch of period 7 on hart 0, the correlated branch below on hart 1
     - 2
     - 99.8%
     - 85.1%
   * - exclusive or of two random branches two blocks earlier
     - 1
     - 99.1%
     - 49.1%
   * - the same on hart 1, beside the loop on hart 0
     - 2
     - 98.9%
     - 50.9%
   * - exclusive or of the two immediately preceding blocks (reported only)
     - 1
     - 81.5%
     - 50.2%
   * - the same (reported only)
     - 2
     - 80.1%
     - 49.4%

The test requires at least 95% from TAGE and less than 95% from the bimodal counters
on the first four rows. Always-taken branches and trained jumps and calls are
predicted taken in F2 with the trained target and F3 keeps every F2 prediction
after warm-up, and returns nested 16 deep, with mispredict repairs inside the
nesting, are predicted exactly.

Limitations
-----------

* Because a lookup excludes the two youngest blocks of its hart, a branch cannot
  correlate with the blocks just before it in back-to-back fetch (last row of the
  table above).
* The return stack repair is not exact in the cases given above.
* A training write can undo an update of the same row when the rows it reads are
  older than another branch's write, as described above.
* Commit trains one branch a cycle.
