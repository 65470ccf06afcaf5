============
Known issues
============

Each line names a feature that is missing, a test that fails, a target that is not met or a
weakness that was found, and gives the reason.

Features not built yet
======================

* The core is not integrated: rtl/jc_core.v does not exist, so no program runs on the RTL.
  make sim, make cosim, make ra-sweep, make inject, make coverage and make pnr stop with a
  message, and the testbench top (dv/tb/jc_tb.sv) has only run against a throwaway stand-in.
* No core-level target is measured: the st1 IPC of at least 2.0, the runahead gain of at
  least 25% with under 2% cost, the smt2 compute kernel keeping 75% of its single-hart IPC,
  and recovery of injected errors identical to Spike. They wait for the integrated core.
* jc_dc and jc_iq are not in the tree yet, so the L1D and the issue queues, register files
  and bypass network are missing. Their unit documents hold no port table yet, and the
  interfaces that jc_lsu, jc_rob and jc_biu expect of them are written only in those units'
  documents.
* The reference model does not implement F and D, S and U modes, Sv39, SFENCE.VMA, satp,
  PMP, menvcfg or mcountinhibit. It reports such an instruction as unimplemented, and the
  sgemm kernel is built but not run in make test.
* Only 21 of the 30 mutant rows are drawn. The shares of jc_dc, jc_iq and jc_lsu are drawn
  when their unit tests first pass. Row M19 is waived as equivalent by reading, because its
  eqy proof did not finish.
* Verilator line and branch coverage is not measured, because make coverage needs the
  integrated core.

Failing tests
=============

* make test-jc_lsu fails and is not part of make test. On the simulator with two harts a
  DTLB address after a reset in mid-run does not match the testbench's entry and a register
  is written that no live load holds; on Verilator at 12,000 cycles a load value is wrong.
  The causes are not found yet. SC success never occurs in its runs.

Weaknesses found
================

* jc_lsu misses the 2,780 ps clock by 712 ps in make synth (layout estimate), so make synth
  fails. Its paths have not been analysed yet.
* Timing is known only from the synthesis tool's layout estimate (make synth). The margins
  of jc_fe (4 ps), jc_ren (7 ps), jc_ex (8 ps) and jc_bp (21 ps) are thin, and no unit has
  been placed and routed.
* jc_ex's mul_wb_req_o is combinational from the issue inputs, which makes a path from
  jc_iq's register-read flops through jc_ex back to jc_iq's select.
* A fetch fault in the second half of an instruction that straddles a page is reported by
  jc_fe as an offset in the micro-op's instruction field, while jc_rob writes mtval as the
  PC. The micro-op layout has no field for it, and the two units must agree before they
  are joined.
* The branch-kind constants are defined twice, in jc_bp's and in jc_rob's local include
  files, instead of once in rtl/include.
* jc_rob can hold an interrupt for more than the specified 100 cycles while a FENCE.I clean
  or an SFENCE.VMA is in progress.
* jc_bp's return stack is not repaired exactly when a wrong path returns twice and then
  calls, and its BTB, shared by the harts with 12-bit partial tags, can hit falsely.
* jc_mmu gives no forward-progress guarantee when a retried access misses again after its
  entry was evicted, and reports only one of two DTLB parity errors found in one cycle.
* jc_biu stalls all read data, or all B responses, while one requester holds its ready low.
* The unit tests of jc_ex, jc_bp, jc_ren, jc_rob, jc_mmu, jc_ra, jc_biu and jc_fe's fetch part
  were written by the unit's own designer, from the specification; no second engineer has
  checked those units. The decoder (GNU assembler), jc_fp (SoftFloat) and the reference
  model (Spike) are checked against independent implementations.
* The Murphi models leave out data values beyond three ages, beats, backpressure, I/O,
  AMOs, ECC and runahead, and two planted faults (a response sent before the L1I fill, and
  replacement that ignores a reservation) were not found by them. See the protocol models
  document.
* The operator list of the mutant draw can change a width expression and make an
  equivalent mutant. Such rows are kept and proved equivalent by eqy in make mutants.
* Several unit tests take 60 to 120 s, most of it the Verilator build, so make test runs
  its targets in parallel to stay near ten minutes.
