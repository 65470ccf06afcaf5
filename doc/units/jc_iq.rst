jc_iq issue queues and register files
=====================================

jc_iq holds the four issue queues of the core, selects up to seven micro-ops a cycle for
the issue ports P0 to P6, reads their operands from the physical register files and
bypasses results to them. Both harts share every queue. The top module has
``parameter NUM_HARTS = 2`` (1 for st1), and every size below is the same in both variants.

.. list-table:: Queues
   :header-rows: 1

   * - queue
     - entries
     - first select
     - second select
   * - integer A
     - 20
     - P0: ALU and multiply
     - P1: branches, JAL and JALR, and every INV micro-op of the queue
   * - integer B
     - 20
     - P2: ALU and divide
     - P3: ALU, CSR and SYS micro-ops at the ROB head, and every INV micro-op of the queue
   * - memory
     - 24
     - P4: loads
     - P5: loads, store and AMO address parts, store and AMO data parts
   * - FP
     - 20
     - P6: every FP micro-op
     -

.. list-table:: Micro-ops by FU class of ``ds_uop_i``
   :header-rows: 1

   * - FU class
     - queue
     - port
     - sources
   * - ``FU_ALU``
     - A or B, as ``ds_iqa_i`` or ``ds_iqb_i`` says
     - P0 from A, P2 or P3 from B
     - rs1, rs2
   * - ``FU_MUL``, ``FU_BRU``
     - A
     - P0, P1
     - rs1, rs2
   * - ``FU_DIV``
     - B
     - P2
     - rs1, rs2
   * - ``FU_CSR``, ``FU_SYS``
     - B
     - head port
     - rs1, rs2
   * - ``FU_LOAD``
     - memory, one entry
     - P4 or P5 (``p5_kind_o`` 0)
     - rs1
   * - ``FU_STORE``, ``FU_AMO``
     - memory, an address entry and a data entry
     - P5 (``p5_kind_o`` 1 and 2)
     - rs1 for the address entry, rs2 (integer or FP by ``DU_RS2_FP``) for the data entry
   * - ``FU_FPU``, ``FU_FDIV``
     - FP
     - P6
     - rs1 (integer or FP by ``DU_RS1_FP``), rs2 and rs3 (FP)

A source is integer unless its FP flag says otherwise, and rs3 is always FP. jc_iq keeps the
fields of ``ds_uop_i`` that its ports pass on and ignores the instruction, exception,
architectural register and source enable fields, because jc_ren sends an unused source as
ready.

Each select picks the oldest ready entry that its port can take, by the queue's age matrix.
Age is the order of dispatch into the queue, whatever the hart. The second select of a
queue picks the oldest eligible entry other than the one the first select took. An ALU
micro-op in queue A issues only on P0. An ALU micro-op in queue B issues on P2 or P3.

Timing convention
-----------------

Cycle I is the cycle in which a micro-op is selected (IS). It reads its registers in I+1
(RR) and is on its port's outputs in E = I+2 (EX). A unit of latency L writes its result
back in W = E+L. Every issue port output comes from registers of the EX stage through at
most a decoder, except the operand values and ``p4_src_inv_o`` and ``p5_src_inv_o``, which
pass the bypass multiplexer of the EX cycle.

Dispatch
--------

jc_ren dispatches a group of up to four lanes of one hart in cycle D. There is no
handshake: jc_iq takes every lane whose ``ds_valid_i`` bit and one of ``ds_iqa_i``,
``ds_iqb_i``, ``ds_iqm_i`` or ``ds_iqf_i`` are set, and jc_ren must dispatch no more micro-ops
into a queue than its ``iq*_free_o`` shows in D. A lane with none of the four queue bits
set is ignored. Lane k has ROB ID {``ds_rob_row_i``, k}.

A store takes two memory queue entries, its address part and its data part, and so does
an AMO, LR or SC. The two parts wake and issue independently. An FP store's data part
reads the FP file.

A dispatched entry can be selected in D+1 at the earliest. ``ds_src_ready_i`` must show
every register written back by the end of D. jc_iq itself catches the wakeups of D-1 and D
whose write-back lies later, so a source woken in those cycles is ready in D+1. A lane
that is killed in D (its mask has the bit of a mispredicted branch on the kill bus, or its
hart is flushed) is not written, and a correctly resolved branch in D clears its bit from
the masks of the lanes written in D.

.. list-table:: Room outputs
   :header-rows: 1

   * - output
     - value in cycle t+1
     - after reset
   * - ``iqa_free_o``, ``iqb_free_o``, ``iqm_free_o``, ``iqf_free_o``
     - entries free at the start of t minus the entries dispatched in t, killed lanes
       included. An entry freed in t is counted from t+2, so the count is never too high.
     - 20, 20, 24, 20
   * - ``iqa_used_o``, ``iqb_used_o``, ``iqm_used_o``, ``iqf_used_o``
     - per hart, entries valid at the start of t plus the entries dispatched in t, killed
       lanes included. An entry freed in t is counted until t+1.
     - 0

jc_iq does not apply the per-hart caps. jc_ren applies them in R1 from the used counts and
the APB cap registers, which reset in smt2 to 15, 15, 18 and 15 entries of the queues A, B,
memory and FP.

Wakeup and write-back
---------------------

A micro-op is ready when each of its enabled sources is ready. The table gives, for each
producer, the first cycle in which a dependent can be selected, and when the producer
writes the register file. A dependent in EX takes a value written back in its own EX cycle
through the bypass, so every operand output in E holds the register's value after all
writes up to and including cycle E.

.. list-table:: Wakeup of dependents
   :header-rows: 1

   * - producer
     - dependent selected
     - register written
   * - ALU on P0, P2 or P3, JAL or JALR link on P1 (selected in I)
     - I+1
     - W = I+3 (jc_ex ``pN_wb_*``)
   * - multiply on P0
     - cycle of ``mul_wkup_valid_i`` (W-2)
     - W = I+5
   * - divide on P2
     - cycle of ``div_wkup_valid_i`` (W-2)
     - W
   * - load issued on P4 or P5 with a destination
     - E+2 = I+4, speculatively (see below)
     - E+4, by ``ld4_wb_*`` or ``ld5_wb_*``
   * - any other write on ``ld4_wb_*`` or ``ld5_wb_*`` (a load replayed by the LSU, an INV
       completion)
     - the cycle of the write
     - that cycle
   * - FP pipelined operation on P6
     - cycle of ``pipe_fp_wkup_valid_i`` or ``pipe_int_wkup_valid_i`` (W-2)
     - W
   * - FP divide or square root on P6
     - cycle of ``fdiv_wkup_valid_i`` (W-2)
     - W
   * - CSR or SYS micro-op on the head port
     - cycle of ``hx_wb_valid_i`` (E+1)
     - E+1
   * - INV micro-op of queue A or B
     - I+1
     - I+3
   * - INV micro-op of the FP queue
     - I+5
     - I+7

A dependent of a producer selected in I is thus in EX in I+3, the cycle in which the
producer writes back, and a chain of dependent ALU micro-ops issues one a cycle. The
select of cycle I registers the destination of each single-cycle grant, and in I+1 every
waiting source compares it with its own tag and feeds the select of I+1, so the loop holds
one tag compare and one oldest-first select.

Write slot reservation
----------------------

Each integer port P0 to P3 owns one write port of the integer file, and the long-latency
units share the write port of their issue port. The select keeps the slot free from
registered state, so no input of the current cycle from jc_ex or jc_fp reaches the
select, except the registered requests below.

.. list-table:: Slot rules kept by the select
   :header-rows: 1

   * - port
     - rule
   * - P0
     - no ALU micro-op is selected in a cycle in which a multiply is in EX on P0, because
       it would write back in the multiply's W. jc_iq takes this from its own EX register
       of P0. jc_ex has no slot request output for the multiplier.
   * - P2
     - no ALU micro-op is selected while ``div_wb_req_i`` is high. A divide is selected in
       I only if ``div_busy_i`` is low in I and no divide was selected in I-1 or I-2.
   * - P6
     - no micro-op is selected while ``fdiv_wb_req_i`` is high. An FP divide or square root
       is selected in I only if ``fdiv_busy_i`` is low in I and none was selected in I-1 or
       I-2. Integer results of jc_fp have a write port of their own.
   * - P1, P3
     - the INV micro-ops of queue A use the P1 slot, those of queue B and the head port's
       CSR write-back the P3 slot. A cycle in which such a micro-op is selected issues
       nothing else on that port.
   * - P4, P5
     - nothing is selected for a pipe whose bit of ``lsu_slot_req_i`` is high, so that
       the LSU can inject a replay into that pipe's EX two cycles later.

Speculative load wakeup and cancel
----------------------------------

A load selected in I is in EX in E = I+2, TG in E+1, DA in E+2 and LW in E+3, and writes
its register in E+4. jc_iq wakes its dependents in E+2, so that they are selected in E+2,
read their registers in E+3 and are in EX in E+4, which is the load-to-use latency of four
cycles. The LSU must tell jc_iq in E+3 whether the load will write a value in E+4.

.. list-table:: Cancel of a load on pipe k (P4 is pipe 0, P5 pipe 1)
   :header-rows: 1

   * - cycle
     - event
   * - E+2
     - the load's destination is broadcast. Waiting sources that match it become ready.
       Dependents selected in E+2 carry the load's pipe bit.
   * - E+3
     - ``ld_cancel_i[k]`` high: every micro-op selected in E+2 on that wakeup is dropped
       in RR, every micro-op selected in E+3 on a wakeup from one of those is dropped in
       IS, and the sources they rested on return to waiting. Their entries stay valid and
       issue again once the register is written back. The load may write its register,
       with or without the INV flag, in E+4 or in any later cycle, and the waiting sources
       take that write as a normal write-back.
   * - E+3
     - ``ld_cancel_i[k]`` low: the load must write its destination on the same pipe's
       write-back port in E+4, with the INV flag low. Every micro-op selected in E+2 and
       E+3 on the wakeup is then final.
   * - E+4
     - the entries of micro-ops that issued on the wakeup are freed (at the clock edge
       that ends E+3).

An entry is never freed while its issue can still be cancelled. A micro-op selected in E+3
from an ALU producer selected in E+2 on the wakeup is cancelled with it, so a cancel
removes the whole shadow at any depth. ``ld_cancel_i[k]`` has no effect in a cycle in which
no load of pipe k that jc_iq selected with a destination is in LW.

A miss, a bank conflict, a forwarding stall, a page crossing, a DTLB miss, an INV result
and every other outcome known by DA are reported by the cancel. A source made ready by the
wakeup keeps the INV flag it had then, so a load that is not cancelled must not write INV.
An error found in the data in LW comes too late for a cancel. Such a load must still write
its register in E+4 and complete with a replay mark, so that the hart flush at the ROB
head removes every dependent.

Runahead and INV operands
-------------------------

A register written with the INV flag is INV. A source that matches an INV write or INV
wakeup becomes ready and INV, and ``ds_src_inv_i`` marks a source that is INV at dispatch.
An entry with an INV source is ready at once and leaves at its next select:

* An INV micro-op of queue A or B is selected on P1 or P3 and never reaches jc_ex. It
  completes on ``iq_inv_*`` in I+3 and writes its destination INV through the port's write
  slot in the same cycle. An INV branch resolves as predicted: ``brc_valid_o`` and
  ``brc_tag_o`` in I+3 must be merged into the kill bus as a correct resolution.
* An INV micro-op of the FP queue is selected on P6 and never reaches jc_fp. It completes
  on ``fq_inv_*`` in I+7 and writes its destination INV through the P6 slot of the file of
  its destination.
* An INV micro-op of the memory queue is issued on P4 or P5 with ``p4_src_inv_o`` or
  ``p5_src_inv_o`` high. The LSU completes it INV without an access.

A load wakeup, and its cancel, never apply to an INV micro-op, which needs no value. A load
issued with ``p4_src_inv_o`` or ``p5_src_inv_o`` high wakes nothing, and its dependents
wait for its INV write.

Head operations
---------------

CSR and SYS micro-ops wait in queue B until ``head_id_i`` of their hart names them, and are
selected on P3 no earlier than the cycle after ``head_id_i`` first showed them. In E they
appear on ``hx_*`` instead of P3, with the values of rs1 and rs2. The ROB returns the old CSR
value on ``hx_wb_*`` in E+1, and jc_iq writes it through the P3 slot.

Kills
-----

jc_iq applies both kills of the kill bus in the cycle they arrive, to the dispatched lanes,
every queue entry, the select of that cycle and the RR stage. A micro-op whose mask has
the bit of a mispredicted branch, or whose hart is flushed, is dropped and its entry freed.
A correctly resolved branch clears its bit everywhere. The issue port outputs in E are not
gated by the kill of cycle E, and the receiving units apply it. jc_iq's own tracking of
loads and INV micro-ops applies the kills in every stage up to write-back, so a killed INV
micro-op neither completes nor writes.

Register files and bypass
-------------------------

The integer file has 192 registers of 64 bits and the FP file 128, each with an INV bit,
both in flops. Integer register 0 reads zero and is never written. The files are not
reset, and a register is read only after it was written.

.. list-table:: Write ports (the order of ``wb_int_*_o`` and ``wb_fp_*_o``)
   :header-rows: 1

   * - port
     - integer file
     - FP file
   * - 0
     - P0 (ALU, multiply)
     - P6 FP results, INV FP micro-ops with an FP destination
   * - 1
     - P1 (links), INV micro-ops of queue A
     - pipe 0 (P4) loads
   * - 2
     - P2 (ALU, divide)
     - pipe 1 (P5) loads
   * - 3
     - P3 (ALU), head port CSR values, INV micro-ops of queue B
     -
   * - 4
     - pipe 0 (P4) loads
     -
   * - 5
     - pipe 1 (P5) loads
     -
   * - 6
     - P6 integer results, INV FP micro-ops with an integer destination
     -

The integer file has 11 operand read ports (two each for P0 to P3, one each for P4, P5 and
P6) and the FP file 4 (rs1, rs2 and rs3 of P6 and the data part of P5). Each read port takes
a write of its RR cycle from every write port of its file. In EX it takes a write of the
same cycle from the ports that a wakeup announced it on: P0 to P3, the multiplier and
divider, the loads that jc_iq issued and the FP unit's results. A micro-op that waits for
any other write (a load replayed by the LSU, a CSR value, an INV write) is selected in the
cycle of that write and reads the file. Both files have four trace read
ports for the commit trace. A request on ``rf_rd_*`` in cycle t registers the register
number, and ``rf_rd_data_o`` shows in t+1 what the register holds in t+1.

The specification gives the integer file 12 read ports. A store and an AMO issue as two
micro-ops with one source each, so P5 reads one integer register and a twelfth port would
have nothing to read.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests in one cycle
     - outcome
   * - a kill and a select of the killed micro-op
     - the micro-op goes no further and its entry is freed
   * - a kill and a dispatch of a killed lane
     - the lane is not written and its entries are not counted as used after t+1
   * - a correct resolution and a dispatch
     - the bit is cleared in the dispatched masks
   * - a load cancel and a select on its wakeup
     - the selection is dropped and the entry stays
   * - a write-back and a dispatch of a source of that register
     - the source is ready (jc_ren marks it)
   * - a slot request of the LSU and a ready load
     - the load waits
   * - ``div_wb_req_i`` or ``fdiv_wb_req_i`` and a ready ALU or FP micro-op
     - the micro-op waits
   * - two write ports naming one register
     - cannot happen, because a register has one producer

Reset
-----

``rst_ni`` clears every queue entry, the RR and EX registers of every port, the age matrices
and jc_iq's tracking of loads and INV micro-ops. From the first cycle after reset every
``pN_valid_o``, ``hx_valid_o``, ``iq_inv_valid_o``, ``fq_inv_valid_o`` and ``brc_valid_o``
is low, the free counts show empty queues and the used counts are zero. ``wb_int_*_o`` and
``wb_fp_*_o`` follow the write-back inputs, which the units hold low in reset.

Structure
---------

Each queue is one instance of ``jc_iq_issue``, which holds the queue's entries, its two
selects and the pipeline of each of its ports from select to EX. The instances differ only
in their parameters (depth, dispatch writes, sources, payload width, head wait, FP sources,
port count and grant broadcast), so the four queues share one description. The top module
keeps what differs between the queues: the request rules of each port, the slot rules of
the dividers, the payload fields on the port outputs, the broadcast bus and the register
files.

.. list-table:: Modules
   :header-rows: 1

   * - module
     - content
   * - ``jc_iq``
     - dispatch, port requests and slot rules, broadcast bus, port outputs
   * - ``jc_iq_ds``
     - dispatch decode into the queue layouts
   * - ``jc_iq_issue``
     - one queue with its selects and issue ports, one instance per queue
   * - ``jc_iq_queue``
     - entries, wakeup, allocation, age matrix and grant read-out
   * - ``jc_iq_pick``
     - oldest-first first and second select
   * - ``jc_iq_port``
     - RR and EX registers of one port and its grant broadcast
   * - ``jc_iq_ldt``
     - load wakeups in DA and LW
   * - ``jc_iq_inv``
     - completions and writes of INV micro-ops
   * - ``jc_iq_regs``
     - integer and FP register files with the bypass

.. list-table:: Queue parameters
   :header-rows: 1

   * - queue
     - depth
     - dispatch writes
     - sources
     - ports
     - grant broadcast
     - head wait
   * - integer A
     - 20
     - 4
     - 2
     - P0, P1
     - yes
     - no
   * - integer B
     - 20
     - 4
     - 2
     - P2, P3
     - yes
     - yes
   * - memory
     - 24
     - 8
     - 1
     - P4, P5
     - no
     - no
   * - FP
     - 20
     - 4
     - 3
     - P6
     - no
     - no

Timing
------

``make synth UNITS=jc_iq HARTED_UNITS=jc_iq`` synthesizes the smt2 build at the slow corner.
It meets the 2,780 ps clock with 13 ps to spare by the synthesis tool's layout estimate,
with 384,157 cells of which 36,534 are registers. The tool trades spare time for area, and
its own guess for a build aimed at speed is about 880 ps to spare. The unit has not been placed and
routed.

Verification
------------

The checkers in ``jc_iq_checker.sv`` are bound into the unit, its queues and its selects.
They assert that each age matrix is a strict order over the valid entries, that each
grant is the oldest eligible entry, that no grant takes a free, issued or non-requesting
entry, that every dispatched micro-op finds an entry, that the free and used counts add up
and never show more free entries than there are, that no two write ports write one
register or meet on a shared write port, and the slot rules of P0, P2, P4, P5 and P6.
``jc_iq_port_checker`` uses the port names alone and asserts the issue rules again at the
unit boundary, where jc_ex, jc_fp and the LSU rely on them.

Ports
-----

H is ``NUM_HARTS``, L is 4 (the dispatch lanes) and T is 4 (the trace read ports). Widths
name the constants of ``jc_params.vh`` and ``jc_uop.vh``. Per-lane fields hold lane k in
slice k, per-hart fields hart h in slice h, and the three sources of a lane are rs1, rs2 and
rs3 in slices 3k, 3k+1 and 3k+2. The issue outputs of a port are meaningful only while its
valid output is high.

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
     - active-low reset
     - asynchronous assert
   * - ``brk_valid_i``
     - in
     - 1
     - a branch resolved (jc_ex ``res_valid_o`` or ``brc_valid_o``)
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
     - hart flushed
     - with ``flush_valid_i``

.. list-table:: Dispatch and room
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``ds_hart_i``
     - in
     - ``HART_W``
     - hart of the group
     - D
   * - ``ds_rob_row_i``
     - in
     - ``ROB_ROW_W``
     - ROB row of the group
     - D
   * - ``ds_valid_i``
     - in
     - L
     - lanes dispatched, a prefix
     - D
   * - ``ds_uop_i``
     - in
     - L*``DU_W``
     - decoded micro-op of each lane
     - D
   * - ``ds_mask_i``
     - in
     - L*``BR_MASK_W``
     - branch mask of each lane
     - D
   * - ``ds_br_tag_i``
     - in
     - L*``BR_TAG_W``
     - snapshot tag of a branch lane (queue A)
     - D
   * - ``ds_pdst_we_i``, ``ds_pdst_i``
     - in
     - L, L*``PREG_W``
     - the lane writes a destination, and its physical register
     - D
   * - ``ds_psrc_i``
     - in
     - 3L*``PREG_W``
     - physical registers of rs1, rs2 and rs3
     - D
   * - ``ds_src_ready_i``
     - in
     - 3L
     - the source was written back by the end of D, or is unused
     - D
   * - ``ds_src_inv_i``
     - in
     - 3L
     - the source is INV
     - D
   * - ``ds_iqa_i``, ``ds_iqb_i``, ``ds_iqm_i``, ``ds_iqf_i``
     - in
     - L each
     - the lane goes to queue A, B, memory or FP
     - D
   * - ``ds_lq_idx_i``, ``ds_sq_idx_i``
     - in
     - L*``LQ_IDX_W``, L*``SQ_IDX_W``
     - LQ and SQ entries of a memory lane
     - D
   * - ``iqa_free_o``, ``iqb_free_o``, ``iqm_free_o``, ``iqf_free_o``
     - out
     - 6 each
     - free entries, see Dispatch
     - from flops
   * - ``iqa_used_o``, ``iqb_used_o``, ``iqm_used_o``, ``iqf_used_o``
     - out
     - H*6 each
     - entries each hart holds, see Dispatch
     - from flops
   * - ``head_valid_i``, ``head_id_i``
     - in
     - H, H*``ROB_ID_W``
     - oldest instruction of each hart (jc_rob)
     - any cycle

.. list-table:: Issue outputs of P0, P2 and P3 (pN is p0, p2 or p3)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``pN_valid_o``
     - out
     - 1
     - a micro-op is in EX
     - E
   * - ``p0_fu_o``, ``p2_fu_o``
     - out
     - ``FU_W``
     - ``FU_ALU`` or ``FU_MUL`` on P0, ``FU_ALU`` or ``FU_DIV`` on P2
     - E
   * - ``pN_op_o``, ``pN_word_o``
     - out
     - ``OP_W``, 1
     - operation code and word form
     - E
   * - ``pN_rs1_o``, ``pN_rs2_o``
     - out
     - ``XLEN`` each
     - operand values after bypass
     - E
   * - ``pN_imm_o``, ``pN_use_imm_o``
     - out
     - ``DU_IMM_W``, 1
     - immediate, and operand 2 is the immediate
     - E
   * - ``pN_pc_o``
     - out
     - ``PC_W``
     - PC of the instruction
     - E
   * - ``pN_prd_o``, ``pN_rd_we_o``
     - out
     - ``PREG_W``, 1
     - destination and its write enable
     - E
   * - ``pN_rob_id_o``, ``pN_hart_o``, ``pN_br_mask_o``
     - out
     - ``ROB_ID_W``, ``HART_W``, ``BR_MASK_W``
     - ROB ID, hart and branch mask
     - E

.. list-table:: Issue outputs of P1
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``p1_valid_o``
     - out
     - 1
     - a branch or jump is in EX
     - E
   * - ``p1_op_o``
     - out
     - ``OP_W``
     - ``OP_BR_*`` code
     - E
   * - ``p1_rs1_o``, ``p1_rs2_o``
     - out
     - ``XLEN`` each
     - operand values after bypass
     - E
   * - ``p1_imm_o``, ``p1_pc_o``, ``p1_rvc_o``
     - out
     - ``DU_IMM_W``, ``PC_W``, 1
     - offset, PC and compressed flag
     - E
   * - ``p1_pred_taken_o``, ``p1_pred_target_o``, ``p1_bpq_o``
     - out
     - 1, ``PC_W``, ``BPQ_IDX_W``
     - prediction and predictor queue index
     - E
   * - ``p1_call_o``, ``p1_ret_o``
     - out
     - 1 each
     - call and return flags
     - E
   * - ``p1_prd_o``, ``p1_rd_we_o``
     - out
     - ``PREG_W``, 1
     - link destination and its write enable
     - E
   * - ``p1_rob_id_o``, ``p1_hart_o``, ``p1_br_mask_o``
     - out
     - ``ROB_ID_W``, ``HART_W``, ``BR_MASK_W``
     - ROB ID, hart and mask without the branch's own bit
     - E
   * - ``p1_br_tag_o``
     - out
     - ``BR_TAG_W``
     - the branch's own snapshot tag
     - E

.. list-table:: Head port
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``hx_valid_o``
     - out
     - 1
     - a CSR or SYS micro-op issued at the ROB head
     - E
   * - ``hx_hart_o``, ``hx_rob_id_o``
     - out
     - ``HART_W``, ``ROB_ID_W``
     - its hart and ROB ID
     - E
   * - ``hx_rd_we_o``, ``hx_prd_o``
     - out
     - 1, ``PREG_W``
     - its destination
     - E
   * - ``hx_rs1_o``, ``hx_rs2_o``
     - out
     - ``XLEN`` each
     - operand values
     - E
   * - ``hx_wb_valid_i``, ``hx_wb_prd_i``, ``hx_wb_data_i``, ``hx_wb_inv_i``
     - in
     - 1, ``PREG_W``, ``XLEN``, 1
     - old CSR value to write (jc_rob)
     - E+1

.. list-table:: Integer results (jc_ex)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``pN_wb_valid_i``, ``pN_wb_prd_i``, ``pN_wb_data_i`` (N is 0 to 3)
     - in
     - 1, ``PREG_W``, ``XLEN``
     - register write of port N
     - W
   * - ``mul_wkup_valid_i``, ``mul_wkup_prd_i``
     - in
     - 1, ``PREG_W``
     - multiply wakeup
     - W-2
   * - ``div_busy_i``
     - in
     - 1
     - the divider cannot take a divide selected now
     - any cycle
   * - ``div_wb_req_i``
     - in
     - 1
     - P2 slot request, from a register
     - W-3
   * - ``div_wkup_valid_i``, ``div_wkup_prd_i``
     - in
     - 1, ``PREG_W``
     - divide wakeup
     - W-2

.. list-table:: Memory pipes (LSU)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``p4_valid_o``
     - out
     - 1
     - a load is in EX on pipe 0
     - E
   * - ``p4_hart_o``, ``p4_rob_id_o``, ``p4_br_mask_o``, ``p4_lq_idx_o``
     - out
     - ``HART_W``, ``ROB_ID_W``, ``BR_MASK_W``, ``LQ_IDX_W``
     - its hart, ROB ID, mask and LQ entry
     - E
   * - ``p4_rs1_o``, ``p4_imm_o``
     - out
     - ``XLEN``, ``DU_IMM_W``
     - base register value and immediate
     - E
   * - ``p4_src_inv_o``
     - out
     - 1
     - the base register is INV, complete the load INV
     - E
   * - ``p5_valid_o``
     - out
     - 1
     - a micro-op is in EX on pipe 1
     - E
   * - ``p5_kind_o``
     - out
     - 2
     - 0 load, 1 store or AMO address part, 2 store or AMO data part
     - E
   * - ``p5_hart_o``, ``p5_rob_id_o``, ``p5_br_mask_o``
     - out
     - ``HART_W``, ``ROB_ID_W``, ``BR_MASK_W``
     - its hart, ROB ID and mask
     - E
   * - ``p5_lq_idx_o``, ``p5_sq_idx_o``
     - out
     - ``LQ_IDX_W``, ``SQ_IDX_W``
     - its LQ and SQ entries
     - E
   * - ``p5_rs1_o``, ``p5_imm_o``
     - out
     - ``XLEN``, ``DU_IMM_W``
     - base register value and immediate (kinds 0 and 1)
     - E
   * - ``p5_rs2_o``
     - out
     - ``XLEN``
     - store data, integer or FP (kind 2)
     - E
   * - ``p5_src_inv_o``
     - out
     - 1
     - the micro-op's source is INV, complete it INV
     - E
   * - ``lsu_slot_req_i``
     - in
     - 2
     - no select for the pipe in this cycle (LSU ``slot_req_o``)
     - any cycle
   * - ``ld_cancel_i``
     - in
     - 2
     - cancel the wakeup of the pipe's load in LW; low promises a write in E+4 with INV
       low
     - E+3 of the load
   * - ``ld4_wb_valid_i``, ``ld4_wb_fp_i``, ``ld4_wb_prd_i``, ``ld4_wb_data_i``, ``ld4_wb_inv_i``
     - in
     - 1, 1, ``PREG_W``, ``XLEN``, 1
     - register write of pipe 0 (LSU ``wb_*_o`` slice 0)
     - any cycle, E+4 for a load that jc_iq issued
   * - ``ld5_wb_valid_i``, ``ld5_wb_fp_i``, ``ld5_wb_prd_i``, ``ld5_wb_data_i``, ``ld5_wb_inv_i``
     - in
     - 1, 1, ``PREG_W``, ``XLEN``, 1
     - register write of pipe 1 (LSU ``wb_*_o`` slice 1)
     - as pipe 0

.. list-table:: FP port P6 (jc_fp)
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``p6_valid_o``
     - out
     - 1
     - a micro-op is in EX
     - E
   * - ``p6_fu_o``, ``p6_op_o``
     - out
     - ``FU_W``, ``OP_W``
     - ``FU_FPU`` or ``FU_FDIV``, and the operation code
     - E
   * - ``p6_fmt_o``, ``p6_rm_o``, ``p6_cvt_o``
     - out
     - 1, ``DU_RM_W``, ``DU_CVT_W``
     - format, rounding mode and conversion width
     - E
   * - ``p6_rs1_o``, ``p6_rs2_o``, ``p6_rs3_o``
     - out
     - ``XLEN`` each
     - operand values (rs1 from the integer file where the micro-op reads one)
     - E
   * - ``p6_prd_o``, ``p6_rd_we_o``
     - out
     - ``PREG_W``, 1
     - destination and its write enable
     - E
   * - ``p6_rob_id_o``, ``p6_hart_o``, ``p6_br_mask_o``
     - out
     - ``ROB_ID_W``, ``HART_W``, ``BR_MASK_W``
     - ROB ID, hart and mask
     - E
   * - ``p6_fp_wb_valid_i``, ``p6_fp_wb_prd_i``, ``p6_fp_wb_data_i``
     - in
     - 1, ``PREG_W``, ``XLEN``
     - FP register write
     - W
   * - ``p6_int_wb_valid_i``, ``p6_int_wb_prd_i``, ``p6_int_wb_data_i``
     - in
     - 1, ``PREG_W``, ``XLEN``
     - integer register write
     - W
   * - ``pipe_fp_wkup_valid_i``, ``pipe_int_wkup_valid_i``, ``pipe_wkup_prd_i``
     - in
     - 1, 1, ``PREG_W``
     - pipelined operation wakeup, FP or integer destination
     - W-2
   * - ``fdiv_busy_i``
     - in
     - 1
     - the FP divider cannot take a divide selected now
     - any cycle
   * - ``fdiv_wb_req_i``
     - in
     - 1
     - P6 FP slot request, from a register
     - W-7
   * - ``fdiv_wkup_valid_i``, ``fdiv_wkup_prd_i``
     - in
     - 1, ``PREG_W``
     - divide wakeup
     - W-2

.. list-table:: INV completions, register writes and trace reads
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
     - timing
   * - ``iq_inv_valid_o``, ``iq_inv_hart_o``, ``iq_inv_rob_id_o``
     - out
     - 2, 2*``HART_W``, 2*``ROB_ID_W``
     - INV completions of queue A (slice 0) and queue B (slice 1), to jc_rob
     - I+3
   * - ``fq_inv_valid_o``, ``fq_inv_hart_o``, ``fq_inv_rob_id_o``
     - out
     - 1, ``HART_W``, ``ROB_ID_W``
     - INV completion of the FP queue
     - I+7
   * - ``brc_valid_o``, ``brc_tag_o``
     - out
     - 1, ``BR_TAG_W``
     - an INV branch resolved as predicted, part of the kill bus
     - I+3
   * - ``wb_int_valid_o``, ``wb_int_preg_o``, ``wb_int_inv_o``
     - out
     - 7, 7*``PREG_W``, 7
     - integer register writes, to the ready and INV bits of jc_ren
     - cycle of the write
   * - ``wb_fp_valid_o``, ``wb_fp_preg_o``, ``wb_fp_inv_o``
     - out
     - 3, 3*``PREG_W``, 3
     - FP register writes
     - cycle of the write
   * - ``rf_rd_valid_i``, ``rf_rd_fp_i``, ``rf_rd_preg_i``
     - in
     - T, T, T*``PREG_W``
     - trace read requests (jc_rob)
     - t
   * - ``rf_rd_data_o``
     - out
     - T*``XLEN``
     - values read, through a multiplexer from the registered request
     - t+1
