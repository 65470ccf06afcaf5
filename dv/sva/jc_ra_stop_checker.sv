// Runahead fetch stop at the prefetch cap and the MSHR share

`include "jc_axi_read_ports.svh"

// A hart in runahead stops fetching while the prefetch cap is reached, or while an MSHR is
// free but the hart may take none (architecture document, Pseudo-retirement and L1D). In
// smt2 a hart may take a free MSHR only if the other hart can still hold two afterwards, so
// hart h may take one exactly when held[h] + max(held[o], 2) <= 15, and while a store, LR or
// AMO of the hart finds none it may take, the hart's prefetches take none either.
//
// jc_ra_stop_checker is bound inside jc_core. It takes the cap, the prefetch count and the
// stop from jc_ra's ports, and counts the MSHRs of each hart from the data line reads at the
// AXI ports, so its view of the share owes nothing to jc_dc. A test names each hart's address
// regions (+ra_stop_regions<h>=LO:HI[/LO:HI]..., hexadecimal, upper bound excluded), which
// only that hart's program touches, and a data read outside them fails the run. Without
// regions, the two harts' reads are counted together.
//
// jc_fe_stop_checker is bound into jc_fe on its ports: a stopped hart is not fetched.
module jc_ra_stop_checker #(
    parameter int NUM_HARTS = 2,
    parameter int CAP_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI at the core's ports
    `JC_AXI_READ_INPUTS,
    input logic axi_awvalid_i,
    input logic axi_awready_i,
    input logic axi_bvalid_i,
    input logic axi_bready_i,

    // jc_ra ports
    input logic [CAP_W-1:0] smt_pf_cap_i,
    input logic [CAP_W-1:0] pf_busy_i,
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic [NUM_HARTS-1:0] fetch_stop_i
);

  import jc_open_read_pkg::*;

  localparam int MSHRS = 16;
  localparam int SHARE = 2;
  localparam int REGIONS = 4;
  localparam int WB_ENTRIES = 8;

  // jc_dc holds an MSHR from its allocation, before the read's AR, until the install after
  // the last R beat. The install follows the serving of the requests that wait on the fill,
  // one a cycle (at most the 32 LQ entries), and may wait for a free write-back buffer entry
  // (jc_core interface document, Back-invalidate). A store or locked access that waited for
  // an MSHR then issues from its drain queue and allocates in the main pipe behind at most a
  // fill and the other hart's drain. So a read counts as possibly held from LEAD cycles
  // before its AR is first offered, which covers the queue of up to 16 reads that jc_biu
  // offers one a cycle, until TAIL cycles after its last beat, 32 waiters, the install and
  // the drain with room to spare. The tail does not run while WB_ENTRIES writes are
  // outstanding at the ports, since the install may then wait for a B response.
  localparam int LEAD = 32;
  localparam int TAIL = 96;

  // Each hart's regions
  longint unsigned region_lo[2][REGIONS];
  longint unsigned region_hi[2][REGIONS];
  int region_count[2];
  bit regions_set;
  initial begin
    regions_set = 1'b0;
    for (int h = 0; h < 2; h++) begin
      string text;
      region_count[h] = 0;
      if ($value$plusargs($sformatf("ra_stop_regions%0d=%%s", h), text)) begin
        // Split at each slash and read one LO:HI pair from each part
        int start;
        start = 0;
        for (int i = 0; i <= text.len(); i++) begin
          if (i == text.len() || text[i] == "/") begin
            longint unsigned lo;
            longint unsigned hi;
            if (region_count[h] == REGIONS || $sscanf(text.substr(start, i - 1), "%h:%h", lo, hi) != 2) begin
              $error("jc_ra_stop_checker: +ra_stop_regions%0d=%s is not LO:HI[/LO:HI]...", h, text);
              jc_sva_pkg::failures++;
            end else begin
              region_lo[h][region_count[h]] = lo;
              region_hi[h][region_count[h]] = hi;
              region_count[h]++;
            end
            start = i + 1;
          end
        end
        regions_set = 1'b1;
      end
    end
  end

  function automatic int hart_of(longint unsigned addr);
    int found;
    found = -1;
    for (int h = 0; h < 2; h++)
    for (int r = 0; r < region_count[h]; r++)
    if (addr >= region_lo[h][r] && addr < region_hi[h][r]) found = h;
    return found;
  endfunction

  // The hart of a read, hart 0 for every read without regions, and -1 outside them
  function automatic int hart_of_read(logic [39:0] addr);
    return regions_set ? hart_of(longint'(addr)) : 0;
  endfunction

  // Reads open at the ports, data reads per hart counted from their first AR cycle, ended
  // reads still in their tail, and writes outstanding
  jc_open_read_tracker u_reads (.*);
  int tail_left[$];
  int tail_hart[$];
  int open_reads[2];
  int writes_open;

  // Possibly held MSHRs per hart, and the stop judged LEAD cycles late
  int held_hi[2];
  bit kept_now[2];
  bit [NUM_HARTS-1:0] stop_line[LEAD+3];
  bit [NUM_HARTS-1:0] active_line[LEAD+3];
  bit capped_line[LEAD+3];
  bit [NUM_HARTS-1:0] kept_line[LEAD+3];
  bit [CAP_W-1:0] busy_line[LEAD+3];
  int filled;
  bit bad_stop[2];
  bit was_kept[2];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_reads.clear();
      tail_left.delete();
      tail_hart.delete();
      for (int h = 0; h < 2; h++) begin
        open_reads[h] = 0;
        held_hi[h] = 0;
        kept_now[h] = 1'b0;
        bad_stop[h] = 1'b0;
        was_kept[h] = 1'b0;
      end
      writes_open = 0;
      filled = 0;
    end else begin
      // Track the reads at the ports
      u_reads.update();

      // Count a data read from the first cycle its AR is offered
      if (u_reads.offered && u_reads.offered_read.kind == READ_DATA) begin
        int h;
        h = hart_of_read(u_reads.offered_read.addr);
        if (h < 0) begin
          $error("jc_ra_stop_checker: data read of %010h outside the harts' regions", u_reads.offered_read.addr);
          jc_sva_pkg::failures++;
          h = 0;
        end
        open_reads[h]++;
      end

      // Move a data read to its tail at its last beat
      if (u_reads.retired && u_reads.retired_read.kind == READ_DATA) begin
        int h;
        h = hart_of_read(u_reads.retired_read.addr);
        if (h < 0) h = 0;
        open_reads[h]--;
        tail_left.push_back(TAIL + LEAD);
        tail_hart.push_back(h);
      end

      // Run the tails while the write-back buffer may have room
      if (axi_awvalid_i && axi_awready_i) writes_open++;
      if (axi_bvalid_i && axi_bready_i && writes_open > 0) writes_open--;
      if (writes_open < WB_ENTRIES) begin
        for (int i = tail_left.size() - 1; i >= 0; i--) begin
          tail_left[i]--;
          if (tail_left[i] <= 0) begin
            tail_left.delete(i);
            tail_hart.delete(i);
          end
        end
      end

      // Judge whether hart h may have found no MSHR it may take, LEAD cycles ago
      for (int h = 0; h < 2; h++) held_hi[h] = open_reads[h];
      foreach (tail_hart[i]) held_hi[tail_hart[i]]++;
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (NUM_HARTS == 1) kept_now[h] = 1'b0;
        else if (regions_set) kept_now[h] = held_hi[h] + (held_hi[1-h] > SHARE ? held_hi[1-h] : SHARE) >= MSHRS;
        else kept_now[h] = held_hi[0] + held_hi[1] >= MSHRS - SHARE;
      end

      // Delay the stop, the period and the cap by LEAD cycles
      for (int i = LEAD + 2; i > 0; i--) begin
        stop_line[i] = stop_line[i-1];
        active_line[i] = active_line[i-1];
        capped_line[i] = capped_line[i-1];
        busy_line[i] = busy_line[i-1];
      end
      stop_line[0] = fetch_stop_i;
      active_line[0] = ra_active_i;
      capped_line[0] = pf_busy_i >= smt_pf_cap_i;
      busy_line[0] = pf_busy_i;
      for (int i = 2; i > 0; i--) kept_line[i] = kept_line[i-1];
      for (int h = 0; h < NUM_HARTS; h++) kept_line[0][h] = kept_now[h];
      if (filled < LEAD + 3) filled++;

      // A stop LEAD cycles ago needs the cap or a kept MSHR in that cycle or the two before
      for (int h = 0; h < NUM_HARTS; h++) begin
        bad_stop[h] = filled == LEAD + 3 && stop_line[LEAD][h] &&
            !(active_line[LEAD][h] && (capped_line[LEAD] || capped_line[LEAD+1] ||
              kept_line[0][h] || kept_line[1][h] || kept_line[2][h]));
        was_kept[h] = filled == LEAD + 3 && stop_line[LEAD][h] && !capped_line[LEAD] && !capped_line[LEAD+1];
      end
    end
  end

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
        ra_active_i[h] && capped && capped_d1 |-> fetch_stop_i[h])
    else begin
      $error("jc_ra_stop_checker: hart %0d in runahead at the prefetch cap (%0d of %0d) is not stopped", h,
             pf_busy_i, smt_pf_cap_i);
      jc_sva_pkg::failures++;
    end

    // Raised only in a period, at the cap or with no MSHR the hart may take
    a_ra_stop_only_at_cap_or_share :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_stop[h])
    else begin
      $error("jc_ra_stop_checker: hart %0d stopped %0d cycles ago below the prefetch cap (%0d of %0d) with an MSHR it may take (held now at most %0d and %0d) or outside a period",
             h, LEAD, busy_line[LEAD], smt_pf_cap_i, held_hi[0], held_hi[1]);
      jc_sva_pkg::failures++;
    end

    // Stopped below the cap by the share or a waiting store
    cp_ra_fetch_stop_kept :
    cover property (@(posedge clk_i) disable iff (!rst_ni) was_kept[h]);
  end

  cp_ra_fetch_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |fetch_stop_i);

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
      $error("jc_fe_stop_checker: hart %0d fetched while stopped", h);
      jc_sva_pkg::failures++;
    end
  end

endmodule
