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
   macros compared at their pins. It is made of two proofs, the synthesized netlist against
   the RTL and the routed netlist against the synthesized one, and passes only when both do.
#. A simulation of the routed netlist with the platform's cell models, started from unknown
   values, which holds every input at zero, asserts the reset for four cycles, and checks two
   cycles after its release that every control output is known. A control output is one
   whose name ends in a control word such as valid, ready, req, done or we.

You can run one unit with ``make pnr-unit-UNIT`` (for example ``make pnr-unit-jc_ra``), or
one step of it with ``make pnr-synth-UNIT``, ``make pnr-layout-UNIT``, ``make pnr-eq-UNIT``
and ``make pnr-xstart-UNIT``. ``make pnr-table`` prints the table again from the reports under
``build/pnr``, and below it the start point, end point and slack of each unit's worst setup
path at each corner and the worst recovery slack of rst_ni. A unit passes when every net is
routed, the router reports no DRC violation, the worst setup and hold slacks are zero or more at both corners, the equivalence check
passes and the control outputs are known after reset. A missing report or an unparsed line fails the table. make pnr runs outside the
per-landing CI, and ``PNR_CORES`` sets the cores of each run (4 by default).

The layout configuration is ``syn/config.mk`` and the constraints are ``syn/jc_unit.sdc``.
Both use the flow's own variables and commands only.

Port budgets
============

A signal that leaves one unit and enters another must cross in one cycle: through the
driver's logic, along the route between the two units' pins, and through the receiver's
logic. Every unit is constrained as if each port were driven and read by another unit over
such a route, so that the driver's share, the wire share, the receiver's share and the clock
uncertainty add up to the period. The split is the same for every port.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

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
   * - Driver's share
     - 1,150 ps
     - From a register of the driving unit to its output pin
   * - Wire share
     - 420 ps
     - The repeated route between the two pins (see `Wire between units`_)
   * - Receiver's share
     - 1,150 ps
     - From the input pin of the receiving unit to a register
   * - Input delay, maximum
     - 1,570 ps
     - The driver's share and the wire share
   * - Output delay, maximum
     - 1,570 ps
     - The wire share and the receiver's share
   * - Input delay, minimum
     - 120 ps
     - Expected clock tree latency (100 ps) and the driver's hold share (20 ps)
   * - Output delay, minimum
     - -120 ps
     - The same, seen from the driver
   * - Driving cell of every input but clk_i
     - BUFx4_ASAP7_75t_R
     - The last repeater of the route
   * - Load of every output
     - 20.1 fF
     - The first 113 um of the route (0.173 fF per um) and the input pin of the first
       repeater (0.51 fF)

The unit's own logic gets 1,150 ps from a register to an output and from an input to a
register. A path that runs from an input straight to an output starts 420 ps below zero,
because it passes through three units and two routes in one cycle. Such a path has to be
cut by a register in the RTL. Widening a budget for one port would only move the failure to
the unit at the other end.

The reset reaches every unit unbuffered from the reset synchronizer. Synthesis and placement
therefore treat rst_ni as a false path. A hook of the clock tree step (``syn/pnr_reset.tcl``)
lifts the false path, so that recovery and removal are timed and repaired from the clock tree
on, once the reset net has been buffered.

Wire between units
==================

The wire share is sized from an estimate, because the core has no top-level floorplan yet.
Each unit is taken as a rectangle of its cell area after synthesis (make synth-units, on the
RTL before the merged repairs, which change these areas by 5% or less) at the 40%
utilization of its own layout, and the twelve rectangles are packed into a square of
765 um. The front end lies along the top, jc_dc and jc_iq lie on either side below it, and
jc_mmu and the small units lie between them above jc_lsu (corners measured from the lower
left of the core):

.. list-table::
   :header-rows: 1
   :widths: 16 20 32 32

   * - Unit
     - Cell area (square um)
     - Lower left corner (um)
     - Size (um)
   * - jc_fe
     - 34,648
     - 0, 535
     - 377 x 229
   * - jc_ren
     - 20,739
     - 377, 535
     - 226 x 229
   * - jc_bp
     - 14,783
     - 603, 535
     - 161 x 229
   * - jc_dc
     - 44,698
     - 0, 0
     - 209 x 535
   * - jc_mmu
     - 16,139
     - 209, 237
     - 135 x 298
   * - jc_biu
     - 4,097
     - 344, 475
     - 171 x 60
   * - jc_ra
     - 1,203
     - 344, 457
     - 171 x 18
   * - jc_ex
     - 2,870
     - 344, 415
     - 171 x 42
   * - jc_rob
     - 9,139
     - 344, 281
     - 171 x 134
   * - jc_fp
     - 3,055
     - 344, 237
     - 171 x 45
   * - jc_lsu
     - 28,969
     - 209, 0
     - 306 x 237
   * - jc_iq
     - 53,459
     - 515, 0
     - 250 x 535

The pins of a unit are placed by its own layout, without regard to its neighbours, so the
route of a boundary is taken as the Manhattan distance between the centres of its two units.
The boundaries are the nets that join an output of one unit to an input of another by name
in jc_core: 63 driver and receiver pairs between 36 pairs of units. The longest are these:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Units
     - Nets
     - Route between centres (um)
   * - jc_ren, jc_lsu
     - 17
     - 660
   * - jc_biu, jc_dc
     - 38
     - 563
   * - jc_bp, jc_rob
     - 9
     - 556
   * - jc_fe, jc_rob
     - 14
     - 542
   * - jc_ren, jc_iq
     - 31
     - 531
   * - jc_dc, jc_ra
     - 15
     - 524
   * - jc_bp, jc_fe
     - 16
     - 495
   * - jc_iq, jc_lsu
     - 26
     - 427
   * - jc_dc, jc_lsu
     - 49
     - 407
   * - jc_ex, jc_iq
     - 77
     - 379

The route is taken at the slow corner on the flow's average signal layer (0.0323 kOhm and
0.173 fF per um), repeated by BUFx4_ASAP7_75t_R, whose slow Liberty gives about 35 ps of
intrinsic delay, 1.6 kOhm of drive and 0.51 fF of input. By the Elmore delay, a stage of one
repeater and 113 um of route takes about 105 ps, which is the fastest per um (0.93 ps per
um). The driver's output cell drives the first segment, which the output load charges to
the driver. Four repeaters drive the other four segments, the last of them into the
receiver's pin, and the wire share of 420 ps holds these four stages, so it covers a route of
up to 565 um between pins. The driving cell gives each unit input the drive and slew of
that last repeater.

The share was sized for every boundary of this floorplan up to 565 um, which is every one
but jc_ren to jc_lsu and back (17 nets, 660 um, one stage or about 95 ps more than the
share). That boundary needs the two units placed closer in the top-level floorplan, or a
register in the route. The figures of this section are estimates: the floorplan is not laid
out, the route is not extracted, coupling is left out, and the nets that jc_core joins
through its own logic rather than by name are not counted. They hold for the core only if
its floorplan keeps every boundary within 565 um between pins.

Budgets at synthesis
====================

With these budgets every unit but jc_fe_decode misses 2,780 ps at the slow corner by the
synthesis tool's layout estimate (make synth-units). jc_fe_decode meets it with 7 ps to
spare. The port groups come from the list that make synth-units writes to
``build/syn/ports.txt``, whose slacks are those of the tool's plain timing report and run
somewhat below the estimate. The table was measured before the repairs of jc_dc, jc_lsu,
jc_fe, jc_ra, jc_mmu and jc_biu were merged. On the RTL that `Results`_ gives for each
unit, the synthesis step of the layout (make pnr-synth-UNIT) misses by 522 ps in jc_ra,
748 ps in jc_biu, 1,296 ps in jc_mmu, 701 ps in jc_fe, 1,214 ps in jc_rob, 551 ps in jc_dc
and 1,145 ps in jc_lsu.

.. list-table::
   :header-rows: 1
   :widths: 14 16 18 52

   * - Unit
     - Missed by (ps)
     - Port groups below zero
     - Worst port path (ps)
   * - jc_biu
     - 778
     - 4
     - dc_wb_req_line_i to dc_io_wr_req_ready_o, -891
   * - jc_bp
     - 1,086
     - 13
     - f3_pd_ret_i to f3_redirect_o, -1,196
   * - jc_dc
     - 593
     - 6
     - inj_arm_i to inj_done_o, -603
   * - jc_ex
     - 739
     - 20
     - flush_hart_i to p1_cmp_valid_o, -811
   * - jc_fe
     - 684
     - 9
     - bi_inv_line_i to inj_done_o, -717
   * - jc_fe_decode
     - met by 7
     - 1
     - de_insn_i to registers, -48
   * - jc_fp
     - 694
     - 13
     - brk_tag_i to pipe_fp_wkup_valid_o, -769
   * - jc_iq
     - 330
     - 132
     - p2_wb_data_i to hx_rs1_o, -1,009
   * - jc_lsu
     - 1,165
     - 42
     - p5_sq_idx_i to dtlb_addr_o, -1,335
   * - jc_mmu
     - 1,289
     - 15
     - fe_pmp_hart_i to fe_pmp_ok_o, -1,436
   * - jc_ra
     - 522
     - 3
     - flush_valid_i to ra_exit_o, -537
   * - jc_ren
     - 1,063
     - 30
     - inq_uop_i to inq_pop_o, -1,243
   * - jc_rob
     - 1,231
     - 24
     - registers to pmp_wr_data_o, -1,685

The worst path of every unit but jc_rob and jc_fe_decode runs from an input straight
to an output, which starts 420 ps below zero under these budgets. Almost every failing path
is a boundary path. Most are one of these kinds:

* An incoming kill (brk_tag_i, brk_mispredict_i, flush_valid_i) masks an outgoing valid in
  the same cycle, or is decoded against every entry's branch mask.
* The bypass from jc_ex's results through jc_iq's operand multiplexers back into jc_ex
  crosses two boundaries in one cycle.
* A request's ready depends on the request's own fields.
* A wide input (ra_enter_i, ra_active_i, cm_sq_idx_i, pmp_wr_data_i) is decoded into large
  state in the cycle it arrives.

Each needs a register at the unit's input or output, or a stage moved, in the RTL. The
known issues list the fixes. The whole core was not synthesized again with these budgets.

Memory macros
=============

Arrays that the RAM wrapper maps to memory macros stay on the platform's fakeram7 and
fakeregfile macros, as synthesis maps them. Their LEF and Liberty views are listed in the
configuration. The macros are placed with a halo of 2 um, and their GDS is allowed to be
empty because the platform supplies none.

The fakeregfile macros carry 150 to 210 signal pins on their left edge, one every 0.11 to
0.16 um. The flow's macro placer packs them about 2 um apart in mixed orientations, and the
router could not leave their pins in jc_bp and jc_mmu. A hook after macro placement
(``syn/pnr_macros.tcl``) therefore places the macros of a unit whose macros are all
fakeregfile macros (jc_bp, jc_mmu and jc_rob) in columns spread evenly over the core, each
turned R0 with its pins facing an open channel of at least 6 um. It puts every pin on an
M4 track and keeps M5 tracks off the pins, because a via dropped on a pin reaches past the
pin's inner edge to within 0.072 um of the macro's wide M4 blockage, which the spacing rule
of M4 forbids, so every pin is reached by M4 from outside the macro. The macros of jc_dc and
jc_fe, fakeram7 macros with a pin every 0.5 um or more, stay where the macro placer puts
them.

A hook after detailed routing (``syn/pnr_drc_repair.tcl``) reads the router's final
violation report, rips up the signal nets that it names and routes them again, at most three
times. A route that ends with no violation leaves the report empty, and the hook then does
nothing, so it changes no layout that the router closed by itself. jc_rob's route ended with
one net shorted to VSS at a pin of a fakeregfile_128x64 macro, and one reroute pass cleared
it. jc_rob, jc_mmu and jc_bp were laid out with the hook. jc_fe, laid out again with it
from this tree, gave exactly the figures of its row, and the other units were laid out
before the hook was added, each with a route that ended with no violation.

Results
=======

These are the figures of ``make pnr-unit-UNIT`` (synthesis, layout, equivalence and the
reset check) with the port budgets above, run with ``PNR_CORES=3`` and at most three units
at a time, and printed by ``make pnr-table``. The column "Laid out from" gives the commit whose
RTL each unit was laid out from. Setup and hold are the worst slack and the total negative
slack in ps after routing, with parasitics extracted by the flow. DRC is the router's count
of violations after its last pass.

.. list-table::
   :header-rows: 1

   * - Unit
     - Laid out from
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
   * - jc_ex
     - 8be0cc6
     - 26,035
     - 3,231
     - 0
     - -731.1 / -7,729
     - 26.2 / 0
     - -572.2 / -6,170
     - 13.8 / 0
     - 0
     - 0
     - yes
     - yes
     - 207.8 / 1,506.5
   * - jc_fp
     - 8be0cc6
     - 26,222
     - 3,280
     - 0
     - -701.5 / -4,894
     - 23.5 / 0
     - -562.2 / -3,922
     - 10.9 / 0
     - 0
     - 0
     - yes
     - yes
     - 309.8 / 1,541.8
   * - jc_rob
     - 768613a
     - 87,945
     - 13,031
     - 23
     - -1,351.0 / -635,106
     - 17.8 / 0
     - -888.8 / -505,914
     - 10.8 / 0
     - 0
     - 0
     - yes
     - yes
     - 281.3 / 1,510.4
   * - jc_ren
     - 57f5fc0
     - 183,956
     - 23,692
     - 0
     - -1,107.7 / -141,414
     - 16.9 / 0
     - -760.4 / -109,431
     - -1.5 / -2
     - 0
     - 0
     - yes
     - yes
     - 324.4 / 1,551.9
   * - jc_ra
     - 7854983
     - 9,618
     - 1,331
     - 0
     - -530.5 / -1,061
     - 23.0 / 0
     - -474.9 / -950
     - 18.5 / 0
     - 0
     - 0
     - yes
     - yes
     - 1,323.4 / 2,057.7
   * - jc_biu
     - 36b65b4
     - 37,240
     - 5,092
     - 0
     - -779.5 / -1,553
     - 34.5 / 0
     - -600.0 / -1,195
     - 13.2 / 0
     - 0
     - 0
     - yes
     - yes
     - 442.2 / 1,655.0
   * - jc_fe
     - 07b2625
     - 200,057
     - 39,275
     - 32
     - -868.0 / -2,799
     - 49.8 / 0
     - -663.9 / -1,695
     - 8.3 / 0
     - 0
     - 0
     - yes
     - yes
     - 54.2 / 1,407.1
   * - jc_dc
     - 768613a
     - 295,502
     - 55,041
     - 48
     - -741.8 / -25,201
     - 41.7 / 0
     - -553.9 / -1,518
     - 10.1 / 0
     - 0
     - 0
     - yes
     - yes
     - 36.2 / 1,358.0
   * - jc_lsu
     - 7854983
     - 284,223
     - 35,438
     - 0
     - -1,205.2 / -866,424
     - 39.1 / 0
     - -819.8 / -362,410
     - 10.7 / 0
     - 0
     - 0
     - yes
     - yes
     - -173.4 / 1,277.2

Every row, and jc_mmu, jc_bp and jc_iq below, was laid out from the RTL of this tree: the
RTL files and includes that each unit's layout reads are the same at its commit as in this
tree, except one comment in jc_dc_mshr, which has changed since 768613a. make pnr-synth-jc_dc
on this tree gives a netlist identical byte for byte to the one that jc_dc's row was laid
out from. jc_ex, jc_fp, jc_ren, jc_biu
and jc_bp were proved equal by one proof of the routed netlist against the RTL; jc_rob,
jc_fe, jc_mmu, jc_dc, jc_lsu and jc_ra by the two proofs that the
check makes now. The hold repair margin of 10 ps was not in the configuration when
jc_ex, jc_fp and jc_ren were laid out, so those three ran with a margin of zero, and jc_ren
misses hold at BC by 1.5 ps.

No unit passes. Every routed unit has setup paths below zero at both corners, and they are
boundary paths. jc_rob's worst path runs from ra_mode_i[1] to pmp_wr_data_o at both
corners (-1,351.0 ps at WC, -888.8 ps at BC), and jc_fe's from bi_inv_line_i to inj_done_o
(-868.0 ps at WC, -663.9 ps at BC). jc_dc's worst
path ends at inj_done_o at both corners, from the register u_mpipe.mp0_set[0] at WC
(-741.8 ps) and from inj_target_i[0] at BC (-553.9 ps). No input of jc_dc reaches
mshr_kept_o within the cycle, and sleep_i reaches only the register of the MSHR share.
jc_lsu's worst
path runs from fl_lq_idx_i[0] to wb_prd_o[6] at WC (-1,205.2 ps) and to wb_data_o[118] at
BC (-819.8 ps). jc_ra's runs from flush_valid_i to ra_exit_o[0] at WC (-530.5 ps) and from
flush_ra_exit_i to ra_exit_o[1] at BC (-474.9 ps), and the two paths differ by less than
0.1 ps at either corner. The reset input rst_ni meets recovery in these five units, by
356.6 ps in jc_rob, 452.0 ps in jc_fe, 172.1 ps in jc_dc, 78.2 ps in jc_lsu and 830.0 ps in
jc_ra at WC (782.4 ps, 832.3 ps, 716.2 ps, 647.4 ps and 1,003.3 ps at BC). A path from an
input straight to an output starts 420 ps below zero under these budgets, and the worst
paths are of the kinds that `Budgets at synthesis`_ lists. Between registers every routed
unit meets the clock at both corners but jc_lsu, which misses it by 173.4 ps at WC and meets
it at BC.

Every routed unit has every net routed and no router violation, and meets hold at both
corners but jc_ren (-1.5 ps at BC). Every routed netlist is proved equal to its RTL, and
every one leaves reset with its control outputs known.

These units have no row:

* jc_mmu (laid out from 768613a, the RTL of this tree, 80,870 cells after synthesis, 16
  fakeregfile_128x64 macros) ends routing with 25 violations after three reroute passes, all
  on M4 and M5 at the pins of its macros: 9 M4 spacing, 7 M4 end-of-line spacing and 3 M4
  end-of-line keep-out violations and 6 shorts (5 on M4, 1 on M5). Without the reroute it
  had ended with 26 (from 07b2625, the same RTL). The flow's extraction refuses a
  layout with shorts, so it has no timing figures. Its routed netlist is proved equal to its
  RTL, and its control outputs are known after reset.
* jc_bp, laid out from 768613a (the RTL of this tree), ends routing with 1,244 violations
  after three reroute passes at the pins of its 34 fakeregfile_128x64 macros (1,714 without
  the reroute, from 8be0cc6). The kinds that the router counts most are 424 end-of-line
  spacing and keep-out violations, 187 spacing violations and 170 shorts on M4, 241 cut
  spacing violations on V4 to V6 and 70 end-of-line keep-out violations on M5. Before the reroute the router reported that the violations sit at
  pins, obstructions or supply wires and do not move. It has no timing figures for the same
  reason. Its routed netlist is proved equal to its RTL, and its control outputs are known
  after reset.
* jc_iq, laid out from 8be0cc6 (the RTL of this tree; 388,823 cells after synthesis, 61,608
  square um of cells after placement at 46% utilization), did not route. Global routing left
  351,718 gcell edges over capacity, the first pass of detailed routing left 2,293,901
  violations after about 4 minutes, and the run was stopped there because it could not end
  in the time of its run. The setup repair after global routing ended at -1,637 ps at WC,
  with 4,355 endpoints below zero (worst at rf_rd_data_o). The unit is too large and too
  dense in wires for one layout at this utilization. The sign-off paragraph of the
  requirements allows a reduced size, which was not tried.

The router used at most 9.9 GB (jc_iq in detailed routing), and at most 4.5 GB for every
other unit. A layout of a routed unit took 1 to 25 minutes with 3 threads, and a whole
``make pnr-unit-UNIT`` of jc_rob, jc_mmu and jc_fe took 10, 11 and 20 minutes, with at most
3.4 GB in one process (jc_fe's router). Run beside one or two other runs, a whole ``make
pnr-unit-UNIT`` of jc_ra, jc_lsu and jc_dc took about 2, 25 and 34 minutes, with at most
4.5 GB in one process (jc_dc's router).
