// Fetch and rename grant monitor

module jc_grant_monitor #(
    parameter int NUM_HARTS = 2,
    parameter int LANES = 4
) (
    clk_i,
    rst_ni,
    running_i,
    ra_mode_i,
    fe_elig_i,
    fe_go_i,
    fe_pick_i,
    rn_take_i,
    rn_fits_i,
    rn_ready_i,
    rn_go_i,
    rn_pick_i,
    rn_lane_i,
    f2_taken_i,
    f2_hart_i,
    f1_valid_i,
    f1_hart_i
);

  `include "jc_params.vh"

  localparam int NH = NUM_HARTS;

  input logic clk_i;
  input logic rst_ni;
  input bit running_i[NH];
  input logic [NH-1:0] ra_mode_i;
  input logic [NH-1:0] fe_elig_i;
  input logic fe_go_i;
  input logic [HART_W-1:0] fe_pick_i;
  input logic [NH*LANES-1:0] rn_take_i;
  input logic [NH-1:0] rn_fits_i;
  input logic [NH-1:0] rn_ready_i;
  input logic rn_go_i;
  input logic [HART_W-1:0] rn_pick_i;
  input logic [LANES-1:0] rn_lane_i;
  input logic f2_taken_i;
  input logic [HART_W-1:0] f2_hart_i;
  input logic f1_valid_i;
  input logic [HART_W-1:0] f1_hart_i;

  // Counts per hart, over the cycles that the slot monitor counts
  longint unsigned cycles[NH];
  longint unsigned fe_elig[NH];
  longint unsigned fe_grant[NH];
  longint unsigned fe_lost[NH];
  longint unsigned rn_group[NH];
  longint unsigned rn_nofit[NH];
  longint unsigned rn_grant[NH];
  longint unsigned rn_lost[NH];
  longint unsigned rn_lanes[NH];
  longint unsigned other_ra[NH];
  longint unsigned fe_lost_ra[NH];
  longint unsigned rn_lost_ra[NH];
  longint unsigned taken[NH];
  longint unsigned taken_own[NH];
  longint unsigned taken_other[NH];

  initial
    for (int h = 0; h < NH; h++) begin
      cycles[h] = 0;
      fe_elig[h] = 0;
      fe_grant[h] = 0;
      fe_lost[h] = 0;
      rn_group[h] = 0;
      rn_nofit[h] = 0;
      rn_grant[h] = 0;
      rn_lost[h] = 0;
      rn_lanes[h] = 0;
      other_ra[h] = 0;
      fe_lost_ra[h] = 0;
      rn_lost_ra[h] = 0;
      taken[h] = 0;
      taken_own[h] = 0;
      taken_other[h] = 0;
    end

  // Count every cycle of a running hart
  always @(posedge clk_i)
    if (rst_ni)
      for (int h = 0; h < NH; h++)
      if (running_i[h]) begin
        bit fe_mine;
        bit rn_mine;
        bit ra_other;
        ra_other = 1'b0;
        for (int g = 0; g < NH; g++) if (g != h && ra_mode_i[g]) ra_other = 1'b1;
        fe_mine = fe_go_i && int'(fe_pick_i) == h;
        rn_mine = rn_go_i && int'(rn_pick_i) == h;
        cycles[h]++;
        fe_elig[h] += fe_elig_i[h];
        fe_grant[h] += fe_mine;
        fe_lost[h] += fe_elig_i[h] && fe_go_i && !fe_mine;
        rn_group[h] += rn_take_i[h*LANES];
        rn_nofit[h] += rn_take_i[h*LANES] && !rn_fits_i[h];
        rn_grant[h] += rn_mine;
        rn_lost[h] += rn_ready_i[h] && rn_go_i && !rn_mine;
        if (rn_mine) rn_lanes[h] += $countones(rn_lane_i);
        other_ra[h] += ra_other;
        fe_lost_ra[h] += ra_other && fe_elig_i[h] && fe_go_i && !fe_mine;
        rn_lost_ra[h] += ra_other && rn_ready_i[h] && rn_go_i && !rn_mine;

        // Count taken redirects in F2 and whose block sits behind them in F1
        if (f2_taken_i && int'(f2_hart_i) == h) begin
          taken[h]++;
          if (f1_valid_i && int'(f1_hart_i) == h) taken_own[h]++;
          if (f1_valid_i && int'(f1_hart_i) != h) taken_other[h]++;
        end
      end

  // Print one line per stage and hart
  final
    for (int h = 0; h < NH; h++) begin
      $display("grants: hart %0d, %0d cycles, %0d with the other hart in runahead", h, cycles[h],
               other_ra[h]);
      $display("grants: hart %0d   fetch eligible %0d, granted %0d, eligible but other hart granted %0d",
               h, fe_elig[h], fe_grant[h], fe_lost[h]);
      // Print the rename counts on two lines, because a concatenated format prints wrongly
      $display("grants: hart %0d   rename group waiting %0d, group over a cap or free count %0d", h,
               rn_group[h], rn_nofit[h]);
      $display("grants: hart %0d   rename granted %0d, ready but other hart granted %0d, renamed %0d (%0.2f a grant)",
               h, rn_grant[h], rn_lost[h], rn_lanes[h],
               rn_grant[h] == 0 ? 0.0 : real'(rn_lanes[h]) / real'(rn_grant[h]));
      $display("grants: hart %0d   lost to the other hart in runahead: fetch %0d, rename %0d", h,
               fe_lost_ra[h], rn_lost_ra[h]);
      $display("grants: hart %0d   taken redirects in F2 %0d, own block squashed in F1 %0d, other hart's block in F1 %0d",
               h, taken[h], taken_own[h], taken_other[h]);
    end

endmodule

bind jc_core jc_grant_monitor #(
    .NUM_HARTS(NUM_HARTS),
    .LANES(DECODE_W)
) u_grant_monitor (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    .running_i(u_slot_monitor.running),
    .ra_mode_i(ra_active),
    .fe_elig_i(u_fe.u_f0.elig),
    .fe_go_i(u_fe.u_f0.go),
    .fe_pick_i(u_fe.u_f0.pick),
    .rn_take_i(u_ren.u_r1.take),
    .rn_fits_i(u_ren.u_r1.fits),
    .rn_ready_i(u_ren.u_r1.ready),
    .rn_go_i(u_ren.u_r1.r1_go),
    .rn_pick_i(u_ren.u_r1.pick),
    .rn_lane_i(u_ren.u_r1.sel_lane),
    .f2_taken_i(u_fe.f2_taken),
    .f2_hart_i(u_fe.f2_hart_q),
    .f1_valid_i(u_fe.f1_valid),
    .f1_hart_i(u_fe.f1_hart)
);
