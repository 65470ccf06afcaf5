======================
Jicin-SMT architecture
======================

Jicin-SMT is an out-of-order RV64GC core in which two harts share one pipeline. Every
structure behind rename is shared between the harts on demand. A hart whose oldest load
waits on DRAM runs ahead of it and frees its share of the machine, instead of holding
it. The smt2 and st1 variants are built from one source tree through the parameter
NUM_HARTS (2 or 1), and every size in this document is the same in both.

What the core shows at its ports and registers is specified in the jc_core interface
document. This document describes how the design meets it.

Clock and reset
===============

One clock, clk_i at 360 MHz (2.78 ns), drives the whole core, and every port is
synchronous to it. rst_ni is asserted asynchronously and released through the reset
synchronizer wrapper in rtl/common, so the core has exactly one reset domain. Every
unit resets its control state from the synchronized reset. RAM contents are never reset,
and every RAM has flop valid bits in front of it.

Every unit is timed alone with the same port budgets, which give the cycle, less the clock
uncertainty and the 420 ps share of the route between units, half to the driving unit and
half to the receiving one. The physical
design document gives the budgets and the unit-by-unit layout.

Pipeline
========

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Stage
     - Units
     - Work
   * - F0
     - jc_fe
     - Hart choice (taken block, runahead yield, ICOUNT), next PC.
   * - F1
     - jc_fe, jc_bp
     - L1I tag and data read, ITLB lookup, BTB, bimodal and TAGE table reads.
   * - F2
     - jc_fe, jc_bp
     - Way select, parity check, predecode, BTB and bimodal redirect (one bubble).
   * - F3
     - jc_fe, jc_bp
     - TAGE and return stack override (two bubbles), RVC expansion, alignment.
   * - DE
     - jc_fe
     - Decode of four instructions into the hart's 32-entry instruction queue.
   * - R1
     - jc_ren
     - Map table read, dependences within the group.
   * - R2
     - jc_ren
     - Register allocation, map write, branch snapshot, INV and ready bit read.
   * - DS
     - jc_ren, jc_iq, jc_lsu, jc_rob
     - Dispatch into an issue queue, a ROB row and the LQ or SQ.
   * - IS
     - jc_iq
     - Wakeup and select.
   * - RR
     - jc_iq
     - Register read and bypass.
   * - EX
     - jc_ex, jc_fp, jc_lsu, jc_mmu
     - Execution, or address generation beside the DTLB lookup of the base register's
       page.
   * - TG
     - jc_lsu, jc_dc
     - Tag compare, SQ search, bank arbitration.
   * - DA
     - jc_dc
     - Data read of the hit way in its bank.
   * - LW
     - jc_lsu, jc_dc
     - SECDED check, alignment, forwarding merge, writeback.
   * - CM
     - jc_rob
     - Commit of up to four instructions a cycle.

An ALU result wakes its dependents for back-to-back issue. A load wakes its dependents
speculatively so that they are selected four cycles after it, which gives the load-to-use
latency of four cycles from the load's EX to the dependent's EX. A miss, a bank conflict,
a forwarding stall or any other outcome known by DA cancels the dependents issued in the
load's shadow. The cancel comes in the load's LW cycle, before their EX. They keep their
queue entries until the load's outcome is known and then issue again.

A data error that jc_dc finds by its SECDED check in LW comes after that point. The load
still writes its register and completes with a replay mark, or with cause 24 for a
poisoned word, and the hart flush at the ROB head removes its dependents. The check is
kept in LW because moving its syndrome into the cancel path would put a 72-bit decode in
front of the select loop.

The DTLB is looked up in EX with the base register's page number, in parallel with the
address add, so TG holds only the tag and SQ compares. A load or store whose address
falls in another page than its base register replays once with the computed page. A
branch resolves in EX of P1 and redirects F0 in the next cycle, for a mispredict penalty
of about 12 cycles.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Unit
     - Contents
   * - jc_fe
     - Per-hart PCs and fetch state, 32 KiB 4-way L1I with 64-byte lines and parity on
       tags and data, 32-entry ITLB, 16 bytes a cycle, RVC expansion, 4-wide decode,
       per-hart 32-entry instruction queues, ICOUNT hart choice, one outstanding L1I
       miss per hart.
   * - jc_bp
     - Bimodal base and four tagged TAGE tables of about 8K entries in total, 1,024-entry
       BTB, per-hart 16-entry return stacks and global histories repaired from branch
       snapshots.
   * - jc_ren
     - Per-hart map tables, free lists of 192 integer and 128 FP registers, an INV bit
       per register, per-hart ownership vectors, 16 branch snapshots shared by the
       harts, one runahead checkpoint per hart, 4-wide rename of one hart a cycle.
   * - jc_iq
     - Integer queues A and B of 20 entries each, a 24-entry memory queue, a 20-entry FP
       queue, single-cycle wakeup and select, the physical register files and the bypass
       network.
   * - jc_ex
     - Three ALUs, the branch unit, a 3-stage 64x64 multiplier and a radix-4 divider.
   * - jc_fp
     - Single and double FMA in 5 stages, iterative divide and square root,
       conversions, compares and moves, every rounding mode and flag.
   * - jc_lsu
     - AGUs, 32-entry LQ, 24-entry SQ with committed-store drain, store-to-load
       forwarding, store-set predictor, ordering checks and replay, LR, SC and AMOs at
       commit, 512-byte runahead cache.
   * - jc_dc
     - 32 KiB 8-way write-back L1D with 64-byte lines in 8 banks of 8 bytes, two loads a
       cycle, 16 MSHRs with merging, 8-entry write-back buffer, SECDED on data and tags,
       back-invalidate handling.
   * - jc_mmu
     - 32-entry DTLB (the ITLB is the same module inside jc_fe), 1,024-entry 4-way L2
       TLB, two walkers, 16-entry walk cache, ASIDs and SFENCE.VMA, PMP checks, Svade
       faults.
   * - jc_rob
     - 128-entry ROB, commit of up to four a cycle with a per-hart cap, precise traps,
       per-hart CSRs, privilege, interrupts.
   * - jc_ra
     - Runahead controller per hart, with entry, filters, checkpoint control, exit and
       counters.
   * - jc_biu
     - AXI4 master with 16 IDs, back-invalidate port, APB3 control, status, injection
       and counter registers.

Issue ports
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Port
     - Queue
     - Work
   * - P0
     - integer A
     - ALU, multiplier
   * - P1
     - integer A
     - Branches, JAL, JALR
   * - P2
     - integer B
     - ALU, divider
   * - P3
     - integer B
     - ALU
   * - P4
     - memory
     - Load
   * - P5
     - memory
     - Load, store address or store data
   * - P6
     - FP
     - FMA, divide and square root, conversions, compares, moves between files

A store is two micro-ops in the memory queue, address and data, which issue on P5
independently. The integer register file has 12 read and 7 write ports and the FP file
4 read and 3 write ports, both in flops. The multiplier and the divider write back
through their port's write slot, which the select logic keeps free for them.

Kills and recovery
==================

Units pass a hart ID, a ROB ID (row and slot) and a 16-bit branch mask with every
operation. Two kinds of kill exist, and neither needs an age compare outside the ROB.

A mispredicted branch kills every operation whose mask has its snapshot bit, and
restores the hart's map table, free-list allocations, global history and return stack
from its snapshot. A correctly predicted branch clears its bit everywhere. Rename stalls
a hart's branch while no snapshot is free or the hart holds its snapshot cap.

A hart flush kills every operation of one hart. Exceptions, interrupts, ordering
replays, FENCE.I, SFENCE.VMA, CSR writes with side effects and runahead exit use it. All
of them except runahead exit are taken when the instruction reaches the ROB head.

Every stage, long-latency unit (divider, FP divide, walker, MSHR waiter list) and queue
applies both kills, so no killed operation writes a register or changes state.

The free list is a bit vector, and each hart has an ownership vector of the physical
registers it holds. Each snapshot records the registers that its hart allocated after
it. A mispredict recovery frees only those recorded registers that the hart still owns,
because a younger recovery may already have freed one and the other hart may have taken
it since. A hart flush frees every register that the hart owns and its committed map
does not hold.

Reorder buffer and commit
=========================

The ROB is 32 rows of four slots. Rename writes one row a cycle for one hart, and the
rows of each hart form a list in program order. The issue queues keep the dispatch order
of the entries of both harts in one age matrix per queue, and the LQ and the SQ keep age
within a hart with local age matrices. Commit takes up to four instructions a
cycle from the two hart heads. The hart with priority alternates every cycle, and no hart
commits more than its commit cap in one cycle.

Traps are precise and taken at the ROB head. An interrupt is taken at the head by a hart
flush. Once an I/O load of the hart has been sent to jc_biu, or jc_dc has accepted the
hart's LR, SC or AMO, the hart's interrupts are held off until that instruction commits
or takes its own exception. Without this hold, a flush after the bus
or the cache had performed the operation would perform it a second time when the
instruction runs again.

Memory ordering
===============

The core implements RVWMO as defined in the RISC-V unprivileged specification, chapter
RVWMO Memory Consistency Model. Both harts share one L1D and a store becomes visible to
both harts at the same moment, when it is written to the L1D.

1. A load searches the older stores of its own hart. The youngest overlapping store
   forwards if it covers every byte and its data is present. Otherwise the load waits
   and replays. A hart never reads the other hart's store before the store is written to
   the L1D.
2. A store address that overlaps a younger executed load of its hart that did not take
   its data from it marks that load, which replays by a hart flush when it reaches the
   ROB head, and the store-set predictor is trained.
3. When a line leaves the L1D (eviction or back-invalidate) or a store of the other hart
   writes it, the executed and uncommitted loads to that line are marked and replay at
   the ROB head, except that a line leaving does not mark the load at its hart's ROB head.
   A load served by a fill that is not installed, because a back-invalidate met its MSHR,
   is marked the same way unless it is already at its hart's ROB head, and a
   back-invalidate that meets a fill after its last beat sends the line event of a line
   leaving, so the loads that the fill served before are marked too. So two loads of one
   address never see new data and then old.
4. FENCE, FENCE.TSO and AMOs, LR and SC with aq or rl wait at the ROB head until the
   hart's committed stores have drained. A younger memory operation of the hart that
   issues before they commit is killed by the flush at their commit and issues again, so
   none takes effect before them. A committed store has drained once it is written to the
   L1D, or once it is merged into an MSHR whose read has received its last beat (or
   ended with a bus error). Unless the fill failed, the L2 has then given the line to the
   core, so an agent that reads the line after a later I/O access of the hart gets the
   store through a back-invalidate. A store whose fill failed is dropped and reported by
   err_irq_o (BUS_ST_FILL). Loads of the hart still take the store's bytes from the MSHR
   before the last beat. Rules 5 to 7 wait for the same condition. A fence (rules 4 to 6)
   claims the fence sequencer that both harts share only once its own hart's stores have
   drained. Each hart's stores drain through a queue of their own in jc_dc, and a store
   that misses never waits for an MSHR that the other hart holds (see L1D), so the drain and
   the fence never wait for the other hart's stores or fills, except the fill of a line that
   the hart stores to itself.
5. SFENCE.VMA and satp writes wait at the ROB head for the hart's stores to drain, so
   walks read the new PTEs. They then invalidate the hart's TLB and walk cache entries
   and advance the hart's translation generation. Every walk carries the generation it
   started under, and a walk that finishes under an older one fills nothing.
6. FENCE.I waits for the hart's stores to drain. jc_dc then waits for the installs of the
   lines that hold stores of the hart or that hold stores and have arrived, so that every
   store the hart's loads can see, the other hart's included, reaches its fetches. It writes
   back every dirty line, which stays valid and clean, the L1I is invalidated, and any L1I
   fill in flight is not installed. The hart then refetches.
7. LR, SC and AMOs execute at the ROB head after the hart's stores drain, as a locked
   read-modify-write in jc_dc. The reservation is cleared by SC, a trap, the eviction of
   the line, the invalidation of the line by a back-invalidate, and a store, SC or AMO of
   the other hart to the line. A reserved line is kept from replacement and from a
   back-invalidate's invalidation for 64 cycles after the LR, unless a back-invalidate of
   the line was pending at the LR, and any flush of the hart ends that time. An LR or AMO
   whose miss a back-invalidate meets on the bus installs its fill, runs on the line, and
   keeps the line from the back-invalidate in the same way until the AMO or SC has
   written, so an LR or an AMO completes after at most two reads of its line, and so does
   an LR/SC pair whose SC comes within those 64 cycles.
8. I/O loads execute at the ROB head and never take forwarded data. An I/O load waits
   until every older I/O store of its hart has its B response. I/O stores drain in order.
   Neither is ever performed in runahead.

The interrupt hold described under `Reorder buffer and commit`_ completes rules 7 and 8.

Caches and bus
==============

L1D
---

The L1D data arrays are eight single-port SRAM banks of 512 rows (set and way) by 72
bits, 64 data bits and 8 SECDED check bits. Bank b holds the word at byte offset 8b of
every line, so a fill writes all eight banks in one cycle and a load reads one word of
the way that hit. The tag compare in TG therefore comes before the bank read in DA. Bank
priority in a cycle is fill or victim read first, then the committed-store drain, then
the load on P4, then the load on P5, then the walkers. A loser replays or retries, and a
walker read that has lost eight cycles in a row goes ahead of the loads.

The tags are 28 bits with 7 SECDED check bits, held in flops, one array per way, with two
read ports for the load pipes and one shared by fills, store drains and
back-invalidates. A single-bit tag error is corrected and the tag rewritten, so a dirty
line keeps its data. An uncorrectable tag error invalidates a clean line, which is then
fetched again. On a dirty line the data cannot be written back because its address is
unknown, so the line is invalidated and the loss raises err_irq and is logged. The tags
carry SECDED rather than parity because a tag upset that strikes after a store has made
the line dirty must never drop the line's data without a trace. Valid and dirty bits and
the pseudo-LRU state are flops outside the tag arrays.

Committed stores drain oldest first per hart as a two-cycle read, merge, encode and
write of one 72-bit word. Each hart has a 4-entry drain queue of its own, and a drain that
retries sends back only the younger drains of its hart. A fill never evicts a line between
the read and the write of a drain into it. A committed store that misses allocates an MSHR, and its fill is installed
dirty with the store's bytes merged. A victim is read in one cycle into the write-back
buffer through the SECDED corrector.

The 16 MSHRs merge misses to one line, so at most one L1D read of a line is in flight.
Each MSHR keeps a list of waiting loads and a no-install flag that a back-invalidate
sets when it meets the MSHR's read on the bus and the MSHR holds no committed store and no
locked access.

In smt2 each hart keeps a share of the MSHRs. An awake hart's share is two, counting the
MSHRs it already holds. A hart asleep in WFI keeps one while a committed store of it, or a
page walk that jc_dc still holds for it, waits for an MSHR, and none otherwise, whatever it
holds. A hart takes a free MSHR only if the free MSHRs left afterwards still cover the other
hart's share. While a committed store or an LR or AMO of a hart finds no MSHR that it may
take, the loads, prefetches and walks of that hart take none, so the store or locked access
gets the next one. While both harts are awake, one hart alone holds at most 14 MSHRs. While
the other hart sleeps in WFI with nothing waiting, one hart can hold all 16, so a single
program on smt2 has 16 data misses in flight. When the sleeping hart wakes, or its store or
walk starts to wait, the MSHRs that the running hart frees are kept for its share again.

Write-back buffer
-----------------

The write-back buffer has eight entries, and entry n always uses AWID n. An entry leaves
the buffer when its B response arrives. FENCE.I cleans lines without invalidating them,
so a line can be dirtied and evicted again while its first write-back still waits for its
B response. The two write-backs carry different AWIDs and the L2 may perform them in
either order. A new entry whose line matches an entry still waiting for its B response is
therefore held and issued only after that response arrives. Reads of a line with a
write-back in the buffer wait the same way.

L1I
---

The L1I data arrays are one SRAM per way of 512 rows by 128 bits with one parity bit per
32 bits. Its tags (27 bits and parity) are flops. A parity error invalidates the line,
which is then fetched again. Each hart has one outstanding L1I miss.

Arrays over 4,096 bits go through the RAM wrapper to the ASAP7 SRAM macros. Arrays of
4,096 bits or less are flops. Predictor tables use the 1R1W macros or banked single-port
macros, so that training never blocks prediction.

Bus and back-invalidate
-----------------------

jc_biu carries the line reads of the 16 MSHRs, one L1I miss per hart and one I/O read,
and lets several reads share an ARID, relying on in-order return within an ID. It
checks each read against the write-back buffer before it issues it, and issues no read of
a line whose back-invalidate is in progress. It issues the reads that it held back for a
back-invalidate before it takes the next back-invalidate of the same line.

The L2 is inclusive and answers an L1D read only when it holds the line exclusively. The
L1D writes a line it holds with no upgrade request, and a plain AXI4 read does not tell
the L2 that a write may follow, so this rule is what gives the L1D its write permission.

jc_biu takes up to four back-invalidates at once and sends each line to both jc_dc and
jc_fe. jc_dc sets the no-install flag of every MSHR of the line whose read is on the bus
and that holds no committed store and no locked access. Such a fill serves the loads and
the walk that wait on it and is dropped. An MSHR that holds a committed store or a locked
access installs its fill, and jc_dc looks the line up only after that install and, for at
most 64 cycles, after the locked access has run. The lookup goes through the third tag
port, hands a dirty copy to the write-back buffer and invalidates the line. A
back-invalidate of a line held by a locked AMO waits until the AMO has written its
result. jc_fe invalidates its copy and sets the no-install flag of a matching L1I miss,
whose fill then serves only the fetch that started the miss.
jc_biu then waits for the fills of reads that were already on the bus and for the B
responses of the line's write-backs, and queues the response with its line address.
Responses leave in the order in which they complete, and the line address tells the L2
which request each one ends.

The ordering rules of the bus side (B1 to B11) and of the L1D pipeline (P1 to P13) that
the protocol models check are listed in the protocol models document, section "Rules for
the specification", and are part of this specification. jc_dc and jc_biu follow them.

MMU
===

The DTLB serves both memory pipes in EX with a read port each. Entries of the L1 TLBs, the
L2 TLB and the walk cache carry the hart ID, the ASID and the global bit, so neither hart
ever hits the other's translations and SFENCE.VMA touches only its own hart. The walkers
read PTEs through a third, low-priority L1D port, and their reads are PMP-checked. A
walk is never cancelled by a kill. It completes, fills the TLBs and answers only the
requesters that are still alive. PMP is checked on the physical address in the stage
after translation, for fetches, loads, stores and walks. A PTE whose PPN sets a bit above
physical address bit 39 raises an access fault.

Runahead
========

Entry
-----

A hart is considered for runahead when the load at its ROB head, a plain cacheable load,
waits on an L1D miss. The decision is taken once per blocking load, in the first cycle in
which the load has waited at the head for the APB entry threshold or more, and only if
runahead is enabled for the hart. The enabled filters are checked in this order, and the
first that blocks is counted:

* Short. The blocking miss has been outstanding for more cycles than the APB short-period
  limit, so too little of it is left.
* Overlap. The blocking miss is a line that the hart's last period prefetched early, so
  that period already ran past the load for longer than the miss has left to wait, and a
  new period would end short of where the last one ended. A prefetch counts as early when
  its MSHR had been allocated for at least half as long as the blocking miss of its period
  when that period ended on its blocking fill. The rule assumes that the two misses take
  about equally long, as misses to DRAM do. A period that ended on an interrupt or on EN
  cleared leaves no early prefetch. A load whose miss is new, for example one whose address
  was INV in the last period, is never blocked by this filter, because its whole latency is
  left and the period can run past the last one.
* Useless. A 64-entry table per hart, indexed by bits 6:1 of the load's PC, holds a 2-bit
  counter and a 3-bit blocked count per entry. A counter below 2 blocks entry, except
  that every eighth blocked decision of an entry runs a period, so that the counter can
  recover. The counter resets to 2. It rises when a period started by that entry issued a
  prefetch, and falls when a period issued none although the prefetch cap and the MSHRs
  that the hart may take (see L1D) allowed a prefetch in at least one of its cycles. A
  period in which no MSHR was ever free for the hart leaves the counter unchanged.

If the blocking fill is installed in the decision cycle, the hart does not enter.

Checkpoint and detach
---------------------

On entry the hart keeps its committed map table, and the global history and return
stack as of the blocking load, as its checkpoint. It marks the load's destination INV.
Every load of the hart that waits on an MSHR, the blocking load included, is detached
from it and completes INV, so no fill can later write a register or a queue entry that
pseudo-retirement has freed and the other hart may have taken. The hart keeps only a
pointer to the blocking MSHR to see its fill. Registers that the checkpoint holds are
never freed during the period.

Pseudo-retirement
-----------------

The load and every younger instruction pseudo-retire as soon as they complete, at up to
four a cycle, freeing their ROB rows, queue entries and registers. Pseudo-retirement never
reaches the commit trace, the CSRs or memory.

An instruction with an INV source at dispatch skips the issue queues and completes INV
at once. One whose source turns INV while it waits leaves its queue at its next select.
An integer or FP micro-op then completes INV on its queue's INV port and never reaches
jc_ex or jc_fp, so those units only see valid operands. A memory micro-op goes to the LSU
marked INV, which completes it INV without an access. A
branch with an INV operand follows its prediction. A branch with valid operands resolves
and recovers as usual.

A runahead load that hits the L1D, the runahead cache or an older store returns data. A
load that finds only some of its bytes in the runahead cache, or an INV byte, returns
INV. A load that misses allocates an MSHR as a prefetch if the prefetch cap and the
hart's share leave one and no MSHR holds the line, and returns INV without waiting. The
cap keeps MSHRs free for demand misses, and a hart in runahead stops fetching while the
cap is reached or while an MSHR is free but the hart may take none. A runahead
load that misses the DTLB waits only for a walk whose PTE reads hit the L1D. Otherwise it
completes INV and the walk goes on.

Stores write the runahead cache at pseudo-retirement, and INV data marks its bytes INV.
The runahead cache holds 512 bytes as 64 words of 8 bytes, each tagged with its hart and
address and holding a valid and an INV bit per byte. A word that is replaced is simply
lost, which only makes later runahead loads less accurate.

CSR instructions, LR, SC, AMOs, fences, SFENCE.VMA, MRET, SRET, WFI, ECALL, EBREAK, I/O
loads and stores, and anything that would trap complete INV and change nothing. jc_dc's
locked read-modify-write path never accepts a request from a hart in runahead.

Exit
----

The hart exits when the blocking line's fill arrives, installed or not, when an enabled
interrupt is pending for it, or when runahead is disabled for it. Exit is a hart flush
that restores the checkpoint, frees every other register that the hart owns, clears the
hart's runahead cache words, and refetches from the blocking load. The other hart is not
touched. An interrupt is then taken before the load. A branch resolution or walk result
that arrives after the exit is dropped by the kill, and a walk still fills the TLBs.

SMT policy
==========

Fetch and rename each pick one hart a cycle. A hart whose last fetch would be squashed
gives its fetch cycle to the other hart: when F1 holds the hart's taken block, the last
block of that hart in which F2 found a predicted-taken branch, F2 redirects the hart in
the next cycle and squashes what it would fetch now. In a loop with one taken branch per
iteration, as in most compute kernels, this cycle comes once an iteration. After that a
hart in runahead yields to a hart that is not in all but one of every N cycles, with N
from the APB (RA_YIELD), and last the lower ICOUNT wins, the count of the hart's
instructions in the front end and the issue queues. Rename applies the yield and ICOUNT.
The exact rules of fetch are in the jc_fe document, section "Hart choice and fetch
address", and those of rename in the jc_ren and jc_ra documents.

A rule only decides between two harts that may both fetch or rename, so a hart that gives
way still fetches when the other hart cannot. The yield bounds nothing for the runahead
hart: in the one cycle of a window in which it does not yield, ICOUNT decides, and a
normal hart with the lower count can keep it from renaming for a whole period. The
period still ends on its blocking fill, an interrupt or EN cleared.

Each hart has APB caps on ROB rows, issue queue entries, LQ and SQ entries and branch
snapshots, which in smt2 reset to three quarters of each structure: 24 of 32 ROB rows,
15, 15, 18 and 15 entries of the queues A, B, memory and FP, 24 of 32 LQ entries, 18 of 24
SQ entries and 12 of 16 snapshots. Commit alternates priority between the harts with at
most the commit cap (3 by default) from one hart. The prefetch cap (12 of 16 MSHRs by
default) is shared by both harts, and each hart keeps a share of the MSHRs (see L1D). A hart
in WFI holds no resources beyond its committed state and the page walks already under way
for it, and keeps one MSHR only while a store or walk of it waits for one. Its WFI flush
empties it, and jc_rob stops its fetch from the cycle of that flush until it wakes, so
nothing is fetched or dispatched for it in between.

The issue queues select the oldest ready entry whatever its hart, and the load pipes and
MSHRs serve loads without regard to hart, in the pipe order of the jc_dc document. A
runahead load never waits for an MSHR and never replays for want of one. It allocates a prefetch MSHR only under the
prefetch cap and otherwise completes INV at once, so the prefetch cap and the share keep
MSHRs free for a hart that is not in runahead.

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Event
     - Found in
     - Handling
   * - Bus error on a fetch fill
     - jc_biu, jc_fe
     - Line not installed, fetch block marked, instruction access fault at commit.
   * - Bus error on a demand data fill, PTE read or I/O load
     - jc_biu, jc_dc, jc_mmu
     - Line not installed, waiters marked, precise access fault at commit.
   * - Bus error on a runahead prefetch
     - jc_biu, jc_dc
     - MSHR freed, counted and logged.
   * - Bus error on a write-back, I/O store or committed store's fill
     - jc_biu
     - err_irq and log.
   * - L1D single-bit data error
     - jc_dc (LW, drain, victim)
     - Corrected, word rewritten, access replayed.
   * - L1D double-bit data error, clean line
     - jc_dc
     - Line invalidated and fetched again, access replayed.
   * - L1D double-bit data error, dirty line, consumed by a load, LR or AMO
     - jc_dc, jc_rob
     - Load marked, precise exception with cause 24 at commit.
   * - L1D double-bit data error, dirty line, in a PTE that a walk reads
     - jc_dc, jc_mmu, jc_rob
     - Walk ends without a fill, precise exception with cause 24 at commit for the load,
       store, AMO or fetch. The walk's answer carries the PTE's line to the access, and the
       trap logs that line.
   * - L1D double-bit data error in a dirty line written back
     - jc_dc
     - err_irq and log. A partial store into the word keeps it poisoned.
   * - L1D single-bit tag error
     - jc_dc (TG)
     - Corrected, tag rewritten, dirty line kept, access replayed.
   * - L1D double-bit tag error
     - jc_dc (TG)
     - Clean line invalidated and fetched again. Dirty line invalidated, err_irq and
       log.
   * - L1I or TLB parity error
     - jc_fe, jc_mmu
     - Entry invalidated, access retried as a miss.

The APB injection register flips one or two chosen bits in the next write to a chosen
array and then disarms. Double-bit errors in L1I entries and TLB entries are outside
their parity protection.

Budgets
=======

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Budget
   * - Cycle
     - 2.78 ns at the slow corner, one 64-bit add and a bypass mux per stage
   * - Wakeup and select
     - One cycle for 20 entries and two selects per integer queue
   * - Load-to-use
     - 4 cycles
   * - st1 IPC, L1-resident integer kernel
     - At least 2.0
   * - Runahead gain, hash-probe and list-walk at 300-cycle misses
     - At least 25% fewer cycles, and under 2% cost on L1-resident kernels
   * - smt2, compute kernel beside hash-probe
     - At least 75% of its single-hart IPC
   * - Data misses in flight
     - 16
   * - CI
     - 10 minutes until every unit runs at the top level, then 30, on a machine that
       may have two cores. Mutants rebuild a unit harness or only the mutated unit.

Unit interfaces
===============

jc_fe
-----

.. include:: units/jc_fe.rst

jc_bp
-----

.. include:: units/jc_bp.rst

jc_ren
------

.. include:: units/jc_ren.rst

jc_iq
-----

.. include:: units/jc_iq.rst

jc_ex
-----

.. include:: units/jc_ex.rst

jc_fp
-----

.. include:: units/jc_fp.rst

jc_lsu
------

.. include:: units/jc_lsu.rst

jc_dc
-----

.. include:: units/jc_dc.rst

jc_mmu
------

.. include:: units/jc_mmu.rst

jc_rob
------

.. include:: units/jc_rob.rst

jc_ra
-----

.. include:: units/jc_ra.rst

jc_biu
------

.. include:: units/jc_biu.rst
