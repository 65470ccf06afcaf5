Reference model
===============

The reference model is a per-hart architectural commit model of the core. It was written from The RISC-V
Instruction Set Manual, Volume I (Unprivileged ISA) and Volume II (Privileged Architecture), and it shares no code
with Spike or any other simulator. The testbench steps it once for every slot of the commit trace and compares the
slot with what the model expects. A standalone runner executes the same model on a program and writes a commit log
in Spike's format, so the model and Spike check each other on every team program.

Every hart of the model holds its registers, program counter, privilege mode and CSRs. The harts share one memory,
which is separate from the testbench memory that the AXI model reads and writes. Both memories are loaded from the
same ELF files. A store of one hart ends the reservations that the other harts hold on the same 64-byte line, except
that in a shared region only an AMO or SC does, because a plain store reaches the L1D at a time the trace does not show.
Loads in a shared region are judged by the RVWMO checker that the verification plan describes.

+--------------------------------+------------------------------------------------------------+
| Source                         | Contents                                                   |
+================================+============================================================+
| dv/refmodel/jc_ref_hart.*      | Hart state, fetch and the RV64I, M and A instructions      |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_fp.cc       | F and D instructions, fflags, frm and fcsr, mstatus.FS     |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_softfloat.* | IEEE 754 binary32 and binary64 arithmetic                  |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_rvc.cc      | Expansion of compressed instructions                       |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_csr.cc      | CSRs, trap entry and delegation, MRET, SRET and interrupts |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_mmu.cc      | Sv39 translation, PMA and PMP checks, PMP CSRs             |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_system.*    | Shared memory, reservations and the trace check            |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_rvwmo.*     | RVWMO checker of the loads and stores of shared regions    |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/tests/             | Self-test of the RVWMO checker on hand-made traces         |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_config.cc   | ISA strings, misa and names                                |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_log.*       | Commit log lines in Spike's format                         |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_iss.cc          | Standalone runner                                          |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_selftest.cc | Self-test of the trace check through the DPI functions     |
+--------------------------------+------------------------------------------------------------+
| dv/refmodel/jc_ref_fpvec.cc    | Runner of the FP arithmetic on test vectors                |
+--------------------------------+------------------------------------------------------------+
| dv/common/                     | ELF loader, sparse memory, DPI functions and their package |
+--------------------------------+------------------------------------------------------------+

Scope
-----

The model implements RV64IMAFDC with Zicsr, Zifencei and Zicntr in M, S and U modes, with Sv39 translation under the
Svade rules and 16 PMP entries. An instruction or CSR that the core has and the model does not implement yet stops
the check with the message "unimplemented in the reference model", so it always fails and never passes unchecked.

+-----------------------------------------+--------------------------------------------------------------+
| Area                                    | Status                                                       |
+=========================================+==============================================================+
| RV64I, M, A and C, FENCE, FENCE.I       | Implemented                                                  |
+-----------------------------------------+--------------------------------------------------------------+
| ECALL, EBREAK, MRET, SRET, WFI,         | Implemented in every mode, with the TSR, TW and TVM traps    |
| SFENCE.VMA                              |                                                              |
+-----------------------------------------+--------------------------------------------------------------+
| Exceptions                              | Illegal instruction, breakpoint, environment call from each  |
|                                         | mode, misaligned load, store and AMO, access faults, page    |
|                                         | faults, delegation to S mode through medeleg                 |
+-----------------------------------------+--------------------------------------------------------------+
| Interrupts                              | MSI, MTI, MEI, SEI inputs and the software-written SSIP,     |
|                                         | STIP and SEIP bits, taken to M mode or delegated to S mode   |
|                                         | through mideleg                                              |
+-----------------------------------------+--------------------------------------------------------------+
| Machine CSRs                            | mstatus, misa, medeleg, mideleg, mie, mip, mtvec,            |
|                                         | mcounteren, mcountinhibit, menvcfg, mscratch, mepc, mcause,  |
|                                         | mtval, mcycle, minstret, mhpmcounter3 to 31 and mhpmevent3   |
|                                         | to 31 (hardwired zero), mvendorid, marchid, mimpid, mhartid, |
|                                         | mconfigptr, pmpcfg0 to 14 (even), pmpaddr0 to 63             |
+-----------------------------------------+--------------------------------------------------------------+
| Supervisor CSRs                         | sstatus, sie, sip, stvec, scounteren, senvcfg, sscratch,     |
|                                         | sepc, scause, stval, satp                                    |
+-----------------------------------------+--------------------------------------------------------------+
| Translation and protection              | Sv39 with 4 KiB, 2 MiB and 1 GiB pages, MPRV, SUM, MXR, the  |
|                                         | A and D faults of Svade, PMP with OFF, TOR, NA4 and NAPOT    |
|                                         | and the L bit, PMP checks of PTE reads                       |
+-----------------------------------------+--------------------------------------------------------------+
| Counters                                | cycle, time, instret, with mcounteren and scounteren         |
+-----------------------------------------+--------------------------------------------------------------+
| F and D instructions, fflags, frm, fcsr | Implemented, with mstatus.FS and NaN boxing                  |
+-----------------------------------------+--------------------------------------------------------------+

The model has no TLB. It walks the page tables on every fetch, load and store, so it behaves as if every PTE store
were followed by SFENCE.VMA, and SFENCE.VMA itself has no effect beyond its privilege checks. A program that
changes a PTE and uses the page again without SFENCE.VMA may legitimately see the old translation on the core, and
the model then reports a difference. Every team program fences after a PTE store.

An ISA string selects the extensions. The DPI functions configure the model as the core (RV64IMAFDC with M, S and U
modes), so misa and the mstatus FS field read as the core's. Every floating-point instruction and every access of
fflags, frm and fcsr raises an illegal-instruction exception while FS is Off.

Floating point
--------------

The model's arithmetic is its own exact implementation of IEEE 754 binary32 and binary64 in C++
(jc_ref_softfloat.cc), which uses no host FPU. Each operation forms the exact result, or the exact result down to a
sticky bit well below the rounding point, and rounds it once. FMA is fused. ``make test-fp-vectors`` checks every
operation against softfloatpy. The model follows the unprivileged specification's F and D chapters, with the
choices below.

+----------------------------+---------------------------------------------------------------------------+
| Item                       | Rule                                                                      |
+============================+===========================================================================+
| NaN results                | Always the canonical NaN (0x7fc00000, 0x7ff8000000000000). A signalling   |
|                            | NaN operand raises NV. FMIN and FMAX return the other operand when one is |
|                            | a NaN.                                                                    |
+----------------------------+---------------------------------------------------------------------------+
| NaN boxing                 | Single results and FLW values are written with bits 63 to 32 set. A       |
|                            | single operand without them reads as the canonical NaN, except in FMV.X.W |
|                            | and FSW, which take the low 32 bits as they are.                          |
+----------------------------+---------------------------------------------------------------------------+
| Underflow                  | Tininess is detected after rounding. UF needs a tiny and inexact result.  |
+----------------------------+---------------------------------------------------------------------------+
| Infinity times zero in FMA | NV, also when the addend is a quiet NaN.                                  |
+----------------------------+---------------------------------------------------------------------------+
| FCVT to an integer         | NaN and values above the range give the largest value, values below it    |
|                            | the smallest, with NV and without NX. W and WU results are sign-extended. |
+----------------------------+---------------------------------------------------------------------------+
| Rounding mode              | A static mode of 5 or 6, and the dynamic mode while frm holds 5, 6 or 7,  |
|                            | are illegal in every instruction with an rm field, FCVT.D.S and FCVT.D.W  |
|                            | included. frm keeps all three bits that are written.                      |
+----------------------------+---------------------------------------------------------------------------+
| mstatus.FS                 | Set to Dirty by an instruction that writes an FP register, raises a flag  |
|                            | or writes fflags, frm or fcsr. FP stores, moves and compares to integer   |
|                            | registers and reads of the FP CSRs without a flag leave it as it is. SD   |
|                            | reads 1 exactly when FS is Dirty.                                         |
+----------------------------+---------------------------------------------------------------------------+
| Misaligned FP accesses     | FLW, FLD, FSW, FSD and their compressed forms trap on any misaligned      |
|                            | address, as the integer accesses do.                                      |
+----------------------------+---------------------------------------------------------------------------+

Trace check rules
-----------------

jc_ref_check steps the hart by one trace slot and compares every field that the model can know. The model cannot
know the cycle on which something happens, so the following rules apply.

+-------------------------------+----------------------------------------------------------------------+
| Case                          | Rule                                                                 |
+===============================+======================================================================+
| Interrupt slot                | Accepted when the interrupt is pending and enabled in the model at   |
|                               | that slot: its mip and mie bits are set, and either it is not        |
|                               | delegated and the hart is below M mode or MIE is set, or it is       |
|                               | delegated and the hart is in U mode, or in S mode with SIE set. Its  |
|                               | tval must be zero. Priority among several ready interrupts is not    |
|                               | checked.                                                             |
+-------------------------------+----------------------------------------------------------------------+
| Interrupt never taken         | An interrupt that stays pending and enabled for more than 4,096      |
|                               | commits of its hart is reported.                                     |
+-------------------------------+----------------------------------------------------------------------+
| cycle, time, instret, mcycle, | The value read comes from the slot's rd_data and the model continues |
| minstret reads                | with it. A write to mcycle or minstret is still modelled.            |
+-------------------------------+----------------------------------------------------------------------+
| mip reads                     | The MSIP, MTIP and MEIP bits, and SEIP when software has not set     |
|                               | it, come from the slot. The other bits must match.                   |
+-------------------------------+----------------------------------------------------------------------+
| Loads below 0x8000_0000 (I/O) | The value comes from the slot. The address must match. The model     |
|                               | decides what is I/O on the physical address, after translation.      |
+-------------------------------+----------------------------------------------------------------------+
| Loads of a shared region      | The value comes from the slot once the RVWMO checker accepts it,     |
|                               | because the order in which the harts see each other's stores depends |
|                               | on timing. A refusal is reported as a mismatch that starts with      |
|                               | "RVWMO checker".                                                     |
+-------------------------------+----------------------------------------------------------------------+
| Loads of data the other hart  | Refused, because no check could judge the value.                     |
| wrote outside shared regions  |                                                                      |
+-------------------------------+----------------------------------------------------------------------+
| SC                            | A failure in the slot is always accepted. A success is accepted only |
|                               | when the model holds a reservation for the same address.             |
+-------------------------------+----------------------------------------------------------------------+
| Access fault from a bus error | Refused by default. After jc_ref_accept_bus_faults(1), an            |
|                               | instruction access fault at a fetch, a load access fault at a load   |
|                               | or LR, and a store access fault at an SC or AMO are accepted with    |
|                               | the address as tval, and the SC or AMO then writes nothing. Once the |
|                               | testbench has named its failing read windows, an instruction access  |
|                               | fault is accepted only with tval at the first part of the            |
|                               | instruction whose line read fails. A line fails when one of its four |
|                               | beat addresses lies in a window.                                     |
+-------------------------------+----------------------------------------------------------------------+
| Store data                    | Only the bytes that st_mask selects are compared. st_addr is the     |
|                               | virtual address.                                                     |
+-------------------------------+----------------------------------------------------------------------+
| Exception slot                | cause and tval must match. insn must match except for an instruction |
|                               | access fault or an instruction page fault. The slot must not write a |
|                               | register or store.                                                   |
+-------------------------------+----------------------------------------------------------------------+
| FP results                    | rd_fp, rd and the 64-bit value must match, single results with their |
|                               | NaN box. A write of f0 is reported. fflags must equal the hart's     |
|                               | accrued flags after every F or D commit, and zero in every other     |
|                               | slot, trap slots included.                                           |
+-------------------------------+----------------------------------------------------------------------+
| Everything else               | Must match exactly: pc, insn, rd_we, rd_fp, rd, rd_data, st_valid,   |
|                               | st_addr, st_mask.                                                    |
+-------------------------------+----------------------------------------------------------------------+

On a mismatch jc_ref_check returns 1, and 2 for an unimplemented instruction. jc_ref_last_error then gives one line
in the form ``hart H pc P insn I: expected ..., seen ...``.

Choices the specification leaves open
-------------------------------------

Where the specification allows a choice, the model takes the one below. The core's specification must make the same
choice, or the model is changed to follow it.

+----------------------------+---------------------------------------------------------------------------+
| Item                       | Choice                                                                    |
+============================+===========================================================================+
| Reset values               | Registers and every CSR field the specification leaves open reset to      |
|                            | zero, so mstatus.MPP reads U, mtvec and stvec read 0, satp is Bare and    |
|                            | every PMP entry is off.                                                   |
+----------------------------+---------------------------------------------------------------------------+
| mtval and stval            | Faulting virtual address for misaligned, access and page faults (the      |
|                            | upper half's address when only the upper half of an instruction faults),  |
|                            | the instruction bits for an illegal instruction (16 bits for a compressed |
|                            | one), the pc for a breakpoint, zero for ECALL and interrupts.             |
+----------------------------+---------------------------------------------------------------------------+
| Exception priority         | A misaligned address is reported before translation. Page faults come     |
|                            | before the access fault of a leaf whose address is outside memory, as the |
|                            | walk's steps order them.                                                  |
+----------------------------+---------------------------------------------------------------------------+
| Access faults              | Physical addresses with any of bits 63 to 40 set. Fetches from I/O (below |
|                            | 0x8000_0000). LR, SC and AMOs to I/O. PTE reads in I/O or above bit 39,   |
|                            | or refused by PMP. Accesses refused by PMP.                               |
+----------------------------+---------------------------------------------------------------------------+
| Sv39 walk                  | A PTE with V clear, W set and R clear, or any of bits 63 to 54 set is a   |
|                            | page fault, as is a pointer at level 0 or a pointer with D, A or U set, a |
|                            | misaligned superpage and a virtual address whose bits 63 to 39 differ     |
|                            | from bit 38. A clear A bit, or a clear D bit on a store, SC or AMO, is a  |
|                            | page fault (Svade). SC translates as a store even when it fails.          |
+----------------------------+---------------------------------------------------------------------------+
| AMOs and LR                | An AMO and SC need W and report store faults. LR needs R (or X with MXR)  |
|                            | and reports load faults.                                                  |
+----------------------------+---------------------------------------------------------------------------+
| PMP                        | Granularity 4 bytes. pmpaddr keeps bits 37 to 0. A pmpcfg write clears    |
|                            | bits 6 and 5 of each byte and W when R is clear, and skips locked bytes.  |
|                            | A locked entry ignores pmpaddr writes, as does the entry below a locked   |
|                            | TOR entry. pmpcfg1 to 15 (odd) are illegal. pmpcfg4 to 14 and pmpaddr16   |
|                            | to 63 read zero. An access that no entry matches passes in M mode only.   |
+----------------------------+---------------------------------------------------------------------------+
| LR and SC                  | LR reserves its physical address. SC succeeds only at that address. SC,   |
|                            | every trap and a store of another hart to the reservation's 64-byte line  |
|                            | end it. A store of the same hart does not. SC fails with 1.               |
+----------------------------+---------------------------------------------------------------------------+
| misa                       | Read-only.                                                                |
+----------------------------+---------------------------------------------------------------------------+
| mstatus                    | SXL and UXL read 2. FS is writable when F or S is present. A write of MPP |
|                            | that names an absent mode leaves MPP unchanged. MRET to S or U and every  |
|                            | SRET clear MPRV.                                                          |
+----------------------------+---------------------------------------------------------------------------+
| sstatus                    | SIE, SPIE, SPP, FS, SUM and MXR are writable. It reads those, UXL and SD. |
+----------------------------+---------------------------------------------------------------------------+
| mtvec and stvec            | Writes clear bit 1, so the reserved modes 2 and 3 read as 0 and 1.        |
+----------------------------+---------------------------------------------------------------------------+
| medeleg, mideleg           | medeleg bits 1 to 9, 12, 13 and 15 are writable. mideleg bits 1, 5 and 9. |
+----------------------------+---------------------------------------------------------------------------+
| sie and sip                | Read mie and mip masked by mideleg. sie writes the delegated bits of mie. |
|                            | sip writes SSIP only, and only when mideleg delegates it. CSRRS and CSRRC |
|                            | on mip and sip start from the software SEIP bit, not the input.           |
+----------------------------+---------------------------------------------------------------------------+
| Interrupt order            | Every interrupt taken to M mode comes before any delegated one. Within    |
|                            | each group the order is MEI, MSI, MTI, SEI, SSI, STI.                     |
+----------------------------+---------------------------------------------------------------------------+
| mcounteren, scounteren     | Bits 0 to 2 are writable. hpmcounter3 to 31 are illegal in every mode.    |
+----------------------------+---------------------------------------------------------------------------+
| mcountinhibit              | CY and IR are writable and stop mcycle and minstret.                      |
+----------------------------+---------------------------------------------------------------------------+
| menvcfg, senvcfg           | Read zero and ignore writes.                                              |
+----------------------------+---------------------------------------------------------------------------+
| satp                       | MODE Bare or Sv39. A write of any other mode changes nothing. ASID has 16 |
|                            | bits and PPN 44.                                                          |
+----------------------------+---------------------------------------------------------------------------+
| mvendorid, marchid, mimpid | Read zero.                                                                |
+----------------------------+---------------------------------------------------------------------------+
| minstret and mcycle writes | The writing instruction does not increment the counter it writes.         |
+----------------------------+---------------------------------------------------------------------------+
| WFI                        | Retires as a no-op in M mode, and in S mode while TW is clear. It is      |
|                            | illegal in U mode and, with TW set, in S mode.                            |
+----------------------------+---------------------------------------------------------------------------+

DPI functions
-------------

dv/common/jc_dpi.h declares the functions with C linkage, and dv/common/jc_dpi_pkg.sv imports them as the package
jc_dpi_pkg. The testbench compiles the files that mk/refmodel.mk lists in JC_DPI_SOURCES, with JC_DPI_INCLUDES.

+--------------------------------------+-------------------------------------------------------------+
| Function                             | Action                                                      |
+======================================+=============================================================+
| jc_mem_load_elf(path, entry)         | Loads the ELF into the testbench memory and into the        |
|                                      | model's memory, returns 0 on success and the entry point.   |
+--------------------------------------+-------------------------------------------------------------+
| jc_elf_symbol(path, name)            | Address of a symbol such as tohost, or -1.                  |
+--------------------------------------+-------------------------------------------------------------+
| jc_mem_read64(paddr)                 | Reads the aligned 8 bytes of the testbench memory that hold |
|                                      | paddr.                                                      |
+--------------------------------------+-------------------------------------------------------------+
| jc_mem_write64(paddr, data, strb)    | Writes the bytes of the aligned 8 bytes that strb selects.  |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_init(num_harts, hart_id_base) | Creates the harts. Memory contents are kept, so you may     |
|                                      | load the ELF files before or after.                         |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_reset_hart(hart, boot_pc)     | Resets one hart to boot_pc in M mode.                       |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_set_irq(hart, mip_bits)       | Interrupt input levels as the core sees them (MSIP bit 3,   |
|                                      | MTIP bit 7, SEIP bit 9, MEIP bit 11).                       |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_set_mtime(mtime)              | Platform timer value.                                       |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_check(hart, pc, insn, ...)    | Steps the hart by one trace slot with the trace fields in   |
|                                      | their port order and compares. Returns 0 on a match.        |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_last_error()                  | The one-line description of the last mismatch.              |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_accept_bus_faults(enable)     | Accepts access faults from bus errors (off at start).       |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_read_error_window(lo, hi)     | Names a read window that answers SLVERR or DECERR, for the  |
|                                      | tval rule of an instruction access fault.                   |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_last_load(addr)               | Returns whether the last checked slot read memory, and its  |
|                                      | physical address. The testbench's I/O load check uses it.   |
+--------------------------------------+-------------------------------------------------------------+
| jc_ref_last_store(paddr)             | Returns whether the last checked slot stored, and the       |
|                                      | physical address of its store, which the trace gives only   |
|                                      | as a virtual address.                                       |
+--------------------------------------+-------------------------------------------------------------+

Standalone runner and Spike
---------------------------

The runner executes an ELF on one hart until the program writes a nonzero value to tohost, and writes the commit
log. Its exit status is 0 when tohost is 1, 1 for any other value, 3 for an unimplemented instruction and 4 when
the program does not finish.

.. code-block:: sh

   build/refmodel/jc_iss --isa=rv64imac --hartid=0 --irq-levels=0x80 --log=model.log PROGRAM.elf
   spike --isa=rv64imac_zicntr --hartids=0 -l --log-commits --log=spike.log PROGRAM.elf

Spike 0.0.5.dev20 (it reports itself as ``0.0.5.dev20+pyspike.g40ac8a8.spike.g591cff16``) needs these details:

+--------------------------------+----------------------------------------------------------------------+
| Need                           | Reason                                                               |
+================================+======================================================================+
| ``--isa=rv64imac_zicntr``      | With ``--isa=rv64imac`` the counter CSRs are illegal.                |
+--------------------------------+----------------------------------------------------------------------+
| ``-l`` with ``--log-commits``  | The commit lines do not show exceptions. ``-l`` adds the exception   |
|                                | lines, and the scripts skip its disassembly lines.                   |
+--------------------------------+----------------------------------------------------------------------+
| The dtc program on the path    | Spike stops with "Failed to run dtc" without it. On Debian it comes  |
|                                | from the package device-tree-compiler.                               |
+--------------------------------+----------------------------------------------------------------------+
| Symbols tohost and fromhost    | Without both Spike never ends the program.                           |
+--------------------------------+----------------------------------------------------------------------+
| No bound by ``--instructions`` | The run stops early once a trap has been taken, so the scripts use a |
|                                | time-out and stop Spike after the store to tohost.                   |
+--------------------------------+----------------------------------------------------------------------+
| Skipping the boot code         | Spike runs five instructions at 0x1000 before the program's entry.   |
+--------------------------------+----------------------------------------------------------------------+

Spike's platform differs from the core's in ways that the programs avoid. Its timer interrupt is pending from reset
(the runner's ``--irq-levels=0x80`` copies that into mip), marchid reads 5, medeleg bits 18 and 19 are writable, a
write of mip is also logged as its own CSR 0x309, and devices answer at some I/O addresses. Spike also accepts the
satp modes Sv48 and Sv57, keeps 54 bits of pmpaddr, sets MPP to U on a write of 2, has debug triggers (tselect)
and logs no write of a locked or absent PMP register. dv/scripts/refmodel_test.py compares the logged writes of the
machine-mode CSRs that the model implements and of stvec, scounteren, senvcfg, sscratch, sepc, scause, stval,
satp, menvcfg and mcountinhibit. A write of sstatus, sie or sip is logged as one of mstatus, mie or mip, as Spike
logs it. PMP writes are checked through the values that the programs read back.

Commit log format
-----------------

The runner writes Spike's format, and a testbench that writes a log for ``make cosim`` must do the same. Each commit
is one line. Each exception is one line, followed by a tval line for every cause except the environment calls.

.. code-block:: text

   core   0: 3 0x0000000080000010 (0x00b50633) x12 0x0000000000000003
   core   0: 3 0x0000000080000012 (0x4505) x10 0x0000000000000001
   core   0: 3 0x0000000080000018 (0x00b2b023) mem 0x0000000080001048 0xfffffffffffffff9
   core   0: exception trap_load_address_misaligned, epc 0x00000000800000ac
   core   0:           tval 0x0000000080001009

A compressed instruction shows four hex digits. An FP destination is named f0 to f31 and shows the register's 64
bits. A store shows its byte address and its value at the access width. An instruction that raises FP flags also
logs the accrued fflags as ``c1_fflags``, and a write of fcsr is logged as its fflags and frm fields, as Spike logs
them.
dv/scripts/cosim.py compares pc, instruction, destination register and value, store address and value, and each
exception's name, epc and tval. It gives Spike F and D (``rv64imafdc_zicntr``) when the program's build attributes
name the D extension. It does not compare load addresses, CSR writes or the privilege field, which the
trace does not carry. Values read from the counters or from I/O are not compared.

.. code-block:: sh

   python3 dv/scripts/cosim.py --program PROGRAM.elf --log HART.log [--hartid N] [--isa rv64imac_zicntr]

Team programs
-------------

The programs are in dv/tests/cases and are built with ``riscv64-unknown-elf-gcc -march=rv64imac_zicsr_zifencei
-mabi=lp64 -O2 -nostdlib -static`` against crt0.S and link.ld. Each is linked twice, at 0x8000_0000 for hart 0
and at 0x8100_0000 for hart 1, into $(BUILD)/refmodel/cases/hart0 and hart1. A program ends by writing 1 to tohost
for a pass and (code << 1) | 1 for a failure. The directed tests compare against constants worked out from the
specification. The kernels compare against a value that a host build of the same C source prints.

+--------------+-----------------------------------------------------------------+---------------+
| Program      | Contents                                                        | Instructions  |
+==============+=================================================================+===============+
| rv64i_alu    | Arithmetic, logic, compares, shifts by 0, 31 and 63, word forms | 555           |
+--------------+-----------------------------------------------------------------+---------------+
| rv64i_branch | Every branch both ways, JAL and JALR links and targets          | 242           |
+--------------+-----------------------------------------------------------------+---------------+
| rv64i_mem    | Every load and store width, sign extension, byte merging        | 558           |
+--------------+-----------------------------------------------------------------+---------------+
| rv64m        | MUL and MULH signs, division by zero and overflow, word forms   | 491           |
+--------------+-----------------------------------------------------------------+---------------+
| rv64a        | Every AMO in both widths, LR and SC success and failure         | 603           |
+--------------+-----------------------------------------------------------------+---------------+
| rv64c        | Every compressed instruction class, largest offsets, hints      | 338           |
+--------------+-----------------------------------------------------------------+---------------+
| traps        | ECALL, EBREAK, illegal and reserved encodings, misaligned and   | 1,331 and 50  |
|              | access faults, MRET, vectored mtvec, a software interrupt, WFI  | traps         |
+--------------+-----------------------------------------------------------------+---------------+
| csr          | CSR instruction forms and machine CSR fields                    | 324           |
+--------------+-----------------------------------------------------------------+---------------+
| misc         | Fences and self-modifying code with FENCE.I                     | 83            |
+--------------+-----------------------------------------------------------------+---------------+
| io           | Loads and stores below 0x8000_0000, fetch from I/O              | 88 and 1 trap |
+--------------+-----------------------------------------------------------------+---------------+
| intkernel    | L1-resident integer kernel with four independent chains         | 138,517       |
+--------------+-----------------------------------------------------------------+---------------+
| hashprobe    | Probes of a 1 MiB hash table built into the image, with         | 94,212        |
|              | independent work                                                |               |
+--------------+-----------------------------------------------------------------+---------------+
| listwalk     | Walk of short linked lists built into the image, with an        | 49,222        |
|              | independent record load per node                                |               |
+--------------+-----------------------------------------------------------------+---------------+
| compute      | 24 by 24 integer matrix multiply                                | 113,958       |
+--------------+-----------------------------------------------------------------+---------------+
| sgemm        | 16 by 16 single-precision matrix multiply, built for RV64IMAFDC | 36,968        |
+--------------+-----------------------------------------------------------------+---------------+
| fpstream     | FMA over two 20 KiB arrays of doubles, a gathered dot product   | 85,443        |
|              | in both precisions with square roots, and divides, built for    |               |
|              | RV64IMAFDC                                                      |               |
+--------------+-----------------------------------------------------------------+---------------+
| fplist       | Walk of 512 three-node lists built into the image, with FP      | 37,089        |
|              | payloads, FP work on a record per node and an FP store into     |               |
|              | each node, built for RV64IMAFDC                                 |               |
+--------------+-----------------------------------------------------------------+---------------+

The instruction counts are those that ``make test-refmodel`` compared on hart 0.

The FP programs below are built with ``-march=rv64imafdc_zicsr_zifencei``, and the model and Spike run them with F
and D. fp_ops.py writes fp_arith, fp_convert, fp_misc and fp_stlf into the build folder. Their expected results and flags come
from softfloatpy, with the canonical NaN and the RISC-V integer results of invalid conversions put in, and each test
checks its result register and then reads and clears fflags.

+--------------+-----------------------------------------------------------------+---------------+
| Program      | Contents                                                        | Instructions  |
+==============+=================================================================+===============+
| fp_arith     | FADD, FSUB, FMUL, FDIV, FSQRT and the four FMA forms in S and D | 26,681        |
|              | at each static rounding mode and the dynamic one, on both       |               |
|              | zeros, subnormals, the largest and smallest normals,            |               |
|              | infinities, quiet and signalling NaNs, random operands and      |               |
|              | singles without their NaN box                                   |               |
+--------------+-----------------------------------------------------------------+---------------+
| fp_convert   | Every FCVT between S, D, W, WU, L and LU at every rounding      | 22,785        |
|              | mode, out-of-range values, infinities and NaNs to integers      |               |
+--------------+-----------------------------------------------------------------+---------------+
| fp_misc      | Sign injection, FMIN, FMAX, FEQ, FLT, FLE, FCLASS and FMV in    | 9,253         |
|              | both directions                                                 |               |
+--------------+-----------------------------------------------------------------+---------------+
| fp_stlf      | Every integer and FP store size and offset against every        | 3,693         |
|              | integer and FP load size and offset of the same doubleword,     |               |
|              | store data from FDIV, checked by the XOR of the loaded values   |               |
+--------------+-----------------------------------------------------------------+---------------+
| fp_csr       | fflags, frm and fcsr with every CSR instruction form, flags     | 1,896 and 39  |
|              | accruing, FS after each kind of instruction, reserved static    | traps         |
|              | and dynamic rounding modes, every FP instruction class and FP   |               |
|              | CSR access with FS Off                                          |               |
+--------------+-----------------------------------------------------------------+---------------+
| fp_mem       | FLW, FLD, FSW and FSD at every offset within a doubleword,      | 1,090 and 30  |
|              | misaligned ones trapping, NaN boxing of loads, stores of        | traps         |
|              | unboxed values, compressed FP loads and stores at their largest |               |
|              | offsets, FMV of boxed and unboxed values                        |               |
+--------------+-----------------------------------------------------------------+---------------+
| fp_spec      | FP operations that would raise every flag on the wrong paths of | 1,170 and 8   |
|              | mispredicted returns, branches and loop exits, FDIV and FSQRT   | traps         |
|              | flushed by frm writes and by traps and issued again at once     |               |
+--------------+-----------------------------------------------------------------+---------------+
| fp_irq       | FDIV, FSQRT and FMA work under every rounding mode with machine | 8,152 and 20  |
|              | interrupts enabled, a handler that counts in an FP register,    | interrupts    |
|              | the same work without interrupts, results and flags compared    |               |
+--------------+-----------------------------------------------------------------+---------------+
| fp_fma_rate  | A chain of 256 dependent FMADD.D and a stream of 256            | 1,134         |
|              | independent ones, timed with mcycle and stored to               |               |
|              | fp_rate_cycles                                                  |               |
+--------------+-----------------------------------------------------------------+---------------+

The privilege programs below are linked for hart 0 only and include priv_test.h, whose handlers record each trap
in the registers that jc_test.h names, step over the trapping instruction and switch modes on request through
ECALL. They are assembled without compressed instructions, so every trapping instruction is 4 bytes long. Under Sv39
they map the program's gigapage twice: at its own address for S mode, and 0x4000_0000 lower with U set for U mode.
Entry 15 of the PMP opens all memory to S and U mode. priv_deleg takes one interrupt to M mode from MTIP, which
must be pending for that part to run (Spike's timer is pending from reset).

+--------------+-----------------------------------------------------------------+---------------+
| Program      | Contents                                                        | Instructions  |
+==============+=================================================================+===============+
| priv_modes   | MRET to each mode, SRET to S and U, ECALL from each mode, MRET, | 1,332 and 38  |
|              | SRET, WFI and SFENCE.VMA where they are illegal, TSR, TW, TVM,  | traps         |
|              | MPRV cleared by MRET, CSR faults by privilege and read-only     |               |
|              | address, absent CSRs, mcounteren and scounteren                 |               |
+--------------+-----------------------------------------------------------------+---------------+
| priv_deleg   | medeleg and mideleg masks, the sstatus, sie and sip views,      | 812 and 23    |
|              | exceptions delegated from U and S mode and kept in M mode,      | traps         |
|              | delegated SSI, STI and SEI in each mode, an interrupt taken to  |               |
|              | M mode ahead of delegated ones, vectored stvec                  |               |
+--------------+-----------------------------------------------------------------+---------------+
| priv_sv39    | 4 KiB, 2 MiB and 1 GiB pages, read-only pages, A and D faults   | 1,520 and 34  |
|              | of loads, stores, LR, SC and AMOs, MXR, SUM, invalid and        | traps         |
|              | reserved PTEs, misaligned superpages, walks into I/O and above  |               |
|              | bit 39, fetch faults including one in an instruction's upper    |               |
|              | half, SFENCE.VMA of each operand form after a PTE store, satp   |               |
|              | writes, U mode with delegated page faults, MPRV                 |               |
+--------------+-----------------------------------------------------------------+---------------+
| priv_pmp     | pmpcfg and pmpaddr fields, NA4, NAPOT and TOR regions from S    | 755 and 17    |
|              | and U mode, a partial match, fetch without X, no match, locked  | traps         |
|              | entries in M mode, a locked TOR entry, PMP checks of PTE reads  |               |
+--------------+-----------------------------------------------------------------+---------------+
| priv_itlb    | S-mode loops under Sv39 that end a page, so that sequential     | 4,857 and 2   |
|              | fetch reaches the next page before it is translated             | traps         |
+--------------+-----------------------------------------------------------------+---------------+

The directed top-level programs below run on the core in ``make test-core-directed``. ``make
test-core-directed-refmodel`` compares each with Spike record by record on the model. alu_corners.py writes
alu_corners.S into the build folder when the program is built.

+-----------------+--------------------------------------------------------------+------------------+
| Program         | Contents                                                     | Instructions     |
+=================+==============================================================+==================+
| alu_corners     | ALU, multiply and divide corner values, word forms, shifts   | 122,681          |
|                 | by 0, 1, 31, 32, 33 and 63, dependent chains, wrong-path     |                  |
|                 | divides                                                      |                  |
+-----------------+--------------------------------------------------------------+------------------+
| branch_nest     | A mispredict on the wrong path of a late branch, calls on    | 23,434           |
|                 | wrong paths, recursion past the return stack, coroutines     |                  |
+-----------------+--------------------------------------------------------------+------------------+
| stlf            | Every store size and offset against every load size and      | 20,332           |
|                 | offset, late-address stores that an early load replays on    |                  |
+-----------------+--------------------------------------------------------------+------------------+
| io_order        | I/O stores and loads of each size to a data and a status     | 621              |
|                 | register, wrong-path I/O loads, fences                       |                  |
+-----------------+--------------------------------------------------------------+------------------+
| fence_i_selfmod | Code rewritten while dirty in the L1D, across lines and in   | 548              |
|                 | an instruction's upper half                                  |                  |
+-----------------+--------------------------------------------------------------+------------------+
| page_cross      | An instruction across a page, a loop across a page, accesses | 897              |
|                 | that leave the base register's page                          |                  |
+-----------------+--------------------------------------------------------------+------------------+
| trap_load       | Exceptions behind misses and divides, wrong-path traps,      | 3,060 and 203    |
|                 | misaligned accesses of each width                            | traps            |
+-----------------+--------------------------------------------------------------+------------------+
| irq_load        | MTIP, MSIP and MEIP under loads, stores, divides, AMOs, LR   | 29,096 and 46    |
|                 | and SC and I/O loads, WFI                                    | interrupts       |
+-----------------+--------------------------------------------------------------+------------------+
| irq_once        | Interrupts against I/O loads and atomics, each of which must | 5,506 and 160    |
|                 | be performed once                                            | interrupts       |
+-----------------+--------------------------------------------------------------+------------------+
| bus_err         | SLVERR and DECERR on loads of each width, on fetches, and on | 447 without      |
|                 | an instruction whose upper half is in the window             | errors           |
+-----------------+--------------------------------------------------------------+------------------+
| wb_err          | Write-backs into a write-error window by eviction and        | 9,217            |
|                 | FENCE.I, which must raise err_irq                            |                  |
+-----------------+--------------------------------------------------------------+------------------+
| bi_traffic      | 768 dirty lines a pass with AMOs and LR and SC under         | 46,286           |
|                 | back-invalidates                                             |                  |
+-----------------+--------------------------------------------------------------+------------------+

dv/scripts/randprog.py writes a random RV64IMC program for a seed. It sets every register, then runs straight-line
blocks and counted loops of ALU, multiply, divide, load, store, compressed and CSR instructions with forward
branches, and takes ECALL, EBREAK, illegal-instruction and misaligned traps that its handler steps over. Loads and
stores stay in a 512-byte data region. The file it writes says that it is generated.

With ``--fp`` the generator mixes F and D instructions into the blocks at about half of the instructions: every
arithmetic, fused, compare, classify, conversion and move instruction at random static and dynamic rounding modes,
FP loads and stores in the data region and compressed ones, FP CSR reads and writes, misaligned FP accesses and FP
instructions issued with FS Off. The FP registers start from a table of special values at the start of the data
region, from which they are reloaded now and then. The other seeds' programs do not change.

With ``--priv`` the generator also runs the blocks in segments of M, S and U mode. Each S or U segment is entered by
MRET and returns to M mode by an ECALL that the machine handler recognizes by x31. U segments lie on pages of their
own. For seven seeds in ten the program maps its first 2 MiB with 4 KiB pages under Sv39, with U set on the U code
and the data, and sets SUM so that S mode reaches the data. A random subset of illegal instruction, breakpoint,
misaligned load and store and load and store page faults is delegated to an S-mode handler. S and U segments add
CSR accesses of their own mode, counter reads (to x0, since their values differ between machines), MRET, SRET, WFI
and SFENCE.VMA where they are illegal, machine CSRs, and, under Sv39, loads and stores to unmapped pages and loads
of supervisor pages from U mode. M segments raise SSIP, STIP or SEIP through mip with its mie bit, a random subset
of which mideleg delegates, and S segments set and clear SIE, so supervisor interrupts are taken to both handlers.
A handler clears the enable bit of an interrupt it takes.

Tests
-----

+------------------------+-----------------------------------------------------------------------------------+
| Target                 | Check                                                                             |
+========================+===================================================================================+
| make test-refmodel     | Runs every integer program on hart 0, the directed tests and compute on hart 1,   |
|                        | the privilege programs, randprog seeds 1 to 20, and randprog ``--priv`` seeds 1   |
|                        | to 10 in the runner and in Spike. It then runs the FP programs and sgemm on hart  |
|                        | 0, the hand-written FP programs on hart 1 and randprog ``--fp`` seeds 1 to 12     |
|                        | with F and D in both. The logs are compared record by record, including           |
|                        | exceptions, privilege, load addresses, the CSR writes named above and the writes  |
|                        | of fflags and frm, and both must end with a store of 1 to tohost. It then runs    |
|                        | cosim.py on the runner's logs of traps and listwalk.                              |
+------------------------+-----------------------------------------------------------------------------------+
| make test-fp-vectors   | Runs every FP operation of the model in S and D on about 970,000 vectors and      |
|                        | compares result and flags with softfloatpy: all pairs of 60 special operands      |
|                        | (triples of 16 for the fused forms) at each of the five rounding modes,           |
|                        | and 2,000 random operand sets per operation and format at each mode, a third of   |
|                        | the FMA addends chosen to cancel the product. softfloatpy's NaN results are       |
|                        | replaced by the canonical NaN, its integer results of invalid conversions by the  |
|                        | specification's, and FMIN, FMAX and FCLASS are computed from its compares and the |
|                        | specification.                                                                    |
+------------------------+-----------------------------------------------------------------------------------+
| make test-refmodel-dpi | Replays a trace from a second copy of the model through the DPI functions, with   |
|                        | jitter in counter and I/O values, and checks that every slot matches, for the     |
|                        | programs of make test-refmodel on hart 0 and the privilege programs. It corrupts  |
|                        | 12 slots of each program one at a time and checks that each is reported, and in   |
|                        | each FP program an FP result's value, its rd_fp bit and a value read from fflags. |
|                        | It also checks the interrupt and bus-fault rules, strobed testbench writes and    |
|                        | two programs on two harts interleaved.                                            |
+------------------------+-----------------------------------------------------------------------------------+

A missing tool, a crash, a time-out, an empty or unreadable log or a program that does not report a pass fails the
test. The last run of ``make test-refmodel`` compared 688,370 instructions of 60 programs and found no difference.

Known limits
------------

- fflags is on the trace but not compared yet, so a flag that the core raises wrongly is reported only when the
  program later reads fflags, fcsr or mstatus. The directed FP programs read fflags after every operation, the random ones at random
  points.
- The model has no TLB (see `Scope`_), so it cannot check that the core keeps a stale translation only where the
  specification allows one. The trace check would report a core that uses a stale translation after a PTE store
  without SFENCE.VMA, which the specification permits.
- The model follows the core's specification where Spike differs (MPP on a write of 2, satp modes, pmpaddr width).
  The privilege programs avoid those cases, so they are compared with Spike nowhere.
- Interrupt priority is not checked in the trace, and the bound of 4,096 commits is the model's, not the core's.
- Loads of shared regions take their values from the trace after the RVWMO checker accepts them, and that checker
  can miss a violation that needs a coherence edge it cannot observe (see the verification plan). A plain store of
  the other hart does not end a reservation in a shared region, so an SC that wrongly succeeds after such a store is
  caught only by the checker. Page-table walks read the model's memory directly, so a hart that walks tables the
  other hart writes is not checked.
- The directed tests rely on some of the choices above (the mtval of EBREAK, medeleg bits 8 and 9, mideleg bits 1,
  5 and 9, mcounteren bits 0 to 2, hpmcounter3 to 31 illegal). If the core's specification chooses otherwise,
  those tests and the model change together.
