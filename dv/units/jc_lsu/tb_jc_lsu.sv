// Load/store unit testbench, written by the unit's designer

`timescale 1ns / 1ps

module tb_jc_lsu #(
    parameter int NUM_HARTS = 2,
    parameter int CYCLES = 12000
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam int NH = NUM_HARTS;
  localparam int DU_W_TB = DU_W;

  // Kinds of program entries
  localparam int K_LD = 0, K_ST = 1, K_AMO = 2, K_BR = 3, K_NOP = 4;
  // AMO operation codes of the shared micro-op layout
  localparam int A_LR = 0, A_SC = 1, A_SWAP = 2, A_ADD = 3, A_XOR = 4, A_AND = 5, A_OR = 6,
      A_MIN = 7, A_MAX = 8, A_MINU = 9, A_MAXU = 10;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // ---------------------------------------------------------------- DUT ports
  logic brk_valid_i, brk_mispredict_i;
  logic [3:0] brk_tag_i;
  logic flush_valid_i;
  logic [0:0] flush_hart_i;
  logic [NH-1:0] ra_active_i, ra_enter_i, ra_exit_i;
  // No period here ends on a failed blocking fill; the top-level tests drive that case
  wire [NH-1:0] ra_blk_err_i = '0;
  logic [3:0] ds_valid_i;
  logic [0:0] ds_hart_i;
  logic [4:0] ds_rob_row_i;
  logic [4*DU_W_TB-1:0] ds_uop_i;
  logic [4*16-1:0] ds_mask_i;
  logic [3:0] ds_pdst_we_i;
  logic [4*8-1:0] ds_pdst_i;
  logic [3:0] ds_lq_i, ds_sq_i;
  logic [4*5-1:0] ds_lq_idx_i, ds_sq_idx_i;
  logic [2:0] lq_free_cnt_o, sq_free_cnt_o;
  logic [4*5-1:0] lq_free_idx_o, sq_free_idx_o;
  logic [NH*6-1:0] lq_used_o, sq_used_o;
  logic p4_valid_i, p4_src_inv_i;
  logic [0:0] p4_hart_i;
  logic [6:0] p4_rob_id_i;
  logic [15:0] p4_br_mask_i;
  logic [4:0] p4_lq_idx_i;
  logic [63:0] p4_rs1_i;
  logic [31:0] p4_imm_i;
  logic p5_valid_i, p5_src_inv_i;
  logic [1:0] p5_kind_i;
  logic [0:0] p5_hart_i;
  logic [6:0] p5_rob_id_i;
  logic [15:0] p5_br_mask_i;
  logic [4:0] p5_lq_idx_i, p5_sq_idx_i;
  logic [63:0] p5_rs1_i, p5_rs2_i;
  logic [31:0] p5_imm_i;
  logic [1:0] slot_req_o, ld_cancel_o, wb_valid_o, wb_fp_o, wb_inv_o;
  logic [ 2*8-1:0] wb_prd_o;
  logic [2*64-1:0] wb_data_o;
  logic [1:0] dtlb_valid_o, dtlb_store_o;
  logic [1:0] dtlb_hart_o;
  logic [2*29-1:0] dtlb_vpage_o;
  logic [2*41-1:0] dtlb_addr_o;
  logic [2*2-1:0] dtlb_size_o;
  logic [2*7-1:0] dtlb_rob_id_o;
  logic [2*16-1:0] dtlb_br_mask_o;
  logic [2*2-1:0] dtlb_status_i;
  logic [2*6-1:0] dtlb_cause_i;
  logic [2*40-1:0] dtlb_paddr_i;
  logic dans_valid_i;
  logic [0:0] dans_hart_i;
  logic [6:0] dans_rob_id_i;
  logic [1:0] dans_kind_i;
  logic [5:0] dans_cause_i;
  logic [33:0] dans_line_i;
  logic [1:0] dc_tg_valid_o, dc_tg_unsigned_o, dc_tg_ra_o, dc_da_fwd_stall_o;
  logic [1:0] dc_tg_hart_o;
  logic [2*7-1:0] dc_tg_rob_id_o;
  logic [2*16-1:0] dc_tg_br_mask_o;
  logic [2*5-1:0] dc_tg_lq_idx_o;
  logic [2*40-1:0] dc_tg_paddr_o;
  logic [2*2-1:0] dc_tg_size_o;
  logic [2*8-1:0] dc_da_fwd_mask_o;
  logic [2*64-1:0] dc_da_fwd_data_o;
  logic [1:0] dc_res_valid_i, dc_lw_ok_i, dc_lw_hit_i;
  logic [2*3-1:0] dc_res_status_i;
  logic [2*64-1:0] dc_res_data_i;
  logic fl_valid_i, fl_ready_o, fl_err_i, fl_poison_i, fl_noinst_i;
  logic [ 4:0] fl_lq_idx_i;
  logic [63:0] fl_data_i;
  logic [1:0] lev_valid_i, lev_kind_i, lev_hart_i;
  logic [2*34-1:0] lev_line_i;
  logic dr_valid_o, dr_done_valid_i;
  logic [NH-1:0] dr_ready_i;
  int dr_stall[NH];
  logic [0:0] dr_hart_o;
  logic [4:0] dr_sq_idx_o, dr_done_sq_idx_i;
  logic [36:0] dr_paddr_o;
  logic [ 7:0] dr_mask_o;
  logic [63:0] dr_data_o;
  logic io_rd_req_valid_o, io_rd_req_ready_i, io_rd_rsp_valid_i, io_rd_rsp_err_i;
  logic [ 0:0] io_rd_req_hart_o;
  logic [39:0] io_rd_req_addr_o;
  logic [ 1:0] io_rd_req_size_o;
  logic [63:0] io_rd_rsp_data_i;
  logic io_wr_req_valid_o, io_wr_req_ready_i, io_wr_rsp_valid_i;
  logic [0:0] io_wr_req_hart_o, io_wr_rsp_hart_i;
  logic [39:0] io_wr_req_addr_o;
  logic [ 1:0] io_wr_req_size_o;
  logic [63:0] io_wr_req_data_o;
  logic [ 7:0] io_wr_req_strb_o;
  logic
      lk_req_valid_o, lk_req_ready_i, lk_rsp_valid_i, lk_rsp_err_i, lk_rsp_poison_i, lk_rsp_resv_i;
  logic [0:0] lk_req_hart_o;
  logic [1:0] lk_req_kind_o, lk_req_size_o;
  logic [39:0] lk_req_paddr_o;
  logic [63:0] lk_rsp_data_i, lk_wr_data_o;
  logic lk_wr_valid_o;
  logic [7:0] lk_wr_mask_o;
  logic [NH-1:0] head_valid_i;
  logic [NH*7-1:0] head_id_i;
  logic [3:0] cm_valid_i, cm_hart_i, cm_ra_i, cm_lq_i, cm_sq_i;
  logic [4*5-1:0] cm_lq_idx_i, cm_sq_idx_i;
  logic [1:0] mem_cmp_valid_o, mem_cmp_exc_o, mem_cmp_inv_o, mem_cmp_replay_o, mem_cmp_hart_o;
  logic [ 2*7-1:0] mem_cmp_rob_id_o;
  logic [ 2*6-1:0] mem_cmp_cause_o;
  logic [2*64-1:0] mem_cmp_tval_o;
  logic [2*34-1:0] mem_cmp_line_o;
  logic [3:0] sq_lk_valid_i, sq_lk_store_o;
  logic [4*5-1:0] sq_lk_idx_i;
  logic [4*64-1:0] sq_lk_addr_o, sq_lk_data_o;
  logic [4*8-1:0] sq_lk_mask_o;
  logic [NH-1:0] lsu_hold_req_o, hold_ack_i, drain_done_o;
  logic [NH-1:0] dr_fill_wait_i;

  jc_lsu #(.NUM_HARTS(NUM_HARTS)) dut (.*);

  // ---------------------------------------------------------------- bookkeeping
  int passed = 0;
  int failed = 0;
  int cyc = 0;
  bit run_traffic = 1'b0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("tb_jc_lsu: FAIL cycle %0d: %s", cyc, what);
    end
  endfunction

  // Scenario counters, each must be seen
  int
      n_commit_ld,
      n_commit_st,
      n_fwd_full,
      n_fwd_wait,
      n_mark,
      n_mark_ok,
      n_cross,
      n_misal,
      n_kill_br,
      n_flush,
      n_amo,
      n_sc_ok,
      n_sc_fail,
      n_io_ld,
      n_io_st,
      n_drain,
      n_drain_pass,
      n_ra,
      n_rac_hit,
      n_ra_wake,
      n_rac_near,
      n_fill,
      n_noinst,
      n_pfault,
      n_twait,
      n_cancel,
      n_late,
      n_err_mark,
      n_src_inv,
      n_fwd_size[4],
      n_shared,
      n_fwd_must,
      n_ext_wr,
      n_ord,
      n_ord_newer;

  // ---------------------------------------------------------------- memory
  longint unsigned mem  [longint unsigned];
  longint unsigned iomem[longint unsigned];
  typedef struct {
    int t;
    longint unsigned v;
  } ver_t;
  ver_t hist[longint unsigned][$];

  function automatic longint unsigned init_word(longint unsigned w);
    return {w[31:0] ^ 32'hA5A5_1234, w[31:0] * 32'd2654435761};
  endfunction

  function automatic longint unsigned rd_word(longint unsigned w);
    if (!mem.exists(w)) mem[w] = init_word(w);
    return mem[w];
  endfunction

  function automatic void wr_bytes(longint unsigned w, logic [7:0] m, longint unsigned d);
    longint unsigned o = rd_word(w);
    for (int b = 0; b < 8; b++) if (m[b]) o[b*8+:8] = d[b*8+:8];
    mem[w] = o;
    hist[w].push_back('{cyc, o});
  endfunction

  function automatic longint unsigned io_word(longint unsigned w);
    if (!iomem.exists(w)) iomem[w] = init_word(w) ^ 64'h0F0F;
    return iomem[w];
  endfunction

  function automatic logic [7:0] bytes_of(int size, longint unsigned a);
    return 8'((1 << (1 << size)) - 1) << a[2:0];
  endfunction

  // Value of a load from an aligned word
  function automatic longint unsigned extract(longint unsigned w, longint unsigned a, int size,
                                              bit uns, bit fp);
    longint unsigned s = w >> (8 * a[2:0]);
    case (size)
      0: s = uns ? {56'd0, s[7:0]} : {{56{s[7]}}, s[7:0]};
      1: s = uns ? {48'd0, s[15:0]} : {{48{s[15]}}, s[15:0]};
      2: s = fp ? {32'hFFFF_FFFF, s[31:0]} : (uns ? {32'd0, s[31:0]} : {{32{s[31]}}, s[31:0]});
      default: ;
    endcase
    return s;
  endfunction

  // ---------------------------------------------------------------- program entries
  typedef struct {
    int kind;
    int size;
    bit uns;
    bit fp;
    longint unsigned addr;
    int imm;
    longint unsigned data;
    int aop;
    bit io;
    bit shared;
  } tpl_t;

  tpl_t prog[NH] [$];
  int   pc  [NH];

  typedef struct {
    tpl_t t;
    int hart;
    int pidx;
    int row;
    int slot;
    int lq;
    int sq;
    int prd;
    bit rdwe;
    logic [15:0] mask;
    int tag;
    bit mispred;
    int resolve_t;
    bit alive;
    bit completed;
    bit exc;
    int cause;
    longint unsigned tval;
    bit inv;
    bit replay;
    bit wb_seen;
    bit wb_inv;
    longint unsigned wbval;
    int read_t;
    bit ra;
    bit sta_iss;
    bit std_iss;
    bit ld_iss;
    bit cross_seen;
    bit src_inv;
    bit dexc;
    bit wexc;
    bit [33:0] wline;
    int dcause;
    int lw_ok_t;
    int lw_hit_t;
    int sta_t;
    int tg_t;
    longint unsigned lk_old;
    bit lk_seen;
    bit lk_resv;
    bit lk_err;
    longint unsigned io_val;
    bit io_err;
    int pr_t;
    int sta_ok_t;
    int std_t;
    int cmp_t;
    logic [15:0] clr;
    bit stale_kill;
  } ins_t;

  ins_t db[int];
  int uid_next = 0;
  int inflight[NH][$];

  localparam longint unsigned EXT_BASE = 64'h8020_0000;

  // Private, shared and I/O addresses; the private lines straddle a page boundary
  function automatic longint unsigned pick_addr(int h, int size, output bit io, output bit shared);
    int r = $urandom_range(0, 99);
    longint unsigned a;
    io = 0;
    shared = 0;
    if (r < 5) begin
      io = 1;
      a  = 64'h1000_0000 + h * 64'h100 + 8 * $urandom_range(0, 7);
    end else if (NH > 1 && r < 14) begin
      shared = 1;
      a = 64'h8010_0000 + 64'h40 * ((h + $urandom_range(0, 1)) % 2) + 8 * $urandom_range(0, 3);
    end else begin
      a = 64'h8000_0F80 + h * 64'h10000 + 8 * $urandom_range(0, 31);
    end
    a = a + ($urandom_range(0, 7) & ~((1 << size) - 1));
    return a;
  endfunction

  function automatic tpl_t gen(int h);
    tpl_t t;
    int   r = $urandom_range(0, 99);
    t.kind = (r < 40) ? K_LD : (r < 68) ? K_ST : (r < 76) ? K_AMO : (r < 86) ? K_BR : K_NOP;
    t.size = $urandom_range(0, 3);
    t.uns  = $urandom_range(0, 1);
    t.fp   = 0;
    t.aop  = 0;
    t.data = {$urandom, $urandom};
    t.addr = pick_addr(h, t.size, t.io, t.shared);
    if (t.kind == K_LD && $urandom_range(0, 19) == 0) begin
      t.fp   = 1;
      t.size = 2;
      t.uns  = 1;
      t.addr = t.addr & ~64'h3;
    end
    if (t.kind == K_AMO) begin
      t.aop  = ($urandom_range(0, 2) == 0) ? A_LR : $urandom_range(0, 10);
      t.size = $urandom_range(2, 3);
      t.addr = t.addr & ~64'h7 | (t.size == 2 ? ($urandom_range(0, 1) * 4) : 0);
      if (t.io && $urandom_range(0, 2) != 0) t.addr = pick_addr(h, 3, t.io, t.shared);
      t.shared = 0;
      if (!t.io)
        t.addr = 64'h8000_0F80 + h * 64'h10000 + (t.addr & 64'h38) + (t.size == 2 ? (t.addr & 4) : 0);
    end
    // Stores to shared words only from their owner; the other hart only reads them
    if (t.shared && t.kind != K_LD) t.addr = 64'h8010_0000 + 64'h40 * h + (t.addr & 64'h3F);
    if (t.shared && t.kind == K_LD) t.addr = 64'h8010_0000 + 64'h40 * (1 - h) + (t.addr & 64'h3F);
    // Loads of the two lines that only an agent behind the L2 writes
    if (t.kind == K_LD && $urandom_range(0, 3) == 0) begin
      t.size = 3;
      t.fp = 0;
      t.addr = EXT_BASE + 64'h40 * $urandom_range(0, 1) + 8 * $urandom_range(0, 1);
      t.io = 0;
      t.shared = 1;
    end
    if ((t.kind == K_LD || t.kind == K_ST || t.kind == K_AMO) && $urandom_range(
            0, 49
        ) == 0 && t.size > 0)
      t.addr = t.addr | 64'h1;
    t.imm = $urandom_range(0, 4095) - 2048;
    if ($urandom_range(0, 1) == 0) t.imm = $urandom_range(0, 15) - 8;
    // The immediate of an atomic carries aq and rl, never an offset
    if (t.kind == K_AMO) t.imm = t.imm & 3;
    return t;
  endfunction

  // An LR is often followed at once by an SC to its address, so that SC can succeed
  function automatic tpl_t fetch(int h, int idx);
    while (prog[h].size() <= idx) begin
      tpl_t t = gen(h);
      // Now and then read what a recent store wrote, with its size, so that forwarding is common
      if (t.kind == K_LD && !t.fp && $urandom_range(0, 4) == 0) begin
        for (int i = prog[h].size() - 1; i >= 0 && i >= prog[h].size() - 8; i--) begin
          tpl_t st = prog[h][i];
          if (st.kind == K_ST && !st.io && !st.shared && !misal(st)) begin
            t.addr = st.addr;
            t.size = st.size;
            t.io = 0;
            t.shared = 0;
            break;
          end
        end
      end
      prog[h].push_back(t);
      if (t.kind == K_AMO && t.aop == A_LR && !t.io && !misal(t) && $urandom_range(0, 3) != 0) begin
        tpl_t sc = t;
        sc.aop  = A_SC;
        // Now and then to the next word of the line, where the reservation does not hold
        if ($urandom_range(0, 2) == 0) sc.addr = (t.addr & ~64'h3F) | ((t.addr + 8) & 64'h38);
        sc.data = {$urandom, $urandom};
        prog[h].push_back(sc);
      end
    end
    return prog[h][idx];
  endfunction

  function automatic bit misal(tpl_t t);
    return (t.addr & ((1 << t.size) - 1)) != 0;
  endfunction

  // ---------------------------------------------------------------- resources
  bit row_used[32];
  bit tag_used[16];
  int tag_hart[16];
  int tag_uid[16];
  bit preg_used[256];
  logic [15:0] live_mask[NH];
  int prd_uid[256];

  int row_free_t[32];
  function automatic int free_row();
    for (int r = 0; r < 32; r++) if (!row_used[r] && row_free_t[r] < cyc) return r;
    return -1;
  endfunction

  function automatic int alloc_preg();
    int p;
    for (int k = 0; k < 256; k++) begin
      p = $urandom_range(1, 255);
      if (!preg_used[p]) begin
        preg_used[p] = 1;
        return p;
      end
    end
    return -1;
  endfunction

  // Release the resources of an entry that leaves
  function automatic void retire(int u);
    ins_t x = db[u];
    x.alive = 0;
    db[u]   = x;
    if (x.prd > 0) begin
      preg_used[x.prd] = 0;
      prd_uid[x.prd]   = -1;
    end
    if (x.tag >= 0 && tag_used[x.tag] && tag_uid[x.tag] == u) begin
      tag_used[x.tag] = 0;
      live_mask[x.hart][x.tag] = 1'b0;
    end
  endfunction

  function automatic void free_rows();
    bit busy[32];
    foreach (busy[r]) busy[r] = 0;
    for (int h = 0; h < NH; h++) foreach (inflight[h][i]) busy[db[inflight[h][i]].row] = 1;
    foreach (busy[r]) begin
      if (row_used[r] && !busy[r]) row_free_t[r] = cyc;
      row_used[r] = busy[r];
    end
  endfunction

  // ---------------------------------------------------------------- stores for drain checks
  typedef struct {
    int uid;
    longint unsigned addr;
    int size;
    logic [7:0] m;
    longint unsigned d;
    bit io;
    bit sent;
  } cst_t;
  cst_t cst[NH][$];
  int io_b_out[NH];

  // Memory view of hart h: memory with its committed stores not yet written
  function automatic longint unsigned view_word(int h, longint unsigned w);
    longint unsigned v = rd_word(w);
    foreach (cst[h][i]) begin
      if (!cst[h][i].io && (cst[h][i].addr >> 3) == w) begin
        for (int b = 0; b < 8; b++) if (cst[h][i].m[b]) v[b*8+:8] = cst[h][i].d[b*8+:8];
      end
    end
    return v;
  endfunction

  // Runahead view: also the older stores of the hart in flight
  function automatic longint unsigned ra_word(int h, longint unsigned w, int upto);
    longint unsigned v = view_word(h, w);
    foreach (inflight[h][i]) begin
      ins_t s = db[inflight[h][i]];
      if (inflight[h][i] == upto) break;
      if (s.t.kind == K_ST && !s.t.io && !misal(s.t) && !s.src_inv && (s.t.addr >> 3) == w) begin
        logic [7:0] m = bytes_of(s.t.size, s.t.addr);
        longint unsigned d = s.t.data << (8 * s.t.addr[2:0]);
        for (int b = 0; b < 8; b++) if (m[b]) v[b*8+:8] = d[b*8+:8];
      end
    end
    return v;
  endfunction

  // AMO arithmetic from the ISA
  function automatic longint unsigned amo_calc(int op, bit w, longint unsigned a,
                                               longint unsigned b);
    longint signed   sa = w ? longint'(int'(a[31:0])) : a;
    longint signed   sb = w ? longint'(int'(b[31:0])) : b;
    longint unsigned ua = w ? {32'd0, a[31:0]} : a;
    longint unsigned ub = w ? {32'd0, b[31:0]} : b;
    longint unsigned r;
    case (op)
      A_SWAP, A_SC: r = b;
      A_ADD: r = a + b;
      A_XOR: r = a ^ b;
      A_AND: r = a & b;
      A_OR: r = a | b;
      A_MIN: r = (sa < sb) ? a : b;
      A_MAX: r = (sa < sb) ? b : a;
      A_MINU: r = (ua < ub) ? a : b;
      A_MAXU: r = (ua < ub) ? b : a;
      default: r = a;
    endcase
    return w ? {32'd0, r[31:0]} : r;
  endfunction

  // ---------------------------------------------------------------- uop encoding
  function automatic logic [DU_W_TB-1:0] uop_of(ins_t x);
    logic [DU_W_TB-1:0] u = '0;
    int fu;
    int op;
    case (x.t.kind)
      K_LD: begin
        fu = 4;
        op = x.t.size | (x.t.uns << 2);
      end
      K_ST: begin
        fu = 5;
        op = x.t.size;
      end
      K_AMO: begin
        fu = 6;
        op = x.t.aop;
      end
      K_BR: begin
        fu = 1;
        op = 0;
      end
      default: begin
        fu = 0;
        op = 0;
      end
    endcase
    u[DU_FU_LSB+:DU_FU_W] = 4'(fu);
    u[DU_OP_LSB+:DU_OP_W] = 5'(op);
    u[DU_WORD_BIT] = (x.t.kind == K_AMO) && (x.t.size == 2);
    u[DU_FMT_BIT] = 1'b0;
    u[DU_RD_FP_BIT] = x.t.fp;
    u[DU_RD_WE_BIT] = x.rdwe;
    u[DU_PC_LSB+:PC_W] = 41'(64'h1000 + 4 * x.pidx + 64'h2000 * x.hart);
    return u;
  endfunction

  // ---------------------------------------------------------------- model state
  typedef struct {
    int uid;
    int kind;
    int t;
  } iss_t;
  iss_t iq[$];
  typedef struct {
    int uid;
    int pipe;
    int t;
    bit cancel;
  } rec_t;
  rec_t issued [$];
  bit   slot_at[2] [int];

  typedef struct {
    bit v;
    int uid;
    logic [28:0] vpage;
    logic [40:0] addr;
    bit store;
  } tlbq_t;
  tlbq_t tlbq[2];
  typedef struct {
    int uid;
    int t;
    int kind;
    int cause;
  } walk_t;
  walk_t walks[$];

  typedef struct {
    int uid;
    int lq;
    int t;
    longint unsigned pa;
    int size;
    bit uns;
    bit ra;
    logic [7:0] fm;
    longint unsigned fd;
    bit stall;
    int st;
    bit ok;
  } dcr_t;
  dcr_t dcq[2][$];
  typedef struct {
    int uid;
    int lq;
    int t;
    longint unsigned pa;
    int size;
    bit uns;
    bit err;
    bit noinst;
  } msh_t;
  msh_t mshr[$];
  typedef struct {
    int uid;
    int sq;
    int h;
    longint unsigned pa;
    logic [7:0] m;
    longint unsigned d;
    int t;
  } drn_t;
  drn_t drains[$];
  int   done_q[$];
  typedef struct {
    int h;
    int t;
  } b_t;
  b_t bq[$];
  typedef struct {
    bit v;
    int uid;
    int t;
    int h;
    longint unsigned pa;
  } iord_t;
  iord_t iord;
  typedef struct {
    bit v;
    int uid;
    int t;
    int h;
    longint unsigned pa;
    int kind;
    bit rsp;
    bit err;
    bit resv;
  } lk_t;
  lk_t lk;
  bit resv_v[NH];
  longint unsigned resv_line[NH];
  longint unsigned resv_addr[NH];
  int hold_t[NH];
  bit hold_q[NH];
  bit ra[NH];
  int ra_exit_t[NH];
  int ra_blk[NH];
  typedef struct {
    longint unsigned w;
    logic [7:0] m;
    longint unsigned d;
    int t;
    int sta_t;
    int seq;
  } prs_t;
  prs_t ra_prs[NH][$];
  // Every store that pseudo-retired, in order, for the words that the runahead cache replaces
  typedef struct {
    int t;
    int h;
    longint unsigned w;
    bit clean;
  } racw_t;
  racw_t rac_log[$];
  int lk_pend[$];
  int lev_pend_h[$];
  longint unsigned lev_pend_line[$];
  int lev_pend_kind[$];
  int sq_lk_uid[4];
  bit prio;
  bit can_mark[int];

  // Line events and store addresses seen, for the causes of marks
  typedef struct {
    int t;
    int h;
    int kind;
    longint unsigned a;
    logic [7:0] m;
    int su;
    int head0;
    int head1;
  } evl_t;
  evl_t evlog[$];

  function automatic bit mark_cause(int u);
    ins_t x = db[u];
    foreach (evlog[i]) begin
      evl_t e = evlog[i];
      if (e.t < x.tg_t) continue;
      if (e.kind == 0 && (e.a >> 6) == (x.t.addr >> 6)) return 1;
      if (e.kind == 1 && e.h != x.hart && (e.a >> 6) == (x.t.addr >> 6)) return 1;
      if (e.kind == 2 && e.h == x.hart && e.su < u && (e.a >> 3) == (x.t.addr >> 3) &&
          (e.m & bytes_of(
              x.t.size, x.t.addr
          )) != 0)
        return 1;
    end
    return 0;
  endfunction

  // Find the live entry of a hart with a ROB ID
  function automatic int find_uid(int h, int rob);
    foreach (inflight[h][i]) begin
      ins_t x = db[inflight[h][i]];
      if ((x.row * 4 + x.slot) == rob) return inflight[h][i];
    end
    return -1;
  endfunction

  function automatic int head_uid(int h);
    return (inflight[h].size() != 0) ? inflight[h][0] : -1;
  endfunction

  // The entry that head_id_i shows the unit for hart h in this cycle
  function automatic int shown_head(int h);
    if (h >= NH || !head_valid_i[h]) return -1;
    return find_uid(h, head_id_i[h*7+:7]);
  endfunction

  // Record that an event may justify a mark of the loads of hart h on a word or line
  function automatic void may_mark(int h, longint unsigned pa, bit line_only, logic [7:0] m,
                                   int st_uid);
    foreach (inflight[h][i]) begin
      ins_t x = db[inflight[h][i]];
      if (st_uid >= 0 && inflight[h][i] == st_uid) break;
      if (x.t.kind == K_LD && x.read_t >= 0) begin
        if (line_only ? ((x.t.addr >> 6) == (pa >> 6)) :
            (((x.t.addr >> 3) == (pa >> 3)) && ((bytes_of(
                x.t.size, x.t.addr
            ) & m) != 0)))
          can_mark[inflight[h][i]] = 1;
      end
    end
  endfunction

  // Kill every live entry of hart h that matches, and rewind its program
  function automatic void kill_hart(int h, int tag, int rewind);
    int keep[$];
    foreach (inflight[h][i]) begin
      int   u = inflight[h][i];
      ins_t x = db[u];
      if (tag < 0 || x.mask[tag]) retire(u);
      else keep.push_back(u);
    end
    inflight[h] = keep;
    if (tag < 0) live_mask[h] = '0;
    pc[h] = rewind;
    free_rows();
    for (int i = mshr.size() - 1; i >= 0; i--) if (!db[mshr[i].uid].alive) mshr.delete(i);
    for (int i = walks.size() - 1; i >= 0; i--) if (!db[walks[i].uid].alive) walks.delete(i);
    for (int i = iq.size() - 1; i >= 0; i--) if (!db[iq[i].uid].alive) iq.delete(i);
  endfunction

  // ---------------------------------------------------------------- drive
  task automatic drive_defaults();
    brk_valid_i = 0;
    brk_mispredict_i = 0;
    brk_tag_i = 0;
    flush_valid_i = 0;
    flush_hart_i = 0;
    ra_enter_i = '0;
    ra_exit_i = '0;
    ds_valid_i = 0;
    ds_lq_i = 0;
    ds_sq_i = 0;
    ds_pdst_we_i = 0;
    p4_valid_i = 0;
    p5_valid_i = 0;
    p4_src_inv_i = 0;
    p5_src_inv_i = 0;
    dc_lw_ok_i = 0;
    dc_lw_hit_i = 0;
    dans_valid_i = 0;
    dans_line_i = '0;
    dc_res_valid_i = 0;
    fl_valid_i = 0;
    lev_valid_i = 0;
    dr_done_valid_i = 0;
    io_rd_rsp_valid_i = 0;
    io_wr_rsp_valid_i = 0;
    lk_rsp_valid_i = 0;
    cm_valid_i = 0;
    cm_lq_i = 0;
    cm_sq_i = 0;
    cm_ra_i = 0;
    sq_lk_valid_i = 0;
    dtlb_status_i = 0;
  endtask

  bit flushed_now[NH];
  int tag_now;

  task automatic do_kills();
    int cand[$];
    foreach (flushed_now[h]) flushed_now[h] = 0;
    tag_now = -1;
    // Runahead exit is a flush of the hart
    for (int h = 0; h < NH; h++) begin
      if (ra[h] && cyc >= ra_exit_t[h] && !flush_valid_i) begin
        ra_exit_i[h]   = 1;
        flush_valid_i  = 1;
        flush_hart_i   = h;
        flushed_now[h] = 1;
        kill_hart(h, -1, db[ra_blk[h]].pidx);
        ra_prs[h].delete();
        hold_q[h] = 0;
        n_ra++;
      end
    end
    if (flush_valid_i) return;
    // Random interrupt-like flush at the head
    if (run_traffic && $urandom_range(0, 299) == 0) begin
      int h = $urandom_range(0, NH - 1);
      int u = head_uid(h);
      if (u >= 0 && !hold_q[h] && !ra[h] && !lsu_hold_req_o[h]) begin
        flush_valid_i  = 1;
        flush_hart_i   = h;
        flushed_now[h] = 1;
        kill_hart(h, -1, db[u].pidx);
        resv_v[h] = 0;
        n_flush++;
        return;
      end
    end
    // Branch resolution
    for (int t = 0; t < 16; t++) begin
      if (tag_used[t] && db[tag_uid[t]].alive && db[tag_uid[t]].resolve_t <= cyc) cand.push_back(t);
    end
    if (cand.size() != 0) begin
      int   t = cand[$urandom_range(0, cand.size()-1)];
      int   u = tag_uid[t];
      ins_t b = db[u];
      bit   mis = ($urandom_range(0, 99) < 15);
      brk_valid_i = 1;
      brk_tag_i = t;
      tag_now = t;
      brk_mispredict_i = mis;
      b.completed = 1;
      b.tag = -1;
      db[u] = b;
      tag_used[t] = 0;
      live_mask[b.hart][t] = 1'b0;
      if (mis) begin
        kill_hart(b.hart, t, b.pidx + 1);
        n_kill_br++;
      end
      // Remember bits cleared by a correct resolution, and a later mispredict of a reused tag
      foreach (inflight[b.hart][i]) begin
        ins_t x = db[inflight[b.hart][i]];
        if (!mis && x.mask[t]) x.clr[t] = 1'b1;
        if (mis && x.clr[t]) x.stale_kill = 1'b1;
        x.mask[t] = 1'b0;
        db[inflight[b.hart][i]] = x;
      end
    end
  endtask

  task automatic do_ra();
    for (int h = 0; h < NH; h++) begin
      int u = head_uid(h);
      if (ra[h] && ra_exit_i[h]) continue;
      if (!ra[h] && !flushed_now[h] && run_traffic && u >= 0 && cyc > 300 && $urandom_range(
              0, 3
          ) == 0) begin
        foreach (mshr[i]) begin
          if (mshr[i].uid == u && cyc - mshr[i].t < -3 && !db[u].t.shared) begin
            ra[h] = 1;
            ra_active_i[h] = 1;
            ra_enter_i[h] = 1;
            ra_blk[h] = u;
            ra_exit_t[h] = cyc + $urandom_range(20, 90);
            break;
          end
        end
        if (ra[h]) begin
          for (int i = mshr.size() - 1; i >= 0; i--) if (db[mshr[i].uid].hart == h) mshr.delete(i);
        end
      end
    end
  endtask

  task automatic do_dispatch();
    int h = $urandom_range(0, NH - 1);
    int lqo = 0, sqo = 0, n = 0;
    int row;
    if (!run_traffic || flushed_now[h] || $urandom_range(0, 3) == 0) return;
    if (inflight[h].size() > 36) return;
    row = free_row();
    if (row < 0) return;
    ds_hart_i = h;
    ds_rob_row_i = row;
    for (int k = 0; k < 4; k++) begin
      tpl_t t = fetch(h, pc[h]);
      ins_t x;
      bit   nl = (t.kind == K_LD || t.kind == K_AMO);
      bit   ns = (t.kind == K_ST || t.kind == K_AMO);
      if (k >= $urandom_range(1, 4)) break;
      if (nl && lqo >= lq_free_cnt_o) break;
      if (ns && sqo >= sq_free_cnt_o) break;
      x = '{default: 0};
      x.t = t;
      x.hart = h;
      x.pidx = pc[h];
      x.row = row;
      x.slot = k;
      x.alive = 1;
      x.tag = -1;
      x.lq = -1;
      x.sq = -1;
      x.read_t = -1;
      x.tg_t = -1;
      x.sta_t = 32'h3FFF_FFFF;
      x.sta_ok_t = -1;
      x.std_t = -1;
      x.cmp_t = -1;
      x.ra = ra[h];
      x.mask = live_mask[h];
      if (t.kind == K_BR) begin
        int tg = -1;
        for (int j = 0; j < 16; j++) if (!tag_used[j] && tg < 0 && j != tag_now) tg = j;
        if (tg < 0) break;
        x.tag = tg;
        x.resolve_t = cyc + $urandom_range(2, 40);
      end
      if (nl) begin
        x.rdwe = (t.kind == K_AMO) || ($urandom_range(0, 19) != 0);
        if (x.rdwe) begin
          x.prd = alloc_preg();
          if (x.prd < 0) break;
        end
        x.lq = lq_free_idx_o[lqo*5+:5];
        lqo++;
      end
      if (ns) begin
        x.sq = sq_free_idx_o[sqo*5+:5];
        sqo++;
      end
      if (t.kind == K_NOP) x.completed = 1;
      ds_valid_i[k] = 1;
      ds_uop_i[k*DU_W+:DU_W] = uop_of(x);
      ds_mask_i[k*16+:16] = x.mask;
      ds_pdst_we_i[k] = x.rdwe;
      ds_pdst_i[k*8+:8] = x.prd;
      ds_lq_i[k] = nl;
      ds_sq_i[k] = ns;
      ds_lq_idx_i[k*5+:5] = x.lq;
      ds_sq_idx_i[k*5+:5] = x.sq;
      db[uid_next] = x;
      if (x.prd > 0) prd_uid[x.prd] = uid_next;
      if (x.tag >= 0) begin
        tag_used[x.tag] = 1;
        tag_uid[x.tag] = uid_next;
        live_mask[h][x.tag] = 1'b1;
      end
      inflight[h].push_back(uid_next);
      // Loads of the outside agent's lines issue over a wider window, so that they pass each other
      if (t.kind == K_LD)
        iq.push_back('{uid_next, 0, cyc + 3 + $urandom_range(0, (t.addr >> 7) == (EXT_BASE >> 7) ? 24 : 8)});
      if (ns) begin
        iq.push_back('{uid_next, 1, cyc + 3 + $urandom_range(0, 12)});
        iq.push_back('{uid_next, 2, cyc + 3 + $urandom_range(0, 12)});
      end
      uid_next++;
      pc[h]++;
      n++;
    end
    if (n != 0) row_used[row] = 1;
  endtask

  task automatic do_issue();
    for (int p = 0; p < 2; p++) begin
      bit blocked = slot_at[p].exists(cyc - 2) && slot_at[p][cyc-2];
      if (blocked || $urandom_range(0, 4) == 0) continue;
      foreach (iq[i]) begin
        ins_t x = db[iq[i].uid];
        if (iq[i].t > cyc || !x.alive) continue;
        if (p == 0 && iq[i].kind != 0) continue;
        if (p == 0) begin
          p4_valid_i = 1;
          p4_hart_i = x.hart;
          p4_rob_id_i = x.row * 4 + x.slot;
          p4_br_mask_i = x.mask;
          p4_lq_idx_i = x.lq;
          p4_rs1_i = x.t.addr - 64'(longint'(x.t.imm));
          p4_imm_i = x.t.imm;
        end else begin
          p5_valid_i = 1;
          p5_kind_i = iq[i].kind;
          p5_hart_i = x.hart;
          p5_rob_id_i = x.row * 4 + x.slot;
          p5_br_mask_i = x.mask;
          p5_lq_idx_i = x.lq < 0 ? 0 : x.lq;
          p5_sq_idx_i = x.sq < 0 ? 0 : x.sq;
          p5_rs1_i = x.t.addr - ((x.t.kind == K_AMO) ? 64'd0 : 64'(longint'(x.t.imm)));
          p5_imm_i = x.t.imm;
          p5_rs2_i = x.t.data;
        end
        // A source that turned INV in runahead: the micro-op completes without an access
        if (ra[x.hart] && x.ra && $urandom_range(0, 7) == 0) begin
          if (p == 0) p4_src_inv_i = 1;
          else p5_src_inv_i = 1;
          x.src_inv = 1;
          if (iq[i].kind == 1) x.sta_iss = 1;
          db[iq[i].uid] = x;
          n_src_inv++;
        end
        if (iq[i].kind == 0) issued.push_back('{iq[i].uid, p, cyc, 1'b0});
        iq.delete(i);
        break;
      end
    end
  endtask

  task automatic do_tlb();
    for (int p = 0; p < 2; p++) begin
      if (!tlbq[p].v) continue;
      dtlb_paddr_i[p*40+:40] = {tlbq[p].vpage[27:0], tlbq[p].addr[11:0]};
      dtlb_cause_i[p*6+:6]   = tlbq[p].store ? 15 : 13;
      if (tlbq[p].addr[40:12] != tlbq[p].vpage) begin
        n_cross++;
        dtlb_status_i[p*2+:2] = $urandom_range(0, 1) ? 2'd0 : 2'd3;
      end else if (tlbq[p].uid >= 0 && db[tlbq[p].uid].alive) begin
        int   r = $urandom_range(0, 99);
        ins_t x = db[tlbq[p].uid];
        // Address of a store known from this TG unless the answer below sends it back
        if (tlbq[p].store && x.t.kind == K_ST && r >= 10 && x.sta_ok_t < 0) begin
          x.sta_ok_t = cyc;
          db[tlbq[p].uid] = x;
        end
        if (r < 5) begin
          dtlb_status_i[p*2+:2] = 2;
          walks.push_back('{tlbq[p].uid, cyc + $urandom_range(4, 30),
                          ($urandom_range(0, 9) == 0) ? (x.ra ? 2 : 1) : 0, tlbq[p].store ? 15 : 13
                          });
          n_twait++;
        end else if (r < 9) begin
          dtlb_status_i[p*2+:2] = 3;
        end else if (r < 10) begin
          dtlb_status_i[p*2+:2] = 1;
          x.exc = 1;
          x.cause = tlbq[p].store ? 15 : 13;
          db[tlbq[p].uid] = x;
          n_pfault++;
        end
      end
    end
    for (int i = 0; i < walks.size(); i++) begin
      if (walks[i].t <= cyc && db[walks[i].uid].alive) begin
        ins_t x = db[walks[i].uid];
        dans_valid_i  = 1;
        dans_hart_i   = x.hart;
        dans_rob_id_i = x.row * 4 + x.slot;
        dans_kind_i   = (walks[i].kind == 1 && ra[x.hart]) ? 2 : walks[i].kind;
        dans_cause_i  = walks[i].cause;
        // Scramble the ID into a line, so that the random stream stays as it is
        dans_line_i   = 34'((64'(walks[i].uid) * 64'h9e37_79b9_7f4a_7c15) >> 30);
        if (dans_kind_i == 1) begin
          x.exc = 1;
          x.wexc = 1;
          x.wline = dans_line_i;
          x.cause = walks[i].cause;
          db[walks[i].uid] = x;
          n_pfault++;
        end
        walks.delete(i);
        break;
      end
    end
  endtask

  task automatic do_dc();
    // Early outcome in LW, two cycles after TG: the outcome known by DA
    for (int p = 0; p < 2; p++) begin
      foreach (dcq[p][i]) begin
        if (dcq[p][i].t == cyc - 2) begin
          dcr_t r = dcq[p][i];
          logic [7:0] lb = bytes_of(r.size, r.pa);
          int st;
          if (r.stall) st = 2;
          else if ((r.fm & lb) == lb) st = 0;
          else if ((r.fm & lb) != 0) st = 2;
          else begin
            int q = $urandom_range(0, 99);
            st = (q < 70) ? 0 : (q < 85) ? 1 : (q < 98) ? 2 : 5;
            if (st == 1 && r.ra) st = 3;
            // An error mark of jc_dc ends only loads of a hart outside runahead
            if (st == 5 && (r.ra || ra[db[r.uid].hart] || ra_enter_i[db[r.uid].hart])) st = 2;
          end
          r.st = st;
          r.ok = (st == 0 || st == 3);
          dcq[p][i] = r;
          dc_lw_ok_i[p] = r.ok;
          dc_lw_hit_i[p] = (st == 0);
          if (r.ok && db[r.uid].alive) begin
            ins_t x = db[r.uid];
            x.lw_ok_t = cyc;
            if (st == 0) x.lw_hit_t = cyc;
            db[r.uid] = x;
          end
        end
      end
    end
    // Load results three cycles after TG; LW can still find a data error after a promise
    for (int p = 0; p < 2; p++) begin
      while (dcq[p].size() != 0 && dcq[p][0].t < cyc - 3) void'(dcq[p].pop_front());
      if (dcq[p].size() != 0 && dcq[p][0].t == cyc - 3) begin
        dcr_t r = dcq[p].pop_front();
        ins_t x = db[r.uid];
        logic [7:0] lb = bytes_of(r.size, r.pa);
        longint unsigned w;
        int st = r.st;
        if (!x.alive) continue;
        w = rd_word(r.pa >> 3);
        for (int b = 0; b < 8; b++) if (r.fm[b]) w[b*8+:8] = r.fd[b*8+:8];
        if (st == 0 && (r.fm & lb) == lb) begin
          n_fwd_full++;
          if (r.fd != 0 || r.fm != 0) n_fwd_size[r.size]++;
        end else if (st == 0 && !r.ra) begin
          int q = $urandom_range(0, 99);
          if (q < 2) st = 4;
          else if (q < 4) st = 2;
        end
        dc_res_valid_i[p] = 1;
        dc_res_status_i[p*3+:3] = st;
        dc_res_data_i[p*64+:64] = extract(w, r.pa, r.size, r.uns, 0);
        if (st == 1)
          mshr.push_back('{r.uid, r.lq, cyc + $urandom_range(5, 40), r.pa, r.size, r.uns,
                           $urandom_range(0, 29) == 0, $urandom_range(0, 5) == 0});
        if (st == 4) begin
          x.exc = 1;
          x.cause = 24;
          db[r.uid] = x;
        end
        if (st == 5) begin
          x.exc = 1;
          x.cause = 5;
          db[r.uid] = x;
          n_err_mark++;
        end
        if (st == 2 && r.ok) begin
          can_mark[r.uid] = 1;
          n_late++;
        end
      end
    end
    // Fills, one at a time, each with its payload held until it is taken
    for (int i = 0; i < mshr.size(); i++) begin
      if (!db[mshr[i].uid].alive) continue;
      if (mshr[i].t <= cyc) begin
        fl_valid_i = 1;
        fl_lq_idx_i = mshr[i].lq;
        fl_data_i = extract(rd_word(mshr[i].pa >> 3), mshr[i].pa, mshr[i].size, mshr[i].uns, 0);
        fl_err_i = mshr[i].err;
        fl_poison_i = 0;
        fl_noinst_i = mshr[i].noinst;
        break;
      end
    end
  endtask

  task automatic do_mem();
    int nlev = 0;
    // Drain completions: the store reaches memory, the other hart's loads see a line event
    for (int i = 0; i < drains.size() && i < 1; i++) begin
      if (drains[i].t <= cyc && nlev < 2) begin
        drn_t d = drains[i];
        wr_bytes(d.pa >> 3, d.m, d.d);
        foreach (cst[d.h][j]) begin
          if (cst[d.h][j].uid == d.uid) begin
            cst[d.h].delete(j);
            break;
          end
        end
        lev_valid_i[nlev] = 1;
        lev_kind_i[nlev] = 1;
        lev_hart_i[nlev] = d.h;
        lev_line_i[nlev*34+:34] = d.pa >> 6;
        for (int h = 0; h < NH; h++) begin
          if (h != d.h) may_mark(h, d.pa, 1, 8'hFF, -1);
          if (h != d.h && resv_v[h] && resv_line[h] == (d.pa >> 6)) resv_v[h] = 0;
        end
        nlev++;
        done_q.push_back(d.sq);
        drains.delete(i);
        break;
      end
    end
    if (done_q.size() != 0) begin
      dr_done_valid_i  = 1;
      dr_done_sq_idx_i = done_q.pop_front();
    end
    // Pending line events of the locked path, then random evictions
    while (lev_pend_h.size() != 0 && nlev < 2) begin
      lev_valid_i[nlev] = 1;
      lev_kind_i[nlev] = lev_pend_kind.pop_front();
      lev_hart_i[nlev] = lev_pend_h.pop_front();
      lev_line_i[nlev*34+:34] = lev_pend_line.pop_front();
      nlev++;
    end
    if (nlev < 2 && $urandom_range(0, 39) == 0) begin
      longint unsigned a = 64'h8000_0F80 + $urandom_range(
          0, NH - 1
      ) * 64'h10000 + 64'h40 * $urandom_range(
          0, 3
      );
      if ($urandom_range(0, 1) == 0 && NH > 1) a = 64'h8010_0000 + 64'h40 * $urandom_range(0, 1);
      lev_valid_i[nlev] = 1;
      lev_kind_i[nlev] = 0;
      lev_hart_i[nlev] = 0;
      lev_line_i[nlev*34+:34] = a >> 6;
      for (int h = 0; h < NH; h++) begin
        may_mark(h, a, 1, 8'hFF, -1);
        if (resv_v[h] && resv_line[h] == (a >> 6)) resv_v[h] = 0;
      end
    end
    // An agent behind the L2 takes one of its lines with a back-invalidate and writes every word
    if (nlev < 2 && run_traffic && $urandom_range(0, 9) == 0) begin
      longint unsigned a = EXT_BASE + 64'h40 * $urandom_range(0, 1);
      lev_valid_i[nlev] = 1;
      lev_kind_i[nlev] = 0;
      lev_hart_i[nlev] = 0;
      lev_line_i[nlev*34+:34] = a >> 6;
      for (int k = 0; k < 8; k++) wr_bytes((a >> 3) + k, 8'hFF, {$urandom, $urandom});
      for (int h = 0; h < NH; h++) begin
        may_mark(h, a, 1, 8'hFF, -1);
        if (resv_v[h] && resv_line[h] == (a >> 6)) resv_v[h] = 0;
      end
      nlev++;
      n_ext_wr++;
    end
    // I/O write responses in order
    if (bq.size() != 0 && bq[0].t <= cyc) begin
      b_t b = bq.pop_front();
      io_wr_rsp_valid_i = 1;
      io_wr_rsp_hart_i  = b.h;
      io_b_out[b.h]--;
    end
    // I/O read response
    if (iord.v && iord.t <= cyc) begin
      ins_t x = db[iord.uid];
      io_rd_rsp_valid_i = 1;
      io_rd_rsp_data_i = io_word(iord.pa >> 3);
      io_rd_rsp_err_i = ($urandom_range(0, 19) == 0);
      x.io_val = io_rd_rsp_data_i;
      x.io_err = io_rd_rsp_err_i;
      db[iord.uid] = x;
      iord.v = 0;
    end
    // Locked read response
    if (lk.v && !lk.rsp && lk.t <= cyc) begin
      ins_t x = db[lk.uid];
      lk_rsp_valid_i = 1;
      lk_rsp_data_i = rd_word(lk.pa >> 3);
      lk_rsp_err_i = ($urandom_range(0, 29) == 0);
      lk_rsp_poison_i = 0;
      lk_rsp_resv_i = resv_v[lk.h] && resv_addr[lk.h] == lk.pa;
      x.lk_old = lk_rsp_data_i;
      x.lk_err = lk_rsp_err_i;
      x.lk_resv = lk_rsp_resv_i;
      x.lk_seen = 1;
      db[lk.uid] = x;
      if (lk.kind == 0 && !lk_rsp_err_i) begin
        resv_v[lk.h] = 1;
        resv_line[lk.h] = lk.pa >> 6;
        resv_addr[lk.h] = lk.pa;
      end
      if (lk.kind == 1) resv_v[lk.h] = 0;
      lk.rsp = 1;
      lk.t   = cyc;
      if (lk.kind == 0) lk.v = 0;
    end
    // Readies
    // Each hart's drain queue in jc_dc fills up now and then for a while
    for (int h = 0; h < NH; h++) begin
      if (dr_stall[h] > 0) dr_stall[h]--;
      else if ($urandom_range(0, 999) < 4) dr_stall[h] = $urandom_range(20, 120);
      dr_ready_i[h] = dr_stall[h] == 0 && ($urandom_range(0, 9) < 7);
    end
    io_wr_req_ready_i = ($urandom_range(0, 9) < 6);
    io_rd_req_ready_i = !iord.v && ($urandom_range(0, 9) < 6);
    lk_req_ready_i = !lk.v && ($urandom_range(0, 9) < 6);
    // Interrupt hold granted a few cycles after the request
    for (int h = 0; h < NH; h++) begin
      if (lsu_hold_req_o[h] && !hold_q[h] && !flushed_now[h]) begin
        if (hold_t[h] < 0) hold_t[h] = cyc + $urandom_range(0, 3);
        if (hold_t[h] <= cyc) hold_q[h] = 1;
      end else if (!lsu_hold_req_o[h]) hold_t[h] = -1;
      hold_ack_i[h] = hold_q[h];
    end
    // Stores of a hart still waiting for their line in jc_dc, now and then
    for (int h = 0; h < NH; h++) dr_fill_wait_i[h] = run_traffic && ($urandom_range(0, 9) < 2);
  endtask

  // Expected exception of an entry from its own fields
  function automatic bit exp_exc(ins_t x, output int cause);
    bit lr = (x.t.kind == K_AMO && x.t.aop == A_LR);
    cause = 0;
    if (x.t.kind == K_LD && misal(x.t)) cause = 4;
    else if (x.t.kind == K_ST && misal(x.t)) cause = 6;
    else if (x.t.kind == K_AMO && misal(x.t)) cause = lr ? 4 : 6;
    else if (x.exc) cause = x.cause;
    else if (x.t.kind == K_AMO && x.t.io) cause = lr ? 5 : 7;
    else if (x.t.kind == K_LD && x.t.io && x.io_err) cause = 5;
    else if (x.t.kind == K_AMO && x.lk_err) cause = lr ? 5 : 7;
    return cause != 0;
  endfunction

  // Values a runahead load may return. An older store of the hart lies over the memory view when
  // its address was known at the load's TG and the store was still in the SQ then. Any other older
  // store may be missed: its address came later, or the runahead cache, which takes a store one
  // cycle after its pseudo-retirement and can lose a word to another address, no longer holds it.
  // Visibility in the SQ is taken at the load's TG and memory at its read (RES or fill).
  // A load that read memory before an older store's address came (it is then marked, which a hart
  // in runahead ignores) may also see memory as it stood at its read, whatever drained since.
  // A store that pseudo-retired before the load's TG is still in the runahead cache when no
  // store pseudo-retired after it, up to that TG, could have replaced or changed its word: one of
  // another word or hart at the same index, or one whose address or data the model does not know.
  function automatic bit rac_kept(int h, prs_t s, int tg_t);
    for (int i = s.seq + 1; i < rac_log.size(); i++) begin
      if (rac_log[i].t >= tg_t) break;
      if (rac_log[i].w[5:0] == s.w[5:0] && !(rac_log[i].clean && rac_log[i].h == h && rac_log[i].w == s.w))
        return 0;
    end
    return 1;
  endfunction

  function automatic bit ra_ok(int h, int u, output longint unsigned want, output bit rac_word,
                               output bit near);
    ins_t x = db[u];
    longint unsigned w = x.t.addr >> 3;
    longint unsigned v;
    logic [7:0] sm[$];
    longint unsigned sd[$];
    bit must[$];
    bit iscst[$];
    int opt[$];
    bit ok = 0;
    rac_word = 0;
    near = 0;
    // Committed stores still to drain; one whose address came after the load's TG may be missed
    foreach (cst[h][i]) begin
      if (!cst[h][i].io && (cst[h][i].addr >> 3) == w) begin
        sm.push_back(cst[h][i].m);
        sd.push_back(cst[h][i].d);
        must.push_back(db[cst[h][i].uid].sta_t < x.tg_t);
        iscst.push_back(1);
      end
    end
    foreach (ra_prs[h][i]) begin
      if (ra_prs[h][i].w == w) begin
        bit kept = ra_prs[h][i].t < x.tg_t && rac_kept(h, ra_prs[h][i], x.tg_t);
        sm.push_back(ra_prs[h][i].m);
        sd.push_back(ra_prs[h][i].d);
        must.push_back(ra_prs[h][i].sta_t < x.tg_t && (ra_prs[h][i].t >= x.tg_t || kept));
        iscst.push_back(0);
        if (kept && ra_prs[h][i].t >= x.tg_t - 2 && (ra_prs[h][i].m & bytes_of(x.t.size, x.t.addr)) != 0)
          near = 1;
      end
    end
    foreach (inflight[h][i]) begin
      ins_t s = db[inflight[h][i]];
      if (inflight[h][i] == u) break;
      if (s.t.kind == K_ST && !s.t.io && !misal(s.t) && !s.src_inv && (s.t.addr >> 3) == w) begin
        sm.push_back(bytes_of(s.t.size, s.t.addr));
        sd.push_back(s.t.data << (8 * s.t.addr[2:0]));
        must.push_back(s.sta_t < x.tg_t);
        iscst.push_back(0);
      end
    end
    foreach (must[i]) if (!must[i]) opt.push_back(i);
    if (opt.size() > 8) opt = opt[opt.size()-8:opt.size()-1];
    for (int base = 0; base < 2; base++) begin
      longint unsigned bv = rd_word(w);
      if (base == 1) begin
        // Memory as it stood when the load read it in RES, three cycles after its TG
        bv = init_word(w);
        if (mem.exists(w) && !hist.exists(w)) bv = mem[w];
        if (hist.exists(w)) foreach (hist[w][i]) if (hist[w][i].t <= x.read_t + 3) bv = hist[w][i].v;
      end
      for (int c = 0; c < (1 << opt.size()); c++) begin
        bit sel[$];
        foreach (must[i]) sel.push_back(1);
        foreach (opt[j]) sel[opt[j]] = c[j];
        // Memory at the read already holds what had drained, and the rest is left out
        if (base == 1) foreach (iscst[i]) if (iscst[i]) sel[i] = 0;
        v = bv;
        foreach (sm[i]) if (sel[i]) for (int b = 0; b < 8; b++) if (sm[i][b]) v[b*8+:8] = sd[i][b*8+:8];
        if (base == 0 && c == (1 << opt.size()) - 1) want = extract(v, x.t.addr, x.t.size, x.t.uns, x.t.fp);
        if (x.wbval == extract(v, x.t.addr, x.t.size, x.t.uns, x.t.fp)) begin
          ok = 1;
          if (base == 1 || c != (1 << opt.size()) - 1) rac_word = 1;
        end
      end
    end
    return ok;
  endfunction

  task automatic do_commit();
    int lanes = 0;
    for (int n = 0; n < NH; n++) begin
      int h = (NH > 1) ? (n ^ prio) : 0;
      int per = 0;
      if (flushed_now[h]) continue;
      while (lanes < 4 && per < 3 && inflight[h].size() != 0 && $urandom_range(
          0, 7
      ) != 0) begin
        int   u = inflight[h][0];
        ins_t x = db[u];
        int   cause;
        bit   ee;
        if (!x.completed) break;
        if (x.t.kind == K_ST && !(x.sta_iss && x.std_iss) && !x.exc && !x.dexc && !misal(x.t)) break;
        if (ra[h]) begin
          // Pseudo-retirement
          if (x.t.kind == K_LD && !x.inv && !x.t.io && !x.t.shared && x.wb_seen && x.rdwe) begin
            longint unsigned want;
            bit rac_word;
            bit near;
            check(ra_ok(h, u, want, rac_word, near), $sformatf(
                  "runahead load uid %0d at %h returned %h, expected for example %h", u, x.t.addr,
                  x.wbval, want));
            if (rac_word) n_rac_hit++;
            if (near) n_rac_near++;
          end
          if (x.t.kind == K_AMO)
            check(x.inv || x.exc || x.dexc || misal(x.t) || x.t.io, "atomic in runahead completes INV");
          if (x.t.kind == K_ST && !x.t.io && !misal(x.t) && !x.exc && !x.dexc && !x.src_inv)
            ra_prs[h].push_back('{x.t.addr >> 3, bytes_of(x.t.size, x.t.addr),
                                x.t.data << (8 * x.t.addr[2:0]), cyc, x.sta_t, rac_log.size()});
          if (x.t.kind == K_ST && !x.t.io)
            rac_log.push_back('{cyc, h, x.t.addr >> 3, !misal(x.t) && !x.exc && !x.dexc && !x.src_inv});
          cm_valid_i[lanes] = 1;
          cm_hart_i[lanes] = h;
          cm_ra_i[lanes] = 1;
          cm_lq_i[lanes] = (x.lq >= 0);
          cm_lq_idx_i[lanes*5+:5] = (x.lq >= 0) ? x.lq : 0;
          cm_sq_i[lanes] = (x.sq >= 0);
          cm_sq_idx_i[lanes*5+:5] = (x.sq >= 0) ? x.sq : 0;
          void'(inflight[h].pop_front());
          retire(u);
          lanes++;
          per++;
          continue;
        end
        ee = exp_exc(x, cause);
        // The kill bus carries one hart flush a cycle, so a second hart waits for the next cycle
        if (flush_valid_i && ((x.replay && !x.dexc) || x.dexc || ee)) break;
        if (x.replay && !x.dexc) begin
          n_mark++;
          if (x.t.kind == K_LD && !x.t.io && mark_owed(h, u)) n_mark_owed++;
          check(can_mark.exists(u) || mark_cause(u), $sformatf(
                "mark of load uid %0d without a cause: addr %h read %0d kind %0d lq %0d",
                u,
                x.t.addr,
                x.read_t,
                x.t.kind,
                x.lq
                ));
          flush_valid_i = 1;
          flush_hart_i = h;
          flushed_now[h] = 1;
          hold_q[h] = 0;
          resv_v[h] = 0;
          kill_hart(h, -1, x.pidx);
          break;
        end
        if (x.dexc || ee) begin
          check(x.dexc && ee && x.dcause == cause && x.tval == x.t.addr, $sformatf(
                "trap uid %0d kind %0d: got exc %0d cause %0d tval %h, expected %0d cause %0d addr %h",
                u,
                x.t.kind,
                x.dexc,
                x.dcause,
                x.tval,
                ee,
                cause,
                x.t.addr
                ));
          if (misal(x.t)) n_misal++;
          flush_valid_i = 1;
          flush_hart_i = h;
          flushed_now[h] = 1;
          hold_q[h] = 0;
          resv_v[h] = 0;
          kill_hart(h, -1, x.pidx + 1);
          break;
        end
        check(!x.inv, $sformatf("INV completion outside runahead uid %0d", u));
        if (x.t.kind == K_LD && !x.t.io) check_mark_owed(h, u);
        case (x.t.kind)
          K_LD: begin
            if (x.rdwe) begin
              longint unsigned e;
              bit ok = 0;
              check(x.wb_seen, $sformatf("load uid %0d committed without its write", u));
              if (x.t.io) begin
                e  = extract(x.io_val, x.t.addr, x.t.size, x.t.uns, x.t.fp);
                ok = (x.wbval == e);
                n_io_ld++;
              end else if (x.t.shared) begin
                // Any value the word held from the load's read until now
                longint unsigned w = x.t.addr >> 3;
                e  = extract(rd_word(w), x.t.addr, x.t.size, x.t.uns, x.t.fp);
                ok = (x.wbval == e);
                if (!hist.exists(w)) hist[w] = {};
                for (int i = hist[w].size() - 1; i >= 0 && !ok; i--) begin
                  if (extract(hist[w][i].v, x.t.addr, x.t.size, x.t.uns, x.t.fp) == x.wbval) ok = 1;
                  if (hist[w][i].t < x.read_t - 2) break;
                end
                if (!ok && (hist[w].size() == 0 || hist[w][0].t >= x.read_t - 2))
                  ok = (extract(init_word(w), x.t.addr, x.t.size, x.t.uns, x.t.fp) == x.wbval);
                n_shared++;
                if (ok) check_load_order(h, u);
              end else begin
                e  = extract(view_word(h, x.t.addr >> 3), x.t.addr, x.t.size, x.t.uns, x.t.fp);
                ok = (x.wbval == e);
              end
              check(ok, $sformatf(
                    "load uid %0d hart %0d addr %h size %0d: got %h expected %h",
                    u,
                    h,
                    x.t.addr,
                    x.t.size,
                    x.wbval,
                    e
                    ));
            end
            n_commit_ld++;
          end
          K_ST: begin
            cst[h].push_back('{u, x.t.addr, x.t.size, bytes_of(x.t.size, x.t.addr),
                             x.t.data << (8 * x.t.addr[2:0]), x.t.io, 0});
            if (x.t.io) n_io_st++;
            n_commit_st++;
          end
          K_AMO: begin
            bit w = (x.t.size == 2);
            longint unsigned olds = x.lk_old >> (8 * x.t.addr[2:0]);
            longint unsigned oldv = w ? {{32{olds[31]}}, olds[31:0]} : olds;
            check(x.lk_seen, $sformatf("atomic uid %0d committed without the locked path", u));
            if (x.t.aop == A_SC) begin
              check(x.wbval == (x.lk_resv ? 0 : 1), $sformatf("SC result uid %0d", u));
              if (x.lk_resv) n_sc_ok++;
              else n_sc_fail++;
            end else begin
              check(x.wbval == oldv, $sformatf("atomic uid %0d rd %h expected %h", u, x.wbval, oldv
                    ));
            end
            n_amo++;
          end
          default: ;
        endcase
        if (x.sq >= 0) begin
          sq_lk_valid_i[lanes] = 1;
          sq_lk_idx_i[lanes*5+:5] = x.sq;
          sq_lk_uid[lanes] = u;
        end
        cm_valid_i[lanes] = 1;
        cm_hart_i[lanes] = h;
        cm_lq_i[lanes] = (x.lq >= 0);
        cm_lq_idx_i[lanes*5+:5] = (x.lq >= 0) ? x.lq : 0;
        cm_sq_i[lanes] = (x.sq >= 0);
        cm_sq_idx_i[lanes*5+:5] = (x.sq >= 0) ? x.sq : 0;
        if (x.t.kind == K_AMO || (x.t.kind == K_LD && x.t.io)) hold_q[h] = 0;
        void'(inflight[h].pop_front());
        retire(u);
        lanes++;
        per++;
      end
    end
    free_rows();

    // Show the next head in the cycle of the commits, as jc_rob does: its commit ports are
    // one cycle behind the commit decision that moves the head
    for (int h = 0; h < NH; h++) begin
      head_valid_i[h] = (inflight[h].size() != 0);
      head_id_i[h*7+:7] = (inflight[h].size() != 0) ? (db[inflight[h][0]].row * 4 + db[inflight[h][0]].slot) : 0;
    end
  endtask

  // ---------------------------------------------------------------- sample
  int lk_uid_pend [4];
  bit lk_resp_pend[4];

  task automatic sample ();
    // Completions
    for (int k = 0; k < 2; k++) begin
      if (mem_cmp_valid_o[k]) begin
        int h = mem_cmp_hart_o[k];
        int u = find_uid(h, mem_cmp_rob_id_o[k*7+:7]);
        if (u >= 0) begin
          ins_t x = db[u];
          x.completed = 1;
          if (x.cmp_t < 0) x.cmp_t = cyc;
          // The unit's report is kept apart from the exceptions the testbench itself caused
          if (mem_cmp_exc_o[k]) begin
            x.dexc   = 1;
            x.dcause = mem_cmp_cause_o[k*6+:6];
            x.tval   = mem_cmp_tval_o[k*64+:64];
            // A fault that the walk answered names the line that the answer gave
            if (x.wexc)
              check(mem_cmp_line_o[k*34+:34] == x.wline, $sformatf(
                    "uid %0d: walk fault completion names line %h, the answer gave %h", u,
                    mem_cmp_line_o[k*34+:34], x.wline));
          end
          if (mem_cmp_inv_o[k]) x.inv = 1;
          if (mem_cmp_replay_o[k]) x.replay = 1;
          db[u] = x;
        end
      end
    end
    // Register writes
    for (int k = 0; k < 2; k++) begin
      if (wb_valid_o[k]) begin
        int p = wb_prd_o[k*8+:8];
        int u = prd_uid[p];
        check(u >= 0 && db.exists(u) && db[u].alive, $sformatf(
              "write of register %0d that no live load holds (uid %0d inv %0d)", p, u, wb_inv_o[k]
              ));
        if (u >= 0 && db.exists(u) && db[u].alive) begin
          ins_t x = db[u];
          check(wb_fp_o[k] == x.t.fp, "register file of a load write");
          x.wb_seen = 1;
          x.wb_inv  = wb_inv_o[k];
          x.wbval   = wb_data_o[k*64+:64];
          if (wb_inv_o[k]) x.inv = 1;
          db[u] = x;
        end
      end
    end
    // Cancel in LW (E+3) of a load issued by the queue; without it the load writes in E+4
    for (int i = issued.size() - 1; i >= 0; i--) begin
      int u = issued[i].uid;
      int p = issued[i].pipe;
      if (issued[i].t == cyc - 3) begin
        issued[i].cancel = ld_cancel_o[p];
        if (db[u].alive) begin
          if (ld_cancel_o[p]) n_cancel++;
          check(!(ld_cancel_o[p] && db[u].lw_ok_t == cyc && (!ra[db[u].hart] || db[u].lw_hit_t == cyc)),
                $sformatf("cancel of load uid %0d on pipe %0d after the cache promised its outcome", u, p));
          check(!(!ld_cancel_o[p] && ra[db[u].hart] && db[u].lw_hit_t != cyc), $sformatf(
                "runahead load uid %0d on pipe %0d kept its wakeup without a promised hit", u, p));
          if (!ld_cancel_o[p] && ra[db[u].hart]) n_ra_wake++;
        end
      end else if (issued[i].t == cyc - 4) begin
        if (db[u].alive && db[u].rdwe && !issued[i].cancel) begin
          check(wb_valid_o[p] && !wb_inv_o[p] && (wb_prd_o[p*8+:8] == db[u].prd), $sformatf(
                "load uid %0d on pipe %0d not cancelled in E+3 and not written valid in E+4: wb %0d inv %0d prd %0d/%0d",
                u, p, wb_valid_o[p], wb_inv_o[p], wb_prd_o[p*8+:8], db[u].prd));
        end
        issued.delete(i);
      end else if (issued[i].t < cyc - 4) issued.delete(i);
    end
    // DTLB requests for the next cycle
    for (int p = 0; p < 2; p++) begin
      tlbq[p].v = dtlb_valid_o[p];
      if (dtlb_valid_o[p]) begin
        tlbq[p].uid   = find_uid(dtlb_hart_o[p], dtlb_rob_id_o[p*7+:7]);
        tlbq[p].vpage = dtlb_vpage_o[p*29+:29];
        tlbq[p].addr  = dtlb_addr_o[p*41+:41];
        tlbq[p].store = dtlb_store_o[p];
        if (tlbq[p].uid >= 0) begin
          ins_t x = db[tlbq[p].uid];
          check(dtlb_addr_o[p*41+:41] == x.t.addr[40:0], $sformatf("address of uid %0d", tlbq[p].uid
                ));
          if (x.t.kind == K_ST || x.t.kind == K_AMO) x.sta_iss = 1;
          db[tlbq[p].uid] = x;
        end
      end
    end
    // Loads at TG and forwarding in DA
    for (int p = 0; p < 2; p++) begin
      if (dcq[p].size() != 0 && dcq[p][$].t == cyc - 1) begin
        dcq[p][$].fm = dc_da_fwd_mask_o[p*8+:8];
        dcq[p][$].fd = dc_da_fwd_data_o[p*64+:64];
        dcq[p][$].stall = dc_da_fwd_stall_o[p];
        if (dc_da_fwd_stall_o[p]) n_fwd_wait++;
        check_full_forward(p, dcq[p][$]);
      end
      if (dc_tg_valid_o[p]) begin
        int u = find_uid(dc_tg_hart_o[p], dc_tg_rob_id_o[p*7+:7]);
        check(u >= 0, "load at TG that the testbench does not hold");
        if (u >= 0) begin
          ins_t x = db[u];
          check(
              dc_tg_paddr_o[p*40+:40] == x.t.addr[39:0] && dc_tg_lq_idx_o[p*5+:5] == x.lq &&
                dc_tg_size_o[p*2+:2] == x.t.size,
              $sformatf("load uid %0d at TG: address %h", u, dc_tg_paddr_o[p*40+:40]));
          x.read_t = cyc;
          x.tg_t = cyc;
          x.ld_iss = 1;
          db[u] = x;
          dcq[p].push_back('{u, x.lq, cyc, dc_tg_paddr_o[p*40+:40], x.t.size, dc_tg_unsigned_o[p],
                           dc_tg_ra_o[p], 8'h00, 64'h0, 1'b0, 0, 1'b0});
        end
      end
    end
    // Store data issue
    if (p5_valid_i && p5_kind_i == 2) begin
      int u = find_uid(p5_hart_i, p5_rob_id_i);
      if (u >= 0) begin
        ins_t x = db[u];
        x.std_iss = 1;
        if (x.std_t < 0) x.std_t = cyc;
        db[u] = x;
      end
    end
    for (int k = 0; k < 2; k++)
      if (lev_valid_i[k])
        evlog.push_back('{cyc, lev_hart_i[k], lev_kind_i[k], {lev_line_i[k*34+:34], 6'd0}, 8'hFF, 0,
                          shown_head(0), shown_head(1)});
    if (dut.staw_valid[1] && dut.staw_out[5:3] == 0) begin
      int sh = dut.staw_hart[1];
      int su2 = find_uid(sh, dut.u_sq.sq_rob_q[dut.staw_idx[9:5]*7+:7]);
      if (su2 >= 0) begin
        ins_t y = db[su2];
        y.sta_t = cyc;
        db[su2] = y;
      end
      if (su2 >= 0)
        evlog.push_back('{cyc, sh, 2, {dut.staw_pa[73:37], 3'd0}, dut.staw_bm[15:8], su2, -1, -1});
    end
    while (evlog.size() != 0 && evlog[0].t < cyc - 400) void'(evlog.pop_front());
    // Store address at TG may justify marks of younger loads
    if (dut.staw_valid[1] && dut.staw_out[5:3] == 0) begin
      int h = dut.staw_hart[1];
      int su = find_uid(h, dut.u_sq.sq_rob_q[dut.staw_idx[9:5]*7+:7]);
      if (su >= 0) begin
        bit after = 0;
        foreach (inflight[h][i]) begin
          int   u = inflight[h][i];
          ins_t x = db[u];
          if (u == su) after = 1;
          else if (after && x.t.kind == K_LD && x.read_t >= 0 && ((x.t.addr >> 3) == (db[su].t.addr >> 3)) &&
                   ((bytes_of(
                  x.t.size, x.t.addr
              ) & bytes_of(
                  db[su].t.size, db[su].t.addr
              )) != 0))
            can_mark[u] = 1;
        end
      end
    end
    // Fill handshake
    if (fl_valid_i && fl_ready_o) begin
      for (int i = 0; i < mshr.size(); i++) begin
        if (mshr[i].lq == fl_lq_idx_i && db[mshr[i].uid].alive && mshr[i].t <= cyc) begin
          int u = mshr[i].uid;
          ins_t x = db[u];
          x.read_t = cyc;
          if (fl_err_i) begin
            x.exc   = 1;
            x.cause = 5;
          end
          db[u] = x;
          if (fl_noinst_i) begin
            can_mark[u] = 1;
            n_noinst++;
          end
          n_fill++;
          mshr.delete(i);
          break;
        end
      end
    end
    // Drain handshake: the oldest unsent committed store of its hart
    if (dr_valid_o && dr_ready_i[dr_hart_o]) begin
      int h = dr_hart_o;
      int j = -1;
      if (NH == 2 && dr_stall[1-h] > 0) n_drain_pass++;
      foreach (cst[h][i]) if (!cst[h][i].sent && j < 0) j = i;
      check(
          j >= 0 && !cst[h][j].io && (cst[h][j].addr >> 3) == 64'(dr_paddr_o) && cst[h][j].m == dr_mask_o &&
            ((cst[h][j].d ^ dr_data_o) & {{8{dr_mask_o[7]}}, {8{dr_mask_o[6]}}, {8{dr_mask_o[5]}},
              {8{dr_mask_o[4]}}, {8{dr_mask_o[3]}}, {8{dr_mask_o[2]}}, {8{dr_mask_o[1]}},
              {8{dr_mask_o[0]}}}) == 0,
          $sformatf("drain of hart %0d: address %h mask %h", h, {dr_paddr_o, 3'b000}, dr_mask_o));
      if (j >= 0) begin
        cst[h][j].sent = 1;
        drains.push_back('{cst[h][j].uid, dr_sq_idx_o, h, {dr_paddr_o, 3'b000}, dr_mask_o, dr_data_o,
                         cyc + $urandom_range(1, 8)});
      end
      n_drain++;
    end
    // I/O write handshake: in order with the hart's other stores
    if (io_wr_req_valid_o && io_wr_req_ready_i) begin
      int h = io_wr_req_hart_o;
      int j = -1;
      foreach (cst[h][i]) if (!cst[h][i].sent && j < 0) j = i;
      check(
          j >= 0 && cst[h][j].io && io_wr_req_addr_o == cst[h][j].addr[39:0] && io_wr_req_strb_o == cst[h][j].m,
          $sformatf("I/O write of hart %0d at %h", h, io_wr_req_addr_o));
      if (j >= 0) begin
        longint unsigned w = io_word(io_wr_req_addr_o >> 3);
        for (int b = 0; b < 8; b++) if (io_wr_req_strb_o[b]) w[b*8+:8] = io_wr_req_data_o[b*8+:8];
        iomem[io_wr_req_addr_o>>3] = w;
        cst[h].delete(j);
      end
      io_b_out[h]++;
      bq.push_back('{h, cyc + $urandom_range(2, 15)});
    end
    // I/O read handshake: at the head, held, after the hart's I/O stores have their response
    if (io_rd_req_valid_o && io_rd_req_ready_i) begin
      int h = io_rd_req_hart_o;
      int u = head_uid(h);
      bit pend = 0;
      foreach (cst[h][i]) if (cst[h][i].io) pend = 1;
      check(
          u >= 0 && db[u].t.kind == K_LD && db[u].t.io && io_rd_req_addr_o == db[u].t.addr[39:0] &&
            hold_ack_i[h] && io_b_out[h] == 0 && !pend,
          $sformatf("I/O read of hart %0d", h));
      iord = '{1, u, cyc + $urandom_range(2, 10), h, io_rd_req_addr_o};
    end
    // Locked request: at the head, held, after the hart's stores drained
    if (lk_req_valid_o && lk_req_ready_i) begin
      int h = lk_req_hart_o;
      int u = head_uid(h);
      check(
          u >= 0 && db[u].t.kind == K_AMO && lk_req_paddr_o == db[u].t.addr[39:0] && hold_ack_i[h] &&
            cst[h].size() == 0 && !ra[h],
          $sformatf("locked request of hart %0d", h));
      lk = '{
          1,
          u,
          cyc + $urandom_range(2, 8),
          h,
          lk_req_paddr_o,
          (lk_req_kind_o == 0) ? 0 : (lk_req_kind_o == 1) ? 1 : 2,
          0,
          0,
          0
      };
    end
    // Locked write the cycle after the response of an SC or AMO
    if (lk.v && lk.rsp && lk.t == cyc - 1) begin
      ins_t x = db[lk.uid];
      logic [7:0] m = bytes_of(x.t.size, x.t.addr);
      longint unsigned sh = 8 * x.t.addr[2:0];
      longint unsigned nv = amo_calc(x.t.aop, x.t.size == 2, x.lk_old >> sh, x.t.data) << sh;
      bit wr = !x.lk_err && (x.t.aop != A_SC || x.lk_resv);
      check(lk_wr_valid_o, "locked write after an SC or AMO response");
      check(lk_wr_mask_o == (wr ? m : 8'h00), $sformatf("locked write mask of uid %0d", lk.uid));
      if (wr) begin
        check(
            ((lk_wr_data_o ^ nv) & {{8{m[7]}}, {8{m[6]}}, {8{m[5]}}, {8{m[4]}}, {8{m[3]}}, {8{m[2]}},
                                       {8{m[1]}}, {8{m[0]}}}) == 0,
            $sformatf("locked write data of uid %0d op %0d", lk.uid, x.t.aop));
        wr_bytes(lk_req_paddr_o >> 3, lk_wr_mask_o, lk_wr_data_o);
        lev_pend_h.push_back(lk.h);
        lev_pend_line.push_back(x.t.addr >> 6);
        lev_pend_kind.push_back(1);
        for (int h = 0; h < NH; h++) begin
          if (h != lk.h) may_mark(h, x.t.addr, 1, 8'hFF, -1);
          if (h != lk.h && resv_v[h] && resv_line[h] == (x.t.addr >> 6)) resv_v[h] = 0;
        end
      end
      lk.v = 0;
    end
    // Trace lookups of the previous cycle
    for (int j = 0; j < 4; j++) begin
      if (lk_resp_pend[j]) begin
        ins_t x = db[lk_uid_pend[j]];
        bit st = (x.t.kind == K_ST) || (x.t.kind == K_AMO && x.t.aop != A_LR && x.t.aop != A_SC) ||
            (x.t.kind == K_AMO && x.t.aop == A_SC && x.lk_resv);
        logic [7:0] m = bytes_of(x.t.size, x.t.addr);
        longint unsigned d = (x.t.kind == K_AMO && x.t.aop != A_SC) ? (amo_calc(
            x.t.aop, x.t.size == 2, x.lk_old >> (8 * x.t.addr[2:0]), x.t.data
        ) << (8 * x.t.addr[2:0])) : (x.t.data << (8 * x.t.addr[2:0]));
        longint unsigned dm = {
          {8{m[7]}}, {8{m[6]}}, {8{m[5]}}, {8{m[4]}}, {8{m[3]}}, {8{m[2]}}, {8{m[1]}}, {8{m[0]}}
        };
        check(
            sq_lk_store_o[j] == st && (!st || (sq_lk_addr_o[j*64+:64] == x.t.addr && sq_lk_mask_o[j*8+:8] == m &&
              ((sq_lk_data_o[j*64+:64] ^ d) & dm) == 0)),
            $sformatf(
            "trace lookup of uid %0d: store %0d addr %h mask %h data %h",
            lk_uid_pend[j],
            sq_lk_store_o[j],
            sq_lk_addr_o[j*64+:64],
            sq_lk_mask_o[j*8+:8],
            sq_lk_data_o[j*64+:64]
            ));
      end
      lk_resp_pend[j] = sq_lk_valid_i[j];
      lk_uid_pend[j]  = sq_lk_uid[j];
    end
    // Drain done: nothing committed is left
    for (int h = 0; h < NH; h++) begin
      if (drain_done_o[h])
        check(cst_n[h] == 0 && iob_n[h] == 0 && !dr_fill_wait_i[h], $sformatf("drain done of hart %0d", h));
      check(lq_used_o[h*6+:6] >= cnt_lq[h] && sq_used_o[h*6+:6] >= cnt_sq[h], $sformatf(
            "use counts of hart %0d: %0d %0d held %0d %0d",
            h,
            lq_used_o[h*6+:6],
            sq_used_o[h*6+:6],
            cnt_lq[h],
            cnt_sq[h]
            ));
    end
    slot_at[0][cyc] = slot_req_o[0];
    slot_at[1][cyc] = slot_req_o[1];
    if (slot_at[0].exists(cyc - 8)) slot_at[0].delete(cyc - 8);
    if (slot_at[1].exists(cyc - 8)) slot_at[1].delete(cyc - 8);
  endtask

  // Live entries of a hart in the LQ (1) or the SQ (0)
  function automatic int count_q(int h, bit lq);
    int n = 0;
    foreach (inflight[h][i]) begin
      ins_t x = db[inflight[h][i]];
      if (lq ? (x.lq >= 0) : (x.sq >= 0)) n++;
    end
    return n;
  endfunction

  // Load-load order of RVWMO on words the hart never stores to: a load may not return an older
  // version of a byte than a load before it in program order. Each committed load raises the
  // floor of its bytes to the oldest version its value allows, and fails when the newest
  // version its value allows is below the floor.
  int ord_floor[NH][longint unsigned];

  task automatic check_load_order(int h, int u);
    ins_t x = db[u];
    longint unsigned w = x.t.addr >> 3;
    logic [7:0] m = bytes_of(x.t.size, x.t.addr);
    int lo = -1;
    int hi = -1;
    int n = hist.exists(w) ? hist[w].size() : 0;
    for (int i = 0; i <= n; i++) begin
      longint unsigned v = (i == 0) ? init_word(w) : hist[w][i-1].v;
      if (extract(v, x.t.addr, x.t.size, x.t.uns, x.t.fp) == x.wbval) begin
        if (lo < 0) lo = i;
        hi = i;
      end
    end
    if (lo < 0) return;
    for (int b = 0; b < 8; b++) begin
      longint unsigned key = w * 8 + b;
      if (!m[b]) continue;
      if (ord_floor[h].exists(key)) begin
        n_ord++;
        check(hi >= ord_floor[h][key], $sformatf(
              "load uid %0d hart %0d at %h returned version %0d of byte %0d after an older load saw version %0d",
              u, h, x.t.addr, hi, b, ord_floor[h][key]));
        if (lo > ord_floor[h][key]) n_ord_newer++;
        if (lo > ord_floor[h][key]) ord_floor[h][key] = lo;
      end else ord_floor[h][key] = lo;
    end
  endtask

  // Mark owed: a line event of the load's line at or after its last TG, three or more cycles
  // before it reported its completion, must have marked it. A line that leaves (kind 0) does not
  // mark the load that its hart's ROB head showed in the event's cycle.
  int n_mark_owed;
  int n_head_exempt;

  function automatic bit mark_owed(int h, int u, bit count_exempt = 0);
    ins_t x = db[u];
    bit exempt = 0;
    if (x.tg_t < 0 || x.cmp_t < 0) return 0;
    foreach (evlog[i]) begin
      evl_t e = evlog[i];
      if (e.kind != 0 && !(e.kind == 1 && e.h != h)) continue;
      if ((e.a >> 6) != (x.t.addr >> 6) || e.t < x.tg_t || e.t + 3 > x.cmp_t) continue;
      if (e.kind == 0 && (h == 0 ? e.head0 : e.head1) == u) exempt = 1;
      else return 1;
    end
    if (count_exempt && exempt) n_head_exempt++;
    return 0;
  endfunction

  function automatic void check_mark_owed(int h, int u);
    ins_t x = db[u];
    check(!mark_owed(h, u, 1), $sformatf(
          "load uid %0d hart %0d at %h committed unmarked after a line event between its TG %0d and its completion %0d",
          u, h, x.t.addr, x.tg_t, x.cmp_t));
  endfunction

  // Full forward owed: the youngest older overlapping store of the hart covers the load, its
  // address was known by the load's EX and its data two cycles before the load's TG
  function automatic void check_full_forward(int p, dcr_t r);
    ins_t x;
    int h;
    int t_tg;
    logic [7:0] lb;
    if (!db.exists(r.uid)) return;
    x = db[r.uid];
    h = x.hart;
    t_tg = r.t;
    lb = bytes_of(x.t.size, x.t.addr);
    if (!x.alive || r.ra || x.ra || ra[h] || x.t.io || misal(x.t) || x.t.kind != K_LD) return;
    for (int i = inflight[h].size() - 1; i >= 0; i--) begin
      ins_t s;
      logic [7:0] sb;
      longint unsigned sd;
      if (inflight[h][i] >= r.uid) continue;
      s = db[inflight[h][i]];
      if (s.t.kind == K_AMO && s.sq >= 0) return;
      if (s.t.kind != K_ST) continue;
      if (s.t.io || misal(s.t) || s.exc || s.src_inv) return;
      if (s.sta_ok_t < 0 || s.sta_ok_t > t_tg - 1) return;
      sb = bytes_of(s.t.size, s.t.addr);
      if ((s.t.addr >> 3) != (x.t.addr >> 3) || (sb & lb) == 0) continue;
      if ((sb & lb) != lb || s.std_t < 0 || s.std_t > t_tg - 2) return;
      sd = s.t.data << (8 * s.t.addr[2:0]);
      n_fwd_must++;
      check(!r.stall && (r.fm & lb) == lb, $sformatf(
            "load uid %0d on pipe %0d not forwarded from store uid %0d: stall %0d mask %h, bytes %h, address at %0d, data at %0d, load TG %0d",
            r.uid, p, inflight[h][i], r.stall, r.fm, lb, s.sta_ok_t, s.std_t, t_tg));
      for (int b = 0; b < 8; b++) begin
        if (lb[b] && r.fm[b])
          check(r.fd[b*8+:8] == sd[b*8+:8], $sformatf(
                "load uid %0d forwarded byte %0d %h, store uid %0d wrote %h", r.uid, b, r.fd[b*8+:8],
                inflight[h][i], sd[b*8+:8]));
      end
      return;
    end
  endfunction

  // ---------------------------------------------------------------- reset of the models
  task automatic clear_models();
    for (int h = 0; h < NH; h++) begin
      foreach (inflight[h][i]) retire(inflight[h][i]);
      inflight[h].delete();
      cst[h].delete();
      io_b_out[h] = 0;
      ra[h] = 0;
      ra_prs[h].delete();
      rac_log.delete();
      hold_q[h] = 0;
      hold_t[h] = -1;
      resv_v[h] = 0;
      live_mask[h] = '0;
      pc[h] = prog[h].size();
    end
    for (int t = 0; t < 16; t++) tag_used[t] = 0;
    foreach (row_used[r]) row_used[r] = 0;
    iq.delete();
    issued.delete();
    walks.delete();
    dcq[0].delete();
    dcq[1].delete();
    mshr.delete();
    drains.delete();
    done_q.delete();
    bq.delete();
    iord.v = 0;
    lk.v = 0;
    tlbq[0].v = 0;
    tlbq[1].v = 0;
    lev_pend_h.delete();
    lev_pend_line.delete();
    lev_pend_kind.delete();
    foreach (lk_resp_pend[j]) lk_resp_pend[j] = 0;
    for (int h = 0; h < NH; h++) ord_floor[h].delete();
    ra_active_i = '0;
  endtask

  // ---------------------------------------------------------------- main
  int seed;
  int idle;
  int cnt_lq[NH];
  int cnt_sq[NH];
  int cst_n [NH];
  int iob_n [NH];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (prd_uid[p]) prd_uid[p] = -1;
    foreach (preg_used[p]) preg_used[p] = 0;
    drive_defaults();
    head_valid_i = '0;
    head_id_i = '0;
    hold_ack_i = '0;
    dr_fill_wait_i = '0;
    ra_active_i = '0;
    dr_ready_i = '0;
    for (int h = 0; h < NH; h++) dr_stall[h] = 0;
    io_wr_req_ready_i = 0;
    io_rd_req_ready_i = 0;
    lk_req_ready_i = 0;
    clear_models();
    $display("tb_jc_lsu: NUM_HARTS=%0d, %0d cycles of traffic, seed %0d", NH, CYCLES, seed);
    repeat (3) @(negedge clk_i);
    rst_ni = 1;
    run_traffic = 1;
    for (int phase = 0; phase < 2; phase++) begin
      for (int c = 0; c < CYCLES / 2; c++) begin
        @(negedge clk_i);
        cycle_step();
        if (c % 2000 == 1999)
          $display(
              "tb_jc_lsu: cycle %0d, %0d loads and %0d stores committed, %0d checks",
              cyc,
              n_commit_ld,
              n_commit_st,
              passed
          );
      end
      // Quiesce, then check that every entry came back
      run_traffic = 0;
      idle = 0;
      for (int c = 0; c < 4000 && idle < 40; c++) begin
        bit busy;
        busy = 0;
        @(negedge clk_i);
        cycle_step();
        for (int h = 0; h < NH; h++)
        if (inflight[h].size() != 0 || cst[h].size() != 0 || ra[h]) busy = 1;
        if (drains.size() != 0 || bq.size() != 0) busy = 1;
        idle = busy ? 0 : idle + 1;
      end
      check(idle >= 40, "traffic drained");
      if (idle < 40)
        $display(
            "tb_jc_lsu: stuck: cst %0d %0d drains %0d bq %0d ra %0d %0d inflight %0d %0d",
            cst[0].size(),
            cst[NH-1].size(),
            drains.size(),
            bq.size(),
            ra[0],
            ra[NH-1],
            inflight[0].size(),
            inflight[NH-1].size()
        );
      if (idle < 40)
        for (int h = 0; h < NH; h++)
        if (inflight[h].size() != 0) begin
          ins_t x = db[inflight[h][0]];
          $display("tb_jc_lsu: hart %0d first uids %0d %0d exists %0d uid_next %0d", h,
                   inflight[h][0], inflight[h][1], db.exists(inflight[h][0]), uid_next);
          $display(
              "tb_jc_lsu: hart %0d stuck at uid %0d kind %0d aop %0d io %0d addr %h cmp %0d lq %0d sq %0d ra %0d cst %0d",
              h, inflight[h][0], x.t.kind, x.t.aop, x.t.io, x.t.addr, x.completed, x.lq, x.sq,
              ra[h], cst[h].size());
        end
      check(
          lq_used_o == '0 && sq_used_o == '0 && lq_free_cnt_o == 4 && sq_free_cnt_o == 4 && drain_done_o == '1,
          $sformatf(
          "all entries free after drain: lq_used %h sq_used %h offers %0d %0d",
          lq_used_o,
          sq_used_o,
          lq_free_cnt_o,
          sq_free_cnt_o
          ));
      if (phase == 0) begin
        // Reset in the middle of traffic, then traffic from the first cycle after it
        run_traffic = 1;
        repeat (300) begin
          @(negedge clk_i);
          cycle_step();
        end
        rst_ni = 0;
        @(negedge clk_i);
        drive_defaults();
        clear_models();
        @(negedge clk_i);
        rst_ni = 1;
        $display("tb_jc_lsu: reset in mid-traffic at cycle %0d", cyc);
      end
    end
    check(
        n_commit_ld > 0 && n_commit_st > 0 && n_fwd_full > 0 && n_fwd_wait > 0 && n_cross > 0 && n_misal > 0 &&
          n_kill_br > 0 && n_flush > 0 && n_amo > 0 && n_sc_fail > 0 && n_io_ld > 0 && n_io_st > 0 && n_drain > 0 &&
          n_fill > 0 && n_noinst > 0 && n_pfault > 0 && n_twait > 0 && n_cancel > 0 && n_ra > 0 && n_mark > 0 &&
          n_sc_ok > 0 && n_late > 0 && n_err_mark > 0 && n_src_inv > 0 && n_fwd_must > 0 && n_ord_newer > 0 && n_mark_owed > 0 &&
          n_fwd_size[0] > 0 && n_fwd_size[1] > 0 && n_fwd_size[2] > 0 && n_fwd_size[3] > 0 &&
          n_shared > 0 && n_ra_wake > 0 && n_head_exempt > 0 && (NH == 1 || n_drain_pass > 0),
        "every scenario occurred");
    $display(
        "tb_jc_lsu: loads %0d stores %0d full forwards %0d (B %0d H %0d W %0d D %0d) forward stalls %0d",
        n_commit_ld, n_commit_st, n_fwd_full, n_fwd_size[0], n_fwd_size[1], n_fwd_size[2],
        n_fwd_size[3], n_fwd_wait);
    $display("tb_jc_lsu: full forwards owed by the forwarding rule and checked %0d", n_fwd_must);
    $display("tb_jc_lsu: loads marked for a line event between TG and completion %0d", n_mark_owed);
    $display("tb_jc_lsu: loads left unmarked at their ROB head by a line that left %0d", n_head_exempt);
    $display("tb_jc_lsu: outside writes after a back-invalidate %0d, load-load order checks %0d (%0d saw a newer version)",
             n_ext_wr, n_ord, n_ord_newer);
    $display(
        "tb_jc_lsu: marks %0d page crossings %0d misaligned %0d mispredicts %0d flushes %0d atomics %0d (SC ok %0d fail %0d)",
        n_mark, n_cross, n_misal, n_kill_br, n_flush, n_amo, n_sc_ok, n_sc_fail);
    $display(
        "tb_jc_lsu: I/O loads %0d I/O stores %0d drains %0d fills %0d not installed %0d faults %0d walks %0d cancels %0d",
        n_io_ld, n_io_st, n_drain, n_fill, n_noinst, n_pfault, n_twait, n_cancel);
    $display(
        "tb_jc_lsu: runahead periods %0d, runahead loads that missed an older store %0d, shared loads %0d",
        n_ra, n_rac_hit, n_shared);
    $display("tb_jc_lsu: runahead loads that kept their wakeup %0d", n_ra_wake);
    $display("tb_jc_lsu: drains while the other hart's drain queue was full %0d", n_drain_pass);
    $display("tb_jc_lsu: runahead loads owed a store that left the SQ one or two cycles before TG %0d",
             n_rac_near);
    $display("tb_jc_lsu: data errors after a promised outcome %0d, INV-source micro-ops %0d", n_late, n_src_inv);
    $display("tb_jc_lsu: loads ended by an error mark of jc_dc %0d", n_err_mark);
    $display("tb_jc_lsu: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_jc_lsu: %0d checks failed", failed);
    $finish;
  end

  task automatic cycle_step();
    drive_defaults();
    prio = ~prio;
    for (int h = 0; h < NH; h++) if (!ra[h]) ra_active_i[h] = 0;
    if (rst_ni) begin
      for (int h = 0; h < NH; h++) begin
        cnt_lq[h] = count_q(h, 1);
        cnt_sq[h] = count_q(h, 0);
        cst_n[h]  = cst[h].size();
        iob_n[h]  = io_b_out[h];
      end
      do_kills();
      do_ra();
      do_dispatch();
      do_issue();
      do_tlb();
      do_dc();
      do_mem();
      do_commit();
      for (int h = 0; h < NH; h++) if (ra_exit_i[h]) ra[h] = 0;
      #1;
      sample ();
    end
    cyc++;
  endtask

endmodule
