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

Targets not met
===============

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Make target
   * - In smt2, compute beside hashprobe keeps at least 75% of its single-hart IPC
     - 57.3% (IPC 0.996 against 1.738 on st1, MEMLAT=300), unchanged in this landing. The
       breakdown below shows where the slots go. The change of hart selection that it points
       to has not been designed or reviewed.
     - make sim VARIANT=smt2 ELF0=hashprobe.elf ELF1=compute.elf MEMLAT=300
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
Why compute's L1-resident loads wait at the head was not probed.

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
* The reference model compares trc_fflags_o in every slot: the accrued flags after each F
  or D commit, zero in every other slot. make test-core-fp passed with it on st1 (18 runs,
  Spike 15 of 15) and on smt2 (6 runs, litmus_fp among them). make
  test-refmodel-dpi passed. The bound trace checker does not check the field's reset value.
* make test-fp-vectors takes NaN results and invalid integer conversions from the
  specification, not from softfloatpy, whose NaN rules differ. FMIN, FMAX and FCLASS come
  from softfloatpy's compares and the specification.
* FP in S and U mode under Sv39 is run by one directed program (fp_priv), and FP to I/O space
  by one (fp_io). The random FP programs run in M mode only. FP under runahead is exercised
  lightly: the FP-store-in-runahead cover point was hit once, in the smt2 FP pairs, and no
  top-level check reads what that store leaves in the runahead cache.
* The RVWMO checker leaves address, data and control dependencies out of program order and
  looks at the last 64 shared accesses of each hart, which makes it weaker, never stricter.
  When two stores wrote the same value, a load of that value adds no order. Within a shared
  region only an AMO or SC of the other hart ends a reservation in the checker's view. FP
  loads of shared data are judged, but only litmus_fp (message passing with FSD, FLD and FLW)
  runs them, because the random shared programs have no FP.
* SFENCE.VMA on one hart leaving the other's translations cannot be seen at the ports, so
  only correct results are checked. A store of one hart meeting the other's load while it
  waits on an MSHR is shown by outcome counts only.
* The runahead invariant checker checks I/O writes by count, not address, and its entry
  and overlap assertions follow its own model of the jc_ra document. ra_io and inj_ra_poison
  show that a period reached their load by counting pseudo-retired lanes from the exit PC,
  which holds only while the period runs straight-line code without compressed
  instructions, as in those programs.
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
* Not covered at the top level: a bus error on the fill of an LR, SC or AMO. The DTLB thrash
  of make test-mem-smt2 does not provoke jc_mmu's forward-progress weakness below.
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
  top-level runs of make test (core, smt2, directed, FP, memory and runahead
  runs), merged and reported by the steps of make coverage. The litmus, contention and
  isolation runs are not in the merge. The lowest groups are the RAM wrappers and
  synchronizers under rtl/common (29% of lines, 50% of branches, most of it wrapper shapes
  that the core does not instantiate), jc_mmu's branches (85%), jc_biu's branches (86%) and
  jc_dc's branches (90%). The uncovered lines and branches have not been listed one by one
  with their reasons. These figures were measured before the memory cover checker and
  the runs of the next item were added, and make coverage was not run again. The plan now
  lists 98 cover points.
* Cover points of the memory system, MMU, FP, errors and reset, from the coverage data of
  single runs of make test's lists on this tree (test-mem and test-mem-smt2 in full, fp_priv,
  fp_io, fp_arith and fp_convert of test-core-fp, litmus_fp on smt2, and one contention run).
  bi_four takes about 170,000 cycles, 8 to 9 minutes on a loaded machine.
  Hit: cp_bi_l1i_miss, cp_bi_reserved, cp_bi_amo_locked, cp_bi_prefetched, cp_bi_four,
  cp_uninstalled_fill_replay, cp_uninstalled_fill_lr, cp_bank_conflict, cp_drain_fill_set,
  cp_cross_hart_store_load, cp_walks_two_harts, cp_ecc_double_clean, the FP points, the
  runahead I/O and poison points, and the bus error kinds of I/O loads, PTE reads,
  write-backs, I/O stores and store fills. cp_sc_fail_other_hart is hit by make
  test-smt-contention, whose data make coverage does not merge. Not hit or not run there:

  * cp_bi_mshr, cp_bi_dirty and cp_bi_wb_pending could never be hit before this work,
    because the back-invalidate source cleared their flags after setting them in the same
    edge. The checks behind them (the mailbox flags of bi_order) used other flags and were
    not affected. With the source fixed, bi_order, bi_fill_replay and bi_four hit
    cp_bi_mshr and cp_bi_dirty. cp_bi_wb_pending is still not hit: no test sends a
    back-invalidate of a line whose write-back waits for its B response.
  * cp_apb_write_vs_inc was not hit by bi_four, whose one write of MSHR_OCC did not come
    after more than 8 cycles of MSHRs in use. The write's timing was not tuned.
  * cp_ra_useless_eighth has no cover property. It is a runahead point, outside this work.
  * cp_rst_first_axi cannot be hit. In the first cycle after reset the core has no request
    (its first read follows a few cycles later, jc_core interface, Reset) and the L2 owes no
    response.
  * cp_rst_first_bi was not hit in any of these runs: the core keeps bi_req_ready_o low in
    the first cycle after reset, which the interface (Reset) allows. cp_rst_first_apb is
    hit in every run.
  * cp_tag_double_clean and cp_tag_double_dirty are hit only by inj_l1d_tag_double_clean and
    inj_l1d_tag_double_dirty, which fail on the ERR_ADDR fault above, and a failing run
    keeps no coverage data.
  * cp_irq_held_io and cp_irq_held_atomic are aimed at by irq_once and irq_load of make
    test-core-directed, and cp_parity_l1i, cp_parity_tlb, cp_ecc_single, cp_bus_err_fetch,
    cp_bus_err_load, cp_bus_err_pf, cp_apb_slverr and the cp_rst_mid points by runs of
    test-core-directed, test-core, test-inject and test-ra. Those targets were not run on
    this tree, so whether these points are hit is not known.
  * No run takes a bus error on the fill of an LR, SC or AMO.
* The new overlap assertions of the runahead checker have not been shown to fire on a
  planted wrong block or entry.
* A run stopped by the testbench's cycle watchdog prints no commit-slot or grant tables,
  because the watchdog stops before the final blocks.
* make test runs the first seeds of the top-level lists. make test-full runs every seed and
  pair, make ra-full and make test-smt-full, and was not run in full. One run, started on the
  tree before this work with 2 jobs on a machine loaded about fourfold, had passed the unit
  tests of the RAM wrappers, jc_biu, jc_bp, jc_dc, jc_ex, jc_fe, the decoder, jc_fp, jc_iq
  and jc_lsu after two hours, with no failure, and had not reached the top-level lists.
