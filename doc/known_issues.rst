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
* The reference model does not implement F and D, and it has no TLB (see the reference
  model document, Known limits). It reports an F or D instruction as unimplemented, and the
  sgemm kernel is built but not run, so jc_fp runs at the top level only on INV micro-ops.
* jc_fe has no WFI input. jc_core stops its fetch with the runahead fetch stop, ORed with
  the hart's sleep state.
* jc_core drives jc_rob's fp_cmp_inv_i low, because jc_fp never completes INV. INV FP micro-ops
  complete through jc_iq's INV port.
* No concurrent assertion checks jc_rob's PMP and satp handshakes or jc_ren's per-queue caps.
  The unit testbenches check them against their models.
* Of the 30 mutant rows, M24 has no verdict (see `Mutants`_).

Failing tests
=============

These runs fail and are listed by name in their make target's known-failure list, so that
the target reports them and does not fail on them.

* make test-core-directed: irq_load.shortlat.seed2, irq_load.plain.seed4 and
  irq_once.shortpulse.seed4. jc_rob takes an interrupt whose trap slot appears four cycles
  after mip cleared. The jc_core interface (Interrupts) lets the slot follow the decision by
  three cycles, and the reference model judges a trap slot by mip of three cycles before it.
* make test-core (51 runs) and make test-core-smt2 (10 pairs) have no listed failures.

Targets not met
===============

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Make target
   * - Runahead cuts cycles by at least 25% on hash-probe and list-walk
     - 52.8% on hashprobe (met), 10.8% on listwalk (not met). Both kernels changed in this
       landing. hashprobe now loads its table with the program image, where it used to build
       it with a store-miss loop that runahead cannot shorten (19.6% on the old kernel).
       listwalk now walks 1,024 lists of two nodes that miss the L2, each node with a record
       load whose address does not depend on the chain. The old listwalk's nodes hit the L2
       after its build loop, so no period was entered (0.0%). On the new listwalk the overlap
       filter blocks 553 entries against 105 periods. With the filter off (RA_CTRL, for
       diagnosis only) the gain is 52.2%. A change to the overlap distance is an
       architecture change and has not been through the design review. This is the second
       attempt at the target.
     - make ra-sweep
   * - In smt2, compute beside hashprobe keeps at least 75% of its single-hart IPC
     - 57.3% (IPC 0.996 against 1.738 on st1, MEMLAT=300). Fetch and rename serve one hart
       a cycle, so compute's head rows are partly filled for about 19% of its slots, against
       10% alone (commit-slot monitor, on an earlier tree).
     - make sim VARIANT=smt2 ELF0=hashprobe.elf ELF1=compute.elf MEMLAT=300
   * - 90% of lines and branches
     - Not measured again in this landing. The last figure, 89.6% of lines and 83.3% of
       branches, came from 18 runs of make test-core on an earlier tree.
     - make coverage
   * - 2,780 ps at the slow corner for the whole core
     - Missed by 561 ps (1,338,485 cells). The tool found the clock out of reach and relaxed
       every path, and its four latest paths are 66-bit ripple carry chains in jc_ex's
       divider (quotient bits to the remainder). jc_ex alone meets the clock by 64 ps. With
       rename's ready and INV reads cut in this landing, an earlier tree missed by 2 ps.
     - make synth-core

Mutants
=======

* M24 (jc_lsu) changes a loop step so that elaboration or simulation hangs in zero time. A
  wall-clock time-out is no kill, so it has no verdict. The draw now leaves loop headers
  alone.
* M28 (jc_iq) sets the reset value of the FP-to-integer write flag of the next cycle to one.
  make test-jc_iq checks both register files unchanged across a reset and no write in or
  just after it, and M28 still survives. A side-by-side simulation of product and mutant
  differed only in the operand outputs of idle ports in the first cycle after reset, which
  carry no meaning while their valid is low, so M28 is waived with that reason. M19 and M28
  are the two waivers.
* M22 (jc_lsu) is killed by the full-forward check of make test-jc_lsu.
* make mutants leaves M24 out (MUTANT_KNOWN) and says so in its output, so that a row without
  a verdict neither passes nor stalls CI.
* Row M19 is waived as equivalent by reading, because its eqy proof did not finish. The
  reading was done before jc_rob changed in the last two landings and was not repeated.
* Rows whose line moved because of edits above it are applied at the nearest line with the
  drawn text, and make mutants prints each such move.

Weaknesses found
================

* Timing is known only from the synthesis tool's layout estimate. Some unit margins are thin
  (jc_fe 5 ps, jc_iq 13 ps, jc_dc 16 ps, jc_ren 22 ps, jc_bp 28 ps), and no unit has been
  placed and routed.
* FENCE, FENCE.I, SFENCE.VMA and satp writes were thought, from reading, to see jc_lsu's
  drain-done one cycle early. A probe at every fence commit (615 fences, and again with the
  same-cycle commit term removed from a copy of jc_lsu) found the drain phase starting four
  cycles after the last store's commit and no early drain. The jc_lsu unit document now
  states from which cycle drain_done_o is valid. The probe is not part of the tests.
* In a 12,000-cycle run of the jc_lsu testbench (make lsu-sim-2 SEED=4, outside make test),
  a load was marked before it reached TG, on an LQ entry that a killed load had held. The
  fault was not narrowed down, and it did not appear again after three other jc_lsu fixes.
* jc_iq has 11 integer read ports where the specification gives 12. A store and an AMO
  issue as two micro-ops with one source each, so P5 reads one integer register.
* A data error that jc_dc finds by its SECDED check in LW comes after the load cancel, so
  the dependents are not issued again from their queue entries. The load writes its
  register, completes with a replay mark, and the hart flush at the ROB head removes them.
* jc_lsu cancels every runahead load, so the dependents of runahead loads lose the 4-cycle
  load-to-use and wait for the write-back.
* jc_mmu's forward progress rests on pinning the DTLB entry that a walk answered until its
  access replays (jc_mmu unit document, Walks, kills and answers). A PTE changed without the
  SFENCE.VMA that the privileged specification requires can give an overlapping fill of
  another page size, and the replay may then miss again. Under an unbroken stream of parity
  errors on one source, one access can find its error held at every replay. The two-hart
  thrash of make test-jc_mmu is written by the unit's designer, and no top-level test
  thrashes the DTLB.
* jc_biu stalls all read data while a requester holds its fill ready low with more than one
  line of its data arriving, until the ready returns. No cycle of waits can form, because no
  requester's fill ready waits on another read (jc_biu unit document, Read path), and the
  core's caches never hold it low. make test-jc_biu holds four L1D lines behind a held ready
  for 400 cycles and checks that every read completes after the release.
* jc_bp's return stack is not repaired exactly when a wrong path returns twice and then
  calls, and its BTB, shared by the harts with 12-bit partial tags, can hit falsely.
* jc_rob does not handle a PC + 2 that carries out of bit 38, or sequential fetch that runs
  off the top of the 41-bit PC range.
* Where Spike differs from the core's specification (a write of 2 to MPP, the Sv48 and Sv57
  satp modes, the width of pmpaddr), the privilege programs avoid the case, so those choices
  are not compared with Spike. The reference model does not check interrupt priority.
* The unit tests of jc_ex, jc_bp, jc_ren, jc_rob, jc_mmu, jc_ra, jc_biu and jc_fe were
  written by the unit's own designer, from the specification. jc_iq, jc_dc and jc_lsu have
  checks written independently of their RTL. The decoder (GNU assembler), jc_fp (SoftFloat)
  and the reference model (Spike) are checked against independent implementations. Every
  unit is also checked by the top-level tests.
* make test-jc_iq takes about 12 minutes on a loaded machine, most of it the Verilator
  builds of one and two harts, which run side by side, against an aim of about two minutes.
* The top-level port checkers check reset values from the second clock edge, because flops
  that start from a random state see no reset edge while the synchronizer also starts low.
* No R or B beat can be offered in the first cycle after reset, because the L2 owes no
  response across a reset, so that part of the first-cycle reset test checks the L2 model's
  ready signals only.
* The Murphi models leave out data values beyond three ages, beats, backpressure, I/O,
  AMOs, ECC and runahead, and two planted faults (a response sent before the L1I fill, and
  replacement that ignores a reservation) were not found by them. See the protocol models
  document.
* make inject arms its one injection right after reset, so the flip always lands on the
  first write to the array. No run has yet given cause 24 at a consuming load, and double-bit
  errors in dirty data have been seen only on write-back. The testbench reads the error
  registers when the program ends, before its final flush, so a write-back error is judged by
  err_irq and the written-back bytes. make inject runs on Verilator only and is not part of CI.
* bash .ci/run took 34 minutes on this 8-core machine (make test about 21 of them),
  against the aim of ten minutes while the units were being integrated and half an hour
  once every unit runs at the top level. The longest parts are the Verilator builds of the
  st1 and smt2 core models and of the jc_iq test, and the mutant runs of test-jc_iq.
* Several unit tests take one to two minutes, most of it the Verilator build, so make test
  runs its targets in parallel.
