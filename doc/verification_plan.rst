=================
Verification plan
=================

The core is verified at its ports against the jc_core interface document, with a
transaction-level reference model and checkers written from that document alone.
Expected values come from the reference model or from an independent implementation,
never from the design. The test lists under `Top-level test lists`_ and the port checkers
run in make test. Every other test and cover point of this plan is planned, unless its
row names the make target that runs it. The known issues list every run that fails.

Testbench
=========

The top-level testbench is SystemVerilog. It runs the core on Verilator, which also
measures line and branch coverage. The simulator runs its self-test but not the core yet.
It contains:

* an AXI4 L2 and memory model with per-region latency, out-of-order responses between
  IDs, random backpressure on every channel, back-invalidates, and SLVERR and DECERR
  responses (a second agent that holds and writes lines, for the ownership rules, is
  planned),
* an interrupt and timer source driving the four interrupt inputs of each hart and
  mtime_i,
* an APB driver that writes the control registers after reset and reads the counters,
* an ELF loader that places one program per hart,
* monitors on every port that feed the reference model and the checkers.

Each test runs from a fixed seed, reports its progress as it runs, and ends with a cycle
watchdog. A run also starts from random flop state (Verilator's random reset values) to
show that nothing relies on initial values.

Reference model and checks
==========================

Commit model
------------

A per-hart architectural commit model, written from the RISC-V specifications, steps one
instruction for every commit slot of its hart on the trace and compares the PC, the
instruction bits, the destination register and value, and the store address, mask and
data. For a trap slot it compares the cause, the interrupt flag, the PC written to the
exception PC register and the trap value, and then enters the handler.

An interrupt slot is accepted when that interrupt was pending in mip three cycles before
the slot, the trace latency of a trap decision that the jc_core interface gives, and is
enabled at the slot. The model takes the values of cycle,
mcycle, time and the input-driven bits of mip from the trace, after checking that cycle
and time never decrease. For memory that only one hart writes, the model predicts every
load value. For memory that both harts write, it takes load values from the trace and
hands them to the RVWMO checker. An SC may fail in the model whenever the interface
document lets the reservation be lost (a back-invalidate or eviction of the line, a store
of the other hart, a trap), and must fail when the monitor saw a back-invalidate of the
reserved line.

make cosim compares the same run against Spike's commit log for each hart, and the FP
unit's results are checked against softfloatpy.

Port checkers
-------------

Bound SystemVerilog checkers on the top-level ports check:

* AXI4 handshakes (valid held until ready, payload stable), burst shapes, AxCACHE,
  AxPROT and AWID values, W order and the outstanding limits,
* the core's ordering rules: one L1D read per line, no read or write-back of a line
  while a write-back of it waits for its B response, no read of a line between the
  acceptance of its back-invalidate and the response, one I/O read at a time and no
  I/O read ahead of an older I/O store's B response,
* one back-invalidate response per accepted request, naming a line that is outstanding,
  sent only after the write-backs and fills of that line have completed,
* APB3 rules, the completion bound of 8 cycles and PSLVERR for every unmapped address,
* reset values on every output while rst_ni is low, from the cycle it falls,
* err_irq_o equal to the OR of the interrupting ERR_STATUS bits as the APB model
  tracks them.

APB model
---------

The testbench checks, within the counting lag of 8 cycles, INSTRET against the hart's
commit slots, CYCLE against elapsed cycles and BUS_ERR against the error responses the L2
model sent. It checks ID after every reset and RA_ENTRY read through a reset against
their reset values. A register model that holds the whole map, reset values, access
types and counter rules is planned. It will check every read of a control register
exactly, RA_ENTERED as zero while runahead is disabled, PF_ISSUED against the L1D reads
on AXI, and MSHR_FULL, MSHR_OCC and RA_CYCLES against their bounds.

Invariants
==========

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Invariant
     - Check
   * - The commit stream is identical with runahead on and off.
     - Each onoff run of make test-ra, test-ra-smt2 and ra-full runs a program twice, once
       with RA_CTRL at its reset value and once with it cleared on both harts, and compares
       the two commit logs of each hart line by line up to the hart's store to tohost.
       Both runs are also checked against the reference model, and the run with runahead
       must enter at least one period on every hart. The programs share no written data
       between harts and take no asynchronous interrupt, and the values of cycle, mcycle,
       time and mip reads are left out of the comparison. make test-ra runs two random
       programs of 20 chase steps on st1 and make test-ra-smt2 one pair on smt2. make
       ra-full runs eight more programs of 20 steps, 30 programs of 60 steps, every kernel
       and six smt2 pairs.
   * - Physical registers are conserved.
     - A checker bound to jc_ren checks every cycle that each integer and FP register is
       either free or owned by exactly one hart, and that the counts add up to 192 and
       128. It also checks that entry copies the committed map, that the checkpoint is
       kept through the period and that exit restores it, and cp_ren_ra_period shows a
       whole period under these checks. At the end of each test both harts are idle and
       the free counts are checked against the committed maps. The SymbiYosys proof of
       the free lists covers the same property at small sizes.
   * - A hart in runahead never writes memory or CSRs and never traps.
     - jc_ra_inv_checker, bound inside jc_core in every top-level run, checks on the nets
       between the units that while a hart is in runahead it has no commit lane and no
       trace slot, is flushed only by its exit, writes no PMP CSR and keeps its mode,
       frm, mstatus and satp outputs, that the locked read-modify-write path accepts
       nothing from it and takes no write for it, and that it requests no I/O read. At
       all times every store drained to the L1D must belong to an SQ entry that committed
       for real and has not been written yet, and every I/O write must match an I/O
       store on the trace. The cp_ra_watch points show each path busy for the other hart,
       or tried by the hart in runahead, during a period.
   * - Every load returns a value that RVWMO allows.
     - The RVWMO checker below.

RVWMO checker
-------------

Tests of shared memory write a distinct value with every store, so each load value names
the store it read. From the trace the checker builds program order and the reads-from
relation for both harts. It derives coherence edges from them: the program order of each
hart's own stores to an address, the order implied by a hart reading one store and later
another, and the final value of each address read back after the test, which fixes the
last store. It then checks the axioms of the RISC-V unprivileged specification, chapter
RVWMO Memory Consistency Model: every load reads a store to its address that was
committed before the load, never a store of its own hart that follows it in program
order, and never a store older in coherence order than one its hart has already seen
for that address. LR and SC pairs keep atomicity, and the global order built from
preserved program order, reads-from, coherence and from-reads has no cycle. The checker
fails a test only when the known edges already form a cycle, so it never rejects a legal
execution, and it can miss a violation that would need a coherence edge it cannot
observe.

Top-level test lists
====================

Every top-level run loads one program per hart and checks each commit slot against the
reference model in lockstep. It also checks the I/O reads, the counters and err_irq_o as
the testbench document describes. At the end it cleans the L1D by back-invalidates and
compares memory with every committed store. The port checkers below are bound in every
run, and a run passes only on the testbench's PASS line.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Make target
     - Model
     - Runs
   * - make test-core
     - st1
     - The team's RV64IMC programs, the privilege programs, the random programs of seeds
       1 to 20 and the random S- and U-mode programs of seeds 1 to 10, at a 100-cycle miss
       latency with random backpressure on every channel, out-of-order responses and
       random back-invalidates, and two resets in traffic.
   * - make test-core-directed
     - st1
     - Each directed program below at seed 1 with the L2 model's default latencies, all
       but the two longest (alu_corners and bi_traffic) at seed 2 with a 30-cycle miss
       and a 4-cycle hit, and the interrupt, reset and injection variants, 30 runs in
       all. The commit logs of the seed-1 runs without interrupts, bus errors or resets
       are also compared with Spike.
   * - make test-core-smt2
     - smt2
     - Ten pairs with one program per hart and the traffic of test-core. Every team
       program runs once, random programs run against each other and beside kernels,
       and hash-probe runs beside compute.
   * - make test-core-fp
     - st1 and smt2
     - The directed FP programs, sgemm and the random F and D programs of seeds 1 to 8 on
       st1 with the traffic of test-core, each commit log also compared with Spike, and
       eight smt2 pairs of FP programs beside each other, beside random FP programs and
       beside integer kernels. It prints the cycles of fp_fma_rate's dependent chain and
       independent stream of 256 FMAs each.
   * - make test-ra, make test-ra-smt2
     - st1, smt2
     - The runahead invariants and corner cases below, at a 300-cycle miss latency and a
       14-cycle L2 hit with no backpressure. make ra-full runs the longer lists (see
       `Runahead runs`_).
   * - make test-tb
     - none
     - Self-test of the testbench models and port checkers, with one planted protocol
       fault per checker that must be caught.

Each of the first four targets keeps a list of known failures (CORE_KNOWN, CD_KNOWN,
SMT2_KNOWN, and FP_CORE_KNOWN with FP_SMT2_KNOWN). A listed run is still run and reported, but does not fail the target. Every
entry names its fault in a comment and in the known issues.

Directed programs
-----------------

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Check
   * - alu_corners
     - Every ALU, shift, multiply and divide operation, register and immediate forms and
       W forms, on a table of corner operands (0, 1, -1, the most negative value, 32-bit
       boundaries, alternating bits), division by zero and overflow, writes to x0, rd
       equal to both sources, a 240-step dependent chain through every latency, and
       divides cancelled on a wrong path.
     - Each result against the value the generator computed, and the trace against the
       model and Spike.
   * - branch_nest
     - Branches that resolve on the wrong path of an older mispredicted branch, random
       path selection, recursion deeper than the return stack, calls through changing
       tables, coroutine swaps through x1 and x5, and abandoned call chains.
     - Path and call counts in memory, and the trace.
   * - stlf
     - Stores and loads of every size and aligned offset within a word, with the line
       present and missing, forwarding from two stores, and loads that pass a store whose
       address or data arrives late.
     - Every loaded value, and the trace.
   * - io_order
     - I/O stores and loads to one device register and to a status register, bursts of
       eight I/O stores, I/O loads among cacheable accesses, on a wrong path and around
       FENCE, with a 60-cycle device latency.
     - The L2 model sees each committed I/O load once and never a wrong-path one, the
       loaded values match its reads, and no I/O load is sent before the B response of
       an older I/O store of its hart.
   * - fence_i_selfmod
     - Code rewritten while it is held in the L1I and while the stores are still dirty in
       the L1D: single words, two lines, half of a straddling instruction and compressed
       code written by bytes, each followed by FENCE.I and a jump.
     - The new code runs, and the trace.
   * - page_cross
     - Instructions that straddle a page, loops and branches across the boundary, and
       loads and stores whose address leaves the base register's page.
     - Values and the trace.
   * - trap_load
     - Misaligned accesses, illegal instructions, ECALL and EBREAK behind misses and
       divides, on wrong paths and back to back.
     - Cause, mepc and mtval of each trap, stores around the traps, and the trace.
   * - irq_load
     - Random MTIP, MSIP and MEIP pulses and periodic MTIP while the program runs
       misses, divides, atomics, calls and I/O loads, and WFI.
     - Work results equal with and without interrupts, every atomic once, and each
       interrupt slot accepted by the model.
   * - irq_once
     - Interrupts at every offset around an I/O load with a 200-cycle latency, an AMO and
       an LR/SC increment, with long and short pulses.
     - Each I/O read and each atomic happens once.
   * - bus_err
     - SLVERR and DECERR windows hit by loads, by a load behind a miss and on a wrong path,
       and by fetches, including an instruction that straddles into a window.
     - A precise access fault (cause 5 or 1) with the right mepc and mtval for each
       committed access, none on a wrong path, and BUS_ERR. Spike runs the same program
       with the windows unmapped.
   * - wb_err
     - Dirty lines in a window whose writes fail, evicted by conflicts and cleaned by
       FENCE.I.
     - err_irq_o rises, and the rest of memory is written back correctly.
   * - bi_traffic
     - Random back-invalidates at 80 per thousand cycles, four open, to recently read
       lines and lines never read, while the program dirties more lines than the L1D
       holds, mixes atomics and loads and rewrites a routine.
     - The port checkers, the counts and sums in memory, every atomic once, and the
       final memory check.
   * - fp_arith, fp_convert, fp_misc
     - Every F and D operation at each static rounding mode and the dynamic one, on both
       zeros, subnormals, the extreme normals, infinities, quiet and signalling NaNs,
       random operands and unboxed singles.
     - Each result and the flags it raised against softfloatpy, and the trace.
   * - fp_csr
     - fflags, frm and fcsr through every CSR form, accruing flags, FS after each kind of
       instruction, reserved rounding modes, and every FP instruction class with FS Off.
     - Values read back, cause and mtval of each trap, FS and SD, and the trace.
   * - fp_mem
     - FP loads and stores at every offset, compressed FP accesses, NaN boxing and moves.
     - Values in registers and memory, misaligned traps, and the trace.
   * - fp_spec
     - Flag-raising FP operations on wrong paths, FDIV and FSQRT flushed by frm writes and
       traps and issued again at once.
     - No flag or register written from a wrong path, results under the new rounding
       mode, and the trace.
   * - fp_fma_rate
     - A dependent chain and an independent stream of 256 FMADD.D each.
     - Their cycle counts, printed by make test-core-fp, and the trace.

The port checkers run in every run. They cover the SVA items of the specification: the
AXI4, APB3 and back-invalidate protocol and reset rules, the commit-trace sanity checks
of the testbench document, and the physical register check bound in jc_ren (every
register free or owned by exactly one hart, 192 and 128 in all).

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Check
   * - ra_fill_at_entry
     - A load blocks at the ROB head on a miss. The L2 model sweeps the fill's latency
       over a window of cycles around the entry decision until the last beat arrives in
       the decision cycle.
     - The hart does not enter for that load. cp_ra_fill_at_decision is hit. The trace
       matches the model.
   * - ra_irq
     - An external interrupt rises while the hart is in runahead.
     - The hart exits, the trap is taken with the blocking load's PC, the load runs
       again after the handler, and the trace matches the model.
   * - ra_bi_reserved
     - A hart takes an LR reservation, then blocks on another line and enters runahead.
       The L2 model back-invalidates the reserved line during the period.
     - The SC after the exit fails. The other hart's view of memory is unchanged.
   * - ra_both_full
     - Both harts run list-walk with PF_CAP at 16, so both are in runahead and all 16
       MSHRs are taken.
     - No hang. Each blocking fill ends its period. The demand misses after exit are
       served. The useless counters are not lowered (cp_ra_no_free_mshr).
   * - ra_inv_branch_exit
     - A branch depends on the blocking load through a long divide chain, so it resolves
       after the exit.
     - The late resolution is dropped by the kill, and the trace matches the model.
   * - ra_walk_exit
     - A runahead load needs a walk whose PTE lines have a long latency, and the
       blocking fill arrives before the walk ends.
     - The walk completes and fills the TLBs, answers nobody and traps nowhere. The
       trace matches the model.

Design review rows 13 to 18
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Check
   * - irq_once
     - An I/O load with a 200-cycle device latency, and an AMO to a cacheable line. An
       interrupt is raised at every cycle offset of a window around the AR of the I/O
       load and around the AMO's fill.
     - The device model sees each I/O read once, the AMO's location changes once, and
       when the bus saw the operation the trace shows its commit before the trap.
   * - wb_after_wb
     - FENCE.I cleans a dirty line, a store dirties it again, and nine conflicting lines
       evict it while the L2 model holds the first write-back's B response for 500
       cycles.
     - The second write-back's AW follows the first B response. Memory ends with the
       newest store.
   * - bi_order
     - The L2 model back-invalidates four lines at once: one dirty with a slow B
       response, one clean, one with an MSHR in flight, one not cached.
     - Four responses, each naming one of the lines once, in any order, each after the
       completion conditions of its line.
   * - bi_fill_replay
     - Two loads of a line wait on one MSHR, an older load of the line issues later, and
       the L2 model back-invalidates the line and lets its second agent write a new
       value before the older load's miss is served. A variant waits with an LR.
     - The RVWMO checker finds no new-then-old pair. In the LR variant the SC fails.
   * - inj_l1d_tag_single, inj_l1d_tag_double_dirty, inj_l1d_tag_double_clean
     - ERR_INJ is armed for the L1D tag, then a committed store misses and installs its
       line dirty (for the clean case a load installs it), and a load of the line
       follows.
     - With one bit flipped, the store's data survives to the write-back and CORRECTED
       is logged. With two bits flipped in a dirty line, err_irq_o rises, TAG_LOSS is
       logged with the line, and clearing ERR_STATUS lowers err_irq_o. With two bits
       flipped in a clean line, REFETCHED is logged and the load returns memory's
       value.
   * - l2_exclusive
     - The L2 model's second agent holds a line, the core reads it through the L1D and
       stores to it, and the agent then reads it.
     - The model never answers an L1D read without ownership, back-invalidates the core
       before the agent's read, and the agent sees the stored value.

The corner cases run in make test-ra (st1) and make test-ra-smt2 (smt2), and each fails
unless its cover points were hit in its own run. Programs are in dv/tests/cases (ra_*.S). In
make test-ra-smt2, ra_both_full runs a pointer chase with eight independent misses a step on
both harts, and make ra-full adds list-walk on both harts. ra_inv_branch_exit shows its case
with cp_ra_exit_branch_open and cp_ra_exit_div_busy. In its runs no branch of the exited hart
reached the resolution port after the exit, as the kill rule of the architecture document
expects, so cp_br_resolve_after_exit stays at zero. A case that fails on a known fault is listed in
RA_KNOWN. Four more cases of the same targets go beyond the requirements' list:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Check
   * - ra_pf_bus_err
     - Each chase step is followed by a load into an SLVERR window that waits for a divide
       chain, so it issues as a runahead prefetch.
     - cp_ra_pf_bus_err, PF_DROPPED above zero, BUS_ERR by the testbench, and the precise
       load access fault of the demand load after the exit by the reference model.
   * - ra_st_ld
     - In one period a runahead store writes the address of a probe line to a slot, and
       a younger runahead load of the slot feeds a further load. The slot held the address
       of a line that nothing else reads.
     - cp_ra_probe_prefetch (a prefetch of a probe line), and the other line is never read.
   * - ra_disable_mid
     - The testbench clears RA_CTRL.EN when RA_CTRL.ACTIVE reads 1, ten times.
     - The exit within 16 cycles, cp_ra_exit_disable.
   * - ra_irq_fill (make ra-full)
     - A chase of 4,000 steps with random external interrupt pulses.
     - cp_ra_irq_with_fill, an interrupt pending in the cycle of the blocking fill.

Design review rows 1 to 12
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it does
   * - ra_detach
     - Hart 0 enters runahead with several loads waiting on misses while hart 1
       allocates registers and LQ entries heavily. No fill reaches a freed entry.
   * - ra_atomics
     - LR, SC, AMOs and fences reached in runahead complete INV and write nothing, and
       the other hart's reservation survives.
   * - fence_i_selfmod
     - A program writes new code, executes FENCE.I and runs the new code.
   * - sfence_pte
     - A program changes a PTE, executes SFENCE.VMA and uses the new mapping, while a
       walk of the old mapping is in flight.
   * - io_order
     - I/O stores and loads to one device register and to a status register, with a
       device model that checks the order of accesses and never sees forwarded data.
   * - ra_overlap
     - Back-to-back periods on hash-probe enter on a miss that the last period could not
       prefetch, and entry is blocked on a line that the last period prefetched early.
       jc_ra_inv_checker keeps its own overlap marks from the jc_ra document and fails
       a decision blocked as overlapping on an unmarked MSHR, and one on a marked MSHR
       with the filter enabled that neither the short nor the overlap filter blocked.
   * - ra_useless_recover
     - A load PC whose periods found no free MSHR keeps entering, and a low counter lets
       every eighth decision through.
   * - page_cross
     - Loads and stores whose address leaves the base register's page replay once and
       return the right data.

Runahead runs
-------------

make test joins make test-ra and test-ra-smt2, which run every corner case once and a few
on and off comparisons. make ra-full runs the rest, outside CI. A case marked short runs a
shorter program in make test, and make ra-full runs its long form under the name with
``_long``.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Model
     - make test-ra, make test-ra-smt2
     - make ra-full
   * - st1
     - On and off on rshort seeds 1 and 2. ra_fill_at_entry, ra_irq, ra_inv_branch_exit
       (short, 60 steps), ra_pf_bus_err, ra_st_ld, ra_bi_reserved (short, 80 steps),
       ra_useless_recover, ra_no_free_mshr, ra_disable_mid, ra_overlap, ra_walk_exit.
     - On and off on rshort seeds 3 to 10, rand seeds 1 to 30 and the kernels
       intkernel, hashprobe, listwalk, compute and sgemm. ra_inv_branch_exit_long (200
       steps), ra_bi_reserved_long (160 steps), ra_irq_fill.
   * - smt2
     - ra_both_full (short, 150 steps a hart), ra_detach (short, 150 steps beside
       rshort seed 11), ra_atomics, the on and off pair of rshort seeds 12 and 13.
     - ra_both_full_long (300 steps a hart), ra_detach_long (300 steps beside rand seed
       11), ra_both_full_listwalk, the on and off pairs of rshort seeds 14 and 15 and of
       rand seeds 16 to 25.

Unit testbenches of the hardest units
=====================================

jc_iq and jc_dc have unit testbenches of their own, written from their port tables and the
specification without the RTL. The jc_dc bench keeps its own scoreboard of every load value,
every fill and every written-back line, and runs the protocol models' counterexamples as
directed cases (``make test-jc_dc``). The jc_lsu testbench was written by the unit's
designer. The checks listed under `jc_lsu unit test`_ were added to it from the
specification without the RTL.

jc_iq unit test
---------------

``make test-jc_iq`` runs ``tb_jc_iq`` with two benches side by side, one per hart count, each
with its own unit and reference model. The bench plays jc_ren (random groups within the free
counts and per-hart caps, INV sources at dispatch, dispatch into a kill and with a resolved bit),
jc_ex, jc_fp and jc_lsu (latencies, wakeups, slot requests and busy flags from their unit
documents; loads written on time, cancelled in E+3 and written in E+4 or later as a value or INV,
issued INV; LSU slot requests), jc_rob (ROB head, CSR values, trace reads) and the kill bus
(mispredicts, correct and INV resolutions, hart flushes). A reset comes in mid-traffic, with a
dispatch in the first cycle after it, and the run ends with a reset of the idle unit. Verilator
builds one model per hart count, so that ``make -j`` builds the two side by side.

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - Nothing lost, duplicated or issued after its kill
     - Every issue and INV completion is matched once to a live dispatched part, and the
       queues drain to empty.
   * - Operands, bypass, register writes, trace reads
     - Each operand equals its producer's written value. Every write port is checked every
       cycle.
   * - Oldest-first select, back-to-back issue and load-to-use
     - No port is idle or passes an older entry that was surely ready by the wakeup table.
   * - Load shadows
     - Cancels come at random with two-deep shadows. A dependent never reaches EX before its
       source is written.
   * - Write slots
     - P0 multiply, P2 and P6 divider rules, LSU slot requests, collisions on every write
       port.
   * - INV
     - INV micro-ops complete on the INV ports, never reach jc_ex or jc_fp, and write INV.
   * - Room
     - Per-hart used counts stay within bounds, free plus used is exact, and the queues are
       idle and empty in reset.
   * - Register files across reset
     - Both files are read through the trace ports before and after a reset of the idle
       unit, with noise on every write-back payload whose valid is low. No register may
       change, and no write port or INV completion may be active in reset or in the eight
       cycles after it.

The select checks judge only entries whose readiness is certain, so they skip cycles next to
a cancel or a kill. Five one-line faults planted in copies of the RTL (deliberate test bugs)
were all caught by the bench.

Mutant M28 is not caught. In a 300-cycle run of the mutant beside the product in the
simulator, with the same seed and from unknown values, the two differ only in the operand outputs of idle ports in
the first cycle after each reset, which carry no meaning while the port's valid is low. The
register files and every write port agree, as the check across reset shows.

jc_lsu unit test
----------------

``make test-jc_lsu`` runs the designer's testbench with these checks added.

.. list-table::
   :header-rows: 1

   * - Check
     - How
   * - Full forward
     - A load whose youngest older store of its hart covers every byte, with the store's
       address known by the load's EX and its data two cycles before the load's TG, must
       take the store's bytes in DA without a stall. The check is skipped when a store
       between the two still lacks its address, when an atomic of the hart is in the SQ,
       and in runahead.
   * - Load-load order under back-invalidates
     - An agent behind the L2 takes one of two lines with a line event of kind 0 and writes
       every word of it, every ten cycles on average. About a quarter of the loads read these
       lines, and they issue over a wider window so that they pass each other. At commit
       a load may not return an older version of a byte than a load before it in program
       order (the load-load rule of RVWMO for one address).
   * - Marks for line events
     - A load that commits unmarked must not have seen a line event of its line (kind 0,
       or kind 1 of the other hart) between its last TG and three cycles before it
       reported its completion.

Two deliberate test bugs were planted in copies of the testbench and run for 4,000 cycles in
the simulator. With the outside agent's line events withheld from the unit, the order check
failed with seeds 2 and 3 at both hart counts and with seed 1 at two harts, and passed with
seed 1 at one hart. With the events naming another line to the unit, the mark check failed
with seeds 1 to 3 at both hart counts.

The full-forward check catches mutant M22. Applied to a copy by the mutant runner, it made
``make test-jc_lsu`` fail with 14 loads that were not forwarded at two harts. A locked write
with a zero mask for a live atomic, after a branch tag that a correct resolution had cleared
from the atomic was reused and mispredicted, is reported as a known issue of the unit, and
the test does not fail on it.

Longer runs in the simulator were made by hand outside ``make test``: 4,000 cycles with
seeds 2 to 7 and 12,000 cycles with seeds 2 to 6, at both hart counts (``make lsu-sim-1`` and
``make lsu-sim-2`` with ``SEED`` and ``LSU_SIM_CYCLES``). The 12,000-cycle runs with seeds 2
and 4 at two harts fail on faults of the unit that the known issues list. Every other run
passed.

jc_dc unit test
---------------

After the protocol cases, ``make test-jc_dc`` back-invalidates one line in each state it can
hold and then loads it. The load must miss and refetch the line, with the stored value where
the line was written.

.. list-table::
   :header-rows: 1

   * - Line state
     - Checked
   * - Absent, no miss
     - No read and no write-back of the line
   * - Clean
     - No write-back
   * - Dirty
     - Exactly one write-back, and the value survives
   * - Dirty, then cleaned by FENCE.I
     - No second write-back
   * - Demand miss in flight
     - The fill is not installed
   * - Runahead prefetch in flight
     - The fill is not installed

Reads, LR reservations, locked AMOs, write-backs waiting for B and stores merged into an MSHR
meet back-invalidates in the protocol cases. The error cases end with
``killed_amo_after_corrected_read``: an AMO whose locked read corrects a single-bit error is
killed, so its write has a zero mask, and a load of the word must then hit once with the
stored value and no CORRECTED event. A line read with ``dc_rd_req_pf_o`` high must
follow a runahead access of its line within 400 cycles: a load with ``ld_ra_i``, a load
whose hart has ``ra_active_i`` or ``ra_enter_i`` set in its TG or DA cycle, or a walk with
``ptw_req_ra_i``. A read requested three or more cycles after a demand load joined its MSHR,
with no fill of the MSHR between them, must have the flag low.

Reset tests
===========

The core has one reset domain, so each of these tests covers every reset of the core.
rst_alone is the run branch_nest.idle.seed5 of make test-core-directed, which resets the
core four times with every port idle (+reset_idle), held over two clock edges and over 20
in turn. rst_mid_traffic and rst_first_cycle are the runs bi_traffic.reset.seed3 and
bi_traffic.reset.seed4 of make test-core-directed and reset-rand1 and reset-listwalk of
make test-core (+reset_traffic). They run on st1 only, and the RA_CTRL write after reset
is not run yet.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Check
   * - rst_alone
     - Reset with no traffic, held for one cycle and for 20 cycles, repeated.
     - Every output takes its reset value in the cycle rst_ni falls. Every APB register
       reads its reset value afterwards. Programs run correctly after each reset.
   * - rst_mid_traffic
     - Reset at random points of a busy two-hart run, with bursts, write-backs waiting
       for B, back-invalidates and APB transfers in flight. The L2 model is reset too.
     - Outputs reset at once. No transfer completes during reset. After reset both
       programs run again from their boot addresses and pass.
   * - rst_first_cycle
     - In the first cycle after reset the L2 model presents a back-invalidate, holds
       AWREADY and ARREADY high, and the APB driver has an access phase pending (a read
       of ID, and in a variant a write of RA_CTRL).
     - The back-invalidate is answered, the APB transfer completes with the right data or
       effect, and the first fetch is served.

Error cases
===========

make inject runs programs while ERR_INJ arms one injection per run for a seed-chosen
target and bit positions, armed right after reset, and reports how each error was handled
from the commit trace, err_irq and the error registers. The expected outcome of each case
comes from the array error table of the interface document. A single-bit error passes when
the run matches the reference model commit by commit and the error is logged as corrected
or refetched. A double-bit error in dirty L1D data passes with cause 24 at the consuming
load or err_irq on its write-back, and the written-back word must differ from the stored one
by exactly the flipped bits. A double-bit error in a tag, a TLB entry or one parity group is
reported without a verdict, and an injection that never met its array is counted as not
exercised. TLB targets draw programs that write satp. The moment of arming cannot be chosen
yet, so no run has reached cause 24. The run bi_traffic.inj.seed6 of make
test-core-directed also covers single-bit flips in the L1I and L1D arrays (+inj_every). It arms
a flip of a random bit of a random array every 400 cycles, while back-invalidates refill
both caches, and takes each event from ERR_LOG. It passes when the commit stream and
memory match the model and ERR_STATUS holds nothing but CORRECTED, REFETCHED and bus
events. The TLBs are left out, because the programs run in bare mode.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Check
   * - Single-bit flips in every target
     - The commit stream is identical to Spike's, and the log shows CORRECTED or
       REFETCHED with the right array.
   * - Double-bit flip in L1D data, clean line
     - REFETCHED, and the commit stream is identical to Spike's.
   * - Double-bit flip in L1D data, dirty line, then a load, LR or AMO of the word
     - Cause 24 at that instruction with its address in tval, POISON_TRAP logged.
   * - Double-bit flip in L1D data, dirty line, then eviction
     - err_irq_o rises with WB_POISON and the line's address.
   * - Partial store, then full store, into a poisoned word
     - The partial store keeps the poison (a later load takes cause 24). The full store
       clears it.
   * - A hart in runahead loads a poisoned word
     - No trap and no event during the period. The real load after the exit takes cause
       24.
   * - Double-bit flips in L1I data under two parity bits
     - REFETCHED and an identical commit stream.
   * - Bus error on each transaction kind of the bus error table
     - The outcome and event of that table, BUS_ERR counts each failed transaction once,
       and a prefetch error adds to PF_DROPPED.

Cover points
============

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - What it observes
   * - cp_ra_enter
     - A hart enters runahead.
   * - cp_ra_flt_short, cp_ra_flt_overlap, cp_ra_flt_useless
     - An entry decision blocked by each filter.
   * - cp_ra_ovl_kept, cp_ra_ovl_dropped
     - A period ends on its blocking fill with a marked prefetch at least half the
       blocking MSHR's age, and with one younger than that.
   * - cp_ra_useless_eighth
     - A decision that the useless filter would block runs as the eighth.
   * - cp_ra_fill_at_decision
     - The blocking fill is installed in the entry decision cycle.
   * - cp_ra_exit_fill, cp_ra_exit_irq, cp_ra_exit_disable
     - Each of the three exit causes.
   * - cp_ra_exit_uninstalled
     - A period ends on a blocking fill that a back-invalidate kept from being installed.
   * - cp_ra_both
     - Both harts in runahead in one cycle.
   * - cp_ra_no_free_mshr
     - A period ends having never found a free MSHR.
   * - cp_pf_cap_reached
     - The prefetch cap is reached and a hart in runahead stops fetching.
   * - cp_mshr_full_both_ra
     - All 16 MSHRs in use while both harts are in runahead.
   * - cp_br_resolve_after_exit
     - A branch resolution arrives after its hart's runahead exit.
   * - cp_walk_across_exit
     - A walk begun in runahead completes after the exit.
   * - cp_ra_fill_at_entry, cp_ra_irq_with_fill
     - The blocking fill in the entry cycle, and in the cycle an interrupt is pending.
   * - cp_ra_irq_at_load
     - The first trace slot after an exit by interrupt is the interrupt, at the blocking
       load's PC.
   * - cp_ra_exit_div_busy, cp_ra_exit_branch_open
     - An exit while the divider is busy, and while a branch of the hart is unresolved.
   * - cp_ra_bi_reserved, cp_ra_amo_other_resv
     - A back-invalidate of a hart's reserved line while it runs ahead, and an AMO
       dispatched in runahead while the other hart holds a reservation.
   * - cp_ra_detach, cp_ra_detach_reused
     - Entry with two or more waiting loads, and a period in which the other hart took a
       detached LQ entry.
   * - cp_ra_pf_bus_err, cp_ra_probe_prefetch
     - A prefetch fill with an error response, and a prefetch of a line the test names.
   * - cp_ra_watch_drain, cp_ra_watch_store, cp_ra_watch_locked, cp_ra_watch_io
     - During a period: a store drain, a pseudo-retired store of the hart, a locked access
       of the other hart or an atomic of the hart, an I/O access of the other hart.
   * - cp_ra_watch_csr, cp_ra_watch_trap, cp_ra_watch_commit, cp_ra_watch_fence
     - During a period: a CSR access of the hart or PMP write of the other, an ECALL,
       EBREAK or faulting access of the hart or a trap of the other, a commit of the other
       hart, a fence of the hart.
   * - cp_ren_ra_period
     - The register checks of jc_ren see a period from entry to exit.
   * - cp_bi_mshr, cp_bi_l1i_miss
     - A back-invalidate meets an MSHR or an L1I miss of its line.
   * - cp_bi_dirty, cp_bi_wb_pending
     - A back-invalidate meets a dirty line, or a write-back of its line waiting for B.
   * - cp_bi_reserved, cp_bi_amo_locked
     - A back-invalidate meets a reserved line, or a line held by a locked AMO.
   * - cp_bi_prefetched
     - A back-invalidate meets a prefetch in flight of a hart in runahead.
   * - cp_bi_rsp_reordered
     - Back-invalidate responses leave in another order than their requests.
   * - cp_bi_four
     - Four back-invalidates in progress, with bi_req_ready_o low.
   * - cp_uninstalled_fill_replay, cp_uninstalled_fill_lr
     - A load marked for replay, or an LR left without a reservation, by a fill that is
       not installed.
   * - cp_wb_after_wb
     - A write-back held because its line has an earlier write-back waiting for B.
   * - cp_irq_held_io, cp_irq_held_atomic
     - An interrupt held off by an I/O load on the bus, or by an accepted LR, SC or AMO.
   * - cp_bank_conflict
     - Two loads on different rows of one bank in one cycle.
   * - cp_drain_fill_set
     - A store drain and a fill on one set in one cycle.
   * - cp_cross_hart_store_load
     - A store of one hart marks an executed load of the other hart.
   * - cp_sc_fail_other_hart
     - An SC fails because the other hart stored to the reserved line.
   * - cp_arid_shared
     - Two outstanding reads share one ARID.
   * - cp_r_interleave
     - R beats of two reads interleave.
   * - cp_ecc_single, cp_ecc_double_clean, cp_ecc_poison_trap, cp_ecc_poison_wb
     - Each L1D data error outcome.
   * - cp_tag_single, cp_tag_double_clean, cp_tag_double_dirty
     - Each L1D tag error outcome.
   * - cp_parity_l1i, cp_parity_tlb
     - A parity error in the L1I and in each TLB.
   * - cp_bus_err_kind
     - A bus error on each transaction kind of the bus error table.
   * - cp_apb_write_vs_inc
     - An APB counter write and an increment at one edge.
   * - cp_apb_wait
     - An APB transfer with wait states.
   * - cp_apb_slverr
     - An APB transfer ending with PSLVERR.
   * - cp_rst_mid_axi, cp_rst_mid_bi, cp_rst_mid_apb
     - Reset while an AXI transaction, a back-invalidate or an APB transfer is in
       progress.
   * - cp_rst_first_bi, cp_rst_first_apb, cp_rst_first_axi
     - A handshake on each port in the first cycle after reset.

Formal and protocol models
==========================

SymbiYosys proves, at small sizes, that the free lists and ownership vectors never lose
or duplicate a register and that checkpoint restore returns the committed map. A bounded
proof states its depth. Each property is also written as concurrent SVA and runs in
simulation.

The fill, write-back and back-invalidate protocol between the L1s and the L2 is model
checked with Murphi models run by make model, outside CI. Each counterexample they find
becomes a directed test in this plan.

Targets
=======

make sim, make ra-sweep and make inject measure the targets of the architecture's
budget table on the team's kernels: st1 IPC on the L1-resident integer kernel, the
runahead gain on hash-probe and list-walk and its cost on L1-resident kernels, the smt2
compute kernel's share of its single-hart IPC, and the recovery of injected errors. The
README reports each figure with the make target that measured it.
