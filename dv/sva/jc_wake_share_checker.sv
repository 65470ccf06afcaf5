// MSHR share of a hart in WFI

`include "jc_axi_read_ports.svh"

// Bound inside jc_core on its AXI read ports, its commit trace and the drain offer of jc_lsu.
// A test names the hart that sleeps (+wake_hart), the region that only the other hart's misses
// read (+wake_flood_lo, +wake_flood_hi) and the sleeping hart's own store lines (+wake_lo,
// +wake_hi), all hexadecimal with the upper bound excluded. A hart sleeps from the trace slot
// of its WFI to its next trace slot, which is its wake.
module jc_wake_share_checker #(
    parameter int NUM_HARTS = 2,
    parameter int SLOTS = 4,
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
    input logic [SLOTS-1:0] trc_st_valid_i,
    input logic [SLOTS*64-1:0] trc_st_addr_i,

    // Store drains offered by jc_lsu
    input logic dr_valid_i,
    input logic dr_hart_i
);

  import jc_open_read_pkg::*;

  localparam int MSHRS = 16;
  localparam int SHARE = 2;
  localparam logic [31:0] WFI = 32'h10500073;
  localparam logic [6:0] OP_AMO = 7'b0101111;

  // Settings
  bit armed;
  int sleeper;
  logic [LINE_W-1:0] flood_lo;
  logic [LINE_W-1:0] flood_hi;
  logic [LINE_W-1:0] own_lo;
  logic [LINE_W-1:0] own_hi;
  logic [63:0] end_pc;
  bit end_pc_set;
  longint unsigned margin;
  int unsigned end_nth;
  int unsigned expect_ends;
  int unsigned expect_stores;
  int unsigned expect_locked;

  function automatic bit read_hex(string name, output longint unsigned value);
    return $value$plusargs({name, "=%h"}, value) != 0;
  endfunction

  initial begin
    longint unsigned value;
    longint unsigned lo;
    longint unsigned hi;
    armed = $value$plusargs("wake_hart=%d", sleeper) != 0;
    flood_lo = '0;
    flood_hi = '0;
    own_lo = '0;
    own_hi = '0;
    end_pc = '0;
    end_pc_set = 1'b0;
    if (!$value$plusargs("wake_margin=%d", margin)) margin = 100;
    if (!$value$plusargs("wake_end_nth=%d", end_nth)) end_nth = 1;
    if (end_nth < 1 || end_nth > SHARE) begin
      $error("jc_wake_share_checker: +wake_end_nth=%0d is not 1 to %0d", end_nth, SHARE);
      jc_sva_pkg::failures++;
      end_nth = 1;
    end
    if (!$value$plusargs("wake_expect_ends=%d", expect_ends)) expect_ends = 0;
    if (!$value$plusargs("wake_expect_stores=%d", expect_stores)) expect_stores = 0;
    if (!$value$plusargs("wake_expect_locked=%d", expect_locked)) expect_locked = 0;
    if (armed) begin
      if (sleeper < 0 || sleeper >= NUM_HARTS || NUM_HARTS != 2) begin
        $error("jc_wake_share_checker: +wake_hart=%0d needs a hart of two", sleeper);
        jc_sva_pkg::failures++;
        armed = 1'b0;
      end else if (!read_hex("wake_flood_lo", lo) || !read_hex("wake_flood_hi", hi)) begin
        $error("jc_wake_share_checker: +wake_hart needs +wake_flood_lo and +wake_flood_hi");
        jc_sva_pkg::failures++;
        armed = 1'b0;
      end else begin
        flood_lo = LINE_W'(lo >> LINE_LSB);
        flood_hi = LINE_W'(hi >> LINE_LSB);
        if (!read_hex("wake_lo", lo) || !read_hex("wake_hi", hi)) begin
          $error("jc_wake_share_checker: +wake_hart needs +wake_lo and +wake_hi");
          jc_sva_pkg::failures++;
          armed = 1'b0;
        end
        own_lo = LINE_W'(lo >> LINE_LSB);
        own_hi = LINE_W'(hi >> LINE_LSB);
      end
      if (read_hex("wake_end_pc", value)) begin
        end_pc = value;
        end_pc_set = 1'b1;
      end
      if (armed)
        $display("jc_wake_share_checker: hart %0d sleeps, flood lines %h to %h, own lines %h to %h, margin %0d from end %0d",
                 sleeper, flood_lo, flood_hi, own_lo, own_hi, margin, end_nth);
    end
  end

  function automatic bit in_flood(logic [LINE_W-1:0] line);
    return line >= flood_lo && line < flood_hi;
  endfunction

  function automatic bit in_own(logic [LINE_W-1:0] line);
    return line >= own_lo && line < own_hi;
  endfunction

  function automatic bit is_flood(read_t read);
    return read.kind == READ_DATA && in_flood(line_of(read.addr));
  endfunction

  function automatic bit is_own(read_t read);
    return read.kind == READ_DATA && in_own(line_of(read.addr));
  endfunction

  // Reads open at the ports, and the sleeping hart's reads among them that wait behind an
  // older read of their ARID, by the cycle of their AR handshake. The tracker is updated only
  // while the checker is armed, as nothing reads it otherwise.
  jc_open_read_tracker u_reads (.*);
  bit behind[longint unsigned];
  int unsigned open_flood;
  int unsigned open_data;
  int unsigned own_behind;
  longint unsigned cycle;

  // Sleep of the sleeping hart
  bit asleep;
  int unsigned wakes;
  int unsigned max_flood_asleep;
  int unsigned max_flood_awake;

  // A wait for the reads open at its start, whose AR handshakes came up to the tracker cycle
  // upto: how many of them ended, when the first SHARE ended, and the end that starts the
  // margin (the need-th, or the last if fewer were open). It also holds the last end of a read
  // that an own read waited behind.
  typedef struct packed {
    longint unsigned at;
    longint unsigned upto;
    int unsigned open;
    int unsigned need;
    int unsigned ends;
    logic [SHARE-1:0][63:0] end_at;
    longint unsigned first_end;
    bit first_seen;
    longint unsigned behind_end;
  } wait_t;

  // The wait of the end PC after a wake, from the +wake_end_nth-th end
  bit end_pending;
  wait_t wake_wait;
  bit first_own_pending;
  int unsigned ends_judged;

  // LR, SC and AMO commits of the woken hart before its end PC, and the last of them
  int unsigned wake_locked;
  longint unsigned wake_locked_at;
  int unsigned locked_judged;

  // Lines of the sleeping hart read after its wake once a read open at the wake had ended
  bit own_read_waited[logic [LINE_W-1:0]];

  // Committed stores of the sleeping hart to its own lines, in commit order
  typedef struct {
    logic [LINE_W-1:0] line;
    longint unsigned commit;
  } store_t;
  store_t stores[$];

  // The wait of the oldest store's read, from the first end
  bit store_started;
  wait_t store_wait;
  longint unsigned last_store_read;
  bit own_read_seen[logic [LINE_W-1:0]];
  int unsigned stores_judged;
  longint unsigned longest_store_wait;

  // Failures, also counted in jc_sva_pkg::failures
  int unsigned errors;

  bit cov_wake_full;
  bit cov_first_waited;
  bit cov_sleep_drain_most;
  bit cov_sleep_read_most;
  bit cov_locked_waited;

  function automatic void fail(string text);
    $error("jc_wake_share_checker: cycle %0d: %s", cycle, text);
    errors++;
    jc_sva_pkg::failures++;
  endfunction

  // Start a wait on the data reads open now, with its margin from the nth end
  function automatic wait_t start_wait(int unsigned nth);
    wait_t started;
    started = '0;
    started.at = cycle;
    started.upto = u_reads.cycle;
    started.open = open_data;
    started.need = open_data < nth ? open_data : nth;
    started.first_seen = started.need == 0;
    started.first_end = cycle;
    return started;
  endfunction

  // Count a last beat of a data read open at the start of a wait
  function automatic void count_end(inout wait_t pending, input read_t done);
    if (done.kind != READ_DATA || done.issued > pending.upto || pending.ends >= pending.open) return;
    if (pending.ends < SHARE) pending.end_at[pending.ends] = cycle;
    pending.ends++;
    if (!pending.first_seen && pending.ends == pending.need) begin
      pending.first_seen = 1'b1;
      pending.first_end = cycle;
    end
  endfunction

  // Start the wait of the oldest store, with the reads open now
  function automatic void start_store();
    if (store_started || stores.size() == 0) return;
    store_started = 1'b1;
    store_wait = start_wait(1);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_reads.clear();
      behind.delete();
      open_flood = 0;
      open_data = 0;
      own_behind = 0;
      cycle = 0;
      asleep = 1'b0;
      wakes = 0;
      max_flood_asleep = 0;
      max_flood_awake = 0;
      end_pending = 1'b0;
      wake_wait = '0;
      wake_locked = 0;
      wake_locked_at = 0;
      locked_judged = 0;
      first_own_pending = 1'b0;
      ends_judged = 0;
      own_read_waited.delete();
      stores.delete();
      store_started = 1'b0;
      store_wait = '0;
      last_store_read = 0;
      own_read_seen.delete();
      stores_judged = 0;
      longest_store_wait = 0;
      cov_wake_full = 1'b0;
      cov_first_waited = 1'b0;
      cov_sleep_drain_most = 1'b0;
      cov_sleep_read_most = 1'b0;
      cov_locked_waited = 1'b0;
    end else if (armed) begin
      cycle++;
      cov_wake_full = 1'b0;
      cov_first_waited = 1'b0;
      cov_sleep_drain_most = dr_valid_i && int'(dr_hart_i) == sleeper && asleep && open_flood >= MSHRS - SHARE;
      cov_sleep_read_most = 1'b0;
      cov_locked_waited = 1'b0;

      // Deadlines that passed before this edge
      if (end_pending && wake_wait.first_seen && own_behind == 0 && cycle > wake_deadline()) begin
        fail($sformatf("hart %0d woke at cycle %0d with %0d reads open, end %0d of them was at %0d, and pc %h has not committed by %0d",
                       sleeper, wake_wait.at, wake_wait.open, wake_wait.need, wake_wait.first_end, end_pc,
                       wake_deadline()));
        end_pending = 1'b0;
      end
      if (store_started && store_wait.first_seen && own_behind == 0 && cycle > store_deadline()) begin
        fail($sformatf("store of hart %0d to line %h, committed at cycle %0d and oldest from %0d with %0d reads open, has no read by %0d, the first of them having ended at %0d",
                       sleeper, stores[0].line, stores[0].commit, store_wait.at, store_wait.open, store_deadline(),
                       store_wait.first_end));
        last_store_read = cycle;
        void'(stores.pop_front());
        store_started = 1'b0;
        start_store();
      end

      // Trace slots of the sleeping hart in slot order
      for (int s = 0; s < SLOTS; s++) begin
        logic [63:0] pc;
        logic [31:0] insn;
        if (!trc_valid_i[s] || int'(trc_hart_i[s]) != sleeper) continue;
        pc = trc_pc_i[64*s+:64];
        insn = trc_insn_i[32*s+:32];
        if (asleep) begin
          asleep = 1'b0;
          wakes++;
          cov_wake_full = open_flood == MSHRS;
          $display("jc_wake_share_checker: hart %0d wakes at cycle %0d with %0d reads of the flood lines open",
                   sleeper, cycle, open_flood);
          if (end_pc_set) begin
            end_pending = 1'b1;
            wake_wait = start_wait(end_nth);
            wake_locked = 0;
            wake_locked_at = 0;
          end
          first_own_pending = 1'b1;
        end
        if (trc_trap_i[s]) continue;

        // Judge the n-th locked access after the wake from the n-th end (up to +wake_end_nth)
        // or the locked access before it, as the locked accesses of a hart run one at a time
        if (end_pending && insn[6:0] == OP_AMO) begin
          int unsigned step;
          int unsigned need;
          longint unsigned base;
          step = wake_locked + 1 < end_nth ? wake_locked + 1 : end_nth;
          need = step < wake_wait.open ? step : wake_wait.open;
          if (need == 0 || wake_wait.ends >= need) begin
            base = need == 0 ? wake_wait.at : wake_wait.end_at[need-1];
            if (wake_wait.at > base) base = wake_wait.at;
            if (wake_locked != 0 && wake_locked_at > base) base = wake_locked_at;
            if (wake_wait.behind_end > base) base = wake_wait.behind_end;
            locked_judged++;
            $display("jc_wake_share_checker: locked access %0d at pc %h of hart %0d commits at cycle %0d, end %0d at %0d, bound %0d",
                     wake_locked + 1, pc, sleeper, cycle, need, need == 0 ? wake_wait.at : wake_wait.end_at[need-1],
                     base + margin);
            if (own_behind == 0 && cycle > base + margin)
              fail($sformatf("locked access %0d at pc %h of hart %0d committed at cycle %0d, after the bound %0d",
                             wake_locked + 1, pc, sleeper, cycle, base + margin));
          end
          wake_locked++;
          wake_locked_at = cycle;
        end

        // Count an AMO or SC of the woken hart on a line whose read waited for the other hart
        if (wakes != 0 && insn[6:0] == OP_AMO && trc_st_valid_i[s] &&
            own_read_waited.exists(trc_st_addr_i[64*s+LINE_LSB+:LINE_W])) begin
          cov_locked_waited = 1'b1;
          $display("jc_wake_share_checker: locked access at pc %h of hart %0d commits at cycle %0d on a line read after an end",
                   pc, sleeper, cycle);
        end
        if (insn == WFI) begin
          asleep = 1'b1;
          $display("jc_wake_share_checker: hart %0d sleeps at cycle %0d with %0d reads of the flood lines open",
                   sleeper, cycle, open_flood);
        end
        if (end_pending && end_pc_set && pc == end_pc) begin
          end_pending = 1'b0;
          ends_judged++;
          $display("jc_wake_share_checker: pc %h of hart %0d commits at cycle %0d, %0d after its wake, %0d reads open at the wake%s",
                   pc, sleeper, cycle, cycle - wake_wait.at, wake_wait.open,
                   wake_wait.first_seen ? $sformatf(", end %0d of them at %0d, bound %0d", wake_wait.need,
                                                    wake_wait.first_end, wake_deadline()) :
                   $sformatf(", %0d of them ended", wake_wait.ends));
          if (wake_wait.first_seen && cycle > wake_deadline())
            fail($sformatf("pc %h of hart %0d committed at cycle %0d, after the bound %0d", pc, sleeper, cycle,
                           wake_deadline()));
        end
        if (trc_st_valid_i[s]) begin
          logic [LINE_W-1:0] line;
          line = trc_st_addr_i[64*s+LINE_LSB+:LINE_W];
          if (in_own(line)) begin
            if (own_read_seen.exists(line)) begin
              $display("jc_wake_share_checker: store of hart %0d to line %h commits at cycle %0d after its read",
                       sleeper, line, cycle);
              stores_judged++;
            end else begin
              stores.push_back('{line: line, commit: cycle});
              start_store();
            end
          end
        end
      end

      // Track the reads at the ports
      u_reads.update();

      // Reads accepted in this cycle
      if (u_reads.accepted) begin
        read_t entry;
        logic [LINE_W-1:0] line;
        bit own;
        entry = u_reads.accepted_read;
        line = line_of(entry.addr);
        own = is_own(entry);
        if (own && u_reads.accepted_ahead != 0) begin
          behind[entry.issued] = 1'b1;
          own_behind++;
          $display("jc_wake_share_checker: read of line %h of hart %0d waits behind %0d older reads of ARID %0d",
                   line, sleeper, u_reads.accepted_ahead, entry.id);
        end
        if (entry.kind == READ_DATA) open_data++;
        if (is_flood(entry)) begin
          open_flood++;
          if (asleep && open_flood > max_flood_asleep) max_flood_asleep = open_flood;
          if (!asleep && open_flood > max_flood_awake) max_flood_awake = open_flood;
          if (!asleep && open_flood > MSHRS - SHARE)
            fail($sformatf("hart %0d is awake and the other hart has %0d line reads open", sleeper, open_flood));
        end
        if (own) begin
          own_read_seen[line] = 1'b1;
          cov_sleep_read_most = asleep && open_flood >= MSHRS - SHARE;
          if (first_own_pending) begin
            first_own_pending = 1'b0;
            cov_first_waited = end_pc_set && wake_wait.ends != 0;
          end
          if (!asleep && wakes != 0 && end_pc_set && wake_wait.ends != 0) own_read_waited[line] = 1'b1;
          if (store_started && line == stores[0].line) begin
            longint unsigned wait_cycles;
            wait_cycles = cycle - store_wait.at;
            if (wait_cycles > longest_store_wait) longest_store_wait = wait_cycles;
            $display("jc_wake_share_checker: store of hart %0d to line %h, committed at cycle %0d, read at %0d, %0d after it became the oldest with %0d reads open%s",
                     sleeper, line, stores[0].commit, cycle, wait_cycles, store_wait.open,
                     store_wait.first_seen ? $sformatf(", the first ended at %0d", store_wait.first_end) : "");
            if (store_wait.first_seen && own_behind == 0 && cycle > store_deadline())
              fail($sformatf("store of hart %0d to line %h read at cycle %0d, after the bound %0d", sleeper,
                             line, cycle, store_deadline()));
            stores_judged++;
            last_store_read = cycle;
            void'(stores.pop_front());
            store_started = 1'b0;
            start_store();
          end
        end
      end

      // Last beats of this cycle
      if (u_reads.retired) begin
        read_t done;
        read_t next;
        done = u_reads.retired_read;
        if (done.kind == READ_DATA && open_data > 0) open_data--;
        if (is_flood(done) && open_flood > 0) open_flood--;
        if (end_pending) count_end(wake_wait, done);
        if (store_started) count_end(store_wait, done);
        // A read that waited behind this one may be late by as much, as AXI allows
        if (u_reads.oldest_of_id(done.id, next) && behind.exists(next.issued)) begin
          behind.delete(next.issued);
          if (own_behind > 0) own_behind--;
          wake_wait.behind_end = cycle;
          store_wait.behind_end = cycle;
        end
      end
    end
  end

  // The margin after the latest of a wait's start, its need-th end, the last end of a read that
  // an own read waited behind, and a later cycle that the caller gives
  function automatic longint unsigned wait_deadline(wait_t pending, longint unsigned later);
    longint unsigned base;
    base = pending.first_end > pending.at ? pending.first_end : pending.at;
    if (later > base) base = later;
    if (pending.behind_end > base) base = pending.behind_end;
    return base + margin;
  endfunction

  // The latest cycle of the end PC's commit, also after the last locked access, and of the
  // oldest store's read
  function automatic longint unsigned wake_deadline();
    return wait_deadline(wake_wait, wake_locked != 0 ? wake_locked_at : 0);
  endfunction

  function automatic longint unsigned store_deadline();
    return wait_deadline(store_wait, 0);
  endfunction

  // End-of-test checks, called by the testbench
  function automatic int check();
    int failed;
    failed = int'(errors);
    if (!armed) return failed;
    $display("jc_wake_share_checker: %0d wakes, %0d end pcs, %0d locked accesses and %0d stores judged, longest store wait %0d, most flood reads open %0d asleep and %0d awake",
             wakes, ends_judged, locked_judged, stores_judged, longest_store_wait, max_flood_asleep, max_flood_awake);
    if (end_pending) begin
      $error("jc_wake_share_checker: pc %h of hart %0d never committed after its wake at cycle %0d", end_pc, sleeper,
             wake_wait.at);
      failed++;
    end
    foreach (stores[i]) begin
      $error("jc_wake_share_checker: store of hart %0d to line %h, committed at cycle %0d, was never read", sleeper,
             stores[i].line, stores[i].commit);
      failed++;
    end
    if (ends_judged < expect_ends) begin
      $error("jc_wake_share_checker: %0d end pcs judged, expected at least %0d", ends_judged, expect_ends);
      failed++;
    end
    if (locked_judged < expect_locked) begin
      $error("jc_wake_share_checker: %0d locked accesses judged, expected at least %0d", locked_judged, expect_locked);
      failed++;
    end
    if (stores_judged < expect_stores) begin
      $error("jc_wake_share_checker: %0d stores judged, expected at least %0d", stores_judged, expect_stores);
      failed++;
    end
    return failed;
  endfunction

  // A wake while the other hart's reads fill every MSHR
  cp_wake_other_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_wake_full);

  // The first line read of the woken hart waited for a read open at its wake to end
  cp_wake_first_miss_waited :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_first_waited);

  // A drain of the sleeping hart offered, and its line read, while the other hart has 14 reads open
  cp_sleep_drain_other_most :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_sleep_drain_most);

  cp_sleep_read_other_most :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_sleep_read_most);

  // An AMO or SC of the woken hart commits on a line whose read waited for a read open at the wake to end
  cp_wake_locked_waited :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_locked_waited);

endmodule
