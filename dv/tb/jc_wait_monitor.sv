// Translation waiter counts at the ports of jc_mmu_wait

module jc_wait_monitor #(
    parameter int PORTS = 2,
    parameter int PINS = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [PORTS-1:0] al_valid_i,
    input logic [PORTS-1:0] al_ok_i,
    input logic [PINS-1:0] pin_i
);

  // Data slots of the waiter table
  localparam int DATA_WAITERS = 8;

  int pins;
  bit refused_parked;
  bit refused_full;
  longint unsigned refused = 0;
  longint unsigned refused_parked_cycles = 0;
  longint unsigned refused_full_cycles = 0;
  int pins_max = 0;
  longint unsigned cycle = 0;

  // A pinned DTLB entry is held by a parked waiter, so DATA_WAITERS pins mean every data
  // waiter is parked
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_parked = 1'b0;
      refused_full = 1'b0;
    end else begin
      cycle++;
      pins = $countones(pin_i);
      if (pins > pins_max) pins_max = pins;
      refused_parked = |(al_valid_i & ~al_ok_i) && pins != 0;
      refused_full = |(al_valid_i & ~al_ok_i) && pins >= DATA_WAITERS;
      if (|(al_valid_i & ~al_ok_i)) refused++;
      // Report the first such cycle, since a hang stops the run before the final counts
      if (refused_full && refused_full_cycles == 0)
        $display("jc_wait_monitor: a waiter refused with %0d DTLB entries pinned at cycle %0d after reset",
                 pins, cycle);
      if (refused_parked) refused_parked_cycles++;
      if (refused_full) refused_full_cycles++;
    end
  end

  // A miss refused while a parked slot waits for its own replay. Every slot parked at once is
  // only counted: with a fair replay pick parked slots leave within a few cycles.
  cp_wait_refused_parked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused_parked);

  final
    $display("jc_wait_monitor: %0d cycles with a waiter refused, %0d of them with a DTLB entry pinned, %0d with %0d or more, at most %0d pinned",
             refused, refused_parked_cycles, refused_full_cycles, DATA_WAITERS, pins_max);

endmodule

bind jc_mmu_wait jc_wait_monitor #(
    .PORTS($bits(al_valid_i)),
    .PINS($bits(pin_o))
) u_wait_monitor (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .al_valid_i(al_valid_i),
    .al_ok_i(al_ok_o),
    .pin_i(pin_o)
);
