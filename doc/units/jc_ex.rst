jc_ex integer execute unit
==========================

jc_ex executes every integer micro-op that the integer issue queues select. It has four
issue ports. P0 holds an ALU and the multiplier, P1 the branch unit, P2 an ALU and the
divider, and P3 an ALU. Register read and bypass happen in jc_iq, so jc_ex receives
operand values at the start of EX. Every result leaves jc_ex from a write-back register
of its port, and the branch unit also drives the branch resolution that becomes the kill
bus of the core.

Timing convention
-----------------

Cycle E is the cycle in which an operation is on the issue inputs of its port (its EX
cycle). jc_ex expects the issue side to grant an operation in cycle E-2 (IS), to read its
registers in E-1 (RR) and to present it in E. An operation of latency L drives the
write-back and completion outputs of its port in cycle W = E+L, for exactly one cycle.
Every output is driven from a register, except the kill gating described below.

.. list-table:: Operations and latencies
   :header-rows: 1

   * - operations
     - port
     - latency E to W
     - issue rate
   * - RV64I register, immediate and word forms, LUI, AUIPC
     - P0, P2, P3
     - 1
     - one per port per cycle
   * - BEQ, BNE, BLT, BGE, BLTU, BGEU, JAL, JALR
     - P1
     - 1
     - one per cycle
   * - MUL, MULH, MULHSU, MULHU, MULW
     - P0
     - 3
     - one per cycle
   * - DIVW, DIVUW, REMW, REMUW, and DIV, DIVU, REM, REMU whose dividend magnitude is
       below 2^32 and whose divisor is not zero
     - P2
     - 19
     - one in flight
   * - other divides
     - P2
     - 35
     - one in flight

ALUs
----

Each ALU is a single-cycle unit. The immediate input holds the instruction's immediate as
a 32-bit two's complement value (the U-type value already shifted left by 12), and jc_ex
sign-extends it to 64 bits. Operand 2 is the immediate when ``use_imm`` is set and rs2
otherwise. LUI and AUIPC always take the immediate, whatever ``use_imm`` says, and AUIPC
adds it to the sign-extended PC. Shifts use bits 5 to 0 of operand 2, or bits 4 to 0 for
word forms. A word form computes on the low 32 bits and sign-extends the 32-bit result.
The word flag is defined for ADD, SUB, SLL, SRL and SRA only.

Branch unit
-----------

The branch unit compares rs1 and rs2, computes the target and the link value, checks the
prediction and registers the outcome. The resolution outputs are valid in W = E+1, which
is the cycle in which every unit applies the kill, and the front end redirects in the next
cycle.

* The target is PC plus the immediate for conditional branches and JAL, and rs1 plus the
  immediate for JALR. jc_ex clears bit 0 of every target. JALR requires this, and the
  PC and the immediates of conditional branches and JAL are even, so their bit 0 is
  already zero.
* The link value is PC plus 2 when ``p1_rvc_i`` is set and PC plus 4 otherwise. It is
  written to the destination of JAL and JALR. Conditional branches must arrive with
  ``p1_rd_we_i`` clear.
* JAL and JALR are always taken. A branch is mispredicted when its outcome differs from
  ``p1_pred_taken_i``, or when it is taken and its target differs from
  ``p1_pred_target_i``. The predicted target is ignored for a branch predicted and
  resolved not taken.
* ``res_kind_o`` classifies the branch for the predictor's repair in the encoding of
  ``BR_KIND_*`` in ``jc_uop.vh``. Conditional branches are COND. JAL and JALR are CALL
  when ``p1_call_i`` is set, RET when only ``p1_ret_i`` is set, and JUMP otherwise, so a
  jump that is both a call and a return counts as a call.
* ``res_redirect_pc_o`` is the correct next PC (the target if taken, the fall-through PC
  otherwise) for every resolved branch. ``res_target_o`` is the target even for a
  conditional branch that was not taken, so that the BTB can be trained.

A PC is 41 bits wide. jc_ex turns a 64-bit target or fall-through address into a PC as
follows. If the address is the sign extension of its low 41 bits, the PC is those 41 bits.
Otherwise the PC is bits 38 to 0 of the address with bits 40 and 39 set to 1 and 0. Neither
a bare PC nor an Sv39 PC can hold that value, so fetch from it faults in both modes. The
fault's tval then holds the 41-bit PC, not the 64-bit address.

Multiplier
----------

The multiplier extends both operands to 65 bits, signed or unsigned as the operation
requires, and recodes rs2 into 33 radix-4 Booth digits. The 33 partial products, their
negation bits and one constant row that replaces the sign extension of every row form
35 rows of 128 bits.

.. list-table:: Multiplier stages
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - M1
     - E
     - Booth recoding, partial products, four carry-save layers (35 to 8 rows)
   * - M2
     - E+1
     - four carry-save layers (8 to 2 rows), add of the low 64 bits
   * - M3
     - E+2
     - add of the high 64 bits with the carry, result select
   * - write-back
     - E+3
     - P0 write-back register

MUL returns the low 64 bits of the product, MULH, MULHSU and MULHU the high 64 bits.
MULW is MUL with the word flag set and returns the sign-extended low 32 bits.

Divider
-------

The divider is a radix-4 restoring divider. Each iteration compares the partial
remainder with one, two and three times the divisor in three parallel subtractions and
retires two quotient bits. It works on the magnitudes of the operands and applies the
signs at the end.

.. list-table:: Divider phases
   :header-rows: 1

   * - phase
     - cycles
     - work
   * - accept
     - E
     - extend word operands, take magnitudes, detect a zero divisor
   * - SETUP
     - E+1
     - three times the divisor, choice of 16 or 32 iterations
   * - ITER
     - E+2 to E+1+N
     - two quotient bits per cycle, N is 16 or 32
   * - FINAL
     - E+2+N
     - sign of the quotient or remainder, sign extension of word forms
   * - write-back
     - E+3+N
     - P2 write-back register

N is 16 for word forms and for dividends whose magnitude is below 2^32 with a nonzero
divisor, and 32 otherwise. Results follow the M extension exactly. A zero divisor gives
a quotient of all ones and returns the dividend as the remainder (for word forms, the
sign-extended low 32 bits of both). The overflow cases (the most negative value divided
by -1, in 64 or 32 bits) give the dividend as the quotient and zero as the remainder.

Kills
-----

jc_ex applies both kills of the kill bus in every stage, in the cycle they arrive.

* An operation on an issue input is dropped when its mask has the bit of a mispredicted
  branch on ``brk_*`` or its hart is flushed. Otherwise the resolved branch's bit is
  cleared from its mask as it is captured.
* M2, M3 and the divider check their operation every cycle and clear resolved bits from
  its mask. A killed divide frees the divider at once, so ``div_busy_o`` is low from the
  next cycle.
* The write-back registers check the kill once more in W and gate the write-back and
  completion outputs, so an operation killed in its write-back cycle never writes a
  register.
* ``res_valid_o`` is low when the branch's hart is flushed in W. The flush alone then
  recovers the hart, and no unit sees a flush and a mispredict of one hart in one cycle.

Issue rules
-----------

The issue side must obey the following rules. The unit testbench obeys them, and the
bound checker asserts them.

.. list-table:: Slot reservation and wakeup (W is the write-back cycle)
   :header-rows: 1

   * - signal
     - cycle
     - rule
   * - multiply on the P0 inputs
     - E = W-3
     - P0's select must not grant a single-cycle operation in a cycle in which a multiply
       is on the P0 inputs, whether or not the multiply is killed in that cycle. jc_ex
       gives no request for this slot, so the issue side keeps it from its own registered
       state and no path runs from the issue inputs through jc_ex back to select.
   * - ``mul_wkup_valid_o``, ``mul_wkup_prd_o``
     - W-2
     - the multiply is in M2 and writes a register. A dependent granted in this cycle
       reaches EX in W and takes its operand from P0's write-back.
   * - ``div_wb_req_o``
     - W-3
     - one-cycle pulse from a register. P2's select must not grant a single-cycle
       operation in that cycle. It stays high if the divide is killed in that cycle.
   * - ``div_wkup_valid_o``, ``div_wkup_prd_o``
     - W-2
     - the divide is in its last iteration and writes a register. A dependent granted
       in this cycle reaches EX in W.
   * - ``div_busy_o``
     - E+1 to W-4
     - the select may grant a divide in cycle c only if ``div_busy_o`` is low in c and
       no divide was granted on P2 in c-1 or c-2. A divide granted in W-3 reaches EX in
       W-1, while the previous divide is in FINAL.

Single-cycle operations need no wakeup output, because jc_iq wakes their dependents from
its own select. P0 carries only ``FU_ALU`` and ``FU_MUL`` operations, P2 only ``FU_ALU``
and ``FU_DIV``, and P1 and P3 have no FU class input. If the issue side breaks a rule, a
multiply in M3 or a divide in FINAL takes the write-back register and the ALU result of
the same cycle is lost, and a divide that arrives while the divider is in SETUP or ITER
is ignored.

Exceptions
----------

jc_ex raises no exception, so its completion outputs carry no cause. RV64I and M
arithmetic raise none, and an instruction-address-misaligned exception cannot occur
because compressed instructions are enabled and every target has bit 0 cleared. A target
that no PC can hold faults at fetch, as described above.

Ports
-----

Widths name the constants of ``jc_params.vh`` and ``jc_uop.vh``. The issue inputs of a
port are meaningful only while its valid input is high.

.. list-table:: Clock, reset and kill bus
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``clk_i``
     - in
     - 1
     - core clock
     -
   * - ``rst_ni``
     - in
     - 1
     - active-low asynchronous reset, clears every valid and the divider state
     - asynchronous assert
   * - ``brk_valid_i``
     - in
     - 1
     - a branch resolved (``res_valid_o``)
     - cycle of the kill
   * - ``brk_mispredict_i``
     - in
     - 1
     - it mispredicted (``res_mispredict_o``)
     - with ``brk_valid_i``
   * - ``brk_tag_i``
     - in
     - ``BR_TAG_W``
     - its snapshot tag (``res_tag_o``)
     - with ``brk_valid_i``
   * - ``flush_valid_i``
     - in
     - 1
     - hart flush
     - cycle of the kill
   * - ``flush_hart_i``
     - in
     - ``HART_W``
     - hart being flushed
     - with ``flush_valid_i``

.. list-table:: Issue inputs of P0, P2 and P3 (pN is p0, p2 or p3)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``pN_valid_i``
     - in
     - 1
     - an operation is in EX
     - E
   * - ``p0_fu_i``, ``p2_fu_i``
     - in
     - ``FU_W``
     - FU class (P0 ``FU_ALU`` or ``FU_MUL``, P2 ``FU_ALU`` or ``FU_DIV``)
     - E
   * - ``pN_op_i``
     - in
     - ``OP_W``
     - operation code of the class
     - E
   * - ``pN_word_i``
     - in
     - 1
     - word form
     - E
   * - ``pN_rs1_i``, ``pN_rs2_i``
     - in
     - ``XLEN``
     - operand values after bypass
     - E
   * - ``pN_imm_i``
     - in
     - ``DU_IMM_W``
     - immediate, sign-extended by jc_ex
     - E
   * - ``pN_use_imm_i``
     - in
     - 1
     - operand 2 is the immediate
     - E
   * - ``pN_pc_i``
     - in
     - ``PC_W``
     - PC of the instruction (AUIPC)
     - E
   * - ``pN_prd_i``
     - in
     - ``PREG_W``
     - destination physical register
     - E
   * - ``pN_rd_we_i``
     - in
     - 1
     - the operation writes its destination
     - E
   * - ``pN_rob_id_i``
     - in
     - ``ROB_ID_W``
     - ROB ID
     - E
   * - ``pN_hart_i``
     - in
     - ``HART_W``
     - hart
     - E
   * - ``pN_br_mask_i``
     - in
     - ``BR_MASK_W``
     - branch mask
     - E

.. list-table:: Issue inputs of P1
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``p1_valid_i``
     - in
     - 1
     - a branch or jump is in EX
     - E
   * - ``p1_op_i``
     - in
     - ``OP_W``
     - ``OP_BR_*`` code
     - E
   * - ``p1_rs1_i``, ``p1_rs2_i``
     - in
     - ``XLEN``
     - operand values after bypass
     - E
   * - ``p1_imm_i``
     - in
     - ``DU_IMM_W``
     - offset, sign-extended by jc_ex
     - E
   * - ``p1_pc_i``
     - in
     - ``PC_W``
     - PC of the branch
     - E
   * - ``p1_rvc_i``
     - in
     - 1
     - compressed instruction (link is PC plus 2)
     - E
   * - ``p1_pred_taken_i``
     - in
     - 1
     - predicted taken
     - E
   * - ``p1_pred_target_i``
     - in
     - ``PC_W``
     - predicted target
     - E
   * - ``p1_bpq_i``
     - in
     - ``BPQ_IDX_W``
     - predictor queue index
     - E
   * - ``p1_call_i``, ``p1_ret_i``
     - in
     - 1
     - call and return flags
     - E
   * - ``p1_prd_i``
     - in
     - ``PREG_W``
     - link destination
     - E
   * - ``p1_rd_we_i``
     - in
     - 1
     - the link is written
     - E
   * - ``p1_rob_id_i``
     - in
     - ``ROB_ID_W``
     - ROB ID
     - E
   * - ``p1_hart_i``
     - in
     - ``HART_W``
     - hart
     - E
   * - ``p1_br_mask_i``
     - in
     - ``BR_MASK_W``
     - branch mask, without the branch's own bit
     - E
   * - ``p1_br_tag_i``
     - in
     - ``BR_TAG_W``
     - the branch's own snapshot tag
     - E

.. list-table:: Write-back and completion outputs of every port (pN is p0 to p3)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``pN_cmp_valid_o``
     - out
     - 1
     - an operation completes (to the ROB)
     - W
   * - ``pN_wb_valid_o``
     - out
     - 1
     - it writes its destination register (only with ``pN_cmp_valid_o``)
     - W
   * - ``pN_wb_prd_o``
     - out
     - ``PREG_W``
     - destination physical register
     - W
   * - ``pN_wb_data_o``
     - out
     - ``XLEN``
     - result (the link value on P1)
     - W
   * - ``pN_rob_id_o``
     - out
     - ``ROB_ID_W``
     - ROB ID of the completing operation
     - W
   * - ``pN_hart_o``
     - out
     - ``HART_W``
     - its hart
     - W

.. list-table:: Branch resolution outputs
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``res_valid_o``
     - out
     - 1
     - a branch resolved, drives ``brk_valid_i`` of every unit
     - E+1, low if its hart is flushed in that cycle
   * - ``res_mispredict_o``
     - out
     - 1
     - it mispredicted
     - E+1
   * - ``res_tag_o``
     - out
     - ``BR_TAG_W``
     - its snapshot tag
     - E+1
   * - ``res_hart_o``
     - out
     - ``HART_W``
     - its hart
     - E+1
   * - ``res_rob_id_o``
     - out
     - ``ROB_ID_W``
     - its ROB ID
     - E+1
   * - ``res_redirect_pc_o``
     - out
     - ``PC_W``
     - correct next PC
     - E+1
   * - ``res_taken_o``
     - out
     - 1
     - resolved taken
     - E+1
   * - ``res_target_o``
     - out
     - ``PC_W``
     - target, also when not taken
     - E+1
   * - ``res_address_o``
     - out
     - ``XLEN``
     - the whole 64-bit target, for a jump that the PC width cannot hold
     - E+1
   * - ``res_bpq_o``
     - out
     - ``BPQ_IDX_W``
     - predictor queue index
     - E+1
   * - ``res_call_o``, ``res_ret_o``
     - out
     - 1
     - call and return flags
     - E+1
   * - ``res_kind_o``
     - out
     - ``BR_KIND_W``
     - branch kind (COND, JUMP, CALL or RET)
     - E+1

.. list-table:: Multiplier and divider outputs
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``mul_wkup_valid_o``
     - out
     - 1
     - multiply wakeup
     - W-2
   * - ``mul_wkup_prd_o``
     - out
     - ``PREG_W``
     - its destination
     - W-2
   * - ``div_busy_o``
     - out
     - 1
     - the divider cannot take a divide granted now
     - E+1 to W-4
   * - ``div_wb_req_o``
     - out
     - 1
     - P2 slot request
     - W-3
   * - ``div_wkup_valid_o``
     - out
     - 1
     - divide wakeup
     - W-2
   * - ``div_wkup_prd_o``
     - out
     - ``PREG_W``
     - its destination
     - W-2

Verification
------------

``make test-jc_ex`` runs the unit testbench on Verilator and on the simulator with fixed
seeds. The testbench acts as the issue side and the rest of the core. It computes every
expected result from the RISC-V ISA in behavioural SystemVerilog, issues random and
corner-value operations on all four ports under the issue rules above, feeds the
resolution back as the kill bus, adds random hart flushes and resets, and checks every
output of every cycle, including the exact write-back cycle, the wakeups, the divider's slot
request and ``div_busy_o``. Its issue side keeps the P0 slot of a multiply from its own
record of the operation in EX. The checker ``jc_ex_checker`` is bound to the unit and
asserts the issue rules, the handshake of the divider and the branch kind of every
resolution.
