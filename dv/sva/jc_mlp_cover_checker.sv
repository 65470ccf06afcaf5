// Cover points of one hart's misses beside a sleeping hart

`include "jc_axi_read_ports.svh"

// Bound to the ports of jc_core. It sees the data reads open at the AXI read ports and each
// hart's trace slots and committed stores, and nothing inside the core. A hart is taken as
// asleep while its last trace slot is a WFI. A committed store of that hart that still waits
// to drain shows only as a read of its line, so reads of lines that the hart has stored to are
// never counted as the other hart's.
module jc_mlp_cover_checker #(
    parameter int NUM_HARTS = 2,
    parameter int SLOTS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI reads at the ports
    `JC_AXI_READ_INPUTS,

    // Commit trace
    input logic [SLOTS-1:0] trc_valid_i,
    input logic [SLOTS-1:0] trc_hart_i,
    input logic [SLOTS*32-1:0] trc_insn_i,
    input logic [SLOTS-1:0] trc_trap_i,
    input logic [SLOTS-1:0] trc_st_valid_i,
    input logic [SLOTS*64-1:0] trc_st_addr_i
);

  import jc_open_read_pkg::*;

  localparam int MSHRS = 16;
  localparam logic [31:0] WFI = 32'h1050_0073;

  // Reads open at the ports
  longint unsigned cycle;
  jc_open_read_tracker u_reads (.*);

  // Each hart's last trace slot and the lines of its committed stores
  longint unsigned last_slot[2];
  bit slot_seen[2];
  bit last_wfi[2];
  bit stored[2][longint unsigned];

  bit cov_all_one_hart;
  bit reported;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_reads.clear();
      for (int h = 0; h < 2; h++) begin
        last_slot[h] = 0;
        slot_seen[h] = 1'b0;
        last_wfi[h] = 1'b0;
        stored[h].delete();
      end
      cycle = 0;
      cov_all_one_hart = 1'b0;
    end else begin
      bit slot_now[2];
      int open_data;
      longint unsigned oldest;
      read_t data_reads[$];
      cycle++;

      // Find the hart slots of this cycle
      slot_now[0] = 1'b0;
      slot_now[1] = 1'b0;
      for (int s = 0; s < SLOTS; s++)
        if (trc_valid_i[s]) slot_now[int'(trc_hart_i[s]) % 2] = 1'b1;

      // Judge this cycle against the reads open before its edge
      cov_all_one_hart = 1'b0;
      if (NUM_HARTS == 2) begin

        // Count the open data reads and find the oldest, once for both harts
        u_reads.open_of_kind(READ_DATA, data_reads);
        open_data = data_reads.size();
        oldest = cycle;
        foreach (data_reads[i])
        if (data_reads[i].issued < oldest) oldest = data_reads[i].issued;

        // Look for a hart asleep before every open read, none of them on a line it stored to
        for (int h = 0; h < 2; h++) begin
          bit other_line;
          if (open_data != MSHRS || !slot_seen[h] || !last_wfi[h] || slot_now[h] || last_slot[h] >= oldest) continue;
          other_line = 1'b0;
          foreach (data_reads[i])
          if (stored[h].exists(longint'(line_of(data_reads[i].addr)))) other_line = 1'b1;
          if (!other_line) begin
            cov_all_one_hart = 1'b1;
            if (!reported)
              $display("jc_mlp_cover_checker: cycle %0d: %0d L1D reads open, the oldest from cycle %0d, hart %0d asleep in WFI since cycle %0d",
                       cycle, open_data, oldest, h, last_slot[h]);
            reported = 1'b1;
          end
        end
      end

      // Track the reads at the ports
      u_reads.update();

      // Take the trace slots of this cycle
      for (int s = 0; s < SLOTS; s++)
        if (trc_valid_i[s]) begin
          int h;
          h = int'(trc_hart_i[s]) % 2;
          last_slot[h] = cycle;
          slot_seen[h] = 1'b1;
          last_wfi[h] = !trc_trap_i[s] && trc_insn_i[32*s+:32] == WFI;
          if (trc_st_valid_i[s]) stored[h][longint'(trc_st_addr_i[64*s+:64] >> LINE_LSB)] = 1'b1;
        end
    end
  end

  initial reported = 1'b0;

  // All 16 L1D reads open, every one accepted while one hart slept in WFI
  cp_mshr_all_beside_wfi :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_all_one_hart);

endmodule
