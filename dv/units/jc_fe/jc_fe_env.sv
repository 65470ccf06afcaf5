// jc_fe unit test environment: front end, predictor, L1I responder and true-path model

module jc_fe_env #(
    parameter int NUM_HARTS = 2,
    parameter int SEED = 1,
    parameter int RUN_CYCLES = 60000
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

  localparam string NAME = (NUM_HARTS == 1) ? "jc_fe_env[st1]" : "jc_fe_env[smt2]";

  // Program layout
  localparam longint CODE_BASE = 64'h8000_0000;
  localparam int CODE_BYTES = 64 * 1024;
  localparam int MEM_HW = CODE_BYTES / 2;
  localparam int NF = 84;
  localparam int CHAIN_LEN = 21;
  localparam int MAXS = 24576;
  localparam int MAXT = 4;
  localparam int STACK_N = 256;

  // Slot kinds
  localparam int K_ALU = 0;
  localparam int K_BR = 1;
  localparam int K_J = 2;
  localparam int K_IJ = 3;
  localparam int K_CALL = 4;
  localparam int K_ICALL = 5;
  localparam int K_RET = 6;

  // Branch kinds of the predictor
  localparam int BK_COND = 0;
  localparam int BK_JUMP = 1;
  localparam int BK_CALL = 2;
  localparam int BK_RET = 3;

  // Hart modes of the true-path model
  localparam int M_TRUE = 0;
  localparam int M_WRONG = 1;
  localparam int M_FAULT = 2;

  // Fault targets of indirect jumps
  localparam longint IO_TARGET = 64'h0000_4000_0100;
  localparam longint HIGH_TARGET = 64'h0100_0000_0200;

  // ---------------------------------------------------------------------------
  // Design under test and predictor, with the inputs this bench holds constant
  logic rst_n;
  logic [NUM_HARTS*PC_W-1:0] boot_pc;
  logic [NUM_HARTS*7-1:0] be_icount;
  logic [NUM_HARTS-1:0] ra_active;
  logic [NUM_HARTS-1:0] ra_fetch_stop;
  logic [NUM_HARTS-1:0] wfi_stop;
  logic [3:0] smt_ra_yield;
  logic brk_valid;
  logic brk_mispredict;
  logic [HART_W-1:0] rs_hart;
  logic [PC_W-1:0] rs_pc;
  logic [BPQ_IDX_W-1:0] rs_bpq;
  logic rs_taken;
  logic [1:0] rs_kind;
  logic ex_valid;
  logic [HART_W-1:0] ex_hart;
  logic [BPQ_IDX_W-1:0] ex_bpq;
  logic flush_valid;
  logic [HART_W-1:0] flush_hart;
  logic [PC_W-1:0] flush_pc;
  logic fencei_req;
  logic fencei_done;
  logic cm_valid;
  logic [HART_W-1:0] cm_hart;
  logic [BPQ_IDX_W-1:0] cm_bpq;
  logic cm_taken;
  logic [PC_W-1:0] cm_target;
  logic [1:0] cm_kind;

  logic [NUM_HARTS*6-1:0] iq_count;
  logic [NUM_HARTS-1:0] iq_full;
  logic [NUM_HARTS*DECODE_W-1:0] iq_valid;
  logic [NUM_HARTS*DECODE_W*DU_W-1:0] iq_uop;
  logic [HART_W-1:0] pop_hart;
  logic [2:0] pop_count;

  logic rd_req_valid;
  logic rd_req_ready;
  logic [HART_W-1:0] rd_req_hart;
  logic [LINE_ADDR_W-1:0] rd_req_line;
  logic fill_valid;
  logic fill_ready;
  logic [HART_W-1:0] fill_hart;
  logic [1:0] fill_beat;
  logic fill_last;
  logic [127:0] fill_data;
  logic fill_err;
  logic bi_valid;
  logic [1:0] bi_slot;
  logic [LINE_ADDR_W-1:0] bi_line;
  logic bi_done_valid;
  logic [1:0] bi_done_slot;
  logic inj_arm;
  logic inj_double;
  logic [2:0] inj_target;
  logic [7:0] inj_bit0;
  logic [7:0] inj_bit1;
  logic inj_done;
  logic evt_valid;
  logic [3:0] evt_code;
  logic [2:0] evt_array;
  logic [HART_W-1:0] evt_hart;
  logic [PADDR_W-1:0] evt_addr;

  logic itw_req_valid;
  logic [HART_W-1:0] itw_req_hart;
  logic [VPN_W-1:0] itw_req_vpn;
  logic [NUM_HARTS-1:0] itw_cancel;
  logic [HART_W-1:0] pmp_hart;
  logic [BLOCK_ADDR_W-1:0] pmp_block;
  logic [PMP_WORDS-1:0] pmp_ok;

  wire [NUM_HARTS*2-1:0] csr_priv = {NUM_HARTS{PRIV_M}};
  wire [NUM_HARTS-1:0] csr_sv39 = '0;
  wire [NUM_HARTS*ASID_W-1:0] csr_asid = '0;
  wire itlb_fill_valid = 1'b0;
  wire [TE_DATA_W-1:0] itlb_fill_entry = '0;
  wire itw_req_ready = 1'b1;
  wire itw_rsp_valid = 1'b0;
  wire [HART_W-1:0] itw_rsp_hart = '0;

  jc_fe_dut #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dut (.*);

  // ---------------------------------------------------------------------------
  // Random numbers, the same sequence on every simulator

  logic [63:0] rng;

  function automatic logic [63:0] rng_step(logic [63:0] s);
    s = s ^ (s << 13);
    s = s ^ (s >> 7);
    s = s ^ (s << 17);
    return s;
  endfunction

  function int unsigned rnd(int unsigned n);
    rng = rng_step(rng);
    return (n == 0) ? 0 : rng[63:32] % n;
  endfunction

  function bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory image, fault regions and the program

  logic [15:0] mem[MEM_HW];
  logic [15:0] old_mem[MEM_HW];
  bit changed[MEM_HW];

  int slot_kind[MAXS];
  int slot_size[MAXS];
  int slot_tgt[MAXS];
  int slot_callee[MAXS];
  longint slot_addr[MAXS];
  int slot_bias[MAXS];
  int slot_fn[MAXS];
  int slot_ntgt[MAXS];
  longint slot_tgts[MAXS][MAXT];
  int slot_at[longint];
  int n_slots;
  int fn_first[NF + 1];
  int fn_n[NF + 1];
  longint fn_entry[NF + 1];
  longint main_entry;
  localparam int FAULT_N = 6;
  longint err_lines[FAULT_N];
  longint deny_blocks[FAULT_N];
  logic [3:0] deny_mask[FAULT_N];
  int alu_slots[$];

  function automatic bit in_image(longint a);
    return a >= CODE_BASE && a < CODE_BASE + CODE_BYTES;
  endfunction

  function logic [15:0] rd_hw(longint a);
    if (!in_image(a)) return 16'h0000;
    return mem[(a-CODE_BASE)>>1];
  endfunction

  function logic [15:0] rd_old_hw(longint a);
    if (!in_image(a)) return 16'h0000;
    return changed[(a-CODE_BASE)>>1] ? old_mem[(a-CODE_BASE)>>1] : mem[(a-CODE_BASE)>>1];
  endfunction

  function bit is_err_line(longint a);
    for (int i = 0; i < FAULT_N; i++) if ((a >> 6) == err_lines[i]) return 1'b1;
    return 1'b0;
  endfunction

  function bit is_denied(longint a);
    for (int i = 0; i < FAULT_N; i++) begin
      if ((a >> 4) == deny_blocks[i] && deny_mask[i][(a>>2)&3]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [3:0] pmp_word_ok(logic [BLOCK_ADDR_W-1:0] blk);
    logic [3:0] ok;
    ok = 4'hf;
    for (int i = 0; i < FAULT_N; i++) if (longint'(blk) == deny_blocks[i]) ok = ok & ~deny_mask[i];
    return ok;
  endfunction

  assign pmp_ok = pmp_word_ok(pmp_block);

  function void put_hw(longint a, logic [15:0] v);
    mem[(a-CODE_BASE)>>1] = v;
  endfunction

  function void put_insn(longint a, logic [31:0] w, int size);
    put_hw(a, w[15:0]);
    if (size == 4) put_hw(a + 2, w[31:16]);
  endfunction

  // Encoders
  function automatic logic [31:0] enc_addi(int rd, int rs1, int imm);
    return {imm[11:0], rs1[4:0], 3'b000, rd[4:0], 7'b0010011};
  endfunction

  function automatic logic [15:0] enc_caddi(int rd, int imm);
    return {3'b000, imm[5], rd[4:0], imm[4:0], 2'b01};
  endfunction

  function automatic logic [31:0] enc_branch(int f3, int rs1, int rs2, int off);
    logic [12:0] o;
    o = off[12:0];
    return {o[12], o[10:5], rs2[4:0], rs1[4:0], f3[2:0], o[4:1], o[11], 7'b1100011};
  endfunction

  function automatic logic [15:0] enc_cbranch(int nz, int rs1p, int off);
    logic [8:0] o;
    o = off[8:0];
    return {2'b11, nz[0], o[8], o[4:3], rs1p[2:0], o[7:6], o[2:1], o[5], 2'b01};
  endfunction

  function automatic logic [31:0] enc_jal(int rd, int off);
    logic [20:0] o;
    o = off[20:0];
    return {o[20], o[10:1], o[11], o[19:12], rd[4:0], 7'b1101111};
  endfunction

  function automatic logic [15:0] enc_cj(int off);
    logic [11:0] o;
    o = off[11:0];
    return {3'b101, o[11], o[4], o[9:8], o[10], o[6], o[7], o[3:1], o[5], 2'b01};
  endfunction

  function automatic logic [31:0] enc_jalr(int rd, int rs1);
    return {12'd0, rs1[4:0], 3'b000, rd[4:0], 7'b1100111};
  endfunction

  function automatic logic [15:0] enc_cjr(int link, int rs1);
    return {3'b100, link[0], rs1[4:0], 5'd0, 2'b10};
  endfunction

  // Lay out the slots of one function
  function void plan_function(int f, int n, bit is_main);
    int s;
    int r;
    fn_first[f] = n_slots;
    fn_n[f] = n;
    for (int k = 0; k < n; k++) begin
      s = n_slots + k;
      slot_fn[s] = f;
      slot_kind[s] = K_ALU;
      slot_size[s] = chance(50) ? 2 : 4;
      slot_tgt[s] = 0;
      slot_callee[s] = 0;
      slot_bias[s] = 50;
      slot_ntgt[s] = 0;
      if (is_main) begin
        if (k == 2) begin
          slot_kind[s] = K_ICALL;
          slot_size[s] = 4;
        end else if (k == n - 1) begin
          slot_kind[s] = K_J;
          slot_tgt[s]  = 0;
          slot_size[s] = 2;
        end
      end else if (k == 0) begin
        if (f % CHAIN_LEN != CHAIN_LEN - 1 && f + 1 < NF && chance(92)) begin
          slot_kind[s]   = K_CALL;
          slot_callee[s] = f + 1;
          slot_size[s]   = 4;
        end
      end else if (k == n - 1) begin
        slot_kind[s] = K_RET;
      end else begin
        r = rnd(100);
        if (r < 55) begin
          slot_kind[s] = K_ALU;
        end else if (r < 72) begin
          slot_kind[s] = K_BR;
          if (slot_size[s] == 2) begin
            slot_tgt[s] = k - 6 + rnd(13);
          end else begin
            slot_tgt[s] = 1 + rnd(n - 1);
          end
          if (slot_tgt[s] < 1) slot_tgt[s] = 1;
          if (slot_tgt[s] > n - 1) slot_tgt[s] = n - 1;
          if (slot_tgt[s] == k) slot_tgt[s] = k + 1;
          if (slot_tgt[s] < k) begin
            slot_bias[s] = 40 + rnd(30);
          end else begin
            case (rnd(
                3
            ))
              0: slot_bias[s] = 5;
              1: slot_bias[s] = 50;
              default: slot_bias[s] = 95;
            endcase
          end
        end else if (r < 76) begin
          slot_kind[s] = K_J;
          slot_tgt[s]  = k + 1 + rnd(n - 1 - k);
        end else if (r < 80) begin
          slot_kind[s] = K_IJ;
          slot_ntgt[s] = 3;
          for (int t = 0; t < 3; t++) slot_tgts[s][t] = k + 1 + rnd(n - 1 - k);
          if (chance(12)) begin
            slot_ntgt[s] = 4;
            slot_tgts[s][3] = chance(50) ? -1 : -2;
          end
        end else if (r < 82 && f + 1 < NF) begin
          slot_kind[s]   = K_CALL;
          slot_size[s]   = 4;
          slot_callee[s] = f + 1 + rnd((NF - 1 - f) < 6 ? (NF - 1 - f) : 6);
        end else if (r < 83 && f + 1 < NF) begin
          slot_kind[s] = K_ICALL;
          slot_ntgt[s] = 3;
          for (int t = 0; t < 3; t++) begin
            slot_tgts[s][t] = f + 1 + rnd((NF - 1 - f) < 8 ? (NF - 1 - f) : 8);
          end
        end
      end
    end
    n_slots = n_slots + n;
  endfunction

  // Encode one slot at its address
  function void encode_slot(int s);
    longint a;
    longint ta;
    int off;
    int f;
    a   = slot_addr[s];
    f   = slot_fn[s];
    ta  = slot_addr[fn_first[f]+slot_tgt[s]];
    off = int'(ta - a);
    case (slot_kind[s])
      K_ALU: begin
        if (slot_size[s] == 4) put_insn(a, enc_addi(8 + rnd(8), rnd(32), rnd(4096) - 2048), 4);
        else put_insn(a, {16'd0, enc_caddi(8 + rnd(8), 1 + rnd(31))}, 2);
        alu_slots.push_back(s);
      end
      K_BR: begin
        if (slot_size[s] == 2) put_insn(a, {16'd0, enc_cbranch(rnd(2), rnd(8), off)}, 2);
        else begin
          int f3;
          f3 = rnd(6);
          if (f3 >= 2) f3 = f3 + 2;
          put_insn(a, enc_branch(f3, rnd(32), rnd(32), off), 4);
        end
      end
      K_J: begin
        if (slot_size[s] == 2) put_insn(a, {16'd0, enc_cj(off)}, 2);
        else put_insn(a, enc_jal(0, off), 4);
      end
      K_IJ: begin
        if (slot_size[s] == 2) put_insn(a, {16'd0, enc_cjr(0, 6)}, 2);
        else put_insn(a, enc_jalr(0, 6), 4);
      end
      K_CALL: put_insn(a, enc_jal(1, int'(fn_entry[slot_callee[s]] - a)), 4);
      K_ICALL: begin
        if (slot_size[s] == 2) put_insn(a, {16'd0, enc_cjr(1, 7)}, 2);
        else put_insn(a, enc_jalr(1, 7), 4);
      end
      default: begin
        if (slot_size[s] == 2) put_insn(a, {16'd0, 16'h8082}, 2);
        else put_insn(a, 32'h0000_8067, 4);
      end
    endcase
  endfunction

  // Build the image: main loop, then the functions
  task automatic build_program();
    longint a;
    int fi;
    for (int i = 0; i < MEM_HW; i++) begin
      mem[i] = 16'h0001;
      old_mem[i] = 16'h0001;
      changed[i] = 1'b0;
    end
    n_slots = 0;
    plan_function(NF, 6, 1'b1);
    for (int f = 0; f < NF; f++) begin
      plan_function(f, (f % CHAIN_LEN >= 10) ? 16 + rnd(30) : 150 + rnd(200), 1'b0);
    end

    // Addresses, with random padding between functions
    a = CODE_BASE;
    for (int s = 0; s < n_slots; s++) begin
      fi = slot_fn[s];
      if (s == fn_first[fi]) begin
        a = a + 2 * rnd(4);
        fn_entry[fi] = a;
      end
      slot_addr[s] = a;
      slot_at[a] = s;
      a = a + slot_size[s];
    end
    if (a > CODE_BASE + CODE_BYTES)
      $fatal(1, "%s: program does not fit (%0d bytes)", NAME, a - CODE_BASE);
    main_entry = fn_entry[NF];

    // Indirect targets as addresses
    for (int s = 0; s < n_slots; s++) begin
      fi = slot_fn[s];
      if (slot_kind[s] == K_IJ) begin
        for (int t = 0; t < slot_ntgt[s]; t++) begin
          if (slot_tgts[s][t] == -1) slot_tgts[s][t] = IO_TARGET;
          else if (slot_tgts[s][t] == -2) slot_tgts[s][t] = HIGH_TARGET;
          else slot_tgts[s][t] = slot_addr[fn_first[fi]+slot_tgts[s][t]];
        end
      end else if (slot_kind[s] == K_ICALL) begin
        if (fi == NF) begin
          slot_ntgt[s] = 1;
          slot_tgts[s][0] = -3;
        end else begin
          for (int t = 0; t < slot_ntgt[s]; t++) slot_tgts[s][t] = fn_entry[slot_tgts[s][t]];
        end
      end
    end
    for (int s = 0; s < n_slots; s++) encode_slot(s);

    // Bus errors on six lines and PMP denials in six words, early in functions; two lines and
    // four words start in the second half of a 32-bit instruction, which for three of the words
    // began in the same block
    for (int i = 0; i < FAULT_N; i++) begin
      int s;
      int tries;
      tries = 0;
      do begin
        fi = 10 + rnd(NF - 10);
        s  = fn_first[fi] + 1 + rnd(8);
        a  = slot_addr[s];
        tries++;
      end while (tries < 5000 &&
                 (fi % CHAIN_LEN < 4 ||
                  (i < 3 && !(slot_kind[s] == K_ALU && slot_size[s] == 4 && a % 64 == 62))));
      err_lines[i] = (i < 3) ? (a + 2) >> 6 : a >> 6;
      tries = 0;
      do begin
        fi = 10 + rnd(NF - 10);
        s  = fn_first[fi] + 1 + rnd(8);
        a  = slot_addr[s];
        tries++;
      end while (tries < 5000 &&
                 (fi % CHAIN_LEN < 6 || fi % CHAIN_LEN > 15 ||
                  (i < 4 && !(slot_kind[s] == K_ALU && slot_size[s] == 4 && a % 4 == 2)) ||
                  (i < 3 && a % 16 == 14) || (i == 3 && a % 16 != 14)));
      if (i < 4) a = a + 2;
      deny_blocks[i] = a >> 4;
      deny_mask[i]   = 4'b0001 << ((a >> 2) & 3);
    end
  endtask

  // ---------------------------------------------------------------------------
  // True-path model

  typedef struct {
    int unsigned len;
    bit cf;
    int kind;
    bit direct;
    longint target;
    bit link;
    bit ret;
  } dec_t;

  // Decode the control flow of one instruction from its bits
  function automatic dec_t decode_cf(logic [31:0] w, longint pc);
    dec_t d;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [11:0] o12;
    logic [8:0] o9;
    logic [20:0] o21;
    logic [12:0] o13;
    d.len = (w[1:0] == 2'b11) ? 4 : 2;
    d.cf = 1'b0;
    d.kind = 0;
    d.direct = 1'b0;
    d.target = 0;
    d.link = 1'b0;
    d.ret = 1'b0;
    if (d.len == 2) begin
      if (w[1:0] == 2'b01 && w[15:13] == 3'b101) begin
        o12 = {w[12], w[8], w[10:9], w[6], w[7], w[2], w[11], w[5:3], 1'b0};
        d.cf = 1'b1;
        d.kind = BK_JUMP;
        d.direct = 1'b1;
        d.target = pc + longint'(signed'(o12));
      end else if (w[1:0] == 2'b01 && w[15:14] == 2'b11) begin
        o9 = {w[12], w[6:5], w[2], w[11:10], w[4:3], 1'b0};
        d.cf = 1'b1;
        d.kind = BK_COND;
        d.direct = 1'b1;
        d.target = pc + longint'(signed'(o9));
      end else if (w[1:0] == 2'b10 && w[15:13] == 3'b100 && w[6:2] == 5'd0 && w[11:7] != 5'd0) begin
        rs1 = w[11:7];
        d.cf = 1'b1;
        d.link = w[12];
        d.ret = !w[12] && (rs1 == 5'd1 || rs1 == 5'd5);
        d.kind = d.link ? BK_CALL : d.ret ? BK_RET : BK_JUMP;
      end
    end else begin
      rd  = w[11:7];
      rs1 = w[19:15];
      if (w[6:0] == 7'b1101111) begin
        o21 = {w[31], w[19:12], w[20], w[30:21], 1'b0};
        d.cf = 1'b1;
        d.direct = 1'b1;
        d.link = rd == 5'd1 || rd == 5'd5;
        d.kind = d.link ? BK_CALL : BK_JUMP;
        d.target = pc + longint'(signed'(o21));
      end else if (w[6:0] == 7'b1100111 && w[14:12] == 3'b000) begin
        d.cf   = 1'b1;
        d.link = rd == 5'd1 || rd == 5'd5;
        d.ret  = !d.link && (rs1 == 5'd1 || rs1 == 5'd5);
        d.kind = d.link ? BK_CALL : d.ret ? BK_RET : BK_JUMP;
      end else if (w[6:0] == 7'b1100011) begin
        o13 = {w[31], w[7], w[30:25], w[11:8], 1'b0};
        d.cf = 1'b1;
        d.kind = BK_COND;
        d.direct = 1'b1;
        d.target = pc + longint'(signed'(o13));
      end
    end
    return d;
  endfunction

  int mode[NUM_HARTS];
  longint exp_pc[NUM_HARTS];
  longint stack_q[NUM_HARTS][STACK_N];
  int sp[NUM_HARTS];
  bit win_open[NUM_HARTS];
  int next_bpq[NUM_HARTS];
  bit bpq_known[NUM_HARTS];
  int last_check[NUM_HARTS];

  // Pending resolution per hart (at most one, the mispredicted branch)
  bit res_v[NUM_HARTS];
  int res_at[NUM_HARTS];
  int res_bpq[NUM_HARTS];
  bit res_taken[NUM_HARTS];
  int res_kind[NUM_HARTS];
  longint res_pc[NUM_HARTS];
  bit exs_v;
  int exs_hart;

  // Committed branches in order per hart
  typedef struct {
    int bpq;
    bit taken;
    longint target;
    int kind;
    int ready;
    bit wait_res;
  } cm_t;
  cm_t cmq[NUM_HARTS][$];

  // Flush requests
  bit fl_req[NUM_HARTS];
  bit fl_main[NUM_HARTS];
  int fl_at[NUM_HARTS];
  bit fl_smc[NUM_HARTS];

  // Completion tracking and changed code
  bit smc_addr[longint];
  bit fencei_prev;
  bit inj_seen;

  // Statistics
  int cyc;
  int n_checked[NUM_HARTS];
  int n_rvc;
  int n_cross_block;
  int n_cross_line;
  int n_taken;
  int n_calls;
  int n_rets;
  int n_deep_rets;
  int n_ijumps;
  int n_mispredicts;
  int max_depth;
  int n_flt_bus;
  int n_flt_bus_late;
  int n_flt_pmp;
  int n_flt_pmp_late;
  int n_flt_io;
  int n_flt_high;
  int n_misses;
  int n_bus_err_fills;
  int n_bi;
  int n_smc_fencei;
  int n_smc_bi;

  // Back-invalidate storm: the L1I is emptied by a FENCE.I, and every L1I read is then
  // back-invalidated in the cycle after it is taken, so no fill is installed
  localparam int STORM_LEN = 6000;
  localparam int STORM_GAP = 2000;
  int storm_at;
  bit storm_on;
  bit storm_done;
  longint storm_lines[$];
  int n_storm_reads;
  int n_storm_checked[NUM_HARTS];
  int n_smc_new_seen;
  int n_inj[2];
  int n_evt[2];
  int n_flushes;
  int n_resets;
  int n_yield_cycles;
  int n_stop_cycles;
  int n_wfi_cycles;
  int wfi_left[NUM_HARTS];
  logic [NUM_HARTS-1:0] stop_prev;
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

  // Merge flush requests of one hart
  function void request_flush(int h, bit to_main, int delay, bit smc);
    if (!fl_req[h] || cyc + delay < fl_at[h]) fl_at[h] = cyc + delay;
    fl_main[h] = (fl_req[h] && fl_main[h]) || to_main;
    fl_smc[h]  = (fl_req[h] && fl_smc[h]) || smc;
    fl_req[h]  = 1'b1;
  endfunction

  // Choose the true outcome of a control-flow instruction
  function longint true_next(int h, longint pc, dec_t d, output bit taken);
    int s;
    longint t;
    taken = 1'b1;
    s = slot_at.exists(pc) ? slot_at[pc] : -1;
    if (d.kind == BK_COND) begin
      taken = (s >= 0) ? (rnd(100) < slot_bias[s]) : chance(50);
      return taken ? d.target : pc + d.len;
    end
    if (d.direct) t = d.target;
    else if (d.ret) begin
      if (sp[h] == 0) begin
        fail($sformatf("hart %0d return with an empty call stack at %h", h, pc));
        t = main_entry;
      end else begin
        if (sp[h] > 16) n_deep_rets++;
        sp[h]--;
        t = stack_q[h][sp[h]];
      end
    end else begin
      if (s < 0 || slot_ntgt[s] == 0) begin
        fail($sformatf("hart %0d indirect jump without targets at %h", h, pc));
        t = main_entry;
      end else if (slot_tgts[s][0] == -3) begin
        t = fn_entry[rnd(NF)];
      end else begin
        t = slot_tgts[s][rnd(slot_ntgt[s])];
        // Take either fault target, so that both kinds are reached wherever the faulting slots lie
        if (t == IO_TARGET || t == HIGH_TARGET) t = chance(50) ? IO_TARGET : HIGH_TARGET;
      end
      n_ijumps++;
    end
    if (d.link) begin
      if (sp[h] < STACK_N) begin
        stack_q[h][sp[h]] = pc + d.len;
        sp[h]++;
      end
      if (sp[h] > max_depth) max_depth = sp[h];
      n_calls++;
    end
    if (d.ret) n_rets++;
    return t;
  endfunction

  // Check one delivered instruction of a hart on its true path
  task automatic check_uop(int h, logic [DU_W-1:0] u);
    longint pc;
    logic [15:0] h0;
    logic [15:0] h1;
    logic [15:0] o0;
    logic [15:0] o1;
    logic [31:0] bits;
    logic [31:0] old_bits;
    logic [31:0] got;
    bit fault;
    int toff;
    dec_t d;
    longint nxt;
    longint pred_next;
    bit taken;
    cm_t e;

    pc = exp_pc[h];
    last_check[h] = cyc;
    n_checked[h]++;
    if (storm_on) n_storm_checked[h]++;
    check(longint'(u[DU_PC_LSB+:PC_W]) == pc, $sformatf(
          "hart %0d PC %h, expected %h", h, u[DU_PC_LSB+:PC_W], pc));

    // Expected fault
    fault = 1'b0;
    toff = 0;
    h0 = rd_hw(pc);
    h1 = rd_hw(pc + 2);
    if (pc[40]) begin
      fault = 1'b1;
      n_flt_high++;
    end else if (pc < CODE_BASE) begin
      fault = 1'b1;
      n_flt_io++;
    end else if (is_err_line(pc) || is_denied(pc)) begin
      fault = 1'b1;
      if (is_err_line(pc)) n_flt_bus++;
      else n_flt_pmp++;
    end else if (h0[1:0] == 2'b11 && (is_err_line(pc + 2) || is_denied(pc + 2))) begin
      fault = 1'b1;
      toff  = 2;
      if (is_err_line(pc + 2)) n_flt_bus_late++;
      else n_flt_pmp_late++;
    end

    got = u[DU_INSN_LSB+:INSN_W];
    if (fault) begin
      check(u[DU_EXC_BIT] && u[DU_CAUSE_LSB+:CAUSE_W] == CAUSE_INSN_ACCESS, $sformatf(
            "hart %0d at %h: expected an instruction access fault, exc %0d cause %0d",
            h,
            pc,
            u[DU_EXC_BIT],
            u[DU_CAUSE_LSB+:CAUSE_W]
            ));
      check(
          got == toff && !u[DU_RVC_BIT], $sformatf(
          "hart %0d at %h: fault offset %0d rvc %0d, expected %0d", h, pc, got, u[DU_RVC_BIT], toff
          ));
      // Take the trap and resume after the current function, or in the main loop
      mode[h] = M_FAULT;
      if (sp[h] > 0) begin
        sp[h]--;
        exp_pc[h] = stack_q[h][sp[h]];
      end else begin
        exp_pc[h] = main_entry;
      end
      request_flush(h, 1'b0, 1 + rnd(8), 1'b0);
      return;
    end

    // Expected bits, the old or new version while a change is being published
    bits = (h0[1:0] == 2'b11) ? {h1, h0} : {16'd0, h0};
    o0 = rd_old_hw(pc);
    o1 = rd_old_hw(pc + 2);
    old_bits = (o0[1:0] == 2'b11) ? {o1, o0} : {16'd0, o0};
    check(!u[DU_EXC_BIT], $sformatf(
          "hart %0d at %h: unexpected fault cause %0d", h, pc, u[DU_CAUSE_LSB+:CAUSE_W]));
    check(u[DU_RVC_BIT] == (h0[1:0] != 2'b11), $sformatf(
          "hart %0d at %h: rvc flag %0d", h, pc, u[DU_RVC_BIT]));
    if (win_open[h] && got == old_bits && old_bits != bits) begin
      checks++;
    end else begin
      check(got == bits, $sformatf("hart %0d at %h: bits %h, expected %h", h, pc, got, bits));
      if (!win_open[h] && smc_addr.exists(pc)) n_smc_new_seen++;
    end
    if (h0[1:0] != 2'b11) n_rvc++;
    if (h0[1:0] == 2'b11 && pc[3:0] == 4'he) n_cross_block++;
    if (h0[1:0] == 2'b11 && pc[5:0] == 6'h3e) n_cross_line++;

    // True next address and the prediction
    d = decode_cf(bits, pc);
    pred_next = u[DU_PRED_TAKEN_BIT] ? longint'(u[DU_PRED_TARGET_LSB+:PC_W]) : pc + d.len;
    if (!d.cf) begin
      check(!u[DU_PRED_TAKEN_BIT], $sformatf(
            "hart %0d at %h: plain instruction predicted taken", h, pc));
      exp_pc[h] = pc + d.len;
      return;
    end
    nxt = true_next(h, pc, d, taken);
    if (taken) n_taken++;

    // Queue indices run on from the last branch
    if (bpq_known[h]) begin
      check(u[DU_BPQ_LSB+:BPQ_IDX_W] == next_bpq[h][BPQ_IDX_W-1:0], $sformatf(
            "hart %0d at %h: queue index %0d, expected %0d",
            h,
            pc,
            u[DU_BPQ_LSB+:BPQ_IDX_W],
            next_bpq[h]
            ));
    end
    next_bpq[h] = (u[DU_BPQ_LSB+:BPQ_IDX_W] + 1) % 64;
    bpq_known[h] = 1'b1;

    e.bpq = u[DU_BPQ_LSB+:BPQ_IDX_W];
    e.taken = taken;
    e.target = (d.kind == BK_COND) ? d.target : nxt;
    e.kind = d.kind;
    e.ready = cyc + 2;
    e.wait_res = 1'b0;
    if (pred_next != nxt) begin
      n_mispredicts++;
      e.wait_res = 1'b1;
      mode[h] = M_WRONG;
      res_v[h] = 1'b1;
      res_at[h] = cyc + 2 + rnd(5);
      res_bpq[h] = e.bpq;
      res_taken[h] = taken;
      res_kind[h] = d.kind;
      res_pc[h] = nxt;
    end
    cmq[h].push_back(e);
    exp_pc[h] = nxt;
  endtask

  // Turn a 64-bit address into a PC as the branch unit does
  function automatic logic [PC_W-1:0] to_pc(longint a);
    if (a[63:40] == {24{a[40]}}) return a[PC_W-1:0];
    return {2'b10, a[38:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // L1I miss responder

  typedef struct {
    int hart;
    longint line;
    logic [127:0] data[4];
    bit err;
    int err_from;
    int start;
    int next_beat;
  } rd_t;
  rd_t rdq[$];
  int outstanding[NUM_HARTS];

  // BI slots and the error injection
  bit bi_busy[4];
  int bi_sent_at[4];
  int bi_pending;
  int inj_state;
  int inj_at;

  // Publication of changed code: 0 idle, 1 FENCE.I sent, 2 back-invalidates, 3 flushing
  int smc_state;
  int smc_kind;
  int smc_next_at;
  longint smc_lines[$];
  int smc_flushed;

  function void smc_modify();
    longint base;
    int picked;
    int s;
    longint a;
    logic [31:0] w;
    base = exp_pc[rnd(NUM_HARTS)];
    smc_lines.delete();
    smc_addr.delete();
    picked = 0;
    for (int k = 0; k < 200 && picked < 8; k++) begin
      s = alu_slots[rnd(alu_slots.size())];
      a = slot_addr[s];
      if (k < 190 && (a < base || a > base + 96)) continue;
      if (!changed[(a-CODE_BASE)>>1]) begin
        old_mem[(a-CODE_BASE)>>1]   = mem[(a-CODE_BASE)>>1];
        old_mem[(a-CODE_BASE+2)>>1] = mem[(a-CODE_BASE+2)>>1];
      end
      changed[(a-CODE_BASE)>>1]   = 1'b1;
      changed[(a-CODE_BASE+2)>>1] = 1'b1;
      if (slot_size[s] == 4) w = enc_addi(8 + rnd(8), rnd(32), rnd(4096) - 2048);
      else w = {16'd0, enc_caddi(8 + rnd(8), 1 + rnd(31))};
      put_insn(a, w, slot_size[s]);
      smc_addr[a] = 1'b1;
      smc_lines.push_back(a >> 6);
      if (slot_size[s] == 4) smc_lines.push_back((a + 2) >> 6);
      picked++;
    end
    for (int h = 0; h < NUM_HARTS; h++) win_open[h] = 1'b1;
  endfunction

  function void smc_close();
    for (int i = 0; i < MEM_HW; i++) changed[i] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset, one cycle of stimulus and the checks

  task automatic model_reset();
    wfi_stop = '0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      wfi_left[h] = 0;
      mode[h] = M_TRUE;
      exp_pc[h] = main_entry;
      sp[h] = 0;
      win_open[h] = 1'b0;
      bpq_known[h] = 1'b0;
      res_v[h] = 1'b0;
      cmq[h].delete();
      fl_req[h] = 1'b0;
      fl_smc[h] = 1'b0;
      fl_main[h] = 1'b0;
      outstanding[h] = 0;
      last_check[h] = cyc;
    end
    exs_v = 1'b0;
    fencei_prev = 1'b0;
    rdq.delete();
    for (int i = 0; i < 4; i++) bi_busy[i] = 1'b0;
    bi_pending = 0;
    inj_state = 0;
    inj_seen = 1'b0;
    inj_at = cyc + 500;
    smc_state = 0;
    smc_close();
    smc_next_at = cyc + 2000;
  endtask

  task automatic drive_idle();
    brk_valid = 1'b0;
    brk_mispredict = 1'b0;
    rs_hart = '0;
    rs_pc = '0;
    rs_bpq = '0;
    rs_taken = 1'b0;
    rs_kind = '0;
    ex_valid = 1'b0;
    ex_hart = '0;
    ex_bpq = '0;
    flush_valid = 1'b0;
    flush_hart = '0;
    flush_pc = '0;
    fencei_req = 1'b0;
    cm_valid = 1'b0;
    cm_hart = '0;
    cm_bpq = '0;
    cm_taken = 1'b0;
    cm_target = '0;
    cm_kind = '0;
    pop_hart = '0;
    pop_count = '0;
    rd_req_ready = 1'b0;
    fill_valid = 1'b0;
    fill_hart = '0;
    fill_beat = '0;
    fill_last = 1'b0;
    fill_data = '0;
    fill_err = 1'b0;
    bi_valid = 1'b0;
    bi_slot = '0;
    bi_line = '0;
  endtask

  int reset_at;
  int reset_len;

  task automatic cycle_step();
    int  fh;
    int  ph;
    int  nvalid;
    int  cnt;
    bit  killed [NUM_HARTS];
    int  ch;
    int  pick;
    rd_t r;
    cm_t e;

    drive_idle();
    for (int h = 0; h < NUM_HARTS; h++) killed[h] = 1'b0;

    // Check that no hart was fetched while its fetch was stopped
    if (u_dut.bp_f1_valid && stop_prev[u_dut.bp_f1_hart])
      fail($sformatf("hart %0d fetched in the cycle after its fetch stop", u_dut.bp_f1_hart));

    // Completions seen at this cycle
    if (bi_done_valid) begin
      check(bi_busy[bi_done_slot] && cyc - bi_sent_at[bi_done_slot] == 1, $sformatf(
            "back-invalidate completion for slot %0d not one cycle after its request", bi_done_slot
            ));
      bi_busy[bi_done_slot] = 1'b0;
      bi_pending--;
    end
    for (int i = 0; i < 4; i++) begin
      if (bi_busy[i] && cyc - bi_sent_at[i] > 1) begin
        fail($sformatf("back-invalidate slot %0d never completed", i));
        bi_busy[i] = 1'b0;
        bi_pending--;
      end
    end
    if (evt_valid) begin
      check(evt_code == 4'd2 && (evt_array == 3'd0 || evt_array == 3'd1) && evt_hart < NUM_HARTS,
            $sformatf("unexpected error event code %0d array %0d", evt_code, evt_array));
      if (evt_array <= 1) n_evt[evt_array]++;
    end
    check(!itw_req_valid, "ITLB miss request in bare mode");

    // Flush: fault recovery, publication of changed code or a random refetch
    fh = -1;
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (fh < 0 && fl_req[h] && fl_at[h] <= cyc) fh = h;
    end
    if (fh < 0 && chance(1) && chance(20)) fh = rnd(NUM_HARTS);
    if (fh >= 0) begin
      flush_valid = 1'b1;
      flush_hart  = fh[HART_W-1:0];
      if (fl_req[fh] && fl_main[fh]) begin
        exp_pc[fh] = main_entry;
        sp[fh] = 0;
      end
      flush_pc  = exp_pc[fh][PC_W-1:0];
      mode[fh]  = M_TRUE;
      res_v[fh] = 1'b0;
      if (exs_v && exs_hart == fh) exs_v = 1'b0;
      cmq[fh].delete();
      bpq_known[fh] = 1'b0;
      if (fl_req[fh] && fl_smc[fh]) begin
        win_open[fh] = 1'b0;
        smc_flushed++;
      end
      fl_req[fh]  = 1'b0;
      fl_smc[fh]  = 1'b0;
      fl_main[fh] = 1'b0;
      killed[fh]  = 1'b1;
      n_flushes++;

      // Stop the hart's fetch from the flush on, as a WFI flush does until the wake
      if (chance(25)) begin
        wfi_stop[fh]  = 1'b1;
        wfi_left[fh] = 4 + rnd(120);
      end
    end

    // Resolution: the branch that was in EX last cycle
    if (exs_v) begin
      brk_valid = 1'b1;
      brk_mispredict = 1'b1;
      rs_hart = exs_hart[HART_W-1:0];
      rs_pc = to_pc(res_pc[exs_hart]);
      rs_bpq = res_bpq[exs_hart][BPQ_IDX_W-1:0];
      rs_taken = res_taken[exs_hart];
      rs_kind = res_kind[exs_hart][1:0];
      killed[exs_hart] = 1'b1;
      mode[exs_hart] = M_TRUE;
      res_v[exs_hart] = 1'b0;
      next_bpq[exs_hart] = (res_bpq[exs_hart] + 1) % 64;
      bpq_known[exs_hart] = 1'b1;
      for (int i = 0; i < cmq[exs_hart].size(); i++) cmq[exs_hart][i].wait_res = 1'b0;
      exs_v = 1'b0;
    end

    // Next branch into EX
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (!exs_v && res_v[h] && res_at[h] <= cyc && !killed[h]) begin
        ex_valid = 1'b1;
        ex_hart = h[HART_W-1:0];
        ex_bpq = res_bpq[h][BPQ_IDX_W-1:0];
        exs_v = 1'b1;
        exs_hart = h;
      end
    end

    // Rename pops
    ph = rnd(NUM_HARTS);
    nvalid = 0;
    for (int s = 0; s < DECODE_W; s++) if (iq_valid[ph*DECODE_W+s]) nvalid++;
    if (nvalid > 0 && !chance(8)) begin
      cnt = chance(70) ? nvalid : rnd(nvalid + 1);
      pop_hart = ph[HART_W-1:0];
      pop_count = cnt[2:0];
      if (!killed[ph]) begin
        for (int s = 0; s < cnt; s++) begin
          if (mode[ph] == M_TRUE) check_uop(ph, iq_uop[(ph*DECODE_W+s)*DU_W+:DU_W]);
        end
      end
    end

    // Commit one branch
    ch = rnd(NUM_HARTS);
    for (int k = 0; k < NUM_HARTS; k++) begin
      int h;
      h = (ch + k) % NUM_HARTS;
      if (!cm_valid && !killed[h] && cmq[h].size() > 0 && chance(70)) begin
        e = cmq[h][0];
        if (!e.wait_res && e.ready <= cyc) begin
          cm_valid = 1'b1;
          cm_hart = h[HART_W-1:0];
          cm_bpq = e.bpq[BPQ_IDX_W-1:0];
          cm_taken = e.taken;
          cm_target = to_pc(e.target);
          cm_kind = e.kind[1:0];
          void'(cmq[h].pop_front());
        end
      end
    end

    // Responder: take requests, return beats with random latency
    rd_req_ready = chance(75);
    if (rd_req_valid && rd_req_ready) begin
      r.hart = rd_req_hart;
      r.line = longint'(rd_req_line);
      for (int b = 0; b < 4; b++) begin
        for (int k = 0; k < 8; k++) r.data[b][16*k+:16] = rd_hw((r.line << 6) + 16 * b + 2 * k);
      end
      r.err = is_err_line(r.line << 6);
      r.err_from = rnd(4);
      r.start = cyc + 2 + rnd(30);
      r.next_beat = 0;
      outstanding[r.hart]++;
      check(outstanding[r.hart] == 1, $sformatf("hart %0d has two L1I reads outstanding", r.hart));
      check(r.line >= (64'h8000_0000 >> 6), $sformatf("L1I read of I/O line %h", r.line));
      rdq.push_back(r);
      n_misses++;
      if (storm_on) begin
        storm_lines.push_back(r.line);
        n_storm_reads++;
      end
      if (r.err) n_bus_err_fills++;
    end
    pick = -1;
    for (int i = 0; i < rdq.size(); i++) begin
      if (pick < 0 && fill_ready && rdq[i].start <= cyc && chance(80)) pick = i;
    end
    if (pick >= 0) begin
      fill_valid = 1'b1;
      fill_hart  = rdq[pick].hart[HART_W-1:0];
      fill_beat  = rdq[pick].next_beat[1:0];
      fill_last  = rdq[pick].next_beat == 3;
      fill_data  = rdq[pick].data[rdq[pick].next_beat];
      fill_err   = rdq[pick].err && rdq[pick].next_beat >= rdq[pick].err_from;
      rdq[pick].next_beat++;
      if (rdq[pick].next_beat == 4) begin
        outstanding[rdq[pick].hart]--;
        rdq.delete(pick);
      end
    end

    // Publication of changed code
    case (smc_state)
      0: begin
        if (cyc >= smc_next_at && bi_pending == 0 && !storm_on && !(cyc >= storm_at && !storm_done)) begin
          smc_modify();
          smc_kind = rnd(2);
          if (smc_kind == 0) begin
            fencei_req = 1'b1;
            smc_state  = 1;
            n_smc_fencei++;
          end else begin
            smc_state = 2;
            n_smc_bi++;
          end
        end
      end
      1: begin
        for (int h = 0; h < NUM_HARTS; h++) request_flush(h, 1'b0, h, 1'b1);
        smc_flushed = 0;
        smc_state   = 3;
      end
      2: begin
        if (smc_lines.size() == 0 && bi_pending == 0) begin
          for (int h = 0; h < NUM_HARTS; h++) request_flush(h, 1'b0, h, 1'b1);
          smc_flushed = 0;
          smc_state   = 3;
        end
      end
      default: begin
        if (smc_flushed >= NUM_HARTS) begin
          smc_close();
          smc_state   = 0;
          smc_next_at = cyc + 1500 + rnd(2000);
        end
      end
    endcase
    // Storm: start with a FENCE.I and a flush of every hart once no code change is open
    if (!storm_on && !storm_done && cyc >= storm_at && smc_state == 0 && bi_pending == 0 &&
        !fencei_req) begin
      storm_on = 1'b1;
      storm_at = cyc;
      fencei_req = 1'b1;
      for (int h = 0; h < NUM_HARTS; h++) begin
        request_flush(h, 1'b0, 1 + h, 1'b0);
        last_check[h] = cyc;
      end
      $display("%s: back-invalidate storm from cycle %0d", NAME, cyc);
    end else if (storm_on && cyc >= storm_at + STORM_LEN) begin
      storm_on = 1'b0;
      storm_done = 1'b1;
      storm_lines.delete();
      $display("%s: back-invalidate storm ended at cycle %0d: %0d reads, %0d instructions checked",
               NAME, cyc, n_storm_reads, n_storm_checked[0] + (NUM_HARTS > 1 ? n_storm_checked[NUM_HARTS-1] : 0));
    end
    check(fencei_done == fencei_prev, "FENCE.I completion not exactly one cycle after its request");
    fencei_prev = fencei_req;

    if (storm_on) begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (cyc - last_check[h] > STORM_GAP) begin
          fail($sformatf("hart %0d delivered nothing for %0d cycles while every L1I read was back-invalidated",
                         h, STORM_GAP));
          last_check[h] = cyc;
        end
      end
    end

    // Back-invalidates: every read of the storm, the lines of changed code, or random code lines
    if (storm_on) begin
      if (!bi_busy[cyc%4] && storm_lines.size() > 0) begin
        bi_valid = 1'b1;
        bi_slot  = cyc % 4;
        bi_line  = storm_lines.pop_front();
        bi_busy[cyc%4] = 1'b1;
        bi_sent_at[cyc%4] = cyc;
        bi_pending++;
        n_bi++;
      end
    end else if (!bi_busy[cyc%4] && (smc_state == 2 ? smc_lines.size() > 0 : chance(1))) begin
      bi_valid = 1'b1;
      bi_slot  = cyc % 4;
      if (smc_state == 2) begin
        bi_line = smc_lines.pop_front();
      end else if (rdq.size() > 0 && chance(50)) begin
        bi_line = rdq[rnd(rdq.size())].line;
      end else begin
        bi_line = (exp_pc[rnd(NUM_HARTS)] >> 6) + rnd(3);
      end
      bi_busy[cyc%4] = 1'b1;
      bi_sent_at[cyc%4] = cyc;
      bi_pending++;
      n_bi++;
    end

    // Error injection: arm, wait for the flip, disarm
    case (inj_state)
      0: begin
        if (cyc >= inj_at) begin
          inj_arm = 1'b1;
          inj_target = (n_inj[0] <= n_inj[1]) ? 3'd0 : 3'd1;
          if (inj_target == 3'd0) begin
            inj_double = 1'b0;
            inj_bit0   = rnd(28);
            inj_bit1   = 8'd0;
          end else begin
            inj_double = chance(30);
            inj_bit0   = rnd(32);
            inj_bit1   = 32 + rnd(96);
          end
          inj_state = 1;
        end
      end
      default: begin
        if (inj_seen) begin
          inj_seen = 1'b0;
          n_inj[inj_target]++;
          inj_arm = 1'b0;
          inj_state = 0;
          inj_at = cyc + 800 + rnd(1500);
        end
      end
    endcase

    // SMT policy inputs
    if (chance(2)) begin
      ra_active = NUM_HARTS'(rnd(1 << NUM_HARTS));
      smt_ra_yield = 1 + rnd(3);
    end
    if (ra_fetch_stop != 0) begin
      if (chance(20)) ra_fetch_stop = '0;
    end else if (chance(1)) begin
      ra_fetch_stop = NUM_HARTS'(1 << rnd(NUM_HARTS));
    end
    for (int h = 0; h < NUM_HARTS; h++) be_icount[h*7+:7] = 7'(rnd(60));
    if (ra_active != 0) n_yield_cycles++;
    if (ra_fetch_stop != 0) n_stop_cycles++;

    // End each WFI fetch stop after its hold
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (wfi_stop[h]) begin
        n_wfi_cycles++;
        if (wfi_left[h] == 0) wfi_stop[h] = 1'b0;
        else wfi_left[h]--;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence

  initial begin
    rng = 64'h9E37_79B9_7F4A_7C15 ^ 64'(SEED);
    done = 1'b0;
    passed = 0;
    failed = 0;
    cyc = 0;
    errors = 0;
    checks = 0;
    n_resets = 0;
    n_rvc = 0;
    n_cross_block = 0;
    n_cross_line = 0;
    n_taken = 0;
    n_calls = 0;
    n_rets = 0;
    n_deep_rets = 0;
    n_ijumps = 0;
    n_mispredicts = 0;
    max_depth = 0;
    n_flt_bus = 0;
    n_flt_bus_late = 0;
    n_flt_pmp = 0;
    n_flt_pmp_late = 0;
    n_flt_io = 0;
    n_flt_high = 0;
    n_misses = 0;
    n_bus_err_fills = 0;
    n_bi = 0;
    n_smc_fencei = 0;
    n_smc_new_seen = 0;
    n_smc_bi = 0;
    storm_at = RUN_CYCLES * 4 / 5;
    storm_on = 1'b0;
    storm_done = 1'b0;
    n_storm_reads = 0;
    for (int h = 0; h < NUM_HARTS; h++) n_storm_checked[h] = 0;
    n_flushes = 0;
    n_yield_cycles = 0;
    n_stop_cycles = 0;
    n_wfi_cycles = 0;
    smc_flushed = 0;
    n_inj[0] = 0;
    n_inj[1] = 0;
    n_evt[0] = 0;
    n_evt[1] = 0;
    build_program();
    for (int h = 0; h < NUM_HARTS; h++) begin
      boot_pc[h*PC_W+:PC_W] = main_entry[PC_W-1:0];
      n_checked[h] = 0;
    end
    ra_active = '0;
    ra_fetch_stop = '0;
    stop_prev = '0;
    smt_ra_yield = 4'd2;
    be_icount = '0;
    inj_arm = 1'b0;
    inj_double = 1'b0;
    inj_target = 3'd0;
    inj_bit0 = '0;
    inj_bit1 = '0;
    drive_idle();
    $display("%s: %0d functions, %0d slots, %0d bytes of code", NAME, NF, n_slots,
             slot_addr[n_slots-1] - CODE_BASE);
    rst_n = 1'b0;
    model_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    reset_at = RUN_CYCLES * 3 / 5;
    reset_len = 0;

    for (cyc = 0; cyc < RUN_CYCLES; cyc++) begin
      @(negedge clk);
      if (cyc == reset_at) begin
        rst_n = 1'b0;
        reset_len = 3;
        n_resets++;
        drive_idle();
        inj_arm = 1'b0;
        $display("%s: reset in mid-traffic at cycle %0d", NAME, cyc);
      end else if (reset_len > 0) begin
        reset_len--;
        drive_idle();
        if (reset_len == 0) begin
          model_reset();
          rst_n = 1'b1;
        end
      end else begin
        cycle_step();
        #1;
        if (inj_arm && inj_done) inj_seen = 1'b1;
        for (int h = 0; h < NUM_HARTS; h++) begin
          if (cyc - last_check[h] > 20000) begin
            fail($sformatf("hart %0d delivered nothing for 20000 cycles", h));
            last_check[h] = cyc;
          end
        end
      end
      stop_prev = ra_fetch_stop | wfi_stop;
      if (cyc % 10000 == 0 && cyc > 0) begin
        $display("%s: cycle %0d, checked %0d instructions, %0d errors", NAME, cyc,
                 n_checked[0] + (NUM_HARTS > 1 ? n_checked[NUM_HARTS-1] : 0), errors);
      end
    end

    // Leave the design idle in reset while the other environment runs
    @(negedge clk);
    drive_idle();
    inj_arm = 1'b0;
    rst_n   = 1'b0;

    // Coverage of the cases the test must reach
    check(n_checked[0] > 5000 && n_checked[NUM_HARTS-1] > 5000, "too few instructions checked");
    check(n_rvc > 1000, "too few compressed instructions");
    check(n_cross_block > 50, "too few instructions across fetch blocks");
    check(n_cross_line > 10, "too few instructions across lines");
    check(max_depth > 16 && n_deep_rets > 10, $sformatf(
          "call depth reached only %0d, %0d returns deeper than 16", max_depth, n_deep_rets));
    check(n_ijumps > 50 && n_mispredicts > 50, "too few indirect jumps or mispredicts");
    // Faults on both halves are counted over both environments by the testbench top
    check(n_flt_io > 0 && n_flt_high > 0, "no I/O or high-address fetch fault reached");
    check(storm_done && n_storm_reads > 100, "back-invalidate storm not run");
    for (int h = 0; h < NUM_HARTS; h++)
      check(n_storm_checked[h] > 200, $sformatf(
            "hart %0d checked only %0d instructions in the back-invalidate storm", h, n_storm_checked[h]));
    check(n_misses > 100 && n_bi > 10, "too few misses or back-invalidates");
    check(n_smc_fencei > 0 && n_smc_bi > 0 && n_smc_new_seen > 0,
          "changed code was not published both ways and fetched");
    check(n_inj[0] > 0 && n_inj[1] > 0 && n_evt[0] > 0 && n_evt[1] > 0,
          "injections did not produce parity events of both arrays");

    $display("%s: checked %0d instructions (per hart %0d, %0d), %0d compressed", NAME,
             n_checked[0] + (NUM_HARTS > 1 ? n_checked[NUM_HARTS-1] : 0), n_checked[0],
             NUM_HARTS > 1 ? n_checked[NUM_HARTS-1] : 0, n_rvc);
    $display(
        "%s: %0d across blocks, %0d across lines, %0d taken, %0d calls, %0d returns (%0d deeper than 16), depth %0d",
        NAME, n_cross_block, n_cross_line, n_taken, n_calls, n_rets, n_deep_rets, max_depth);
    $display(
        "%s: %0d indirect, %0d mispredicts, %0d flushes, %0d misses, %0d failed fills, %0d BIs",
        NAME, n_ijumps, n_mispredicts, n_flushes, n_misses, n_bus_err_fills, n_bi);
    $display("%s: faults bus %0d (second half %0d), PMP %0d (second half %0d), I/O %0d, high %0d",
             NAME, n_flt_bus, n_flt_bus_late, n_flt_pmp, n_flt_pmp_late, n_flt_io, n_flt_high);
    $display(
        "%s: code changes FENCE.I %0d, BI %0d, new bits seen %0d; injections %0d/%0d, events %0d/%0d",
        NAME, n_smc_fencei, n_smc_bi, n_smc_new_seen, n_inj[0], n_inj[1], n_evt[0], n_evt[1]);
    $display("%s: runahead cycles %0d, fetch stop cycles %0d, WFI stop cycles %0d, resets %0d", NAME,
             n_yield_cycles, n_stop_cycles, n_wfi_cycles, n_resets);
    check(n_wfi_cycles > 0, "no WFI fetch stop was exercised");
    passed = checks - errors;
    failed = errors;
    done   = 1'b1;
  end

endmodule
