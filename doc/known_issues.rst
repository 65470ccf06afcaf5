============
Known issues
============

Each line names a feature that is missing, a test that fails, a target that is not met or a
weakness that was found, and gives the reason. A figure names the make target that measured
it.

Features not built yet
======================

* No synthesized netlist has run a top-level test with a program checked by the reference
  model, which the sign-off paragraph of the requirements asks for. The check that a netlist
  leaves reset from unknown values with its control outputs known runs on each routed unit
  alone (make pnr-xstart-UNIT), not on jc_core's netlist, and it picks the control outputs by
  their names.
* The top-level testbench runs on Verilator only. The simulator runs its self-test
  (make test-tb) but not the core.
* The reference model has no TLB (see the reference model document, Known limits).
* Two faults of the redesigned overlap filter, found by its design review, are not fixed
  (design review rows 19 and 22). Both can only block or allow one period wrongly, which
  changes timing and never results.

Failing tests
=============

These runs fail and are listed by name in their make target's known-failure list, so that
the target reports them and does not fail on them.

* make test-ra: ra_overlap (hash-probe at the reset values of RA_CTRL, RA_ENTRY and RA_SHORT).
  Under the overlap filter's per-MSHR marks, no head load of hash-probe waits on a line that
  the last period prefetched early, so no decision is blocked and cp_ra_flt_overlap is not
  hit, although marks survived 184 exits. The checker saw no disagreement with the design.
  ra_overlap_early, a program of its own, is blocked as the jc_ra document says (see the
  weakness on the reset values below).
* make test-ra-smt2: ra_both_full (ra_mlp on both harts, seed 11, PF_CAP 16). No period ends
  without a free MSHR, so cp_ra_no_free_mshr is not hit. The MSHRs are released as
  specified. A period has no free cycle only if its blocking MSHR is the oldest of 16 busy
  MSHRs at entry, because with a fixed DRAM latency every older MSHR fills and is freed
  first. In ra_mlp every period starts on a pointer-chase miss that no period prefetched, so
  the overlap filter never blocks it, and that miss allocates after the MSHRs in flight. A
  monitor bound into the make test-ra-smt2 run of this case for the diagnosis (not kept in
  the project) saw 585 entries, 316 of them with all 16 MSHRs busy, and in each of those 1 to
  15 older MSHRs were still waiting for their fill (the first freed 1 to 248 cycles after
  entry). The earlier overlap filter held a hart out of runahead for some steps after each
  exit, so the MSHRs could drain before a chase miss, which is the likely reason why the point
  was hit before. ra_both_full_thr0 runs the same programs with RA_ENTRY.THRESHOLD 0 on both
  harts and hits the cover point.
* make ra-full: onoff-intkernel and onoff-compute (seed 1). Both L1-resident kernels take no
  entry decision with runahead enabled, so the check that runahead was entered fails. Their
  commit logs are identical with runahead on and off.
* make ra-full: ra_irq_fill (ra_chase_irq_long, st1, seed 15, random MEIP pulses, every APB
  register at its reset value). cp_ra_irq_with_fill is not hit: in 716,074 cycles no
  interrupt was pending in the cycle of a blocking fill, although 734 interrupts were taken
  and 275 periods entered (1,922 decisions blocked as useless and 202 as short, no prefetch
  issued). The run itself passes, with its commit log checked by the reference model. It
  ran to its end for the first time on this RTL, so whether earlier RTL hit the point is not
  known. A second run of the same case gave the same counts. ra_irq_fill_sweep of make
  test-ra hits the point with pulses timed from the chase reads.
* make test-drain-share: wake_edge_ld_irq (wake_share.S loading on hart 0, wake_edge.S with
  mstatus.MIE set on hart 1, seed 36) and wake_edge_st_irq (hart 0 storing, seed 37). Hart 1
  sleeps holding no MSHR while hart 0 holds 14 slow reads with more misses waiting, and MEIP
  of hart 1 becomes pending a few cycles after its WFI's trace slot, so hart 1 takes the
  interrupt and its trap slot comes three cycles later. The interface allows hart 0 at most 14
  line reads while hart 1 is awake (jc_core interface, IDs and outstanding requests), and both
  wake checkers take hart 1 as awake from that trap slot. In wake_edge_ld_irq hart 1's WFI slot
  is at cycle 1223 (counted from the release of reset), MEIP is pending from 1226 and the trap
  slot is at 1229, and hart 0's 15th read is accepted at 1229 and its 16th at 1230. In
  wake_edge_st_irq the slots are at 578, 580 and 583 and the 15th read is accepted at 585. The
  run stops at the first failure. With the error limit raised, the same happened at 3 of the
  16 wakes of each run, with MEIP pending 2 to 6 cycles after the WFI and the AR handshakes 0
  to 2 cycles after the trap slot. The runs in which hart 1 resumes with mstatus.MIE clear
  pass, because there the next slot comes 15 or more cycles after the wake condition. The
  ports do not show when those reads were given their MSHRs. Either the core must keep such
  reads off the bus after the trap slot, or the interface must state the rule by allocation.

Targets not met
===============

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Make target
   * - Every unit meets 2,780 ps at the slow corner within its port budgets, which leave
       420 ps for the route between units
     - 12 of 13 units miss, from jc_iq by 330 ps to jc_mmu by 1,289 ps, by the synthesis
       tool's layout estimate. jc_fe_decode meets it by 7 ps. Nearly every failing path
       crosses a unit boundary, and in 11 units the worst runs from an input straight to an
       output (the RTL fixes are listed below the table).
     - make synth-units
   * - The whole core meets 2,780 ps at the slow corner
     - Missed by 306 ps by the layout estimate, inside jc_fp's divider, 1,332,472 cells.
       Measured with the port budgets that had no wire share, and not run again since.
     - make synth-core
   * - Every unit routed with no DRC violation and no negative setup or hold slack at WC and
       BC, its routed netlist proved equal to its RTL, and its control outputs known after
       reset from an unknown state
     - No unit passes. jc_ex, jc_fp, jc_rob, jc_ren, jc_ra, jc_biu, jc_fe, jc_dc and jc_lsu
       are routed with every net routed and no router violation, the routed netlist proved
       equal and the control outputs known after reset, but setup fails at both corners on
       boundary paths (worst at WC: jc_ra -530.5 ps, jc_fp -701.5 ps, jc_ex -731.1 ps,
       jc_dc -741.8 ps, jc_biu -779.5 ps, jc_fe -868.0 ps, jc_ren -1,107.7 ps, jc_lsu
       -1,205.2 ps, jc_rob -1,351.0 ps; at BC from jc_ra -474.9 ps to jc_rob -888.8 ps).
       Paths between registers meet at both corners but in jc_lsu, which misses at WC by
       173.4 ps. Hold is met at both corners but in jc_ren, which misses it at BC by 1.5 ps
       (laid out without the hold repair margin). After three passes that reroute the nets
       of the remaining violations, jc_mmu ends routing with 25 violations and jc_bp with
       1,244, at the pins of their fakeregfile_128x64 macros, so neither has timing figures.
       Both are proved equal and known after reset. jc_iq did not route: 2,293,901
       violations after the first detailed routing pass, with 351,718 gcell edges over
       capacity, and the run was stopped for time. Every unit was laid out from RTL the same
       as this tree's (jc_dc but for one comment, with the same netlist). jc_dc routes worse
       than it did before its MSHR share for a hart in WFI was built (-630.7 ps at WC,
       -521.5 ps at BC and +115.8 ps between registers at WC then, against -741.8 ps,
       -553.9 ps and +36.2 ps now). The paths that set these figures, into inj_done_o and a
       bank's read, correct and write path, are not changed by the share logic, and none of
       them has been mended. The physical design
       document (Results) gives each unit's figures and the commit it was laid out from.
     - make pnr-unit-UNIT
   * - In smt2, compute beside hashprobe keeps at least 75% of its single-hart IPC
     - 62.6% (compute 104,710 cycles beside hash-probe against 65,565 alone, IPC 1.088
       against 1.738, MEMLAT=300, every APB register at reset). hash-probe took 161,119
       cycles in the same run. The breakdown of lost slots below was measured on earlier
       RTL.
     - make smt-share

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

Unit port budgets
-----------------

The unit boundary paths that miss the port budgets (make synth-units, list in
``build/syn/ports.txt``) need these RTL changes. None is made yet. A path from an input
straight to an output starts 420 ps below zero, because it crosses two routes between units.

* Kill and flush masking of outgoing valids. jc_ex, jc_fp, jc_iq, jc_lsu, jc_ren, jc_mmu,
  jc_dc, jc_fe and jc_ra mask an outgoing valid with brk_tag_i, brk_mispredict_i or
  flush_valid_i in the cycle they arrive (jc_lsu brk_tag_i to wb_valid_o, -1,332 ps; jc_ren
  brk_tag_i to ds_mask_o, -1,012 ps; jc_iq brk_tag_i to wb_int_valid_o, -978 ps). Register
  the valid unmasked and let the receiver apply the kill, which it already takes.
* Kill decode against every entry. brk_tag_i is decoded against the branch mask of every
  entry in the cycle it arrives (jc_dc 2,961 paths, -566 ps). Register brk_tag_i at the
  unit's input, or send the one-hot kill mask from a register in the branch unit.
* Operand bypass. Results leave jc_ex, pass jc_iq's bypass multiplexers to p*_rs*_o and
  return into jc_ex's ALUs in one cycle (jc_iq p2_wb_data_i to hx_rs1_o, -1,009 ps, and
  p3_wb_valid_i to hx_rs1_o, -951 ps; jc_ex p3_op_i to its result registers, -234 ps). The
  path crosses two boundaries, so no split holds it. Move the bypass multiplexers into the
  executing units, or drive the results straight from registers and bypass one cycle later.
* Ready from the request's own fields. jc_biu dc_wb_req_line_i to dc_wb_req_ready_o
  (-837 ps), jc_dc lk_req_hart_i to lk_req_ready_o (-558 ps) and ptw_req_id_i to
  ptw_req_ready_o (-554 ps), jc_mmu flush_hart_i to itw_req_ready_o (-748 ps), fe_pmp_hart_i
  to fe_pmp_ok_o (-1,436 ps) and pmp_rd_addr_i to pmp_rd_data_o (-1,173 ps), jc_ren
  inq_uop_i to inq_pop_o (-1,243 ps). Make each ready depend on registered state alone, and
  return the PMP read a cycle later.
* Wide inputs decoded into large state on arrival. jc_ren ra_enter_i into the free-list
  snapshots (-376 ps), jc_lsu ra_active_i into the runahead cache (-984 ps), cm_sq_idx_i and
  lk_rsp_data_i into the store queue head (-955 ps, -808 ps), jc_bp cm_bpq_i and rs_bpq_i
  (-663 ps, -396 ps), jc_mmu pmp_wr_data_i into the PMP masks (-497 ps), jc_iq ld4_wb_prd_i
  and ld5_wb_prd_i to the wakeup outputs (-675 ps). Register the input at the boundary and
  apply it one cycle later.
* jc_bp's redirect. The predecode inputs (f3_pd_ret_i, f3_pd_call_i) reach f3_redirect_o,
  f3_npc_o and f3_taken_o with no register (-1,196 ps). Register the redirect, or move the
  predecode compare into jc_bp's own stage.
* jc_rob's PMP write. pmp_wr_addr_o, pmp_wr_data_o, pmp_wr_hart_o and pmp_wr_valid_o are
  computed from the head row in the cycle they leave (-1,685 ps). Register them.
* Error injection. inj_done_o depends on the injection inputs in the same cycle in jc_dc,
  jc_mmu and jc_fe (jc_mmu -1,174 ps). Register inj_done_o.
* The boundary between jc_ren and jc_lsu is 660 um long in the floorplan estimate of the
  physical design document, about 95 ps more than the wire share holds. The top-level
  floorplan must bring them within 565 um, or the route needs a register.

CI time
-------

bash .ci/run spends its time as follows.

* make test runs the FP kernels once, in test-core-fp. test-core's second run of them is
  left to make test-full.
* The st1 and smt2 models wait on the reference model library's file rather than on a
  phony check, so that make -j starts them first.
* bash .ci/run makes make ci, which is make test, formal, lint, elab and mutants in one make
  -j call, and then make coverage, which merges the data of make test without running it
  again. make starts targets in the order in which it meets them, and while a target waits
  for a job it goes on through the rest of its goals before it comes back, so the order of
  make ci's prerequisites decides when each target starts. The unit tests and the reference
  model's tests run while the two top-level models build. Under make ci every top-level run,
  make mutants, the proofs, lint and elaboration wait for both models; then the runs of
  CI_FIRST (test-core-directed, the st1 part of test-core-fp, test-core, test-core-smt2)
  start, then make mutants and make formal, then the runs of CI_NEXT, the longest first, the
  rest of make test, lint and elaboration (one target a unit each).
* Verilator compiles through ccache where it is installed, so that its runtime library is
  compiled once for all builds with the same options. A jc_bp harness build took 65
  CPU-seconds with an empty cache and 42 for a mutated copy whose runtime library came
  from the cache. Other files of a mutated model differ and are compiled again.
* Each mutant row's test runs with one make job, so that its first failing part ends it,
  and the rows run side by side, the longest first. A row's own proofs (M19's two) run side
  by side.

bash .ci/run keeps its disk footprint small. It runs its targets with SLIM=1, so that a
Verilator build keeps only its executable once it is linked (its object files and its two
precompiled headers of 75 to 120 MB each go), each mutant row's copy of the tree goes once its
verdict is written (its logs and proof scripts stay), and the compiler cache in the build
folder is capped at 512 MB. It prints ``df -h .`` at its start and the build folder's peak,
sampled every 5 s, at its end, and it refuses to start with less than 3,200 MB free.

.. list-table::
   :header-rows: 1

   * - bash .ci/run on a clean clone, empty HOME, this 8-core machine
     - Peak disk
     - Result and wall time
   * - Before SLIM=1 (whole clone, sampled every 10 s)
     - 11,742 MB at its end, 30 mutant trees (6,208 MB) and unpruned Verilator builds among it
     - Failed after 34 minutes: fill_d1_12 of test-bi-progress ran past its 900 s limit on the
       loaded machine, so make stopped before test-core-directed and the runahead runs started,
       and make coverage found no data of theirs
   * - With SLIM=1 (build folder, sampled every 5 s)
     - 2,361 MB, about 21 minutes in, while the top-level models and the first mutant rows
       built; 1,203 MB at the end, of which 495 MB is the compiler cache
     - Passed, every target and 246 runs merged by make coverage, in 54 minutes 44 seconds
   * - With SLIM=1, the tree of this landing (build folder, sampled every 5 s)
     - 2,418 MB, 6 minutes in; 1,297 MB at the end
     - Passed, every target and 328 runs merged by make coverage, in 24 minutes 42 seconds
       on the otherwise idle machine
   * - With SLIM=1, the tree with the per-hart drain queues (build folder, sampled every 5 s)
     - 2,410 MB, 10 minutes in; 1,333 MB at the end
     - Every target passed, 355 runs merged, in 41 minutes 27 seconds; the coverage step
       failed on cp_drain_other_full, which the MSHR share of that tree made unreachable,
       and passed when run again on the same data with the point listed
   * - With SLIM=1 and make ci, 67fa8fb (build folder, sampled every 5 s)
     - 2,562 MB, 4.5 minutes in; 1,404 MB at the end
     - Passed, every target and 366 runs merged by make coverage, in 19 minutes 28 seconds
       on the otherwise idle machine
   * - The same, the tree of this landing, on a later day
     - 2,635 MB, 8.5 minutes in; 1,387 MB at the end
     - Passed, every target and 376 runs merged, in 31 minutes 31 seconds on the otherwise
       idle machine
   * - The same, the tree before this landing, run right after it on the same day
     - 2,707 MB, 9.6 minutes in; 1,396 MB at the end
     - Passed, every target and 369 runs merged, in 37 minutes 49 seconds on the otherwise
       idle machine

The first two runs shared the machine with other jobs (a load average of 21 over 15 minutes
near the end of the second), so their wall times are not those of an idle machine, where bash .ci/run
took 24 minutes 55 seconds before these changes. SLIM=1 only removes files once they are used;
the capped cache served 156 of 1,088 compiles, against 168 uncapped. The coverage data of each
run, under 1 MB, is kept for make coverage.

Timing was measured on a clean clone of the branch (git clone) in a folder outside the
worktrees, with HOME and CCACHE_DIR empty folders of its own and CCACHE_MAXSIZE=512M, by
running bash .ci/run's three make commands (make tb-need-dpi, the make -j8 call and make
coverage) each under /usr/bin/time -v; its package step was not run, every tool being
installed. Every make recipe line was timed through a wrapper shell given on the make command
line (SHELL='WRAPPER T=$@', kept outside the tree), which logs the line's target, its wall
time and the CPU time (user and system) of everything the line waited for, so that a target's
CPU time includes its sub-makes, simulators and scripts. The machine was shared with other
jobs throughout, with the load average given below (sampled every 30 s), so the wall times
are those of a loaded machine. The CPU time is the figure that predicts a 2-core machine,
where half of it is a lower bound. The tree of this landing was also run pinned to two cores (below).

.. list-table::
   :header-rows: 1

   * - bash .ci/run's make commands, this 8-core machine
     - Wall time
     - CPU minutes
     - Load average on the 8 cores
     - Result
   * - make test formal lint elab mutants in one make -j8 call, the tree before make ci
     - 63 minutes 47 seconds
     - 153.4
     - median 26 (2 to 37)
     - Every target passed; 355 runs merged, lines 98.1%, branches 95.7%, 130 of 138
       planned cover points hit
   * - make ci
     - 31 minutes 6 seconds
     - 147.2
     - median 20 (5 to 37)
     - Every target passed, with the same 30 mutant verdicts; the same 355 runs merged, with
       the same coverage report, cover point counts included
   * - The whole of bash .ci/run (make ci), the tree of this landing, under /usr/bin/time -v
     - 19 minutes 28 seconds
     - 145.2
     - the machine otherwise idle
     - Every target passed; 366 runs merged, lines 98.1%, branches 95.7%, 139 of 146
       planned cover points hit
   * - The whole of bash .ci/run, the same tree, pinned to two cores (taskset -c 6,7, so make
       ran with -j2), the other six cores partly busy with other jobs
     - 71 minutes 55 seconds
     - 142.9
     - two cores
     - Every target passed, with the same coverage figures
   * - The whole of bash .ci/run, the tree of this landing, on a later day
     - 31 minutes 31 seconds
     - 241.8
     - the machine otherwise idle
     - Every target passed; 376 runs merged, lines 98.1%, branches 95.7%, 144 of 151
       planned cover points hit
   * - The whole of bash .ci/run, the tree before this landing (86db79c), right after it
     - 37 minutes 49 seconds
     - 285.6
     - the machine otherwise idle
     - Every target passed; 369 runs merged

The last two rows ran on the same day on the same machine, one after the other. The tree
before this landing took 285.6 CPU-minutes there, against 145.2 for 67fa8fb, an earlier
commit of it, on the earlier day, so the machine gave about half the speed on that day, and the CPU time of a
run is not comparable between days. The 2-core time of this landing was not measured. At
the earlier day's speed, 241.8 CPU-minutes would be about 125, within the 2-core run's
142.9, but on a machine as slow as on the later day a 2-core run would take about two
hours, the limit of CI.

In the first row make started test-core-directed, the longest top-level target, 23 minutes
after its model was built, because it went through the mutants, the proofs, lint,
elaboration and the other top-level runs first, and test-core-directed then ran alone for the
last 7 minutes. Under make ci it started as both models were built, 11.4 minutes in, and
still ended last, 19.3 minutes later. make mutants ended 10.6 minutes after its start, where
M19's two proofs one after the other had made it 22.1 before. The CPU time changed little: the
order moves the work, it does not remove it, and the two runs had different loads. The
parts below are the sums of the wrapper's lines; make's own 0.6 CPU-minutes are in none.

.. list-table:: CPU minutes by part of bash .ci/run's make commands
   :header-rows: 1

   * - Part
     - Before make ci
     - make ci
   * - Top-level runs (make test's targets on the st1 and smt2 models)
     - 75.6
     - 71.9
   * - make mutants (30 rows)
     - 32.9
     - 32.3
   * - Unit tests with their harness builds, test-common and test-tb
     - 18.3
     - 18.4
   * - The st1 and smt2 model builds (one Verilator run each, -O1, with coverage)
     - 14.2
     - 13.2
   * - make formal
     - 6.9
     - 6.5
   * - make lint and make elab
     - 2.9
     - 2.4
   * - Programs, the reference model and its tests, make coverage
     - 2.0
     - 1.9

.. list-table:: The ten targets that took the most CPU time, make ci
   :header-rows: 1

   * - Target
     - CPU minutes
     - Wall minutes
     - Started, minutes into the make -j8 call
   * - make mutants
     - 32.3
     - 10.6
     - 11.4
   * - core-directed-runs (test-core-directed)
     - 13.8
     - 19.3
     - 11.4
   * - core-model-smt2 (the smt2 model)
     - 6.7
     - 11.4
     - 0.0
   * - core-model (the st1 model)
     - 6.5
     - 11.3
     - 0.0
   * - core-runs (test-core)
     - 5.6
     - 12.6
     - 11.4
   * - ra-runs (test-ra)
     - 5.3
     - 4.4
     - 20.5
   * - core-fp-st1 (test-core-fp on st1)
     - 5.2
     - 11.5
     - 11.4
   * - faults-smt2-runs (test-faults on smt2)
     - 4.0
     - 3.0
     - 22.6
   * - core-smt2-runs (test-core-smt2)
     - 3.5
     - 9.5
     - 11.4
   * - ra-smt2-runs (test-ra-smt2)
     - 3.4
     - 2.9
     - 23.9

Three options were measured on the st1 model alone (its build, then 13 test-core runs) and
not taken. Built at -O0 throughout, the model took 271 CPU-seconds to build against 414 at
-O1, but its first nine test-core runs took 1,456 s of wall time against 284 s. Built at -O2
(OPT_FAST and OPT_GLOBAL), it took 1,723 CPU-seconds to build and 196 CPU-seconds for the 13
runs against 202. Switching line coverage off for the testbench's own files (a coverage_off
rule for dv/ in a Verilator configuration file), which make coverage does not read, gave the
same RTL line and branch counts and the same cover points over the 13 runs, and took 409
CPU-seconds to build against 414 and 195 CPU-seconds for the runs against 202: about 3%,
within what the load varies.

Each top-level model build is a single Verilator run at -O1 of 6.5 to 7.2 CPU-minutes, of
which the conversion of the Verilog is one thread (174 s of the st1 build's 884 s
on the loaded machine). The jc_iq harnesses (2.5 CPU-minutes each) and the mutants' rebuilds of
them are the largest unit costs. A mutant rebuilds its whole unit harness, as the C++ of a
mutated model differs in most files. Building the unchanged parts once would need Verilator's
hierarchical blocks in each unit harness, which has not been tried.

Mutants
=======

* M19 (jc_rob) survives make test-jc_rob and is proved equivalent by eqy at one and at two
  harts, each with a proof of its own (dv/mutants/M19.eqy and M19_h2.eqy), at the full size
  of jc_rob. The readers of the commit priority are flattened into jc_rob and the other
  submodules are black boxes. Run alone by make mutants' runner (python3 dv/mutants/run.py
  M19), the test passed in 118 s, the one-hart proof in 176 s and the two-hart proof, of
  542 partitions, in 521 s.
* M24 (jc_lsu) is waived. Its loop ends only when its 32-bit index wraps, so simulation stays
  at time zero, where no cycle watchdog runs. make mutants checks instead that the
  elaboration check refuses the mutated line. M24 and M28 are the two waivers.
* M28 (jc_iq) sets the reset value of the FP-to-integer write flag of the next cycle to one.
  make test-jc_iq checks both register files unchanged across a reset and no write in or
  just after it, and M28 still survives. A side-by-side simulation of product and mutant
  differed only in the operand outputs of idle ports in the first cycle after reset, which
  carry no meaning while their valid is low, so M28 is waived with that reason.
* M29 and M30 (jc_iq), which timed out in the last complete run, are killed by
  make test-jc_iq. Run alone by make mutants' runner (python3 dv/mutants/run.py M29 M30), each
  failed in its first part, the two-hart Verilator run, on the checker's assertion that the
  second grant of a queue is one-hot (queue B for M29, queue A for M30), after 329 s and
  376 s on the loaded machine.
* In the 2-core run of bash .ci/run (see `CI time`_), the rows that ended gave the same
  verdicts: M19 proved equivalent by both proofs, M22, M23, M25, M29 and M30 killed, M24's
  elaboration refusal confirmed and M28 passing its test under its waiver. The other 22 rows
  were not run to the end in this landing, so their verdicts are those of the last complete
  run of make mutants.
* Rows whose line moved because of edits above it are applied at the nearest line with the
  drawn text, and make mutants prints each such move. The jc_iq rows still apply after the
  per-queue fold.

Weaknesses found
================

* The jc_dc scoreboard (make test-jc_dc) accepts a load ERR when its hart has been marked
  for the line since its last flush outside runahead and some read of the line has failed.
  It marks the hart for a load that waited at a failed last beat or later, also one that
  joined the MSHR in DA up to that beat, and for a load that a runahead entry detached
  while it waited, also in LW, where it ends INV. For a load detached after its MISS result
  it does not tie the failed read to the MSHR that the load waited on, and it counts a load
  killed in the cycle before the last beat as waiting, so there it is weaker than the
  interface (Bus errors). It never requires ERR of a marked hart's load. jc_dc does not
  mark the hart of a load that joins the MSHR in DA in the cycle of the failed last beat
  and is killed by a mispredict in LW, which the interface's rule of a load waiting at the
  last beat or later would ask for, so a later load of the hart reads the line again.
  Found by reading the RTL, not seen in a run.
* The write-back buffer case of make test-jc_dc (eight dirty lines of one set evicted
  while B responses are slow) needs the state that the first random phase leaves. In a copy
  of the smt2 bench run on Verilator with other seeds of the bench's random stream, 5 of 180
  runs (seeds 156, 157, 161, 164 and 181, with 10 or 25 in 100 random addresses on lines
  whose reads fail) saw at most 7 write-backs waiting for B. The cause was not
  investigated. The fixed seeds of make test-jc_dc reach 8.
* That st1 is unchanged cycle for cycle by the per-hart drain queues and the MSHR share
  was checked on the st1 instances of the jc_dc and jc_ra unit benches and on the end cycle,
  instruction count and counters of the 34 runs of make test-core (verification plan, jc_dc
  unit test), not on each commit's cycle and not by an equivalence proof.
* The two page walkers of jc_mmu serve both harts. When one hart holds 14 or more MSHRs
  (16 while the other hart sleeps in WFI), its walks whose PTE reads miss are refused by the
  MSHR share and keep their walkers until enough of its own fills end to leave the other
  hart's share free, up to three after the other hart wakes. A TLB miss of the other hart
  can wait for a walker that long, although its share is kept for it. Found by reasoning in a
  review, not seen in a run. Fences and store drains do not wait for walkers.
* jc_biu lets a read share an ARID with an outstanding read once all 16 IDs are busy
  (interface, IDs and outstanding requests), and reads of one ID return in order. With 14 L1D
  reads (16 while the other hart sleeps in WFI), an L1I miss and an I/O read of one hart
  outstanding, a store miss of the other hart can get an ID whose read is the first hart's,
  and the fences of the other hart then wait for that read's return. Found by reasoning in a
  review, not seen in a run.

* mshr_fence_i (make test-fence-order) needs hart 0's fills to stay open for all 24 of hart
  1's FENCE.I rounds. A core that gives the refetch after a FENCE.I the ARID of one of hart
  0's slow reads makes each round wait for that read, and the run then fails on its count of
  FENCE.I that met a fill without judging the FENCE.I's wait.

* The jc_core interface states no rule on whether one hart's I/O stores may wait for the
  other hart's store fills. Ordering kept by the core frees the hart's cacheable store drain,
  its fences and satp writes from them, and the memory map gives I/O stores program order and
  no latency. So make test-fence-order has no I/O store form of mshr_fence_rw, because no
  result of it could be judged.

* make test-drain-share does not time one hart's store drain beside the other hart's store
  fills, which Ordering kept by the core frees from them. The fence runs of make
  test-fence-order (iso_lat_st, mshr_fence_rw, mshr_fence_i, mshr_sfence) judge the waits
  that such a drain would cause.
* The useless filter is checked by counts in programs whose periods never prefetch
  (ra_useless_beside_st, ra_nouseless_beside_st). Whether a period had a cycle with a free
  MSHR is not judged decision by decision, and no run makes a period that never sees a free
  MSHR beside the other hart's stores: ra_nouseless_beside_st takes the allowance away with
  PF_CAP 0 instead. The fetch stop is checked on the ports of jc_ra and jc_fe (runahead
  stop checker), not at jc_core's ports, where an L1I read does not name its hart. The
  checker counts each hart's MSHRs from the data reads at the AXI ports, from 32 cycles
  before a read's AR to 96 cycles after its last beat, so a stop that the share did not
  cause but that falls within that tolerance passes. It does not check that a hart stops
  when the share alone leaves it no MSHR, which needs one hart to hold 14 and no run does.

* The exit code of fence_iso.c (make test-fence-order) sets bit 12 both for any failure and
  for the longest wait of the satp write (bit 8 plus kind 4). The code alone therefore does
  not tell whether the satp write failed. The report window that the testbench prints does.
* A probe of iso_irq_st (make test-fence-order, seed 4) with an earlier form of fence_iso.c,
  48 pulses and no report when hart 1 disables the interrupt, saw hart 1's timer interrupt
  taken 409 cycles after its rise at cycle 52,851, against the bound of 400. The trap's epc
  was a FENCE.I in the back-to-back run, which an interrupt had already taken once in an
  interruptible step and which then ran again after the handler, so that FENCE.I seems to
  have held interrupts off for about 400 cycles, more than the write-back of hart 0's 16
  lines takes. The committed program lays out its code differently and does not reach that
  case (longest 177 cycles). Why is not visible at the ports.
* The replay-pick starvation of parked translation waiters is reached only by the smt2 forms
  of sv39_store_burst (make test-faults). Its st1 forms, and sv39_burst on both variants, fill
  the DTLB waiter table but never leave all eight waiters parked behind younger stores (at
  most 6 entries pinned on st1), so no st1 test would catch a return of that fault.
* The L1I marks every outstanding miss of a back-invalidated line not to install, also one
  whose read has not yet reached AR, where the rule marks only reads on the bus. That fill
  still serves its fetch, so only one more read of the line results.
* rst_ni falls asynchronously. If it falls inside the setup window of the APB output flops or
  of the error interrupt flop, those outputs take their reset values one edge later. An APB
  transfer whose PREADY is high when rst_ni falls completes at the next edge: a read returns
  the value from before the reset and a write is not performed.
* A runahead prefetch that takes a one-shot error leaves the later demand read of the line
  to succeed, where with runahead disabled that demand read is the first and fails. The
  interface (Bus errors) makes a prefetch error reach no instruction. Likewise, the exit's
  refetch can move a load's lookup from before a one-shot failed read ends, where it joins
  the read and takes cause 5, to after it, where it reads the line again (design review row
  56). So for an L2 whose error comes on one read of a line only, the commit trace can
  differ with runahead on and off. Found by reasoning, not by a test.
* The L1D holds four error marks of failed fills. A fifth failed line replaces one of them
  in turn, and the loads of the replaced line then read it again, so a hart whose mark was
  replaced can commit data with runahead on where it takes cause 5 with runahead off, or
  the reverse, when other failed fills come between. The other hart's marks replace them
  too, so one hart's failed fills can change the other's trace (design review row 55). No
  test fills the table.
* An error mark lasts until the hart's next flush outside runahead. A load on a wrong path
  that waited at a failed fill's last beat, or that an entry detached from it, leaves a
  mark, so a correct-path load of the line before the next flush takes cause 5 where a
  second read would get the data of a one-shot error. With runahead disabled this holds
  for the loads that waited at the last beat. For a detached load that the mispredict would
  have killed before the last beat with runahead disabled, the fault appears only with
  runahead enabled. Found by reasoning, not by a test.
* No top-level test has a load of the hart that is older than the load served a fill's
  error but looks the line up after the last beat (its address comes late). The rule of the
  interface (Bus errors) gives it cause 5 with runahead on and off alike, which holds by the
  design of the marks, not by a run.
* The jc_dc scoreboard checks that a load ends ERR only on a line whose failed fill a load
  of its hart waited on at the last beat or later, or lost at an entry, since the hart's
  last flush outside runahead. It does
  not check that every such load ends ERR. ra_bus_err_young and ra_bus_err_near of make
  test-faults check that at the top level.
* The lookup of the error marks adds a compare of the load's line with four table lines and
  16 MSHR lines in DA ahead of the MSHR request. Synthesis has not been run on this change.
* An SC without a valid reservation fails without reading its line (make test-bus-errs,
  atomic_bus_err: no read of the SC lines reaches AXI), and an SC with a valid reservation
  always hits, because the reserved line is kept and its eviction clears the reservation. So
  the interface's cause 7 for a failed SC fill (Bus errors) is never reached, and the
  interface does not say whether a failing SC reads its line. atomic_bus_err accepts either
  outcome for an SC.
* The jc_lsu unit bench holds ra_blk_err_i low, so the fault of a refetched blocking load is
  checked only by the runs of make test-faults.
* The drain race fixed in jc_dc_mpipe.v (a drain that missed merging into an
  MSHR in the cycle in which the older drain retried) was found by the random traffic of
  make test-jc_dc and has no directed case.
* The jc_dc checker sees the store fill wait only for stores whose line read has reached
  jc_biu, so a store merged before its read is sent and the wait on a repeated read are not
  checked there. make test-fence-order checks the outcome at the ports.
* A mark of make test-fence-order that passes because memory already holds the store has no
  cover point. The fence check reads memory at the clock edge at which the L2 model writes
  it, so a write-back landing exactly at the mark's edge could be judged either way.
* The protocol models count the back-invalidate's protection wait as one window, not in
  cycles, cannot show a starved held read (the jc_biu order of held reads before the next
  back-invalidate), do not model the busy answer in the cycle a back-invalidate arrives, and
  detach the fetches of both harts at FENCE.I. AMOs, walks and the L1I are outside the
  pipeline model (memory models document, What the models leave out).
* The L2 model's back-invalidate response time-out was not changed to the response bound
  that the interface now states.
* The smt2 runs of sv39_store_burst take about 70 seconds each, the longest of make
  test-faults.
* The fence isolation runs of make test-fence-order judge growth against a run of the same
  programs with hart 0 waiting, by 15 samples per kind, so a fault that delays fewer than one
  fence in 15 passes the median check and is caught only by the longest wait. The wb run
  leaves FENCE.I out, because its write-back of hart 0's dirty lines waits for the held B
  responses, which the interface allows. The testbench sees a read of hart 0's line only from
  its AR handshake, so in the wb run a fence that waits while the read is held inside the
  core behind a write-back is not counted as met, and no cover point is required there. The
  runs have no back-invalidates, so the wait behind a back-invalidate that row 46 names is not
  run.
* The jc_rob bench requires each seed to see at least one trap at an address that no PC can
  hold and one hold request raced by an interrupt line. Both are drawn at random, and seed 20
  of seeds 1 to 30 (12,000 cycles) sees no raced hold on its one-hart instance, so a seed
  outside make test-jc_rob's list can fail on its counts alone.
* The jc_dc scoreboard accepts an older value at a FENCE.I clean for a byte whose last
  write before the clean is a store of the other hart, if the store's line had a read on the
  bus when the clean started or was read while it ran, and no last beat of the line arrived
  between the store and the start. It does not know whether the store met the line in the
  L1D, so a store of the other hart into a resident line that is read again during the
  clean is not checked there.
* fencei_remote (make test-fence-hold) reaches the remote FENCE.I window in one way only:
  an unsent write-back in the code line's set holds its install. An install held by waiting
  loads, or a back-invalidate that sends the line's MSHR to read again after its last beat,
  is not run at the top level.
* The store fill wait (architecture document, Memory ordering, rule 4) was reviewed after it
  was built, not before (design review rows 46 to 50).
* The smt checker looks for ROB rows and queue entries of a sleeping hart two cycles after
  sleep_o rises, so an entry freed one or two cycles late would pass it, although the
  interface promises that nothing is held from the WFI's trace slot on (design review row 33).
* jc_fe's WFI fetch stop was reviewed after it was built, not before (design review rows 30
  to 33, all low and fixed in the documents, row 33 listed above).
* The grouped path list of make synth-core comes from a second timing report that times the
  netlist without the layout estimate, without port buffers and without repair. Its 1,000
  latest endpoints all lie in jc_rob, down to -1,132 ps behind an unbuffered gate with a
  fan-out of 26, while the estimate puts the worst path at -306 ps inside jc_fp's divider.
  The list stops at 1,000 endpoints, so it does not tell how many paths across units are
  below zero. The tool's own estimate moves by about 2% (about 55 ps) with small changes
  to the text.
* The hold budgets of the unit SDC count on a clock tree latency of 100 ps at both ends of a
  boundary. The routed units without memory macros have trees from 111 ps (jc_ra) to 357 ps
  (jc_ren). Those with macros reach further: 557 ps with 373 ps of skew in jc_dc, 179 ps to
  447 ps in jc_rob and 211 ps to 438 ps in jc_fe (make pnr-layout-UNIT, clock tree step). A
  boundary between units of unlike trees has less hold margin, or less setup margin, than
  the SDC assumes, so the unit results hold for the core only with its trees balanced to
  about 100 ps or the budgets adjusted.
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
* cp_br_resolve_after_exit cannot be hit by a design that meets its documents. jc_ex drops
  the resolution of a branch whose hart is flushed, in every stage in the cycle of the flush
  (jc_ex unit document, Kills), and every queue applies the same kill (architecture
  document, Kills and recovery). The runahead checker therefore asserts the opposite
  (a_ra_no_late_resolve) in every top-level run, and the cover point stays at zero.
  ra_inv_branch_exit shows branches still open at an exit with cp_ra_exit_branch_open and
  cp_ra_exit_div_busy. Its branches on the blocking load's value are INV in runahead and run
  again after the exit, and the trace matches the model, but no cover point shows such a
  branch resolving after the exit.
* Of the verification plan's runahead cover points, cp_ra_useless_eighth has no property.
  The runahead checker keeps no useless table, so the eighth decision is checked only by
  ra_useless_recover's counters (15 of 120 decisions enter).
* At the reset values of RA_ENTRY.THRESHOLD (32) and RA_SHORT.LIMIT (200) and a 300-cycle
  DRAM miss, the overlap filter never counts. A head load waits on a marked line only when
  its prefetch had at least half the blocking miss's age at the exit, so by its decision the
  line has been outstanding for half the blocking miss plus the threshold and the refetch,
  more than 200 cycles, and the short filter, which comes first, counts it. ra_overlap_early
  run at the reset values gives 39 short and 0 overlapping decisions, and 39 overlapping with
  RA_SHORT.LIMIT at 1,000 and the threshold at 8. The overlap rule or the reset values need a
  decision in the specification.
* The rule that the blocking fill governs the overlap marks when an interrupt comes in the
  same cycle (design review row 21) is exercised at the top level by ra_irq_fill_sweep, where
  the marks are kept at such exits, but no later decision fell on such a mark in that run, so
  only the checker's own model of the marks judged those exits.
* Beside hart 0 running ahead with PF_CAP at 16, the L1-resident loop on hart 1 keeps 74.8% of
  its IPC alone (1.589 in ra_prio_l1 of make test-ra-smt2, seed 20, against 2.123 in
  ra_l1_alone of make test-ra, seed 19, both in the CI run of this landing, with the fetch
  handoff and RA_YIELD at 15). Hart 0's runahead loads were dropped for want of an MSHR in 780
  cycles. Before the handoff the same run gave 1.394 (65.7%).
* The cover point for a load of a hart that is not in runahead chosen over a ready load of a
  hart in runahead has no property. Readiness in the memory queue is not on any port of
  jc_iq, and the smt2 hart priority keeps the memory-queue and load-pipe order, because the
  load-pipe counts showed no loss there (see the smt2 target above).
* The kernels' runahead on and off identity is checked only in make ra-full, because those
  runs are too long for make test. On the tree before these runahead cases (the models
  differ only in testbench code that needs its own plusargs), the commit logs of hash-probe,
  list-walk, intkernel, compute and sgemm were identical with runahead on and off.
  onoff-intkernel and onoff-compute still fail and are listed in RA_KNOWN: these
  L1-resident kernels never have a head load that waits 32 cycles on an L1D miss, so no
  entry decision is taken, and the check that runahead was entered fails.
* make ra-full ran to its end on this RTL, with 3 runs at a time on a machine loaded about
  threefold. ra-full-st1 ran 46 cases in 89 runs in 19 minutes 38 seconds: 43 passed and 3
  failed, onoff-intkernel and onoff-compute (listed before) and ra_irq_fill (new, see
  Failing tests). The on and off pairs of rshort seeds 3 to 10, rand seeds 1 to 30,
  hash-probe, list-walk and sgemm passed with identical commit logs (sgemm entered one
  period). The commit logs of onoff-intkernel and onoff-compute were identical too.
  ra_inv_branch_exit_long and ra_bi_reserved_long passed. ra-full-smt2 ran 8 cases in 14
  runs in 4 minutes 15 seconds, and all 8 passed.
* make test-smt-full ran to its end on this RTL, 78 runs with 3 at a time in 75 minutes 3
  seconds, and all 78 passed: the 19 litmus programs at 600 iterations on seeds 2, 3 and 4
  and at the short latency (seed 5), and both contention runs.
* make inject's tag injections check only that the logged line is one the core read, by the
  end of the run. The directed row-17 runs check the exact line. ERR_ADDR names the line of
  the access that found the error, and the line whose dirty data a double tag flip lost is
  not known to the core, so make inject's count of lost bytes looks at the logged line, which
  is the lost line only when the access was to that line. In the written-back kind the flipped bytes are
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
* The write-back and read order of jc_biu is proved only to a depth of 14 cycles (make
  formal, formal-jc_biu), with no back-invalidate, APB access, I/O access or error event, and
  with an L2 that answers a write only while every accepted write has all its W beats. The
  whole unit did not close by induction in the time tried. The concurrent form of the
  property runs without these limits in the jc_biu and jc_dc benches and at the top.
* The snapshot cap assertion (jc_smt_snap_checker) has run only in make test-core, where no
  cap is set, so its cover point c_snap_at_cap was not hit. make test-smt-isolation, whose
  iso-caps runs set small caps, has not been run with it. In the same make test-core runs
  jc_rob's PMP write and satp change cover points were hit 62 and 12 times.
* The proof of jc_rob's commit order covers the choice within each hart's head row. The
  order of rows across cycles is checked only by the commit model of the top-level runs.
* The proof of jc_lsu's store queue lets dispatch allocate four of the 24 entries, because
  the induction at the full size did not finish in the time tried. The concurrent form of its
  properties runs at the full size in the jc_lsu bench and at the top.
* The Murphi models leave out data values beyond three ages, beats, backpressure, I/O,
  AMOs, ECC and runahead, and two planted faults (a response sent before the L1I fill, and
  replacement that ignores a reservation) were not found by them. See the protocol models
  document.
* Line and branch coverage is 98.1% of lines and 95.8% of branches against the 90% target,
  from the 328 top-level runs of make test merged by the coverage step of bash .ci/run on this
  tree. Of the 126 cover points of the verification plan, 119 are hit. The groups below 95%
  and the larger groups of unhit lines are these. The figures are from that run. What is not
  covered was read from the merged data of an earlier run and not read again, and since
  then atomic_bus_err of make test-bus-errs makes a bus error on LR and AMO fills.

  .. list-table::
     :header-rows: 1

     * - Unit
       - Lines
       - Branches
       - What is not covered
     * - rtl/common
       - 29.2%
       - 49.5%
       - Shapes of the RAM wrappers that the core does not instantiate, and the FIFO's
         flush, which no instance drives.
     * - jc_dc
       - 96.3%
       - 91.5%
       - The SECDED layout functions (evaluated at elaboration, never at run time), the
         locked path's answer to a bus error on the fill of an LR, SC or AMO (no run makes
         one), double-bit errors met by a store drain or a scrub in the main pipe, and a few
         MSHR arms.
     * - jc_biu
       - 98.8%
       - 92.4%
       - APB writes of the high word of a 64-bit register and of per-hart cap registers that
         no run writes, and an ID holding two reads that pops one and pushes a third in the
         same cycle.
     * - jc_ex
       - 93.4%
       - 97.6%
       - The multiplier's constant functions, evaluated at elaboration.

  The cover points that no run of make test hits are listed in COVER_KNOWN of the make
  include of the sign-off targets, so that the coverage step reports them and does not fail
  on them:

  * cp_ra_useless_eighth has no property (see above).
  * cp_br_resolve_after_exit cannot be hit (see above).
  * cp_bi_wb_pending: no test sends a back-invalidate of a line whose write-back waits for
    its B response. The back-invalidate source used to clear the flags of cp_bi_mshr,
    cp_bi_dirty and cp_bi_wb_pending in the edge that set them. That testbench fault is
    fixed, and the first two are now hit.
  * cp_rst_first_axi cannot be hit. In the first cycle after reset the core has no request
    (its first read follows a few cycles later, jc_core interface, Reset) and the L2 owes no
    response.
  * cp_rst_first_bi: the core keeps bi_req_ready_o low in the first cycle after reset, which
    the interface (Reset) allows.
  * cp_parity_tlb: the short inject run of make test arms L1D and L1I errors only. make
    inject SEED=7 arms the TLBs but is not part of make test.
  * cp_bus_err_pf: ra_pf_bus_err of make test-ra makes runahead prefetches meet SLVERR, but
    BUS_PF raises no interrupt and that run does not poll ERR_LOG, from which the
    testbench takes the point.
  * cp_apb_slverr: no top-level run reads or writes an unmapped APB address. The jc_biu unit
    bench checks PSLVERR on unmapped addresses.
  * No run takes a bus error on the fill of an SC, which the core never reads for an SC
    (see Weaknesses found). make test-bus-errs takes them on LR and AMO fills
    (cp_bus_err_atomic for the AMOs).
* The runs of make test-bi-progress measure an AMO, an LR/SC loop, a fetch and a walk at an
  I/O store after a FENCE that follows them, not at their commit, so a read of the line
  between the two would count against the access. The program's later loads of the line
  depend on the mark read back over I/O, so they cannot add such a read. The RVWMO checker
  leaves the L2 agent's writes unordered against the harts' stores, which makes it weaker
  and never stricter. Bytes 5 to 7 of a version word stay the same over many versions, so
  the checker takes them as of ambiguous source. Bytes 0 to 4 name the version.
* Of the four deliberate faults planted in copies of jc_ra (make planted-ra, see the
  verification plan, Planted runahead faults), P4, an overlap filter that never blocks, is not
  caught by the runs of make test-ra. No run reaches a decision on an MSHR that carries an
  overlap mark, the cause of the ra_overlap failure above, so a_ra_overlap_blocks never
  judges a decision. The wrong block and both wrong entries were caught.
* A run stopped by the testbench's cycle watchdog prints no commit-slot or grant tables,
  because the watchdog stops before the final blocks.
* The memory cover, back-invalidate wait, drain cover, runahead stop, sleeping-hart cover
  and wake share checkers each instantiate their own open-read tracker, so every top-level
  run keeps the same per-ARID queues five times, or six when the wake share checker is armed.
  One shared tracker was not built, because the cost is small. It was measured on Verilator
  with two models of this tree, one as is and one whose trackers each repeat their queue and
  line-count work on five more copies, run at once in pairs, three pairs per run. The summed
  CPU time rose by 0.6% for the rand5+listwalk pair of make test-core-smt2 (208.3 s against
  209.5 s) and by 2.1% for bi_traffic.plain.seed1 of make test-core-directed (232.4 s
  against 237.3 s), within the spread of single pairs (up to 6.6%). Sharing would remove at
  most a fifth of that added work, so less than 0.5% of a run. In a sampled profile of the
  rand5+listwalk run, all queue, associative array and allocator code of the whole testbench
  took 1.4% of the time. These were measured by hand, not by a make target. The sleep walk
  checker uses the tracker too. The wake edge checker keeps an open-read list of its own by
  ARID, with fields per read that the tracker lacks (open at the wake, of the flood or own
  region, behind an older read), although it could read the tracker's queues and keep only
  those fields beside them. Its list works only in the seven runs that arm it.
* make test runs the first seeds of the top-level lists. make test-full runs every seed and
  pair, make test-bi-progress-full, make ra-full and make test-smt-full. make test-full as a
  whole was not run on this RTL, and neither were its unit tests. Its top-level runs that
  make test leaves out were run on this RTL, each once, with the commands of their make
  recipes and the full lists, and the table gives the result. make ra-full and make
  test-smt-full are described above. Each runner's wall time is with 2 or 3 runs at a time
  on a machine loaded two- to fourfold.

  .. list-table::
     :header-rows: 1

     * - Part of make test-full
       - Runs beyond make test
       - Result
       - Wall time
     * - test-core with the full lists
       - sgemm, fpstream and fplist (seeds 15 to 17), rand9 to rand20, randpriv6 to
         randpriv10
       - 20 of 20 passed
       - 4 min 9 s
     * - test-core-fp, st1, with Spike comparison
       - randfp5 to randfp8
       - 4 of 4 passed, and 4 of 4 match Spike
       - 1 min 12 s
     * - test-core-fp, smt2 pairs
       - randfp3+listwalk, sgemm+randfp4, fp_fma_rate+compute, hashprobe+randfp5,
         fpstream+randfp6
       - 5 of 5 passed
       - 3 min 43 s
     * - make test-bi-progress-full
       - fill_d8_11
       - 1 of 1 passed
       - 2 min 10 s
     * - make ra-full
       - 54 cases in 103 runs
       - 51 passed, 3 failed: onoff-intkernel and onoff-compute (listed), ra_irq_fill
         (new, listed)
       - 23 min 53 s
     * - make test-smt-full
       - 78 runs
       - 78 of 78 passed
       - 75 min 3 s

