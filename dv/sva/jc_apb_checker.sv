// APB3 slave port checker

module jc_apb_checker #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32,
    parameter int MAX_ACCESS = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [ADDR_W-1:0] apb_paddr_i,
    input logic [DATA_W-1:0] apb_pwdata_i,
    input logic [DATA_W-1:0] apb_prdata_o,
    input logic apb_pready_o,
    input logic apb_pslverr_o
);

  `include "jc_apb.vh"

  // Longest access phase, the specification's unless given
  localparam int ACCESS_LIMIT = MAX_ACCESS != 0 ? MAX_ACCESS : APB_MAX_WAIT;

  wire access = apb_psel_i && apb_penable_i;
  wire [ADDR_W+DATA_W:0] request = {apb_paddr_i, apb_pwrite_i, apb_pwdata_i};

  // Setup phase is followed by the access phase with the same request
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i && $stable(
      request
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_apb_checker: setup phase not followed by its access phase");
  end

  // Access phase holds until PREADY
  a_access_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && !apb_pready_o |=> access && $stable(
      request
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_apb_checker: access phase dropped or changed before PREADY");
  end

  // PENABLE only with PSEL, and low after the transfer ends
  a_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_penable_i |-> apb_psel_i)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_apb_checker: PENABLE without PSEL");
  end

  a_enable_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && apb_pready_o |=> !apb_penable_i)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_apb_checker: PENABLE still high after the transfer");
  end

  // No transfer completes in reset and until the third edge that samples rst_ni high
  int released;
  always @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) released <= 0;
    else if (released < 3) released <= released + 1;
  wire in_reset = !rst_ni || released < 3;

  // High in the first cycle after reset
  logic first_cycle;
  always @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) first_cycle <= 1'b0;
    else first_cycle <= released == 2;

  // Flops that start from random state and see no reset edge take their reset values at the
  // first clock edge, so the reset values are checked from the second edge of the simulation.
  // The outputs take their reset values at the first edge after rst_ni falls, so the values
  // sampled at that edge are still the old ones.
  logic started = 1'b0;
  always @(posedge clk_i) started <= 1'b1;

  a_reset_values :
  assert property (@(posedge clk_i) started && in_reset && !$fell(rst_ni) |-> !apb_pready_o && !apb_pslverr_o &&
      apb_prdata_o == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_apb_checker: output not at its reset value in reset");
  end

  // Known values
  a_known_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {apb_psel_i, apb_penable_i}
  ) && (!apb_psel_i || !$isunknown(
      request
  )))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_apb_checker: unknown request");
  end

  a_known_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> !$isunknown(apb_pready_o))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_apb_checker: unknown PREADY in the access phase");
  end

  a_known_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && apb_pready_o |-> !$isunknown(
      apb_pslverr_o
  ) && (apb_pwrite_i || !$isunknown(
      apb_prdata_o
  )))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_apb_checker: unknown PSLVERR or PRDATA at the end of a transfer");
  end

  // Access phase within the specification's bound, counted outside reset
  int access_cycles;
  always @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) access_cycles <= 0;
    else if (access && !apb_pready_o && !in_reset) access_cycles <= access_cycles + 1;
    else if (!access || apb_pready_o) access_cycles <= 0;

  a_access_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_cycles < ACCESS_LIMIT)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_apb_checker: access phase longer than %0d cycles", ACCESS_LIMIT);
  end

  // Cover points
  cp_apb_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access && !apb_pready_o ##1 access &&
      apb_pready_o);

  cp_apb_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access && apb_pready_o && apb_pslverr_o);

  cp_rst_mid_apb :
  cover property (@(posedge clk_i) $fell(rst_ni) && access);

  cp_rst_first_apb :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_cycle && access && apb_pready_o);

endmodule
