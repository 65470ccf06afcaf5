=============
Design review
=============

The plan of the core was reviewed twice before design work, both times by working
concrete cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and the budgets. Each row below is a fault that a review
showed with a failing case, followed by what the design does about it. The first twelve
rows come from the first review and the next six from the second. Rows 19 to 22 come from
a later review of the redesigned overlap filter, which worked cases through the changed
architecture and runahead controller documents. Rows 23 to 29 come from a review of the
smt2 hart priority (the taken-block handoff and the RA_YIELD reset), which worked cases
through the changed architecture, jc_fe and interface documents. Rows 30 to 33 come from a
review of the fetch stop for WFI, a signal from jc_rob to jc_fe added after the bound two-hart
checker found a sleeping hart holding a ROB row and queue entries. Rows 34 to 43 come from a
review of the progress rules for back-invalidates (a committed store, LR/SC, AMO, walk or
fetch completes although the L2 takes its line back after every read), which worked cases
through the changed interface, architecture, jc_dc and protocol rule texts. Rows 44 and 45
come from the protocol models when they were changed to those rules. Rows 46 to 50 come
from a review of the store fill wait (a hart's stores count as drained only once their MSHR
has its fill), which was made after that rule was built, from the changed architecture,
interface, jc_dc, jc_lsu and jc_rob documents. Row 51 and rows 52 to 59 come from two
reviews made after the fence isolation changes and the error marks of failed fills were
built, from the changed interface, architecture, jc_dc, jc_lsu and jc_ra documents. Rows 60
to 69 come from a review of the plan for per-hart drain queues and the MSHR share, made from
the plan and the documents while it was being built. Rows 70 to 74 come from a review of the
changed plan for the MSHR share of a hart asleep in WFI, made from the plan, the documents
and the RTL before it was built. Rows 75 to 78 come from a review of the plan to register the
sleep state in jc_dc, after the unit's layout found a path from sleep_i to mshr_kept_o and
into the MSHR allocation within one cycle, made from the RTL and the documents before the
change was built. The
specification (the jc_core interface
and the architecture documents) contains every fix that the last column does not list as
open.

The last column names the unit test or top-level test that covers a row and says whether
it passes. A test that is only planned is named as in the verification plan, with what it
waits for. make test-core-directed runs the directed top-level programs on st1, and make
test-mem those of the memory rows.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 30 26

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The blocking load pseudo-retires at runahead entry but stays on its MSHR's waiter
       list. A younger INV load frees its destination register, the other hart
       allocates it, and when the fill arrives hundreds of cycles later it writes the
       first hart's data into the other hart's register. A freed LQ entry can be
       overwritten the same way.
     - High
     - At entry every load of the hart that waits on an MSHR, the blocking one included,
       leaves the waiter list and completes INV. The hart keeps only a pointer to the
       blocking MSHR to see its fill.
     - ra_detach in make test-ra-smt2: entry with two or more waiting loads 67 times,
       with the detached-fill assertion and the register checks of jc_ren bound in the
       core. Passes.
   * - 2
     - Branch C lies on the wrong path of branch B, and both snapshots record register
       P40. C recovers first and frees P40, the other hart allocates it, and then B
       recovers and frees P40 a second time, so two owners hold it.
     - High
     - A recovery frees only the recorded registers that the hart still owns, as its
       ownership vector shows.
     - make test-jc_ren runs nested recoveries in which the other hart reallocates a
       freed register in between, and fails unless that case occurs. make formal proves
       conservation and ownership at small sizes. branch_nest in make
       test-core-directed runs a mispredict on the wrong path of a late branch on st1
       and matches Spike. All pass.
   * - 3
     - A hart in runahead reaches an AMO or SC, performs it as a locked read-modify-write
       and so writes memory, then performs it again after the exit. It also clears the
       other hart's reservation.
     - High
     - LR, SC and AMOs complete INV in runahead, and jc_dc's locked path refuses every
       request of a hart in runahead, which an assertion checks.
     - ra_atomics in make test-ra-smt2: an AMO reached in runahead 12 times while the
       other hart held a reservation, and all 1,500 LR and SC pairs of the other hart
       succeed. The runahead invariant checker fails any locked access of a hart in
       runahead. Passes.
   * - 4
     - A store writes new code and FENCE.I follows. FENCE.I only flushes the hart, the
       store is still dirty in the L1D, and the L1I either hits its old line or refills
       the old bytes from the L2.
     - High
     - FENCE.I drains the hart's stores, writes back every dirty L1D line, invalidates
       the L1I and drops L1I fills in flight, then refetches.
     - fence_i_selfmod in make test-core-directed rewrites code that is still dirty in
       the L1D, across lines and in an instruction's upper half. It passes at seeds 1
       and 2 and its commit log matches Spike.
   * - 5
     - A store changes a PTE, then SFENCE.VMA and a load follow. The store has not
       drained, so the new walk reads the old PTE. A walk that began before the fence
       finishes after it and installs the old translation.
     - High
     - SFENCE.VMA and satp writes wait for the hart's stores to drain. Walks carry a
       per-hart translation generation, and a walk from an older generation fills
       nothing.
     - sfence_pte in make test-mem: a load faults while the walk of the next load reads the
       old leaf table, which the L2 model answers after 2,500 cycles. The handler stores the
       new level-1 PTE and fences with that read open, and every read of the page for the next
       4,000 cycles must see the new page (reference model and Spike). Passes.
   * - 6
     - An I/O load after an I/O store to the same device register takes the store's data
       by forwarding. An I/O load from a status register overtakes an older I/O store on
       the bus.
     - High
     - I/O loads never take forwarded data and are sent only after every older I/O
       store of the hart has its B response.
     - io_order in make test-core-directed, with an L2 model that fails an I/O read
       while an I/O write of the hart waits for its B response, and that pairs every
       I/O load with its read. It failed on the core, and a jc_lsu fix made it pass at
       seeds 1 and 2 on a model built by hand; the listed make target was not run again
       after the fix (known issues).
   * - 7
     - The core accepts a back-invalidate while in reset, keeps no record of it and never
       answers, so the L2 hangs. Responses to requests from before a reset arrive after
       it and match reused IDs.
     - High
     - bi_req_ready_o and apb_pready_o are low in reset, and the L2 side of both ports is
       reset with the core.
     - make test-core runs reset-listwalk and reset-rand1, which reset the core with
       reads, a write, back-invalidates and an APB access open and then run the program
       again, and bi_traffic in make test-core-directed does the same at seeds 3 and 4.
       The port checkers fail any handshake in reset. reset-listwalk and bi_traffic
       pass.
   * - 8
     - The overlap filter measured a period by everything it pseudo-retired, about 880
       instructions, although the MSHRs let it prefetch only about 16 probes ahead. Entry
       then stayed blocked for about 73 probes, and hash-probe gained only about 5%.
     - High
     - The overlap distance was first taken at the period's last prefetch. That rule
       still blocked 553 entries of list-walk, so the filter now blocks a period only
       when its miss is a line that the hart's last period prefetched early (rows 19 to
       22 review this rule).
     - make ra-sweep: hash-probe 53.5% and list-walk 53.5% fewer cycles, against the 25%
       target, with no entry blocked as overlapping. ra_overlap in make test-ra fails and is
       listed: under the new rule no head load of hash-probe waits on a line that the last
       period prefetched early, so no decision is blocked, although marks survived 184
       exits. ra_overlap_early in make test-ra, a program of its own, passes: 39 of 40
       probe loads are blocked as overlapping, each on a mark the checker also holds, with
       RA_ENTRY.THRESHOLD 8 and RA_SHORT.LIMIT 1,000. At the reset values the short filter
       counts all 39 first (known issues).
   * - 9
     - The prefetches of one hart in runahead take all 16 MSHRs and all 16 read IDs, so
       the other hart's demand misses and L1I misses wait about 250 cycles. With one
       read per ID, an L1I miss also leaves only 15 IDs for data misses.
     - High
     - Prefetches are capped by an APB count (12 of 16 by default), and a hart in
       runahead stops fetching at the cap. An ARID can carry several reads returned in
       order, so 16 data misses, both L1I misses and an I/O read fit together.
     - ra_both_full in make test-ra-smt2, with PF_CAP at 16, passed before the redesigned
       overlap filter (every MSHR in use with both harts in runahead for 850 cycles, no
       hang). On the final tree no period ends without a free MSHR, so its cover point is
       not hit and the run is listed as failing. ra_both_full_thr0 in make test-ra-smt2,
       the same programs at RA_ENTRY.THRESHOLD 0, passes with two periods that never found
       a free MSHR. The 75% target of make sim
       with hash-probe beside compute is not met (known issues).
   * - 10
     - TG held the DTLB CAM, the PPN mux, the 8-way tag compare, the way encode and the
       bank select, about 24 gate levels or 2.86 ns with flop overheads, more than the
       2.78 ns cycle.
     - Medium
     - The DTLB is looked up in EX with the base register's page, beside the address
       add. An access that leaves that page replays once. TG keeps only the tag and SQ
       compares.
     - make synth meets the clock for jc_lsu (+83 ps), jc_dc (+16 ps) and jc_mmu
       (+71 ps) by the layout estimate. page_cross in make test-core-directed passes in
       bare M mode, and priv_sv39 in make test-core crosses pages under Sv39.
   * - 11
     - Thirty mutants that each rebuild the whole two-hart model cannot finish within the
       30-minute CI on a two-core machine.
     - Medium
     - A mutant rebuilds a unit harness, or only the mutated unit's part of a prebuilt
       model.
     - make mutants applies each fault to a copy of the tree and rebuilds only the
       mutated unit's test. It runs in CI.
   * - 12
     - The useless filter lowered a PC's counter when a period found every MSHR busy, for
       example with both harts in runahead. A low counter blocked every later period, so
       it could never rise again.
     - Medium
     - The counter is not lowered when no MSHR was ever free, and every eighth blocked
       decision runs a period anyway.
     - ra_useless_recover in make test-ra: exactly 15 of 120 decisions enter, and
       ra_no_free_mshr with PF_CAP at 0 enters 120 of 120. Passes.
   * - 13
     - An interrupt flushes an I/O load that the bus has already performed, or an AMO
       that the L1D has already performed. The instruction runs again after the handler,
       so the device or memory sees it twice.
     - High
     - Once an I/O load is sent, or jc_dc accepts an LR, SC or AMO, the hart's
       interrupts are held off until the instruction commits or takes its own
       exception.
     - make test-jc_rob covers the hold-off handshake at the ROB, including a hold
       request that races a rising interrupt. irq_once in make test-core-directed
       checks that each I/O load reaches the bus once and that the atomic counts are
       exact. It passes with the timer held pending and fails with pulsed interrupts,
       which are taken after their input has fallen (known issues).
   * - 14
     - FENCE.I writes a dirty line back and leaves it valid. A store dirties it again and
       it is evicted while the first write-back still waits for its B response. The two
       write-backs carry different AWIDs, the L2 performs them in the opposite order, and
       the committed store is lost.
     - High
     - No write-back of a line is issued while an earlier write-back of that line waits
       for its B response.
     - make test-jc_biu fails if a second write-back of a line is issued before the
       first one's B response. wb_after_wb in make test-mem holds the first write-back's B
       for 500 cycles while a second FENCE.I writes the line back again, and the L2 model fails
       any second write-back of the line before that B. The second write-back leaves 6 cycles
       after the B, and memory ends with the newest store. Passes.
   * - 15
     - Several back-invalidates are in progress and complete out of order, but a
       response carries no address, so the L2 cannot tell which request it ends.
     - High
     - Each response carries its line address in bi_rsp_addr_o, and responses may
       return in any order.
     - make test-jc_biu checks that every response names a line with an open request.
       bi_order in make test-mem sends four requests at once (a dirty line with a 300-cycle
       B, a clean line, a line with a read in flight, a line not cached). Each is answered
       once, after its read and its write-back, the dirty line last. Passes.
   * - 16
     - A back-invalidate meets an MSHR, so the fill is not installed but still serves
       the loads waiting on it. A younger load keeps that old value, while an older load
       of the same address misses later and reads the new value, so the hart sees new
       data and then old.
     - High
     - Every load served by a fill that is not installed is marked for replay unless it
       is already at its hart's ROB head. A committed store, LR or AMO never waits on such
       a fill, and an MSHR that holds one installs its fill.
     - bi_fill_replay in make test-mem, judged by the reference model, because the RVWMO
       checker is not written: younger loads join a miss that a back-invalidate meets, the
       second agent writes the line at the response, and the older load misses after it.
       Every load must return the new value. Passes. In the LR variant
       (bi_fill_replay_lr) the LR's MSHR holds a locked access, so it installs its fill, the
       SC after the LR succeeds, and the line leaves with the SC's data. A second LR that
       misses while a request for its line is open reads the line after the response, and
       its SC succeeds. Passes. lr_meets_back_invalidate in make test-jc_dc checks that the
       LR completes after one read and that the SC finds its reservation.
   * - 17
     - A tag upset strikes a line after a store has made it dirty. The next lookup finds
       a parity error and invalidates the line as if it were clean, so a committed store
       disappears without any report.
     - High
     - The L1D tags carry SECDED. A single-bit error is corrected and the dirty line
       kept. An uncorrectable error on a dirty line raises err_irq and logs the loss, and
       on a clean line invalidates it and fetches it again.
     - inj_l1d_tag_single, inj_l1d_tag_double_dirty and inj_l1d_tag_double_clean in
       make test-mem. The single flip is corrected, logged with the line, and the store
       survives. Both double flips are found (TAG_LOSS with err_irq, and REFETCHED) and
       logged with the line of the access. All three pass. make test-jc_dc checks the
       logged line of both double flips.
   * - 18
     - The L2 could answer an L1D read while another agent still held the line, yet the
       L1D writes a line it holds without asking for permission, so two copies of the
       line could diverge.
     - High
     - The L2 must hold a line exclusively before it answers an L1D read of it, and must
       complete a back-invalidate of the line before it gives that ownership up.
     - l2_exclusive in make test-mem: the L2 model's second agent holds the line and the
       L2 takes it back before it answers the core's read. The agent's read after the core's
       store back-invalidates the line first and sees the stored value. Passes.
   * - 19
     - The overlap filter marks a prefetch as early when its age at the exit is at least
       half the blocking MSHR's age. A period whose blocking miss hit in the L2 (about 40
       cycles) keeps the mark of a DRAM prefetch issued 28 cycles before the exit. The
       load of that line is blocked about 80 cycles later, although about 220 cycles of
       its miss are left, and the hart stalls with a full window.
     - Medium
     - Not built. A fix would keep no mark when the blocking MSHR's age at its fill is
       below the short-period limit, because that period did not wait on DRAM. It costs
       time only, never results, and is listed in the known issues.
     - Open. No test yet.
   * - 20
     - The blocking MSHR's fill and a new allocation of the same MSHR are reported in one
       cycle (smt2, every MSHR taken, the other hart's demand miss waiting). Taken from
       the allocation, the blocking age is 0, so every mark stays, including a prefetch
       issued three cycles before the fill. Taken from the registers, as the timing text
       says, the age is about 300. The unit document allowed both readings, and the
       first one blocks a useful period.
     - Medium
     - Both ages of the compare are the stored ages from before any allocation report in
       the exit-cause cycle, as jc_ra already did. The jc_ra unit document now says so.
     - make test-jc_ra gives the blocking MSHR a new allocation in the cycle of its fill,
       with a prefetch at half the blocking age, on each hart (cover point required).
       Passes, and a copy of jc_ra that takes the new age fails it.
   * - 21
     - The blocking fill and an interrupt, or RA_CTRL.EN cleared, arrive in the same
       cycle. One rule keeps the marks of early prefetches and another clears them all,
       so a later decision on a marked line is blocked under one reading and entered
       under the other.
     - Low
     - The fill governs the marks when it comes with an interrupt or EN cleared, as
       jc_ra already did. The jc_ra unit document now says so.
     - make test-jc_ra counts the pairing but has never produced it. ra_irq_fill_sweep in
       make test-ra steps interrupt pulses over the blocking fill and hits
       cp_ra_irq_with_fill four times, with the marks kept at those exits, and passes. No
       later decision fell on such a mark, so the rule is judged only by the checker's model
       of the marks there.
   * - 22
     - A period ends on an interrupt 120 cycles after entry. The blocking load's MSHR was
       a demand allocation and carries no mark, so when the load returns to the head 78
       cycles later a new period enters with 102 cycles left, although the last one ran
       115 cycles past it. It issues no prefetch, and the useless counter of the probe
       load falls, which blocks the next seven decisions of that load. The statement
       that an unmarked miss has its whole latency left does not hold here.
     - Low
     - Not built. A fix would give the blocking MSHR the hart's mark at an exit on an
       interrupt or EN cleared, at the cost of at most one lost period. It costs time only
       and is listed in the known issues.
     - Open. No test yet.
   * - 23
     - The interface gave the new SMT_CTRL reset (RA_YIELD 15) while the RTL, the register
       header and the jc_biu bench of the same branch still reset to 0x0C02, so a read
       after reset disagreed with the specification. The share figure of the known
       issues, measured with RA_YIELD 2, was labelled as taken at reset.
     - Medium
     - The documents, jc_apb.vh, jc_regs.h and the jc_biu bench change together on one
       branch, and the figure names the RA_YIELD of the build that measured it.
     - make test-jc_biu checks the reset of every register. Passes with the new reset.
   * - 24
     - RA_YIELD 15, hart 0 in runahead, compute on hart 1. F1 holds compute's taken block
       while the yield counter is not 0, the handoff gives the cycle to hart 0, and the
       interface said a runahead hart yields fetch in all but one of every N cycles.
     - Medium
     - The interface's RA_YIELD row now says that a fetch cycle the other hart gives away
       goes to the runahead hart whatever the window.
     - fe_taken_block (planned) checks both rules in one bound checker.
   * - 25
     - No test checked the new fetch rule, and the jc_fe bench's pick check could either
       fire on the first handoff against a hart with the higher ICOUNT or not see the rule
       at all. "A runahead load never replays for want of an MSHR" had no check either.
     - Medium
     - The fetch checker (jc_fe_checker) keeps its own taken block per hart from the F2
       outcomes and asserts that the other hart is granted when F1 holds a hart's taken
       block. Its ICOUNT and yield assertions leave those cycles out. The verification
       plan lists fe_taken_block and ra_miss_no_mshr for the rest.
     - make test-jc_fe passes on Verilator and the simulator with the new assertion.
       Whether its cover point was hit was not read. The deliberate-fault copy,
       fe_taken_block and ra_miss_no_mshr are open.
   * - 26
     - The 37-bit compare of F1's block with the hart's taken block, placed first in the
       pick, would put one more select after the late ICOUNT compare on a unit with 5 ps
       of margin.
     - Medium
     - The taken block and the yield act as enables of each hart from flops, so the
       ICOUNT compare passes only the last select. Synthesis of jc_fe at two harts with
       non-negative slack is a condition of landing.
     - make synth-units SYN_UNITS=jc_fe on the landed RTL: paths between registers meet
       by 92 ps by the layout estimate. The unit misses by 232 ps on port paths of the new
       port budgets (known issues), and the paths from be_icount_i into the pick fail by
       32.6 ps, where they failed by 137.9 ps before the change.
   * - 27
     - A normal hart with the lower ICOUNT wins the one cycle of each window in which the
       runahead hart does not yield, in rename too, so the runahead hart can rename
       nothing for a whole period. The plan claimed one cycle in 15 for it.
     - Low
     - The claim is withdrawn. The architecture says that the yield bounds nothing for the
       runahead hart and that the period still ends on its fill, an interrupt or EN
       cleared. This was so under RA_YIELD 2 as well.
     - No test needed for a statement that bounds nothing.
   * - 28
     - One taken block per hart misses a loop with two taken branches per iteration, and
       an inner loop's exit pass yields a cycle that would have been useful. The
       architecture said the handoff comes once an iteration of any loop.
     - Low
     - The architecture now says a loop with one taken branch per iteration. A wrong
       taken block costs one fetch cycle and never changes what is fetched.
     - fe_taken_block (planned) includes a loop with two taken branches.
   * - 29
     - Loose statements: both harts losing in rule 1 cannot happen, the rules and the
       RA_YIELD default were stated twice, the MSHRs had no "arrival order" between
       same-cycle loads, and the ROB section said the issue queues keep age within a hart.
     - Low
     - The sentence is gone, the fetch rules live in the jc_fe document, the MSHRs follow
       the pipe order of the jc_dc document, and the ROB section says the issue queues
       order the entries of both harts in one age matrix.
     - Documents only.
   * - 30
     - WFI is the last word of its line and the next line misses in the L1I before the WFI
       flush. The flush cannot end an L1I miss, so the AR leaves under backpressure after
       the WFI's trace slot while the hart sleeps, and the fill is written into the L1I
       then. The interface said a sleeping hart fetches nothing.
     - Low
     - The interface now says that a miss begun before the WFI flush completes and that the
       hart fetches again only after its last beat. The interrupt bound still holds, because
       an empty hart takes the interrupt at once.
     - Documents only. No test sets up this case.
   * - 31
     - An interrupt that is pending in mip but masked in mie meets the WFI flush. The jc_rob
       row read "an interrupt pending", so a masked timer would keep the hart from ever
       sleeping, and the row named no cycle.
     - Low
     - The jc_rob row now says pending and enabled in mie, in the cycle of the WFI flush,
       with wfi_stop_o still high in that cycle.
     - Documents only. The jc_rob unit bench checks wfi_stop_o against sleep and WFI
       flushes in every cycle.
   * - 32
     - The interface counted the WFI rule "from the commit", but the hart still fetches in
       the two cycles after jc_rob's commit decision, and its next slot after a wake can be
       an exception trap slot (an ECALL, or a fetch fault past the WFI).
     - Low
     - The interface counts from the WFI's trace slot and names the exception trap slot.
     - Documents only.
   * - 33
     - The smt checker looks for entries of a sleeping hart two cycles after sleep_o rises,
       so an entry freed one or two cycles late passes the checker although the interface
       promises nothing is held from the trace slot on.
     - Low
     - Not changed. The two-cycle grace of the checker is listed in the known issues.
     - make test-smt-isolation and make test-core-directed run the checker with the grace.
   * - 34
     - A committed store waits for a marked load MSHR, then allocates its own MSHR while
       the back-invalidate is still pending. The old rule marked that MSHR at
       allocation, so its fill was dropped, its next read was again requested during the
       next back-invalidate, and the store never reached the cache.
     - High
     - Only an MSHR or L1I miss whose read is on the bus at the acceptance is marked. A
       held read leaves after the response handshake and its fill is installed.
     - store_after_marked_load in make test-jc_dc and store, amo and lrsc in make test-
       bi-progress, passing. Planted faults M19 and P20 of make model are caught.
   * - 35
     - A hart spins on LR of a line with interrupts off. Each LR started a new 64-cycle
       protection, so a back-invalidate of the line was never looked up and the agent
       that held the lock never got the line.
     - High
     - A back-invalidate waits for a protection at most once and at most 64 cycles.
       While a back-invalidate of the line is pending, an LR starts and extends no
       protection.
     - make model, with planted fault P22 caught. No top-level test spins on LR.
   * - 36
     - An MSHR that holds an AMO or a committed store is excepted from the marking, and
       its fill ends with DECERR. The lookup waited for an install that never came.
     - High
     - The lookup waits until each excepted MSHR has installed its line or ended with an
       error response.
     - bi_meets_failed_excepted_fill in make test-jc_dc, passing.
   * - 37
     - Serving a marked L1I fill to the waiting fetch handed code older than FENCE.I to
       the refetch after FENCE.I, because the L1I uses one mark for FENCE.I and back-
       invalidates.
     - High
     - A marked L1I fill serves only the fetch that started the miss, and only if its
       hart had no flush since. Any flush detaches the fetch, and the fill is dropped.
     - make model, with planted fault M21 caught. fence_i_selfmod in make test-core-
       directed and fetch in make test-bi-progress, passing.
   * - 38
     - A drain merges into a load-only MSHR in the cycle in which a back-invalidate of
       its line marks it. If the read-again path were removed, the store would be lost.
     - Medium
     - A drain, LR or AMO that looks the MSHRs up in the cycle in which a back-
       invalidate of its line arrives answers busy and retries. The read-again path
       stays behind an assertion.
     - make formal proves on the jc_dc MSHRs that a fill marked not to install never
       holds a store's bytes. The protocol models do not model that cycle.
   * - 39
     - Loads of the other hart that keep joining a filled MSHR postpone its install
       without bound, and with it the response of a back-invalidate that waits for the
       install.
     - Medium
     - After its last beat an MSHR takes no new waiters. A load that misses then
       replays.
     - make model (rule P6). No test keeps loads joining a filled MSHR.
   * - 40
     - The stated growth of the response time (64 cycles and one install) was wrong: an
       LR could add two windows, and the write-back of the now dirty line and its B
       response come on top.
     - Medium
     - The interface states the response time from its parts: the last beats, the
       waiters served, one install, at most one 64-cycle window and the write-back with
       its B.
     - Documents only. The L2 model's response time-out was not changed.
   * - 41
     - The reservation was cleared when a back-invalidate arrived, so the protection
       ended at once and an SC inside the window failed, against the stated outcome.
     - Medium
     - A back-invalidate clears reservations at its lookup, never on arrival.
     - bi_fill_replay_lr in make test-mem (the SC succeeds and its data leaves in the
       write-back), passing.
   * - 42
     - The protocol models could not show the progress property: rumur's liveness check
       only asks that some path finishes, and the pipeline model had no AMO, walk or
       L1I.
     - Medium
     - The models count the reads of each committed store and locked access (at most
       two) and the protection waits of each back-invalidate (at most one window), and
       the message model checks a served fetch against FENCE.I.
     - make model, passing, with planted faults M18 to M22 and P19 to P23 caught. AMOs,
       walks and the L1I are still outside the pipeline model.
   * - 43
     - The proposal named a section that does not exist, listed SC among the accesses
       that allocate an MSHR, said that a hart in runahead performs no committed store,
       and left unit-document passages that contradict it.
     - Low
     - Corrected in the rule texts. Stores committed before runahead entry follow the
       same rules.
     - Documents only.
   * - 44
     - A load of the line allocates its next MSHR between the freeing of the marked MSHR
       and the retry of the store that waits for it. The next back-invalidate marks that
       load-only MSHR, and the store waits again without bound.
     - High
     - While a committed store or locked access waits for a marked MSHR of a line,
       loads and walks of that line replay instead of allocating.
     - make model, with planted faults M18 and P19 caught. The jc_dc bench does not
       reproduce the race on the earlier RTL.
   * - 45
     - The progress rule promised two reads for an LR/SC pair, but an SC that comes
       after the protection window fails and the pair reads the line again.
     - Low
     - The rule promises two reads for a committed store, an AMO and each LR, and for an
       LR/SC pair whose SC comes within the window.
     - Documents only.
   * - 46
     - Hart 0 reaches a FENCE with a store whose line read takes 300 cycles or waits
       behind a write-back or back-invalidate. The drain is the first step of the fence
       sequencer that both harts share, so a FENCE, FENCE.I, SFENCE.VMA or satp write of
       hart 1 that has no stores waits for hart 0's fill.
     - Medium
     - Fixed. A fence waits at its ROB head for its own hart's drain before it claims the
       shared sequencer.
     - make test-fence-hold (fence_hold_fence, fence_hold_fence_i, fence_hold_sfence,
       fence_hold_satp): hart 1's operation takes at most 100 cycles inside hart 0's
       1,500-cycle fill wait. All four failed before the fix and pass. The read behind a
       write-back or back-invalidate is not run.
   * - 47
     - The FENCE.I clean waits until every MSHR that held merged stores at its start has
       installed its line, of both harts. A store of the other hart whose read waits
       behind a write-back's B response then holds the fencing hart's interrupts for the
       write-back and a whole line read, which the interface's reason for the hold-off
       does not cover.
     - Medium
     - Fixed. The clean waits only for the MSHRs that hold stores of the fencing hart,
       which jc_rob names on ``dc_clean_hart_o``.
     - fence_hold_clean in make test-fence-hold: hart 1's FENCE.I takes at most 100 cycles
       while hart 0's store waits 1,500 cycles for its line. It failed before the fix and
       passes. The read behind a write-back is not run.
   * - 48
     - The architecture and the interface said that the L2 has given the line once the
       store's fill wait ends, which is false when the fill ends with a bus error.
     - Low
     - Both now say that such a store is dropped and reported by err_irq_o
       (BUS_ST_FILL).
     - Documents only. bus_err_io in make test-mem covers a failed store fill.
   * - 49
     - The interface's ordering rule named only FENCE, although FENCE.TSO, FENCE.I,
       SFENCE.VMA, satp writes and every LR, SC and AMO wait for the same condition,
       which is visible at the ports.
     - Low
     - The interface names them.
     - make test-fence-order runs FENCE w,o, FENCE iorw,iorw, FENCE.TSO, amoswap.d.rl
       and sc.d.rl.
   * - 50
     - jc_rob's port table gave drain_done_i as no committed store left, without the
       fill wait.
     - Low
     - The jc_rob document now includes it.
     - Documents only.
   * - 51
     - Since row 47, the FENCE.I clean skips an MSHR that holds only stores of the other
       hart. If the other hart stores code to a cold line, fences it with FENCE W,W (which
       ends at the line's last beat) and raises a flag, and the line's install waits behind
       an unsent write-back in its set, a FENCE.I of the hart that saw the flag does not
       write the line back, and its fetch reads the L2's old code. FENCE.I must make every
       store that the hart's loads can see reach its fetches.
     - High
     - Fixed. The clean also waits for every MSHR of either hart that holds stores and has
       received its line's last beat since its allocation, a mark that a read again after a
       back-invalidate keeps. A load sees the other hart's store only in the L1D data or in
       such an MSHR, whose install never waits for memory.
     - fencei_remote in make test-fence-hold: hart 0 fetches the new code after FENCE.I.
       It failed before the fix (the reference model saw the old instruction at C) and
       passes. The jc_dc scoreboard accepts an older value only for a store of the other
       hart whose line had not arrived since the store when the clean started.
   * - 52
     - A failed fill marked its line only for harts whose loads a runahead entry had
       detached. An older load of the hart whose address came late and that looked the line
       up after the failed fill then took the mark with runahead on but read the line again
       with runahead off, so the trap moved to another instruction.
     - High
     - Fixed. A failed fill marks its line for every hart that had a load waiting on it at
       the last beat or later, and for every hart that lost one at an entry, with runahead
       on and off alike.
     - No top-level test has a load whose address comes late. The jc_dc scoreboard marks
       the same harts.
   * - 53
     - A detached load on a wrong path left a mark when its fill failed. A mispredict kill
       is not a hart flush, so the mark stayed until the hart's next flush, and a
       correct-path load of the line took cause 5 where with runahead off it would have
       read the line again.
     - High
     - Not fixed. Listed in the known issues. A load killed before the last beat marks
       nothing, and one waiting at the last beat marks the line with runahead off too.
     - No test.
   * - 54
     - A younger load whose failed fill ended before the runahead entry completed with
       cause 5, was passed over by the period, which drops its exception, and read the line
       again after the exit, so it committed data where with runahead off it traps.
     - High
     - Fixed by the rule of row 52, as the load was waiting at the last beat.
     - ra_err_younger_before in make test-bus-errs, st1 and smt2: failed (the load
       committed data) and passes.
   * - 55
     - The four error marks are shared by both harts and replaced in turn. A fifth failed
       line of one hart, or marks of the other hart, replace a mark, and the loads of that
       line then read it again, so the commit trace can differ from runahead off and one
       hart disturbs the other.
     - High
     - Not fixed. Listed in the known issues.
     - No test fills the table.
   * - 56
     - The commit trace cannot be the same with runahead on and off for an L2 whose error
       comes on one read of a line only. A runahead prefetch can take the failing read, and
       the exit's refetch can move a load's lookup from before the failed read's end to
       after it.
     - Medium
     - Not fixed. Listed in the known issues.
     - The one-shot runs of make test-bus-errs and make test-faults compare on and off
       commit logs for programs whose timing leaves one outcome.
   * - 57
     - A hart's flush outside runahead in the cycle in which the mark table takes a line
       for that hart had no stated outcome.
     - Medium
     - Fixed in the interface (Bus errors). The flush clears the mark of that cycle.
     - The jc_dc scoreboard ends a hart's marks after the lookups of its flush cycle.
   * - 58
     - The interface said that a load behind a FENCE whose killed read failed commits the
       data of a second read, but a load fetched again that looks the line up while that
       read is outstanding joins it and takes cause 5. The architecture document said that
       no younger memory operation issues before a FENCE commits.
     - Low
     - Fixed in both documents.
     - ra_bus_err_fence in make test-faults and ra_err_fence in make test-bus-errs accept
       either outcome and compare on and off commit logs.
   * - 59
     - The interface promises the physical line in POISON_TRAP for a walk, but jc_rob takes
       the PTE's line from the hart's last poisoned walk and falls back to tval when that
       walk was of another page.
     - Low
     - Fixed. The walk's answer carries the PTE's line to the load, store, AMO or fetch, and
       the trap logs the line that its access brought.
     - walk_poison_two and its swap, fetch and store variants in make test-faults, st1 and
       smt2. make test-jc_mmu checks the line of every cause 24 answer.
   * - 60
     - A store of hart 0 waits for a marked MSHR of its line. A store of hart 1 allocates the
       line, a back-invalidate meets that read and waits for its install, and hart 0's
       drain gets no main-pipe slot before the install, so the back-invalidate takes the
       line and hart 0's store needs a third read.
     - High
     - Fixed in jc_dc. An MSHR of a line that a drain or locked access waits on requests
       its install only after that access has joined it. The interface's bound on the
       back-invalidate response names that wait.
     - make test-jc_dc, make test-bi-progress and make test-fence-order (bi runs) pass. No run
       was seen to reach the case.
   * - 61
     - With per-hart queues a hit drain of one hart in MP2 and a miss drain of the other in MP1
       were said to complete in one cycle.
     - Low
     - No fault. Every drain completes in the cycle after its MP2 cycle. The jc_dc document
       said otherwise for misses and was corrected.
     - a_dr_done_time and c_cross_pair in jc_dc_checker, make test-jc_dc.
   * - 62
     - An LR of a hart holding 14 MSHRs waits for the hart's own fills, and an AMO of the other
       hart waits for it at the one locked path.
     - Medium
     - The interface sentence was limited to the drain, fences and satp writes. An LR, SC or
       AMO can wait for one locked access of the other hart. A reserve for the locked
       path would leave 16 busy MSHRs unreachable in runahead.
     - No test.
   * - 63
     - The clearing of the wait flags of a locked read was not defined, and a flag that stays
       set would stop the hart's loads for good.
     - Medium
     - No fault. Every report of the locked read other than RETRY clears them, the WAIT of its
       allocation included. The jc_dc document now says so.
     - make test-jc_dc, make test-smt-litmus.
   * - 64
     - A drain refused by the share retries every cycle and takes main-pipe slots from the
       other hart's drains and from walks, and refused walks of one hart hold both page
       walkers.
     - Medium
     - Fixed for drains: a hart's drain queue issues nothing while its store waits for an MSHR
       that it cannot take yet. The walkers are not changed and are listed in the known
       issues.
     - make test-jc_dc, make test-fence-order.
   * - 65
     - A hart holding fewer than two MSHRs can still be refused while its store or locked
       access waits.
     - Low
     - Fixed in the documents. The store or locked access itself is never refused then
       while the other hart is awake and an MSHR is free. Row 71 gives the wait after a wake.
     - a_share_writer and a_share_writer_awake in jc_dc_checker and formal-jc_dc.
   * - 66
     - A store miss of one hart can share an ARID with a read of the other hart once all 16 IDs
       are busy.
     - Medium
     - The interface claim was limited. Listed in the known issues.
     - No test.
   * - 67
     - st1 was said to be unchanged without a required check.
     - Medium
     - The st1 benches of jc_dc and jc_ra and the st1 runs of make test-core were compared
       before and after. Commit traces were not compared entry by entry, which the known
       issues list.
     - test-jc_dc, test-jc_ra and test-core on st1: same results before and after.
   * - 68
     - With the other hart in WFI or not started, one hart of smt2 has 14 data misses in
       flight, not 16.
     - Medium
     - Fixed in jc_dc for a hart in WFI. jc_rob's sleep state reaches jc_dc, and a hart asleep in
       WFI keeps no MSHR share while no store or walk of it waits for one, so the other hart
       can hold all 16. Its share comes back when it wakes or its store or walk starts to
       wait. A hart that is awake still keeps two.
     - make test-jc_dc checks 16 beside a sleeping hart and 14 beside an awake one.
       share_sleep and share_wake of make test-drain-share hit cp_share_sleep_all.
   * - 69
     - The fetch stop, rule 4 of memory ordering, the jc_dc completion order and the jc_lsu
       port table were worded wrongly.
     - Low
     - Fixed in the documents, and jc_lsu_checker checks the stage of each hart.
     - make test-jc_lsu.
   * - 70
     - A walk that a hart started before its WFI is never cancelled. With the sleeping hart's
       share at zero, the other hart's loads take every MSHR that ends, so the walk's PTE read
       can wait without bound and hold a page walker of both harts.
     - High
     - Fixed in jc_dc. A hart asleep in WFI keeps one MSHR while the walkers hold a walk of
       it, so each PTE read takes the first MSHR that ends. The architecture document names
       the walks under way among what a hart in WFI holds.
     - The walk case of make test-jc_dc: hart 0 holds at most 15 beside the walk, which ends
       within 440 cycles of the first last beat. Passes.
   * - 71
     - The plan bounded the wait of a woken hart's store drain and fences by the first of the
       other hart's MSHRs to end. Two store misses and a FENCE after the wake wait for the
       second, and a hart that holds one MSHR when its share comes back waits for the first
       of all 16.
     - Medium
     - Fixed in the interface (Ordering kept by the core). A hart that wakes while holding k
       MSHRs (k below two) waits at most until the (2 - k)-th of the other hart's MSHRs then
       in flight ends, and the end of an MSHR is defined there.
     - The wake case of make test-jc_dc: two store misses of the woken hart complete within
       40 cycles of the first and second last beats. share_wake of make test-drain-share
       stores to two cold lines and fences after the wake.
   * - 72
     - An LR, SC or AMO of a woken hart can wait for an MSHR that the other hart frees, which
       the interface excluded.
     - Low
     - Fixed in the interface. LR, SC and AMO are named in the exception with its bound, and
       one locked access waits for the other hart's for an MSHR that either hart frees.
     - wake_st_amo, wake_st_lrsc and wake_st_amo2 of make test-drain-share: an AMO, an LR/SC
       pair or two AMOs to cold lines after the wake, within the bound of the first or second
       end of the other hart's reads.
   * - 73
     - The plan said that the other hart takes no freed MSHR until the woken hart holds two.
       It takes one once two less what the woken hart holds stay free, also when the woken
       hart asks for none.
     - Low
     - Fixed in the jc_dc document (MSHR share).
     - a_share_room in jc_dc_checker, make test-jc_dc.
   * - 74
     - The guard of a sleeping hart brought back its share of two for one waiting store, so a
       second free MSHR stayed unused while the other hart was refused, and the store's wait
       depended on how many MSHRs the sleeping hart held.
     - Low
     - Fixed in jc_dc. A hart asleep in WFI keeps exactly one MSHR while its store or walk
       waits, whatever it holds, in the allocation rule, the drain park and mshr_kept_o.
     - The sleep case of make test-jc_dc: the store completes within 40 cycles of the first
       last beat. share_sleep of make test-drain-share hits cp_share_sleep_guard.
   * - 75
     - The MSHR proof compares the share with sleep_i of the same cycle. With the sleep state
       registered, its induction step can start with the flop of hart 1 high and sleep_i low,
       two MSHRs free and hart 1 holding none, where a load of hart 0 takes one, which the
       proof reads as taking the share of an awake hart 1. With its load-pipe assumption left
       on sleep_i, a load of hart 1 in the cycle after its wake could take the one MSHR that
       its own share keeps.
     - High
     - Fixed in the proof. It registers sleep_i itself, checks the share, the refused store and
       mshr_kept_o against that flop, asserts that jc_dc's share reads the same value, and
       assumes no load-pipe request of a hart while jc_dc counts it as asleep.
     - make formal-jc_dc: both tasks pass, the proof by k-induction at depth 4 and the covers
       within 12 steps.
   * - 76
     - With jc_rob's sleep_o read through a flop in jc_dc, a woken hart's share would come back
       one cycle late. In that cycle the other hart can take up to three freed MSHRs, so it
       holds more than 14 reads beside an awake hart, which the wake share checker asserts at
       the read address handshake.
     - Medium
     - Fixed in jc_rob and jc_dc. jc_rob gives sleep_next_o, the next state of its sleep flop,
       and jc_dc registers it, so the flop equals sleep_o and the share follows the sleep and
       the wake in the same cycles as before. Without any lag the rule still fails at the bus
       when the woken hart takes an interrupt, because reads that the other hart was given
       while the hart slept reach the bus up to two cycles after the trap slot
       (wake_edge_ld_irq and wake_edge_st_irq, listed in the known issues).
     - make test-drain-share: the 4 st1 and 23 smt2 runs pass, and every run log, with the
       end cycle and the cycle counts of each hart, is the same as before the change. make
       test-jc_dc and make test-jc_rob pass.
   * - 77
     - The same lag would give a hart the share of an awake hart in its first cycle of sleep.
       While it holds two or more MSHRs and a store or walk of it waits, the other hart could
       then take the one MSHR that the sleeping hart's share keeps.
     - Low
     - Fixed as in row 76.
     - make test-drain-share, as in row 76.
   * - 78
     - The comments of jc_dc_checker and of the MSHR proof said that a hart in WFI has no load
       in the load pipes. With the sleep state registered, this must hold while jc_dc counts
       the hart as asleep.
     - Low
     - Both comments restated.
     - Comments only. make formal-jc_dc assumes it, and make test-jc_dc, which passes,
       checks the share rule that relies on it.
