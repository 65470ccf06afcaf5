Front end (jc_fe)
=================

The front end fetches 16 bytes a cycle for one hart, expands compressed
parcels in F3 and decodes up to four instructions a cycle into per-hart
instruction queues that rename reads. This page describes the decode part.

Decode and instruction queues
-----------------------------

F3 passes each 16-bit parcel through ``jc_fe_rvc``, which gives the equivalent
32-bit instruction. In the DE stage, ``jc_fe_decode`` takes a group of up to four
instructions of one hart, decodes each one with its own ``jc_fe_dec`` and writes
the micro-ops into that hart's 32-entry instruction queue. Rename sees the four
oldest entries of every queue and pops up to four entries of one hart a cycle.
The micro-op layout is the ``DU_*`` layout of ``jc_uop.vh``.

Each queue is four banks of eight entries. Entry position *p* lives in bank
*p* mod 4, so the four entries of a group fall in four banks and each bank
needs one write and one read port a cycle. The banks are flops, because each
one holds 1,656 bits and no SRAM macro offers four writes and four reads a
cycle. A queue keeps a head pointer, a tail pointer and a count, and every
entry between head and tail is valid.

Fetch groups
~~~~~~~~~~~~

A group transfers in a cycle where ``de_valid_i[0]`` is set and
``de_ready_o`` is set for ``de_hart_i``. The valid bits must fill from slot 0
(``0001``, ``0011``, ``0111`` or ``1111``) and slot 0 is the oldest
instruction. A hart is ready while its queue holds at most 28 entries, so a
group always fits. Ready comes from flops only. It does not count the entries
that rename pops in the same cycle. It is low while ``rst_ni`` is low and at
the first clock edge after reset ends, so the first group can transfer at the
second edge. A group that does not transfer must be
presented again unless a kill of its hart takes it away.

Kills
~~~~~

A hart flush (``flush_valid_i`` for ``flush_hart_i``) and a front-end redirect
(``redirect_valid_i`` for ``redirect_hart_i``) empty that hart's queue at the
next clock edge and drop a group of that hart that is in DE in the same cycle.
The other hart's queue and group are not touched. Branch kills never reach the
queues. No queued instruction has a branch mask yet, and every queued
instruction is younger than any branch rename has seen, so the fetch logic must
raise ``redirect_valid_i`` for a hart whenever a mispredict redirects it.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Same cycle
     - Outcome
   * - Push and pop on one hart
     - Both take effect. The count changes by pushed minus popped.
   * - Push to a hart with more than 28 entries
     - The group does not transfer, even if rename pops in that cycle.
   * - Kill and push on one hart
     - The kill wins. The queue is empty and the group is dropped.
   * - Kill and pop on one hart
     - The queue is empty. Rename must apply the same kill to the entries it pops.
   * - Kill of one hart, push or pop on the other
     - The other hart's push and pop take effect.
   * - Flush and redirect of the same or different harts
     - Every named hart is emptied.
   * - Fetch fault and an illegal encoding in one slot
     - The micro-op carries the fetch fault's cause.

Ports of jc_fe_decode
~~~~~~~~~~~~~~~~~~~~~

``jc_fe_decode`` has the parameter ``NUM_HARTS`` (2 for smt2, 1 for st1). Slot
*s* of a per-slot vector is in bits ``[W*s+W-1:W*s]``, hart *h* of a per-hart
vector in bits ``[W*h+W-1:W*h]``, and slot *s* of hart *h* of the head window
at index ``4*h+s``. Inputs are sampled at the rising edge of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Core clock.
   * - ``rst_ni``
     - in
     - 1
     - Active-low asynchronous reset. It empties every queue.
   * - ``de_valid_i``
     - in
     - 4
     - Slot holds an instruction. Fills from slot 0.
   * - ``de_hart_i``
     - in
     - 1
     - Hart of the group.
   * - ``de_insn_i``
     - in
     - 4x32
     - Instruction, after expansion for a compressed parcel.
   * - ``de_rvc_i``
     - in
     - 4
     - Instruction came from a 16-bit parcel.
   * - ``de_cinsn_i``
     - in
     - 4x16
     - The 16-bit parcel as fetched. Ignored when ``de_rvc_i`` is clear.
   * - ``de_pc_i``
     - in
     - 4x41
     - PC of the instruction.
   * - ``de_exc_i``
     - in
     - 4
     - Fetch fault on this instruction.
   * - ``de_cause_i``
     - in
     - 4x6
     - Cause of the fetch fault.
   * - ``de_pred_taken_i``
     - in
     - 4
     - Predicted taken.
   * - ``de_pred_target_i``
     - in
     - 4x41
     - Predicted target.
   * - ``de_bpq_i``
     - in
     - 4x6
     - Branch prediction queue index.
   * - ``de_ready_o``
     - out
     - NUM_HARTS
     - Hart accepts a group this cycle. From flops.
   * - ``redirect_valid_i``
     - in
     - 1
     - Front-end redirect, which empties the hart's queue.
   * - ``redirect_hart_i``
     - in
     - 1
     - Hart of the redirect.
   * - ``flush_valid_i``
     - in
     - 1
     - Hart flush, which empties the hart's queue.
   * - ``flush_hart_i``
     - in
     - 1
     - Hart being flushed.
   * - ``iq_count_o``
     - out
     - NUM_HARTSx6
     - Entries in the queue, 0 to 32. From flops. Fetch uses it for ICOUNT.
   * - ``iq_full_o``
     - out
     - NUM_HARTS
     - Queue holds 32 entries. From flops.
   * - ``iq_valid_o``
     - out
     - NUM_HARTSx4
     - Head window slot holds an entry. Slot 0 is the oldest. From flops.
   * - ``iq_uop_o``
     - out
     - NUM_HARTSx4x207
     - Micro-ops of the head window (``DU_W`` bits each). From flops.
   * - ``ren_pop_hart_i``
     - in
     - 1
     - Hart that rename pops from.
   * - ``ren_pop_count_i``
     - in
     - 3
     - Entries popped from that hart's head, 0 to 4. Must not exceed the valid window.

With ``NUM_HARTS`` set to 1, hart inputs must be 0.

Ports of jc_fe_rvc and jc_fe_dec
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both modules are combinational.

.. list-table::
   :header-rows: 1
   :widths: 22 14 6 8 50

   * - Module
     - Port
     - Dir
     - Width
     - Meaning
   * - ``jc_fe_rvc``
     - ``cinsn_i``
     - in
     - 16
     - Parcel.
   * - ``jc_fe_rvc``
     - ``insn_o``
     - out
     - 32
     - Equivalent 32-bit instruction, or zero for an illegal parcel.
   * - ``jc_fe_rvc``
     - ``illegal_o``
     - out
     - 1
     - Parcel is reserved or illegal in RV64C.
   * - ``jc_fe_dec``
     - ``insn_i``
     - in
     - 32
     - Instruction, expanded when compressed.
   * - ``jc_fe_dec``
     - ``rvc_i``
     - in
     - 1
     - Instruction came from a parcel.
   * - ``jc_fe_dec``
     - ``cinsn_i``
     - in
     - 16
     - Parcel as fetched.
   * - ``jc_fe_dec``
     - ``pc_i``, ``pred_taken_i``, ``pred_target_i``, ``bpq_i``
     - in
     - 41, 1, 41, 6
     - Passed to the micro-op.
   * - ``jc_fe_dec``
     - ``exc_i``, ``cause_i``
     - in
     - 1, 6
     - Fetch fault and its cause.
   * - ``jc_fe_dec``
     - ``uop_o``
     - out
     - 207
     - Micro-op in the ``DU_*`` layout.

Compressed parcels
~~~~~~~~~~~~~~~~~~

``jc_fe_rvc`` expands every RV64C parcel of quadrants 0, 1 and 2 to the
instruction the C chapter of the unprivileged ISA manual names for it. The
RV32-only codes take their RV64 meaning, so the C.FLW, C.FSW, C.FLWSP, C.FSWSP
and C.JAL bit patterns expand as C.LD, C.SD, C.LDSP, C.SDSP and C.ADDIW. HINTs
expand to their 32-bit HINT and are legal, for example C.NOP with a nonzero
immediate, C.ADDI with a zero immediate, C.LI, C.LUI, C.MV, C.ADD and C.SLLI
with rd=x0, and the shifts with a zero shift amount. The expander sets
``illegal_o`` and gives the all-zero word for these parcels:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parcel
     - Reason
   * - ``0000``
     - The all-zero parcel is defined illegal.
   * - C.ADDI4SPN with nzuimm=0
     - Reserved.
   * - Quadrant 0, funct3=100
     - Reserved.
   * - C.ADDIW with rd=x0
     - Reserved.
   * - C.LUI and C.ADDI16SP with a zero immediate
     - Reserved, for every rd.
   * - Quadrant 1, funct3=100, bit 12 set, bits 6:5 = 10 or 11
     - Reserved.
   * - C.LWSP and C.LDSP with rd=x0
     - Reserved.
   * - C.JR with rs1=x0
     - Reserved.
   * - Bits 1:0 = 11
     - Not a compressed parcel.

The decoder rejects the all-zero word because its bits 1:0 are not 11, so F3
can carry the expansion alone.

Legal encodings
~~~~~~~~~~~~~~~

``jc_fe_dec`` accepts every RV64I, M, A, F, D, Zicsr and Zifencei instruction
and ECALL, EBREAK, MRET, SRET, WFI and SFENCE.VMA. It marks every other encoding
illegal, with ``DU_EXC`` set and ``DU_CAUSE`` equal to ``CAUSE_ILLEGAL``. The
following encodings are illegal:

- Any word whose bits 1:0 are not 11 or whose bits 4:2 are 111.
- A static rounding mode of 101 or 110 in any instruction that has an rm
  field, FCVT.D.S, FCVT.D.W and FCVT.D.WU included.
- FP instructions with fmt H or Q, and FP loads and stores other than FLW,
  FLD, FSW and FSD.
- SLLIW, SRLIW and SRAIW with bit 25 set, and SLLI, SRLI and SRAI with bits
  31:26 other than those of the base encodings.
- FSQRT, FCLASS and the FMV instructions with a nonzero rs2 field.
- FCVT between formats other than S from D and D from S, and FCVT to or from
  an integer with rs2 above 3.
- LR with a nonzero rs2 field.
- ECALL, EBREAK, MRET, SRET and WFI with any other field set, and SFENCE.VMA
  with a nonzero rd.
- Every encoding of an extension the core does not implement, for example
  URET, DRET and the encodings of Zba, Zbb, Zfa, Zfh, Zicbom, Zabha and Zacas.

FENCE with any fm, rs1 and rd, and FENCE.I with any imm, rs1 and rd, are legal,
because the ISA asks base implementations to ignore these fields. FENCE.TSO is
FENCE with fm=1000. The decoder does not check the privilege mode, the CSR
address, mstatus.FS or a dynamic rounding mode. The ROB raises those exceptions
when the instruction reaches its head.

A fetch fault takes priority over an illegal encoding. The micro-op then carries
the fetch cause.

Micro-op fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Rule
   * - ``DU_FU``, ``DU_OP``
     - Class and operation of ``jc_uop.vh``. Loads and stores give
       ``{unsigned, size}`` in ``DU_OP``. An illegal or faulting instruction
       has ``FU_NONE`` and operation 0.
   * - ``DU_WORD``
     - Set for the W forms of OP-IMM-32 and OP-32 (M included) and for the .W
       atomics.
   * - ``DU_FMT``
     - 1 for double. For FCVT between formats it names the result, and the
       source is the other format. For FCVT to or from an integer it names the
       FP side. It selects FMV.X.W (0) or FMV.X.D (1), FMV.W.X (0) or FMV.D.X (1),
       FLW or FLD and FSW or FSD. Zero for non-FP instructions.
   * - ``DU_RM``
     - The rm field for instructions that have one (FMA, FADD, FSUB, FMUL, FDIV,
       FSQRT and every FCVT). Zero otherwise.
   * - ``DU_CVT``
     - For FCVT to or from an integer, the integer type (W, WU, L, LU) from
       rs2 bits 1:0. Zero otherwise.
   * - ``DU_USE_IMM``
     - Set for OP-IMM, OP-IMM-32, LUI, AUIPC, JAL, JALR, loads and stores
       (FP included) and the CSR immediate forms.
   * - ``DU_IMM``
     - The immediate sign-extended to 32 bits: I and S immediates, B and J
       offsets in bytes, U immediates as imm[31:12] shifted left by 12. Shifts
       by an immediate hold the shift amount alone, zero-extended. CSR
       instructions hold the CSR address, FENCE holds fm, pred and succ
       (instruction bits 31:20) zero-extended, atomics hold aq in bit 1 and rl
       in bit 0. Zero otherwise.
   * - ``DU_RD``, ``DU_RD_WE``, ``DU_RD_FP``
     - ``DU_RD_WE`` is set when the instruction writes rd, except for an
       integer rd of x0. FP rd f0 is written. ``DU_RD`` is zero when
       ``DU_RD_WE`` is clear.
   * - ``DU_RS1``, ``DU_RS2``, ``DU_RS3`` and their enables
     - An enable is set when the instruction reads that register, also for x0
       (rename treats x0 as zero). SFENCE.VMA reads rs1 and rs2, and the unit
       that executes it tells x0 apart from the number. LR reads no rs2. The
       CSR immediate forms put zimm in ``DU_RS1`` with ``DU_RS1_EN`` clear.
       ``DU_RS3`` is always an FP register. An unused register field is zero.
   * - ``DU_RVC``, ``DU_PC``, ``DU_PRED_*``, ``DU_BPQ``
     - Copied from the inputs, also for faults.
   * - ``DU_INSN``
     - The bits as fetched. A compressed instruction has its parcel zero-extended.
   * - ``DU_EXC``, ``DU_CAUSE``
     - Fetch fault and its cause, else ``CAUSE_ILLEGAL`` for an illegal
       encoding, else zero.
   * - ``DU_CALL``, ``DU_RET``
     - The return-address stack hints of the unprivileged ISA manual. JAL and
       JALR with rd of x1 or x5 push (``DU_CALL``). JALR with rs1 of x1 or x5
       pops (``DU_RET``) unless rd is also x1 or x5 and equal to rs1. Both are
       set for pop then push.

Verification
~~~~~~~~~~~~

``make test-jc_fe_dec`` builds the test vectors with the GNU assembler and
disassembler and runs one testbench on Verilator and on the simulator. The
case lists in ``dv/tests/cases/decode`` hold one assembly line per case. The
generator in ``dv/units/jc_fe_dec`` assembles each 32-bit line without
compression, each compressed line with compression and its written 32-bit
equivalent without it, and derives the expected fields from the assembly text
through its own table of the ISA. It adds every parcel of quadrants 0 to 2,
judged by the disassembler, and a seeded sweep of 32-bit words, judged by the
disassembler and reassembled from its text to prove that the text holds the
whole encoding. Where the disassembler and the ISA disagree, the generator
applies the rule above: FENCE and FENCE.I with reserved fields and the exact
conversions with a nonzero rm are legal, URET, DRET, C.ADDI16SP with a zero
immediate and the all-zero parcel are illegal. Three percent of the vectors
carry a fetch fault. The testbench then drives random groups, pops, flushes,
redirects and resets into ``jc_fe_decode`` with two harts and with one,
compares every output with a reference queue, and checks the queue invariants
with bound assertions.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Result of ``make test-jc_fe_dec`` (SEED=1)
     - Count
   * - Vectors
     - 70,097
   * - Case list lines (compressed, illegal)
     - 809 (134, 128)
   * - Parcels of quadrants 0 to 2 (illegal)
     - 49,152 (2,409)
   * - Parcels with bits 1:0 = 11
     - 64
   * - 32-bit words, directed and random (illegal)
     - 72 and 20,000 (8,961)
   * - Random words judged by the rules above
     - 188
   * - Vectors with a fetch fault
     - 2,106
   * - Queue cycles, two harts and one hart
     - 20,000 each
   * - Failures on either simulator
     - 0
