// APB driver, register model and the test sequence of jc_biu_bench

// Register map from the interface specification
localparam logic [11:0] A_ID = 12'h000;
localparam logic [11:0] A_HWCFG = 12'h004;
localparam logic [11:0] A_SMT = 12'h010;
localparam logic [11:0] A_STATUS = 12'h020;
localparam logic [11:0] A_LOG = 12'h024;
localparam logic [11:0] A_ADDR_LO = 12'h028;
localparam logic [11:0] A_ADDR_HI = 12'h02C;
localparam logic [11:0] A_INJ = 12'h030;
localparam logic [11:0] A_MSHR_OCC = 12'h080;
localparam logic [11:0] A_MSHR_FULL = 12'h088;
localparam logic [11:0] A_BUS_ERR = 12'h090;
localparam logic [7:0] H_RA_CTRL = 8'h00;
localparam logic [7:0] H_RA_ENTRY = 8'h04;
localparam logic [7:0] H_RA_SHORT = 8'h08;
localparam logic [7:0] H_CAP_A = 8'h10;
localparam logic [7:0] H_CAP_B = 8'h14;
localparam logic [7:0] H_CAP_C = 8'h18;
localparam logic [7:0] H_CNT = 8'h40;

function automatic logic [11:0] hart_reg(int h, logic [7:0] ofs);
  return 12'h100 * (h + 1) + {4'd0, ofs};
endfunction

// Hart counters in map order: CYCLE, INSTRET, RA_ENTERED, RA_FLT_SHORT, RA_FLT_OVERLAP,
// RA_FLT_USELESS, RA_CYCLES, PF_ISSUED, PF_DROPPED
function automatic logic [11:0] hart_cnt(int h, int c);
  return hart_reg(h, H_CNT + 8'(8 * c));
endfunction

// Expected register values
logic [31:0] m_smt;
logic [31:0] m_status;
logic m_log_valid;
logic m_log_ovf;
logic [3:0] m_log_event;
logic [2:0] m_log_array;
logic m_log_hart;
logic [39:0] m_log_addr;
logic [31:0] m_inj;
logic [31:0] m_ra_ctrl[2];
logic [31:0] m_ra_entry[2];
logic [31:0] m_ra_short[2];
logic [31:0] m_cap_a[2];
logic [31:0] m_cap_b[2];
logic [31:0] m_cap_c[2];

task automatic model_reset();
  m_smt = 32'h0000_0C0F;
  m_status = 0;
  m_log_valid = 0;
  m_log_ovf = 0;
  m_log_event = 0;
  m_log_array = 0;
  m_log_hart = 0;
  m_log_addr = 0;
  m_inj = 0;
  for (int h = 0; h < 2; h++) begin
    m_ra_ctrl[h] = 32'h0F;
    m_ra_entry[h] = 32'h20;
    m_ra_short[h] = 32'hC8;
    m_cap_a[h] = ST1 ? 32'h1018_2020 : 32'h0C12_1818;
    m_cap_b[h] = ST1 ? 32'h1418_1414 : 32'h0F12_0F0F;
    m_cap_c[h] = ST1 ? 32'h4 : 32'h3;
  end
endtask

function automatic logic [31:0] m_log();
  return {19'd0, m_log_hart, 1'b0, m_log_array, m_log_event, 2'b00, m_log_ovf, m_log_valid};
endfunction

// A cap of zero or above the structure acts as the whole structure
function automatic int eff(int v, int size);
  return (v == 0 || v > size) ? size : v;
endfunction

task automatic check_controls(bit irq_held = 0);
  automatic int y = m_smt[3:0];
  automatic int pf = m_smt[12:8];
  check(smt_ra_yield == 4'((y == 0) ? 1 : y), "RA_YIELD output");
  check(smt_pf_cap == 5'((pf > 16) ? 16 : pf), "PF_CAP output");
  check(
      inj_arm == m_inj[0] && inj_double == m_inj[1] && inj_target == m_inj[6:4]
          && inj_bit0 == m_inj[15:8] && inj_bit1 == m_inj[23:16],
      "injection outputs");
  if (!irq_held) check(err_irq == (|m_status[8:4]), "err_irq_o follows ERR_STATUS");
  for (int h = 0; h < NUM_HARTS; h++) begin
    check(
        ra_en[h] == m_ra_ctrl[h][0] && ra_short_en[h] == m_ra_ctrl[h][1]
            && ra_overlap_en[h] == m_ra_ctrl[h][2] && ra_useless_en[h] == m_ra_ctrl[h][3],
        $sformatf("hart %0d runahead enables", h));
    check(ra_threshold[16*h+:16] == m_ra_entry[h][15:0], $sformatf("hart %0d threshold", h));
    check(ra_short_limit[16*h+:16] == m_ra_short[h][15:0], $sformatf("hart %0d short limit", h));
    check(cap_rob[6*h+:6] == 6'(eff(m_cap_a[h][5:0], 32)), $sformatf("hart %0d ROB cap", h));
    check(cap_lq[6*h+:6] == 6'(eff(m_cap_a[h][13:8], 32)), $sformatf("hart %0d LQ cap", h));
    check(cap_sq[5*h+:5] == 5'(eff(m_cap_a[h][20:16], 24)), $sformatf("hart %0d SQ cap", h));
    check(cap_snap[5*h+:5] == 5'(eff(m_cap_a[h][28:24], 16)), $sformatf("hart %0d snapshot cap", h
          ));
    check(cap_iq_a[5*h+:5] == 5'(eff(m_cap_b[h][4:0], 20)), $sformatf("hart %0d IQ A cap", h));
    check(cap_iq_b[5*h+:5] == 5'(eff(m_cap_b[h][12:8], 20)), $sformatf("hart %0d IQ B cap", h));
    check(cap_iq_mem[5*h+:5] == 5'(eff(m_cap_b[h][20:16], 24)), $sformatf("hart %0d IQ MEM cap", h
          ));
    check(cap_iq_fp[5*h+:5] == 5'(eff(m_cap_b[h][28:24], 20)), $sformatf("hart %0d IQ FP cap", h));
    check(cap_commit[3*h+:3] == 3'(eff(m_cap_c[h][2:0], 4)), $sformatf("hart %0d commit cap", h));
  end
endtask

// -------------------------------------------------------------------------------------------
// APB driver: one process runs queued transfers and checks each against its expectation

typedef enum int {
  APB_IDLE,
  APB_WAIT,
  APB_SETUP,
  APB_ACCESS
} apb_state_t;

typedef struct {
  bit write;
  logic [11:0] addr;
  logic [31:0] wdata;
  bit expect_err;
  bit check_data;
  logic [31:0] expect_data;
  bit keep;
} apb_op_t;

typedef struct {
  logic [31:0] data;
  bit err;
  longint unsigned t0;
  longint unsigned t1;
} apb_res_t;

apb_op_t apb_q[$];
apb_res_t apb_res[$];
apb_op_t apb_cur;
apb_state_t apb_st = APB_IDLE;
int apb_gap;
int apb_waited;
longint unsigned apb_t0;
bit apb_access_start = 0;
longint unsigned since_reset;

always @(posedge clk or negedge rst_sync_n) begin
  if (!rst_sync_n) since_reset <= 0;
  else since_reset <= since_reset + 1;
end

task automatic apb_start(apb_op_t op);
  apb_cur = op;
  apb_t0  = since_reset;
  psel <= 1;
  penable <= 0;
  pwrite <= op.write;
  paddr <= op.addr;
  pwdata <= op.wdata;
  apb_st = APB_SETUP;
endtask

always @(posedge clk) begin
  case (apb_st)
    APB_IDLE: begin
      if (apb_q.size() != 0) begin
        apb_gap = rng.below(3);
        apb_st  = APB_WAIT;
      end
    end
    APB_WAIT: begin
      if (apb_gap == 0) apb_start(apb_q.pop_front());
      else apb_gap--;
    end
    APB_SETUP: begin
      penable <= 1;
      apb_waited = 0;
      apb_access_start = 1;
      apb_st = APB_ACCESS;
    end
    default: begin
      // The transfer completes at an edge that samples PREADY high; reset cycles do not count
      if (rst_sync_n && pready) begin
        apb_res_t r;
        r.data = prdata;
        r.err  = pslverr;
        r.t0   = apb_t0;
        r.t1   = since_reset;
        checks++;
        check(pslverr == apb_cur.expect_err, $sformatf(
              "PSLVERR %0d on %s of %h", pslverr, apb_cur.write ? "write" : "read", apb_cur.addr));
        if (!apb_cur.write && apb_cur.expect_err) check(prdata == 0, "failed read returns zero");
        if (apb_cur.check_data)
          check(prdata == apb_cur.expect_data, $sformatf(
                "read %h: %h, expected %h", apb_cur.addr, prdata, apb_cur.expect_data));
        if (apb_cur.keep) apb_res.push_back(r);
        psel <= 0;
        penable <= 0;
        apb_st = APB_IDLE;
        // Sometimes start the next transfer at once
        if (apb_q.size() != 0 && rng.chance(50)) apb_start(apb_q.pop_front());
      end else begin
        if (rst_sync_n) apb_waited++;
        if (apb_waited == 8)
          check(0, $sformatf("APB transfer to %h not completed within 8 cycles", apb_cur.addr));
      end
    end
  endcase
end

function automatic void op_push(bit write, logic [11:0] addr, logic [31:0] wdata, bit expect_err,
                                bit check_data, logic [31:0] expect_data, bit keep);
  apb_op_t op;
  op.write = write;
  op.addr = addr;
  op.wdata = wdata;
  op.expect_err = expect_err;
  op.check_data = check_data;
  op.expect_data = expect_data;
  op.keep = keep;
  apb_q.push_back(op);
endfunction

function automatic void op_write(logic [11:0] addr, logic [31:0] wdata);
  op_push(1, addr, wdata, 0, 0, 0, 0);
endfunction

function automatic void op_expect(logic [11:0] addr, logic [31:0] value);
  op_push(0, addr, 0, 0, 1, value, 0);
endfunction

function automatic void op_read(logic [11:0] addr);
  op_push(0, addr, 0, 0, 0, 0, 1);
endfunction

function automatic void op_unmapped(logic [11:0] addr);
  op_push(0, addr, 0, 1, 0, 0, 0);
  op_push(1, addr, rng.next(), 1, 0, 0, 0);
endfunction

// Low word, then high word
function automatic void op_read_counter(logic [11:0] lo);
  op_read(lo);
  op_read(lo + 12'h4);
endfunction

function automatic void op_write_counter(logic [11:0] lo, logic [63:0] value);
  op_write(lo + 12'h4, value[63:32]);
  op_write(lo, value[31:0]);
endfunction

task automatic apb_run();
  while (apb_q.size() != 0 || apb_st != APB_IDLE) @(posedge clk);
endtask

function automatic logic [63:0] res_counter(int index);
  return {apb_res[index+1].data, apb_res[index].data};
endfunction

// -------------------------------------------------------------------------------------------
// Error event and injection drivers

logic [3:0] p_valid = 0;
logic [15:0] p_code;
logic [11:0] p_array;
logic [3:0] p_hart;
logic [159:0] p_addr;
bit evt_now = 0;
bit evt_at_done = 0;
bit inj_at_done = 0;

// Prepare an event; the drivers below present it
function automatic void evt_set(int src, logic [3:0] code, logic [2:0] array, logic hart,
                                logic [39:0] addr);
  p_valid[src] = 1;
  p_code[4*src+:4] = code;
  p_array[3*src+:3] = array;
  p_hart[src] = hart;
  p_addr[40*src+:40] = addr;
endfunction

// Apply the expected effect of events in source order
function automatic void model_events();
  automatic int n = 0;
  for (int s = 0; s < 4; s++) begin
    automatic int code = evt_valid[s] ? int'(evt_code[4*s+:4]) : 0;
    if (code >= 1 && code <= 10) begin
      m_status[code] = 1;
      if (n == 0 && !m_log_valid) begin
        m_log_valid = 1;
        m_log_event = 4'(code);
        m_log_array = evt_array[3*s+:3];
        m_log_hart  = evt_hart[s];
        m_log_addr  = evt_addr[40*s+:40];
      end else begin
        m_log_ovf = 1;
      end
      n++;
    end
  end
endfunction

// Present events for one cycle: at once, or in the cycle that completes an APB transfer
always @(negedge clk) begin
  inj_done = 0;
  if (evt_valid != 0) begin
    evt_valid = 0;
  end else if (evt_now || (evt_at_done && psel && penable && pready)) begin
    evt_valid = p_valid;
    evt_code = p_code;
    evt_array = p_array;
    evt_hart = p_hart;
    evt_addr = p_addr;
    p_valid = 0;
    evt_now = 0;
    evt_at_done = 0;
    model_events();
  end
  if (inj_at_done && psel && penable && pready) begin
    inj_done = 1;
    inj_at_done = 0;
  end
end

task automatic evt_pulse();
  evt_now = 1;
  repeat (3) @(posedge clk);
endtask

function automatic void op_check_error_regs();
  op_expect(A_STATUS, m_status);
  op_expect(A_LOG, m_log());
  op_expect(A_ADDR_LO, m_log_addr[31:0]);
  op_expect(A_ADDR_HI, {24'd0, m_log_addr[39:32]});
endfunction

task automatic check_error_regs();
  op_check_error_regs();
  apb_run();
  check_controls();
endtask

// -------------------------------------------------------------------------------------------
// Register tests

function automatic void op_all_expected();
  op_expect(A_ID, 32'h4A43_0100);
  op_expect(A_HWCFG, ST1 ? 32'h0000_1001 : 32'h0000_1002);
  op_expect(A_SMT, m_smt);
  op_check_error_regs();
  op_expect(A_INJ, m_inj);
  for (int h = 0; h < NUM_HARTS; h++) begin
    op_expect(hart_reg(h, H_RA_CTRL), m_ra_ctrl[h]);
    op_expect(hart_reg(h, H_RA_ENTRY), m_ra_entry[h]);
    op_expect(hart_reg(h, H_RA_SHORT), m_ra_short[h]);
    op_expect(hart_reg(h, H_CAP_A), m_cap_a[h]);
    op_expect(hart_reg(h, H_CAP_B), m_cap_b[h]);
    op_expect(hart_reg(h, H_CAP_C), m_cap_c[h]);
  end
endfunction

task automatic test_reset_values();
  $display("%s: register reset values", NAME);
  op_all_expected();
  apb_run();
  apb_res.delete();
  for (int c = 0; c < 3; c++) op_read_counter(A_MSHR_OCC + 12'(8 * c));
  for (int h = 0; h < NUM_HARTS; h++) for (int c = 0; c < 9; c++) op_read_counter(hart_cnt(h, c));
  apb_run();
  for (int c = 0; c < 3; c++)
    check(res_counter(2 * c) == 0, $sformatf("core counter %0d resets to zero", c));
  for (int h = 0; h < NUM_HARTS; h++) begin
    for (int c = 0; c < 9; c++) begin
      automatic int i = 6 + 18 * h + 2 * c;
      automatic logic [63:0] v = res_counter(i);
      if (c == 0)
        check(v + 8 >= apb_res[i].t0 && v <= apb_res[i].t1, $sformatf(
              "CYCLE %0d outside [%0d, %0d]", v, apb_res[i].t0, apb_res[i].t1));
      else check(v == 0, $sformatf("hart %0d counter %0d resets to zero: %h", h, c, v));
    end
  end
  check_controls();
endtask

task automatic test_unmapped();
  logic [11:0] list[$];
  $display("%s: unmapped and misaligned addresses", NAME);
  list = '{
      12'h008,
      12'h00C,
      12'h014,
      12'h01C,
      12'h034,
      12'h07C,
      12'h098,
      12'h0FC,
      12'h001,
      12'h032,
      12'h083,
      12'h10C,
      12'h11C,
      12'h13C,
      12'h188,
      12'h1FC,
      12'h102,
      12'h300,
      12'h400,
      12'hFFC,
      12'h800
  };
  if (ST1) list = {list, 12'h200, 12'h204, 12'h210, 12'h240, 12'h284};
  else list = {list, 12'h20C, 12'h288, 12'h201};
  foreach (list[i]) op_unmapped(list[i]);
  for (int i = 0; i < 30; i++) begin
    automatic logic [11:0] a = 12'(rng.below(4096)) & ~12'h3;
    automatic logic [7:0] o = a[7:0];
    automatic int blk = a[11:8];
    automatic bit mapped = 0;
    if (blk == 0)
      mapped = (o == 8'h00 || o == 8'h04 || o == 8'h10 || o == 8'h20 || o == 8'h24 || o == 8'h28
                  || o == 8'h2C || o == 8'h30 || (o >= 8'h80 && o <= 8'h94));
    if (blk >= 1 && blk <= NUM_HARTS)
      mapped = (o == 8'h00 || o == 8'h04 || o == 8'h08 || o == 8'h10 || o == 8'h14 || o == 8'h18
                  || (o >= 8'h40 && o <= 8'h84));
    if (!mapped) op_unmapped(a);
  end
  // The failed writes changed nothing
  op_all_expected();
  apb_run();
endtask

task automatic test_rw();
  $display("%s: read-write and read-only registers", NAME);
  for (int i = 0; i < 6; i++) begin
    automatic logic [31:0] v = (i == 0) ? 0 : (i == 1) ? 32'hFFFF_FFFF : 32'(rng.next());
    op_write(A_SMT, v);
    m_smt = v & 32'h0000_1F0F;
    for (int h = 0; h < NUM_HARTS; h++) begin
      automatic logic [31:0] w[6];
      foreach (w[k]) w[k] = (i == 0) ? 0 : (i == 1) ? 32'hFFFF_FFFF : 32'(rng.next());
      op_write(hart_reg(h, H_RA_CTRL), w[0]);
      op_write(hart_reg(h, H_RA_ENTRY), w[1]);
      op_write(hart_reg(h, H_RA_SHORT), w[2]);
      op_write(hart_reg(h, H_CAP_A), w[3]);
      op_write(hart_reg(h, H_CAP_B), w[4]);
      op_write(hart_reg(h, H_CAP_C), w[5]);
      m_ra_ctrl[h] = w[0] & 32'h0000_000F;
      m_ra_entry[h] = w[1] & 32'h0000_FFFF;
      m_ra_short[h] = w[2] & 32'h0000_FFFF;
      m_cap_a[h] = w[3] & 32'h1F1F_3F3F;
      m_cap_b[h] = w[4] & 32'h1F1F_1F1F;
      m_cap_c[h] = w[5] & 32'h0000_0007;
    end
    op_all_expected();
    apb_run();
    check_controls();
  end

  // ACTIVE reads the hart's runahead state
  for (int h = 0; h < NUM_HARTS; h++) begin
    ra_active_force = 2'(1 << h);
    repeat (2) @(posedge clk);
    for (int k = 0; k < NUM_HARTS; k++)
    op_expect(hart_reg(k, H_RA_CTRL), m_ra_ctrl[k] | ((k == h) ? 32'h100 : 0));
    apb_run();
  end
  ra_active_force = 0;
  repeat (2) @(posedge clk);

  // Read-only registers ignore writes without an error
  op_write(A_ID, 32'h1234_5678);
  op_write(A_HWCFG, 32'hFFFF_FFFF);
  op_write(A_ADDR_LO, 32'hFFFF_FFFF);
  op_write(A_ADDR_HI, 32'hFFFF_FFFF);
  op_all_expected();

  // Back to the reset values for the traffic phases
  model_reset();
  op_write(A_SMT, m_smt);
  for (int h = 0; h < NUM_HARTS; h++) begin
    op_write(hart_reg(h, H_RA_CTRL), m_ra_ctrl[h]);
    op_write(hart_reg(h, H_RA_ENTRY), m_ra_entry[h]);
    op_write(hart_reg(h, H_RA_SHORT), m_ra_short[h]);
    op_write(hart_reg(h, H_CAP_A), m_cap_a[h]);
    op_write(hart_reg(h, H_CAP_B), m_cap_b[h]);
    op_write(hart_reg(h, H_CAP_C), m_cap_c[h]);
  end
  op_all_expected();
  apb_run();
  check_controls();
endtask

task automatic test_errors();
  $display("%s: error status, log and interrupt", NAME);
  evt_set(0, 4'd1, 3'd3, 1'b1, 40'h12_3456_7890);
  evt_pulse();
  check_error_regs();
  evt_set(2, 4'd6, 3'd7, 1'b0, 40'h80_0000_0040);
  evt_pulse();
  check_error_regs();
  // W1C: writing 0 does nothing, writing 1 clears
  op_write(A_STATUS, 32'h0);
  op_expect(A_STATUS, m_status);
  op_write(A_STATUS, 32'hFFFF_F802);
  m_status[1] = 0;
  check_error_regs();
  op_write(A_STATUS, 32'h40);
  m_status[6] = 0;
  check_error_regs();
  // Clear the log; its fields stay readable
  op_write(A_LOG, 32'hFFFF_FFFC);
  check_error_regs();
  op_write(A_LOG, 32'h3);
  m_log_valid = 0;
  m_log_ovf   = 0;
  check_error_regs();
  // Undefined codes are ignored
  evt_set(1, 4'd0, 3'd1, 1'b0, 40'h1);
  evt_set(3, 4'd12, 3'd1, 1'b0, 40'h2);
  evt_pulse();
  check_error_regs();
  // Two events at once: the lower source is logged and the other overflows
  evt_set(3, 4'd8, 3'd7, 1'b0, 40'h33_0000_0000);
  evt_set(1, 4'd2, 3'd0, NUM_HARTS > 1, 40'h0A_BCDE_F000);
  evt_pulse();
  check_error_regs();
  // An event at the clearing edge keeps its status bit
  evt_set(0, 4'd5, 3'd2, 1'b0, 40'h55);
  evt_at_done = 1;
  op_write(A_STATUS, 32'h0000_0120);
  apb_run();
  m_status[8] = 0;
  m_status[5] = 1;
  check_error_regs();
  // A capture at the edge that clears VALID is kept
  evt_set(2, 4'd7, 3'd7, 1'b0, 40'h00_1000_1000);
  evt_at_done = 1;
  op_write(A_LOG, 32'h1);
  apb_run();
  m_log_valid = 1;
  m_log_event = 7;
  m_log_array = 7;
  m_log_hart  = 0;
  m_log_addr  = 40'h00_1000_1000;
  check_error_regs();
  // Clear everything
  op_write(A_STATUS, 32'h7FE);
  op_write(A_LOG, 32'h3);
  m_status = 0;
  m_log_valid = 0;
  m_log_ovf = 0;
  check_error_regs();

  $display("%s: error injection register", NAME);
  op_write(A_INJ, 32'hFFFF_FFFF);
  m_inj = 32'h00FF_FF72;
  op_expect(A_INJ, m_inj);
  apb_run();
  check_controls();
  op_write(A_INJ, 32'h0046_0533);
  m_inj = 32'h0046_0533;
  op_expect(A_INJ, m_inj);
  apb_run();
  check_controls();
  inj_at_done = 1;
  op_read(A_ID);
  apb_run();
  m_inj[0] = 0;
  op_expect(A_INJ, m_inj);
  apb_run();
  check_controls();
  op_write(A_INJ, 32'h0102_0321);
  m_inj = 32'h0002_0321;
  op_expect(A_INJ, m_inj);
  op_write(A_INJ, 32'h0002_0320);
  m_inj = 32'h0002_0320;
  op_expect(A_INJ, m_inj);
  apb_run();
  check_controls();
  // A write at the edge where the armed flip is applied arms the new one
  op_write(A_INJ, 32'h0000_0161);
  apb_run();
  inj_at_done = 1;
  op_write(A_INJ, 32'h0009_0843);
  apb_run();
  m_inj = 32'h0009_0843;
  op_expect(A_INJ, m_inj);
  apb_run();
  check_controls();
  op_write(A_INJ, 0);
  m_inj = 0;
  apb_run();
  check_controls();
endtask

task automatic test_counters();
  logic [63:0] v;
  logic [63:0] base_occ;
  logic [63:0] base_full;
  logic [63:0] base_h[2][9];
  longint unsigned t_write;
  longint unsigned t_stop;
  $display("%s: counter snapshot and staging", NAME);
  // Load two counters that do not count now, then read them crosswise
  op_write_counter(hart_cnt(0, 2), 64'h1111_1111_2222_2222);
  op_write_counter(A_BUS_ERR, 64'h3333_3333_4444_4444);
  op_expect(hart_cnt(0, 2), 32'h2222_2222);
  op_expect(hart_cnt(0, 2) + 12'h4, 32'h1111_1111);
  op_expect(A_BUS_ERR, 32'h4444_4444);
  op_expect(A_BUS_ERR + 12'h4, 32'h3333_3333);
  op_expect(hart_cnt(0, 2), 32'h2222_2222);
  op_expect(A_BUS_ERR + 12'h4, 32'h1111_1111);
  op_expect(A_BUS_ERR, 32'h4444_4444);
  op_expect(hart_cnt(0, 2) + 12'h4, 32'h3333_3333);
  op_expect(A_MSHR_FULL + 12'h4, 32'h3333_3333);
  // A high write stages only; the next low write of any counter takes it, then clears it
  op_write(A_MSHR_FULL + 12'h4, 32'h0000_0055);
  op_expect(A_MSHR_FULL, 0);
  op_expect(A_MSHR_FULL + 12'h4, 0);
  op_write(hart_cnt(NUM_HARTS - 1, 3), 32'h7);
  op_expect(hart_cnt(NUM_HARTS - 1, 3), 32'h7);
  op_expect(hart_cnt(NUM_HARTS - 1, 3) + 12'h4, 32'h55);
  op_write(hart_cnt(NUM_HARTS - 1, 3), 32'h9);
  op_expect(hart_cnt(NUM_HARTS - 1, 3), 32'h9);
  op_expect(hart_cnt(NUM_HARTS - 1, 3) + 12'h4, 32'h0);
  apb_run();

  $display("%s: counter increments", NAME);
  // Clear every counter while nothing counts
  for (int c = 0; c < 3; c++) op_write(A_MSHR_OCC + 12'(8 * c), 0);
  for (int h = 0; h < NUM_HARTS; h++) for (int c = 1; c < 9; c++) op_write(hart_cnt(h, c), 0);
  apb_run();
  repeat (10) @(posedge clk);
  base_occ  = sum_occ;
  base_full = sum_full;
  for (int h = 0; h < NUM_HARTS; h++) for (int c = 0; c < 9; c++) base_h[h][c] = sum_hart[h][c];
  counters_en = 1;
  repeat (600 + rng.below(200)) @(posedge clk);
  counters_en = 0;
  repeat (12) @(posedge clk);
  apb_res.delete();
  op_read_counter(A_MSHR_OCC);
  op_read_counter(A_MSHR_FULL);
  for (int h = 0; h < NUM_HARTS; h++) for (int c = 0; c < 9; c++) op_read_counter(hart_cnt(h, c));
  apb_run();
  v = res_counter(0);
  check(v == sum_occ - base_occ, $sformatf("MSHR_OCC %0d, expected %0d", v, sum_occ - base_occ));
  v = res_counter(2);
  check(v == sum_full - base_full, $sformatf("MSHR_FULL %0d, expected %0d", v, sum_full - base_full
        ));
  for (int h = 0; h < NUM_HARTS; h++) begin
    for (int c = 0; c < 9; c++) begin
      automatic int i = 4 + 18 * h + 2 * c;
      v = res_counter(i);
      if (c == 0)
        check(v + 8 >= apb_res[i].t0 && v <= apb_res[i].t1, $sformatf(
              "CYCLE %0d outside [%0d, %0d]", v, apb_res[i].t0, apb_res[i].t1));
      else
        check(v == sum_hart[h][c] - base_h[h][c], $sformatf(
              "hart %0d counter %0d: %0d, expected %0d", h, c, v, sum_hart[h][c] - base_h[h][c]));
    end
  end

  // A write wins over the increment at its edge; later increments add to it
  $display("%s: counter writes while counting", NAME);
  busy_force = 3;
  repeat (12) @(posedge clk);
  op_write_counter(A_MSHR_OCC, 64'h1_0000_0100);
  apb_run();
  t_write = since_reset;
  repeat (20 + rng.below(20)) @(posedge clk);
  busy_force = 0;
  t_stop = since_reset + 1;
  repeat (12) @(posedge clk);
  apb_res.delete();
  op_read_counter(A_MSHR_OCC);
  op_write_counter(hart_cnt(0, 0), 64'h1000);
  op_read_counter(hart_cnt(0, 0));
  apb_run();
  v = res_counter(0);
  check(
      v >= 64'h1_0000_0100 + 3 * (t_stop - t_write - 1) && v <= 64'h1_0000_0100 + 3 * (t_stop - t_write + 8),
      $sformatf("MSHR_OCC after a write while counting: %h", v));
  v = res_counter(2);
  check(v >= 64'h1000 && v <= 64'h1000 + 20, $sformatf("CYCLE after a write: %h", v));
endtask

// -------------------------------------------------------------------------------------------
// Traffic

function automatic bit idle();
  for (int m = 0; m < 16; m++) if (mshr[m].busy) return 0;
  for (int h = 0; h < 2; h++) if (fe[h].busy) return 0;
  for (int e = 0; e < 8; e++) if (wbe[e].busy) return 0;
  for (int s = 0; s < 4; s++) if (slot[s].used) return 0;
  return !io_rd_busy && !io_rd_want && io_wr_out == 0 && !iowr_valid && dirty_q.size() == 0
        && bi_open.size() == 0 && !bi_req_valid && reads_inflight == 0;
endfunction

task automatic drain(string what);
  automatic int n = 0;
  traffic_en = 0;
  bi_en = 0;
  while (!idle() && n < 40000) begin
    @(posedge clk);
    n++;
  end
  check(idle(), $sformatf("%s: traffic did not drain", what));
  if (!idle())
    $display(
        "%s: still busy: reads %0d bi %0d io_wr %0d",
        NAME,
        reads_inflight,
        bi_open.size(),
        io_wr_out
    );
  repeat (5) @(posedge clk);
endtask

task automatic traffic(string what, int cycles);
  $display("%s: %s, %0d cycles, latency %0d to %0d", NAME, what, cycles, lat_min, lat_max);
  traffic_en = 1;
  bi_en = 1;
  for (int i = 0; i < cycles; i++) begin
    @(posedge clk);
    if (i % 2000 == 1999)
      $display(
          "%s:   cycle %0d, reads in flight %0d (max %0d), back-invalidates answered %0d",
          NAME,
          i + 1,
          reads_inflight,
          reads_inflight_max,
          bi_answered
      );
  end
  drain(what);
endtask

// Bus errors seen on the port against BUS_ERR and ERR_STATUS
task automatic check_bus_errors(string what);
  logic [63:0] v;
  logic [31:0] st;
  logic [31:0] lg;
  logic [39:0] addr;
  bit found;
  apb_res.delete();
  op_read_counter(A_BUS_ERR);
  op_read(A_STATUS);
  op_read(A_LOG);
  op_read(A_ADDR_LO);
  op_read(A_ADDR_HI);
  apb_run();
  v = res_counter(0);
  st = apb_res[2].data;
  lg = apb_res[3].data;
  addr = {apb_res[5].data[7:0], apb_res[4].data};
  check(v == port_fails, $sformatf("%s: BUS_ERR %0d, port saw %0d", what, v, port_fails));
  check(
      st[9] == (port_fail_bus_fault != 0) && st[6] == (port_fail_wb != 0)
          && st[7] == (port_fail_io_st != 0) && (st & ~32'h2C0) == 0,
      $sformatf(
      "%s: ERR_STATUS %h after fetch/I/O read %0d, write-back %0d, I/O store %0d errors",
      what,
      st,
      port_fail_bus_fault,
      port_fail_wb,
      port_fail_io_st
      ));
  check(err_irq == (|st[8:4]), "err_irq_o with bus errors");
  // The log holds one of the failed transactions that raise an event
  found = 0;
  foreach (fail_events[i]) if (fail_events[i] == {lg[7:4], addr}) found = 1;
  check(lg[0] == (fail_events.size() != 0), $sformatf("%s: ERR_LOG VALID %0d", what, lg[0]));
  if (lg[0])
    check(found && lg[10:8] == 3'd7 && (lg[7:4] == 4'd9 || lg[12] == 1'b0), $sformatf(
          "%s: ERR_LOG %h address %h is no failed transaction", what, lg, addr));
  check(lg[1] == (fail_events.size() > 1), $sformatf("%s: ERR_LOG OVERFLOW %0d", what, lg[1]));
  op_write(A_STATUS, 32'h7FE);
  op_write(A_LOG, 32'h3);
  apb_run();
  m_status = 0;
  m_log_valid = 0;
  m_log_ovf = 0;
  m_log_event = lg[7:4];
  m_log_array = lg[10:8];
  m_log_hart = lg[12];
  m_log_addr = addr;
  port_fail_bus_fault = 0;
  port_fail_wb = 0;
  port_fail_io_st = 0;
  fail_events.delete();
  repeat (2) @(posedge clk);
  check(!err_irq, "err_irq_o after clearing ERR_STATUS");
endtask

// -------------------------------------------------------------------------------------------
// Reset

task automatic check_reset_outputs(string when, bit ports_held = 0);
  check(!awvalid && !wvalid && !arvalid && !bready && !rready, $sformatf(
        "%s: AXI handshake outputs", when));
  check(
      awid == 0 && awaddr == 0 && awlen == 0 && awsize == 0 && awburst == 0 && awlock == 0
          && awcache == 0 && awprot == 0 && wdata == 0 && wstrb == 0 && wlast == 0,
      $sformatf("%s: AXI write outputs", when));
  check(
      arid == 0 && araddr == 0 && arlen == 0 && arsize == 0 && arburst == 0 && arlock == 0
          && arcache == 0 && arprot == 0,
      $sformatf("%s: AXI read outputs", when));
  check(!bi_req_ready && !bi_rsp_valid && bi_rsp_addr == 0, $sformatf(
        "%s: back-invalidate outputs", when));
  if (!ports_held) check(!pready && !pslverr && prdata == 0 && !err_irq, $sformatf(
        "%s: APB outputs", when));
  check(!dc_rd_ready && !fe_rd_ready && !iord_ready && !wb_ready && !iowr_ready, $sformatf(
        "%s: request ready outputs", when));
  check(
      !dc_fill_valid && !fe_fill_valid && !iord_rsp_valid && !wb_done_valid && !iowr_rsp_valid
          && !bi_inv_valid,
      $sformatf("%s: response outputs", when));
  model_reset();
  check_controls(ports_held);
endtask

// Resets asserted while PREADY or err_irq_o was high
int resets_ready_high = 0;
int resets_irq_high = 0;

// Assert reset in the middle of a cycle; release it at a random point and wait for the synchronizer.
// PREADY, PSLVERR, PRDATA and err_irq_o keep their values until the next edge and are reset there.
task automatic reset_pulse(int hold, bit first_bi, logic [33:0] bi_line);
  logic held_pready;
  logic held_pslverr;
  logic [31:0] held_prdata;
  logic held_irq;
  #3;
  held_pready = pready;
  held_pslverr = pslverr;
  held_prdata = prdata;
  held_irq = err_irq;
  if (held_pready) resets_ready_high++;
  if (held_irq) resets_irq_high++;
  rst_n = 0;
  #1;
  check_reset_outputs("reset asserted", 1);
  check(pready === held_pready && pslverr === held_pslverr && prdata === held_prdata &&
            err_irq === held_irq,
        "reset asserted: APB outputs and err_irq_o keep their values until the edge");
  repeat (hold) begin
    @(posedge clk);
    #1;
    check_reset_outputs("in reset");
  end
  #(1 + rng.below(8));
  rst_n = 1;
  // Outputs keep their reset values until the third edge that samples reset high
  repeat (2) begin
    @(posedge clk);
    #1;
    check_reset_outputs("reset released");
  end
  @(posedge clk);
  #1;
  // The L2 presents a back-invalidate in the first cycle after reset
  if (first_bi) begin
    bi_req_valid = 1;
    bi_req_addr = bi_line;
    first_bi_pending = 1;
    first_bi_line = bi_line;
  end
endtask

task automatic mid_traffic_reset(int variant);
  automatic logic [33:0] line = mem_line(rng.below(MEM_LINES));
  automatic int run = 300 + rng.below(1500);
  $display("%s: reset in mid-traffic, variant %0d, after %0d cycles", NAME, variant, run);
  traffic_en = 1;
  bi_en = 1;
  bi_pct = 20;
  wb_pct = 40;
  repeat (run) @(posedge clk);
  apb_res.delete();
  if (variant < 2) begin
    // An APB transfer is open through reset and completes after it against the reset values
    if (variant == 1) op_write(hart_reg(0, H_RA_ENTRY), 32'h1234);
    else op_push(0, A_ID, 0, 0, 1, 32'h4A43_0100, 0);
    apb_access_start = 0;
    wait (apb_access_start);
  end else begin
    // Reset with err_irq_o high
    evt_set(0, 4'd4, 3'd7, 1'b0, 40'h80_0000_0040);
    evt_now = 1;
    repeat (3) @(posedge clk);
    check(err_irq === 1'b1, "err_irq_o high before the reset");
  end
  traffic_en = 0;
  bi_en = 0;
  reset_pulse(1 + rng.below(4), 1, line);
  traffic_en = 1;
  if (variant == 2) begin
    // A transfer that starts in the first cycle after reset
    apb_op_t op;
    op.write = 0;
    op.addr = A_HWCFG;
    op.wdata = 0;
    op.expect_err = 0;
    op.check_data = 1;
    op.expect_data = ST1 ? 32'h1001 : 32'h1002;
    op.keep = 0;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = A_HWCFG;
    apb_cur = op;
    apb_t0 = 0;
    apb_st = APB_SETUP;
  end
  apb_run();
  if (variant == 1) m_ra_entry[0] = 32'h1234;
  repeat (500) @(posedge clk);
  drain("after reset");
  check(!first_bi_pending, "the back-invalidate of the first cycle was answered");
  check_bus_errors("after reset");
  op_all_expected();
  apb_run();
  check_controls();
  bi_pct = 5;
  wb_pct = 20;
endtask

// -------------------------------------------------------------------------------------------
// Directed cases of held readies and of reads held by a back-invalidate

task automatic quiet_knobs();
  lat_min = 10;
  lat_max = 10;
  bp_pct = 0;
  gap_pct = 0;
  ready_bp_pct = 0;
  rd_pct = 0;
  fe_pct = 0;
  io_pct = 0;
  io_en = 0;
  iowr_en = 0;
  wb_en = 0;
  bi_pct = 0;
endtask

task automatic normal_knobs();
  lat_min = 4;
  lat_max = 60;
  bp_pct = 25;
  gap_pct = 15;
  ready_bp_pct = 20;
  rd_pct = 40;
  fe_pct = 30;
  io_pct = 10;
  io_en = 1;
  iowr_en = 1;
  wb_en = 1;
  wb_pct = 20;
  bi_pct = 5;
  dc_max_out = 16;
  dc_force_en = 0;
endtask

// One L1D line waits in its buffer with the L1D fill ready low; L1I misses still complete
task automatic test_fill_ready_held();
  int unsigned fe0;
  int unsigned dc0;
  $display("%s: fill_ready_held: L1D fill ready low for 400 cycles while L1I misses complete",
           NAME);
  quiet_knobs();
  dc_max_out = 1;
  rd_pct = 100;
  dc_ready_hold = 1;
  dc0 = dc_fills_done;
  traffic_en = 1;
  repeat (40) @(posedge clk);
  rd_pct = 0;
  fe0 = fe_fills_done;
  fe_pct = 100;
  repeat (400) @(posedge clk);
  check(fe_fills_done >= fe0 + 4, $sformatf(
        "fill_ready_held: %0d L1I fills completed while the L1D ready was low", fe_fills_done - fe0
        ));
  check(dc_fills_done == dc0, "fill_ready_held: L1D fill taken while its ready was low");
  dc_ready_hold = 0;
  drain("fill_ready_held");
  check(dc_fills_done == dc0 + 1, "fill_ready_held: L1D fill completes after the release");
  normal_knobs();
endtask

// Four L1D lines wait behind a held fill ready, so all read data stops; every read completes
// once the ready returns, because no requester's ready waits on another requester's data
task automatic test_fill_ready_held_lines();
  int unsigned fe0;
  int unsigned dc0;
  $display("%s: fill_ready_held_lines: four L1D lines behind a fill ready held low for 400 cycles",
           NAME);
  quiet_knobs();
  dc_max_out = 4;
  rd_pct = 100;
  dc_ready_hold = 1;
  dc0 = dc_fills_done;
  traffic_en = 1;
  repeat (60) @(posedge clk);
  rd_pct = 0;
  fe0 = fe_fills_done;
  fe_pct = 100;
  repeat (400) @(posedge clk);
  check(dc_fills_done == dc0, "fill_ready_held_lines: L1D fill taken while its ready was low");
  $display("%s: fill_ready_held_lines: %0d L1I fills completed while the L1D ready was low",
           NAME, fe_fills_done - fe0);
  dc_ready_hold = 0;
  drain("fill_ready_held_lines");
  check(dc_fills_done == dc0 + 4, $sformatf(
        "fill_ready_held_lines: %0d of 4 L1D fills completed after the release", dc_fills_done - dc0
        ));
  check(fe_fills_done > fe0, "fill_ready_held_lines: L1I fills complete after the release");
  normal_knobs();
endtask

// Write-back completions wait with their ready low; I/O write responses still complete
task automatic test_done_ready_held();
  int unsigned io0;
  int unsigned wb0;
  $display(
      "%s: done_ready_held: write-back completion ready low for 400 cycles while I/O writes complete",
      NAME);
  quiet_knobs();
  wb_en = 1;
  wb_pct = 100;
  wb_done_hold = 1;
  wb0 = wb_done_count;
  traffic_en = 1;
  repeat (60) @(posedge clk);
  io0 = io_writes_done;
  iowr_en = 1;
  io_pct = 50;
  repeat (400) @(posedge clk);
  check(io_writes_done >= io0 + 4, $sformatf(
        "done_ready_held: %0d I/O writes completed while the completion ready was low",
        io_writes_done - io0
        ));
  check(wb_done_count == wb0,
        "done_ready_held: write-back completion taken while its ready was low");
  wb_done_hold = 0;
  drain("done_ready_held");
  check(wb_done_count > wb0, "done_ready_held: write-backs complete after the release");
  normal_knobs();
endtask

// A read of a line requested during its back-invalidate waits for the response handshake,
// and the response does not wait for that read
task automatic test_bi_read_held();
  automatic logic [33:0] l = mem_line(7);
  automatic int n = 0;
  automatic int unsigned fills0;
  $display("%s: bi_read_held_until_response", NAME);
  quiet_knobs();
  bi_rsp_hold   = 1;
  bi_force_line = l;
  bi_force_req  = 1;
  while (!bi_open.exists(
      l
  ) && n < 200) begin
    @(posedge clk);
    n++;
  end
  check(bi_open.exists(l), "bi_read_held_until_response: back-invalidate not accepted");
  fills0 = count_of(fill_count, l);
  dc_force_en = 1;
  dc_force_line = l;
  dc_max_out = 1;
  rd_pct = 100;
  traffic_en = 1;
  n = 0;
  while (!bi_rsp_valid && n < 300) begin
    @(posedge clk);
    n++;
  end
  check(bi_rsp_valid, "bi_read_held_until_response: response waits for a read requested during it");
  check(count_of(ar_count, l) == fills0,
        "bi_read_held_until_response: read issued during the back-invalidate");
  rd_pct = 0;
  repeat (50) @(posedge clk);
  check(count_of(ar_count, l) == fills0,
        "bi_read_held_until_response: read issued before the handshake");
  bi_rsp_hold = 0;
  drain("bi_read_held_until_response");
  check(count_of(fill_count, l) == fills0 + 1,
        "bi_read_held_until_response: held read completes after the response");
  normal_knobs();
endtask

// -------------------------------------------------------------------------------------------
// Sequence

initial begin
  done_o = 0;
  rst_n = 1;
  psel = 0;
  penable = 0;
  pwrite = 0;
  paddr = 0;
  pwdata = 0;
  evt_valid = 0;
  evt_code = 0;
  evt_array = 0;
  evt_hart = 0;
  evt_addr = 0;
  inj_done = 0;
  model_reset();
  #1;
  rst_n = 0;
  @(posedge clk);
  // First cycle after reset: a back-invalidate and an APB read start together
  reset_pulse(3, 1, mem_line(3));
  begin
    apb_op_t op;
    op.write = 0;
    op.addr = A_ID;
    op.wdata = 0;
    op.expect_err = 0;
    op.check_data = 1;
    op.expect_data = 32'h4A43_0100;
    op.keep = 0;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = A_ID;
    apb_cur = op;
    apb_t0 = 0;
    apb_st = APB_SETUP;
  end
  apb_run();
  drain("first back-invalidate");
  check(!first_bi_pending, "back-invalidate of the first cycle answered");

  test_reset_values();
  test_unmapped();
  test_rw();
  test_errors();
  test_counters();

  // Random traffic with errors, backpressure and back-invalidates
  op_write(A_BUS_ERR, 0);
  apb_run();
  lat_min = 4;
  lat_max = 40;
  traffic("mixed traffic", 6000);
  check_bus_errors("mixed traffic");

  // Saturation: long latency so that every read source is busy at once
  lat_min = 150;
  lat_max = 300;
  bp_pct = 0;
  gap_pct = 0;
  ready_bp_pct = 0;
  rd_pct = 100;
  fe_pct = 100;
  io_pct = 100;
  iowr_en = 0;
  wb_en = 0;
  bi_pct = 0;
  traffic("saturation", 2500);
  check(reads_inflight_max == 17 + NUM_HARTS, $sformatf(
        "reads in flight reached %0d of %0d", reads_inflight_max, 17 + NUM_HARTS));
  lat_min = 4;
  lat_max = 60;
  bp_pct = 25;
  gap_pct = 15;
  ready_bp_pct = 20;
  rd_pct = 40;
  fe_pct = 30;
  io_pct = 10;
  iowr_en = 1;
  wb_en = 1;

  // Many back-invalidates and write-backs on a small set of lines
  bi_pct = 30;
  wb_pct = 50;
  traffic("back-invalidates and write-backs", 5000);
  check_bus_errors("back-invalidates and write-backs");
  bi_pct = 5;
  wb_pct = 20;

  for (int v = 0; v < 3; v++) mid_traffic_reset(v);
  $display("%s: %0d resets asserted with PREADY high, %0d with err_irq_o high", NAME,
           resets_ready_high, resets_irq_high);
  check(resets_ready_high > 0 && resets_irq_high > 0,
        "a reset asserted with PREADY high and one with err_irq_o high");

  test_fill_ready_held();
  test_fill_ready_held_lines();
  test_done_ready_held();
  test_bi_read_held();

  $display("%s: reads in flight at most %0d (data %0d, instruction %0d, I/O %0d)", NAME,
           reads_inflight_max, max_data, max_insn, max_io);
  $display("%s: fills %0d data, %0d instruction, %0d I/O reads, %0d write-backs, %0d I/O writes",
           NAME, dc_fills_done, fe_fills_done, io_reads_done, wb_done_count, io_writes_done);
  $display(
      "%s: back-invalidates %0d accepted, %0d answered, %0d with reads in flight, %0d with write-backs, up to %0d at once",
      NAME, bi_accepted, bi_answered, bi_with_reads, bi_with_wb, bi_outstanding_max);
  done_o = 1;
end
