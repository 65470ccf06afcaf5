// Fences and interrupts of one hart beside the other hart's store fills

module jc_fence_iso
  import jc_tb_pkg::*;
#(
    parameter int NUM_HARTS = 2,
    parameter int SLOTS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Commit trace
    input logic [SLOTS-1:0] trc_valid_i,
    input logic [SLOTS-1:0] trc_hart_i,
    input logic [SLOTS*32-1:0] trc_insn_i,
    input logic [SLOTS-1:0] trc_trap_i,
    input logic [SLOTS-1:0] trc_intr_i,
    input logic [SLOTS*6-1:0] trc_cause_i,
    input logic [SLOTS-1:0] trc_st_valid_i,
    input logic [SLOTS*64-1:0] trc_st_addr_i,
    input logic [SLOTS*64-1:0] trc_st_data_i,

    // AXI reads seen by the L2
    input logic [AXI_ID_W-1:0] axi_arid_i,
    input logic [AXI_ADDR_W-1:0] axi_araddr_i,
    input logic [2:0] axi_arprot_i,
    input logic axi_arvalid_i,
    input logic axi_arready_i,
    input logic [AXI_ID_W-1:0] axi_rid_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    input logic axi_rready_i,

    // Timer interrupt inputs of the core
    input logic [NUM_HARTS-1:0] irq_mtip_i
);

  localparam int KINDS = 6;
  localparam int K_FENCE = 0;
  localparam int K_FENCE_RW = 1;
  localparam int K_FENCE_I = 2;
  localparam int K_SFENCE = 3;
  localparam int K_SATP = 4;
  localparam int K_OTHER = 5;
  localparam int MAX_SAMPLES = 4096;

  // Settings: the fencing hart, the storing hart, the report window and the expectations
  bit on = $test$plusargs("fiso");
  int fence_hart = int'(plus_dec("fiso_hart", 1));
  int store_hart = 1 - int'(plus_dec("fiso_hart", 1));
  logic [PADDR_W-1:0] report_lo = PADDR_W'(plus_hex("fiso_report_lo", 0));
  logic [PADDR_W-1:0] report_hi = PADDR_W'(plus_hex("fiso_report_hi", 0));
  longint unsigned expect_met = plus_dec("fiso_expect_met", 0);
  longint unsigned expect_kinds = plus_hex("fiso_expect_kinds", 0);
  longint unsigned irq_bound = plus_dec("fiso_irq_bound", 0);
  longint unsigned expect_irq = plus_dec("fiso_expect_irq", 0);
  longint unsigned expect_clear = plus_dec("fiso_expect_clear", 0);
  bit wait_bounded = $test$plusargs("fiso_wait_bound=");
  longint unsigned wait_bound = plus_dec("fiso_wait_bound", 0);

  // Lines that the storing hart committed a store to, and the data reads open per line
  bit stored[longint unsigned];
  int open_reads[longint unsigned];
  localparam longint unsigned NO_LINE = '1;
  longint unsigned rd_line[AXI_IDS][$];

  // Instruction reads accepted while an older read of their ARID was open, which AXI makes
  // wait for that read, and whether one was open in the wait of the fencing hart's commit
  bit rd_behind[AXI_IDS][$];
  int insn_behind_open;
  bit behind_since_commit;

  // Fence waits of the fencing hart: from its last commit to the fence's commit
  longint unsigned cycle;
  longint unsigned last_commit;
  bit met_since_commit;
  longint unsigned fences[KINDS];
  longint unsigned met[KINDS];
  longint unsigned waits_met[KINDS][$];
  longint unsigned waits_clear[KINDS][$];
  longint unsigned longest_met[KINDS];
  longint unsigned longest_clear[KINDS];

  // Longest waits of the hart's next commit after each kind, which holds a FENCE.I's refetch
  int after_kind;
  longint unsigned after_met[KINDS];
  longint unsigned after_clear[KINDS];
  longint unsigned after_behind[KINDS];
  logic [KINDS-1:0] met_pulse;

  // Timer pulses of the fencing hart and the trap slots that took them
  bit pulse_open;
  longint unsigned pulse_rise;
  bit pulse_taken;
  bit pulse_met;
  bit pulse_in_fence_i;
  bit pulse_seen;
  bit ended;
  longint unsigned irq_taken;
  longint unsigned irq_missed;
  longint unsigned irq_late;
  longint unsigned irq_max;
  longint unsigned irq_in_fence_i;
  bit irq_fence_i_pulse;

  function automatic string kind_name(int k);
    case (k)
      K_FENCE: return "fence";
      K_FENCE_RW: return "fence_rw_rw";
      K_FENCE_I: return "fence_i";
      K_SFENCE: return "sfence_vma";
      K_SATP: return "satp_write";
      default: return "other_fence";
    endcase
  endfunction

  // Kind of a fence or satp write, or -1
  function automatic int fence_kind(logic [31:0] insn);
    logic [6:0] opcode;
    logic [2:0] funct3;
    opcode = insn[6:0];
    funct3 = insn[14:12];
    if (opcode == 7'b0001111 && funct3 == 3'b001) return K_FENCE_I;
    if (opcode == 7'b0001111 && funct3 == 3'b000) begin
      if (insn[31:28] == 4'b0000 && insn[27:20] == 8'hFF) return K_FENCE;
      if (insn[31:28] == 4'b0000 && insn[27:20] == 8'h33) return K_FENCE_RW;
      return K_OTHER;
    end
    if (opcode == 7'b1110011 && funct3 == 3'b000 && insn[31:25] == 7'b0001001 && insn[11:7] == 5'd0)
      return K_SFENCE;
    if (opcode == 7'b1110011 && funct3 != 3'b000 && funct3 != 3'b100 && insn[31:20] == 12'h180 &&
        (funct3[1:0] == 2'b01 || insn[19:15] != 5'd0))
      return K_SATP;
    return -1;
  endfunction

  // A store fill of the storing hart is open
  function automatic bit fill_open();
    foreach (open_reads[line]) if (open_reads[line] > 0 && stored.exists(line)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint unsigned median(longint unsigned values[$]);
    longint unsigned sorted[$];
    if (values.size() == 0) return 0;
    sorted = values;
    sorted.sort();
    return sorted[sorted.size()/2];
  endfunction

  function automatic void clear_state();
    for (int id = 0; id < AXI_IDS; id++) begin
      rd_line[id].delete();
      rd_behind[id].delete();
    end
    insn_behind_open = 0;
    behind_since_commit = 1'b0;
    open_reads.delete();
    met_since_commit = 1'b0;
    after_kind = -1;
    pulse_open = 1'b0;
    pulse_seen = 1'b0;
  endfunction

  initial begin
    cycle = 0;
    last_commit = 0;
    irq_taken = 0;
    irq_missed = 0;
    irq_late = 0;
    irq_max = 0;
    irq_in_fence_i = 0;
    ended = 1'b0;
    for (int k = 0; k < KINDS; k++) begin
      fences[k] = 0;
      met[k] = 0;
      longest_met[k] = 0;
      longest_clear[k] = 0;
      after_met[k] = 0;
      after_clear[k] = 0;
      after_behind[k] = 0;
    end
    clear_state();
    if (on)
      $display("jc_fence_iso: fences of hart %0d beside the store fills of hart %0d, interrupt bound %0d",
               fence_hart, store_hart, irq_bound);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
      met_pulse <= '0;
      irq_fence_i_pulse <= 1'b0;
    end else if (on) begin
      logic [KINDS-1:0] met_now;
      bit fence_i_now;
      met_now = '0;
      fence_i_now = 1'b0;
      cycle++;

      // Reads of every kind in ARID order: open at the AR handshake, closed at the last beat
      if (axi_arvalid_i && axi_arready_i) begin
        longint unsigned line;
        bit behind;
        line = NO_LINE;
        behind = axi_arprot_i[2] && rd_line[axi_arid_i].size() != 0;
        if (!is_io(axi_araddr_i) && !axi_arprot_i[2]) begin
          line = longint'(line_of(axi_araddr_i));
          open_reads[line] = open_reads.exists(line) ? open_reads[line] + 1 : 1;
        end
        rd_line[axi_arid_i].push_back(line);
        rd_behind[axi_arid_i].push_back(behind);
        if (behind) insn_behind_open++;
      end
      if (axi_rvalid_i && axi_rready_i && axi_rlast_i && rd_line[axi_rid_i].size() != 0) begin
        longint unsigned line;
        line = rd_line[axi_rid_i].pop_front();
        if (rd_behind[axi_rid_i].pop_front()) insn_behind_open--;
        if (line != NO_LINE && open_reads.exists(line)) begin
          open_reads[line] = open_reads[line] - 1;
          if (open_reads[line] <= 0) open_reads.delete(line);
        end
      end
      if (fill_open()) met_since_commit = 1'b1;
      if (insn_behind_open > 0) behind_since_commit = 1'b1;

      // Timer pulse of the fencing hart
      if (irq_mtip_i[fence_hart] && !pulse_open && !ended) begin
        pulse_open = 1'b1;
        pulse_seen = 1'b1;
        pulse_rise = cycle;
        pulse_taken = 1'b0;
        pulse_met = fill_open();
        pulse_in_fence_i = 1'b0;
      end else if (!irq_mtip_i[fence_hart] && pulse_open) begin
        pulse_open = 1'b0;
        if (!pulse_taken && irq_bound != 0) begin
          irq_missed++;
          $display("jc_fence_iso: error: cycle %0d: timer pulse of hart %0d from cycle %0d fell without its trap, bound %0d",
                   cycle, fence_hart, pulse_rise, irq_bound);
        end
      end

      // Trace slots
      for (int s = 0; s < SLOTS; s++)
      if (trc_valid_i[s]) begin
        int h;
        h = NUM_HARTS == 1 ? 0 : int'(trc_hart_i[s]);
        if (h == store_hart && !trc_trap_i[s] && trc_st_valid_i[s])
          stored[longint'(line_of(PADDR_W'(trc_st_addr_i[64*s+:64])))] = 1'b1;
        if (h == fence_hart && !trc_trap_i[s] && trc_st_valid_i[s] &&
            trc_st_addr_i[64*s+:64] >= 64'(report_lo) && trc_st_addr_i[64*s+:64] < 64'(report_hi)) begin
          $display("jc_fence_iso: cycle %0d: hart %0d reports %h at %h", cycle, h, trc_st_data_i[64*s+:64],
                   trc_st_addr_i[64*s+:64]);

          // The program turns interrupts off before it reports, so a pulse still within its bound is not judged
          if (!ended && pulse_open && !pulse_taken && cycle - pulse_rise <= irq_bound) pulse_open = 1'b0;
          ended = 1'b1;
        end
        if (h == fence_hart && trc_trap_i[s] && trc_intr_i[s] && trc_cause_i[6*s+:6] == 6'd7 && pulse_open &&
            !pulse_taken) begin
          longint unsigned latency;
          latency = cycle - pulse_rise;
          pulse_taken = 1'b1;
          irq_taken++;
          if (latency > irq_max) irq_max = latency;
          $display("jc_fence_iso: cycle %0d: timer interrupt of hart %0d taken %0d cycles after its rise%s%s", cycle,
                   h, latency, pulse_met ? ", a store fill of the other hart open at the rise" : "",
                   pulse_in_fence_i ? ", across a FENCE.I" : "");
          if (irq_bound != 0 && latency > irq_bound) begin
            irq_late++;
              $display("jc_fence_iso: error: cycle %0d: timer interrupt of hart %0d taken %0d cycles after its rise, bound %0d",
                     cycle, h, latency, irq_bound);
          end
        end
        if (h == fence_hart && trc_trap_i[s]) after_kind = -1;
        if (h == fence_hart && !trc_trap_i[s]) begin
          int k;
          k = fence_kind(trc_insn_i[32*s+:32]);

          // Wait of the commit after a fence, unless a fetch waited behind a read of its ARID
          if (after_kind >= 0 && behind_since_commit) after_behind[after_kind]++;
          if (after_kind >= 0 && !behind_since_commit && met_since_commit &&
              cycle - last_commit > after_met[after_kind])
            after_met[after_kind] = cycle - last_commit;
          if (after_kind >= 0 && !behind_since_commit && !met_since_commit &&
              cycle - last_commit > after_clear[after_kind])
            after_clear[after_kind] = cycle - last_commit;
          after_kind = k;
          if (k >= 0) begin
            fences[k]++;
            if (met_since_commit) begin
              met[k]++;
              met_now[k] = 1'b1;
              waits_met[k].push_back(cycle - last_commit);
              if (cycle - last_commit > longest_met[k]) longest_met[k] = cycle - last_commit;
            end else begin
              waits_clear[k].push_back(cycle - last_commit);
              if (cycle - last_commit > longest_clear[k]) longest_clear[k] = cycle - last_commit;
            end
            if (waits_met[k].size() > MAX_SAMPLES) void'(waits_met[k].pop_front());
            if (waits_clear[k].size() > MAX_SAMPLES) void'(waits_clear[k].pop_front());

            // A pulse that rose during this FENCE.I's wait with a store fill open, taken or missed after it
            if (k == K_FENCE_I && pulse_seen && !pulse_taken && pulse_rise > last_commit && pulse_met) begin
              pulse_in_fence_i = 1'b1;
              irq_in_fence_i++;
              fence_i_now = 1'b1;
              $display("jc_fence_iso: cycle %0d: FENCE.I of hart %0d commits %0d cycles after the rise of a pulse not yet taken",
                       cycle, h, cycle - pulse_rise);
            end
          end
          last_commit = cycle;
          met_since_commit = fill_open();
          behind_since_commit = insn_behind_open > 0;
        end
      end
      met_pulse <= met_now;
      irq_fence_i_pulse <= fence_i_now;
    end
  end

  // Prints the figures
  function automatic void report();
    if (!on) return;
    for (int k = 0; k < KINDS; k++)
    if (fences[k] != 0)
      $display("jc_fence_iso: hart %0d %s: %0d fences, %0d with a store fill of hart %0d open, trace wait median %0d with it and %0d without, longest %0d with it and %0d without",
               fence_hart, kind_name(k), fences[k], met[k], store_hart, median(waits_met[k]), median(waits_clear[k]),
               longest_met[k], longest_clear[k]);
    for (int k = 0; k < KINDS; k++)
    if (fences[k] != 0)
      $display("jc_fence_iso: hart %0d after %s: longest wait of the next commit %0d with a store fill of hart %0d open and %0d without, %0d not judged because an instruction read waited behind an older read of its ARID",
               fence_hart, kind_name(k), after_met[k], store_hart, after_clear[k], after_behind[k]);
    if (irq_bound != 0)
      $display("jc_fence_iso: hart %0d timer interrupts: %0d taken, longest %0d cycles, %0d over %0d, %0d missed, %0d pulses across a FENCE.I with a fill open",
               fence_hart, irq_taken, irq_max, irq_late, irq_bound, irq_missed, irq_in_fence_i);
  endfunction

  // Returns the number of failed checks and unmet expectations
  function automatic int finish_check();
    int failed;
    failed = 0;
    if (!on) return 0;

    // Longest wait beside the fills against the longest without them, judged first
    for (int k = 0; k < KINDS; k++)
    if (wait_bounded && expect_kinds[k] && longest_met[k] > longest_clear[k] + wait_bound) begin
      $error("jc_fence_iso: longest %s wait of hart %0d is %0d cycles with a store fill of hart %0d open and %0d without, bound %0d more",
             kind_name(k), fence_hart, longest_met[k], store_hart, longest_clear[k], wait_bound);
      failed++;
    end
    for (int k = 0; k < KINDS; k++)
    if (wait_bounded && expect_kinds[k] && after_met[k] > after_clear[k] + wait_bound) begin
      $error("jc_fence_iso: longest wait of hart %0d's commit after a %s is %0d cycles with a store fill of hart %0d open and %0d without, bound %0d more",
             fence_hart, kind_name(k), after_met[k], store_hart, after_clear[k], wait_bound);
      failed++;
    end
    if (irq_late != 0 || irq_missed != 0) begin
      $error("jc_fence_iso: %0d timer interrupts of hart %0d later than %0d cycles and %0d not taken within their pulse",
             irq_late, fence_hart, irq_bound, irq_missed);
      failed++;
    end
    for (int k = 0; k < KINDS; k++)
    if (expect_kinds[k] && met[k] < expect_met) begin
      $error("jc_fence_iso: %0d %s fences of hart %0d met a store fill of hart %0d, expected at least %0d",
             met[k], kind_name(k), fence_hart, store_hart, expect_met);
      failed++;
    end
    for (int k = 0; k < KINDS; k++)
    if (expect_kinds[k] && fences[k] - met[k] < expect_clear) begin
      $error("jc_fence_iso: %0d %s fences of hart %0d met no store fill of hart %0d, expected at least %0d",
             fences[k] - met[k], kind_name(k), fence_hart, store_hart, expect_clear);
      failed++;
    end
    if (irq_taken < expect_irq) begin
      $error("jc_fence_iso: %0d timer interrupts of hart %0d taken, expected at least %0d", irq_taken,
             fence_hart, expect_irq);
      failed++;
    end
    if (irq_bound != 0 && expect_irq != 0 && irq_in_fence_i == 0) begin
      $error("jc_fence_iso: no timer interrupt of hart %0d rose during a FENCE.I with a store fill of hart %0d open",
             fence_hart, store_hart);
      failed++;
    end
    return failed;
  endfunction

  cp_fence_iso_fence :
  cover property (@(posedge clk_i) met_pulse[K_FENCE]);
  cp_fence_iso_fence_rw :
  cover property (@(posedge clk_i) met_pulse[K_FENCE_RW]);
  cp_fence_iso_fence_i :
  cover property (@(posedge clk_i) met_pulse[K_FENCE_I]);
  cp_fence_iso_sfence :
  cover property (@(posedge clk_i) met_pulse[K_SFENCE]);
  cp_fence_iso_satp :
  cover property (@(posedge clk_i) met_pulse[K_SATP]);
  cp_fence_iso_irq_fence_i :
  cover property (@(posedge clk_i) irq_fence_i_pulse);

endmodule
