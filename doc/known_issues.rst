============
Known issues
============

Each line names a feature that is missing, a test that fails, a target that is not met or a
weakness that was found, and gives the reason. A figure names the make target that measured
it.

Features not built yet
======================

* make pnr is not written. No unit has been placed and routed, and no routed netlist has
  been checked for equivalence.
* The top-level testbench runs on Verilator only. The simulator runs its self-test
  (make test-tb) but not the core.
* The reference model has no TLB (see the reference model document, Known limits).
* jc_fe has no WFI input. jc_core stops its fetch with the runahead fetch stop, ORed with
  the hart's sleep state.
* No concurrent assertion checks jc_rob's PMP and satp handshakes. Snapshot caps are not
  asserted at the top, because jc_core has no per-hart snapshot count. The other per-hart
  caps are asserted by the bound two-hart checker.
* Two faults of the redesigned overlap filter, found by its design review, are not fixed
  (design review rows 19 and 22). Both can only block or allow one period wrongly, which
  changes timing and never results.

Failing tests
=============

These runs fail and are listed by name in their make target's known-failure list, so that
the target reports them and does not fail on them.

* make test-mem: inj_l1d_tag_double_dirty and inj_l1d_tag_double_clean. jc_dc finds both
  uncorrectable tag errors, but ERR_ADDR names the line that the corrupted tag points to,
  not the line of the access (seen 0x1_8000_8240 and 0x8000_1280, expected 0x8000_0240 and
  0x8000_0280). make inject SEED=7 fails injections inj09 and inj15 for the same reason.
* make test-mem: bi_fill_replay_lr. An LR that waits at the ROB head on a miss that a
  back-invalidate meets reads the line again after the response, so its reservation holds
  and the following SC succeeds. The jc_core interface (Back-invalidate) says that an LR
  served by such a fill sets no reservation. Either the core or the interface text has to
  change.
* make test-ra: ra_overlap. Under the overlap filter's per-MSHR marks, no head load of
  hash-probe waits on a line that the last period prefetched early, so no decision is
  blocked and cp_ra_flt_overlap is not hit, although marks survived 184 exits. The checker saw
  no disagreement with the design. The case needs a program of its own.
* make test-ra-smt2: ra_both_full (ra_mlp on both harts, seed 11, PF_CAP 16). No period ends
  without a free MSHR, so cp_ra_no_free_mshr is not hit. It was hit four times before the
  redesigned overlap filter and the runahead load changes merged, and the cause is not
  known. It points to MSHR use in runahead (jc_dc or jc_ra).
* make test-core-directed: irq_load.plain.seed1, irq_load.shortlat.seed2, irq_load.plain.seed3
  and irq_load.plain.seed4. The bound two-hart checker, now in every top-level build, finds
  hart 0 in WFI holding one ROB row and entries in integer queues A and B, the fault of
  iso-wfi-runahead below.
* make test-smt-isolation: iso-wfi-runahead (seed 8). A hart whose sleep state has been set
  for three cycles still holds one ROB row and one entry in each of integer queues A and B,
  while the other hart runs ahead. The architecture lets a hart in WFI hold nothing beyond
  its committed state. It points to something dispatched after the WFI flush.

Targets not met
===============

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Make target
   * - In smt2, compute beside hashprobe keeps at least 75% of its single-hart IPC
     - 61.8% (compute 106,013 cycles beside hash-probe against 65,568 alone, IPC 1.075
       against 1.738, MEMLAT=300, every APB register at reset). hash-probe took 162,353
       cycles in the same run. Before the taken-block handoff and the RA_YIELD reset of 15
       the figures were 57.2% and 232,912 cycles. The st1 run was not repeated after the
       change, because st1's fetch choice and compute's program are unchanged by it.
     - make smt-share
   * - bash .ci/run within 30 minutes on 8 cores, and within the 120-minute CI limit on 2
     - On this 8-core machine, from the start to the end of make test, 28 minutes, with 141
       CPU-minutes spent. make formal and make mutants come after that and were timed
       separately, not in one run. A run with the jobs limited to 2 was not made. The CPU
       time of the part measured puts it above 70 minutes on 2 cores before formal and
       mutants, so the 2-core case may not fit.
     - bash .ci/run

Compute's lost commit slots on smt2 beside hash-probe, against compute alone on st1, from the
commit-slot monitor and the grant monitor (dv/tb/jc_grant_monitor.sv, added to the build with
TB_EXTRA), seed 1, MEMLAT=300. Both runs commit the same 113,958 instructions.

.. list-table::
   :header-rows: 1

   * - Cause of a lost slot
     - st1
     - smt2
   * - Fetch: ROB and instruction queue empty
     - 280
     - 2,576
   * - Rename: ROB empty, instruction queue not empty
     - 176
     - 1,876
   * - ROB rows, issue queue, LQ and SQ caps
     - 0
     - 0
   * - Partly filled head row
     - 27,097
     - 87,876
   * - Head dispatched fewer than 6 cycles ago
     - 568
     - 45,571
   * - Head load waiting, not on an L1D miss
     - 74,208
     - 131,024
   * - Head load waiting on an L1D miss
     - 0
     - 2,824
   * - Multiply, divide, ALU or store at the head
     - 33,762
     - 36,862
   * - Trap or replay at the head, flush
     - 0
     - 6,340
   * - Commit cap (3)
     - 0
     - 11,436
   * - Lanes taken by the other hart
     - 0
     - 5,147
   * - L1I or ITLB miss
     - 12,188
     - 11,996
   * - Total
     - 148,321
     - 343,625

On smt2, compute was granted fetch in 69,107 of the 111,197 cycles in which it could fetch,
and hash-probe was in runahead for 49,454 of compute's 114,396 cycles. No group was held by a
cap. Diagnosis runs that changed one APB control each (not figures for the target) gave these
shares: runahead off for hart 0, 84.4%; SMT_CTRL.PF_CAP at 0, 86.1%; SMT_CTRL.RA_YIELD at 15,
74.5%; RA_YIELD at 1, 53.1%; the caps of either hart, 57.1% to 58.3%. In the first three,
hash-probe had not finished within 300,000 cycles, so their slot tables were not printed. The
loss comes with hash-probe's runahead, through its prefetches and the fetch grants it takes.

make smt-share runs compute alone on st1 and beside hash-probe on smt2, seed 1, with the
grant monitor and the load-pipe monitor (dv/tb/jc_ldpipe_monitor.sv), which counts what
the two load pipes do with each hart's loads. The counts below are the sums over P4 and
P5.

.. list-table::
   :header-rows: 1

   * - Event of a compute load
     - st1
     - smt2
   * - Issued from the memory queue
     - 28,224
     - 28,277
   * - Replay injected by jc_lsu
     - 1,716
     - 1,984
   * - L1D hit
     - 28,224
     - 28,040
   * - L1D miss (a line that hash-probe's fills evicted)
     - 0
     - 237
   * - Replay, bank taken by a fill install or victim read
     - 0
     - 367
   * - Replay, bank taken by a store drain
     - 60
     - 44
   * - Replay, P5 bank taken by a P4 load of another line
     - 1,656
     - 1,491
   * - Replay, tag change or lock in the load's set
     - 0
     - 5
   * - Ready load entries not selected in a cycle (sum over cycles)
     - 1,668
     - 932

hash-probe's own loads in the smt2 run made 120 replays in 232,912 cycles. 4,451 of its
runahead loads missed and completed INV at once, 2,096 of them without a new MSHR (the
prefetch cap reached or the line already requested). No cycle had all 16 MSHRs busy. So a
runahead load never waits or replays for an MSHR, compute's ready loads are not held back
by hash-probe's loads, and fills and evictions cost compute a few hundred replays and 237
misses, nearly all L2 hits.

The loss is in fetch. compute is fetch-bound on st1, where it is granted fetch in 62,388
of its 65,569 cycles. Its inner loop of seven instructions spans three 16-byte blocks and
ends in a taken branch, and the sequential fetch behind that branch is squashed by the F2
redirect, so an iteration takes four fetch cycles (IPC 1.75). The grant monitor counts
15,680 taken redirects of compute on st1, and in 15,679 of them compute's own squashed
block was in F1. On smt2 it counts 16,136, with compute's own squashed block in F1 in
11,818 and a block of hash-probe there in 4,314. On smt2 compute lost 42,159
cycles in which it could fetch to hash-probe, 15,803 of them while hash-probe was in
runahead, and a lost fetch cycle costs compute about one cycle. The growth of partly
filled head rows, young heads and head loads not yet complete in the slot table is the
drained window of this starved front end. A diagnosis run with SMT_CTRL.RA_YIELD at 15
(not a figure for the target) gave 74.5%, with hash-probe at 415,195 cycles, most of them
beside compute's finished hart, which spins on a jump and keeps winning fetch.

The fetch choice now gives the squashed fetch cycle of a hart (the cycle after its taken
block entered F1) to the other hart, and RA_YIELD resets to 15. The tables above were
measured before that change. After it, on smt2, compute lost 35,515 fetch cycles that it
could use, 14,194 of them handed over behind its taken blocks, and its own squashed
fetches fell from 11,818 to 1,688. compute still needs about 65,000 grants where alone
it used about 47,000 unsquashed ones, so it now gets fewer instructions from each block
it fetches. Why was not probed. The top-level targets and make ra-sweep have not been
run on the change.

Mutants
=======

* M19 (jc_rob) is proved equivalent by eqy at one hart with a proof of its own
  (dv/mutants/M19.eqy). The readers of the commit priority are flattened into jc_rob and the
  other submodules are black boxes. At two harts the original and the mutated condition are
  both true, which rests on reading, not on a proof.
* M24 (jc_lsu) is waived. Its loop ends only when its 32-bit index wraps, so simulation stays
  at time zero, where no cycle watchdog runs. make mutants checks instead that the
  elaboration check refuses the mutated line. M24 and M28 are the two waivers.
* M28 (jc_iq) sets the reset value of the FP-to-integer write flag of the next cycle to one.
  make test-jc_iq checks both register files unchanged across a reset and no write in or
  just after it, and M28 still survives. A side-by-side simulation of product and mutant
  differed only in the operand outputs of idle ports in the first cycle after reset, which
  carry no meaning while their valid is low, so M28 is waived with that reason.
* Rows whose line moved because of edits above it are applied at the nearest line with the
  drawn text, and make mutants prints each such move. The jc_iq rows still apply after the
  per-queue fold.

Weaknesses found
================

* Timing is known only from the synthesis tool's layout estimate, and no unit has been
  placed and routed. The whole core meets 2,780 ps by 89 ps (make synth-core), but the
  grouped path list of make synth-core comes from a second timing report that times the
  netlist without the layout estimate. It shows about 1,000 endpoints below zero, the worst
  -373 ps from jc_lsu's load queue to jc_iq's queue B, then jc_rob to jc_mmu (-274 ps) and
  jc_rob to jc_dc (-221 ps). The tool's own estimate moves by about 2% (about 55 ps) with
  small changes to the text. Some unit margins
  are thin (jc_fe 5 ps, jc_iq 13 ps, jc_dc 16 ps, jc_ren 22 ps, jc_bp 28 ps, jc_lsu 42 ps).
* jc_iq.v has 1,513 lines after the per-queue fold, because the unit top has about 230
  ports: 455 lines of port list and declarations, 470 lines of instance connections, 212
  wire declarations and about 270 lines of assignments and processes.
* A runahead load that kept its wakeup and then meets an uncorrectable word in LW writes the
  word as valid. Runahead results are never committed, so this can only misdirect a
  prefetch.
* The overlap rule assumes that the blocking miss and the prefetched line take about equally
  long, as misses to DRAM do (design review row 19).
* fflags is not on the commit trace, so a wrong flag from the core is caught only when a
  later instruction reads fflags, fcsr or mstatus. The directed FP programs read fflags after
  every operation, the random programs only at random points.
* make test-fp-vectors takes NaN results and invalid integer conversions from the
  specification, not from softfloatpy, whose NaN rules differ. FMIN, FMAX and FCLASS come
  from softfloatpy's compares and the specification.
* FP runs only in M mode, with no FP in S or U mode, under Sv39 or to I/O space. FP under
  runahead is exercised lightly: the FP-store-in-runahead cover point was hit once, in the
  smt2 FP pairs, and no top-level check reads what that store leaves in the runahead cache.
* The RVWMO checker leaves address, data and control dependencies out of program order and
  looks at the last 64 shared accesses of each hart, which makes it weaker, never stricter.
  When two stores wrote the same value, a load of that value adds no order. FP loads of
  shared data are not judged, and such a load fails the run. Within a shared region only an
  AMO or SC of the other hart ends a reservation in the checker's view.
* SFENCE.VMA on one hart leaving the other's translations cannot be seen at the ports, so
  only correct results are checked. A store of one hart meeting the other's load while it
  waits on an MSHR is shown by outcome counts only.
* The runahead invariant checker checks I/O writes by count, not address, and its entry
  and overlap assertions follow its own model of the jc_ra document. No I/O access attempted
  by a hart in runahead was covered, only the other hart's.
* The cover points cp_ra_irq_with_fill (an interrupt and the blocking fill in one cycle)
  and cp_br_resolve_after_exit were never hit. The first has its test only in make ra-full,
  which has not been run. ra_inv_branch_exit uses the unresolved-branch and busy-divider
  cover points instead of the second.
* The kernels' runahead on and off identity is checked only in make ra-full, which has not
  been run, because those runs are too long for make test. make test-ra compares random
  programs built to miss.
* make inject's tag injections check only that the logged line is one the core read. The
  directed row-17 runs check the exact line. In the written-back kind the flipped bytes are
  not compared when a later pass stores the word again. Single TLB flips in bits 28 to 63
  hide the entry without an event and are judged by the commit stream alone, and double
  flips outside the protection pass only if the commit stream still equals Spike's.
* Not covered at the top level: bus errors on I/O loads and on fills for committed stores,
  and a poisoned word loaded in runahead. The DTLB thrash of make test-mem-smt2 does not
  provoke jc_mmu's forward-progress weakness below.
* jc_mmu's forward progress rests on pinning the DTLB entry that a walk answered until its
  access replays (jc_mmu unit document, Walks, kills and answers). A PTE changed without the
  SFENCE.VMA that the privileged specification requires can give an overlapping fill of
  another page size, and the replay may then miss again. Under an unbroken stream of parity
  errors on one source, one access can find its error held at every replay.
* In a 12,000-cycle run of the jc_lsu testbench (make lsu-sim-2 SEED=4, outside make test),
  a load was marked before it reached TG, on an LQ entry that a killed load had held. The
  fault was not narrowed down, and it did not appear again after later jc_lsu fixes.
* jc_iq has 11 integer read ports where the specification gives 12. A store and an AMO
  issue as two micro-ops with one source each, so P5 reads one integer register.
* A data error that jc_dc finds by its SECDED check in LW comes after the load cancel, so
  the dependents are not issued again from their queue entries. The load writes its
  register, completes with a replay mark, and the hart flush at the ROB head removes them.
* jc_biu stalls all read data while a requester holds its fill ready low with more than one
  line of its data arriving, until the ready returns. No cycle of waits can form, because no
  requester's fill ready waits on another read (jc_biu unit document, Read path).
* jc_bp's return stack is not repaired exactly when a wrong path returns twice and then
  calls, and its BTB, shared by the harts with 12-bit partial tags, can hit falsely.
* jc_rob does not handle a PC + 2 that carries out of bit 38, or sequential fetch that runs
  off the top of the 41-bit PC range.
* Where Spike differs from the core's specification (a write of 2 to MPP, the Sv48 and Sv57
  satp modes, the width of pmpaddr), the privilege programs avoid the case, so those choices
  are not compared with Spike. The reference model does not check interrupt priority.
* The unit tests of jc_ex, jc_bp, jc_ren, jc_rob, jc_mmu, jc_ra, jc_biu and jc_fe were
  written by the unit's own designer, from the specification. jc_iq, jc_dc and jc_lsu have
  checks written independently of their RTL. The decoder (GNU assembler), jc_fp (SoftFloat
  and the FP programs) and the reference model (Spike) are checked against independent
  implementations. Every unit is also checked by the top-level tests.
* The top-level port checkers check reset values from the second clock edge, because flops
  that start from a random state see no reset edge while the synchronizer also starts low.
* No R or B beat can be offered in the first cycle after reset, because the L2 owes no
  response across a reset, so that part of the first-cycle reset test checks the L2 model's
  ready signals only.
* The Murphi models leave out data values beyond three ages, beats, backpressure, I/O,
  AMOs, ECC and runahead, and two planted faults (a response sent before the L1I fill, and
  replacement that ignores a reservation) were not found by them. See the protocol models
  document.
* Line and branch coverage is 97.8% and 93.0% against the 90% target, from the 129
  top-level runs of make test on this tree (core, smt2, directed, FP, memory and runahead
  runs), merged and reported by the steps of make coverage. The litmus, contention and
  isolation runs are not in the merge. The lowest groups are the RAM wrappers and
  synchronizers under rtl/common (29% of lines, 50% of branches, most of it wrapper shapes
  that the core does not instantiate), jc_mmu's branches (85%), jc_biu's branches (86%) and
  jc_dc's branches (90%). The uncovered lines and branches have not been listed one by one
  with their reasons. Of the 84 cover points of the verification plan, 55 were hit, 14 were
  not (among them cp_ra_irq_with_fill, cp_br_resolve_after_exit, the back-invalidate points
  cp_bi_dirty, cp_bi_wb_pending and cp_bi_four, the tag and ECC double-error points,
  cp_walks_two_harts and the first-cycle reset points), and 15 have no cover property.
* The new overlap assertions of the runahead checker have not been shown to fire on a
  planted wrong block or entry.
* A run stopped by the testbench's cycle watchdog prints no commit-slot or grant tables,
  because the watchdog stops before the final blocks.
* make test runs the first seeds of the top-level lists. make test-full runs every seed and
  pair, make ra-full and make test-smt-full, and was not run in full.
