============
Known issues
============

Each line names a feature that is missing, a test that fails, a target that is not met or a
weakness that was found, and gives the reason. A figure names the make target that measured
it.

Features not built yet
======================

* jc_rob implements M mode only. mstatus.MPP reads M and MRET leaves it at M, while the
  specification gives M, S and U modes and the reference model resets MPP to U, makes it
  writable and sets it to U at MRET. satp, the S-mode CSRs and the PMP CSRs are absent, and
  jc_rob drives the translation inputs of jc_mmu and jc_fe as bare M mode. The csr program,
  irq_load and most random programs stop at their first mstatus read after reset or an MRET.
* jc_rob can hold an interrupt for more than the specified 100 cycles while a FENCE.I clean
  or an SFENCE.VMA is in progress.
* make inject is not written, so no injected error is checked against Spike at the top
  level. The injection paths of jc_dc and jc_mmu are checked by their unit tests only.
* make pnr is not written. No unit has been placed and routed, and no routed netlist has
  been checked for equivalence.
* smt2 lints, elaborates and runs two programs by make sim (rv64m on hart 0 and rv64i_alu on
  hart 1, each checked commit by commit), but it has no test list, and the smt2 target of
  at least 75% of single-hart IPC for a compute kernel beside hash-probe is not measured.
* The top-level testbench runs on Verilator only. The simulator runs its self-test
  (make test-tb) but not the core.
* The reference model does not implement F and D, and it has no TLB (see the reference
  model document, Known limits). It reports an F or D instruction as unimplemented, and the
  sgemm kernel is built but not run.
* jc_fe has no WFI input. jc_core stops its fetch with the runahead fetch stop, ORed with
  the hart's sleep state.
* jc_core drives jc_rob's fp_cmp_inv_i low, because jc_fp never completes INV. INV FP micro-ops
  complete through jc_iq's INV port.
* Of the 30 mutant rows, M24 has no verdict (see `Mutants`_).

Failing tests
=============

* make test-core passes and runs 36 programs on st1, 17 of which fail on two core faults
  that its known-failure list names. They are listed here because the test does not fail
  on them.

  - C6, csr, 15 random programs and reset-rand1: mstatus.MPP after reset and MRET (M mode
    only, above).
  - C11, traps: a jump to an address that is not a sign-extended 41-bit value faults with
    the 41-bit PC marker as mepc and mtval, where the jc_core interface asks for the full
    address.

* make test-core-directed fails and is not part of make test. On an st1 model of the tree
  before the last jc_lsu and jc_rob fixes, 20 of 30 runs passed. The failures were io_order
  (an I/O load sent on AXI before the older I/O store of its hart had its B response, design
  review row 6), irq_load (MPP after MRET), irq_once with pulsed interrupts (an interrupt
  held off by an I/O load or an AMO is taken after its input has fallen, design review row
  13) and bus_err (the mtval of a fetch fault in an instruction's upper half). jc_lsu now
  holds an I/O load until every older store of its hart has left the SQ, and io_order then
  passed at seeds 1 and 2 on a model built by hand, and jc_rob now writes the faulting
  half's address as mtval. The make target was not run again after these fixes.
* make test-jc_lsu passes with one listed failure at one hart: an AMO whose branch tag a
  correct resolution cleared, and whose tag a younger branch then reused and mispredicted,
  writes with a zero mask at the head, so its result is never written although it commits.
  The testbench reports this signature as a known issue and fails on every other mask
  difference.
* Longer runs of the jc_lsu testbench outside make test (make lsu-sim-2 with SEED=2 and
  SEED=4, LSU_SIM_CYCLES=12000) fail: a mark reported after its load committed, on the ROB ID
  of the next instruction; an INV register write of an atomic that had already completed
  with an exception, in its pseudo-retirement cycle; a mark for a load that had not reached
  TG, on an LQ entry whose previous load was killed.
* FENCE, FENCE.I, SFENCE.VMA and satp writes can see jc_lsu's drain-done one cycle early,
  because jc_rob shows the next instruction at the head one cycle before the commit of the
  store ahead of it reaches jc_lsu. Atomics and I/O loads wait on the SQ itself and are not
  affected.

Targets not met
===============

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Make target
   * - st1 IPC of at least 2.0 on the L1-resident integer kernel, MEMLAT=300
     - 1.43 (138,521 instructions in 97,017 cycles; 1.40 in make test-core at MEMLAT=100
       with backpressure). 64% of the commit slots are unused, and
       the core's counters give no breakdown of the lost slots by cause.
     - make sim VARIANT=st1 ELF0=intkernel.elf
   * - Runahead cuts cycles by at least 25% on hash-probe and list-walk
     - 19.6% on hashprobe, 0.0% on listwalk
     - make ra-sweep
   * - Runahead costs under 2% on L1-resident kernels
     - 0% on intkernel and compute (met)
     - make ra-sweep
   * - 90% of lines and branches
     - 89.6% of lines and 83.3% of branches, over the 18 runs that passed make test-core on the tree
       before the last jc_lsu fix (failing runs write no data). Verilator's line points are blocks, so the line figure
       is coarse.
     - make coverage
   * - 2,780 ps at the slow corner for the whole core
     - Missed by 3,546 ps (1,244,557 cells). The latest path runs from jc_rob's commit
       free-list release to jc_ren's dispatch ready and jc_iq's ready bits through a long
       priority chain. A path from the hart_id_base_i input to jc_rob misses by 549 ps.
     - make synth-core

Mutants
=======

* M24 (jc_lsu) changes a loop step so that elaboration or simulation hangs in zero time. A
  wall-clock time-out is no kill, so it has no verdict. The draw now leaves loop headers
  alone.
* M28 (jc_iq) sets the reset value of the FP-to-integer write flag of the next cycle to one.
  make test-jc_iq now checks both register files unchanged across a reset and no write in
  or just after it, and M28 still survives. A side-by-side simulation of product and mutant
  differed only in the operand outputs of idle ports in the first cycle after reset, which
  carry no meaning while their valid is low, so M28 is waived with that reason. M19 and M28
  are the two waivers.
* M22 (jc_lsu) is now killed by the full-forward check of make test-jc_lsu.
* make mutants leaves M24 out (MUTANT_KNOWN) and says so in its output, so that a row without
  a verdict neither passes nor stalls CI.
* Row M19 is waived as equivalent by reading, because its eqy proof did not finish. The
  reading was done before jc_rob changed in this landing and was not repeated.
* Rows whose line moved because of edits above it are applied at the nearest line with the
  drawn text, and make mutants prints each such move.

Weaknesses found
================

* Timing is known only from the synthesis tool's layout estimate. The unit margins are thin
  (jc_ren 1 ps, jc_fe 9 ps, jc_iq 13 ps, jc_bp 28 ps, jc_dc 34 ps), and no unit has been placed and routed.
* jc_iq has 11 integer read ports where the specification gives 12. A store and an AMO
  issue as two micro-ops with one source each, so P5 reads one integer register.
* A data error that jc_dc finds by its SECDED check in LW comes after the load cancel, so
  the dependents are not issued again from their queue entries. The load writes its
  register, completes with a replay mark, and the hart flush at the ROB head removes them.
* jc_lsu cancels every runahead load, so the dependents of runahead loads lose the 4-cycle
  load-to-use and wait for the write-back.
* jc_mmu's forward progress rests on pinning the DTLB entry that a walk answered until its
  access replays (jc_mmu unit document, Walks, kills and answers). A PTE changed without the SFENCE.VMA that the
  privileged specification requires can give an overlapping fill of another page size, and
  the replay may then miss again. The two-hart thrash of make test-jc_mmu is written by the
  unit's designer, and no top-level test thrashes the DTLB, because no top-level program
  runs with translation yet.
* jc_biu stalls all read data while a requester holds its fill ready low with more than one
  line of its data arriving, until the ready returns. No cycle of waits can form, because no
  requester's fill ready waits on another read (jc_biu unit document, Read path), and the
  core's caches never hold it low. make test-jc_biu holds four L1D lines behind a held ready
  for 400 cycles and checks that every read completes after the release.
* jc_bp's return stack is not repaired exactly when a wrong path returns twice and then
  calls, and its BTB, shared by the harts with 12-bit partial tags, can hit falsely.
* The unit tests of jc_ex, jc_bp, jc_ren, jc_rob, jc_mmu, jc_ra, jc_biu, jc_lsu and jc_fe's
  fetch part were written by the unit's own designer, from the specification. jc_iq and
  jc_dc have unit tests written independently of their RTL. The decoder (GNU assembler),
  jc_fp (SoftFloat) and the reference model (Spike) are checked against independent
  implementations. Every unit is also checked by the top-level tests.
* make test-jc_iq takes about 13 minutes on a loaded machine, 9 of them the Verilator build,
  against an aim of about two minutes.
* The top-level port checkers check reset values from the second clock edge, because flops
  that start from a random state see no reset edge while the synchronizer also starts low.
* No R or B beat can be offered in the first cycle after reset, because the L2 owes no
  response across a reset, so that part of the first-cycle reset test checks the L2 model's
  ready signals only.
* make test-core has no error-response or interrupt runs. Those are in make
  test-core-directed.
* The Murphi models leave out data values beyond three ages, beats, backpressure, I/O,
  AMOs, ECC and runahead, and two planted faults (a response sent before the L1I fill, and
  replacement that ignores a reservation) were not found by them. See the protocol models
  document.
* Several unit tests take one to two minutes, most of it the Verilator build, so make test
  runs its targets in parallel.
