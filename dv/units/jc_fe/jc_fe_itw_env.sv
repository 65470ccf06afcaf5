// jc_fe fetch walk kills under Sv39

module jc_fe_itw_env #(
    parameter int NUM_HARTS = 2
) (
    input  logic clk,
    output bit   done,
    output int   passed,
    output int   failed
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_mmu_defs.vh"

  localparam string NAME = (NUM_HARTS == 1) ? "jc_fe_itw_env[st1]" : "jc_fe_itw_env[smt2]";

  // Loop near the end of page A, with page B after it; a second hart runs from page C
  localparam longint PAGE_A = 64'h8000_2000;
  localparam longint PAGE_B = 64'h8000_3000;
  localparam longint PAGE_C = 64'h8001_0000;
  localparam longint LOOP_PC = PAGE_A + 12'hfd8;
  localparam longint BRANCH_PC = LOOP_PC + 12;
  localparam longint REFETCH_PC = PAGE_A + 12'hff0;
  localparam logic [31:0] NOP = 32'h0000_0013;
  localparam logic [15:0] ASID = 16'h005a;
  localparam int WALK_LAT = 20;
  localparam int WALK_LAT_B = 200;
  localparam int FILL_LAT = 12;
  localparam int REDIRECT_BOUND = 500;
  localparam int REFETCH_BOUND = 1500;
  localparam int CASE_BOUND = 6000;

  // Cases: kill offset, take of the page B request (0 at once, 1 in the kill cycle, 2 after
  // the kill) and a flush instead of a mispredict
  localparam int CASES = 7;
  localparam int TAKE_NOW = 0;
  localparam int TAKE_AT_KILL = 1;
  localparam int TAKE_LATE = 2;
  localparam int LATE_TAKE = 5;
  int case_offset[CASES] = '{20, 3, 0, 0, 0, 0, 10};
  int case_take[CASES] = '{
      TAKE_NOW,
      TAKE_NOW,
      TAKE_NOW,
      TAKE_AT_KILL,
      TAKE_LATE,
      TAKE_NOW,
      TAKE_NOW
  };
  bit case_flush[CASES] = '{0, 0, 0, 0, 0, 1, 1};

  // ---------------------------------------------------------------------------
  // Design under test and predictor, with the inputs this bench holds constant
  logic rst_n;
  logic [NUM_HARTS*PC_W-1:0] boot_pc;
  logic brk_valid;
  logic brk_mispredict;
  logic [HART_W-1:0] rs_hart;
  logic [PC_W-1:0] rs_pc;
  logic [BPQ_IDX_W-1:0] rs_bpq;
  logic ex_valid;
  logic [HART_W-1:0] ex_hart;
  logic [BPQ_IDX_W-1:0] ex_bpq;
  logic flush_valid;
  logic [HART_W-1:0] flush_hart;
  logic [PC_W-1:0] flush_pc;

  logic [NUM_HARTS*6-1:0] iq_count;
  logic [NUM_HARTS-1:0] iq_full;
  logic [NUM_HARTS*DECODE_W-1:0] iq_valid;
  logic [NUM_HARTS*DECODE_W*DU_W-1:0] iq_uop;
  logic [HART_W-1:0] pop_hart;
  logic [2:0] pop_count;

  logic rd_req_valid;
  logic [HART_W-1:0] rd_req_hart;
  logic [LINE_ADDR_W-1:0] rd_req_line;
  logic fill_valid;
  logic fill_ready;
  logic [HART_W-1:0] fill_hart;
  logic [1:0] fill_beat;
  logic fill_last;
  logic [127:0] fill_data;
  logic bi_done_valid;
  logic [1:0] bi_done_slot;
  logic fencei_done;
  logic inj_done;
  logic evt_valid;
  logic [3:0] evt_code;
  logic [2:0] evt_array;
  logic [HART_W-1:0] evt_hart;
  logic [PADDR_W-1:0] evt_addr;

  logic itlb_fill_valid;
  logic [TE_DATA_W-1:0] itlb_fill_entry;
  logic itw_req_valid;
  logic itw_req_ready;
  logic [HART_W-1:0] itw_req_hart;
  logic [VPN_W-1:0] itw_req_vpn;
  logic [NUM_HARTS-1:0] itw_cancel;
  logic itw_rsp_valid;
  logic [HART_W-1:0] itw_rsp_hart;
  logic [HART_W-1:0] pmp_hart;
  logic [BLOCK_ADDR_W-1:0] pmp_block;

  wire [NUM_HARTS*7-1:0] be_icount = '0;
  wire [NUM_HARTS-1:0] ra_active = '0;
  wire [NUM_HARTS-1:0] ra_fetch_stop = '0;
  wire [NUM_HARTS-1:0] wfi_stop = '0;
  wire [3:0] smt_ra_yield = 4'd1;
  wire rs_taken = 1'b1;
  wire [1:0] rs_kind = 2'd0;
  wire fencei_req = 1'b0;
  wire cm_valid = 1'b0;
  wire [HART_W-1:0] cm_hart = '0;
  wire [BPQ_IDX_W-1:0] cm_bpq = '0;
  wire cm_taken = 1'b0;
  wire [PC_W-1:0] cm_target = '0;
  wire [1:0] cm_kind = '0;
  wire rd_req_ready = 1'b1;
  wire fill_err = 1'b0;
  wire bi_valid = 1'b0;
  wire [1:0] bi_slot = '0;
  wire [LINE_ADDR_W-1:0] bi_line = '0;
  wire inj_arm = 1'b0;
  wire inj_double = 1'b0;
  wire [2:0] inj_target = '0;
  wire [7:0] inj_bit0 = '0;
  wire [7:0] inj_bit1 = '0;
  wire [NUM_HARTS*2-1:0] csr_priv = {NUM_HARTS{PRIV_S}};
  wire [NUM_HARTS-1:0] csr_sv39 = {NUM_HARTS{1'b1}};
  wire [NUM_HARTS*ASID_W-1:0] csr_asid = {NUM_HARTS{ASID}};
  wire [PMP_WORDS-1:0] pmp_ok = 4'hf;

  jc_fe_dut #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dut (.*);

  // ---------------------------------------------------------------------------
  // Memory, checks and the walk model

  int cyc;
  int checks;
  int errors;

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("%s: ERROR cycle %0d: %s", NAME, cyc, msg);
  endfunction

  function void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Return the instruction word at an address: NOPs, and BNE x1, x0 back to the loop
  function automatic logic [31:0] insn_at(longint a);
    logic [12:0] o;
    o = 13'(LOOP_PC - BRANCH_PC);
    if (a == BRANCH_PC) return {o[12], o[10:5], 5'd0, 5'd1, 3'b001, o[4:1], o[11], 7'b1100011};
    return NOP;
  endfunction

  // Build an identity-mapped 4 KiB leaf with R, W, X, A and D
  function automatic logic [TE_DATA_W-1:0] leaf(int h, logic [VPN_W-1:0] vpn);
    logic [TE_DATA_W-1:0] e;
    e = '0;
    e[TE_PPN_LSB+:PPN_W] = {{(PPN_W - VPN_W) {1'b0}}, vpn};
    e[TE_VPN_LSB+:VPN_W] = vpn;
    e[TE_ASID_LSB+:ASID_W] = ASID;
    e[TE_HART_LSB+:HART_W] = h[HART_W-1:0];
    e[TE_LEVEL_LSB+:LEVEL_W] = LEVEL_4K;
    e[TE_PERM_LSB+PERM_R] = 1'b1;
    e[TE_PERM_LSB+PERM_WR] = 1'b1;
    e[TE_PERM_LSB+PERM_X] = 1'b1;
    e[TE_PERM_LSB+PERM_A] = 1'b1;
    e[TE_PERM_LSB+PERM_D] = 1'b1;
    return e;
  endfunction

  // Walk slot per hart, as the translation unit keeps it
  bit walk_busy[NUM_HARTS];
  int walk_due[NUM_HARTS];
  logic [VPN_W-1:0] walk_vpn[NUM_HARTS];
  bit req_seen;
  bit b_seen;
  bit b_hold;
  int release_at;
  int n_cancels;
  int n_answers;
  int n_cancel_in_reg;

  // L1I reads, one per hart
  typedef struct {
    int hart;
    longint line;
    int start;
    int beat;
  } rd_t;
  rd_t rdq[$];

  // Sequence state of the case
  localparam int S_RUN = 0;
  localparam int S_KILL = 1;
  localparam int S_TARGET = 2;
  localparam int S_REFETCH = 3;
  localparam int S_END = 4;
  int state;
  int target_hart;
  int kill_at;
  int kill_done_at;
  int flush_at;
  bit branch_seen;
  int branch_bpq;
  longint next_pc;
  bit seq_check;

  task automatic drive_idle();
    brk_valid = 1'b0;
    brk_mispredict = 1'b0;
    rs_hart = '0;
    rs_pc = '0;
    rs_bpq = '0;
    ex_valid = 1'b0;
    ex_hart = '0;
    ex_bpq = '0;
    flush_valid = 1'b0;
    flush_hart = '0;
    flush_pc = '0;
    pop_hart = '0;
    pop_count = '0;
    fill_valid = 1'b0;
    fill_hart = '0;
    fill_beat = '0;
    fill_last = 1'b0;
    fill_data = '0;
    itw_req_ready = 1'b0;
    itw_rsp_valid = 1'b0;
    itw_rsp_hart = '0;
    itlb_fill_valid = 1'b0;
    itlb_fill_entry = '0;
  endtask

  task automatic model_reset();
    for (int h = 0; h < NUM_HARTS; h++) walk_busy[h] = 1'b0;
    rdq.delete();
    req_seen = 1'b0;
    b_seen = 1'b0;
    b_hold = 1'b0;
    release_at = 0;
    state = S_RUN;
    branch_seen = 1'b0;
    seq_check = 1'b1;
    next_pc = LOOP_PC;
  endtask

  // One cycle of stimulus and checks, driven after the falling edge
  task automatic cycle_step(int c);
    int ph;
    int n;
    logic [DU_W-1:0] u;
    longint pc;
    bit killed;
    int pick;
    rd_t r;

    drive_idle();
    killed = 1'b0;

    // Resolve the loop branch as taken, or flush the hart to the loop
    if (state == S_KILL && cyc == kill_at - 1 && !case_flush[c]) begin
      ex_valid = 1'b1;
      ex_hart  = target_hart[HART_W-1:0];
      ex_bpq   = branch_bpq[BPQ_IDX_W-1:0];
    end
    if (state == S_KILL && cyc == kill_at) begin
      if (case_flush[c]) begin
        flush_valid = 1'b1;
        flush_hart  = target_hart[HART_W-1:0];
        flush_pc    = LOOP_PC[PC_W-1:0];
      end else begin
        brk_valid = 1'b1;
        brk_mispredict = 1'b1;
        rs_hart = target_hart[HART_W-1:0];
        rs_pc = LOOP_PC[PC_W-1:0];
        rs_bpq = branch_bpq[BPQ_IDX_W-1:0];
      end
      if (itw_req_valid && itw_req_hart == target_hart[HART_W-1:0] && !walk_busy[target_hart])
        n_cancel_in_reg++;
      killed = 1'b1;
      next_pc = LOOP_PC;
      seq_check = 1'b0;
      kill_done_at = cyc;
      state = S_TARGET;
    end else if (state == S_REFETCH && cyc == flush_at) begin
      flush_valid = 1'b1;
      flush_hart = target_hart[HART_W-1:0];
      flush_pc = REFETCH_PC[PC_W-1:0];
      killed = 1'b1;
      next_pc = REFETCH_PC;
      seq_check = 1'b1;
    end

    // Pop the target hart's queue and follow its addresses
    ph = target_hart;
    if (!killed) begin
      n = 0;
      for (int s = 0; s < DECODE_W; s++) if (iq_valid[ph*DECODE_W+s]) n++;
      pop_hart  = ph[HART_W-1:0];
      pop_count = n[2:0];
      for (int s = 0; s < n; s++) begin
        u  = iq_uop[(ph*DECODE_W+s)*DU_W+:DU_W];
        pc = longint'(u[DU_PC_LSB+:PC_W]);
        if (state == S_TARGET) begin
          check(pc == LOOP_PC, $sformatf(
                "first address after the redirect %h, expected %h", pc, LOOP_PC));
          state = S_REFETCH;
          flush_at = cyc + 5;
          break;
        end
        if (seq_check) begin
          check(pc == next_pc, $sformatf("hart %0d address %h, expected %h", ph, pc, next_pc));
          next_pc = pc + 4;
        end
        if (pc == BRANCH_PC && state == S_RUN) begin
          branch_seen = 1'b1;
          branch_bpq  = int'(u[DU_BPQ_LSB+:BPQ_IDX_W]);
        end
        if (state == S_REFETCH && cyc > flush_at && pc == PAGE_B) state = S_END;
      end
    end

    // Other hart: pop everything
    if (NUM_HARTS > 1 && pop_count == 3'd0) begin
      ph = 1 - target_hart;
      n  = 0;
      for (int s = 0; s < DECODE_W; s++) if (iq_valid[ph*DECODE_W+s]) n++;
      pop_hart  = ph[HART_W-1:0];
      pop_count = n[2:0];
    end

    // L1I fills from the image
    pick = -1;
    for (int i = 0; i < rdq.size(); i++) if (pick < 0 && rdq[i].start <= cyc) pick = i;
    if (pick >= 0 && fill_ready) begin
      fill_valid = 1'b1;
      fill_hart  = rdq[pick].hart[HART_W-1:0];
      fill_beat  = rdq[pick].beat[1:0];
      fill_last  = rdq[pick].beat == 3;
      for (int k = 0; k < 4; k++) begin
        fill_data[32*k+:32] = insn_at((rdq[pick].line << 6) + 16 * rdq[pick].beat + 4 * k);
      end
      rdq[pick].beat++;
      if (rdq[pick].beat == 4) rdq.delete(pick);
    end

    // Schedule the kill once the page B request is out and the branch was delivered
    if (itw_req_valid && !req_seen) begin
      req_seen = 1'b1;
      if (state == S_RUN && itw_req_hart == target_hart[HART_W-1:0] &&
          itw_req_vpn == PAGE_B[38:12]) begin
        b_seen = 1'b1;
        b_hold = case_take[c] != TAKE_NOW;
      end
    end
    if (state == S_RUN && b_seen && branch_seen) begin
      kill_at = cyc + case_offset[c] + 2;
      release_at = kill_at + ((case_take[c] == TAKE_LATE) ? LATE_TAKE : 0);
      state = S_KILL;
    end
    if (b_hold && cyc >= release_at && state != S_RUN) b_hold = 1'b0;

    // Take a request into a free slot, except on a flush of its hart or while the case holds it
    itw_req_ready = !walk_busy[itw_req_hart] && !b_hold &&
        !(flush_valid && flush_hart == itw_req_hart);

    // Cancels and flushes free the slot and are never answered
    #1;
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (itw_cancel[h]) begin
        check(walk_busy[h], $sformatf("cancel of hart %0d without a walk", h));
        walk_busy[h] = 1'b0;
        n_cancels++;
      end
      if (flush_valid && flush_hart == h[HART_W-1:0]) walk_busy[h] = 1'b0;
    end

    // Answer one finished walk, with its fill
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (walk_busy[h] && walk_due[h] <= cyc && !itw_rsp_valid) begin
        itw_rsp_valid = 1'b1;
        itw_rsp_hart = h[HART_W-1:0];
        itlb_fill_valid = 1'b1;
        itlb_fill_entry = leaf(h, walk_vpn[h]);
        walk_busy[h] = 1'b0;
        n_answers++;
      end
    end

    // Take a walk request and an L1I read
    #1;
    if (itw_req_valid && itw_req_ready) begin
      walk_busy[itw_req_hart] = 1'b1;
      walk_vpn[itw_req_hart] = itw_req_vpn;
      walk_due[itw_req_hart] = cyc + ((itw_req_vpn == PAGE_B[38:12]) ? WALK_LAT_B : WALK_LAT);
      req_seen = 1'b0;
    end
    if (rd_req_valid) begin
      r.hart  = rd_req_hart;
      r.line  = longint'(rd_req_line);
      r.start = cyc + FILL_LAT;
      r.beat  = 0;
      rdq.push_back(r);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence

  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    checks = 0;
    errors = 0;
    n_cancels = 0;
    n_answers = 0;
    n_cancel_in_reg = 0;
    cyc = 0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      boot_pc[h*PC_W+:PC_W] = (h == 0) ? LOOP_PC[PC_W-1:0] : PAGE_C[PC_W-1:0];
    end
    drive_idle();
    rst_n = 1'b0;

    for (int c = 0; c < CASES * NUM_HARTS; c++) begin
      int cs;
      int start;
      cs = c % CASES;
      target_hart = c / CASES;
      for (int h = 0; h < NUM_HARTS; h++) begin
        boot_pc[h*PC_W+:PC_W] = (h == target_hart) ? LOOP_PC[PC_W-1:0] : PAGE_C[PC_W-1:0];
      end
      $display("%s: case %0d on hart %0d, kill offset %0d, take %0d, flush %0d", NAME, cs,
               target_hart, case_offset[cs], case_take[cs], case_flush[cs]);
      @(negedge clk);
      drive_idle();
      rst_n = 1'b0;
      model_reset();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      start = cyc;
      while (state != S_END && cyc - start < CASE_BOUND) begin
        @(negedge clk);
        cycle_step(cs);
        cyc++;
        if (state == S_TARGET && cyc - kill_done_at > REDIRECT_BOUND) begin
          fail($sformatf(
               "hart %0d fetched nothing for %0d cycles after the redirect",
               target_hart,
               REDIRECT_BOUND
               ));
          state = S_END;
        end
        if (state == S_REFETCH && cyc - flush_at > REFETCH_BOUND) begin
          fail($sformatf(
               "hart %0d did not reach page B within %0d cycles of the refetch",
               target_hart,
               REFETCH_BOUND
               ));
          state = S_END;
        end
      end
      check(state == S_END, $sformatf(
            "case %0d did not finish in %0d cycles (state %0d)", cs, CASE_BOUND, state));
    end

    @(negedge clk);
    drive_idle();
    rst_n = 1'b0;
    check(n_cancels >= 2 * NUM_HARTS, $sformatf("only %0d walks cancelled", n_cancels));
    check(n_cancel_in_reg >= NUM_HARTS, "no kill met a request not yet taken");
    $display("%s: %0d cycles, %0d walk answers, %0d cancels, %0d kills before the take", NAME, cyc,
             n_answers, n_cancels, n_cancel_in_reg);
    passed = checks - errors;
    failed = errors;
    done   = 1'b1;
  end

endmodule
