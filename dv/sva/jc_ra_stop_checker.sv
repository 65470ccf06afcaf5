// Runahead fetch stop at the prefetch cap

// A hart in runahead stops fetching while the runahead prefetches hold PF_CAP MSHRs or more
// (architecture document, Runahead, Pseudo-retirement). jc_ra_stop_checker is bound into
// jc_ra on its ports: the stop is raised for a hart in runahead at the cap and for no other
// hart. jc_fe_stop_checker is bound into jc_fe on its ports: a stopped hart is not fetched.
module jc_ra_stop_checker #(
    parameter int NUM_HARTS = 2,
    parameter int CAP_W = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CAP_W-1:0] smt_pf_cap_i,
    input logic [CAP_W-1:0] pf_busy_i,
    input logic [NUM_HARTS-1:0] ra_active_o,
    input logic [NUM_HARTS-1:0] fetch_stop_o
);

  wire capped = pf_busy_i >= smt_pf_cap_i;
  logic capped_d1;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) capped_d1 <= 1'b0;
    else capped_d1 <= capped;
  end

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    // Raised in a period at the cap, allowing one cycle for either edge
    a_ra_stop_at_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_active_o[h] && capped && capped_d1 |-> fetch_stop_o[h])
    else begin
      $error("jc_ra_stop_checker: hart %0d in runahead at the prefetch cap (%0d of %0d) is not stopped", h,
             pf_busy_i, smt_pf_cap_i);
      jc_sva_pkg::failures++;
    end
    a_ra_stop_only_at_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fetch_stop_o[h] |-> ra_active_o[h] && (capped || capped_d1))
    else begin
      $error("jc_ra_stop_checker: hart %0d stopped below the prefetch cap (%0d of %0d) or outside a period", h,
             pf_busy_i, smt_pf_cap_i);
      jc_sva_pkg::failures++;
    end
  end

  cp_ra_fetch_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |fetch_stop_o);

endmodule

module jc_fe_stop_checker #(
    parameter int NUM_HARTS = 2,
    parameter int HART_W = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_HARTS-1:0] ra_fetch_stop_i,
    input logic bp_f1_valid_o,
    input logic [HART_W-1:0] bp_f1_hart_o
);

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    a_fe_stopped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bp_f1_valid_o && bp_f1_hart_o == HART_W'(h) |-> !$past(ra_fetch_stop_i[h]))
    else begin
      $error("jc_fe_stop_checker: hart %0d fetched while stopped at the prefetch cap", h);
      jc_sva_pkg::failures++;
    end
  end

endmodule
