# Jicin-SMT

Jicin-SMT is a two-hart simultaneous-multithreading, out-of-order RV64GC application core with
runahead threads, written in Verilog-2005 for the CPU cluster of a server SoC whose cores mostly
wait on DRAM. Two variants come from one source tree: smt2 (`NUM_HARTS=2`) and st1
(`NUM_HARTS=1`). The target is ASAP7 at 360 MHz.

All twelve units are wired in `jc_core` for both variants. st1 and smt2 run the team's programs,
directed programs, privilege programs and random programs with the reference model checking every
commit, and `make cosim` matches Spike on list-walk. The core is not finished: the list-walk
runahead gain, the smt2 share, coverage and whole-core timing targets are not met, no unit has
been placed and routed, and no program with F or D instructions runs on the core, because the
reference model does not have them. The figures below and `doc/known_issues.rst` say where it stands.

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
| jc_fe | fetch with ICOUNT hart choice, 32 KiB 4-way L1I with parity, ITLB, one miss per hart, FENCE.I and back-invalidates; RVC expander, RV64GC decoder, per-hart 32-entry instruction queues | `make test-jc_fe`, `make test-jc_fe_dec` (vectors from the GNU assembler) |
| jc_bp | TAGE with bimodal base and four tagged tables (8K entries), 1,024-entry BTB, per-hart histories and 16-entry return stacks with repair | `make test-jc_bp` |
| jc_ren | 4-wide rename, bit-vector free lists with per-hart ownership, 16 shared snapshots, runahead checkpoint | `make test-jc_ren`, `make formal` |
| jc_iq | integer queues A and B (20 each), memory queue (24), FP queue (20), age-matrix select, speculative load wakeup with cancel in LW, register files 192x64 and 128x64 in flops with INV bits, bypass | `make test-jc_iq` (written from the port table only) |
| jc_ex | three ALUs, branch unit, 3-stage multiplier, radix-4 divider | `make test-jc_ex` |
| jc_fp | 5-stage single and double FMA, divide and square root, conversions, all rounding modes and flags | `make test-jc_fp` (SoftFloat vectors) |
| jc_lsu | LQ 32 and SQ 24, forwarding, store sets, ordering marks, drain, I/O and atomics at the ROB head, runahead cache | `make test-jc_lsu` |
| jc_dc | 32 KiB 8-way L1D in 8 SRAM banks, 16 merging MSHRs, 8-entry write-back buffer, SECDED on data and tags, locked path for LR, SC and AMOs, FENCE.I clean, back-invalidates, runahead prefetch | `make test-jc_dc` (written from the port table only) |
| jc_mmu | shared L1 TLB, DTLB, 1,024-entry L2 TLB, two Sv39 walkers with walk cache, PMP and PMA, entries pinned until their retried access replays | `make test-jc_mmu` |
| jc_rob | 32 rows of four, four-wide commit with alternating priority, precise traps, M, S and U modes with delegation, satp and the PMP CSRs, interrupts with the hold-off rule, commit trace | `make test-jc_rob` |
| jc_ra | per-hart runahead entry with short, overlap and useless filters, checkpoint, exit and counters | `make test-jc_ra`, `make ra-sweep` |
| jc_biu | AXI4 master (16 data misses, both L1I misses and an I/O read in flight), write-back ordering, per-requester buffers, back-invalidate port, APB register map | `make test-jc_biu` |
| testbench | AXI4 L2 and memory model with error windows, back-invalidate source, interrupt and timer source, APB driver, protocol and trace checkers, reset in traffic | `make test-tb` (self-test) |
| reference model | per-hart RV64IMAC commit model with M, S and U modes, Sv39 and PMP, DPI-C checking, programs, kernels, directed and privilege programs, random program generator | `make test-refmodel`, `make test-core-directed-refmodel`, both against Spike |
| protocol models | Murphi models of the L1/L2 messages and of the L1D pipeline, checked against the rules as they now stand | `make model` (not in CI) |

## Measured results

| figure | value | measured by |
|---|---|---|
| st1 programs against the reference model, commit by commit, with random backpressure, out-of-order responses and back-invalidates: the team's programs and kernels, the privilege programs, 20 random programs, 10 random privilege programs and two resets in traffic | 51 of 51 runs pass | `make test-core` |
| directed st1 programs (interrupts under load, bus errors, I/O order, FENCE.I over dirty code, page crossing, back-invalidates, resets, error injection) | 27 of 30 runs pass, 3 listed interrupt-timing failures; 8 of 8 commit logs match Spike | `make test-core-directed` |
| smt2 pairs, each hart checked commit by commit | 10 of 10 pairs pass | `make test-core-smt2` |
| st1 against Spike, list-walk | 49,222 commits, 0 differences | `make cosim VARIANT=st1 ELF0=listwalk.elf` |
| st1 IPC, L1-resident integer kernel, MEMLAT=300 (target 2.0) | 2.48 (met); 2.36 in `make test-core` at MEMLAT=100 with backpressure | `make sim VARIANT=st1 ELF0=intkernel.elf` |
| runahead gain, hash-probe and list-walk (target 25%) | 52.8% (met) and 10.8% (not met) | `make ra-sweep` |
| runahead cost, intkernel and compute (target under 2%) | 0% and 0% | `make ra-sweep` |
| smt2, compute beside hash-probe, share of its st1 IPC (target 75%) | 57.3% (IPC 0.996 against 1.738) | `make sim VARIANT=smt2 ELF0=hashprobe.elf ELF1=compute.elf MEMLAT=300` |
| injected errors, SEED=7 (14 injections) | 6 recovered or reported as the specification asks, 0 failed, 2 not exercised, 6 double-bit errors in tags, TLBs or one parity group reported without a verdict | `make inject SEED=7` |
| line and branch coverage of the top-level runs (target 90%) | not measured again; 89.6% of lines and 83.3% of branches on an earlier tree | `make coverage` |
| reference model against Spike | 60 programs, 0 differences | `make test-refmodel` |
| unit synthesis at the slow corner, 2,780 ps, slack by the synthesis tool's layout estimate | jc_fe +5 ps, jc_fe_decode +281 ps, jc_bp +28 ps, jc_ren +22 ps, jc_iq +13 ps, jc_ex +64 ps, jc_fp +34 ps, jc_lsu +83 ps, jc_dc +16 ps, jc_mmu +71 ps, jc_rob +76 ps, jc_ra +139 ps, jc_biu +103 ps | `make synth UNITS=...` |
| whole core at the slow corner (smt2) | misses 2,780 ps by 561 ps, 1,338,485 cells; latest paths in jc_ex's divider | `make synth-core` |
| mutants | 30 rows: 25 killed, 2 proved equivalent by eqy, 2 waived as equivalent with their reasons in `dv/mutants/mutants.tsv`, 1 without a verdict (M24, listed in the known issues) | `make mutants` |

## Using it

```
make lint        # Verilator -Wall and slang on every unit and jc_core, one and two harts
make elab        # synthesis read of every unit and jc_core: no latch, loop, undriven or multiply driven net
make test        # unit tests on Verilator and the simulator, top-level tests on Verilator
make formal      # SymbiYosys proofs
make mutants     # one-line RTL faults against the unit tests
make sim VARIANT=st1 ELF0=prog.elf MEMLAT=300               # one program per hart, prints cycles, IPC and counters
make sim VARIANT=smt2 ELF0=a.elf ELF1=b.elf MEMLAT=300
make cosim VARIANT=st1 ELF0=prog.elf                        # also compares every commit with Spike
make ra-sweep    # kernels with runahead on and off, cycle ratios against the targets
make coverage    # line and branch coverage of the top-level runs
make synth       # synthesis at the slow corner, unit by unit and jc_core
make synth-core  # the whole core, with its latest paths
make inject SEED=7   # errors injected through ERR_INJ, each judged by the commits and error registers
make model       # Murphi protocol models (not in CI)
```

`make pnr` is not written yet and stops with a message.

The test command is `bash .ci/run`, which installs what it uses and runs `make lint`, `make elab`,
`make test`, `make formal` and `make mutants`. The team's programs are built by
`make test-refmodel` under `build/refmodel/cases`.

Spike comes from the PyPI package `spike` 0.0.5.dev20, which reports itself as
`0.0.5.dev20+pyspike`; it needs `--isa=rv64imac_zicntr` for the counter CSRs and the
Debian package `device-tree-compiler`. See `doc/reference_model.rst`.

The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst`: ports, bus contract, register map and reset, enough to verify the core from.
- `doc/architecture.rst`: the units, pipeline, recovery, ordering rules and unit interfaces.
- `doc/design_review.rst`: faults found in the plan and their fixes.
- `doc/verification_plan.rst`: the reference model, invariants, corner cases and cover points.
- `doc/known_issues.rst`: what is missing or failing.
- `sw/include/jc_regs.h`: the APB register map for software.
