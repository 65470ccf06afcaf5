// Cover points of drains beside store misses

`include "jc_axi_read_ports.svh"

// Bound inside jc_core on its AXI read ports, on the nets between jc_lsu, jc_dc and jc_ra,
// and on the MSHR counts of jc_dc.
// The test names each hart's store region (+drain_cover<h>=LO:HI, hexadecimal, upper bound
// excluded), lines that only that hart's stores touch, so every data read of the region open
// at the ports is the MSHR of one of its store misses. In the shared form both harts name one
// region.
module jc_drain_cover_checker #(
    parameter int NUM_HARTS = 2,
    parameter int LINE_W = 34
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI reads at the ports
    `JC_AXI_READ_INPUTS,

    // Store drains, locked requests and I/O writes offered by jc_lsu, and runahead
    input logic dr_valid_i,
    input logic dr_hart_i,
    input logic [36:0] dr_paddr_i,
    input logic lk_req_valid_i,
    input logic lk_req_hart_i,
    input logic io_wr_valid_i,
    input logic io_wr_hart_i,
    input logic [NUM_HARTS-1:0] ra_active_i,

    // Harts asleep in WFI, and MSHRs free, held by each hart and guarded per hart
    input logic [NUM_HARTS-1:0] sleep_i,
    input logic [4:0] mshr_free_i,
    input logic [9:0] mshr_held_i,
    input logic [1:0] mshr_guard_i
);

  localparam int LINE_LSB = 6;
  localparam int MSHRS = 16;
  localparam int MOST = 12;

  // Each hart's store region, as lines
  logic [LINE_W-1:0] region_lo[2];
  logic [LINE_W-1:0] region_hi[2];
  bit region_set[2];
  initial begin
    for (int h = 0; h < 2; h++) begin
      string text;
      longint unsigned lo;
      longint unsigned hi;
      region_set[h] = 1'b0;
      region_lo[h] = '0;
      region_hi[h] = '0;
      if ($value$plusargs($sformatf("drain_cover%0d=%%s", h), text)) begin
        if ($sscanf(text, "%h:%h", lo, hi) == 2) begin
          region_lo[h] = LINE_W'(lo >> LINE_LSB);
          region_hi[h] = LINE_W'(hi >> LINE_LSB);
          region_set[h] = 1'b1;
        end else begin
          $error("jc_drain_cover_checker: +drain_cover%0d=%s is not LO:HI", h, text);
          jc_sva_pkg::failures++;
        end
      end
    end
  end

  function automatic bit in_region(int h, logic [LINE_W-1:0] line);
    return region_set[h] && line >= region_lo[h] && line < region_hi[h];
  endfunction

  import jc_open_read_pkg::*;

  // Reads open at the ports, and the last cycle in which each hart offered a drain of a line
  localparam longint unsigned MERGE_WINDOW = 64;
  longint unsigned cycle;
  jc_open_read_tracker u_reads (.*);
  longint unsigned drain_seen[2][logic [LINE_W-1:0]];

  bit cov_other_full;
  bit cov_other_most;
  bit cov_other_locked;
  bit cov_other_io;
  bit cov_ra_beside;
  bit cov_both_most;
  bit cov_merge;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_reads.clear();
      cycle = 0;
      for (int h = 0; h < 2; h++) drain_seen[h].delete();
      cov_other_full = 1'b0;
      cov_other_most = 1'b0;
      cov_other_locked = 1'b0;
      cov_other_io = 1'b0;
      cov_ra_beside = 1'b0;
      cov_both_most = 1'b0;
      cov_merge = 1'b0;
    end else begin
      logic [LINE_W-1:0] dr_line;
      int unsigned open_reads[2];
      dr_line = dr_paddr_i[36:LINE_LSB-3];
      cycle++;

      // Count the data reads of each region open before this edge
      for (int h = 0; h < 2; h++)
      open_reads[h] = region_set[h] ? u_reads.open_in(READ_DATA, region_lo[h], region_hi[h]) : 0;

      // Judge this cycle against them
      cov_other_full = 1'b0;
      cov_other_most = 1'b0;
      cov_other_locked = 1'b0;
      cov_other_io = 1'b0;
      cov_ra_beside = 1'b0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        int other;
        other = NUM_HARTS - 1 - h;
        // In the shared form the region's reads are both harts' misses
        if (other == h || (region_set[other] && region_lo[other] == region_lo[h])) continue;
        if (open_reads[h] == MSHRS && dr_valid_i && int'(dr_hart_i) == other) cov_other_full = 1'b1;
        if (open_reads[h] >= MOST && dr_valid_i && int'(dr_hart_i) == other) cov_other_most = 1'b1;
        if (open_reads[h] >= MOST && lk_req_valid_i && int'(lk_req_hart_i) == other) cov_other_locked = 1'b1;
        if (open_reads[h] >= MOST && io_wr_valid_i && int'(io_wr_hart_i) == other) cov_other_io = 1'b1;
        if (open_reads[h] >= MSHRS / 2 && ra_active_i[other]) cov_ra_beside = 1'b1;
      end
      cov_both_most = NUM_HARTS == 2 && region_set[0] && region_set[1] && region_lo[0] != region_lo[1] &&
          open_reads[0] > 0 && open_reads[1] > 0 && open_reads[0] + open_reads[1] >= MOST && dr_valid_i;
      // A drain of a line with its read open, whose read the other hart's drain started or
      // met: that hart offered a drain of the line from shortly before the AR handshake on
      cov_merge = 1'b0;
      if (dr_valid_i && NUM_HARTS == 2 && (in_region(0, dr_line) || in_region(1, dr_line))) begin
        read_t read;
        if (u_reads.newest_on_line(READ_DATA, dr_line, read)) begin
          int other;
          other = 1 - int'(dr_hart_i);
          cov_merge = drain_seen[other].exists(dr_line) &&
              drain_seen[other][dr_line] + MERGE_WINDOW >= read.issued;
        end
      end
      if (dr_valid_i && (in_region(0, dr_line) || in_region(1, dr_line))) drain_seen[dr_hart_i][dr_line] = cycle;

      // Track the reads at the ports
      u_reads.update();
    end
  end

  // Share of a hart asleep in WFI: the other hart holds all 16 MSHRs, the sleeper's guard
  // sets while no MSHR is free, and the sleeper wakes while the other hart holds 15 or 16
  logic [NUM_HARTS-1:0] sleep_q;
  logic [1:0] guard_q;
  logic cov_sleep_all;
  logic cov_sleep_guard;
  logic cov_wake_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_q <= '0;
      guard_q <= '0;
    end else begin
      sleep_q <= sleep_i;
      guard_q <= mshr_guard_i;
    end
  end

  always_comb begin
    cov_sleep_all   = 1'b0;
    cov_sleep_guard = 1'b0;
    cov_wake_full   = 1'b0;
    if (NUM_HARTS == 2) begin
      for (int h = 0; h < 2; h++) begin
        int other;
        other = 1 - h;
        if (mshr_held_i[5*h+:5] == 5'(MSHRS) && sleep_i[other]) cov_sleep_all = 1'b1;
        if (sleep_i[other] && mshr_guard_i[other] && !guard_q[other] && mshr_free_i == 5'd0)
          cov_sleep_guard = 1'b1;
        if (sleep_q[other] && !sleep_i[other] && mshr_held_i[5*h+:5] >= 5'(MSHRS - 1))
          cov_wake_full = 1'b1;
      end
    end
  end

  cp_share_sleep_all :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_sleep_all);

  cp_share_sleep_guard :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_sleep_guard);

  cp_share_wake_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_wake_full);

  // All 16, or at least 12, MSHRs hold one hart's store misses while the other hart offers
  // a store drain, an LR, SC or AMO, or an I/O write
  cp_drain_other_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_other_full);

  cp_drain_other_most :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_other_most);

  cp_drain_other_most_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_other_locked);

  cp_drain_other_most_io :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_other_io);

  // A hart runs ahead while at least 8 MSHRs hold the other hart's store misses
  cp_drain_ra_beside_stores :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_ra_beside);

  // At least 12 MSHRs hold store misses of both harts, with a drain offered
  cp_drain_both_most :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_both_most);

  // A drain offered while the line's read is open, after the other hart's drain of that line
  // from 64 cycles before the read's AR handshake on
  cp_drain_merge_harts :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_merge);

endmodule
