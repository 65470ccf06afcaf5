// Memory-system cover points of jc_core

`include "jc_axi_read_ports.svh"

// Bound inside jc_core on its ports and on the nets between jc_lsu, jc_dc, jc_biu and jc_rob.
// Every case comes from the jc_core interface document and the jc_lsu and jc_dc unit documents.
module jc_mem_cover_checker #(
    parameter int NUM_HARTS = 2,
    parameter int LINE_W = 34,
    parameter int RECENT = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Back-invalidate requests and AXI reads at the ports
    input logic bi_req_valid_i,
    input logic bi_req_ready_i,
    input logic [LINE_W-1:0] bi_req_line_i,
    `JC_AXI_READ_INPUTS,

    // Runahead, commit lanes and interrupts
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic [NUM_HARTS-1:0] ra_exit_i,
    input logic [NUM_HARTS*41-1:0] ra_exit_pc_i,
    input logic [3:0] cm_valid_i,
    input logic [3:0] cm_hart_i,
    input logic [3:0] cm_ra_i,
    input logic [NUM_HARTS-1:0] irq_pending_i,

    // jc_lsu requests
    input logic lk_req_valid_i,
    input logic lk_req_ready_i,
    input logic lk_req_hart_i,
    input logic [1:0] lk_req_kind_i,
    input logic [39:0] lk_req_paddr_i,
    input logic lk_wr_valid_i,
    input logic io_rd_valid_i,
    input logic io_rd_hart_i,
    input logic [1:0] tg_valid_i,
    input logic [1:0] tg_hart_i,
    input logic [2*40-1:0] tg_paddr_i,
    input logic dr_valid_i,
    input logic [36:0] dr_paddr_i,

    // jc_dc
    input logic fl_valid_i,
    input logic fl_ready_i,
    input logic fl_noinst_i,
    input logic [1:0] lev_valid_i,
    input logic [1:0] lev_hart_i,
    input logic [2*LINE_W-1:0] lev_line_i,
    input logic rd_req_valid_i,
    input logic rd_req_ready_i,
    input logic [3:0] rd_req_mshr_i,
    input logic [LINE_W-1:0] rd_req_line_i,
    input logic rd_req_pf_i,
    input logic bfill_valid_i,
    input logic bfill_ready_i,
    input logic [3:0] bfill_mshr_i,
    input logic bfill_last_i,

    // APB writes and the MSHRs in use, which MSHR_OCC adds every cycle
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [11:0] apb_paddr_i,
    input logic apb_pready_i,
    input logic [4:0] mshr_busy_i
);

  localparam int MSHRS = 16;
  localparam int KIND_LR = 0;
  localparam int KIND_AMO = 2;
  localparam int SET_W = 6;
  localparam int BANK_LSB = 3;
  localparam int BANK_W = 3;
  localparam int LINE_LSB = 6;
  localparam logic [11:0] MSHR_OCC_LO = 12'h080;
  localparam int COUNT_LAG = 8;

  // PCs whose pseudo-retirement in a period the runahead cover points look for
  longint unsigned ra_io_pc = 0;
  longint unsigned ra_poison_pc = 0;
  longint unsigned expect_ra_io = 0;
  longint unsigned expect_ra_poison = 0;
  longint unsigned ra_io_hits = 0;
  longint unsigned ra_poison_hits = 0;
  initial begin
    void'($value$plusargs("ra_io_pc=%h", ra_io_pc));
    void'($value$plusargs("ra_poison_pc=%h", ra_poison_pc));
    void'($value$plusargs("expect_ra_io=%d", expect_ra_io));
    void'($value$plusargs("expect_ra_poison=%d", expect_ra_poison));
  end

  // Called by the testbench at the end: the periods that the test asks for happened
  function automatic int check();
    int missed;
    missed = 0;
    if (ra_io_pc != 0 || ra_poison_pc != 0)
      $display("jc_mem_cover_checker: %0d periods pseudo-retired the I/O load at %h, %0d the poisoned load at %h",
               ra_io_hits, ra_io_pc, ra_poison_hits, ra_poison_pc);
    if (ra_io_hits < expect_ra_io) begin
      $error("jc_mem_cover_checker: %0d periods reached the I/O load, expected at least %0d", ra_io_hits,
             expect_ra_io);
      missed++;
    end
    if (ra_poison_hits < expect_ra_poison) begin
      $error("jc_mem_cover_checker: %0d periods reached the poisoned load, expected at least %0d",
             ra_poison_hits, expect_ra_poison);
      missed++;
    end
    return missed;
  endfunction

  import jc_open_read_pkg::*;

  wire bi_fire = bi_req_valid_i && bi_req_ready_i;
  wire lk_fire = lk_req_valid_i && lk_req_ready_i;

  // Reads open at the ports
  jc_open_read_tracker u_reads (.*);

  // Locked lines: an LR until its hart's next locked request, an AMO until its write
  logic [LINE_W-1:0] lr_line[NUM_HARTS];
  bit lr_open[NUM_HARTS];
  logic [LINE_W-1:0] amo_line;
  bit amo_open;

  // Prefetches in flight, and MSHR reads that a back-invalidate met
  logic [LINE_W-1:0] mshr_line[MSHRS];
  bit mshr_open[MSHRS];
  bit mshr_pf[MSHRS];

  // Cycles in a row with an MSHR in use, so that MSHR_OCC has an increment due at every edge
  int unsigned busy_run;

  // Pseudo-retired instructions of each hart in its current period
  longint unsigned retired[NUM_HARTS];

  // Last cycle in which each hart sent a load of a line to jc_dc
  longint unsigned cycle;
  longint unsigned load_seen[NUM_HARTS][logic [LINE_W-1:0]];

  // Cover flags of this cycle
  bit cov_bi_l1i;
  bit cov_bi_reserved;
  bit cov_bi_amo;
  bit cov_bi_prefetched;
  bit cov_fill_lr;
  bit cov_ra_io;
  bit cov_ra_poison;
  bit cov_cross_hart;
  bit cov_drain_fill;

  // A period retired past pc when pc lies after the blocking load by fewer 4-byte instructions
  // than were pseudo-retired. The programs that use it have no compressed code there.
  function automatic bit retired_past(longint unsigned pc, longint unsigned block_pc, longint unsigned count);
    if (pc == 0 || pc < block_pc) return 1'b0;
    return count > (pc - block_pc) / 4;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_reads.clear();
      for (int h = 0; h < NUM_HARTS; h++) begin
        lr_open[h] = 1'b0;
        retired[h] = 0;
        load_seen[h].delete();
      end
      amo_open = 1'b0;
      for (int m = 0; m < MSHRS; m++) begin
        mshr_open[m] = 1'b0;
        mshr_pf[m] = 1'b0;
      end
      cycle = 0;
      busy_run = 0;
      cov_bi_l1i = 1'b0;
      cov_bi_reserved = 1'b0;
      cov_bi_amo = 1'b0;
      cov_bi_prefetched = 1'b0;
      cov_fill_lr = 1'b0;
      cov_ra_io = 1'b0;
      cov_ra_poison = 1'b0;
      cov_cross_hart = 1'b0;
      cov_drain_fill = 1'b0;
    end else begin
      cycle++;
      busy_run = mshr_busy_i != 0 ? busy_run + 1 : 0;
      cov_bi_l1i = 1'b0;
      cov_bi_reserved = 1'b0;
      cov_bi_amo = 1'b0;
      cov_bi_prefetched = 1'b0;
      cov_fill_lr = 1'b0;
      cov_ra_io = 1'b0;
      cov_ra_poison = 1'b0;
      cov_cross_hart = 1'b0;
      cov_drain_fill = 1'b0;

      // Look at an accepted back-invalidate against the state before this edge
      if (bi_fire) begin
        int unsigned insn_reads;
        int unsigned line_reads;
        insn_reads = u_reads.open_on_line(READ_INSN, bi_req_line_i);
        line_reads = u_reads.open_on_line(READ_DATA, bi_req_line_i) + insn_reads;
        if (insn_reads != 0) cov_bi_l1i = 1'b1;
        for (int h = 0; h < NUM_HARTS; h++) begin
          if (lr_open[h] && lr_line[h] == bi_req_line_i) cov_bi_reserved = 1'b1;
          if (lr_open[h] && lr_line[h] == bi_req_line_i && line_reads != 0) cov_fill_lr = 1'b1;
        end
        if (amo_open && amo_line == bi_req_line_i) cov_bi_amo = 1'b1;
        for (int m = 0; m < MSHRS; m++)
        if (mshr_open[m] && mshr_pf[m] && mshr_line[m] == bi_req_line_i) cov_bi_prefetched = 1'b1;
      end

      // Track the reads at the ports
      u_reads.update();

      // Track locked requests
      if (lk_fire) begin
        if (int'(lk_req_kind_i) == KIND_LR) begin
          lr_line[lk_req_hart_i] = line_of(lk_req_paddr_i);
          lr_open[lk_req_hart_i] = 1'b1;
        end else begin
          lr_open[lk_req_hart_i] = 1'b0;
        end
        if (int'(lk_req_kind_i) == KIND_AMO) begin
          amo_line = line_of(lk_req_paddr_i);
          amo_open = 1'b1;
        end
      end
      if (lk_wr_valid_i) amo_open = 1'b0;

      // Track MSHR reads and their fills
      if (rd_req_valid_i && rd_req_ready_i) begin
        mshr_line[rd_req_mshr_i] = rd_req_line_i;
        mshr_open[rd_req_mshr_i] = 1'b1;
        mshr_pf[rd_req_mshr_i] = rd_req_pf_i;
      end
      if (bfill_valid_i && bfill_ready_i && bfill_last_i) begin
        mshr_open[bfill_mshr_i] = 1'b0;
        if (dr_valid_i && mshr_line[bfill_mshr_i][SET_W-1:0] == dr_paddr_i[LINE_LSB-BANK_LSB+:SET_W])
          cov_drain_fill = 1'b1;
      end

      // Count pseudo-retirement and judge each exit
      for (int h = 0; h < NUM_HARTS; h++) begin
        for (int lane = 0; lane < 4; lane++)
        if (cm_valid_i[lane] && cm_ra_i[lane] && int'(cm_hart_i[lane]) == h) retired[h]++;
        if (ra_exit_i[h]) begin
          if (retired_past(ra_io_pc, longint'(ra_exit_pc_i[h*41+:41]), retired[h])) begin
            cov_ra_io = 1'b1;
            ra_io_hits++;
          end
          if (retired_past(ra_poison_pc, longint'(ra_exit_pc_i[h*41+:41]), retired[h])) begin
            cov_ra_poison = 1'b1;
            ra_poison_hits++;
          end
        end
        if (!ra_active_i[h]) retired[h] = 0;
      end

      // A store, SC or AMO of one hart written to a line that the other hart loaded lately
      for (int p = 0; p < 2; p++)
      if (tg_valid_i[p]) load_seen[tg_hart_i[p]][line_of(tg_paddr_i[40*p+:40])] = cycle;
      if (lev_valid_i[1] && NUM_HARTS > 1) begin
        int other;
        other = 1 - int'(lev_hart_i[1]);
        if (load_seen[other].exists(lev_line_i[LINE_W+:LINE_W]) &&
            cycle - load_seen[other][lev_line_i[LINE_W+:LINE_W]] <= RECENT)
          cov_cross_hart = 1'b1;
      end
    end
  end

  // Back-invalidates
  cp_bi_l1i_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_bi_l1i);

  cp_bi_reserved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_bi_reserved);

  cp_bi_amo_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_bi_amo);

  cp_bi_prefetched :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_bi_prefetched);

  // Fills that are not installed
  cp_uninstalled_fill_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fl_valid_i && fl_ready_i && fl_noinst_i);

  cp_uninstalled_fill_lr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_fill_lr);

  // Interrupts held off by an I/O load or an atomic on its way
  cp_irq_held_io :
  cover property (@(posedge clk_i) disable iff (!rst_ni) io_rd_valid_i && irq_pending_i[io_rd_hart_i]);

  cp_irq_held_atomic :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lk_fire && irq_pending_i[lk_req_hart_i]);

  // Requests that meet in jc_dc
  cp_bank_conflict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tg_valid_i == 2'b11 &&
      tg_paddr_i[BANK_LSB+:BANK_W] == tg_paddr_i[40+BANK_LSB+:BANK_W] &&
      tg_paddr_i[39:LINE_LSB] != tg_paddr_i[40+LINE_LSB+:40-LINE_LSB]);

  cp_drain_fill_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_drain_fill);

  cp_cross_hart_store_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_cross_hart);

  // An APB write of MSHR_OCC while it counts MSHRs that have been in use for longer than the
  // counting lag, so an increment meets the write at its edge
  cp_apb_write_vs_inc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && apb_penable_i && apb_pwrite_i &&
      apb_pready_i && apb_paddr_i == MSHR_OCC_LO && busy_run > COUNT_LAG);

  // A hart in runahead reached an I/O load or a load of a poisoned word
  cp_ra_io_pseudo_retired :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_ra_io);

  cp_ra_poison_pseudo_retired :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cov_ra_poison);

endmodule
