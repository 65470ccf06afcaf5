================
Physical design
================

The core is laid out unit by unit. Synthesized whole, jc_core has about 1.3 million cells
(make synth-core), far past the 40,000 cells that the sign-off paragraph of the
requirements allows a block to be placed and routed whole. Each of the twelve units is
therefore synthesized, placed and routed alone, from one layout configuration and one SDC
that every unit shares. jc_fe_decode is synthesized on its own by make synth-units but is
laid out inside jc_fe.

``make pnr`` runs these steps for each unit in turn and then prints the table of results:

#. Synthesis at the slow corner, with the script of make synth.
#. Floorplan, placement, clock tree, routing and the final report in the stock
   OpenROAD-flow-scripts on the ASAP7 platform, at the WC and BC corners.
#. An equivalence check of the routed netlist against the unit's RTL, with the memory
   macros compared at their pins.
#. A simulation of the routed netlist with the platform's cell models, started from unknown
   values, which holds every input at zero, asserts the reset for four cycles, and checks two
   cycles after its release that every control output is known. A control output is one
   whose name ends in a control word such as valid, ready, req, done or we.

You can run one unit with ``make pnr-unit-UNIT`` (for example ``make pnr-unit-jc_ra``), or
one step of it with ``make pnr-synth-UNIT``, ``make pnr-layout-UNIT``, ``make pnr-eq-UNIT``
and ``make pnr-xstart-UNIT``. ``make pnr-table`` prints the table again from the reports under
``build/pnr``. A unit passes when every net is routed, the router reports no DRC violation,
the worst setup and hold slacks are zero or more at both corners, the equivalence check
passes and the control outputs are known after reset. A missing report or an unparsed line fails the table. make pnr runs outside the
per-landing CI, and ``PNR_CORES`` sets the cores of each run (4 by default).

The layout configuration is ``syn/config.mk`` and the constraints are ``syn/jc_unit.sdc``.
Both use the flow's own variables and commands only.

Port budgets
============

A signal that leaves one unit and enters another must cross in one cycle. Every unit is
constrained as if each port were driven and read by another unit, so that the driver's share,
the receiver's share and the clock uncertainty add up to the period. The split is even for
every port.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Item
     - Value
     - Use
   * - Clock period
     - 2,780 ps
     - clk_i, 360 MHz
   * - Setup uncertainty
     - 60 ps
     - Jitter and skew
   * - Hold uncertainty
     - 20 ps
     - Skew between the two ends of a path
   * - Input delay, maximum
     - 1,360 ps
     - The driver's share
   * - Output delay, maximum
     - 1,360 ps
     - The receiver's share
   * - Input delay, minimum
     - 120 ps
     - Expected clock tree latency (100 ps) and the driver's hold share (20 ps)
   * - Output delay, minimum
     - -120 ps
     - The same, seen from the driver

The unit's own logic gets 1,360 ps from a register to an output and from an input to a
register. A path that runs from an input straight to an output gets no time at all, because
it passes through three units in one cycle. Such a path has to be cut by a register in the
RTL. Widening a budget for one port would only move the failure to the unit at the other end.

The reset reaches every unit unbuffered from the reset synchronizer. Synthesis and placement
therefore treat rst_ni as a false path. A hook of the clock tree step (``syn/pnr_reset.tcl``)
lifts the false path, so that recovery and removal are timed and repaired from the clock tree
on, once the reset net has been buffered.

Budgets at synthesis
====================

With these budgets every unit but jc_fe_decode misses 2,780 ps at the slow corner by the
synthesis tool's layout estimate (make synth-units). jc_fe_decode meets it with 1 ps to
spare. The port groups come from the list that make synth-units writes to
``build/syn/ports.txt``, whose slacks are those of the tool's plain timing report and run
somewhat below the estimate. The table was measured before the fetch handoff, the WFI fetch
stop and the jc_dc error-address and reservation fixes reached the RTL. On the landed RTL,
jc_fe misses by 232 ps with 5 port groups below zero (worst sf_hart_i to inj_done_o), and
its paths between registers meet by 92 ps. The other units were not synthesized again.

.. list-table::
   :header-rows: 1
   :widths: 14 22 18 46

   * - Unit
     - Missed by (ps)
     - Port groups below zero
     - Worst port path (ps)
   * - jc_biu
     - 301
     - 2
     - dc_wb_req_line_i to dc_io_wr_req_ready_o, -295
   * - jc_bp
     - 615
     - 9
     - f3_pd_jump_i to f3_redirect_o, -674
   * - jc_dc
     - 184
     - 7
     - brk_tag_i to registers, -642
   * - jc_ex
     - 263
     - 20
     - p2_op_i to registers, -377
   * - jc_fe
     - 216
     - 9
     - sf_hart_i to inj_done_o, -375
   * - jc_fp
     - 257
     - 12
     - brk_tag_i to pipe_fp_wkup_valid_o, -249
   * - jc_iq
     - 298
     - 138
     - ld5_wb_prd_i to registers, -726
   * - jc_lsu
     - 765
     - 37
     - cm_sq_idx_i to registers, -949
   * - jc_mmu
     - 1,049
     - 16
     - sfence_hart_i to registers, -1,512
   * - jc_ra
     - 48
     - 2
     - ra_head_lq_i to registers, -59
   * - jc_ren
     - 629
     - 30
     - iqf_used_i to inq_pop_o, -671
   * - jc_rob
     - 558
     - 22
     - registers to pmp_wr_addr_o, -786

Almost every failing path is a boundary path. Most are one of these kinds:

* An incoming kill (brk_tag_i, brk_mispredict_i, flush_valid_i) masks an outgoing valid in
  the same cycle, or is decoded against every entry's branch mask.
* The bypass from jc_ex's results through jc_iq's operand multiplexers back into jc_ex
  crosses two boundaries in one cycle.
* A request's ready depends on the request's own fields.
* A wide input (sfence_hart_i, ra_enter_i, ra_active_i, res_rob_id_i) is decoded into large
  state in the cycle it arrives.

Each needs a register at the unit's input or output, or a stage moved, in the RTL. The
known issues list the fixes. The whole core, synthesized once with the same SDC, misses
2,780 ps by 306 ps by the estimate (make synth-core), in jc_fp's divider.

Memory macros
=============

Arrays that the RAM wrapper maps to memory macros stay on the platform's fakeram7 and
fakeregfile macros, as synthesis maps them. Their LEF and Liberty views are listed in the
configuration. The macros are placed with a halo of 2 um, and their GDS is allowed to be
empty because the platform supplies none.

Results
=======

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (square um)
     - Macros
     - WC setup WNS / TNS (ps)
     - WC hold WNS / TNS (ps)
     - BC setup WNS / TNS (ps)
     - BC hold WNS / TNS (ps)
     - DRC
     - Unrouted nets
     - Equal to RTL
     - Reset from unknown
     - Setup WNS between registers, WC / BC (ps)
   * - jc_ra
     - 9,576
     - 1,309
     - 0
     - -75.3 / -149.8
     - 19.2 / 0.0
     - -38.7 / -75.0
     - 4.2 / 0.0
     - 0
     - 0
     - yes
     - yes
     - 1428.0 / 2116.9
   * - jc_ex
     - 26,072
     - 3,230
     - 0
     - -277.0 / -2,753
     - 29.8 / 0.0
     - -138.7 / -1,374
     - 4.6 / 0.0
     - 0
     - 0
     - yes
     - yes
     - 303.2 / 1549.2
   * - jc_fp
     - 26,097
     - 3,258
     - 0
     - -261.0 / -1,790
     - 25.7 / 0.0
     - -131.4 / -898.1
     - 5.9 / 0.0
     - 0
     - 0
     - yes
     - yes
     - 333.6 / 1550.4
   * - jc_biu
     - 34,607
     - 4,800
     - 0
     - -318.3 / -620.0
     - 16.1 / 0.0
     - -160.5 / -312.2
     - 14.4 / 0.0
     - 0
     - 0
     - yes
     - yes
     - 717.2 / 1769.4
   * - jc_rob
     - 81,812
     - 12,320
     - 23
     - -608.6 / -170,744
     - 28.8 / 0.0
     - -315.9 / -84,324
     - 6.4 / 0.0
     - 0
     - 0
     - yes
     - no
     - 127.0 / 1479.9
   * - jc_dc
     - 281,173
     - 53,365
     - 48
     - -524.6 / -16,394
     - 11.5 / 0.0
     - -145.0 / -288.6
     - 0.5 / 0.0
     - 0
     - 0
     - yes
     - yes
     - 53.5 / 1420.1
   * - jc_ren
     - 184,042
     - 23,699
     - 0
     - -620.9 / -53,775
     - 17.9 / 0.0
     - -308.1 / -27,195
     - -0.2 / -0.3
     - 0
     - 0
     - yes
     - no
     - 406.6 / 1567.6

No unit passes, because every unit has setup paths below zero at both corners. They are
the boundary paths of the previous section, which the layout confirms: between registers
every routed unit meets the clock at both corners. Every routed unit has every net routed
and no router violation. Hold is met at both corners but in jc_ren, which misses it by
0.2 ps at BC. Every routed netlist is proved equal to its RTL. Two units leave reset with a
control output unknown by the name rule: jc_rob's ra_head_dst_we_o, which is read from the
row memory, and jc_ren's ds_src_ready_o, which comes from stage registers without reset.
Both are qualified by a valid that is known, but the check counts them as it finds them.

These units have no row:

* jc_bp ends routing with 1,297 router violations around the edge pins of its 34
  fakeregfile_128x64 macros, and the final extraction refuses the layout. A trial with a
  macro halo of 10 um still had 2,907 violations after eight passes, where the run with
  2 um had 1,710, so a wider halo alone does not help. The router reports the pins as hemmed
  in by obstructions or supply wires.
* jc_mmu stops in routing with 1,591 router violations and unrouted nets, around its 16
  fakeregfile_128x64 macros as in jc_bp. The router reports that the count no longer falls.
  jc_rob's fakeregfile_32x46 and fakeregfile_128x64 macros and jc_dc's fakeram7_256x32
  macros route with no violation.
* jc_fe (157,193 cells after synthesis, 32 fakeram7_256x34 macros), jc_lsu (212,037) and
  jc_iq (387,214) were synthesized but not laid out, for lack of time. At two cores per run
  the layout took 29 minutes for jc_ren and 53 minutes for jc_dc, on a shared machine.

Each row was measured by the four steps of ``make pnr-unit-UNIT``, run one by one, and the
table is printed by ``make pnr-table``. jc_ra was also run through ``make pnr`` with the same
figures. Setup and hold are the worst slack and the total negative slack in ps after routing,
with parasitics extracted by the flow. DRC is the router's count of violations after its
last pass. The misses are listed in the known issues.
