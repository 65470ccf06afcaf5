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

A program declares the memory it shares with the other hart by two symbols, jc_shared and
jc_shared_end, and the ELF loader registers that range with the reference model. Every
load of either hart in a shared range is judged by the checker before the model takes its
value from the trace, and every other field of the slot is still compared. A load of
data that the other hart wrote outside every shared range fails the run, because nothing
could judge it.

The checker follows the RISC-V unprivileged specification, chapter "RVWMO Memory
Consistency Model". Every access to shared data is a node of a graph whose edges are
orders of the global memory order:

* preserved program order from FENCE (its predecessor and successor sets, FENCE.TSO as
  two fences), from AMOs and LRs with aq, from AMOs and SCs with rl, between two RCsc
  atomics and from an LR to its SC, over the last 64 shared accesses of the hart,
* reads-from between the harts,
* coherence per byte: each hart's own stores in program order, a store after every store
  its hart has read or written (CoRW, CoWW), a store after every store any hart read from
  the L1D before the store committed, because a store is written to the L1D after its
  commit (jc_core interface, commit trace), and the final value after the flush naming the
  last store,
* from-reads, from a load to every store after its source in coherence.

The store that an AMO or a successful SC writes follows its source at once, so a store of
the other hart can never come between them, and a second atomic store that read the same
source is refused. A byte value is accepted when a committed store of that value, or the
initial value, can be the source without closing a cycle, and no older source than the
hart has already seen (CoRR, CoWR). When several stores of one value could be the source,
the load is accepted and adds no reads-from or coherence edge, so the checker never
rejects a legal execution on a guess. A load value must also be the sign or zero extension
of its bytes. FP loads are judged in the same way: FLD and C.FLD read 8 bytes, and FLW reads
4 bytes whose value in the register must be NaN-boxed. The search for a cycle stops after four million visits and then fails the
run, so an undecided load is never accepted.

The L2 model's writes into a line it took back are agent writes. Each one follows the
agent's earlier writes of the byte in coherence, and its order against the harts' stores is
left to the loads that read it. Once the testbench accepts agent writes (+bi_fill_line), the
checker also judges the shared loads of st1.

The checker cannot see when a plain store reaches the L1D, so the model ends the other
hart's reservation only on an AMO or SC of that hart. An SC that succeeds although a plain
store of the other hart was written between its LR and itself is found only when
coherence edges already place that store there. Syntactic dependencies (address, data
and control) are not part of the preserved program order it builds, which makes it weaker
and never stricter. make test-rvwmo replays 28 hand-made traces through it: 19 forbidden
ones (CoRR, CoWR, CoRW, CoWW, a value never written, a wrong sign extension, an FLW value
that is not NaN-boxed, MP, SB, LB and 2+2W with fences, MP with fences and an FLD, MP with
release and acquire, two AMOs reading one value, an SC after the other hart's AMO, an AMO
older than its hart's view, a newer agent write read before an older one, a value the agent
never wrote) that it must refuse, and 9 allowed ones, two of them with FLW and FLD and one
with agent writes, that it must accept.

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
       1 to 8 and the random S- and U-mode programs of seeds 1 to 5, at a 100-cycle miss
       latency with random backpressure on every channel, out-of-order responses and
       random back-invalidates, and two resets in traffic. make test-full adds the FP
       kernels, which make test runs in make test-core-fp, random seeds 9 to 20 and S- and
       U-mode seeds 6 to 10.
   * - make test-core-directed
     - st1
     - Each directed program below at seed 1 with the L2 model's default latencies, all
       but the two longest (alu_corners and bi_traffic) at seed 2 with a 30-cycle miss
       and a 4-cycle hit, and the interrupt, reset and injection variants, 30 runs in
       all. The commit logs of the seed-1 runs without interrupts, bus errors or resets
       are also compared with Spike.
   * - make test-core-smt2
     - smt2
     - Thirteen pairs with one program per hart and the traffic of test-core. Every team
       program runs once, random programs run against each other and beside kernels,
       hash-probe runs beside compute, and three pairs of random programs share a
       256-byte region with loads, stores, AMOs, LR/SC and fences.
   * - make test-core-fp
     - st1 and smt2
     - The directed FP programs, the FP kernels, fp_priv, fp_io and the random F and D
       programs of seeds 1 to 4 on st1 with the traffic of test-core, each commit log but
       those of fp_irq, fp_fma_rate and fp_io also compared with Spike, and six smt2 runs:
       five pairs of FP programs beside each other, beside random FP programs and beside
       integer kernels, and litmus_fp. make test-full runs seeds 1 to 8 and ten pairs. It
       prints the cycles of fp_fma_rate's dependent chain and independent stream of 256 FMAs
       each.
   * - make test-mem
     - st1
     - The design-review rows 5 and 14 to 18, the directed error programs, bus errors on PTE
       reads, I/O loads, I/O stores, write-backs and the fill of a committed store, a
       poisoned word and an I/O load reached in runahead, more back-invalidates offered than
       the core takes, and mmu_pages, each with the options of the L2 model that its case
       needs (see `Memory system and MMU programs`_).
   * - make test-mem-refmodel
     - none
     - The reference model against Spike on the memory and MMU programs that Spike can run, and
       bus_err_walk on Spike with its error window unmapped.
   * - make test-mem-smt2
     - smt2
     - mmu_thrash on both harts. Its coverage joins make coverage.
   * - make test-bi-progress
     - st1 and smt2
     - Back-invalidates that meet a filled line or a waiting access: the load-order loop at
       two ranges of the back-invalidate delay on st1 and one on smt2, and the five accesses
       to a line taken back after each read and the store's FENCE order on both models (see
       `Back-invalidates that meet a fill or a waiting access`_).
   * - make test-fence-order
     - st1 and smt2
     - A store to a cold line, an ordering instruction and an I/O store, with the line taken
       back after each read and with a slow read of it (see `Store order before an I/O
       write`_), five smt2 runs of one hart's fences and interrupts beside the other
       hart's slow store fills (see `Fence isolation between harts`_) and three of its
       fences beside the other hart's store misses in every MSHR (see `Fences beside a
       full set of MSHRs`_).
   * - make test-fence-hold
     - smt2
     - One hart's fence latency while the other hart's store waits for a slow line (see
       `Fences of one hart beside the other hart's stores`_).
   * - make test-drain-share
     - st1 and smt2
     - Store, AMO and LR/SC bounds, progress of both harts, runahead filters and the prefetch
       cap beside store misses that hold many MSHRs, st1 store misses with fences and LR/SC
       (see `Drains of both harts beside store misses`_), and sleeps of a few cycles beside
       the other hart's misses (see `Short sleeps and wakes`_).
   * - make test-inject
     - st1
     - Four injection kinds of make inject on seed 1 (see `Error cases`_).
   * - make test-ra, make test-ra-smt2
     - st1, smt2
     - The runahead invariants and corner cases below, at a 300-cycle miss latency and a
       14-cycle L2 hit with no backpressure. make ra-full runs the longer lists (see
       `Runahead runs`_).
   * - make test-smt-litmus
     - smt2
     - The litmus programs below, 40 iterations each, with the traffic of test-core.
   * - make test-smt-contention
     - smt2
     - The contention program at the traffic of test-core and at a 20-cycle miss without
       backpressure.
   * - make test-smt-isolation
     - smt2
     - The isolation runs below.
   * - make test-faults
     - st1 and smt2
     - The fault cases below: loads whose line read fails while runahead is enabled,
       translated bursts with random back-invalidates, walks that read a poisoned or a
       corrected PTE, the line that POISON_TRAP names for a poisoned word under
       translation, after a poisoned walk of its page and after two poisoned walks of
       one hart or of both harts, and resets between clock edges while an APB read ends with
       err_irq_o high, 20 cases in 25 runs on st1 and 21 cases in 26 runs on smt2.
   * - make test-bus-errs
     - st1 and smt2
     - The bus error and error log cases below: younger loads and blocking loads whose line
       read fails while runahead is enabled, loads behind a fence, LR, SC and AMOs whose fill
       fails, and poisoned loads under Sv39, 19 cases on st1 and 13 on smt2 in 56 runs.
   * - make test-tb
     - none
     - Self-test of the testbench models and port checkers, with one planted protocol
       fault per checker that must be caught.

Each of these targets keeps a list of known failures (CORE_KNOWN, CD_KNOWN, SMT2_KNOWN,
FP_CORE_KNOWN with FP_SMT2_KNOWN, SMT_KNOWN, MEM_KNOWN, MEM_SMT2_KNOWN, FAULTS_KNOWN,
BUSERR_KNOWN, BIP_KNOWN with BIP_SMT2_KNOWN, FO_KNOWN with FO_SMT2_KNOWN, FISO_KNOWN, and DS_KNOWN
with DS_SMT2_KNOWN). A listed run is still run and
reported, but does not fail the target. Every entry names its fault in a comment and in the
known issues.

Two-hart programs
-----------------

Both harts run the same source, built for each hart's boot address, on a shared region at
0x8200_0000. A litmus program runs its pattern for many iterations. The harts meet at a
barrier (an AMOADD with aq and rl and a spin), each waits 0 to 63 rounds drawn from a
generator of its own, and both run the pattern with values tagged by the iteration, so
every store writes a value of its own. Hart 1 publishes its results, and after a second
barrier hart 0 reads them and the final values, counts the outcome in jc_counts and fails
with code 0x200 plus the outcome if the outcome is outside the set allowed by RVWMO,
which each program states. The testbench prints the counts as ``tb: hart 0 counts``.
Each pattern is built without ordering (o0), with fences (o1) and with acquire and
release atomics (o2).

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - Program
     - Pattern and outcome bits
     - Forbidden with o1 and o2
   * - litmus_mp
     - Hart 0 writes x then y, hart 1 reads y then x. Bit 0: new y, bit 1: new x.
     - 1 (new y, old x). o1: FENCE w,w and FENCE r,r. o2: AMOSWAP.rl and LR.aq.
   * - litmus_sb
     - Each hart writes its location and reads the other's. Bit 0: hart 0 read new y,
       bit 1: hart 1 read new x.
     - 0 (both old). o1: FENCE rw,rw. o2: AMOSWAP.aqrl and LR.aqrl.
   * - litmus_lb
     - Each hart reads the other's location and writes its own. Bit 0: hart 0 read new
       x, bit 1: hart 1 read new y.
     - 3 (both new). o1: FENCE r,w. o2: LR.aq.
   * - litmus_s
     - Hart 0 writes x then y, hart 1 reads y then writes x. Bit 0: new y, bit 1: x ends
       with hart 0's value.
     - 3. o1: FENCE w,w and FENCE r,w. o2: AMOSWAP.rl and LR.aq.
   * - litmus_r
     - Hart 0 writes x then y, hart 1 writes y then reads x. Bit 0: y ends with hart 1's
       value, bit 1: new x.
     - 1. o1: FENCE w,w and FENCE w,r. o2: AMOSWAP.rl, then AMOSWAP.aqrl and LR.aqrl.
   * - litmus_2p2w
     - Hart 0 writes x then y, hart 1 writes y then x. Bit 0: x ends with hart 0's
       value, bit 1: y ends with hart 1's value.
     - 3. o1: FENCE w,w. o2: AMOSWAP.rl for the second store.
   * - litmus_corr
     - Hart 0 writes x twice, hart 1 reads it twice. Each read is 0 (older), 1 or 2, and
       the outcome is the first plus three times the second.
     - 1, 2 and 5 (the second read older than the first), with no ordering.
   * - litmus_fp (o1 only)
     - Hart 0 writes x with FSD, then y, hart 1 reads y, then x with FLD and with FLW. Bit
       0: new y, bit 1: FLD read new x, bit 2: FLW read the new low word of x. Run by make
       test-core-fp on smt2, so that the RVWMO checker judges FP loads (cp_rvwmo_fp_load).
     - 1, 2, 3 and 5 (new y with an old x, or FLD new and the younger FLW old). FENCE w,w
       and FENCE r,r.

smt_contention runs these phases on both harts, with hart 0's counts of SC failures,
broken reservations, failed SCs after the other hart's SC, and old and new values seen
in jc_counts:

* 120 AMOADDs each to one counter, which must end at exactly 240,
* 120 LR/SC increments each to a second counter, which must end at exactly 240,
* 24 rounds in which hart 1 stores to the word, or in odd rounds to another word of the
  line, that hart 0 holds reserved, after which hart 0's SC must fail,
* 24 rounds in which hart 1 takes the line with its own LR and SC while hart 0 holds a
  reservation, after which hart 0's SC must fail if hart 1's succeeded,
* 48 rounds in which hart 0 loads a line that nothing has touched, twice, while hart 1
  stores to it after a random delay, so the store can meet the load's miss. The second
  load must not be older than the first, and after a barrier the new value must show.

smt_isolate holds one program per kind. The smt checker bound inside jc_core checks
that no hart grows a resource past its cap (ROB rows, the four issue queues, LQ and SQ)
once the cap has been stable for four cycles, except by one group from holding none as
the jc_ren document allows (a store, AMO, LR or SC takes two memory queue entries), and
that no hart commits more than its commit cap in a cycle. A second checker,
jc_smt_snap_checker, reads each hart's snapshot count inside jc_ren and checks the snapshot
caps by the same rule, a group taking at most two snapshots. The smt checker also checks that a hart in WFI holds
no ROB row, queue entry or LQ entry two cycles after it sleeps and takes no SQ entry
(unless +no_wfi_hold_check), and that with +commit_gap_max no hart goes longer without a
commit outside WFI. At the end it prints the cycles at a small cap, the interrupts,
flushes, longest commit gap, WFI cycles and wakes of each hart.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Run
     - Stimulus
     - Check
   * - iso-flood-rand, iso-rand-flood
     - One hart traps and flushes on almost every iteration (ECALL, EBREAK, illegal
       instruction, misaligned load, a random branch, FENCE.I, SFENCE.VMA) for 300
       rounds, beside a random program on the other hart.
     - Every commit of both harts against the model, and no gap of more than 1,000
       cycles between the other hart's commits.
   * - iso-caps-min0, iso-caps-min1, iso-caps-minall, iso-caps-max
     - CAP_A, CAP_B and CAP_C written after reset: one hart at 1 and the other at its
       whole structures, both at 1, and both at their structure sizes or above them,
       beside random programs and, in the last, a trap flood.
     - The cap assertions, and both programs complete against the model.
   * - iso-irq-both
     - The timer of both harts rises in one cycle every 1,500 cycles, and each hart
       counts 12 interrupts.
     - Every interrupt slot against the model.
   * - iso-wfi-runahead, iso-wfi-wake
     - Hart 0 waits in WFI for ten timer pulses while hart 1 loads 1,200 lines that
       nothing has touched at a 300-cycle miss latency, entering runahead with its
       filters off (RA_CTRL of 1).
     - The WFI assertion (iso-wfi-wake leaves it out with +no_wfi_hold_check), every
       commit against the model, and the count of wakes while hart 1 ran ahead.
   * - iso-sv39
     - Both harts run S and U mode under Sv39 with their own satp and ASID (1 and 2), map
       one virtual window to pages of their own, and every fourth round remap it and fence
       it by SFENCE.VMA with each operand form.
     - Each hart always sees its own page, checked by the program and the model.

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
   * - fp_irq
     - FP work under every rounding mode while MTIP, MSIP and MEIP pulse, with a handler
       that counts in an FP register.
     - The same results and flags as without interrupts, each interrupt slot accepted by
       the model.
   * - fp_fma_rate
     - A dependent chain and an independent stream of 256 FMADD.D each.
     - Their cycle counts, printed by make test-core-fp, and the trace.
   * - fp_priv
     - Under Sv39, FP arithmetic, FLD, FSD, FLW, FSW and FMADD.S in S mode through a
       gigapage and a 4 KiB page, and in U mode through the user alias, with fflags read
       in both modes, sstatus.SD after FP writes, and an FLD and an FSW in U mode to a
       supervisor page (causes 13 and 15).
     - Values, flags, causes and tval, and the trace against the model and Spike.
       cp_fp_s_sv39 and cp_fp_u_sv39.
   * - fp_io
     - FSD, FSW, FLD, FLW, C.FSD and C.FLD to I/O registers that keep their value, with
       integer loads of the same words, and an FP result sent out and read back.
     - Each I/O read's value against the FP register (FLW NaN-boxed) by the trace monitor,
       the values in the program, and the trace. cp_fp_io_load and cp_fp_io_store.

The port checkers run in every run. They cover the SVA items of the specification: the
AXI4, APB3 and back-invalidate protocol and reset rules, the commit-trace sanity checks
of the testbench document, and the physical register check bound in jc_ren (every
register free or owned by exactly one hart, 192 and 128 in all).

Memory system and MMU programs
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Test
     - Stimulus
     - Check
   * - bus_err_write
     - An I/O store and a write-back into write error windows, run twice with SLVERR and
       DECERR swapped between them.
     - The program goes on, err_irq rises twice and is cleared each time, and ERR_LOG names
       BUS_IO_ST with the store's address and BUS_WB with the line's.
   * - bus_err_walk
     - Under Sv39 in S mode, a load, a store, an AMO and a fetch whose walks read a PTE in a
       read error window, run with SLVERR and with DECERR.
     - Causes 5, 7, 7 and 1 with the virtual address in tval, which the reference model
       accepts only where a PTE read of the walk lies in the window, and BUS_FAULT with the PTE's
       line. Spike reaches the same traps with the window unmapped.
   * - mmu_pages
     - 48 pages in 24 level-0 tables read three times, Svade faults for loads, stores, AMOs
       and fetches in S and U mode and under MPRV with MPP of S and U, a global and a private
       page across two ASIDs, and SFENCE.VMA after a PTE store with each operand form.
     - The trace against the reference model and Spike. More DTLB results of WAIT than PTE
       reads, so the L2 TLB served misses without a walk, and cycles in which both walkers
       read (MMU monitor).
   * - mmu_thrash
     - Each hart of smt2 reads 40 pages in 20 level-0 tables eight times, 80 pages against
       the 32 DTLB entries, with independent loads.
     - No hang and every value right. Cycles in which the two walkers read for different
       harts.
   * - bus_err_io
     - I/O loads of 8, 4, 2 and 1 bytes, an FLD and an FLW, one behind a miss, into an I/O
       window whose reads fail, and a committed store whose line read fails, run with
       SLVERR on the I/O window and DECERR on the line and then swapped.
     - Cause 5 with the address in tval and the destination unchanged for each I/O load,
       BUS_FAULT with the I/O address, the I/O read's error response by the trace monitor.
       For the store, no trap, BUS_ST_FILL with the line, and err_irq raised and cleared.
   * - bi_four
     - bi_traffic with the back-invalidate source allowed six open requests at 150 per
       thousand cycles, and an APB write of MSHR_OCC 3,000 cycles after reset.
     - The port checkers, which fail more than four accepted requests, and the checks of
       bi_traffic. cp_bi_four (a fifth request held off) and cp_apb_write_vs_inc.
   * - inj_l1d_data_clean
     - A double flip in word 0 of a load's fill, which installs the line clean.
     - REFETCHED with the line, and memory's value for every load (cp_ecc_double_clean).
   * - inj_ra_poison
     - A store poisons word 0 of a dirty line. A load of a 2,000-cycle line blocks the ROB
       head, and a load of the poisoned word that waits for a divide chain is reached in the
       period.
     - No trap and no event in the period, one POISON_TRAP for the one load that took cause
       24, which is the load after the exit. The run fails unless a period pseudo-retired
       past the poisoned load (cp_ra_poison_pseudo_retired, +expect_ra_poison).
   * - ra_io
     - A load of a 2,000-cycle line blocks the ROB head, and an I/O load that waits for a
       divide chain is reached in the period, twice.
     - No I/O read in the period (runahead checker), one read for each committed I/O load
       with its value (trace monitor). The run fails unless a period pseudo-retired past the
       I/O load (cp_ra_io_pseudo_retired, +expect_ra_io).

PMP on fetch, load, store and walk reads (TOR, NA4, NAPOT, a locked entry in M mode and the
lowest matching entry) is run by priv_pmp in make test-core. 2 MiB and 1 GiB pages, a
misaligned gigapage, and Svade loads, LR, stores and SC in S mode are run by priv_sv39 there.

Fault cases
-----------

make test-faults runs these cases through dv/scripts/ra_test.py, at a 300-cycle miss and a
14-cycle L2 hit, with a stall limit of 20,000 cycles without a commit. A case named with
``_smt2`` runs on smt2 with a program on each hart, and the others run on st1.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Test
     - Stimulus
     - Check
   * - ra_bus_err_persist, ra_bus_err_persist_smt2
     - RA_CTRL of 1 (runahead on, filters off). Two loads in M mode, each of its own line,
       and every read of both lines ends with SLVERR 300 cycles after its address
       handshake.
     - Each load takes cause 5 with its address in tval. The run is repeated with
       RA_CTRL.EN clear and the commit logs must be identical. At most one period ends at
       each blocking load (+ra_block_periods_max), and cp_ra_exit_bus_err.
   * - ra_bus_err_once, ra_bus_err_once_smt2
     - Every APB register at its reset value. The same loads, and only the first read of
       each line fails (+axi_slverr_once_lo). A third load reads the first line again.
     - As ra_bus_err_persist, and the third load returns the line's data with no trap.
   * - ra_bus_err_fence, ra_bus_err_fence_smt2
     - RA_CTRL of 1. The loads of ra_bus_err_once, each behind a FENCE RW,RW, whose commit
       flush kills the load after its read was sent. The load fetched again reads the line a
       second time, which misses the L2 model because a failed read leaves its line out of
       the L2.
     - Each load takes cause 5 with its address in tval, or returns the line's data of a
       second read with no trap. Commit logs identical with RA_CTRL.EN clear, every hart
       enters a period, and at most one period ends at each blocking load.
   * - ra_bus_err_young, ra_bus_err_young_smt2
     - Every APB register at its reset value. A blocking load whose line reads without an
       error after 600 cycles (+axi_lat_lo), then a younger load whose line fails on its
       first read alone, 300 cycles after its handshake, while the hart runs ahead.
     - The younger load takes cause 5 with its address in tval, and a later load of its
       line returns the data with no trap. Commit logs identical with RA_CTRL.EN clear, and
       cp_ra_err_fill_detached.
   * - ra_bus_err_near, ra_bus_err_near_smt2
     - RA_CTRL of 1. 32 blocking loads in a loop, each of its own line, whose first read
       alone fails 300 cycles after its handshake. The testbench clears RA_CTRL.EN of hart
       0 4 to 35 cycles before each fill of hart 0 is due (+ra_disable_fill) and sets it
       again 20 cycles later, so the refetched load meets the failed last beat at every
       distance. Hart 1 reads outside the fixed-latency window.
     - Every load takes cause 5 with its address in tval. Commit logs identical with
       RA_CTRL.EN clear, at most one period ends at each load, the testbench cleared
       RA_CTRL.EN before all 32 fills, and cp_ra_err_fill_after_exit.
   * - sv39_burst, sv39_burst_smt2, sv39_burst_smt2_seed14
     - Each hart in S mode under Sv39 (ASID 3 and 4) with 256 pages of 4 KiB. Three rounds
       of 40 independent loads, 40 stores and 60 accesses alternating 8-byte stores and
       4-byte loads, each to another page and line, then a fence. The level-0 table is
       written by the assembler and the stores use pages whose PTE lines no load reads, so
       their first walks miss the L1D. The addresses of the first 8 stores of a round wait
       for a divide, so younger stores are translated first. Random back-invalidates at 5
       per 1,000 cycles.
     - Every program finishes (no stall of 20,000 cycles), every store of the last round
       reads back, and the trace matches the model. cp_dtlb_no_waiter (the waiter table
       full), cp_two_walks on st1, cp_walks_two_harts and cp_bi_walks_two_harts on smt2.
   * - sv39_store_burst, sv39_store_burst_shift, sv39_store_burst_long, and each on smt2
     - Each hart in S mode under Sv39 (ASID 3 and 4), 1,024 pages of 4 KiB over two level-0
       tables written by the assembler. Six or seven rounds of one loop: 11 to 14 stores to
       lines that no cache holds, which commit at once and drain after their first read, then
       18 (20 in the long variant) independent stores with no load between them, each to a
       page that no TLB holds and whose PTE line no earlier walk read, a fence, a read-back
       of the burst and SFENCE.VMA. The burst takes the SQ entries above the leading stores
       and its youngest stores take the entries they free. The shift and long variants
       start the count of leading stores two and one steps later. First reads take 300
       cycles, later reads 14, and random back-invalidates come at 5 per 1,000 cycles.
     - Every program finishes (no stall of 20,000 cycles), every store reads back, and the
       trace matches the model. cp_wait_refused_parked (a DTLB miss refused a waiter while
       a parked slot pins a DTLB entry).
   * - walk_poison_load, walk_poison_store, walk_poison_fetch, and the load and fetch on
       smt2
     - The leaf PTE of a page is word 0 of a dirty line. The program arms ERR_INJ through
       the mailbox with a double flip in L1D data (bits 9 and 50), and a store of the same
       PTE value takes the flip. Then a load or a store from M mode with MPRV and MPP of S,
       or a fetch in S mode, through that PTE. On smt2 hart 1 touches no data memory.
     - Cause 24 with the virtual address in tval (and in the epc for the fetch), which the
       reference model accepts only at an access whose walk read a PTE for that address, and
       POISON_TRAP logged with the PTE's line. cp_walk_poison_load, cp_walk_poison_store and
       cp_walk_poison_fetch.
   * - walk_single
     - As walk_poison_load with a single flip (bit 9).
     - No trap, the load returns the page's data, CORRECTED logged with the PTE's line
       (cp_ecc_single).
   * - poison_line_va, poison_line_va_smt2
     - A page at virtual address 0xC000_0000 maps through two tables to a data page at
       another physical page. Word 0 of the data page is poisoned with a double flip in its
       dirty line. From M mode with MPRV and MPP of S, a load, an LR and an AMO of the word,
       each after the log has been read.
     - Each takes cause 24 with the virtual address in tval, and every POISON_TRAP names the
       data page's physical line, never the virtual one.
   * - poison_line_walk, poison_line_walk_smt2
     - The data page is mapped at its own address through two tables, and both word 0 of
       the data page and its leaf PTE are poisoned. A load from M mode with MPRV and MPP of
       S takes cause 24 in the walk. Then, with no fence and no other walk, a load of the
       word from M mode without translation, so its tval lies in the page of the poisoned
       walk.
     - Both loads take cause 24 with the page's address in tval. POISON_TRAP names the PTE's
       line for the walk and the data line for the second load.
   * - walk_poison_two, walk_poison_two_swap, walk_poison_two_fetch,
       walk_poison_two_store, and each on smt2
     - Sv39 with the leaf PTEs of 0x8900_0000 and 0x8920_0000 at 0x8f00_2000 and
       0x8f00_3000, each poisoned with a double flip in its dirty line (bits 9 and 50, then
       10 and 50). From M mode with MPRV and MPP of S, two back-to-back loads at offset 0x18
       of the two pages, the first at 0x8900_0000 (0x8920_0000 in the swap variant). The
       store variant stores instead of the second load. In the fetch variant a load at
       offset 0x18 of 0x8900_0000 is the last word of an S-mode code page at 0x891f_f000, so
       the fetch runs on into 0x8920_0000. The handler waits until the log has been read and
       steps over each access. On smt2 hart 1 touches no data memory.
     - Both accesses take cause 24 in order, each with its own virtual address in tval and
       its own PC in the epc. The first POISON_TRAP logged names the PTE line of the first
       load's walk and the second that of the second access (ordered mailbox expectations).
       cp_walk_poison_two.
   * - walk_poison_harts_smt2, walk_poison_harts_rev_smt2
     - Each hart maps 0x8900_0000 (hart 0) or 0x8920_0000 (hart 1) through its own tables,
       with its leaf PTE at 0x8f00_2000 or 0x8f10_2000, and poisons it with a double flip in
       its dirty line, hart 0 first, while the other hart reads only I/O. With runahead off,
       the slow hart (hart 0, hart 1 in the rev variant) loads a line that the L2 answers
       after 1,500 cycles and then, from M mode with MPRV and MPP of S, loads at offset 0x18
       of its page. The other hart waits for the slow hart's I/O flag and about 200 cycles,
       then makes the same load of its own page. The handler waits until the log has been read.
     - Each load takes cause 24 with its own virtual address in tval and its own PC in the
       epc. Each hart's POISON_TRAP is logged, with the hart in ERR_LOG.HART and the hart's
       own PTE line in ERR_ADDR (mailbox expectations ordered per hart). The two traps commit
       hundreds of cycles apart (890 and 607 cycles at seeds 35 and 36) and the testbench
       takes each event out of the log within about 30 cycles, so the log must capture each
       of them. cp_walk_poison_harts_h1 (hart 1's walk
       reads its poisoned PTE while hart 0's trap is pending), cp_walk_poison_harts_h0 in the
       rev variant.
   * - reset_hold, reset_hold_smt2
     - An I/O store into a write error window raises err_irq_o. While it is high, an APB
       read of ERR_STATUS reaches its access phase, and in a cycle in which PREADY is high
       rst_ni falls 2, 5 or 8 time units (of a 10-unit clock period) after the rising edge.
       Three such resets a run, at the three offsets in an order set by the seed, with the
       program loaded again after each.
     - PREADY, PSLVERR, PRDATA and err_irq_o sampled 1 unit after the fall and 1 unit before
       the next rising edge equal their values before the fall, and 1 unit after that edge
       show their reset values. The read stays open through reset and completes with
       ERR_STATUS's reset value within 9 cycles after reset, and the first AXI read after
       reset finds ARREADY high in the cycle it is offered. cp_reset_hold_apb_irq.

Bus error and error log cases
-----------------------------

make test-bus-errs runs these cases through dv/scripts/ra_test.py on st1 and again on smt2
(names ending in ``_smt2``), where each hart runs the program on lines of its own, at a
300-cycle miss and a 14-cycle L2 hit unless the row says otherwise. Every run is checked
commit by commit against the reference model, and each program checks the cause, epc and
tval of every trap it expects. A case marked on/off runs again with RA_CTRL.EN clear, and the
two commit logs must be identical up to the store to tohost (jc_core interface, Runahead seen
from outside). The L2 model's windows are 64 KiB per hart: lines whose first read alone fails
with SLVERR (one-shot), lines whose every read fails with DECERR or with SLVERR, and a slow
region whose reads take +axi_lat cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Test
     - Stimulus
     - Check
   * - ra_err_younger_before, ra_err_younger_during, ra_err_younger_after
     - RA_CTRL of 1. Six groups of a load that blocks the head on a slow line and two younger
       independent loads that miss at once, one on a one-shot line and one on a DECERR line.
       The failed reads end before the entry decision (16-cycle miss, slow line 500
       cycles), in the period (150 and 500) or after the exit (500 and 200).
     - Both younger loads of every group take cause 5 with their address in tval, the
       blocking load returns its data, and later loads of the one-shot lines trap no more.
       On/off.
   * - ra_err_younger_persist_before, ra_err_younger_persist_during,
       ra_err_younger_persist_after, and during on smt2
     - As ra_err_younger, with the first younger load on an SLVERR line that fails on every
       read.
     - As ra_err_younger without the later loads. cp_ra_err_fill_before_entry and
       cp_ra_err_fill_in_period.
   * - ra_err_sweep_40, ra_err_sweep_120, ra_err_sweep_400, ra_err_sweep_disable
     - RA_CTRL of 1. Ten loads, each on a slow one-shot line behind 0 to 24 divides, so the
       error response meets the load before it reaches the head, at the entry decision and
       in the period. The slow reads take 40, 120 or 400 cycles. In ra_err_sweep_disable they
       take 3,000 cycles and the testbench clears RA_CTRL.EN of hart 0 in six periods and
       sets it 100 cycles later, so those periods end on the disable.
     - Every load takes cause 5 with its address in tval and keeps its old register value,
       and each line then reads without an error. On/off, at most one period ends at each
       load. cp_ra_exit_bus_err (120 and 400 on st1), cp_ra_exit_disable.
   * - ra_err_disable_near_58, ra_err_disable_near_62, ra_err_disable_near_66,
       ra_err_disable_near_70 (st1)
     - As ra_err_sweep, with the slow reads taking 58 to 70 cycles and RA_CTRL.EN of hart 0
       cleared once in a period and set again 20 cycles later. The first load's fill fails
       around the exit on the disable and the refetch of the load.
     - As ra_err_sweep.
   * - ra_err_fence
     - RA_CTRL of 1. Four steps of a store to a cold line, FENCE RW,RW, and a load of a
       one-shot line, which misses after the fence has waited for the store's fill. A load
       that the fence's flush killed after its read was sent is fetched again and reads the
       line a second time, at the miss latency.
     - Each load takes cause 5 with its address in tval, or returns the line's data of the
       second read with no trap, and the store reads back. On/off, every hart enters a
       period, and at most one period ends at each blocking load.
   * - atomic_bus_err
     - Every register at its reset value. LR.D, SC.D without a reservation, SC.D after an
       LR of another line, AMOADD.D and AMOSWAP.W on one-shot lines, each retried, then LR,
       SC and AMOs on SLVERR and DECERR lines, the last one retried.
     - LR takes cause 5 and AMOs take cause 7 with the address in tval and no register or
       memory written (jc_core interface, Bus errors). An SC without a reservation fails, with
       no trap or with cause 7, because the interface leaves open whether it reads its line.
       After a one-shot fault LR and SC succeed and the AMO writes once. cp_bus_err_atomic.
   * - errlog_va, errlog_pte_sfence, errlog_pte_rewalk
     - Sv39 in S mode, a load of virtual page 0xC0005000, which maps another physical page.
       The program arms a double flip in L1D data through the mailbox and a store of the
       loaded word takes it. In the pte variants the leaf PTE of that page took a double
       flip first, so the first load's walk takes cause 24, and the handler rewrites the PTE
       whole, with SFENCE.VMA or (rewalk) with a fence and a wait, so the next load walks
       again. On smt2 hart 1 touches no data memory.
     - Each load takes cause 24 with its virtual address in tval. POISON_TRAP is logged with
       the physical line of the data word (mailbox expectation, jc_core interface, Core
       registers), and in the pte variants first with the PTE's line. The +poison_ok check
       fails a POISON_TRAP at a line that no load or walk took. cp_poison_trap_translated,
       cp_poison_data_after_walk.

Back-invalidates that meet a fill or a waiting access
-----------------------------------------------------

make test-bi-progress runs these programs (bi_fill_order.S and bi_progress.S in
dv/tests/cases) on st1 and on smt2, where each hart runs its own copy on a line of its own.
The L2 model takes the line back on its own (+bi_fill_line, +bi_read_line, see the testbench
document), with random back-invalidates off.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Test
     - Stimulus
     - Check
   * - fill_d1_12, fill_d8_11, fill_d1_96
     - 1,500 iterations of a loop over one line: an older load of a word whose address waits
       for two divides, and a younger load of the same word with an early address, for two
       words. The L2 answers in 10 to 30 cycles and takes the line back a random 1 to 12, 8
       to 11 or 1 to 96 cycles after each fill ends. At each response it writes a new version
       into every word of the line, in memory and through the reference model's agent writes.
       fill_d1_12 also runs on smt2. fill_d8_11 runs in make test-bi-progress-full, a target
       of make test-full.
     - The RVWMO checker judges every load of the line against the versions (CoRR), also on
       st1, and the program fails when a load returns an older version than the last load of
       its word. cp_bi_fill_served.
   * - store, amo, lrsc, fetch, walk
     - One access to a cold line: a committed sd, amoadd.d, an lr.d/sc.d retry loop, a call of
       a function at the start of the line, and an S-mode load under Sv39 whose level-0 PTE
       lies in the line. The L2 back-invalidates the line in the cycle after it accepts each
       of its first 40 reads, and answers each read at its usual latency. A FENCE and an I/O
       store to the hart's mark address follow the access.
     - The testbench counts the reads of the line up to the mark's AW, for the store up to
       the first write-back of the line, and fails the run above 2 reads (+bi_read_bound, set
       by BIP_BOUND) or without that point. The reference model
       checks the AMO's old value, the SC's success, the function's return value and the
       loaded value, the program checks them and the AMO's and SC's new values by loads, and
       the final memory check the stored value. cp_bi_store_wait, cp_bi_amo_wait,
       cp_bi_lrsc_wait, cp_bi_l1i_miss and cp_bi_walk_wait.
   * - store_fence
     - The store program, with the count taken at the mark (+bi_read_mark_last).
     - The FENCE orders the store before the mark's I/O write, so no read of the line may be
       open at the mark's AW or follow it, and the count at the mark keeps the bound.

Store order before an I/O write
-------------------------------

make test-fence-order runs fence_order.S (dv/tests/cases) on st1 and on smt2, where each hart
runs its own copy with a line of its own. The program stores a doubleword to a cold line X,
runs one ordering instruction and then writes a word to the hart's mark address in I/O
space. The L2 model judges every write to the mark (+fence_check, see the testbench
document). At the mark's AW handshake it must either count X as held by the core, because a
data read of X was answered and no back-invalidate has released X since, or hold the stored
value in memory. Otherwise an agent that reads X after seeing the mark can get the old
value. The rule comes from the jc_core interface document (Requirements on the L2) and
RVWMO's FENCE w,o.

FENCE.TSO orders only memory reads and writes, and the aq and rl bits order only accesses of
the atomic's own domain, so RVWMO alone does not order the store before the mark in the
tso, amoswap_rl and sc_rl programs. The architecture document (Memory ordering, rule 4) makes
the core wait for its committed stores to drain at each of them and issue no younger memory
operation before they commit, and those runs check that rule.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Test
     - Stimulus
     - Check
   * - w_o_bi, iorw_bi, tso_bi, amoswap_rl_bi, sc_rl_bi
     - sd to X, then FENCE w,o, FENCE iorw,iorw, FENCE.TSO, amoswap.d.rl or an lr.d and
       sc.d.rl loop on another line, then sw to the mark. The L2 back-invalidates X in the
       cycle after it accepts each of its first 40 reads (+bi_read_line) and answers each
       read at its usual latency.
     - The mark check above, and a mark must come. The final memory check judges the
       stored value. cp_fence_mark_held.
   * - w_o_lat, iorw_lat, tso_lat, amoswap_rl_lat, sc_rl_lat
     - The same programs with no back-invalidates, and reads of X answered 1,500 cycles
       after their AR handshake (+axi_lat), so the store's read is open while the ordering
       instruction waits.
     - As above. cp_fence_mark_held.

cp_fence_mark_held counts only the first condition. A mark that passes on the second, after a
back-invalidate took X back with the store written to memory, has no cover point. It shows
in the run's log line (not held, memory holding the store), as in sc_rl_bi on st1.

Fence isolation between harts
-----------------------------

A hart is not disturbed by the other hart. The architecture document (Memory ordering, rules
4 to 6) makes FENCE, SFENCE.VMA, a satp write and FENCE.I wait for the drain of their own
hart's stores only, and the jc_core interface document (Ordering kept by the core) names the
L1D reads of lines that hold a committed store of the fence's own hart. make test-fence-order
runs fence_iso.c (dv/tests/cases) on smt2 for this. Hart 1 stores nothing that misses. In
each round it runs FENCE and FENCE RW,RW, each between a load of hart 0's flag and a load of
the data line that the flag names, FENCE.I over an instruction that it has just written and
then calls, a satp write to one of two roots and SFENCE.VMA after it has moved the root's
gigapage leaf to the other page. After the satp write and the SFENCE.VMA it reads, through
mstatus.MPRV with MPP set to S, a word whose value tells which page is mapped. It times each
fence with two reads of cycle, first for 15 rounds while hart 0 spins on a load (the run with
hart 0 idle), then for 15 rounds while hart 0 stores to 32 lines of two L1D sets (0x30 and
0x31) that hart 1 never uses. It then stores the median and the longest wait of each kind to
the report window, which the testbench prints, and fails with 0x1000 plus bit k when the median
of kind k (0 FENCE, 1 FENCE RW,RW, 2 FENCE.I, 3 SFENCE.VMA, 4 satp write) grew by more than 300
cycles and bit 8 + k when its longest wait did, or with 0x200 plus the kind on a wrong value.
The longest wait catches a fault that delays only a few fences, which the median does not.

The bound comes from what the specification lets one hart cost the other at a fence: the
shared issue slots and L1D banks, and for FENCE.I the write-back of every dirty line of the
L1D, here at most the 16 lines of hart 0's two sets, 80 bus cycles with no backpressure
plus their B responses. None of them grows with hart 0's read latency. 300 cycles is a fifth
of the 1,500-cycle fill, so a fence that waits for most of one of hart 0's fills exceeds it. The interrupt bound adds the interface's 100 cycles (Interrupts) to
that same write-back of a FENCE.I, which holds interrupts off, and stays below the
1,500-cycle fill.

A FENCE.I that held interrupts off for one of hart 0's 1,500-cycle fills would take up most
of hart 1's time in iso_irq_st, so most of its pulses would be taken late or fall first. A
pulse that rises while a FENCE.I writes back the L1D is taken when the write-back ends, and
the FENCE.I then runs again (jc_rob unit document, MRET, WFI and fences). So
cp_fence_iso_irq_fence_i is hit only by a rise in the few cycles between the end of the
write-back and the commit, which is why the run takes 96 pulses.

.. list-table::
   :header-rows: 1
   :widths: 16 46 38

   * - Run
     - Stimulus
     - Check
   * - iso_lat_st
     - Hart 0 stores one doubleword per line in a loop. Reads of its lines take 1,500 cycles
       (+axi_lat), so its MSHRs stay full of store fills. Seed 1.
     - Each of hart 1's five medians grows by at most 300 cycles. The FENCE.I code, the
       translated words and the message-passing data are right. At least 5 fences of each
       kind meet a read of a line that hart 0 stored to (cp_fence_iso_fence,
       cp_fence_iso_fence_rw, cp_fence_iso_fence_i, cp_fence_iso_sfence,
       cp_fence_iso_satp).
   * - iso_lat_mp
     - As iso_lat_st, but each round of hart 0 stores the data line, runs FENCE W,W, FENCE
       RW,RW or FENCE in turn and stores the round to the flag, so hart 0 reaches a fence
       with a store whose read takes 1,500 cycles (design review row 46). Seed 2.
     - As iso_lat_st, and each message passes: the data line that the flag names holds the
       flag's round or a later round of that line.
   * - iso_wb_mp
     - As iso_lat_mp on 18 lines (9 per set) and without hart 1's FENCE.I, with reads of
       the lines at the 100-cycle miss latency and the B of their write-backs held 6,000
       cycles (+axi_b_hold). Nine lines share the eight ways of a set, so a line is mostly
       evicted shortly before hart 0 stores to it again, and the store's read waits behind
       the write-back of its line. Seed 3.
     - The four medians and longest waits of hart 1 grow by at most 300 cycles, and the
       values are right. A read that waits before its AR handshake is not seen at the
       ports, so the cover points are counted but not required.
   * - iso_irq_st
     - As iso_lat_st, with hart 1 running only FENCE.I, 16 back to back in each round, with
       the timer interrupt enabled, until it has taken 96 interrupts beside hart 0's stores
       (FISO_IRQ_PULSES). MTIP of hart 1 rises every 2,347 cycles for 600 cycles. The
       handler waits for its fall and returns 97 cycles later per interrupt taken, modulo
       1,024, so that the rises meet the loop at different points (design review row 47).
       Hart 1 reports its count as soon as it disables the interrupt. Seed 4.
     - Every pulse is taken within 400 cycles of its rise, none falls first, and at least
       one pulse rises during a FENCE.I with a store fill of hart 0 open
       (cp_fence_iso_irq_fence_i). Pulses that rise after the count's report are not
       judged.
   * - iso_lat_idle
     - The control: hart 1 as in iso_lat_st, hart 0 waiting through both phases. Seed 5.
     - As iso_lat_st, without the cover points. It shows that the two phases differ by
       less than the bound when hart 0 stores nothing.

Fences beside a full set of MSHRs
---------------------------------

A fence of one hart must not wait while the other hart's store misses hold every MSHR, since
only the hart's own stores count (jc_core interface, Ordering kept by the core).
make test-fence-order runs fence_mshr.S (dv/tests/cases) on smt2 for this, with every APB
register at its reset value, no back-invalidates and no backpressure. Reads of the 1 MiB
region at 0x8a000000 take 1,500 cycles (+axi_lat) and every other read 10 cycles. Hart 1
first makes a line of its own held with a store and a FENCE. It then runs 24 rounds of an
``sd`` to that line (a hit), the fence under test, 12 ``addi`` and a loop branch, while hart
0 spins on an I/O flag. Hart 1 then sets the flag, and hart 0 stores to 64 cold lines of the
slow region, 4,160 bytes apart (one per L1D set), and exits. Hart 1 reads the count of open
reads of the slow region (+axi_lat_count) until it is 16, so all 16 MSHRs hold hart 0's
store misses, or until eight reads in a row see the same nonzero count, about 200 cycles, so
that a core that keeps MSHRs from a hart does not hang the run. It then runs the 24 rounds
again. It fails with code 3 when its line does not
hold the last value.

The testbench takes the wait of each fence from the trace, as the fence's commit cycle less
that of the hart's previous commit, and sorts it by whether a read of a line that hart 0
stored to was open in any cycle of the wait (see the testbench guide). It takes the wait of
the hart's next commit after each fence the same way, because after a FENCE.I the hart
refetches, and a delay of that fetch falls on the instruction after the FENCE.I. A wait of
that commit in which an instruction read waited behind an older read of its ARID is not
judged, because AXI returns reads of one ID in order and the core may give a fetch the ARID
of one of hart 0's slow reads (jc_core interface, IDs and outstanding requests). The
longest wait with such a read open may exceed the longest without by 50 cycles
(FMSHR_BOUND), and by 150 cycles for FENCE.I (FMSHR_BOUND_FENCE_I), both for the fence and
for the commit after it. Hart 1 holds no store in hart 0's lines, so what
hart 0 can cost its fence is the shared issue slots, L1D banks and drain path, and the
installs of hart 0's fills, which take the banks first, one cycle for each of at most 16
lines, since the 24 rounds take 1,000 to 2,000 cycles and can meet the first 16 fills.
50 cycles covers these, and is under four 10-cycle line reads of four beats. FENCE.I also
writes back every dirty line, so that hart 1's fetches see hart 0's installed stores
(Ordering kept by the core), here up to 16 of hart 0's lines, 64 W beats and their B
responses, so its bound adds 100 cycles. Both are far below one 1,500-cycle fill.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Run
     - Stimulus
     - Check
   * - mshr_fence_rw, mshr_fence_i, mshr_sfence
     - Hart 1's fence is FENCE RW,RW, FENCE.I or SFENCE.VMA. Seeds 6, 7 and 8.
     - At least 24 fences of the kind meet a read of hart 0's lines, at least 24 meet none,
       and the longest wait of the first exceeds that of the second by at most 50 cycles
       (150 for FENCE.I), for the fence and for the commit after it. The wait bounds are
       judged first.

Fences of one hart beside the other hart's stores
-------------------------------------------------

A fence waits only for its own hart's stores (architecture document, Memory ordering, rule
4). make test-fence-hold runs fence_hold.S (dv/tests/cases) on smt2 with no back-invalidates
and no backpressure. Hart 0 stores to a cold line whose reads take 1,500 cycles (+axi_lat)
and then waits for the line. Hart 1 has no stores and times one operation with mcycle. It
runs the operation once before hart 0 starts, so that its code is fetched, and again 200
cycles after hart 0's store.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Test
     - Stimulus
     - Check
   * - fence_hold_fence, fence_hold_fence_i, fence_hold_sfence, fence_hold_satp
     - Hart 0 waits in a FENCE rw,rw. Hart 1 runs FENCE rw,rw, FENCE.I, SFENCE.VMA or a
       write of zero to satp.
     - Hart 1's operation takes fewer than 100 cycles and lies inside hart 0's wait (from
       hart 0's mcycle before the FENCE to its mcycle after it), which lasts at least 1,000
       cycles.
   * - fence_hold_clean
     - Hart 0 waits in a load of the stored line, with no fence. Hart 1 runs FENCE.I.
     - As above, hart 0's wait ending with the load.
   * - fencei_remote
     - Hart 1 writes new code to a cold line C, runs FENCE W,W and raises a flag; hart 0
       waits for the flag, runs FENCE.I and calls C. The L2 takes one write at a time
       (+axi_max_wr=1) and holds the B of a write-back for 6,000 cycles, so that a dirty
       line that hart 1 evicted from C's set stays in the write-back buffer and C's install
       waits past hart 0's FENCE.I. Runahead is off (+ra_ctrl=0).
     - C returns the new value, and the reference model agrees with each commit.

Drains of both harts beside store misses
----------------------------------------

The two harts share jc_dc's drain path and its 16 MSHRs. make test-drain-share checks, while
one or both harts' store misses hold many MSHRs, the rules that sharing must keep: the bound
of two reads of a line for a store, an LR or an AMO (jc_core interface document,
Back-invalidate), progress of both harts and the final memory, a FENCE's wait for its own
hart's store fills (Ordering kept by the core), and the prefetch cap, the runahead fetch stop
and the useless filter (architecture document, Runahead and SMT policy). drain_flood.S
(dv/tests/cases) stores one doubleword to each of many cold lines 4,160 bytes apart in a
region whose reads take 1,500 cycles (+axi_lat), runs FENCE IORW,IORW, writes the hart's I/O
mark and reads every word back. Hart 1's lines lie 0x80000 above hart 0's. The runs have no
random back-invalidates and no backpressure, and go through dv/scripts/ra_test.py so that a
run fails when a cover point that it names is not hit. The cover points come from the drain
cover checker (see `Cover points`_), which counts the data reads of each hart's store region
open at the ports (+drain_cover<h>).

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Run
     - Stimulus
     - Check
   * - bip_store_beside, bip_amo_beside, bip_lrsc_beside (smt2, seeds 1 to 3), and the same
       with the harts swapped, bip_store_beside_h0, bip_amo_beside_h0, bip_lrsc_beside_h0
       (seeds 11 to 13)
     - Hart 0 stores to 64 slow lines from reset. Hart 1 runs bi_progress.S (sd, amoadd.d or
       the lr.d/sc.d loop) from cycle 2,500 on its own line, which the L2 takes back in the
       cycle after each of its first 40 reads (+bi_read_line1), at a 100-cycle miss.
     - At most 2 reads of the accessing hart's line up to its mark, for the store up to the
       line's first write-back (+bi_read_bound 2), and the checks of make test-bi-progress.
       The storing hart's mark check (+fence_check) on its last line. The access is offered
       while at least 12 of the other hart's store reads are open (cp_drain_other_most,
       cp_drain_other_most_locked).
   * - drain_both, drain_both_shared (smt2, seeds 4 and 5)
     - Both harts store to 64 slow lines each from reset, in regions of their own, or to word
       0 (hart 0) and word 1 (hart 1) of the same 64 lines.
     - Both programs end within 40,000 cycles (+max_cycles), about three times the 12,000
       cycles of 128 fills 16 at a time. Each hart's read-back and mark check on its last
       line, and the final memory check. drain_both offers a drain while at least 12 store
       reads of both harts are open (cp_drain_both_most), drain_both_shared offers drains of
       one line from both harts while its read is open (cp_drain_merge_harts).
   * - share_sleep, share_wake (smt2, seeds 14 and 15)
     - Hart 0 stores to 64 slow lines from reset. In share_sleep hart 1 stores to 24 slow
       lines and sleeps in WFI until the timer at cycle 20,000 (+mtimecmp1). In share_wake
       hart 1 sleeps first, the timer wakes it at cycle 3,000 while hart 0's misses hold the
       MSHRs, and it then stores to two slow lines.
     - Both programs end within 40,000 cycles, with each hart's read-back and mark check on
       its last line after FENCE IORW,IORW. share_sleep sets the guard of the sleeping hart
       while no MSHR is free (cp_share_sleep_guard). share_wake has hart 0 hold all 16 MSHRs
       beside the sleeping hart (cp_share_sleep_all), wakes hart 1 while hart 0 holds 15 or
       16 (cp_share_wake_full) and offers its drain while all 16 reads are hart 0's
       (cp_drain_other_full).
   * - ra_useless_beside_st (smt2, seed 6)
     - Hart 0 stores to 96 slow lines with a FENCE after every 8 stores, so it holds at most
       8 MSHRs, and reads nothing back. Hart 1 runs 40 steps of ra_chase, whose periods issue
       no prefetch, with only the useless filter on (+ra_ctrl=9), at a 300-cycle miss.
     - MSHRs are free for hart 1 in every period, since hart 0 holds more than its share of
       two, so its first decision and every eighth enter
       and the rest are blocked as useless (ra_test.py's useless check). cp_ra_flt_useless,
       cp_drain_ra_beside_stores.
   * - ra_nouseless_beside_st (smt2, seed 7)
     - As ra_useless_beside_st, hart 0's 96 stores without fences, PF_CAP 0.
     - The cap allows no prefetch, so no decision is blocked as useless and at least two
       enter. cp_drain_ra_beside_stores.
   * - ra_cap_beside_st (smt2, seed 8)
     - Hart 0 as in ra_useless_beside_st. Hart 1 runs 40 steps of ra_mlp at PF_CAP 4.
     - Hart 1 enters runahead. a_pf_cap (jc_dc checker), a_ra_stop_at_cap,
       a_ra_stop_only_at_cap_or_share and a_fe_stopped (runahead stop checker) hold, with
       each data read given its hart by the harts' regions (+ra_stop_regions<h>). cp_pf_cap_reached, cp_ra_drop_at_cap,
       cp_ra_fetch_stop, cp_drain_ra_beside_stores.
   * - st1_flood_lrsc, st1_flood_batch4 (st1, seeds 9 and 10)
     - 64 slow store misses, or 24 with FENCE RW,RW after every 4, then the mark, an
       lr.d/sc.d loop and an amoadd.d on a line of the program.
     - Mark check on the last line, the LR's and AMO's old values, the read-back and the final
       memory check.
   * - mshr_wfi_ld, mshr_wfi_sd (smt2, seeds 14 and 15), st1_mshr_wfi_ld, st1_mshr_wfi_sd
       (st1, seeds 16 and 17)
     - mshr_wfi.S: on smt2 hart 1 writes its exit word, raises an I/O flag and sleeps in a
       WFI loop. Hart 0 waits for the flag and cycle 2,000, then runs 40 ld into x10 to x17
       in turn, or 40 sd, to lines 4,160 bytes apart from 0x8a000000, each address one add
       from the last, then FENCE. Reads of that 1 MiB take 1,500 cycles, every other read 10.
       The ld runs clear RA_CTRL of both harts (+ra_ctrl=0).
     - The most L1D reads of the region open at once, from AR handshake to last R beat, is
       exactly 16 (+axi_lat_peak): 16 data misses in flight (architecture document, Budgets),
       and a hart in WFI holds no resources beyond its committed state (SMT policy). The last
       eight load values, the read-back of every line and the final memory check. On smt2
       cp_mshr_all_beside_wfi.

A run also fails on the watchdog (+max_cycles 400,000 unless the run sets it), on 40,000
cycles without a commit (+stall_cycles), and on any checker or reference model error.

MSHR share of a hart in WFI
---------------------------

A hart that sleeps in WFI with no store or locked access waiting for an MSHR is idle, and its
share of two MSHRs is zero, so the other hart may have 16 data misses in flight. Once it wakes,
or a store that it committed before its WFI finds no MSHR, its share applies again, and its
first miss or the waiting store takes the first MSHR that the other hart frees (jc_core
interface, IDs and outstanding requests and Ordering kept by the core). make test-drain-share
runs wake_share.S (dv/tests/cases) on smt2 for this, through dv/scripts/ra_test.py, with no
back-invalidates and no backpressure. Hart 0 waits for an I/O flag and then stores to, or
loads from, 96 cold lines of the slow region, 4,160 bytes apart, whose reads take 1,500
cycles. Every other read takes 10 cycles. The wake is MEIP, raised 400 cycles after the AR
handshake of hart 0's read of a named line (+irq_rd_lo, +irq_rd_hi), with mie.MEIE set and
mstatus.MIE clear, so hart 1 resumes after its WFI and takes no trap.

The wake share checker (dv/sva/jc_wake_share_checker.sv, bound by jc_wake_share_bind.sv)
takes the sleep of hart 1 from the commit trace, from the slot of its WFI to its next slot,
and counts the data reads open at the AXI ports, those of hart 0's region and those of hart
1's lines. It checks:

* that the commit of a named PC of hart 1 (+wake_end_pc) after a wake comes no later than
  WS_MARGIN cycles after the first last R beat of a read open at the wake, or the second one
  where hart 1 needs two MSHRs after it (+wake_end_nth),
* that each LR, SC or AMO of hart 1 before that PC commits no later than WS_MARGIN cycles
  after the later of the n-th such last beat (n counting its locked accesses since the wake,
  at most two) and the commit of its locked access before it, because the locked accesses
  of a hart run one at a time, and that the named PC's bound also counts from the last of
  them,
* that the read of the line of each store of hart 1 to its lines comes no later than
  WS_MARGIN cycles after the first last R beat of a read open when the store became the
  oldest of its hart, that is, at its commit or at the read of the store before it,
* that hart 0 has at most 14 reads of its region open at each of their AR handshakes while
  hart 1 is awake, because every MSHR that hart 0 takes while hart 1 is awake leaves hart 1
  two, or hart 1 holds them.

A read of hart 1 that the L2 accepted while an older read of its ARID was open may wait for
that read, which the interface allows, so its bound counts from that read's last beat and the
checker prints it. WS_MARGIN is 100 cycles. It covers the install of the freed line, hart 1's
own 10-cycle read of four beats and its install, and the store's write, the fence or the load
and its use up to the commit, each a few cycles through jc_dc and the commit pipeline. It is
far below the 1,500 cycles that hart 1 would wait if hart 0 took the freed MSHR and hart 1
had to wait for the next round of hart 0's reads.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Run
     - Stimulus
     - Check
   * - wake_st_fence, wake_ld_fence (smt2, seeds 21 and 22)
     - Hart 1 runs its body once awake, then sets the flag and sleeps. Hart 0 stores to
       (st) or loads from (ld) its lines. The read of hart 0's first line times the wake. The
       body is a store miss to a line of hart 1 and FENCE RW,RW.
     - The commit after the fence (+wake_end_pc wake_done) within the bound, both stores'
       reads within the bound, at most 14 reads of hart 0 open while hart 1 is awake, and the
       read-back of both stores. Hart 1 wakes while 16 reads of hart 0 are open
       (cp_wake_other_full), and its first read after the wake waits for one of them to end
       (cp_wake_first_miss_waited).
   * - wake_st_load (smt2, seed 23)
     - As wake_st_fence, with a load miss to a line of hart 1 and an add that uses it as
       the body. The load's address depends on a read of mip, so that the load cannot run
       before the WFI.
     - As wake_st_fence for the commit after the add, and the sum of both loads.
   * - wake_st_amo, wake_st_lrsc (smt2, seeds 26 and 27)
     - As wake_st_load, with an AMOADD.D to a cold line of hart 1 as the body, or an LR.D and
       an SC.D of the loaded word plus a constant, retried until the SC succeeds.
     - As wake_st_load for the commit after the AMO or the successful SC, and each LR, SC or
       AMO within the bound of the first end, the old values returned by both passes and
       both lines after them. The AMO or SC commits on a line whose read waited for one of
       hart 0's reads (cp_wake_locked_waited).
   * - wake_st_amo2 (smt2, seed 28)
     - As wake_st_amo, with an AMOADD.D and an AMOSWAP.D to two cold lines of hart 1 as the
       body. Hart 1 holds no MSHR at its wake, so the second AMO may wait for the second end
       of a read of hart 0.
     - The first AMO within WS_MARGIN cycles of the first last R beat of a read open at the
       wake, the second within WS_MARGIN cycles of the second one or of the first AMO's
       commit, and the commit after it within WS_MARGIN cycles of the second AMO
       (+wake_end_nth=2), the four old values and the four lines after them, and
       cp_wake_locked_waited. A second round of hart 0's reads would take 1,500 cycles more
       and fail the bound. The last beats of hart 0's first reads come a few cycles apart,
       and the first AMO commits after the second of them, so the run cannot tell a wait for
       the second end from one for the first.
   * - sleep_drain, sleep_drain_ld (smt2, seeds 24 and 25)
     - Hart 1 sets the flag and reads the count of open reads of the slow region
       (+axi_lat_count) until it is 14, or the same for eight reads. It then stores to 16
       cold lines of its own and runs WFI at once, so that most of the stores drain while it
       sleeps. Hart 0 stores to or loads from its lines.
       The read of hart 0's 49th line times the wake.
     - Every store's read within the bound, at most 14 reads of hart 0 open while hart 1 is
       awake, the read-back of the 16 words after the wake and the final memory check. A drain
       of hart 1 is offered, and a read of its lines accepted, while it sleeps and hart 0 has
       14 reads open (cp_sleep_drain_other_most, cp_sleep_read_other_most).

Short sleeps and wakes
----------------------

The share follows a sleep from its WFI to its wake, so a sleep of a few cycles, or a WFI
that commits with its wake condition already true, is where a share that lags the sleep by a
cycle would show. make test-drain-share runs wake_edge.S (dv/tests/cases) as hart 1 on smt2
beside wake_share.S as hart 0, which stores to or loads from 320 cold lines of the slow
region (WE_LINES). These reads take 400 cycles (WE_FILL), so hart 0 keeps 14 to 16 reads
open through all of hart 1's sleeps, and a second round of its reads would still exceed
WS_MARGIN. Hart 1 releases hart 0, waits until hart 0 has 14 reads open and then runs 16
passes (WE_SLEEPS). Each pass stores to a cold line of hart 1 (not in the load, AMO and
interrupt-taken runs), commits the PC we_mark and WFI, and after the wake runs a store miss
and FENCE RW,RW, a load miss and an add that uses it, or an AMOADD.D, each on another cold
line, up to the PC we_done. The testbench raises MEIP of hart 1 for 8 cycles (60 in
wake_edge_pending) at a delay from the commit of we_mark, or of the WFI itself in the
interrupt-taken runs, that starts at 0 and grows by one cycle in every pass (+irq_pc,
+irq_pc_min, +irq_pc_max, +irq_pc_width). mie.MEIE is set. mstatus.MIE is clear, so hart 1
resumes after its WFI, except in wake_edge_ld_irq and wake_edge_st_irq, where it takes the
interrupt and the wake's trace slot is the trap slot, three cycles after the decision.

The wake edge checker (dv/sva/jc_wake_edge_checker.sv, bound by jc_wake_edge_bind.sv) takes
MEIP of mip from the core's input registered once, and the sleep of hart 1 from its WFI's
trace slot to its next slot, as the wake share checker does. It checks:

* that hart 1 resumes within 100 cycles (+wake_edge_resume) of the later of its WFI's slot
  and the first cycle in which MEIP is pending. The interface gives no figure for a resume
  with mstatus.MIE clear, so the checker uses the bound of a taken interrupt,
* that hart 1's first line read after each wake is accepted, and we_done commits, no later
  than WS_MARGIN cycles after the (2 - k)-th last R beat of hart 0's reads open at the wake,
  where k is the number of hart 1's line reads open at the wake (not judged when k is two or
  more). A read of hart 1 that waited behind an older read of its ARID moves the bound of
  we_done to that read's last beat,
* that hart 0 has at most 14 reads of its region open at each of their AR handshakes while
  hart 1 is awake.

The wake share checker runs in the same runs with +wake_end_nth=2. It judges we_done after
every wake, each store of hart 1 against the first end of a read open when the store became
its hart's oldest, which covers the store that drains while hart 1 sleeps, each AMO against
the first end, and hart 0's open reads as above. Every run's commit stream is checked by the
reference model.

Page walks of a hart in WFI
---------------------------

A hart in WFI keeps the page walks already under way for it, and a walk of it that finds no
MSHR free waits at most until the first MSHR then in flight ends, an MSHR ending with its
last R beat, the serving of its waiting loads and its install (jc_core interface, IDs and
outstanding requests and Ordering kept by the core, and the architecture document, SMT
policy). A load older than the WFI cannot leave a walk behind, because the WFI commits only
after it, and WFI completes INV in runahead. A load past the WFI can: the WFI commits alone
at the ROB head and flushes the younger instructions of its hart (jc_rob document, MRET, WFI
and fences), and a walk is never cancelled by a kill (architecture document, MMU). make
test-drain-share runs sleep_walk.S (dv/tests/cases) on smt2 for this, with no
back-invalidates, no backpressure and RA_CTRL of both harts cleared.

Hart 1 runs in S mode under Sv39 with ASID 5. Its root table and the level-1 and level-0
tables of the two walks lie in the slow region (1,500 cycles a read), and nothing but the
walks reads them, so every PTE line is cold. Hart 1 sets the I/O flag and reads the count of
open reads of the slow region until hart 0 holds 14. Four dependent divides then hold its
WFI at the ROB head while one or two loads past the WFI, to 0x2_0000_0000 and 0x2_4000_0000,
miss the DTLB. Both walks read root line 1 and the first takes an MSHR for it while hart 1
is awake. The WFI commits while that read is open, so the level-1 and level-0 reads need
MSHRs while hart 1 sleeps. Hart 0 loads from 16 cold lines of the slow region at a time,
4,160 bytes apart and round 1,024 lines, until hart 1 writes its done flag. MEIP wakes hart
1 3,000 cycles after the AR handshake of a level-0 read, its M handler returns to the loads,
which now find their translations, and the loaded words are checked.

The sleep walk checker (dv/sva/jc_sleep_walk_checker.sv, bound by jc_sleep_walk_bind.sv)
takes the sleep of hart 1 from the commit trace and each PTE read from jc_dc's page-table
port. For each PTE read of hart 1 that jc_dc takes while hart 1 sleeps, the AR handshake of
its line must come no later than SW_MARGIN cycles after the first last R beat, from 16
cycles after jc_dc took the read, of an L1D read open at that moment. The 16 cycles cover
the read's way into the miss logic, where it loses at most eight cycles to loads (the
architecture document, L1D), so an end that the walk could not yet have used never sets the
bound. SW_MARGIN is 100 cycles. It covers the rest of the end after the last beat (hart 0
has one load on each line and the victims are clean, so the serving takes a cycle and the
install waits for no write-back buffer entry), the walk's retry into jc_dc and the MSHR's
read request through jc_biu to the AR channel. The longest wait from the last beat to the
AR handshake in make test-drain-share was 19 cycles. A walk that waited for the next round of hart 0's reads
would come about 1,500 cycles late. The checker also fails an AR handshake of hart 0's
region that leaves more than 14 of its reads open while hart 1 is awake, or more than 16,
and a PTE read that jc_dc took and that never reaches the bus.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Run
     - Stimulus
     - Check
   * - wake_edge_st_fence, wake_edge_ld_fence (smt2, seeds 31 and 32)
     - Hart 0 stores to (st) or loads from (ld) its lines. Hart 1 stores before each WFI
       and stores and fences after it. MEIP becomes pending from 3 cycles before the WFI's
       slot to 11 cycles after it.
     - Both checkers on every wake and all 32 stores. A sleep shorter than 24 cycles
       (WE_SHORT) beside 14 reads of hart 0 (cp_wake_edge_short), and hart 0's 15th read
       accepted within 4 cycles of a wake condition (cp_wake_edge_grab).
   * - wake_edge_ld_load, wake_edge_ld_amo (smt2, seeds 33 and 34)
     - As wake_edge_ld_fence, with no store before the WFI, so that hart 1 holds no MSHR at
       its wake and hart 0 reaches 16 reads, and a load and its use, or an AMO, after it.
     - Both checkers on every wake, the sum of the loaded or old words and the words the
       AMOs left, and cp_wake_edge_short.
   * - wake_edge_pending (smt2, seed 35)
     - As wake_edge_ld_fence, with hart 1 reading mip after we_mark until MEIP is pending
       and only then running its WFI.
     - Every WFI commits with MEIP pending (cp_wake_edge_pending, 16 of them), hart 1
       resumes within the bound, and both checkers as above.
   * - wake_edge_ld_irq, wake_edge_st_irq (smt2, seeds 36 and 37)
     - As wake_edge_ld_load with mstatus.MIE set. MEIP rises 0 to 15 cycles after the WFI's
       slot, so it is pending from 2 to 16 cycles after it.
     - Both checkers on every wake, and the trap slot within 100 cycles. Both runs fail
       today and are listed in the known issues.
   * - sleep_walk2 (smt2, seed 29)
     - Two loads past the WFI, two walks that share root line 1 and then read two level-1
       and two level-0 lines while hart 1 sleeps.
     - The four PTE reads within the bound (+walk_expect=4), at most 14 reads of hart 0 open
       while hart 1 is awake, at least 14 while it sleeps (+walk_expect_flood), both loaded
       words after the wake and the final memory check. A PTE read waits for an end while
       16 reads of other lines are open (cp_sleep_walk_waited).
   * - sleep_walk1 (smt2, seed 30)
     - One load past the WFI and one walk.
     - As sleep_walk2 for the level-1 and level-0 reads (+walk_expect=2), the loaded word
       and cp_sleep_walk_waited.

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
   * - ra_both_full_thr0
     - ra_both_full with RA_ENTRY.THRESHOLD at 0 on both harts, so that a period can start
       in the first cycle in which its load waits, before an MSHR frees.
     - As ra_both_full, with cp_mshr_full_both_ra and cp_ra_no_free_mshr.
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
     - FENCE.I cleans a dirty line, a store dirties it again, and a second FENCE.I writes it
       back while the L2 model holds the first write-back's B response for 500 cycles
       (+axi_b_hold). Stores to sixteen other lines of the set follow. Eviction alone did not
       reach the case, because the core did not evict the line while its write-back waited.
     - The L2 model fails a second write-back of the line before the first B response. A
       write-back of the line within 64 cycles after the held B is counted and required
       (cp_wb_after_wb, which sees only the ports). Memory ends with the newest store.
   * - bi_order
     - The L2 model back-invalidates four lines at once: one dirty with a 300-cycle B
       response, one clean, one with a read in flight, one not cached (mailbox commands 1
       and 2).
     - Four responses, each naming one of the lines once, in any order, each after the
       completion conditions of its line, the dirty line's after a write-back of it, and the
       read open when its request was accepted.
   * - bi_fill_replay
     - Two loads of a line wait on one miss, an older load of the line waits for a chain of
       I/O loads, and the L2 model back-invalidates the line while the read is open and lets
       its second agent write a new value at the response (command 3), before the older load
       misses.
     - Judged by the reference model, which sees the agent's write at the response, until
       the RVWMO checker exists: every load returns the new value.
   * - bi_fill_replay_lr
     - The same request meets the miss of an LR, and the agent writes the other word of the
       line at the response. Then a store makes a second line dirty, the L2 model takes it
       back and holds the B of its write-back for 300 cycles, and an LR of that line misses
       while the request is open.
     - The first LR's MSHR is excepted: the LR reads the old word, the SC succeeds, the
       response follows a write-back of the line (flag 1 of command 3), the second agent
       finds the SC's data in word 0 after a later response (command 4), and the loads
       after it read the SC's data and the agent's word. The second LR's read is held
       until the response (the L2 model fails a read issued while the request is open),
       so the LR reads the agent's word, and its SC succeeds. Five wrong expectations in
       copies of the program (SC failed in either part, word 0 without the SC's data in
       the program or at the agent, the second LR with the word before the response) each
       made the run fail.
   * - inj_l1d_tag_single, inj_l1d_tag_double_dirty, inj_l1d_tag_double_clean
     - ERR_INJ is armed for the L1D tag through the mailbox, then a committed store misses
       and installs its line dirty (for the clean case a load installs it), and after a wait a
       load of a word that no store wrote follows.
     - With one bit flipped, the store's data survives to the write-back and CORRECTED is
       logged with the line. With two bits flipped in a dirty line, err_irq_o rises, TAG_LOSS
       is logged with the line, only that line's stored bytes are lost, and clearing
       ERR_STATUS lowers err_irq_o. With two bits flipped in a clean line, REFETCHED is logged
       with the line and the load returns memory's value.
   * - l2_exclusive
     - The L2 model's second agent holds a line and has written it (command 5), the core
       reads it through the L1D and stores to it, and the agent then reads it (command 4).
     - The model takes the line back before it answers the L1D read, so the core reads the
       agent's value, back-invalidates the core before the agent's read, and the agent sees
       the stored value after the write-back.

The corner cases run in make test-ra (st1) and make test-ra-smt2 (smt2), and each fails
unless its cover points were hit in its own run. Programs are in dv/tests/cases (ra_*.S). In
make test-ra-smt2, ra_both_full runs a pointer chase with eight independent misses a step on
both harts, and make ra-full adds list-walk on both harts. ra_inv_branch_exit shows its case
with cp_ra_exit_branch_open and cp_ra_exit_div_busy. In its runs no branch of the exited hart
reached the resolution port after the exit, as the kill rule of the architecture document
expects, so cp_br_resolve_after_exit stays at zero, and jc_ra_inv_checker asserts that no
branch killed by an exit resolves after it (a_ra_no_late_resolve). A case that fails on a known
fault is listed in RA_KNOWN. More cases of the same targets go beyond the requirements' list:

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
   * - ra_irq_fill_sweep
     - The overlap program for 120 steps with external interrupts. The testbench raises
       MEIP 290 to 320 cycles after each chase read (+irq_rd_min, +irq_rd_max), one cycle
       later at each read, so the pulses step over the cycle of the blocking fill.
     - cp_ra_irq_with_fill and cp_ra_exit_irq, and the trace matches the model.
   * - ra_irq_fill (make ra-full)
     - A chase of 4,000 steps with random external interrupt pulses.
     - cp_ra_irq_with_fill, an interrupt pending in the cycle of the blocking fill.
   * - ra_prio_l1, ra_l1_alone
     - On smt2, hart 0 runs the chase with eight further misses a step (150 steps) with
       PF_CAP at 16, so its prefetches may take every MSHR, beside an L1-resident loop on
       hart 1 (2 KiB summed 150 times). ra_l1_alone runs the loop alone on st1.
     - Both harts against the model commit by commit, hart 0 enters runahead, and
       cp_ra_drop_no_mshr. Both runs print the loop's IPC.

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
   * - ra_overlap_early
     - A program of its own (ra_overlap.S): each step's chase load misses about 105 cycles
       before it reaches the head, and a probe load 160 instructions later is prefetched
       early in the period. After the exit the probe reaches the head on that line, still
       in flight. RA_ENTRY.THRESHOLD is 8 and RA_SHORT.LIMIT 1,000, because at the reset
       limit the short filter counts every such decision first.
   * - ra_useless_recover
     - A load PC whose periods found no free MSHR keeps entering, and a low counter lets
       every eighth decision through.
   * - page_cross
     - Loads and stores whose address leaves the base register's page replay once and
       return the right data.
   * - fe_taken_block (planned)
     - Two harts on smt2, one running a loop with one taken branch per iteration, the
       other a loop of many blocks, with runahead on and off and RA_YIELD at 1, 2 and 15.
       A checker bound in jc_fe: when F1 holds hart h's valid taken block and the other
       hart may fetch, the other hart is granted. The valid bit clears in the cycle after
       F2 sees that block without a predicted-taken branch. Outside that rule a runahead
       hart is not granted while the yield counter is not 0 and the other hart may fetch.
       cp_fe_taken_handoff covers a handed-over cycle. The jc_fe bench checks the pick
       against rules 1 to 3, and a deliberate-fault copy with rule 1 inverted must fail.
   * - ra_miss_no_mshr (planned)
     - A hart in runahead misses with the prefetch cap reached, with all 16 MSHRs busy and
       on a line that an MSHR already holds.
       An assertion bound in jc_dc: no load that counts as a runahead load in DA ends
       REPLAY for want of an MSHR. cp_ra_miss_no_mshr covers an INV completion without a
       new MSHR.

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
       ra_useless_recover, ra_no_free_mshr, ra_disable_mid, ra_overlap, ra_overlap_early,
       ra_irq_fill_sweep, ra_l1_alone, ra_walk_exit.
     - On and off on rshort seeds 3 to 10, rand seeds 1 to 30 and the kernels
       intkernel, hashprobe, listwalk, compute and sgemm. ra_inv_branch_exit_long (200
       steps), ra_bi_reserved_long (160 steps), ra_irq_fill.
   * - smt2
     - ra_both_full and ra_both_full_thr0 (300 steps a hart), ra_detach (short, 150 steps
       beside rshort seed 11), ra_prio_l1, ra_atomics, the on and off pair of rshort seeds 12
       and 13.
     - ra_detach_long (300 steps beside rand seed 11), ra_both_full_listwalk, the on and off pairs of rshort seeds 14 and 15 and of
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
       reported its completion. A line that leaves (kind 0) does not mark the load that
       ``head_id_i`` showed as its hart's ROB head in the event's cycle, and the run counts
       the loads that this exemption let commit unmarked.
   * - Drain queues per hart
     - jc_dc's ready of each hart falls now and then for 20 to 120 cycles. With two harts
       the other hart's stores must drain meanwhile (the run counts them and fails at none).
       jc_lsu_checker asserts that a hart's staged store stays until taken, that the port
       presents the staged store of the hart it names, and that a staged store whose hart
       is ready is never kept waiting behind the other hart's store.

Two deliberate test bugs were planted in copies of the testbench and run for 4,000 cycles in
the simulator. With the outside agent's line events withheld from the unit, the order check
failed with seeds 2 and 3 at both hart counts and with seed 1 at two harts, and passed with
seed 1 at one hart. With the events naming another line to the unit, the mark check failed
with seeds 1 to 3 at both hart counts. After the head exemption was added, the same bug
still failed the mark check with seed 1 at both hart counts (6 and 11 loads), and a copy that
gave the exemption to the load after the ROB head instead failed it too (9 and 8 loads).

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

A load ERR must follow a failed fill of its line that marked the load's hart (interface,
Bus errors) since the hart's last flush outside runahead. The scoreboard marks the hart for
every load that waited on the fill at its last beat or later. Such a load can have joined
the MSHR in DA up to the last beat and give its MISS result after it, or a runahead entry
can have detached it in LW, where it ends INV, if the failed MSHR was allocated by its DA
cycle. After the second random phase the error mark cases load a line whose reads fail,
with reads of 60 cycles. A load of the last hart that the entry detaches in LW must end
INV, its hart's load after the exit must end ERR, and after a flush of the hart outside
runahead a load must be served the fault by a new read. Then, in 21 rounds that each begin
with a flush of both harts, hart 0 misses on the line and eight loads of the last hart
follow from offsets around the failed last beat, and at least one of them must end ERR.

In smt2 the stores of each hart must complete in the order in which that hart handed them
over, and the scoreboard counts the stores that completed before an older store of the
other hart. The directed cases of the MSHR share use line reads of 300 cycles.

.. list-table::
   :header-rows: 1

   * - Case
     - Checked
   * - Both harts awake, hart 0 loads 16 lines
     - Hart 0 holds exactly 14 MSHRs, a store miss of hart 1 then completes within 60
       cycles, and the MSHRs in use peak at 15
   * - Hart 1 asleep (``sleep_i``), hart 0 loads 18 lines
     - Hart 0 holds all 16
   * - Then a store miss of hart 1, while hart 0 keeps a load of a new line offered
     - The store sets hart 1's guard and completes within 40 cycles of the first last beat
   * - Hart 1 wakes while hart 0 holds 16 and keeps a load of a new line offered, then two
       store misses of hart 1
     - The stores complete within 40 cycles of the first and of the second last beat
   * - Hart 1 asleep, hart 0 holds 16 and keeps a load of a new line offered, then a walk of
       hart 1 whose PTE read misses
     - From the first freed MSHR until the walk leaves the walkers hart 0 holds at most 15,
       and the walk ends within 440 cycles of the first last beat
   * - 14 loads of hart 0 and 4 of hart 1
     - All 16 MSHRs in use

After the error mark cases the smt2 bench drives ``sleep_i`` and hart 0's requests at set
cycles and compares ``mshr_alloc_o`` in every cycle with the allocations that the share
allows, where the share counts hart 1 asleep in the cycle after its ``sleep_i``. Hart 1
holds no MSHR, and after each case a store of hart 1, while hart 0 keeps a load of a new
line offered, must complete within 60 cycles when an MSHR is free, or else within 40 cycles
of the first last beat.

.. list-table::
   :header-rows: 1

   * - Case
     - Checked
   * - A lone load, then a lone store of a new line
     - The load's allocation shows on ``mshr_alloc_o`` in the cycle after its DA cycle. The
       store's delay gives the MP1 cycle used below
   * - Hart 0 holds 14 beside an awake hart 1 and loads two new lines in each of seven
       cycles, while ``sleep_i`` of hart 1 is high for one cycle
     - Hart 0 takes its 15th and 16th MSHRs in the cycle after the sleep cycle and in no
       other cycle
   * - Hart 1 wakes (``sleep_i`` falls) in the DA cycle of two loads of hart 0 that holds 14
     - Both loads allocate
   * - The same beside 15
     - One load allocates
   * - ``sleep_i`` falls one cycle before that DA cycle, beside 14
     - No load allocates
   * - ``sleep_i`` falls one cycle after that DA cycle, beside 15
     - One load allocates
   * - Hart 0 holds 13 and a store miss in MP1 meets two load misses in DA, with ``sleep_i``
       falling in that cycle, one cycle later and one cycle earlier
     - Three, three and one allocate

jc_dc_checker asserts that a hart that allocates leaves the other hart's share free (two
less what an awake hart holds, one for a sleeping hart whose drain, locked read or walk
waits, else none, where a hart counts as asleep in the cycle after its ``sleep_i``), that a drain or locked read of a hart holding fewer than two gets FULL
only while at most one MSHR is free or, beside an awake hart, none, that ``mshr_kept_o`` is
high only while an MSHR is free and for both harts only while a drain or locked read waits
or a sleeping hart keeps one, and that every ``dr_done_valid_o`` pulse follows a drain's
MP2 report by one cycle. It covers a refusal by the share, a refusal while a drain or
locked read of the hart waits, ``mshr_kept_o`` of a hart in runahead, all 16 MSHRs held by
one hart beside a sleeping hart, and a hit drain of one hart in MP2 beside a miss drain of
the other in MP1.

The per-hart drain queues and the MSHR share are meant to leave st1 unchanged cycle for
cycle. The st1 instances of the jc_dc and jc_ra benches get the same stimulus as before
these changes, and their Verilator runs with seed 1 before and after give the same cycle
at the end of every phase, the same check counts and the same statistics. The st1 jc_lsu
bench now draws its drain backpressure differently, so it was not compared. make test-core
on st1 was run on the trees before and after: each of its 34 run logs is the same but for
the simulator's own wall time and speed, so every run ends in the same cycle with the same
instruction count, IPC and counters. The commit traces were not compared entry by entry
(see the known issues).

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

make inject draws one injection for each of the 17 kinds below from SEED, each with its bit
positions and a program of the kind's pool, and runs each program once without an injection
to learn its length. Each injection is then armed through ERR_INJ at a random cycle between 3%
and 75% of that length (+inj_word, +inj_at). The testbench reads ERR_INJ until ARM clears,
takes every event from ERR_LOG with its address, and clears err_irq as software would. An
injection that does not land in the case its kind asks for is armed again at another point of
a new run, and after three points it fails. Every injection ends passed or failed.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - Kind
     - Programs
     - Passes when
   * - Single flip in each of the seven arrays
     - cache programs (L1I), inj_consume (L1D), TLB programs
     - CORRECTED (L1D) or REFETCHED (others) is logged for the target array, err_irq never
       rises, and the commit log equals Spike's, commit by commit.
   * - Single flip in the VPN, tag, ASID or hart field of a TLB entry (positions 28 to 63)
     - TLB programs
     - A lookup checks parity only on an entry that matches it, so the flip hides the entry
       without an event (jc_mmu unit document, Errors). Lands when applied, and passes when the
       commit log equals Spike's and no event of another kind is logged.
   * - Double flip in L1I data under two parity bits
     - cache programs
     - As for a single flip. The second bit is drawn again until it lies under another parity
       bit.
   * - Double flip in a clean L1D line, data or tag
     - inj_read
     - As for a single flip, with REFETCHED.
   * - Double flip in L1D data of a dirty line that a load consumes
     - inj_consume
     - A load takes cause 24 with its virtual address in tval, which the reference model
       accepts only at a load, LR or AMO of cacheable memory (+poison_ok), and POISON_TRAP is
       logged with that load's physical line.
   * - Double flip in L1D data of a dirty line that is only written back
     - inj_writeback
     - WB_POISON is logged and err_irq rises, and every stored byte in memory equals the store
       or differs from it by exactly the flipped data bits. A run that stops where a load reads
       the written-back word from memory passes when the loaded value differs from the model's
       by exactly the flipped bits, after the event and err_irq.
   * - Double flip in the tag of a dirty L1D line
     - inj_writeback
     - TAG_LOSS is logged and err_irq rises, and only stored bytes of the logged line differ
       in memory.
   * - Double flip in the L1I tag, the ITLB, the DTLB or the L2 TLB
     - cache or TLB programs
     - The interface gives no outcome (outside the protection). The injection passes when the
       commit log still equals Spike's and err_irq never rises, and fails otherwise.

A double flip lands when its ERR_INJ write is applied, in the unprotected kinds, and otherwise
when the case of its kind is logged. Every L1I and L1D event must name a line that the core
has read on AXI. inj_stream is one program built three ways. inj_consume stores to word 1 of
each line of a 64 KiB buffer, so that the fill writes word 0 first, and loads word 0 of lines
stored two batches before. inj_writeback only stores, and inj_read loads each line twice.
make test-inject runs four kinds on seed 1 (L1D data consumed and written back, the tag of a
dirty line, L1I data single) with the same rules.

make test-mem runs directed error programs that ask the testbench for their injection
through an I/O mailbox (see the testbench document), so that each flip lands on a known line.
inj_poison takes cause 24 at a load and at an AMO after a partial store, clears the poison with
a full store, and raises err_irq on the write-back of another poisoned line, whose word must
reach memory with exactly the flipped bits. The row-17 programs are under `Design review rows
13 to 18`_. Each names its event, array and line, which the testbench requires in ERR_LOG, and
each err_irq is cleared and must fall.

The run bi_traffic.inj.seed6 of make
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
   * - A hart in runahead loads a poisoned word (inj_ra_poison in make test-mem)
     - No trap and no event during the period. The real load after the exit takes cause
       24. The testbench fails a run with more POISON_TRAP events than loads that took
       cause 24.
   * - Double-bit flips in L1I data under two parity bits
     - REFETCHED and an identical commit stream.
   * - Bus error on each transaction kind of the bus error table
     - The outcome and event of that table, BUS_ERR counts each failed transaction once,
       and a prefetch error adds to PF_DROPPED. The runs are bus_err (fetch and demand
       fill), bus_err_walk (PTE read), bus_err_io (I/O load, fill for a committed store),
       bus_err_write (I/O store, write-back) and ra_pf_bus_err (runahead prefetch). An LR,
       SC or AMO fill with an error response is not run.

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
     - A branch resolution arrives after its hart's runahead exit. No design that meets the
       jc_ex kill rule can hit it, and a_ra_no_late_resolve asserts that it never happens.
   * - cp_ra_drop_no_mshr, cp_ra_drop_at_cap
     - A runahead load dropped (completed INV) by jc_dc while all 16 MSHRs were in use, and
       while the prefetch cap was reached with an MSHR free.
   * - cp_ra_fetch_stop
     - jc_ra stops a hart's fetch. Taken on jc_ra's ports.
   * - cp_ra_fetch_stop_kept
     - A hart in runahead stopped below the prefetch cap, by the MSHR share or a store or
       locked access of the hart that waits for an MSHR (runahead stop checker).
   * - cp_drain_other_full, cp_drain_other_most
     - A store drain of one hart offered to jc_dc while all 16, or at least 12, L1D reads
       open at the ports are store misses of the other hart (reads of that hart's store
       region, +drain_cover<h>).
   * - cp_share_sleep_all
     - One hart holds all 16 MSHRs while the other hart sleeps in WFI.
   * - cp_share_sleep_guard
     - The guard of a hart asleep in WFI sets (its committed store found no MSHR) while no
       MSHR is free.
   * - cp_share_wake_full
     - A hart wakes from WFI while the other hart holds 15 or 16 MSHRs.
   * - cp_drain_other_most_locked, cp_drain_other_most_io
     - An LR, SC or AMO, or an I/O write, of one hart offered while at least 12 reads of the
       other hart's store region are open.
   * - cp_drain_both_most
     - At least 12 reads of the two harts' store regions open, some of each, with a drain
       offered.
   * - cp_drain_ra_beside_stores
     - A hart in runahead while at least 8 reads of the other hart's store region are open.
   * - cp_drain_merge_harts
     - A drain of one hart offered while the read of its line is open, after a drain of the
       same line offered by the other hart from 64 cycles before that read's AR handshake on.
   * - cp_mshr_all_beside_wfi
     - All 16 L1D reads open at the ports, each accepted after the last trace slot of the
       other hart, which is a WFI, and none of a line to which that hart committed a store.
   * - cp_wake_other_full
     - A hart wakes from WFI while 16 data reads of the other hart's region are open
       (wake share checker).
   * - cp_wake_first_miss_waited
     - The first line read of a woken hart is accepted after the first end of a read that was
       open at its wake.
   * - cp_wake_locked_waited
     - An AMO or successful SC of a woken hart commits on a line of it whose read was accepted
       after the first end of a read that was open at its wake.
   * - cp_sleep_drain_other_most, cp_sleep_read_other_most
     - A store drain of a sleeping hart offered, and a read of its lines accepted, while at
       least 14 reads of the other hart's region are open.
   * - cp_wake_edge_short
     - A hart's sleep, from its WFI's trace slot to its next slot, shorter than +wake_edge_short
       cycles while the other hart has at least 14 reads of its region open (wake edge checker).
   * - cp_wake_edge_pending
     - A WFI commits while MEIP of its hart is pending, with mie.MEIE set by the program.
   * - cp_wake_edge_grab
     - A 15th or 16th read of the other hart's region accepted within 4 cycles of the first
       cycle in which MEIP of a sleeping hart is pending.
   * - cp_sleep_walk_waited
     - A PTE read of a hart asleep in WFI reaches the bus after the first end of an L1D read
       that was open when jc_dc took it, and before that end 16 reads of other lines were
       open on the bus at once (sleep walk checker).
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
   * - cp_ra_exit_bus_err
     - A hart leaves runahead within 16 cycles of the last beat of a data line read that
       ended with an error response (ports and the runahead exit, jc_fault_monitor.sv).
   * - cp_ra_err_fill_detached
     - A data line read sent while no hart ran ahead ends with an error response while a
       hart runs ahead, so the loads that waited on it were detached (jc_fault_monitor.sv).
   * - cp_ra_err_fill_after_exit
     - A data line read ends with an error response within 16 cycles after a runahead
       exit (jc_fault_monitor.sv).
   * - cp_bi_walks_two_harts
     - A back-invalidate request accepted while both data walkers have a PTE read
       outstanding, for different harts.
   * - cp_dtlb_no_waiter
     - A DTLB result REPLAY, which in runs without injected parity errors means that every
       data slot of jc_mmu's waiter table was taken.
   * - cp_wait_refused_parked
     - A DTLB miss refused a waiter slot while a parked slot of the waiter table pins a DTLB
       entry (ports of jc_mmu_wait, jc_wait_monitor.sv).
   * - cp_ra_err_fill_before_entry, cp_ra_err_fill_in_period
     - A data line read ends with an error response at most 32 cycles before a hart enters
       runahead, and one ends while a hart runs ahead and no exit follows within 16 cycles
       (ports and the runahead entry and exit, jc_fault_monitor.sv).
   * - cp_poison_trap_translated, cp_poison_data_after_walk
     - POISON_TRAP logged with the data line of a load whose virtual page differs from its
       physical page, and such an event after one logged with a walk's PTE line (reference
       model and ERR_LOG).
   * - cp_walk_poison_fetch, cp_walk_poison_load, cp_walk_poison_store
     - POISON_TRAP logged with the PTE line of a fetch, load or store walk that took cause
       24 (reference model and ERR_LOG).
   * - cp_walk_poison_two
     - Two PTE reads of one hart return poisoned data for different lines with no hart flush
       of that hart between them, so both walks read their poisoned PTEs before the first
       trap committed (ports of jc_mmu, jc_walk_monitor.sv).
   * - cp_walk_poison_harts_h1, cp_walk_poison_harts_h0
     - A PTE read of hart 1 (hart 0) returns poisoned data for its line while the other hart
       has read a poisoned PTE of another line and had no hart flush since, so its trap is
       still pending (ports of jc_mmu, jc_walk_monitor.sv).
   * - cp_reset_hold_apb_irq
     - rst_ni falls between two edges while PREADY of an APB read and err_irq_o are high.
   * - cp_ra_watch_drain, cp_ra_watch_store, cp_ra_watch_locked, cp_ra_watch_io
     - During a period: a store drain, a pseudo-retired store of the hart, a locked access
       of the other hart or an atomic of the hart, an I/O access of the other hart.
   * - cp_ra_watch_csr, cp_ra_watch_trap, cp_ra_watch_commit, cp_ra_watch_fence
     - During a period: a CSR access of the hart or PMP write of the other, an ECALL,
       EBREAK or faulting access of the hart or a trap of the other, a commit of the other
       hart, a fence of the hart.
   * - cp_ren_ra_period
     - The register checks of jc_ren see a period from entry to exit.
   * - cp_ra_fp_load_head
     - A hart enters runahead on an FP load, whose FP destination is marked INV.
   * - cp_ra_fp_inv, cp_ra_fp_exec
     - An FP micro-op leaves the FP queue INV in runahead, and one with valid operands
       executes in jc_fp in runahead.
   * - cp_ra_fp_store
     - An FP store is dispatched in runahead, so that its data goes to the runahead cache.
   * - cp_fp_s_sv39, cp_fp_u_sv39
     - An FP instruction committed in S mode and in U mode with data translation by Sv39
       (reference model).
   * - cp_fp_io_load, cp_fp_io_store
     - An FP load and an FP store to I/O space committed (reference model).
   * - cp_rvwmo_fp_load
     - An FP load of shared data judged by the RVWMO checker.
   * - cp_ra_io_pseudo_retired, cp_ra_poison_pseudo_retired
     - A period pseudo-retires past an I/O load, and past a load of a poisoned word, at the
       PC given by +ra_io_pc and +ra_poison_pc. Counted from the commit lanes marked as
       pseudo-retirement against the exit PC, in programs without compressed code there.
   * - cp_bi_mshr, cp_bi_l1i_miss
     - A back-invalidate meets an MSHR or an L1I miss of its line. Both are taken at the
       ports, as a request accepted while a read of its line is open, of either L1 for
       cp_bi_mshr and an instruction read (ARPROT bit 2) for cp_bi_l1i_miss.
   * - cp_bi_dirty, cp_bi_wb_pending
     - A back-invalidate meets a dirty line, or a write-back of its line waiting for B. Taken
       at the ports, as a write-back of the line between the request and its response, and a
       request accepted while a write-back of its line waits for B. Like cp_bi_mshr, each is
       taken in the cycle after the response's handshake.
   * - cp_bi_reserved, cp_bi_amo_locked
     - A back-invalidate meets a reserved line, or a line held by a locked AMO. Taken as a
       request accepted at the ports for a line that an LR accepted by jc_dc reserved, before
       that hart's next locked request, or that an accepted AMO holds until its write.
   * - cp_bi_prefetched
     - A back-invalidate meets a prefetch in flight of a hart in runahead. Taken as a
       request accepted for the line of an MSHR read marked as a prefetch whose fill has not
       ended.
   * - cp_bi_rsp_reordered
     - Back-invalidate responses leave in another order than their requests.
   * - cp_bi_four
     - Four back-invalidates in progress, with bi_req_ready_o low.
   * - cp_uninstalled_fill_replay, cp_uninstalled_fill_lr
     - A load marked for replay, or an LR left without a reservation, by a fill that is
       not installed. Taken as a fill response to a waiting load with jc_dc's not-installed
       flag, and as a request accepted for the line of an LR that jc_dc accepted while a
       read of that line is open at the ports.
   * - cp_bi_fill_served
     - A back-invalidate meets a filled line that is not installed and has served a load.
       Taken as a request accepted for a line within 16 cycles after the last beat of its data
       fill, with no read of it open, after a fill response to a load and before the next last
       beat. jc_dc serves the waiters before it installs, so this approximates the state.
   * - cp_bi_store_wait, cp_bi_amo_wait, cp_bi_lrsc_wait, cp_bi_walk_wait
     - A back-invalidate meets the miss of a committed store, an AMO, an LR or SC, or a page
       walk. Taken as a request accepted while a data read of its line is open at the ports,
       with a store drain, an AMO or an LR or SC of the line offered to jc_dc in the last 128
       cycles, or with a PTE read of a walker open in jc_dc. The fetch is cp_bi_l1i_miss.
   * - cp_fence_mark_held
     - A mark of make test-fence-order passes while the L2 counts the store's line as held
       by the core and memory does not hold the store yet. Taken at the ports, at the mark's
       AW handshake.
   * - cp_fence_iso_fence, cp_fence_iso_fence_rw, cp_fence_iso_fence_i, cp_fence_iso_sfence,
       cp_fence_iso_satp
     - A FENCE, FENCE RW,RW, FENCE.I, SFENCE.VMA or satp write of hart 1 waits while a read
       of a line to which hart 0 has committed a store is open. Taken at the ports, from the
       hart's previous commit to the fence's commit (see `Fence isolation between harts`_).
   * - cp_fence_iso_irq_fence_i
     - A timer pulse of hart 1 rises during its FENCE.I, with a read of a line that hart 0
       stored to open at the rise, and is not taken before the FENCE.I commits.
   * - cp_wb_after_wb
     - A write-back held because its line has an earlier write-back waiting for B. Taken at
       the ports, as a write-back of a line within 64 cycles after the held B of its last one.
   * - cp_irq_held_io, cp_irq_held_atomic
     - An interrupt held off by an I/O load on the bus, or by an accepted LR, SC or AMO.
       Taken as an interrupt pending for the hart (jc_rob) in a cycle in which its I/O read
       request goes to jc_biu, or in which jc_dc accepts its LR, SC or AMO.
   * - cp_bank_conflict
     - Two loads on different rows of one bank in one cycle. Taken as two loads in TG in
       one cycle with equal address bits 5:3 and different lines.
   * - cp_drain_fill_set
     - A store drain and a fill on one set in one cycle. Taken as the last beat of a fill
       accepted by jc_dc while jc_lsu offers a drain to the fill's set.
   * - cp_cross_hart_store_load
     - A store of one hart marks an executed load of the other hart. Taken as a store, SC
       or AMO of one hart written to a line (jc_dc line event) to which the other hart sent
       a load to jc_dc within the last 64 cycles, so it approximates the mark.
   * - cp_sc_fail_other_hart
     - An SC fails because the other hart stored to the reserved line. Taken from the
       reference model: a failed SC on the trace after the other hart committed a store, SC
       or AMO to the line of the hart's last LR.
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
   * - cp_bus_err_fetch, cp_bus_err_load, cp_bus_err_io_load, cp_bus_err_walk, cp_bus_err_atomic
     - A bus error on an L1I fill, a demand data fill, an I/O load, a PTE read and the fill of
       an SC or AMO, each taken from the reference model's judgement of the access fault on
       the trace.
   * - cp_bus_err_pf, cp_bus_err_wb, cp_bus_err_io_st, cp_bus_err_st_fill
     - A bus error on a runahead prefetch, a write-back, an I/O store and the fill of a
       committed store, each taken from its event in ERR_LOG.
   * - cp_two_walks, cp_walks_two_harts, cp_fetch_data_walks
     - Both walkers have a PTE read outstanding, for two harts, and while a fetch walk is
       open (MMU monitor).
   * - cp_apb_write_vs_inc
     - An APB counter write and an increment at one edge. Taken as a write of MSHR_OCC's low
       word while an MSHR has been in use for more than the counting lag of 8 cycles.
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

make formal runs the SymbiYosys proofs below. Each unit registers its proof in FORMAL in its
make fragment. A proof reads the RTL as it is, at the sizes that its include files fix, through
a harness under dv/formal that drives every other input freely and states what the
specification promises of the unit's neighbours as assumptions. Where the whole unit is too
large, the proof takes the submodule that owns the property and says so. A proof that fails
or is undecided, a bounded proof that finds a counterexample and a cover task that leaves a
cover unreached all fail make formal. The cover tasks show that the assumptions still let
the harness reach the cases that the properties are about. The times below are from one run
of make formal on this 8-core machine while other jobs kept its load average near 30, with
the tasks of one target running side by side. That run of make formal took 36 minutes.

.. list-table:: Proofs of make formal
   :header-rows: 1
   :widths: 16 18 44 22

   * - Make target and task
     - Design under proof
     - Properties
     - Kind, depth and result
   * - formal-jc_ren, int and fp
     - jc_ren's free lists, snapshots and checkpoint at 8 registers and 3 or 2 architectural
       registers
     - No register is lost or owned twice, and every recovery, flush and runahead exit
       restores the map that the model expects.
     - k-induction, depth 6, proved, under a minute each
   * - formal-jc_dc, prove
     - jc_dc_mshr, 16 MSHRs, full line addresses
     - No two busy MSHRs hold one line. A read request names an MSHR that waits for it, with
       its line. An MSHR has one read in flight, and every fill beat names an MSHR whose read
       is out, so each fill answers one busy MSHR. Each read is reported by one allocation
       bit before its fill pulse, and each allocation ends once. A request answered OK (a
       merged load, store or walk, or an allocation) is held by the MSHR it names in the
       next cycle, an MSHR with a waiting load is not freed, and merged store bytes end only
       with an install or a failed fill. A hart that allocates leaves the other hart's share
       free, a drain or locked read of a hart that holds fewer than two gets FULL only while
       at most one MSHR is free or, beside an awake hart, none, and MSHRs are kept from both
       harts only while a drain or locked read waits or a sleeping hart keeps one. A hart
       asleep in WFI is assumed to have no request in the load pipes.
     - k-induction, depth 4, proved, 3 minutes
   * - formal-jc_dc, reach
     - the same
     - A load merges into a read in flight, a miss ends, a line is read again for its
       merged stores in the cycle of its fill pulse, and a load is refused by the other
       hart's share while MSHRs are free.
     - cover, 12 steps, reached at steps 4 to 6, 1 minute
   * - formal-jc_biu, rid
     - jc_biu_rid, 16 IDs
     - No ID holds more than two reads, a read finds an ID while fewer than 19 are
       outstanding, and the reads of one ID are answered in order (one read, chosen freely,
       is followed to its answer).
     - k-induction, depth 4, proved, 1 minute
   * - formal-jc_biu, order
     - the whole of jc_biu
     - A read of a line is never on AR while a write-back of that line is on AW or waits for
       its B response.
     - bounded, 14 steps, no counterexample, 11 minutes
   * - formal-jc_biu, reach
     - the same
     - A read request of the watched line meets its write-back, and a read of that line is
       on AR while a write-back of another line waits for its B response.
     - cover, 14 steps, reached at steps 3 and 5, 1 minute
   * - formal-jc_rob
     - jc_rob_sel, both harts, every input
     - Each hart commits only valid, complete slots of its head row, in slot order without
       passing an older valid slot, within its commit cap (a cap of zero or above four acts
       as four, a trap lane counts). Lanes equal slots, a head action commits one slot, a
       blocked hart commits nothing, and a cycle has at most four lanes, one branch, one
       flush and one sequencer start.
     - k-induction, depth 1 (combinational, so every input is covered), proved, 5 seconds
   * - formal-jc_lsu, prove
     - jc_lsu_sq with jc_lsu_drain, both harts, 24 entries of which dispatch allocates the
       first four
     - A store is staged for the L1D (in its hart's stage) or the I/O channel, and handed
       over, only when it has committed and every older store of its hart still in the SQ
       has been, so stores leave in program order. The drain port presents a hart's staged
       store, and a hart never has a staged store on both channels. Each store is staged and handed over once. A committed store leaves
       the SQ only after it was handed over. The unit's age matrix agrees with the
       allocation order.
     - k-induction, depth 2, proved, 2 minutes
   * - formal-jc_lsu, reach
     - the same
     - A store is drained behind an older store of its hart that waits for its answer, an I/O
       write is taken, and a drained store is freed by its answer.
     - cover, 12 steps, reached at steps 4 and 5, 4 minutes

The environment of each proof, from the specification:

* jc_dc_mshr: jc_biu answers only reads that it accepted, each with one last beat, and the
  main pipe grants an install only when one is requested and reports the end of each
  granted install once (jc_dc document, Misses).
* jc_biu_rid: the return path retires a read only for an ID that has one outstanding, and at
  most 19 reads are outstanding (16 MSHRs, one L1I read per hart and one I/O read).
* jc_biu order: no back-invalidate, APB access, I/O access or error event arrives, the
  requesters hold a request until it is taken and have one request at a time per write-back
  entry, MSHR and L1I port, and the L2 answers a write only while every accepted write has
  all of its W beats, which is stricter than AXI. The proof is bounded because the whole unit
  did not close by induction in the time tried.
* jc_rob_sel: none. The order of head rows across cycles is not in this proof. The commit
  model of every top-level run checks it.
* jc_lsu_sq and jc_lsu_drain: dispatch allocates free entries of one hart, one per lane, in
  program order, commits and runahead frees come in program order per hart and only for
  valid entries that have not committed, a commit never names an atomic, jc_dc answers each
  drained store once and the I/O channel each I/O write once. The address, data, walk,
  atomic and replay inputs are free. At the full 24 entries the induction did not finish in
  the time tried, so the proof lets dispatch use four entries, and the other 20 stay free.

Each property is also written as a concurrent assertion in a checker module beside the
unit's own checker. One bind file a unit (dv/units/jc_dc/jc_dc_proof_bind.sv and its peers
for jc_biu, jc_rob and jc_lsu) binds them in the unit's bench, on Verilator and on the
simulator, and in every top-level Verilator run. Every target of make test passed with them
in the CI run of this landing, with the snapshot cap checker below.

.. list-table:: Concurrent forms of the proofs
   :header-rows: 1
   :widths: 24 26 50

   * - Checker
     - Bound to
     - Assertions
   * - jc_ren_checker
     - jc_ren
     - Ownership, conservation and the checkpoint, as listed under Invariants.
   * - jc_dc_mshr_checker (dv/sva/jc_dc_checker.sv)
     - jc_dc_mshr
     - a_line_once, a_read_waits, a_one_read, a_out_state, a_fill_busy, a_fill_reported,
       a_alloc_once, a_end_once, a_ok_held, a_waiter_kept, a_store_kept, and in
       jc_dc_checker, bound to jc_dc, the MSHR share: a_share_room, a_share_writer,
       a_kept_one
   * - jc_biu_rid_checker and jc_biu_order_checker (dv/sva/jc_biu_checker.sv)
     - jc_biu_rid and jc_biu
     - a_two_per_id, a_id_found, a_valid_is_out, a_pop_out, a_in_order, a_wb_read_order
   * - jc_rob_sel_checker (dv/sva/jc_rob_checker.sv)
     - jc_rob, on its commit choice
     - a_commit_complete, a_commit_in_order, a_commit_cap, a_lanes_counted, a_serial_alone,
       a_blocked_idle, a_four_lanes, a_one_branch, a_one_flush
   * - jc_lsu_sq_checker (dv/sva/jc_lsu_checker.sv)
     - jc_lsu, on its SQ and drain
     - a_stage_order, a_send_order and their I/O forms, a_stage_once, a_send_once and their
       I/O forms, a_committed_kept, a_age_order

The jc_biu unit bench binds the jc_biu checkers, and the jc_dc bench, which also holds a
jc_biu, binds the MSHR checker. jc_rob_csr_checker, beside them in dv/sva/jc_rob_checker.sv,
checks jc_rob's PMP and satp handshakes in the jc_rob bench and at the top. A PMP write names a
PMP CSR, comes with the commit of its CSR instruction outside runahead and is followed by its
hart's flush two cycles later, and a PMP read names the hart of the head operation. satp
changes only at the end of the hart's drain, in the cycle that the whole-TLB fence of that
hart starts, and the hart takes no interrupt until the write commits. The TLB fence request
holds with its operands until done.

The fill, write-back and back-invalidate protocol between the L1s and the L2 is model
checked with Murphi models run by make model, outside CI. Each counterexample they find
becomes a directed test in this plan.

Mutants
=======

The mutant table holds 30 one-line faults (deliberate test bugs), each with the test that
must catch it. ``make mutants`` applies each fault to a copy of the tree and runs that test
there. A fault the test does not catch is proved equal to the original by eqy, or it is
waived with the reason given in its row, and at most two rows are waived.

The eqy proof of a row compares the whole unit at every hart count, unless the row has a
proof of its own beside the table. M19 has two, one for each hart count, because the
whole-unit proof of jc_rob splits into thousands of partitions. Each flattens the readers of
the commit priority into jc_rob and reads every other submodule as a black box, which holds
for the whole unit because those sources are the same on both sides and their inputs are
compared.

Each row's test runs with one make job, so that its first failing part ends it, and the rows
run side by side, the longest first.

M24 and M28 are the two waivers. M24 turns a loop into one that does not end, so the
simulator stays at time zero and no cycle watchdog can see it. The runner does not simulate
it and instead checks that the elaboration check refuses the mutated line.

Planted runahead faults
=======================

The table below lists deliberate test bugs, planted to show that the entry and overlap
assertions of the runahead checkers (jc_ra_inv_checker and jc_ra_checker) fire. They are not
mutants of the mutant table and never a switch in the product. ``make planted-ra`` copies the
tree once per row into the build folder, replaces the row's line of rtl/jc_ra/jc_ra_hart.v in
the copy, builds the st1 model there and runs every run of make test-ra against it with the
known-failure list emptied. A row is caught when a runahead checker reports an assertion in a
run's log. The rows and their lines are in dv/planted/ra_planted.tsv, and the runner is
dv/planted/run.py. The target fails when a row is not caught, unless PLANTED_UNCAUGHT lists it
with its reason in the known issues. Each row took 17 to 26 minutes on a loaded machine, most
of it the model's build.

.. list-table:: Planted runahead faults (deliberate test bugs)
   :header-rows: 1
   :widths: 6 30 30 34

   * - Row
     - Original line and planted line
     - Fault
     - Result of the make test-ra runs
   * - P1
     - ``overlap_en_i && ovl_mark_q[mark_mshr_i]`` becomes
       ``overlap_en_i && !ovl_mark_q[mark_mshr_i]``
     - wrong block: a decision whose MSHR carries no overlap mark is blocked, and one on a
       marked MSHR enters
     - Caught by a_ra_overlap_marked in onoff-rshort1, onoff-rshort2, ra_irq, ra_pf_bus_err,
       ra_disable_mid and ra_overlap. The runs with the filters off (RA_CTRL of 1 or 9) pass.
   * - P2
     - ``decide && en_i && !head_fill`` becomes ``decide && en_i``
     - wrong entry: the hart enters although the blocking fill arrives in the decision cycle
     - Caught by a_ra_fill_at_decision in ra_fill_at_entry, ra_bi_reserved and ra_walk_exit.
       ra_fill_at_entry is the run built for this case (cp_ra_fill_at_decision).
   * - P3
     - ``reach_useless && !useless_hit`` becomes ``reach_useless``
     - wrong entry: the hart enters on a decision that the useless filter blocks
     - Caught by a_ra_decision_counted in onoff-rshort2, ra_irq, ra_useless_recover and
       ra_disable_mid.
   * - P4
     - ``overlap_en_i && ovl_mark_q[mark_mshr_i]`` becomes ``1'b0``
     - missed block: no decision is ever blocked as overlapping
     - Not caught. Only ra_overlap failed, on its cover point as in the known issues. No run
       reaches a decision on a marked MSHR, so a_ra_overlap_blocks has nothing to judge.

Targets
=======

make sim, make ra-sweep and make inject measure the targets of the architecture's
budget table on the team's kernels: st1 IPC on the L1-resident integer kernel, the
runahead gain on hash-probe and list-walk and its cost on L1-resident kernels, the smt2
compute kernel's share of its single-hart IPC, and the recovery of injected errors. The
README reports each figure with the make target that measured it.
