// Page walks of a hart asleep in WFI

`include "jc_axi_read_ports.svh"

// Bound inside jc_core on its AXI read ports, its commit trace, the PTE read port and the MSHR
// count of jc_dc. A test names the hart that sleeps (+walk_hart), the region that only the
// other hart's misses read (+walk_flood_lo, +walk_flood_hi) and the sleeping hart's page
// tables (+walk_pte_lo, +walk_pte_hi), all hexadecimal with the upper bound excluded. A hart
// sleeps from the trace slot of its WFI to its next trace slot, which is its wake.
//
// A PTE read that the sleeping hart's walk hands to jc_dc needs an MSHR from that handshake on
// at the earliest. The interface lets it wait until the first MSHR then in flight ends, which
// the checker takes as the first last R beat, at least +walk_window cycles after the handshake,
// of an L1D read open at it. The window covers the read's way into the miss logic, so that a
// read that ends before the miss was seen never sets the bound. The AR handshake of the PTE
// line must come within +walk_margin cycles of that last beat.
module jc_sleep_walk_checker #(
    parameter int NUM_HARTS = 2,
    parameter int SLOTS = 4,
    parameter int PTE_ADDR_W = 37,
    parameter int MSHRS = 16,
    parameter int LINE_W = 34
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI reads at the ports
    `JC_AXI_READ_INPUTS,

    // Commit trace
    input logic [SLOTS-1:0] trc_valid_i,
    input logic [SLOTS-1:0] trc_hart_i,
    input logic [SLOTS*64-1:0] trc_pc_i,
    input logic [SLOTS*32-1:0] trc_insn_i,
    input logic [SLOTS-1:0] trc_trap_i,

    // PTE reads of the walkers at jc_dc
    input logic ptw_req_valid_i,
    input logic ptw_req_ready_i,
    input logic ptw_req_id_i,
    input logic ptw_req_hart_i,
    input logic [PTE_ADDR_W-1:0] ptw_req_paddr_i,
    input logic ptw_rsp_valid_i,
    input logic ptw_rsp_id_i,

    // MSHRs in use
    input logic [4:0] mshr_busy_i
);

  import jc_open_read_pkg::*;

  localparam int SHARE = 2;
  localparam int WALKERS = 2;
  localparam logic [31:0] WFI = 32'h10500073;

  // Settings
  bit armed;
  int sleeper;
  logic [LINE_W-1:0] flood_lo;
  logic [LINE_W-1:0] flood_hi;
  logic [LINE_W-1:0] pte_lo;
  logic [LINE_W-1:0] pte_hi;
  longint unsigned margin;
  longint unsigned window;
  int unsigned expect_judged;
  int unsigned expect_flood;

  function automatic bit read_hex(string name, output longint unsigned value);
    return $value$plusargs({name, "=%h"}, value) != 0;
  endfunction

  initial begin
    longint unsigned lo;
    longint unsigned hi;
    armed = $value$plusargs("walk_hart=%d", sleeper) != 0;
    flood_lo = '0;
    flood_hi = '0;
    pte_lo = '0;
    pte_hi = '0;
    if (!$value$plusargs("walk_margin=%d", margin)) margin = 100;
    if (!$value$plusargs("walk_window=%d", window)) window = 16;
    if (!$value$plusargs("walk_expect=%d", expect_judged)) expect_judged = 0;
    if (!$value$plusargs("walk_expect_flood=%d", expect_flood)) expect_flood = 0;
    if (armed) begin
      if (sleeper < 0 || sleeper >= NUM_HARTS || NUM_HARTS != 2) begin
        $error("jc_sleep_walk_checker: +walk_hart=%0d needs a hart of two", sleeper);
        jc_sva_pkg::failures++;
        armed = 1'b0;
      end else if (!read_hex("walk_flood_lo", lo) || !read_hex("walk_flood_hi", hi)) begin
        $error("jc_sleep_walk_checker: +walk_hart needs +walk_flood_lo and +walk_flood_hi");
        jc_sva_pkg::failures++;
        armed = 1'b0;
      end else begin
        flood_lo = LINE_W'(lo >> LINE_LSB);
        flood_hi = LINE_W'(hi >> LINE_LSB);
        if (!read_hex("walk_pte_lo", lo) || !read_hex("walk_pte_hi", hi)) begin
          $error("jc_sleep_walk_checker: +walk_hart needs +walk_pte_lo and +walk_pte_hi");
          jc_sva_pkg::failures++;
          armed = 1'b0;
        end
        pte_lo = LINE_W'(lo >> LINE_LSB);
        pte_hi = LINE_W'(hi >> LINE_LSB);
      end
      if (armed)
        $display("jc_sleep_walk_checker: hart %0d sleeps, flood lines %h to %h, page-table lines %h to %h, margin %0d after the first end from %0d cycles on",
                 sleeper, flood_lo, flood_hi, pte_lo, pte_hi, margin, window);
    end
  end

  function automatic string state_name(bit sleeping);
    string name;
    if (sleeping) name = "asleep";
    else name = "awake";
    return name;
  endfunction

  function automatic bit in_flood(logic [LINE_W-1:0] line);
    return line >= flood_lo && line < flood_hi;
  endfunction

  function automatic bit in_pte(logic [LINE_W-1:0] line);
    return line >= pte_lo && line < pte_hi;
  endfunction

  // Reads open at the ports
  jc_open_read_tracker u_reads (.*);
  int unsigned open_flood;
  int unsigned open_data;
  longint unsigned cycle;

  // Sleep of the sleeping hart, from its trace slots
  bit asleep;
  longint unsigned slept_at;
  int unsigned sleeps;
  int unsigned max_flood_asleep;
  int unsigned max_flood_awake;

  // The PTE read of each walker that waits for its line: its handshake, the reads open then
  // (up to tracker cycle upto), the first of them to end from the window on, whether every
  // MSHR was in use in each cycle from the window to that end, and whether 16 reads of other
  // lines were open on the bus in some cycle up to that end
  typedef struct packed {
    bit valid;
    bit judged;
    logic [LINE_W-1:0] line;
    longint unsigned asked;
    longint unsigned upto;
    int unsigned open;
    int unsigned flood;
    bit end_seen;
    longint unsigned end_at;
    bit full;
    bit bus_full;
  } pending_t;
  pending_t pending[WALKERS];

  // Results
  int unsigned judged;
  int unsigned waited;
  int unsigned hits;
  int unsigned awake_reads;
  longint unsigned longest_after_end;
  int unsigned errors;

  bit cov_waited_full;

  function automatic void fail(string text);
    $error("jc_sleep_walk_checker: cycle %0d: %s", cycle, text);
    errors++;
    jc_sva_pkg::failures++;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_reads.clear();
      open_flood = 0;
      open_data = 0;
      cycle = 0;
      asleep = 1'b0;
      slept_at = 0;
      sleeps = 0;
      max_flood_asleep = 0;
      max_flood_awake = 0;
      for (int w = 0; w < WALKERS; w++) pending[w] = '0;
      judged = 0;
      waited = 0;
      hits = 0;
      awake_reads = 0;
      longest_after_end = 0;
      cov_waited_full = 1'b0;
    end else if (armed) begin
      cycle++;
      cov_waited_full = 1'b0;

      // Deadlines that passed before this edge, and the MSHRs in use while a read waits
      for (int w = 0; w < WALKERS; w++) begin
        if (!pending[w].valid) continue;
        if (!pending[w].end_seen && cycle >= pending[w].asked + window && mshr_busy_i != 5'(MSHRS))
          pending[w].full = 1'b0;
        if (!pending[w].end_seen && open_data == MSHRS) pending[w].bus_full = 1'b1;
        if (pending[w].judged && pending[w].end_seen && cycle > pending[w].end_at + margin) begin
          fail($sformatf("PTE line %h of walker %0d, handed to jc_dc at cycle %0d with %0d reads open, has no read by %0d, the first of them having ended at %0d",
                         pending[w].line, w, pending[w].asked, pending[w].open, pending[w].end_at + margin,
                         pending[w].end_at));
          pending[w].valid = 1'b0;
        end
      end

      // Answers of reads that hit or joined a read on the bus
      if (ptw_rsp_valid_i && pending[ptw_rsp_id_i].valid) begin
        $display("jc_sleep_walk_checker: PTE line %h of walker %0d answered at cycle %0d with no read of its own",
                 pending[ptw_rsp_id_i].line, ptw_rsp_id_i, cycle);
        hits++;
        pending[ptw_rsp_id_i].valid = 1'b0;
      end

      // PTE reads of the sleeping hart handed to jc_dc, with the reads open before this edge
      if (ptw_req_valid_i && ptw_req_ready_i && int'(ptw_req_hart_i) == sleeper) begin
        logic [LINE_W-1:0] line;
        line = LINE_W'(ptw_req_paddr_i >> (LINE_LSB - 3));
        if (in_pte(line)) begin
          read_t open_reads[$];
          bit on_bus;
          string note;
          u_reads.open_of_kind(READ_DATA, open_reads);
          on_bus = u_reads.open_on_line(READ_DATA, line) != 0;
          note = "";
          if (on_bus) note = ", its line already on the bus";
          pending[ptw_req_id_i] = '{valid: !on_bus, judged: asleep, line: line, asked: cycle, upto: u_reads.cycle,
                                    open: open_reads.size(), flood: open_flood, end_seen: open_reads.size() == 0,
                                    end_at: cycle, full: 1'b1, bus_full: open_reads.size() == MSHRS};
          if (!asleep) awake_reads++;
          $display("jc_sleep_walk_checker: PTE line %h of hart %0d, walker %0d, handed to jc_dc at cycle %0d %s, %0d L1D reads open, %0d of the flood, %0d MSHRs in use%s",
                   line, sleeper, ptw_req_id_i, cycle, state_name(asleep), open_reads.size(), open_flood,
                   mshr_busy_i, note);
        end
      end

      // Trace slots of the sleeping hart
      for (int s = 0; s < SLOTS; s++) begin
        if (!trc_valid_i[s] || int'(trc_hart_i[s]) != sleeper) continue;
        if (asleep) begin
          asleep = 1'b0;
          $display("jc_sleep_walk_checker: hart %0d wakes at cycle %0d, pc %h, after %0d cycles, with %0d flood reads open",
                   sleeper, cycle, trc_pc_i[64*s+:64], cycle - slept_at, open_flood);
        end
        if (!trc_trap_i[s] && trc_insn_i[32*s+:32] == WFI) begin
          asleep = 1'b1;
          slept_at = cycle;
          sleeps++;
          $display("jc_sleep_walk_checker: hart %0d WFI at pc %h in its trace slot at cycle %0d, %0d flood reads open",
                   sleeper, trc_pc_i[64*s+:64], cycle, open_flood);
        end
      end

      // Track the reads at the ports
      u_reads.update();

      // Reads accepted in this cycle
      if (u_reads.accepted && u_reads.accepted_read.kind == READ_DATA) begin
        read_t entry;
        logic [LINE_W-1:0] line;
        entry = u_reads.accepted_read;
        line = line_of(entry.addr);
        open_data++;
        if (in_flood(line)) begin
          open_flood++;
          if (asleep && open_flood > max_flood_asleep) max_flood_asleep = open_flood;
          if (!asleep && open_flood > max_flood_awake) max_flood_awake = open_flood;
          if (!asleep && open_flood > MSHRS - SHARE)
            fail($sformatf("hart %0d is awake and the other hart has %0d line reads open", sleeper, open_flood));
          if (open_flood > MSHRS) fail($sformatf("the other hart has %0d line reads open", open_flood));
        end
        if (in_pte(line)) begin
          $display("jc_sleep_walk_checker: AR of PTE line %h at cycle %0d, hart %0d %s, %0d flood reads open",
                   line, cycle, sleeper, state_name(asleep), open_flood);
          for (int w = 0; w < WALKERS; w++) begin
            longint unsigned after_end;
            string busy_note;
            string bus_note;
            if (!pending[w].valid || pending[w].line != line) continue;
            pending[w].valid = 1'b0;
            if (!pending[w].judged) continue;
            judged++;
            after_end = pending[w].end_seen && cycle > pending[w].end_at ? cycle - pending[w].end_at : 0;
            if (after_end > longest_after_end) longest_after_end = after_end;
            $display("jc_sleep_walk_checker: PTE line %h of walker %0d read at cycle %0d, %0d after it was handed to jc_dc with %0d reads open, %s",
                     line, w, cycle, cycle - pending[w].asked, pending[w].open,
                     pending[w].end_seen ? $sformatf("the first of them ended at %0d, bound %0d", pending[w].end_at,
                                                     pending[w].end_at + margin) :
                     "none of them ended before");
            if (pending[w].end_seen && cycle > pending[w].end_at + margin)
              fail($sformatf("PTE line %h of walker %0d read at cycle %0d, after the bound %0d", line, w, cycle,
                             pending[w].end_at + margin));
            if (pending[w].end_seen && pending[w].open != 0 && cycle > pending[w].end_at) begin
              waited++;
              cov_waited_full = pending[w].bus_full;
              busy_note = "not always all";
              if (pending[w].full) busy_note = "all";
              bus_note = "never with 16 reads on the bus";
              if (pending[w].bus_full) bus_note = "with 16 reads of other lines on the bus at once";
              $display("jc_sleep_walk_checker: PTE line %h of walker %0d waited for an end, %s MSHRs in use from the window on, %s",
                       line, w, busy_note, bus_note);
            end
          end
        end
      end

      // Last beats of this cycle
      if (u_reads.retired && u_reads.retired_read.kind == READ_DATA) begin
        read_t done;
        done = u_reads.retired_read;
        if (open_data > 0) open_data--;
        if (in_flood(line_of(done.addr)) && open_flood > 0) open_flood--;
        if (in_pte(line_of(done.addr)))
          $display("jc_sleep_walk_checker: last beat of PTE line %h at cycle %0d", line_of(done.addr), cycle);
        for (int w = 0; w < WALKERS; w++)
        if (pending[w].valid && !pending[w].end_seen && done.issued <= pending[w].upto &&
            cycle >= pending[w].asked + window) begin
          pending[w].end_seen = 1'b1;
          pending[w].end_at = cycle;
        end
      end
    end
  end

  // End-of-test checks, called by the testbench
  function automatic int check();
    int failed;
    failed = int'(errors);
    if (!armed) return failed;
    $display("jc_sleep_walk_checker: %0d sleeps, %0d PTE reads judged asleep, %0d of them after an end, %0d answered without a read, %0d handed over awake, longest read after the first end %0d, most flood reads open %0d asleep and %0d awake",
             sleeps, judged, waited, hits, awake_reads, longest_after_end, max_flood_asleep, max_flood_awake);
    for (int w = 0; w < WALKERS; w++)
    if (pending[w].valid && pending[w].judged) begin
      $error("jc_sleep_walk_checker: PTE line %h of walker %0d, handed to jc_dc at cycle %0d, was never read",
             pending[w].line, w, pending[w].asked);
      failed++;
    end
    if (judged < expect_judged) begin
      $error("jc_sleep_walk_checker: %0d PTE reads judged while hart %0d slept, expected at least %0d", judged, sleeper,
             expect_judged);
      failed++;
    end
    if (max_flood_asleep < expect_flood) begin
      $error("jc_sleep_walk_checker: at most %0d flood reads open while hart %0d slept, expected at least %0d",
             max_flood_asleep, sleeper, expect_flood);
      failed++;
    end
    return failed;
  endfunction

  // A PTE read of the sleeping hart accepted after the first end of a read open when jc_dc
  // took it, with 16 reads of other lines on the bus at once before that end
  cp_sleep_walk_waited :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_waited_full);

endmodule
