// Cover points of one hart's misses beside a sleeping hart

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
    input logic axi_arvalid_i,
    input logic axi_arready_i,
    input logic [3:0] axi_arid_i,
    input logic [39:0] axi_araddr_i,
    input logic [3:0] axi_arcache_i,
    input logic [2:0] axi_arprot_i,
    input logic axi_rvalid_i,
    input logic axi_rready_i,
    input logic axi_rlast_i,
    input logic [3:0] axi_rid_i,

    // Commit trace
    input logic [SLOTS-1:0] trc_valid_i,
    input logic [SLOTS-1:0] trc_hart_i,
    input logic [SLOTS*32-1:0] trc_insn_i,
    input logic [SLOTS-1:0] trc_trap_i,
    input logic [SLOTS-1:0] trc_st_valid_i,
    input logic [SLOTS*64-1:0] trc_st_addr_i
);

  localparam int LINE_LSB = 6;
  localparam int MSHRS = 16;
  localparam logic [31:0] WFI = 32'h1050_0073;

  // Reads open at the ports per ID, in issue order: data or not, line and AR handshake cycle
  longint unsigned cycle;
  bit read_data[16][$];
  longint unsigned read_line[16][$];
  longint unsigned read_start[16][$];

  // Each hart's last trace slot and the lines of its committed stores
  longint unsigned last_slot[2];
  bit slot_seen[2];
  bit last_wfi[2];
  bit stored[2][longint unsigned];

  bit cov_all_one_hart;
  bit reported;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < 16; id++) begin
        read_data[id].delete();
        read_line[id].delete();
        read_start[id].delete();
      end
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
      cycle++;

      // Find the hart slots of this cycle
      slot_now[0] = 1'b0;
      slot_now[1] = 1'b0;
      for (int s = 0; s < SLOTS; s++)
        if (trc_valid_i[s]) slot_now[int'(trc_hart_i[s]) % 2] = 1'b1;

      // Judge this cycle against the reads open before its edge
      cov_all_one_hart = 1'b0;
      if (NUM_HARTS == 2) begin
        for (int h = 0; h < 2; h++) begin
          bit other_line;
          open_data = 0;
          oldest = cycle;
          other_line = 1'b0;
          for (int id = 0; id < 16; id++)
            foreach (read_data[id][i])
              if (read_data[id][i]) begin
                open_data++;
                if (read_start[id][i] < oldest) oldest = read_start[id][i];
                if (stored[h].exists(read_line[id][i])) other_line = 1'b1;
              end
          if (open_data == MSHRS && slot_seen[h] && last_wfi[h] && !slot_now[h] && last_slot[h] < oldest &&
              !other_line) begin
            cov_all_one_hart = 1'b1;
            if (!reported)
              $display("jc_mlp_cover_checker: cycle %0d: %0d L1D reads open, the oldest from cycle %0d, hart %0d asleep in WFI since cycle %0d",
                       cycle, open_data, oldest, h, last_slot[h]);
            reported = 1'b1;
          end
        end
      end

      // Take the handshakes of this edge
      if (axi_arvalid_i && axi_arready_i) begin
        read_data[axi_arid_i].push_back(axi_arcache_i == 4'b1111 && !axi_arprot_i[2]);
        read_line[axi_arid_i].push_back(longint'(axi_araddr_i >> LINE_LSB));
        read_start[axi_arid_i].push_back(cycle);
      end
      if (axi_rvalid_i && axi_rready_i && axi_rlast_i && read_data[axi_rid_i].size() != 0) begin
        void'(read_data[axi_rid_i].pop_front());
        void'(read_line[axi_rid_i].pop_front());
        void'(read_start[axi_rid_i].pop_front());
      end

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
