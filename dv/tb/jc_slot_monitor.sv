// Commit slot monitor

module jc_slot_monitor #(
    parameter int NUM_HARTS = 2,
    parameter int INQ_CNT_W = 6
) (
    clk_i,
    rst_ni,
    ds_alloc_i,
    ds_hart_i,
    ds_row_i,
    ds_valid_i,
    ds_uop_i,
    nonempty_i,
    head_row_i,
    hd_live_i,
    hd_cmp_i,
    hd_kind_i,
    act_i,
    mask_i,
    blocked_i,
    cap_i,
    ra_mode_i,
    l1i_miss_i,
    itlb_wait_i,
    inq_count_i,
    mispredict_i,
    mispredict_hart_i,
    flush_valid_i,
    flush_hart_i,
    head_load_i,
    load_miss_i,
    ds_held_i,
    ds_held_hart_i,
    ds_rob_short_i,
    ds_lq_short_i,
    ds_sq_short_i,
    trc_valid_i,
    trc_hart_i,
    trc_pc_i,
    trc_st_valid_i,
    trc_st_addr_i
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_apb.vh"
  `include "jc_rob_defs.vh"

  localparam int NH = NUM_HARTS;
  localparam int SL = ROB_SLOTS;
  localparam int LN = COMMIT_W;
  localparam int ENTRIES = ROB_ROWS * ROB_SLOTS;
  localparam int YOUNG_CYCLES = 6;

  input logic clk_i;
  input logic rst_ni;

  // Dispatch into the ROB
  input logic ds_alloc_i;
  input logic [HART_W-1:0] ds_hart_i;
  input logic [ROB_ROW_W-1:0] ds_row_i;
  input logic [SL-1:0] ds_valid_i;
  input logic [SL*DU_W-1:0] ds_uop_i;

  // Head rows and the commit choice
  input logic [NH-1:0] nonempty_i;
  input logic [NH*ROB_ROW_W-1:0] head_row_i;
  input logic [NH*SL-1:0] hd_live_i;
  input logic [NH*SL-1:0] hd_cmp_i;
  input logic [NH*SL*ROB_KIND_W-1:0] hd_kind_i;
  input logic [NH*ACT_W-1:0] act_i;
  input logic [NH*SL-1:0] mask_i;
  input logic [NH-1:0] blocked_i;
  input logic [NH*ROB_CAP_W-1:0] cap_i;
  input logic [NH-1:0] ra_mode_i;

  // Front end and redirects
  input logic [NH-1:0] l1i_miss_i;
  input logic [NH-1:0] itlb_wait_i;
  input logic [NH*INQ_CNT_W-1:0] inq_count_i;
  input logic mispredict_i;
  input logic [HART_W-1:0] mispredict_hart_i;
  input logic flush_valid_i;
  input logic [HART_W-1:0] flush_hart_i;

  // Head load on an L1D miss
  input logic [NH-1:0] head_load_i;
  input logic [NH-1:0] load_miss_i;

  // Group that dispatch holds back, and what it lacks
  input logic ds_held_i;
  input logic [HART_W-1:0] ds_held_hart_i;
  input logic ds_rob_short_i;
  input logic ds_lq_short_i;
  input logic ds_sq_short_i;

  // Commit trace, to start and stop counting
  input logic [LN-1:0] trc_valid_i;
  input logic [LN*HART_W-1:0] trc_hart_i;
  input logic [LN*64-1:0] trc_pc_i;
  input logic [LN-1:0] trc_st_valid_i;
  input logic [LN*64-1:0] trc_st_addr_i;

  // Causes of a lost slot
  typedef enum int {
    C_RUNAHEAD,
    C_FLUSH,
    C_EMPTY_L1I,
    C_EMPTY_MISPREDICT,
    C_EMPTY_FLUSH,
    C_EMPTY_HELD_ROB,
    C_EMPTY_HELD_LQ,
    C_EMPTY_HELD_SQ,
    C_EMPTY_HELD_IQ,
    C_EMPTY_OTHER_ROB,
    C_EMPTY_OTHER_LQ,
    C_EMPTY_OTHER_SQ,
    C_EMPTY_OTHER_IQ,
    C_EMPTY_RENAME,
    C_EMPTY_FETCH,
    C_ROW_PARTIAL,
    C_HEAD_YOUNG,
    C_HEAD_LOAD_MISS,
    C_HEAD_LOAD,
    C_HEAD_STORE,
    C_HEAD_MULDIV,
    C_HEAD_FP,
    C_HEAD_BRANCH,
    C_HEAD_OTHER,
    C_HEAD_SERIAL,
    C_TRAP,
    C_BRANCH_LIMIT,
    C_COMMIT_CAP,
    C_OTHER_HART,
    C_UNKNOWN,
    C_COUNT
  } cause_t;

  function automatic string cause_name(cause_t cause);
    case (cause)
      C_RUNAHEAD: return "hart in runahead (pseudo-retirement)";
      C_FLUSH: return "hart flush in the commit pipeline";
      C_EMPTY_L1I: return "ROB empty, L1I or ITLB miss";
      C_EMPTY_MISPREDICT: return "ROB empty, refill after a mispredict";
      C_EMPTY_FLUSH: return "ROB empty, refill after a hart flush";
      C_EMPTY_HELD_ROB: return "ROB empty, own group held, no ROB row";
      C_EMPTY_HELD_LQ: return "ROB empty, own group held, LQ full";
      C_EMPTY_HELD_SQ: return "ROB empty, own group held, SQ full";
      C_EMPTY_HELD_IQ: return "ROB empty, own group held, issue queue full";
      C_EMPTY_OTHER_ROB: return "ROB empty, other hart's group held, no ROB row";
      C_EMPTY_OTHER_LQ: return "ROB empty, other hart's group held, LQ full";
      C_EMPTY_OTHER_SQ: return "ROB empty, other hart's group held, SQ full";
      C_EMPTY_OTHER_IQ: return "ROB empty, other hart's group held, issue queue full";
      C_EMPTY_RENAME: return "ROB empty, instruction queue not empty";
      C_EMPTY_FETCH: return "ROB empty, instruction queue empty";
      C_ROW_PARTIAL: return "head row held fewer slots";
      C_HEAD_YOUNG: return "head dispatched under 6 cycles ago";
      C_HEAD_LOAD_MISS: return "head load waits on an L1D miss";
      C_HEAD_LOAD: return "head load, other wait";
      C_HEAD_STORE: return "head store or atomic";
      C_HEAD_MULDIV: return "head multiply or divide";
      C_HEAD_FP: return "head FP operation";
      C_HEAD_BRANCH: return "head branch or jump";
      C_HEAD_OTHER: return "head ALU or other operation";
      C_HEAD_SERIAL: return "head CSR, fence or system operation";
      C_TRAP: return "trap, interrupt or replay at the head";
      C_BRANCH_LIMIT: return "second branch in the row";
      C_COMMIT_CAP: return "commit cap";
      C_OTHER_HART: return "lanes taken by the other hart";
      default: return "unclassified";
    endcase
  endfunction

  // Functional unit and dispatch cycle of every ROB entry
  logic [FU_W-1:0] entry_fu[ENTRIES];
  longint unsigned entry_cycle[ENTRIES];

  // Counts per hart
  longint unsigned cycle;
  longint unsigned cycles[NH];
  longint unsigned committed[NH];
  longint unsigned lost[NH][C_COUNT];
  bit running[NH];
  bit ended[NH];
  longint unsigned start_pc;
  bit refill_mispredict[NH];
  bit refill_flush[NH];
  longint unsigned tohost[NH];

  // Finds each program's exit word. With +slots_start_pc=HEX every hart starts counting at its
  // first commit of that PC, to measure one phase of a program.
  initial begin
    string elf;
    if (!$value$plusargs("slots_start_pc=%h", start_pc)) start_pc = 0;
    for (int h = 0; h < NH; h++) begin
      tohost[h] = 0;
      running[h] = start_pc == 0;
      ended[h] = 1'b0;
      if ($value$plusargs($sformatf("elf%0d=%%s", h), elf)) tohost[h] = jc_dpi_pkg::jc_elf_symbol(elf, "tohost");
      cycles[h] = 0;
      committed[h] = 0;
      refill_mispredict[h] = 1'b0;
      refill_flush[h] = 1'b0;
      for (int c = 0; c < C_COUNT; c++) lost[h][c] = 0;
    end
    cycle = 0;
  end

  function automatic int count_ones(logic [SL-1:0] bits);
    int n;
    n = 0;
    for (int s = 0; s < SL; s++) n += int'(bits[s]);
    return n;
  endfunction

  // Classifies the slots of hart h that did not commit this cycle
  function automatic cause_t classify(int h, int other_lanes);
    logic [SL-1:0] live;
    logic [SL-1:0] taken;
    logic [SL-1:0] waiting;
    logic [ACT_W-1:0] act;
    logic [ROB_KIND_W-1:0] kind;
    logic [ROB_CAP_W-1:0] cap;
    int slot;
    int entry;
    int limit;
    bit branch_before;

    if (ra_mode_i[h]) return C_RUNAHEAD;
    if (blocked_i[h]) return C_FLUSH;

    // Front end when the hart holds no row
    if (!nonempty_i[h]) begin
      if (l1i_miss_i[h] || itlb_wait_i[h]) return C_EMPTY_L1I;
      if (refill_mispredict[h]) return C_EMPTY_MISPREDICT;
      if (refill_flush[h]) return C_EMPTY_FLUSH;
      if (ds_held_i) begin
        if (int'(ds_held_hart_i) == h)
          return ds_rob_short_i ? C_EMPTY_HELD_ROB : ds_lq_short_i ? C_EMPTY_HELD_LQ :
              ds_sq_short_i ? C_EMPTY_HELD_SQ : C_EMPTY_HELD_IQ;
        if (inq_count_i[h*INQ_CNT_W+:INQ_CNT_W] != 0)
          return ds_rob_short_i ? C_EMPTY_OTHER_ROB : ds_lq_short_i ? C_EMPTY_OTHER_LQ :
              ds_sq_short_i ? C_EMPTY_OTHER_SQ : C_EMPTY_OTHER_IQ;
      end
      if (inq_count_i[h*INQ_CNT_W+:INQ_CNT_W] != 0) return C_EMPTY_RENAME;
      return C_EMPTY_FETCH;
    end

    live = hd_live_i[h*SL+:SL];
    act = act_i[h*ACT_W+:ACT_W];
    taken = (act == ACT_RUN || act == ACT_SERIAL) ? mask_i[h*SL+:SL] : '0;
    waiting = live & ~taken;
    if (waiting == '0) return live == '0 ? C_UNKNOWN : C_ROW_PARTIAL;

    // First slot that stayed
    slot = 0;
    for (int s = SL - 1; s >= 0; s--) if (waiting[s]) slot = s;
    kind = hd_kind_i[(h*SL+slot)*ROB_KIND_W+:ROB_KIND_W];
    entry = int'(head_row_i[h*ROB_ROW_W+:ROB_ROW_W]) * SL + slot;

    // Complete, but held by a commit rule
    if (hd_cmp_i[h*SL+slot]) begin
      if (act == ACT_TRAP || act == ACT_INTR || act == ACT_REPLAY || act == ACT_EXIT) return C_TRAP;
      if (act == ACT_START || act == ACT_SERIAL || kind[KIND_SERIAL_BIT]) return C_HEAD_SERIAL;
      if (act == ACT_NONE) return C_TRAP;
      branch_before = 1'b0;
      for (int s = 0; s < slot; s++)
      if (taken[s] && hd_kind_i[(h*SL+s)*ROB_KIND_W+:ROB_KIND_W] == KIND_BRANCH) branch_before = 1'b1;
      if (kind == KIND_BRANCH && branch_before) return C_BRANCH_LIMIT;
      cap = cap_i[h*ROB_CAP_W+:ROB_CAP_W];
      limit = (cap == 0 || cap > SL) ? SL : int'(cap);
      if (count_ones(taken) >= limit) return C_COMMIT_CAP;
      if (other_lanes != 0) return C_OTHER_HART;
      return C_TRAP;
    end

    // Not complete
    if (cycle - entry_cycle[entry] < YOUNG_CYCLES) return C_HEAD_YOUNG;
    if (kind[KIND_SERIAL_BIT]) return C_HEAD_SERIAL;
    case (entry_fu[entry])
      FU_LOAD: return (head_load_i[h] && load_miss_i[h]) ? C_HEAD_LOAD_MISS : C_HEAD_LOAD;
      FU_STORE, FU_AMO: return C_HEAD_STORE;
      FU_MUL, FU_DIV: return C_HEAD_MULDIV;
      FU_FPU, FU_FDIV: return C_HEAD_FP;
      FU_BRU: return C_HEAD_BRANCH;
      FU_CSR, FU_SYS: return C_HEAD_SERIAL;
      default: return C_HEAD_OTHER;
    endcase
  endfunction

  // Records each dispatched entry
  always @(posedge clk_i) begin
    if (rst_ni && ds_alloc_i)
      for (int s = 0; s < SL; s++)
      if (ds_valid_i[s]) begin
        entry_fu[int'(ds_row_i)*SL+s] <= ds_uop_i[s*DU_W+DU_FU_LSB+:DU_FU_W];
        entry_cycle[int'(ds_row_i)*SL+s] <= cycle;
      end
  end

  // Charges every slot of every cycle
  always @(posedge clk_i) begin
    int taken[NH];
    cycle++;
    if (rst_ni) begin
      for (int h = 0; h < NH; h++) begin
        logic [ACT_W-1:0] act;
        act = act_i[h*ACT_W+:ACT_W];
        taken[h] = (!ra_mode_i[h] && (act == ACT_RUN || act == ACT_SERIAL)) ?
            count_ones(mask_i[h*SL+:SL]) : 0;
      end
      for (int h = 0; h < NH; h++)
      if (running[h]) begin
        int other;
        other = 0;
        for (int g = 0; g < NH; g++) if (g != h) other += taken[g];
        cycles[h]++;
        committed[h] += taken[h];
        if (taken[h] < SL) lost[h][classify(h, other)] += SL - taken[h];
      end

      // Refill after a redirect lasts up to the next commit
      for (int h = 0; h < NH; h++) begin
        if (taken[h] != 0) begin
          refill_mispredict[h] = 1'b0;
          refill_flush[h] = 1'b0;
        end
        if (mispredict_i && int'(mispredict_hart_i) == h) refill_mispredict[h] = 1'b1;
        if (flush_valid_i && int'(flush_hart_i) == h) begin
          refill_flush[h] = 1'b1;
          refill_mispredict[h] = 1'b0;
        end
      end

      // Start at the chosen PC, end at a store to tohost
      for (int l = 0; l < LN; l++)
      if (trc_valid_i[l]) begin
        int h;
        h = int'(trc_hart_i[l*HART_W+:HART_W]);
        if (h < NH && !ended[h] && start_pc != 0 && trc_pc_i[l*64+:64] == start_pc) running[h] = 1'b1;
        if (h < NH && trc_st_valid_i[l] && tohost[h] != 0 && trc_st_addr_i[l*64+:64] == tohost[h])
        begin
          running[h] = 1'b0;
          ended[h] = 1'b1;
        end
      end
    end else begin
      for (int h = 0; h < NH; h++) begin
        refill_mispredict[h] = 1'b0;
        refill_flush[h] = 1'b0;
      end
    end
  end

  // Prints the table of every hart
  task automatic report();
    for (int h = 0; h < NH; h++) begin
      longint unsigned slots;
      longint unsigned lost_all;
      slots = SL * cycles[h];
      lost_all = 0;
      for (int c = 0; c < C_COUNT; c++) lost_all += lost[h][c];
      if (start_pc != 0) $display("slots: hart %0d counted from its first commit at %h", h, start_pc);
      $display("slots: hart %0d, %0d cycles, %0d commit slots, %0d committed (%0.1f%%), %0d lost", h,
               cycles[h], slots, committed[h],
               slots == 0 ? 0.0 : 100.0 * real'(committed[h]) / real'(slots), lost_all);
      if (lost_all + committed[h] != slots) begin
        $error("slots: hart %0d charged %0d slots of %0d", h, lost_all + committed[h], slots);
        jc_sva_pkg::failures++;
      end
      for (int c = 0; c < C_COUNT; c++)
      if (lost[h][c] != 0)
        $display("slots: hart %0d   %-42s %10d  %5.1f%%", h, cause_name(cause_t'(c)), lost[h][c],
                 100.0 * real'(lost[h][c]) / real'(slots));
    end
  endtask

  final report();

endmodule

bind jc_core jc_slot_monitor #(
    .NUM_HARTS(NUM_HARTS),
    .INQ_CNT_W(INSTQ_CNT_W)
) u_slot_monitor (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    .ds_alloc_i(ren_ds_rob_alloc),
    .ds_hart_i(ren_ds_hart),
    .ds_row_i(ren_ds_rob_row),
    .ds_valid_i(ren_ds_valid),
    .ds_uop_i(ren_ds_uop),
    .nonempty_i(u_rob.nonempty),
    .head_row_i(u_rob.head_row),
    .hd_live_i(u_rob.hd_live),
    .hd_cmp_i(u_rob.hd_cmp),
    .hd_kind_i(u_rob.hd_kind),
    .act_i(u_rob.act),
    .mask_i(u_rob.mask),
    .blocked_i(u_rob.flush_pend_q),
    .cap_i(biu_cap_commit),
    .ra_mode_i(ra_active),
    .l1i_miss_i(u_fe.miss_busy),
    .itlb_wait_i(u_fe.itlb_wait_q),
    .inq_count_i(fe_iq_count),
    .mispredict_i(core_brk_mispredict),
    .mispredict_hart_i(ex_res_hart),
    .flush_valid_i(rob_flush_valid),
    .flush_hart_i(rob_flush_hart),
    .head_load_i(rob_ra_head_valid),
    .load_miss_i(u_ra.mark_wait),
    .ds_held_i(u_ren.u_ds.ds_valid_q && !u_ren.u_ds.room),
    .ds_held_hart_i(u_ren.u_ds.hart_q),
    .ds_rob_short_i(!u_ren.u_ds.rob_row_valid_i),
    .ds_lq_short_i(u_ren.u_ds.lq_need > u_ren.u_ds.lq_free_cnt_i),
    .ds_sq_short_i(u_ren.u_ds.sq_need > u_ren.u_ds.sq_free_cnt_i),
    .trc_valid_i(trc_valid_o),
    .trc_hart_i(trc_hart_o),
    .trc_pc_i(trc_pc_o),
    .trc_st_valid_i(trc_st_valid_o),
    .trc_st_addr_i(trc_st_addr_o)
);
