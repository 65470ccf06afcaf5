// Interrupt and timer source

module jc_irq_source
  import jc_tb_pkg::*;
  import jc_dpi_pkg::*;
#(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    output logic [NUM_HARTS-1:0] irq_mtip_o,
    output logic [NUM_HARTS-1:0] irq_msip_o,
    output logic [NUM_HARTS-1:0] irq_meip_o,
    output logic [NUM_HARTS-1:0] irq_seip_o,
    output logic [63:0] mtime_o
);

  localparam int KINDS = 4;
  localparam int K_MTIP = 0;
  localparam int K_MSIP = 1;
  localparam int K_MEIP = 2;
  localparam int K_SEIP = 3;

  // Settings
  longint unsigned mtime_div = plus_dec("mtime_div", 1);
  longint unsigned rate = plus_dec("irq_rate", 0);
  longint unsigned width = plus_dec("irq_width", 500);
  longint unsigned kind_mask = plus_hex("irq_mask", 'hF);
  longint unsigned start = plus_dec("irq_start", 0);
  longint unsigned mtimecmp[NUM_HARTS];
  bit cmp_on[NUM_HARTS];
  longint unsigned mtip_width = plus_dec("mtip_width", 0);
  longint unsigned mtip_period = plus_dec("mtip_period", 0);

  // Pulses of MEIP timed from a read request: each read that the testbench reports with
  // read_sent() raises MEIP of one hart after a delay that steps from irq_rd_min to irq_rd_max
  // and wraps, so that the pulses sweep over the cycle in which the read's fill arrives
  longint unsigned rd_min = plus_dec("irq_rd_min", 0);
  longint unsigned rd_max = plus_dec("irq_rd_max", 0);
  longint unsigned rd_width = plus_dec("irq_rd_width", 40);
  longint unsigned rd_hart = plus_dec("irq_rd_hart", 0);
  longint unsigned rd_delay;
  longint unsigned rd_due[$];
  longint unsigned rd_end;

  // Pulses of MEIP timed from a trace slot: each commit of the PC +irq_pc by hart +irq_pc_hart
  // raises that hart's MEIP after a delay that steps from irq_pc_min to irq_pc_max and wraps,
  // so that the pulses sweep over the cycles around a WFI that follows the PC
  bit pc_on = $test$plusargs("irq_pc=");
  longint unsigned pc_min = plus_dec("irq_pc_min", 0);
  longint unsigned pc_max = plus_dec("irq_pc_max", 0);
  longint unsigned pc_width = plus_dec("irq_pc_width", 8);
  longint unsigned pc_hart = plus_dec("irq_pc_hart", 0);
  longint unsigned pc_delay;
  longint unsigned pc_due[$];
  longint unsigned pc_end;

  // State
  jc_rng rng = new(plus_seed(), 64'h1C);
  longint unsigned cycle;
  longint unsigned tick;
  longint unsigned countdown[NUM_HARTS][KINDS];
  bit pulse[NUM_HARTS][KINDS];
  logic [31:0] mip_sent[NUM_HARTS];
  logic [31:0] mip_taken[NUM_HARTS];

  // The trace shows a trap three cycles after the cycle whose mip decided it
  localparam int TRACE_LAG = 3;
  logic [31:0] mip_history[NUM_HARTS][TRACE_LAG+1];

  // Statistics, read by tests
  longint unsigned stat_pulses = 0;

  // Print every change of the levels
  bit log_changes = $test$plusargs("irq_log");

  initial begin
    if (mtime_div < 1) mtime_div = 1;
    if (width < 2) width = 2;
    for (int h = 0; h < NUM_HARTS; h++) begin
      logic [63:0] cmp;
      cmp_on[h]   = $value$plusargs($sformatf("mtimecmp%0d=%%h", h), cmp) != 0;
      mtimecmp[h] = cmp_on[h] ? cmp : '1;
      mip_sent[h] = '0;
      mip_taken[h] = '0;
      for (int d = 0; d <= TRACE_LAG; d++) mip_history[h][d] = '0;
      for (int k = 0; k < KINDS; k++) begin
        pulse[h][k] = 1'b0;
        countdown[h][k] = 0;
      end
    end
    cycle = 0;
    tick = 0;
    rd_delay = rd_min;
    rd_end = 0;
    if (pc_max < pc_min) pc_max = pc_min;
    if (pc_width < 1) pc_width = 1;
    pc_delay = pc_min;
    pc_end = 0;
    if (pc_on)
      $display("jc_irq_source: MEIP of hart %0d %0d to %0d cycles after each commit of the named pc, width %0d",
               pc_hart, pc_min, pc_max, pc_width);
    if (rd_max != 0)
      $display("jc_irq_source: MEIP of hart %0d %0d to %0d cycles after each reported read, width %0d",
               rd_hart, rd_min, rd_max, rd_width);
    irq_mtip_o = '0;
    irq_msip_o = '0;
    irq_meip_o = '0;
    irq_seip_o = '0;
    mtime_o = plus_hex("mtime_start", 0);
    if (rate != 0)
      $display(
          "jc_irq_source: random pulses every %0d cycles on average, width up to %0d, kinds %h",
          rate,
          width,
          kind_mask
      );
  end

  // Sends every hart's levels again, after the reference model was reset
  function automatic void refresh();
    for (int h = 0; h < NUM_HARTS; h++) mip_sent[h] = '1;
  endfunction

  // A read was requested in this cycle: schedule its pulse and step the delay
  function automatic void read_sent();
    if (rd_max == 0) return;
    rd_due.push_back(cycle + rd_delay);
    rd_delay = rd_delay >= rd_max ? rd_min : rd_delay + 1;
  endfunction

  // Level of the read-timed pulse of hart h in this cycle
  function automatic bit read_level(int h);
    if (rd_max == 0 || h != int'(rd_hart)) return 1'b0;
    while (rd_due.size() != 0 && rd_due[0] <= cycle) begin
      void'(rd_due.pop_front());
      rd_end = cycle + rd_width;
    end
    return cycle < rd_end;
  endfunction

  // The named PC committed in this cycle: schedule its pulse and step the delay
  function automatic void pc_seen();
    if (!pc_on) return;
    pc_due.push_back(cycle + pc_delay);
    pc_delay = pc_delay >= pc_max ? pc_min : pc_delay + 1;
  endfunction

  // Level of the PC-timed pulse of hart h in this cycle
  function automatic bit pc_level(int h);
    if (!pc_on || h != int'(pc_hart)) return 1'b0;
    while (pc_due.size() != 0 && pc_due[0] <= cycle) begin
      void'(pc_due.pop_front());
      pc_end = cycle + pc_width;
    end
    return cycle < pc_end;
  endfunction

  // Draws the next random change of one source
  function automatic void step_pulse(int h, int k);
    if (rate == 0 || cycle < start || !kind_mask[k]) begin
      pulse[h][k] = 1'b0;
      return;
    end
    if (countdown[h][k] != 0) begin
      countdown[h][k]--;
      return;
    end
    pulse[h][k] = !pulse[h][k];
    if (pulse[h][k]) begin
      stat_pulses++;
      countdown[h][k] = rng.range(int'(width / 2), int'(width));
    end else begin
      countdown[h][k] = rng.range(1, int'(2 * rate));
    end
  endfunction

  // Timer compare per hart, with an optional width and period
  function automatic bit timer_level(int h, longint unsigned now);
    if (!cmp_on[h] || now < mtimecmp[h]) return 1'b0;
    if (mtip_period != 0 && now >= mtimecmp[h] + mtip_period) mtimecmp[h] += mtip_period;
    if (mtip_width != 0 && now >= mtimecmp[h] + mtip_width) return 1'b0;
    return now >= mtimecmp[h];
  endfunction

  // Drive the levels and keep the mtime of the reference model
  always @(posedge clk_i) begin
    logic [63:0] now;
    logic [31:0] mip;
    cycle++;
    now = mtime_o;
    if (++tick == mtime_div) begin
      tick = 0;
      now  = now + 1;
      jc_ref_set_mtime(now);
    end
    mtime_o <= now;
    for (int h = 0; h < NUM_HARTS; h++) begin
      // Keep the levels the core's input flops take at this edge, before the new ones are driven
      mip_taken[h] = '0;
      mip_taken[h][MIP_MTIP] = irq_mtip_o[h];
      mip_taken[h][MIP_MSIP] = irq_msip_o[h];
      mip_taken[h][MIP_MEIP] = irq_meip_o[h];
      mip_taken[h][MIP_SEIP] = irq_seip_o[h];
      for (int d = TRACE_LAG; d > 0; d--) mip_history[h][d] = mip_history[h][d-1];
      mip_history[h][0] = mip_taken[h];

      for (int k = 0; k < KINDS; k++) step_pulse(h, k);
      mip = '0;
      mip[MIP_MTIP] = pulse[h][K_MTIP] || timer_level(h, now);
      mip[MIP_MSIP] = pulse[h][K_MSIP];
      mip[MIP_MEIP] = pulse[h][K_MEIP] || read_level(h) || pc_level(h);
      mip[MIP_SEIP] = pulse[h][K_SEIP];
      irq_mtip_o[h] <= mip[MIP_MTIP];
      irq_msip_o[h] <= mip[MIP_MSIP];
      irq_meip_o[h] <= mip[MIP_MEIP];
      irq_seip_o[h] <= mip[MIP_SEIP];
      if (log_changes && mip != mip_taken[h])
        $display("jc_irq_source: hart %0d inputs %h from time %0t", h, mip, $time);
    end
  end

  // The core registers its inputs once, so mip holds in each cycle the levels taken at the edge
  // that began it, and a trap on the trace was decided from mip three cycles earlier. The model
  // is given that mip between edges, after the trace monitor has checked the slots of the cycle
  // before, so that both judge a trap slot by the same levels.
  always @(negedge clk_i)
    for (int h = 0; h < NUM_HARTS; h++)
    if (mip_history[h][TRACE_LAG] != mip_sent[h]) begin
      jc_ref_set_irq(h, int'(mip_history[h][TRACE_LAG]));
      mip_sent[h] = mip_history[h][TRACE_LAG];
    end

endmodule
