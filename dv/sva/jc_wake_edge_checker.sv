// Short sleeps and wakes beside the other hart's misses

`include "jc_axi_read_ports.svh"

module jc_wake_edge_checker #(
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
    input logic [SLOTS*64-1:0] trc_pc_i,
    input logic [SLOTS*32-1:0] trc_insn_i,
    input logic [SLOTS-1:0] trc_trap_i,

    // External interrupt inputs of the core
    input logic [NUM_HARTS-1:0] irq_meip_i
);

  localparam int IDS = 16;
  localparam int MSHRS = 16;
  localparam int SHARE = 2;
  localparam int LINE_LSB = 6;
  localparam int GRAB_WINDOW = 4;
  localparam logic [31:0] WFI = 32'h10500073;

  typedef struct {
    logic [39:0] addr;
    bit flood;
    bit own;
    bit data;
    bit at_wake;
    bit behind;
  } read_t;

  // Settings
  bit armed;
  int sleeper;
  logic [39:0] flood_lo;
  logic [39:0] flood_hi;
  logic [39:0] own_lo;
  logic [39:0] own_hi;
  logic [63:0] end_pc;
  longint unsigned margin;
  longint unsigned short_sleep;
  longint unsigned resume_bound;
  int unsigned expect_wakes;
  int unsigned expect_short;
  int unsigned expect_pending;

  function automatic bit read_hex(string name, output longint unsigned value);
    return $value$plusargs({name, "=%h"}, value) != 0;
  endfunction

  initial begin
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned pc;
    armed = $test$plusargs("wake_edge");
    if (!$value$plusargs("wake_hart=%d", sleeper)) sleeper = 1;
    if (!$value$plusargs("wake_margin=%d", margin)) margin = 100;
    if (!$value$plusargs("wake_edge_short=%d", short_sleep)) short_sleep = 32;
    if (!$value$plusargs("wake_edge_resume=%d", resume_bound)) resume_bound = 100;
    if (!$value$plusargs("wake_edge_expect_wakes=%d", expect_wakes)) expect_wakes = 0;
    if (!$value$plusargs("wake_edge_expect_short=%d", expect_short)) expect_short = 0;
    if (!$value$plusargs("wake_edge_expect_pending=%d", expect_pending)) expect_pending = 0;
    flood_lo = '0;
    flood_hi = '0;
    own_lo = '0;
    own_hi = '0;
    end_pc = '0;
    if (armed) begin
      if (NUM_HARTS != 2 || sleeper < 0 || sleeper >= NUM_HARTS) begin
        $error("jc_wake_edge_checker: +wake_hart=%0d needs a hart of two", sleeper);
        jc_sva_pkg::failures++;
        armed = 1'b0;
      end else if (!read_hex("wake_flood_lo", lo) || !read_hex("wake_flood_hi", hi)) begin
        $error("jc_wake_edge_checker: +wake_edge needs +wake_flood_lo and +wake_flood_hi");
        jc_sva_pkg::failures++;
        armed = 1'b0;
      end else begin
        flood_lo = lo;
        flood_hi = hi;
        if (!read_hex("wake_edge_lo", lo) || !read_hex("wake_edge_hi", hi) || !read_hex("wake_edge_pc", pc)) begin
          $error("jc_wake_edge_checker: +wake_edge needs +wake_edge_lo, +wake_edge_hi and +wake_edge_pc");
          jc_sva_pkg::failures++;
          armed = 1'b0;
        end
        own_lo = lo;
        own_hi = hi;
        end_pc = pc;
      end
      if (armed)
        $display("jc_wake_edge_checker: hart %0d sleeps, flood %h to %h, own %h to %h, end pc %h, margin %0d, short below %0d, resume within %0d",
                 sleeper, flood_lo, flood_hi, own_lo, own_hi, end_pc, margin, short_sleep, resume_bound);
    end
  end

  // Reads open at the ports by ARID, oldest first
  read_t open[IDS][$];
  int unsigned open_flood;
  int unsigned open_own;
  longint unsigned cycle;

  // MEIP of the sleeping hart in mip, which holds the input taken at the edge before, and the
  // first cycle of its current high run
  bit meip_taken;
  bit pending;
  longint unsigned pending_since;

  // The sleep: its WFI slot, the most reads of the other hart open during it, and when the
  // interrupt made it pending and enabled
  bit asleep;
  longint unsigned wfi_at;
  int unsigned most_flood;
  bit woken;
  longint unsigned wake_cond_at;
  bit pending_at_wfi;

  // The wake: its slot, the MSHRs the hart held (k, its reads open then), the end of the
  // (2 - k)-th read of the other hart open then, and the first line read and end PC after it
  bit end_pending;
  bit read_pending;
  longint unsigned wake_at;
  int unsigned wake_held;
  int unsigned wake_need;
  int unsigned wake_ends;
  bit base_seen;
  longint unsigned base;
  longint unsigned behind_end;

  // Counts and the longest figures seen
  int unsigned wakes;
  int unsigned wakes_judged;
  int unsigned reads_judged;
  int unsigned shorts;
  int unsigned pending_wfis;
  longint unsigned last_grab_at;
  bit grab_seen;
  longint unsigned shortest_sleep;
  longint unsigned longest_resume;
  int offset_lo;
  int offset_hi;
  bit offset_set;
  int unsigned errors;

  bit cov_short;
  bit cov_pending;
  bit cov_grab;

  function automatic void fail(string text);
    $error("jc_wake_edge_checker: cycle %0d: %s", cycle, text);
    errors++;
    jc_sva_pkg::failures++;
  endfunction

  function automatic longint unsigned commit_deadline();
    return (behind_end > base ? behind_end : base) + margin;
  endfunction

  // Note a grab of the other hart near the wake condition
  function automatic void note_grab(longint unsigned at);
    if (!woken) return;
    if ((at >= wake_cond_at ? at - wake_cond_at : wake_cond_at - at) <= GRAB_WINDOW) begin
      if (!grab_seen)
        $display("jc_wake_edge_checker: hart %0d's wake condition at cycle %0d, the other hart's read %0d accepted at %0d",
                 sleeper, wake_cond_at, open_flood, at);
      cov_grab = 1'b1;
      grab_seen = 1'b1;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < IDS; id++) open[id].delete();
      open_flood = 0;
      open_own = 0;
      cycle = 0;
      meip_taken = 1'b0;
      pending = 1'b0;
      pending_since = 0;
      asleep = 1'b0;
      wfi_at = 0;
      most_flood = 0;
      woken = 1'b0;
      wake_cond_at = 0;
      pending_at_wfi = 1'b0;
      end_pending = 1'b0;
      read_pending = 1'b0;
      wake_at = 0;
      wake_held = 0;
      wake_need = 0;
      wake_ends = 0;
      base_seen = 1'b0;
      base = 0;
      behind_end = 0;
      wakes = 0;
      wakes_judged = 0;
      reads_judged = 0;
      shorts = 0;
      pending_wfis = 0;
      last_grab_at = 0;
      grab_seen = 1'b0;
      shortest_sleep = '1;
      longest_resume = 0;
      offset_lo = 0;
      offset_hi = 0;
      offset_set = 1'b0;
      cov_short = 1'b0;
      cov_pending = 1'b0;
      cov_grab = 1'b0;
    end else if (armed) begin
      cycle++;
      cov_short = 1'b0;
      cov_pending = 1'b0;
      cov_grab = 1'b0;

      // mip of the cycle that ends at this edge
      if (meip_taken && !pending) pending_since = cycle;
      pending = meip_taken;
      meip_taken = irq_meip_i[sleeper];

      // Wake condition of a sleep
      if (asleep && pending && !woken) begin
        woken = 1'b1;
        wake_cond_at = cycle;
        grab_seen = 1'b0;
        if (last_grab_at != 0) note_grab(last_grab_at);
      end

      // Deadlines that passed before this edge
      if (asleep && woken && cycle > (wake_cond_at > wfi_at ? wake_cond_at : wfi_at) + resume_bound) begin
        fail($sformatf("hart %0d slept at cycle %0d, MEIP was pending and enabled from %0d, and it has not resumed by %0d",
                       sleeper, wfi_at, wake_cond_at, cycle - 1));
        asleep = 1'b0;
      end
      if (read_pending && base_seen && cycle > base + margin) begin
        fail($sformatf("hart %0d woke at cycle %0d holding %0d MSHRs, the other hart's read %0d ended at %0d, and no line read of it by %0d",
                       sleeper, wake_at, wake_held, wake_need, base, base + margin));
        read_pending = 1'b0;
      end
      if (end_pending && base_seen && cycle > commit_deadline()) begin
        fail($sformatf("hart %0d woke at cycle %0d holding %0d MSHRs, the other hart's read %0d ended at %0d, and pc %h has not committed by %0d",
                       sleeper, wake_at, wake_held, wake_need, base, end_pc, commit_deadline()));
        end_pending = 1'b0;
      end

      // Trace slots of the sleeping hart in slot order
      for (int s = 0; s < SLOTS; s++) begin
        logic [63:0] pc;
        logic [31:0] insn;
        if (!trc_valid_i[s] || int'(trc_hart_i[s]) != sleeper) continue;
        pc = trc_pc_i[64*s+:64];
        insn = trc_insn_i[32*s+:32];

        // Judge the sleep that this slot ends
        if (asleep) begin
          longint unsigned length;
          int offset;
          asleep = 1'b0;
          wakes++;
          length = cycle - wfi_at;
          if (length < shortest_sleep) shortest_sleep = length;
          if (woken) begin
            longint unsigned resume;
            offset = pending_at_wfi ? -int'(wfi_at - pending_since) : int'(wake_cond_at - wfi_at);
            if (!offset_set || offset < offset_lo) offset_lo = offset;
            if (!offset_set || offset > offset_hi) offset_hi = offset;
            offset_set = 1'b1;
            resume = cycle - (wake_cond_at > wfi_at ? wake_cond_at : wfi_at);
            if (resume > longest_resume) longest_resume = resume;
            $display("jc_wake_edge_checker: hart %0d slept %0d cycles from cycle %0d, MEIP pending at %0d cycles from its WFI, resumed %0d after, %0d of the other hart's reads open at most",
                     sleeper, length, wfi_at, offset, resume, most_flood);
          end else
            $display("jc_wake_edge_checker: hart %0d slept %0d cycles from cycle %0d and resumed without MEIP pending",
                     sleeper, length, wfi_at);
          if (length < short_sleep && most_flood >= MSHRS - SHARE) begin
            shorts++;
            cov_short = 1'b1;
          end

          // Start the wait of the first line read and the end PC, unless the hart holds its
          // whole share, which the bound does not cover
          end_pending = open_own < SHARE;
          read_pending = open_own < SHARE;
          if (open_own >= SHARE)
            $display("jc_wake_edge_checker: hart %0d woke at cycle %0d holding %0d MSHRs, not judged", sleeper, cycle,
                     open_own);
          wake_at = cycle;
          wake_held = open_own;
          wake_need = open_own < SHARE ? SHARE - open_own : 0;
          if (wake_need > open_flood) wake_need = open_flood;
          wake_ends = 0;
          base_seen = wake_need == 0;
          base = cycle;
          behind_end = 0;
          for (int id = 0; id < IDS; id++) foreach (open[id][i]) open[id][i].at_wake = open[id][i].flood;
        end
        if (trc_trap_i[s]) continue;

        // Start a sleep
        if (insn == WFI) begin
          asleep = 1'b1;
          wfi_at = cycle;
          most_flood = open_flood;
          woken = pending;
          wake_cond_at = cycle;
          pending_at_wfi = pending;
          grab_seen = 1'b0;
          if (pending) begin
            pending_wfis++;
            cov_pending = 1'b1;
            if (last_grab_at != 0) note_grab(last_grab_at);
          end
        end

        // Judge the end PC
        if (end_pending && pc == end_pc) begin
          end_pending = 1'b0;
          wakes_judged++;
          if (read_pending) begin
            read_pending = 1'b0;
            $display("jc_wake_edge_checker: pc %h of hart %0d commits at cycle %0d with no line read since its wake",
                     pc, sleeper, cycle);
          end
          $display("jc_wake_edge_checker: pc %h of hart %0d commits at cycle %0d, %0d after its wake holding %0d MSHRs%s",
                   pc, sleeper, cycle, cycle - wake_at, wake_held,
                   base_seen ? $sformatf(", bound %0d", commit_deadline()) : ", before the other hart's reads ended");
          if (base_seen && cycle > commit_deadline())
            fail($sformatf("pc %h of hart %0d committed at cycle %0d, after the bound %0d", pc, sleeper, cycle,
                           commit_deadline()));
        end
      end

      // AR handshake
      if (axi_arvalid_i && axi_arready_i) begin
        read_t entry;
        entry.addr = axi_araddr_i;
        entry.data = axi_arcache_i == 4'b1111 && !axi_arprot_i[2];
        entry.flood = entry.data && axi_araddr_i >= flood_lo && axi_araddr_i < flood_hi;
        entry.own = entry.data && axi_araddr_i >= own_lo && axi_araddr_i < own_hi;
        entry.at_wake = 1'b0;
        entry.behind = entry.own && open[axi_arid_i].size() != 0;
        open[axi_arid_i].push_back(entry);
        if (entry.flood) begin
          open_flood++;
          if (asleep && open_flood > most_flood) most_flood = open_flood;
          if (!asleep && open_flood > MSHRS - SHARE)
            fail($sformatf("hart %0d is awake and the other hart has %0d line reads open", sleeper, open_flood));
          if (open_flood > MSHRS - SHARE) begin
            last_grab_at = cycle;
            note_grab(cycle);
          end
        end
        if (entry.own) begin
          open_own++;
          if (read_pending) begin
            read_pending = 1'b0;
            reads_judged++;
            $display("jc_wake_edge_checker: line %h of hart %0d read at cycle %0d, %0d after its wake holding %0d MSHRs%s",
                     axi_araddr_i[39:LINE_LSB], sleeper, cycle, cycle - wake_at, wake_held,
                     base_seen ? $sformatf(", bound %0d", base + margin) : ", before the other hart's reads ended");
            if (base_seen && cycle > base + margin)
              fail($sformatf("line read of hart %0d at cycle %0d, after the bound %0d", sleeper, cycle, base + margin));
          end
        end
      end

      // Last beat, which closes the oldest read of its ID
      if (axi_rvalid_i && axi_rready_i && axi_rlast_i && open[axi_rid_i].size() != 0) begin
        read_t done;
        done = open[axi_rid_i].pop_front();
        if (done.flood && open_flood > 0) open_flood--;
        if (done.own && open_own > 0) open_own--;
        if (done.at_wake && !base_seen) begin
          wake_ends++;
          if (wake_ends >= wake_need) begin
            base_seen = 1'b1;
            if (cycle > base) base = cycle;
          end
        end

        // A read that waited behind this one may be late by as much, as AXI allows
        if (open[axi_rid_i].size() != 0 && open[axi_rid_i][0].behind) begin
          open[axi_rid_i][0].behind = 1'b0;
          behind_end = cycle;
        end
      end
    end
  end

  // End-of-test checks, called by the testbench
  function automatic int check();
    int failed;
    failed = int'(errors);
    if (!armed) return failed;
    $display("jc_wake_edge_checker: %0d wakes, %0d end pcs and %0d line reads judged, %0d short sleeps beside %0d reads, %0d WFIs with MEIP pending, shortest sleep %0d, longest resume %0d, MEIP pending from %0d to %0d cycles after the WFI",
             wakes, wakes_judged, reads_judged, shorts, MSHRS - SHARE, pending_wfis,
             shortest_sleep, longest_resume, offset_lo, offset_hi);
    if (asleep) begin
      $error("jc_wake_edge_checker: hart %0d still sleeps from cycle %0d", sleeper, wfi_at);
      failed++;
    end
    if (end_pending) begin
      $error("jc_wake_edge_checker: pc %h of hart %0d never committed after its wake at cycle %0d", end_pc, sleeper,
             wake_at);
      failed++;
    end
    if (wakes_judged < expect_wakes) begin
      $error("jc_wake_edge_checker: %0d end pcs judged, expected at least %0d", wakes_judged, expect_wakes);
      failed++;
    end
    if (shorts < expect_short) begin
      $error("jc_wake_edge_checker: %0d short sleeps, expected at least %0d", shorts, expect_short);
      failed++;
    end
    if (pending_wfis < expect_pending) begin
      $error("jc_wake_edge_checker: %0d WFIs with MEIP pending, expected at least %0d", pending_wfis, expect_pending);
      failed++;
    end
    return failed;
  endfunction

  // A sleep shorter than +wake_edge_short cycles while the other hart has 14 reads open or more
  cp_wake_edge_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_short);

  // A WFI that commits with MEIP pending and enabled
  cp_wake_edge_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_pending);

  // A 15th or 16th read of the other hart accepted within four cycles of a wake condition
  cp_wake_edge_grab :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_grab);

endmodule
