jc_fp floating-point unit
=========================

jc_fp executes every micro-op that the FP issue queue selects on issue port P6. It holds
a five-stage pipeline for the fused multiply-add group, conversions, compares, sign
injection, classification and moves, and an iterative unit for divide and square root.
Register read and bypass happen in jc_iq, so jc_fp receives operand values at the start
of EX. Results leave jc_fp on two write-back ports, one for the FP register file and one
for the integer register file, each from a register. jc_fp has no INV input. In runahead,
an FP micro-op with an INV source leaves the FP queue on its INV port and never reaches
jc_fp, so every operation that jc_fp completes has valid operands.

The unit implements the F and D extensions as the RISC-V Instruction Set Manual, Volume
I: Unprivileged ISA, defines them in its chapters on the "F" and "D" standard extensions,
with IEEE 754-2019 arithmetic for binary32 and binary64. Subnormal operands and results
are handled in hardware, and every operation completes without a trap.

Timing convention
-----------------

Cycle E is the cycle in which an operation is on the P6 issue inputs. jc_fp expects the
issue side to grant it in cycle E-2 (IS) and to read its registers in E-1 (RR), as jc_ex
does. An operation of latency L drives the write-back and completion outputs of its port
in cycle W = E+L, for exactly one cycle.

.. list-table:: Operations and latencies
   :header-rows: 1

   * - operations
     - result port
     - latency E to W
     - issue rate
   * - FMADD, FMSUB, FNMSUB, FNMADD, FADD, FSUB, FMUL, FSGNJ, FSGNJN, FSGNJX, FMIN, FMAX,
       FCVT.S.D, FCVT.D.S, FCVT.S.W[U], FCVT.S.L[U], FCVT.D.W[U], FCVT.D.L[U], FMV.W.X,
       FMV.D.X
     - FP
     - 5
     - one per cycle
   * - FEQ, FLT, FLE, FCLASS, FMV.X.W, FMV.X.D, FCVT.W[U].S, FCVT.L[U].S, FCVT.W[U].D,
       FCVT.L[U].D
     - integer
     - 5
     - one per cycle, shared with the row above
   * - FDIV.S, FSQRT.S
     - FP
     - 18
     - one in flight
   * - FDIV.D
     - FP
     - 32
     - one in flight
   * - FSQRT.D
     - FP
     - 33
     - one in flight

Every pipelined operation has the same latency, so two pipelined operations never meet
at a write-back port, and the FP queue wakes their dependents with one fixed delay. The
divider is the only unit that competes with the pipeline, and only for the FP port.

Operation encoding
------------------

P6 carries ``FU_FPU`` operations (``OP_FP_*``) and ``FU_FDIV`` operations
(``OP_FDIV_DIV``, ``OP_FDIV_SQRT``) of ``jc_uop.vh``. ``p6_fmt_i`` is 0 for single and 1
for double. It names the format of the FP operands, except for ``OP_FP_CVT_F_F``, where
it names the result and rs1 is read in the other format. ``OP_FP_CVT_I_F`` converts an
FP value to an integer (FCVT.W.S and its relatives), ``OP_FP_CVT_F_I`` converts an
integer to FP, and ``p6_cvt_i`` selects W, WU, L or LU. ``OP_FP_MV_X_F`` is FMV.X.W or
FMV.X.D and ``OP_FP_MV_F_X`` is FMV.W.X or FMV.D.X. rs1, rs2 and rs3 are 64-bit register
values, read from the integer file for FCVT from an integer and FMV to FP, and from the
FP file otherwise. FADD and FSUB take their operands from rs1 and rs2, and only the
fused group reads rs3.

Rounding mode and illegal rounding modes
----------------------------------------

The rounding mode is ``p6_rm_i``, or the hart's field of ``frm_i`` when ``p6_rm_i`` is 7
(dynamic). jc_fp reads ``frm_i`` in E. The ROB must therefore treat a write of frm or
fcsr as a CSR write with side effects, so that no younger FP operation of the hart has
read the old mode.

A reserved rounding mode makes the instruction illegal. The decoder raises the illegal
instruction exception for a static mode of 5 or 6, because it sees the field. A dynamic
mode is known only when the operation executes, so jc_fp reports it: an operation whose
instruction has a rounding-mode field (the fused group, FADD, FSUB, FMUL, FDIV, FSQRT and
every FCVT) completes with ``illegal`` set when its effective mode is 5, 6 or 7. jc_fp also
sets ``illegal`` for a static mode of 5 or 6 that reaches it. Such an operation still
completes at its normal cycle and writes its destination, but its data and fflags are
meaningless, and the ROB must raise the illegal instruction exception at commit and
discard both. FSGNJ, FMIN, FMAX, the compares, FCLASS and FMV have no rounding-mode field
and are never illegal.

Results and exception flags
---------------------------

* Single-precision results are NaN-boxed (bits 63 to 32 set). A single-precision operand
  whose bits 63 to 32 are not all set is read as the canonical NaN, for every operation
  except FMV.X.W, which moves the raw low 32 bits and sign-extends them.
* Every NaN result is the canonical NaN (0x7fc00000 or 0x7ff8000000000000). A signaling
  NaN operand raises NV. FMADD and its relatives raise NV for infinity times zero even
  when the addend is a quiet NaN.
* Tininess is detected after rounding. UF is raised when the result is tiny and inexact.
  OF always comes with NX.
* FMIN and FMAX return the other operand when one is a NaN, the canonical NaN when both
  are, treat -0 as less than +0, and raise NV only for a signaling NaN. FEQ raises NV only
  for a signaling NaN, FLT and FLE for any NaN.
* FCVT to an integer rounds in the given mode and saturates out-of-range values, infinities
  and NaNs as the unprivileged specification's table of conversion results says: NaN and
  values above the range give the largest value, values below it the smallest. An
  out-of-range conversion raises NV and not NX. FCVT.W and FCVT.WU write the 32-bit result
  sign-extended to 64 bits.
* FCVT between formats and from integers round in the given mode, and widening
  conversions are exact.
* An exact zero from the sum of two values of opposite sign is +0, or -0 when rounding
  down. FMUL and the conversions keep the sign of their exact result.

``p6_fp_fflags_o`` and ``p6_int_fflags_o`` carry the flags of the completing operation in
fflags order (NV, DZ, OF, UF, NX from bit 4 to bit 0). The ROB ORs them into the hart's
fflags when the operation commits.

Pipeline
--------

.. list-table:: Pipeline stages
   :header-rows: 1

   * - stage
     - cycle
     - fused multiply-add group
     - other operations
   * - X1
     - E
     - unpack and NaN-box check, special operands, product and alignment exponents,
       53 partial products, five carry-save layers (53 to 8 rows)
     - sign injection, FMIN and FMAX, compares, FCLASS, moves, integer magnitude for
       FCVT from an integer, shift amount for FCVT to an integer
   * - X2
     - E+1
     - four carry-save layers (8 to 2 rows), addend alignment shift with sticky bit,
       one carry-save layer that adds the addend
     - FCVT to an integer: right shift to the units bit
   * - X3
     - E+2
     - 167-bit add of the sum and the sum plus one, magnitude and sign
     - FCVT from an integer enters the sum; FCVT to an integer: rounding increment
   * - X4
     - E+3
     - leading zero count, left shift limited at the minimum exponent, sticky bits
     - FCVT to an integer: range check, negation, saturation, sign extension
   * - X5
     - E+4
     - rounding, overflow and underflow, special results, NaN-boxing
     - result select
   * - write-back
     - E+5
     - FP or integer write-back register
     -

The significands are multiplied as 53 rows of partial products that the carry-save tree
reduces without loss, so the product is exact before the add. The addend is aligned
within a 164-bit window that starts 56 bits above the product's exponent. An addend far
below the product becomes a sticky bit under the window, and the product sits three bits
above the bottom of the window so that such a sticky bit stays below the guard bit even
when a multiplicand is subnormal. An effective subtraction adds the inverted addend, and
X3 takes the sum plus one or the inverted sum, whichever is the magnitude. Normalization
stops at the minimum exponent of the result format, so subnormal results need no right
shift and are rounded at their own position.

FADD and FSUB multiply rs1 by one. FMUL and FCVT between formats add a zero of the
product's sign. FCVT from an integer puts the integer's magnitude in place of the sum at
the end of X3, so every FP result is normalized and rounded by the same X4 and X5.

Divider
-------

The divider is a radix-4 restoring digit recurrence. Each cycle it compares the partial
remainder with three multiples in three parallel subtractions and retires two bits of the
quotient or root. For division the multiples are B, 2B and 3B. For square root they are
8q+1, 16q+4 and 24q+9, where q is the root so far and 3q is kept in a register, so that
no multiple needs an add in the iteration.

.. list-table:: Divider phases
   :header-rows: 1

   * - phase
     - cycles
     - work
   * - accept
     - E
     - unpack, special cases (NaN, infinities, zeros, negative square root)
   * - NORM
     - E+1
     - normalize subnormal significands
   * - SETUP
     - E+2
     - exponent, first quotient bit and 3B, or the radicand with an even exponent
   * - ITER
     - E+3 to E+2+N
     - two bits per cycle; N is 13 for single, 27 for FDIV.D and 28 for FSQRT.D
   * - POST
     - E+3+N
     - place the leading one, shift right below the minimum exponent, sticky bit
   * - ROUND
     - E+4+N
     - rounding and special results
   * - write-back
     - E+5+N
     - FP write-back register

Every divide takes this fixed time, special cases included. The remainder decides the
sticky bit, so FDIV and FSQRT are correctly rounded in every mode.

Where requests meet
-------------------

.. list-table:: Slot reservation and wakeup (W is the write-back cycle)
   :header-rows: 1

   * - signal
     - cycle
     - rule
   * - ``fdiv_wb_req_o``
     - W-7
     - one-cycle pulse from a register. P6's select must not grant an operation with an
       FP result in that cycle, because it would write back in W. An operation with an
       integer result may be granted. The request stays high if the divide is killed in
       that cycle.
   * - ``fdiv_busy_o``
     - E+1 to W-4
     - the select may grant a divide in cycle c only if ``fdiv_busy_o`` is low in c and
       no divide was granted in c-1 or c-2. A divide granted in W-3 reaches EX in W-1,
       while the previous divide rounds.
   * - ``fdiv_wkup_valid_o``, ``fdiv_wkup_prd_o``
     - W-2
     - the divide is in POST and writes a register.
   * - ``pipe_fp_wkup_valid_o``, ``pipe_int_wkup_valid_o``, ``pipe_wkup_prd_o``
     - W-2
     - a pipelined operation is in X4 and writes an FP or an integer register. A
       dependent granted in this cycle reaches EX in W and takes its operand from the
       write-back bypass.
   * - ``int_wb_req_o``
     - W-3
     - one-cycle pulse from a register for every pipelined operation with an integer
       result. It stays high if the operation is killed in that cycle.

The integer results have a write-back port of their own, and the integrator decides
which write port of the integer register file it drives. If that write port is shared
with another issue port, the select of that port must not grant a single-cycle
operation in a cycle in which ``int_wb_req_o`` is high, in the way P0's select treats
``mul_wb_req_o`` of jc_ex.

If the issue side breaks a rule, the divider takes the FP write-back register and the
pipelined result of the same cycle is lost, and a divide that arrives while the divider
is busy is ignored. The bound checker ``jc_fp_checker`` asserts the rules.

Kills
-----

jc_fp applies both kills of the kill bus in every stage, in the cycle they arrive.

* An operation on the issue inputs is dropped when its mask has the bit of a mispredicted
  branch on ``brk_*`` or its hart is flushed. Otherwise the resolved branch's bit is
  cleared from its mask as it is captured.
* X2 to X5 and the divider check their operation every cycle and clear resolved bits
  from its mask. A killed divide frees the divider at once, so ``fdiv_busy_o`` is low
  from the next cycle.
* The write-back registers check the kill once more in W and gate the write-back and
  completion outputs, so an operation killed in its write-back cycle writes nothing.

Reset
-----

``rst_ni`` clears every valid bit, the divider state and the slot requests. While it is
low, no completion, wakeup, request or busy output is active. An operation may be issued
in the first cycle after reset ends.

Ports
-----

Widths name the constants of ``jc_params.vh`` and ``jc_uop.vh``. ``FRM_W`` is 3 and
``FP_FLAGS_W`` is 5. The top has the parameter ``NUM_HARTS`` (2 for smt2, 1 for st1).
The issue inputs are meaningful only while ``p6_valid_i`` is high.

.. list-table:: Clock, reset, kill bus and rounding mode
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
     - active-low asynchronous reset
     - asynchronous assert
   * - ``brk_valid_i``
     - in
     - 1
     - a branch resolved
     - cycle of the kill
   * - ``brk_mispredict_i``
     - in
     - 1
     - it mispredicted
     - with ``brk_valid_i``
   * - ``brk_tag_i``
     - in
     - ``BR_TAG_W``
     - its snapshot tag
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
   * - ``frm_i``
     - in
     - ``NUM_HARTS*FRM_W``
     - frm of each hart, hart h in bits 3h+2 to 3h
     - read in E

.. list-table:: P6 issue inputs
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``p6_valid_i``
     - in
     - 1
     - an operation is in EX
     - E
   * - ``p6_fu_i``
     - in
     - ``FU_W``
     - ``FU_FPU`` or ``FU_FDIV``
     - E
   * - ``p6_op_i``
     - in
     - ``OP_W``
     - ``OP_FP_*`` or ``OP_FDIV_*`` code
     - E
   * - ``p6_fmt_i``
     - in
     - 1
     - format (``DU_FMT``): 0 single, 1 double
     - E
   * - ``p6_rm_i``
     - in
     - ``DU_RM_W``
     - rounding-mode field (``DU_RM``), 7 is dynamic
     - E
   * - ``p6_cvt_i``
     - in
     - ``DU_CVT_W``
     - integer type of a conversion (``DU_CVT``)
     - E
   * - ``p6_rs1_i``, ``p6_rs2_i``, ``p6_rs3_i``
     - in
     - ``XLEN``
     - operand values after bypass
     - E
   * - ``p6_prd_i``
     - in
     - ``PREG_W``
     - destination physical register, FP or integer by operation
     - E
   * - ``p6_rd_we_i``
     - in
     - 1
     - the operation writes its destination
     - E
   * - ``p6_rob_id_i``
     - in
     - ``ROB_ID_W``
     - ROB ID
     - E
   * - ``p6_hart_i``
     - in
     - ``HART_W``
     - hart
     - E
   * - ``p6_br_mask_i``
     - in
     - ``BR_MASK_W``
     - branch mask
     - E

.. list-table:: Write-back and completion outputs (pfx is p6_fp for FP results, p6_int for integer results)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``pfx_cmp_valid_o``
     - out
     - 1
     - an operation completes (to the ROB)
     - W
   * - ``pfx_wb_valid_o``
     - out
     - 1
     - it writes its destination register (only with ``pfx_cmp_valid_o``)
     - W
   * - ``pfx_wb_prd_o``
     - out
     - ``PREG_W``
     - destination physical register
     - W
   * - ``pfx_wb_data_o``
     - out
     - ``XLEN``
     - result, NaN-boxed for single FP results
     - W
   * - ``pfx_fflags_o``
     - out
     - ``FP_FLAGS_W``
     - exception flags of the operation (NV, DZ, OF, UF, NX)
     - W
   * - ``pfx_illegal_o``
     - out
     - 1
     - reserved rounding mode, raise illegal instruction at commit
     - W
   * - ``pfx_rob_id_o``
     - out
     - ``ROB_ID_W``
     - ROB ID of the completing operation
     - W
   * - ``pfx_hart_o``
     - out
     - ``HART_W``
     - its hart
     - W

.. list-table:: Wakeups, slot requests and divider state
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``pipe_fp_wkup_valid_o``
     - out
     - 1
     - pipelined FP-result wakeup
     - W-2
   * - ``pipe_int_wkup_valid_o``
     - out
     - 1
     - pipelined integer-result wakeup
     - W-2
   * - ``pipe_wkup_prd_o``
     - out
     - ``PREG_W``
     - destination of the pipelined wakeup
     - W-2
   * - ``int_wb_req_o``
     - out
     - 1
     - integer slot request
     - W-3
   * - ``fdiv_busy_o``
     - out
     - 1
     - the divider cannot take a divide granted now
     - E+1 to W-4
   * - ``fdiv_wb_req_o``
     - out
     - 1
     - FP slot request of the divider
     - W-7
   * - ``fdiv_wkup_valid_o``
     - out
     - 1
     - divide wakeup
     - W-2
   * - ``fdiv_wkup_prd_o``
     - out
     - ``PREG_W``
     - its destination
     - W-2

Verification
------------

``make test-jc_fp`` generates vectors with ``dv/units/jc_fp/gen_fp_vectors.py`` for two
fixed seeds and runs the unit testbench ``tb_jc_fp`` with each set on Verilator and on
the simulator. A set holds 20,000 operations of the fused group (FMADD, FMSUB, FNMSUB,
FNMADD, FADD, FSUB and FMUL in equal shares), 2,000 divides and square roots, 4,000
conversions, 3,300 sign injections, min and max, compares, classifications and moves,
105 conversion corner cases and 100 operations with a reserved rounding mode, in both
formats and every rounding mode, 15% of them with the dynamic mode. Operands favour
zeros, subnormals, infinities, quiet and signaling NaNs, the smallest and largest
normals, exponents near overflow and underflow, halfway cases of FADD and FSUB, products
near the overflow and underflow thresholds and exact or near cancellation in the fused
group. About 2% of single operands, and more for the moves and compares, are not
NaN-boxed. The corner cases include -0.5 converted to WU and LU, 2^63 converted to L,
and NaNs and infinities converted to W and WU, in every rounding mode.

The expected results come from softfloatpy, the Python binding of Berkeley SoftFloat,
set to the vector's rounding mode and to tininess after rounding (which is also its
default). The softfloatpy build in use returns RISC-V results for NaNs and for
out-of-range conversions. The generator applies the RISC-V rules explicitly on top of it
all the same and prints how often each rule changed SoftFloat's answer: the NaN-box rule
for single operands, the canonical NaN for every NaN result, NV for infinity times zero
in the fused group, the conversion saturation table, and sign extension of FCVT.W and
FCVT.WU results. It computes FMIN, FMAX, FSGNJ, FCLASS and the moves from the
specification, because SoftFloat has none of them, and it computes conversions to
integers a second time with exact fractions and keeps the specification's result.

The testbench acts as the issue side. It issues the vectors under the rules above,
drives random branch resolutions with mispredicts and random hart flushes on the kill
bus, reuses resolved branch tags, and resets the unit twice in mid-traffic, issuing an
operation in the first cycle after each reset. Killed operations are issued again later,
so every vector is checked once. Every cycle it checks both completion ports (ROB ID,
hart, write enable, destination, data, all five flags and the illegal bit) at their exact
cycle, that no killed operation completes, and the wakeups, slot requests and
``fdiv_busy_o``. The bound checker ``jc_fp_checker`` asserts the issue rules, the
divider handshake, the slot reservations and that every completion has an owner. The
run fails on the first assertion and on any mismatch, and prints the passes per
operation.

Synthesis timing has not been run for jc_fp. The stage contents above were chosen for
the 2.78 ns cycle, and the longest logic is expected in X3 (a 167-bit add) and in X1
(unpack followed by five carry-save layers).
