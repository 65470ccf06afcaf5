# Jicin-SMT

Jicin-SMT is a two-hart simultaneous-multithreading, out-of-order RV64GC application core with
runahead threads, written in Verilog-2005 for the CPU cluster of a server SoC whose cores mostly
wait on DRAM. Two variants come from one source tree: smt2 (`NUM_HARTS=2`) and st1
(`NUM_HARTS=1`). The target is ASAP7 at 360 MHz.

The units are being built one by one against a fixed specification, and **the core is not yet
integrated at the top level**: there is no `jc_core`, so no program runs on the RTL and none of the
core-level targets (IPC, runahead gain, SMT fairness, error injection) is measured yet. Each unit
listed as built below has its own testbench. `doc/known_issues.rst` lists what is missing.

## Block diagram

```
             +--------------------------- jc_core (not integrated yet) ---------------------------+
             |                                                                                   |
  APB3  ---->|  jc_biu  APB registers, counters, error log and injection                         |
  AXI4  <===>|  jc_biu  AXI4 master, 16 IDs, write-back and I/O writes, back-invalidate port      |
  BI    <===>|     ^ fills, write-backs             ^ L1I misses                                 |
             |     |                                |                                            |
             |  jc_dc  L1D 32 KiB 8-way,         jc_fe  L1I 32 KiB 4-way, ITLB, RVC,            |
             |  16 MSHRs, SECDED                  4-wide decode, per-hart queues <-> jc_bp TAGE |
             |     ^                                |                                            |
             |  jc_lsu  LQ 32, SQ 24,             jc_ren  rename, 192 int / 128 FP registers,    |
             |  forwarding, RVWMO       <-------  16 snapshots, runahead checkpoint              |
             |     ^          jc_mmu  DTLB, L2 TLB,     |                                        |
             |     |          walkers, PMP        jc_iq  queues A, B, memory, FP; register files|
             |     |                                |                                            |
             |     +------- P4, P5 ---------------- + ---- P0..P3 jc_ex ---- P6 jc_fp             |
             |                                      |                                            |
             |  jc_rob  128 entries, commit 4/cycle, CSRs, traps   jc_ra  runahead controller     |
             +-----------------------------------------------------------------------------------+
                   commit trace (4 slots)   interrupts, mtime   err_irq
```

## Features built so far

| unit | built | checked by |
|---|---|---|
| shared definitions | widths, micro-op layout, causes, CSR addresses, APB map (`rtl/include`), RAM wrappers mapping to ASAP7 macros, reset synchronizer, FIFO (`rtl/common`) | `make test-common` |
| jc_fe | fetch with ICOUNT hart choice, 32 KiB 4-way L1I with parity, ITLB, one miss per hart, FENCE.I and back-invalidates; RVC expander, RV64GC decoder, per-hart 32-entry instruction queues | `make test-jc_fe`; `make test-jc_fe_dec` with vectors from the GNU assembler and disassembler |
| jc_bp | TAGE with bimodal base and four tagged tables (8K entries), 1,024-entry BTB, per-hart histories and 16-entry return stacks with repair | `make test-jc_bp` |
| jc_ren | 4-wide rename, bit-vector free lists with per-hart ownership, 16 shared snapshots, runahead checkpoint | `make test-jc_ren`, `make formal` |
| jc_ex | three ALUs, branch unit, 3-stage multiplier, radix-4 divider, both kills | `make test-jc_ex` |
| jc_fp | 5-stage single and double FMA, divide and square root, conversions, all rounding modes and flags | `make test-jc_fp`, vectors from SoftFloat |
| jc_lsu | LQ and SQ, forwarding, store sets, ordering marks, drain, I/O and atomics at the ROB head, runahead cache | lint and elab only; its unit test fails (known issues) |
| jc_mmu | shared L1 TLB, DTLB, 1,024-entry L2 TLB, two Sv39 walkers with walk cache, PMP and PMA | `make test-jc_mmu` |
| jc_rob | 32 rows of four, four-wide commit with alternating priority, precise traps, M-mode CSRs, interrupts with the hold-off rule, commit trace | `make test-jc_rob` |
| jc_ra | per-hart runahead entry with short, overlap and useless filters, checkpoint, exit and counters | `make test-jc_ra` |
| jc_biu | AXI4 master (16 data misses, both L1I misses and an I/O read in flight), write-back ordering, back-invalidate port with line-address responses, APB register map | `make test-jc_biu` |
| testbench | AXI4 L2 and memory model, back-invalidate source, interrupt and timer source, APB driver, protocol checkers, commit-trace monitor | `make test-tb` (self-test) |
| reference model | per-hart RV64IMAC M-mode commit model with DPI-C checking, programs and kernels, random program generator | `make test-refmodel`, compared with Spike |
| protocol models | Murphi models of the L1/L2 messages and of the L1D pipeline | `make model` (outside CI) |

jc_dc and jc_iq are not in the tree yet.

## Measured results

| figure | value | measured by |
|---|---|---|
| reference model against Spike | 45 programs, 758,778 instructions, 0 differences | `make test-refmodel` |
| unit synthesis at the slow corner, 2,780 ps clock, slack by the synthesis tool's layout estimate | jc_fe +4 ps, jc_fe_decode +281 ps, jc_bp +21 ps, jc_ren +7 ps, jc_ex +8 ps, jc_fp +34 ps, jc_mmu +55 ps, jc_rob +50 ps, jc_ra +139 ps, jc_biu +65 ps; jc_lsu misses by 712 ps | `make synth` |
| branch predictor, period-7 loop after warm-up | 100.0% (bimodal alone 85.7%) | `make test-jc_bp` |
| mutants | 21 of 30 rows drawn: 18 killed, 2 proved equivalent by eqy, 1 waived as equivalent with its reason in `dv/mutants/mutants.tsv` | `make mutants` |

The core-level targets (st1 IPC of at least 2.0, runahead gain of at least 25%, SMT keeping 75% of
single-hart IPC, error recovery identical to Spike) are not measured, because the core is not
integrated.

## Using it

```
make lint        # Verilator -Wall and slang on every unit, one and two harts
make elab        # synthesis read of every unit: no latch, loop, undriven or multiply driven net
make test        # unit tests on Verilator and the simulator, reference model against Spike
make formal      # SymbiYosys proofs
make mutants     # one-line RTL faults against the unit tests
make synth       # unit synthesis at the slow corner
make model       # Murphi protocol models (not in CI)
```

The test command is `bash .ci/run`, which installs what it uses and runs `make lint`, `make elab`,
`make test`, `make formal` and `make mutants`. `make sim`, `make cosim`, `make ra-sweep`,
`make inject`, `make coverage` and `make pnr` need the integrated core and stop with a message.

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
