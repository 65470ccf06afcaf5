# Jicin-SMT

Jicin-SMT is a two-hart simultaneous-multithreading, out-of-order RV64GC application core with
runahead threads, written in Verilog-2005 for the CPU cluster of a server SoC whose cores mostly
wait on DRAM. Two variants come from one source tree: smt2 (`NUM_HARTS=2`) and st1
(`NUM_HARTS=1`). The target is ASAP7 at 360 MHz.

All twelve units are wired in `jc_core` for both variants. st1 and smt2 run the team's programs,
directed, privilege, FP, runahead, memory-system and two-hart programs and random programs, with
the reference model checking every commit (fflags included) and an RVWMO checker judging every
load of shared data. `make cosim` matches Spike on list-walk and sgemm. The core is not finished:
the smt2 share target is missed, no unit passes `make pnr` (nine are routed, all of them
miss setup on paths that cross unit boundaries, and two also between registers), the whole core misses the clock in synthesis,
and some top-level runs fail on listed cases. The figures below and `doc/known_issues.rst` say where
it stands.

## Block diagram

```
             +------------------------------------ jc_core -----------------------------------+
             |                                                                                 |
  APB3  ---->|  jc_biu  APB registers, counters, error log and injection                       |
  AXI4  <===>|  jc_biu  AXI4 master, 16 IDs, write-back and I/O writes, back-invalidate port    |
  BI    <===>|     ^ fills, write-backs             ^ L1I misses                               |
             |     |                                |                                          |
             |  jc_dc  L1D 32 KiB 8-way,         jc_fe  L1I 32 KiB 4-way, ITLB, RVC,          |
             |  16 MSHRs, SECDED                  4-wide decode, per-hart queues <-> jc_bp    |
             |     ^                                |                                          |
             |  jc_lsu  LQ 32, SQ 24,             jc_ren  rename, 192 int / 128 FP registers,  |
             |  forwarding, RVWMO       <-------  16 snapshots, runahead checkpoint            |
             |     ^          jc_mmu  DTLB, L2 TLB,     |                                      |
             |     |          walkers, PMP        jc_iq  queues A, B, memory, FP; register    |
             |     |                                |     files and bypass                     |
             |     +------- P4, P5 ---------------- + ---- P0..P3 jc_ex ---- P6 jc_fp           |
             |                                                                                 |
             |  jc_rob  128 entries, commit 4/cycle, CSRs, traps   jc_ra  runahead controller   |
             +---------------------------------------------------------------------------------+
                   commit trace (4 slots)   interrupts, mtime   err_irq
```

## Features

| unit | built | checked by |
|---|---|---|
| jc_core | all twelve units and the reset synchronizer, st1 and smt2 | `make test-core`, `make test-core-directed`, `make test-core-smt2`, `make sim`, `make cosim`, `make inject` |
| jc_fe | fetch with ICOUNT hart choice, a taken-block handoff between the harts and a fetch stop for WFI, 32 KiB 4-way L1I with parity, ITLB, one miss per hart, FENCE.I and back-invalidates, a fill that a back-invalidate keeps out still serving the fetch that missed; RVC expander, RV64GC decoder, per-hart 32-entry instruction queues | `make test-jc_fe`, `make test-jc_fe_dec` (vectors from the GNU assembler) |
| jc_bp | TAGE with bimodal base and four tagged tables (8K entries), 1,024-entry BTB, per-hart histories and 16-entry return stacks with repair | `make test-jc_bp` |
| jc_ren | 4-wide rename, bit-vector free lists with per-hart ownership, 16 shared snapshots, runahead checkpoint | `make test-jc_ren`, `make formal` |
| jc_iq | integer queues A and B (20 each), memory queue (24), FP queue (20), one issue module per queue with age-matrix select, speculative load wakeup with cancel in LW, register files 192x64 and 128x64 in flops with INV bits, bypass | `make test-jc_iq` (written from the port table only) |
| jc_ex | three ALUs, branch unit, 3-stage multiplier, radix-4 divider | `make test-jc_ex` |
| jc_fp | 5-stage single and double FMA, divide and square root, conversions, all rounding modes and flags | `make test-jc_fp` (SoftFloat vectors) |
| jc_lsu | LQ 32 and SQ 24, forwarding, store sets, ordering marks, drain with a stage per hart, I/O and atomics at the ROB head, 512-byte runahead cache, runahead loads that hit keep the 4-cycle load-to-use, replay picks in turn, stores counted as drained only once their line is granted | `make test-jc_lsu`, `make test-ra`, `make test-faults`, `make test-fence-order`, `make formal` (store drain) |
| jc_dc | 32 KiB 8-way L1D in 8 SRAM banks, 16 merging MSHRs, two kept for each awake hart in smt2 and all 16 open to one hart while the other sleeps in WFI, a 4-entry drain queue per hart, 8-entry write-back buffer, SECDED on data and tags, locked path for LR, SC and AMOs, a FENCE.I clean that waits only for the fencing hart's store fills and for stores whose line has arrived, error marks that give a failed fill's bus error to the loads that waited on it, runahead or not, back-invalidates that let every store, atomic, LR/SC pair and walk finish within two reads of its line, runahead prefetch | `make test-jc_dc` (written from the port table only), `make test-bi-progress`, `make test-bus-errs`, `make test-fence-hold`, `make formal` (MSHRs) |
| jc_mmu | shared L1 TLB, DTLB, 1,024-entry L2 TLB, two Sv39 walkers with walk cache, PMP and PMA, entries pinned until their retried access replays, cause 24 for a walk that reads a poisoned PTE | `make test-jc_mmu`, `make test-faults` |
| jc_rob | 32 rows of four, four-wide commit with alternating priority, precise traps, M, S and U modes with delegation, satp and the PMP CSRs, interrupts with the hold-off rule, fences that wait for their own hart's drain before they claim the shared fence sequencer, POISON_TRAP with the physical line, commit trace with each FP instruction's accrued flags | `make test-jc_rob`, `make test-fence-order`, `make test-fence-hold`, `make formal` (commit choice) |
| jc_ra | per-hart runahead entry with short, useless and overlap filters (the last on per-MSHR marks of each hart's early prefetches), checkpoint, exit and counters, one entry decision per blocking load across its exit, whose fill's bus error reaches the load | `make test-jc_ra`, `make test-faults`, `make ra-sweep`, `make test-ra`, `make test-ra-smt2`, `make planted-ra` |
| jc_biu | AXI4 master (16 data misses, both L1I misses and an I/O read in flight), write-back ordering, per-requester buffers, back-invalidate port, APB register map, APB outputs and err_irq_o that reset at a clock edge | `make test-jc_biu`, `make test-faults`, `make formal` (read IDs, write-back order) |
| testbench | AXI4 L2 and memory model with error windows (one-shot too), held responses and a second agent, back-invalidate source that can take a line back after each fill or read, a store-order check at I/O marks, interrupt and timer source, APB driver, protocol and trace checkers, bound runahead, two-hart and FP checkers, reset in traffic | `make test-tb` (self-test) |
| reference model | per-hart RV64IMAFDC commit model with M, S and U modes, Sv39 and PMP, its own IEEE arithmetic, DPI-C checking, an RVWMO checker for shared data (FP loads included), programs, kernels, directed, privilege, FP, litmus and runahead programs, random program generators | `make test-refmodel`, `make test-fp-vectors` (softfloatpy), `make test-rvwmo`, `make test-core-directed-refmodel` |
| protocol models | Murphi models of the L1/L2 messages and of the L1D pipeline, checked against the rules as they now stand | `make model` (not in CI) |

## Measured results

| figure | value | measured by |
|---|---|---|
| st1 programs against the reference model, commit by commit, with random backpressure, out-of-order responses and back-invalidates: the team's programs and kernels, the privilege programs, 8 random programs, 5 random privilege programs and two resets in traffic | 34 of 34 runs pass | `make test-core` |
| directed st1 programs (interrupts under load, bus errors, I/O order, FENCE.I over dirty code, page crossing, back-invalidates, resets, error injection) | 30 of 30 runs pass; 8 of 8 commit logs match Spike | `make test-core-directed` |
| smt2 pairs, each hart checked commit by commit, three of them with a shared region judged by the RVWMO checker | 13 of 13 pairs pass | `make test-core-smt2` |
| F and D programs, sgemm, FP kernels, FP in S and U mode under Sv39, FP to I/O and random FP programs on st1, smt2 FP pairs and an FP litmus run, with fflags compared at every FP commit | st1 18 of 18 runs pass, 15 of 15 commit logs match Spike; smt2 6 of 6 pass | `make test-core-fp` |
| FMA issue on P6, 256 dependent and 256 independent FMADD.D | 5.05 cycles each (latency 5) and 0.92 a cycle (one a cycle) | `make test-core-fp` |
| runahead invariants and corner cases: on and off commit logs, the bound checker, every corner case of the requirements and the runahead review rows | st1 15 of 16 and smt2 5 of 6 runs pass; ra_overlap (hash-probe at reset values) and ra_both_full fail on listed cover points, which ra_overlap_early and ra_both_full_thr0 hit | `make test-ra`, `make test-ra-smt2` |
| litmus (MP, SB, LB, S, R, 2+2W, CoRR with no ordering, fences, and acquire and release), contention and hart isolation on smt2 | litmus 19 of 19, no forbidden outcome; contention 2 of 2; isolation 10 of 10 | `make test-smt-litmus`, `make test-smt-contention`, `make test-smt-isolation` |
| back-invalidates that meet a filled line or a waiting access: load order over 1,500 versions of a line, and a store, AMO, LR/SC loop, fetch and walk whose line is taken back after each read, within 2 reads | st1 8 of 8 and smt2 7 of 7 pass | `make test-bi-progress` |
| a store, an ordering instruction (FENCE w,o, FENCE iorw,iorw, FENCE.TSO, amoswap.d.rl, sc.d.rl) and an I/O mark: the store's line held by the core or the store in memory at the mark; and on smt2, one hart's fence latencies and interrupts while the other hart's stores wait 1,500 cycles for their lines | st1 10 of 10 and smt2 10 of 10 pass; isolation 8 of 8 pass, three of them with every MSHR but the other hart's share holding hart 0's store misses | `make test-fence-order` |
| one hart's FENCE, FENCE.I, SFENCE.VMA or satp write while the other hart's store waits 1,500 cycles for its line, in a FENCE or a load, and a FENCE.I after the other hart's code store whose line install waits | smt2 6 of 6 pass, each fence in fewer than 100 cycles | `make test-fence-hold` |
| one hart's store, AMO or LR/SC on a line taken back after each read while the other hart's 64 store misses hold the MSHRs (both ways), both harts' 64 store misses each to their own or the same lines, runahead filters, prefetch cap and fetch stop beside the other hart's store misses, st1 store misses with fences and LR/SC, one hart's 40 misses while the other sleeps in WFI (16 in flight, on smt2 and st1), and a hart's store, fence, load, AMO, LR/SC or two AMOs after it wakes, or its stores while it sleeps, beside the other hart's 16 misses, sleeps of a few cycles with MEIP pending from 3 cycles before to 16 cycles after the WFI beside the other hart's 14 to 16 misses, and page walks that run on while their hart sleeps | st1 4 of 4 and smt2 30 of 32 pass (wake_edge_ld_irq and wake_edge_st_irq fail, see the known issues: the other hart's 15th read reaches the bus up to 2 cycles after the woken hart's trap slot), each access within 1 read of its line (bound 2), 16 line reads in flight beside a sleeping hart, each woken or sleeping hart's access within 100 cycles of the first end of the other hart's reads (the second end for the second of two AMOs), each short-slept hart's first access within 100 cycles of the (2 - k)-th end, each resume within 100 cycles of MEIP pending, and each PTE read of a sleeping hart within 100 cycles of the first end of a read open when jc_dc took it | `make test-drain-share` |
| bus errors on blocking and younger loads in runahead and near an exit, translated store bursts that starve parked walk waiters, walks that read a poisoned PTE, the physical line that POISON_TRAP names, also after two poisoned walks of one hart or while the other hart's poisoned walk awaits its trap, reset between clock edges with an APB read open | st1 20 of 20 and smt2 21 of 21 pass | `make test-faults` |
| bus errors on younger and blocking loads in runahead, on loads behind a fence and on LR, SC and AMO fills, and POISON_TRAP of poisoned loads under Sv39 | st1 19 of 19 and smt2 13 of 13 pass | `make test-bus-errs` |
| memory-system review rows, bus errors on walks, I/O loads and stores, write-backs and store fills, Svade, superpages, ASIDs, SFENCE.VMA forms, two walks at once, four back-invalidates at once, DTLB thrash | 21 of 21 and 1 of 1 pass | `make test-mem`, `make test-mem-smt2` |
| injected errors, SEED=7, each armed at a random point and given a verdict | 17 injections, 17 pass | `make inject SEED=7` |
| st1 against Spike | list-walk 49,222 commits and sgemm 36,968 commits, 0 differences | `make cosim VARIANT=st1 ELF0=...` |
| st1 IPC, L1-resident integer kernel, MEMLAT=300 (target 2.0) | 2.48 (met), in the runahead-on run at MEMLAT=300 and a 14-cycle L2 hit | `make ra-sweep` |
| runahead gain (target 25%): hash-probe, list-walk | 53.5% and 53.5% fewer cycles (met) | `make ra-sweep` |
| runahead cost (target under 2%): intkernel, compute | 0.0% and 0.0% (met) | `make ra-sweep` |
| smt2, compute beside hash-probe, share of its st1 IPC (target 75%), every APB register at reset | 62.6%, not met (compute IPC 1.088 beside hash-probe against 1.738 alone); hash-probe took 161,119 cycles in the same run | `make smt-share` |
| line and branch coverage of the top-level runs (target 90%) | 98.1% of lines and 95.7% of branches (met), from the 376 top-level runs of `make test`; 144 of the 151 planned cover points hit, the rest listed with their reasons | the coverage step of `bash .ci/run` (`make coverage` on the data of `make test`) |
| reference model against Spike, and its FP arithmetic against softfloatpy | 60 integer and 29 FP programs, 0 differences; 972,520 FP vectors, 0 differences | `make test-refmodel`, `make test-fp-vectors` |
| proofs | jc_ren free lists and checkpoint, jc_dc MSHRs, jc_biu read IDs, jc_rob commit choice and jc_lsu store drain (4 of 24 entries) by induction; jc_biu write-back and read order bounded at 14 steps | `make formal` |
| unit synthesis at the slow corner, 2,780 ps, with port budgets of 1,150 ps each side and 420 ps for the route between units | 12 of 13 units miss, from jc_iq by 330 ps to jc_mmu by 1,289 ps; jc_fe_decode meets it by 7 ps. The failing paths cross unit boundaries, most from an input straight to an output. Measured on earlier RTL of jc_dc, jc_lsu, jc_fe, jc_ra, jc_mmu, jc_biu and jc_rob | `make synth-units` |
| whole core at the slow corner (smt2), same script and settings as the units | misses 2,780 ps by 306 ps by the layout estimate, inside jc_fp's divider, 1,332,472 cells, with the earlier port budgets and on earlier RTL; not run again | `make synth-core` |
| layout unit by unit at WC and BC, with the 420 ps wire share | No unit passes. 9 of 12 units routed with every net routed and no router violation, all 9 proved equal to their RTL and with their control outputs known after reset; all 9 miss setup on port paths (WC, from jc_ra -530.5 ps to jc_rob -1,351.0 ps), and jc_lsu also between registers at WC (-173.4 ps). jc_mmu (25 violations) and jc_bp (1,244) fail routing at their register-file macros after three reroute passes, jc_iq did not route. Every unit was laid out from RTL the same as this tree's (for jc_dc, the same but for one comment, with a netlist identical byte for byte): jc_dc, jc_rob, jc_mmu, jc_bp 768613a; jc_lsu, jc_ra 7854983; jc_fe 07b2625; jc_ex, jc_fp, jc_iq 8be0cc6; jc_ren 57f5fc0; jc_biu 36b65b4 | `make pnr-unit-UNIT` (table in `doc/physical.rst`) |
| mutants | 30 rows: 25 killed, 3 proved equivalent by eqy (M01, M12, and M19 at one and two harts), 2 waived with their reasons (M24, M28) | `make mutants` |
| bash .ci/run on this 8-core machine, clean clone, empty HOME and compiler cache | 31 minutes 31 seconds and 241.8 CPU-minutes on the otherwise idle machine, where the tree before this landing took 37 minutes 49 seconds and 285.6 CPU-minutes right after it (on an earlier day its earlier commit 67fa8fb took 19 minutes 28 seconds and 145.2 CPU-minutes, and 71 minutes 55 seconds pinned to two of its cores; see the known issues, CI time) (limit 120 minutes) | `bash .ci/run` (`make ci`, then `make coverage`) |
| disk that bash .ci/run uses at its peak, on a clean clone | 2,635 MB in its build folder (11,742 MB before it ran with SLIM=1); it refuses to start with less than 3,200 MB free | `bash .ci/run` |

The kernels: hash-probe makes 3,000 probes into a table of 16,384 slots of 64 bytes (1 MiB),
each probe address from a random-number step, with a multiply and a shift-xor per probe as
independent work. Each probe computes its slot from the key with a second multiply, compares
the slot's key with a branch and, on a match (seven probes in eight), loads the slot's value.
As compiled (`build/refmodel/cases/hart0/hashprobe.elf`, the binary that `make ra-sweep`
runs), a probe is 32 instructions on a match and 27 otherwise, 31.4 on average. list-walk walks 1,024 lists of two 64-byte nodes scattered over 256 KiB, and
for each node also loads a record from a 256 KiB table at an address that does not depend on the
chain, then mixes and stores back into the node. intkernel makes 48 passes over a 4 KiB table
and compute multiplies two 24x24 int32 matrices, both in the L1D.

## Using it

```
make lint        # Verilator -Wall and slang on every unit and jc_core, one and two harts
make elab        # synthesis read of every unit and jc_core: no latch, loop, undriven or multiply driven net
make test        # unit tests on Verilator and the simulator, top-level tests on Verilator
make test-full   # make test with every seed and pair, then the longer runahead and litmus lists
make formal      # SymbiYosys proofs
make mutants     # one-line RTL faults against the unit tests
make sim VARIANT=st1 ELF0=prog.elf MEMLAT=300               # one program per hart, prints cycles, IPC and counters
make sim VARIANT=smt2 ELF0=a.elf ELF1=b.elf MEMLAT=300
make cosim VARIANT=st1 ELF0=prog.elf                        # also compares every commit with Spike
make ra-sweep    # kernels with runahead on and off, cycle ratios against the targets
make coverage    # line and branch coverage of the top-level runs
make synth       # synthesis at the slow corner, unit by unit, then jc_core once
make synth-units # the units alone
make synth-core  # the whole core, with its latest paths
make inject SEED=7   # errors injected through ERR_INJ, each judged by the commits and error registers
make smt-share   # compute's share of its st1 IPC beside hash-probe on smt2, with the load-pipe and grant monitors
make planted-ra  # the runahead runs against deliberate test bugs planted in copies of jc_ra
make pnr         # synthesis, placement, routing, equivalence and reset-from-X of each unit (not in CI)
make model       # Murphi protocol models (not in CI)
```

`make pnr` lays out unit by unit from one config (`syn/config.mk`) and one SDC
(`syn/jc_unit.sdc`), because the whole core (about 1.3 million cells) is far past the 40,000
cells that can be laid out whole. `doc/physical.rst` describes it.

The test command is `bash .ci/run`, which installs what it uses and runs `make ci`, which is
`make test`, `make formal`, `make lint`, `make elab` and `make mutants` in one parallel make,
the longest top-level runs first once both top-level models are built, then `make coverage`
over the data of `make test`. It runs them with `SLIM=1`, which removes what
a target has used and no longer reads, such as the object files of a linked Verilator model
and each mutant row's copy of the tree. The team's programs are built by
`make test-refmodel` under `build/refmodel/cases`.

Spike comes from the PyPI package `spike` 0.0.5.dev20, which reports itself as
`0.0.5.dev20+pyspike`; it needs `--isa=rv64imac_zicntr` for the counter CSRs and the
Debian package `device-tree-compiler`. See `doc/reference_model.rst`. `.ci/run` also installs the
Debian package `ccache`, through which Verilator's C++ compiles go when it is present.

The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst`: ports, bus contract, register map and reset, enough to verify the core from.
- `doc/architecture.rst`: the units, pipeline, recovery, ordering rules and unit interfaces.
- `doc/design_review.rst`: faults found in the plan and their fixes.
- `doc/verification_plan.rst`: the reference model, invariants, corner cases and cover points.
- `doc/physical.rst`: the unit-by-unit layout, its port budgets and results.
- `doc/known_issues.rst`: what is missing or failing.
- `sw/include/jc_regs.h`: the APB register map for software.
