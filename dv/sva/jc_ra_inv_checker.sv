// Runahead invariants of jc_core

// Bound inside jc_core on the nets between the units. Every expected rule comes from the
// jc_core interface document and the jc_ra, jc_lsu, jc_dc and jc_rob unit documents.
module jc_ra_inv_checker #(
    parameter int NUM_HARTS = 2,
    parameter int CM_LAG = 3,
    parameter int TRC_LAG = 6,
    parameter int IO_LAG = 8,
    parameter int EXIT_BOUND = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // jc_ra and its controls
    input logic [NUM_HARTS-1:0] ra_enter_i,
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic [NUM_HARTS-1:0] ra_exit_i,
    input logic [NUM_HARTS-1:0] ra_exit_req_i,
    input logic [NUM_HARTS*41-1:0] ra_exit_pc_i,
    input logic [NUM_HARTS-1:0] evt_entered_i,
    input logic [NUM_HARTS-1:0] evt_short_i,
    input logic [NUM_HARTS-1:0] evt_overlap_i,
    input logic [NUM_HARTS-1:0] evt_useless_i,
    input logic [NUM_HARTS*2-1:0] evt_pf_issued_i,
    input logic [NUM_HARTS*2-1:0] evt_pf_dropped_i,
    input logic [NUM_HARTS-1:0] ra_en_i,
    input logic [NUM_HARTS-1:0] ra_overlap_en_i,
    input logic [NUM_HARTS*16-1:0] ra_threshold_i,
    input logic [4:0] pf_cap_i,

    // jc_rob
    input logic [NUM_HARTS-1:0] head_valid_i,
    input logic [NUM_HARTS*5-1:0] head_lq_i,
    input logic [NUM_HARTS*41-1:0] head_pc_i,
    input logic [NUM_HARTS-1:0] irq_pending_i,
    input logic flush_valid_i,
    input logic flush_hart_i,
    input logic flush_ra_exit_i,
    input logic [3:0] cm_valid_i,
    input logic [3:0] cm_hart_i,
    input logic [3:0] cm_ra_i,
    input logic [3:0] cm_sq_i,
    input logic [4*5-1:0] cm_sq_idx_i,
    input logic pmp_wr_valid_i,
    input logic pmp_wr_hart_i,
    input logic [NUM_HARTS*3-1:0] csr_frm_i,
    input logic [NUM_HARTS*2-1:0] csr_priv_i,
    input logic [NUM_HARTS-1:0] csr_mprv_i,
    input logic [NUM_HARTS*2-1:0] csr_mpp_i,
    input logic [NUM_HARTS-1:0] csr_sum_i,
    input logic [NUM_HARTS-1:0] csr_mxr_i,
    input logic [NUM_HARTS-1:0] csr_sv39_i,
    input logic [NUM_HARTS*16-1:0] csr_asid_i,
    input logic [NUM_HARTS*44-1:0] csr_ppn_i,

    // Commit trace
    input logic [3:0] trc_valid_i,
    input logic [3:0] trc_hart_i,
    input logic [3:0] trc_trap_i,
    input logic [3:0] trc_intr_i,
    input logic [4*64-1:0] trc_pc_i,
    input logic [3:0] trc_st_valid_i,
    input logic [4*64-1:0] trc_st_addr_i,

    // Dispatch, completions and branch resolutions
    input logic [3:0] ds_valid_i,
    input logic ds_hart_i,
    input logic [4:0] ds_rob_row_i,
    input logic [3:0] ds_fu_i,
    input logic [4*5-1:0] ds_op_i,
    input logic [3:0] ds_lq_i,
    input logic [4*5-1:0] ds_lq_idx_i,
    input logic [1:0] mem_cmp_valid_i,
    input logic [1:0] mem_cmp_hart_i,
    input logic [1:0] mem_cmp_exc_i,
    input logic br_valid_i,
    input logic br_hart_i,
    input logic [6:0] br_rob_id_i,
    input logic div_busy_i,

    // jc_lsu to jc_dc and jc_biu
    input logic dr_valid_i,
    input logic [NUM_HARTS-1:0] dr_ready_i,
    input logic dr_hart_i,
    input logic [4:0] dr_sq_idx_i,
    input logic dr_done_valid_i,
    input logic [4:0] dr_done_sq_idx_i,
    input logic lk_req_valid_i,
    input logic lk_req_ready_i,
    input logic lk_req_hart_i,
    input logic [1:0] lk_req_kind_i,
    input logic [39:0] lk_req_paddr_i,
    input logic lk_wr_valid_i,
    input logic [7:0] lk_wr_mask_i,
    input logic io_rd_valid_i,
    input logic io_rd_hart_i,
    input logic io_wr_valid_i,
    input logic io_wr_ready_i,
    input logic io_wr_hart_i,
    input logic fl_valid_i,
    input logic fl_ready_i,
    input logic [4:0] fl_lq_idx_i,

    // jc_dc
    input logic [1:0] ld_res_valid_i,
    input logic [1:0] ld_res_miss_i,
    input logic [1:0] ld_res_hart_i,
    input logic [2*5-1:0] ld_res_lq_i,
    input logic [2*4-1:0] ld_res_mshr_i,
    input logic [15:0] mshr_alloc_i,
    input logic [NUM_HARTS*16-1:0] mshr_alloc_pf_i,
    input logic fill_valid_i,
    input logic [3:0] fill_mshr_i,
    input logic [4:0] mshr_busy_i,
    input logic [NUM_HARTS-1:0] mshr_kept_i,
    input logic [4:0] pf_busy_i,
    input logic rd_req_valid_i,
    input logic rd_req_ready_i,
    input logic [3:0] rd_req_mshr_i,
    input logic [33:0] rd_req_line_i,
    input logic rd_req_pf_i,
    input logic bfill_valid_i,
    input logic bfill_ready_i,
    input logic [3:0] bfill_mshr_i,
    input logic bfill_last_i,
    input logic bfill_err_i,
    input logic bi_valid_i,
    input logic [33:0] bi_line_i,

    // jc_mmu walks
    input logic ptw_req_valid_i,
    input logic ptw_req_ready_i,
    input logic ptw_req_id_i,
    input logic ptw_req_hart_i,
    input logic ptw_req_ra_i,
    input logic ptw_rsp_valid_i,
    input logic ptw_rsp_id_i
);

  localparam int HIST = TRC_LAG > IO_LAG ? TRC_LAG : IO_LAG;
  localparam int CSR_W = 71;
  localparam logic [3:0] FU_STORE = 4'd5;
  localparam logic [3:0] FU_AMO = 4'd6;
  localparam logic [3:0] FU_CSR = 4'd9;
  localparam logic [3:0] FU_SYS = 4'd10;
  localparam logic [3:0] FU_BRU = 4'd1;
  localparam logic [4:0] OP_SYS_ECALL = 5'd0;
  localparam logic [4:0] OP_SYS_EBREAK = 5'd1;
  localparam logic [4:0] OP_SYS_FENCE = 5'd5;
  localparam logic [4:0] OP_BR_JAL = 5'd8;
  localparam logic [63:0] IO_TOP = 64'h8000_0000;

  // Lines named by the test: prefetches that must happen, and lines that must never be read
  logic [33:0] probe_lo;
  logic [33:0] probe_hi;
  logic [33:0] bad_lo;
  logic [33:0] bad_hi;
  initial begin
    logic [63:0] value;
    probe_lo = '0;
    probe_hi = '0;
    bad_lo = '0;
    bad_hi = '0;
    if ($value$plusargs("ra_probe_lo=%h", value)) probe_lo = value[33:0];
    if ($value$plusargs("ra_probe_hi=%h", value)) probe_hi = value[33:0];
    if ($value$plusargs("ra_bad_lo=%h", value)) bad_lo = value[33:0];
    if ($value$plusargs("ra_bad_hi=%h", value)) bad_hi = value[33:0];
  end

  // History of the runahead mode
  int unsigned since_reset;
  logic [NUM_HARTS-1:0] active_hist[HIST+1];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset <= 0;
      for (int d = 1; d <= HIST; d++) active_hist[d] <= '0;
    end else begin
      if (since_reset < 1000) since_reset <= since_reset + 1;
      active_hist[1] <= ra_active_i;
      for (int d = 2; d <= HIST; d++) active_hist[d] <= active_hist[d-1];
    end
  end

  // Miss marks of the LQ entries and outstanding MSHRs, as jc_ra defines them
  logic [31:0] mk_wait;
  logic [31:0] mk_hart;
  logic [3:0] mk_mshr[32];
  logic [31:0] mk_decided;
  logic [15:0] mshr_out;
  logic [33:0] mshr_line[16];
  logic [15:0] mshr_pf;
  logic [15:0] mshr_ra_line;

  logic [15:0] fill_vec;
  assign fill_vec = fill_valid_i ? (16'd1 << fill_mshr_i) : 16'd0;

  // Decision of each hart in this cycle. The first head after an exit flush keeps the decision
  // when it is the blocking load fetched again.
  logic [NUM_HARTS-1:0] keep;
  logic [NUM_HARTS-1:0] kept;
  logic [NUM_HARTS-1:0] head_wait;
  logic [NUM_HARTS-1:0] decide;
  logic [NUM_HARTS-1:0] decide_fill;
  logic [15:0] waited[NUM_HARTS];
  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      logic [4:0] lq;
      lq = head_lq_i[h*5+:5];
      head_wait[h] = head_valid_i[h] && mk_wait[lq] && mk_hart[lq] == h[0] && !ra_active_i[h] &&
          !irq_pending_i[h] && !(flush_valid_i && flush_hart_i == h[0]);
      kept[h] = keep[h] && head_valid_i[h] && head_pc_i[h*41+:41] == ra_exit_pc_i[h*41+:41];
      decide[h] = head_wait[h] && waited[h] >= ra_threshold_i[h*16+:16] && !mk_decided[lq] && !kept[h];
      decide_fill[h] = decide[h] && fill_valid_i && fill_mshr_i == mk_mshr[lq];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mk_wait <= '0;
      mk_hart <= '0;
      mk_decided <= '0;
      keep <= '0;
      mshr_out <= '0;
      mshr_pf <= '0;
      mshr_ra_line <= '0;
      for (int e = 0; e < 32; e++) mk_mshr[e] <= '0;
      for (int m = 0; m < 16; m++) mshr_line[m] <= '0;
      for (int h = 0; h < NUM_HARTS; h++) waited[h] <= '0;
    end else begin
      // Outstanding from the cycle after the allocation through the fill
      mshr_out <= (mshr_out & ~fill_vec) | mshr_alloc_i;

      // Fills first, then results, then dispatches, so that the later rule wins
      for (int e = 0; e < 32; e++) if (fill_valid_i && mk_mshr[e] == fill_mshr_i) mk_wait[e] <= 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (ld_res_valid_i[p]) begin
          logic [4:0] e;
          logic [3:0] m;
          e = ld_res_lq_i[p*5+:5];
          m = ld_res_mshr_i[p*4+:4];
          mk_wait[e] <= ld_res_miss_i[p] && (mshr_out[m] || mshr_alloc_i[m]) && !fill_vec[m];
          mk_hart[e] <= ld_res_hart_i[p];
          mk_mshr[e] <= m;
        end
      end
      for (int l = 0; l < 4; l++) begin
        if (ds_valid_i[l] && ds_lq_i[l]) begin
          mk_wait[ds_lq_idx_i[l*5+:5]] <= 1'b0;
          mk_decided[ds_lq_idx_i[l*5+:5]] <= 1'b0;
        end
      end
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (decide[h] || kept[h]) mk_decided[head_lq_i[h*5+:5]] <= 1'b1;
        if (flush_valid_i && flush_hart_i == h[0] && flush_ra_exit_i) keep[h] <= 1'b1;
        else if ((flush_valid_i && flush_hart_i == h[0]) || head_valid_i[h]) keep[h] <= 1'b0;
        waited[h] <= head_wait[h] ? (waited[h] == 16'hFFFF ? waited[h] : waited[h] + 16'd1) : 16'd0;
      end

      // Line and prefetch flag of each MSHR's read
      if (rd_req_valid_i && rd_req_ready_i) begin
        mshr_line[rd_req_mshr_i] <= rd_req_line_i;
        mshr_pf[rd_req_mshr_i] <= rd_req_pf_i;
      end
    end
  end

  // Decision outcomes: one event in the next cycle, none without a decision
  logic [NUM_HARTS-1:0] decide_d1;
  logic [NUM_HARTS-1:0] decide_go_d1;
  logic [NUM_HARTS-1:0] decide_fill_d1;
  logic [3:0] head_mshr_d1[NUM_HARTS];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_d1 <= '0;
      decide_go_d1 <= '0;
      decide_fill_d1 <= '0;
      for (int h = 0; h < NUM_HARTS; h++) head_mshr_d1[h] <= '0;
    end else begin
      decide_d1 <= decide;
      decide_fill_d1 <= decide_fill;
      for (int h = 0; h < NUM_HARTS; h++) begin
        decide_go_d1[h] <= decide[h] && !decide_fill[h] && ra_en_i[h];
        head_mshr_d1[h] <= mk_mshr[head_lq_i[h*5+:5]];
      end
    end
  end

  // Period state of each hart
  logic [3:0] blk_mshr[NUM_HARTS];
  logic [NUM_HARTS-1:0] cause_seen;
  logic [NUM_HARTS-1:0] cause_fill;
  logic [NUM_HARTS-1:0] cause_irq;
  logic [NUM_HARTS-1:0] cause_disable;
  logic [NUM_HARTS-1:0] free_seen;
  logic [NUM_HARTS-1:0] blk_bi;
  logic [NUM_HARTS*CSR_W-1:0] csr_state;
  logic [NUM_HARTS*CSR_W-1:0] csr_state_d1;
  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      csr_state[h*CSR_W+:CSR_W] = {
        csr_frm_i[h*3+:3],
        csr_priv_i[h*2+:2],
        csr_mprv_i[h],
        csr_mpp_i[h*2+:2],
        csr_sum_i[h],
        csr_mxr_i[h],
        csr_sv39_i[h],
        csr_asid_i[h*16+:16],
        csr_ppn_i[h*44+:44]
      };
    end
  end

  // Exit cause of this cycle, the first one seen in the period
  logic [NUM_HARTS-1:0] now_fill;
  logic [NUM_HARTS-1:0] now_irq;
  logic [NUM_HARTS-1:0] now_disable;
  logic [3:0] blk_now[NUM_HARTS];
  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      blk_now[h] = ra_enter_i[h] ? head_mshr_d1[h] : blk_mshr[h];
      now_fill[h] = ra_active_i[h] && !cause_seen[h] && fill_valid_i && fill_mshr_i == blk_now[h];
      now_irq[h] = ra_active_i[h] && !cause_seen[h] && irq_pending_i[h];
      now_disable[h] = ra_active_i[h] && !cause_seen[h] && !ra_en_i[h];
    end
  end

  // Register checks of reused and detached LQ entries
  logic [31:0] detached;
  logic [NUM_HARTS-1:0] detach_many;
  logic [NUM_HARTS-1:0] detach_reused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_seen <= '0;
      cause_fill <= '0;
      cause_irq <= '0;
      cause_disable <= '0;
      free_seen <= '0;
      blk_bi <= '0;
      csr_state_d1 <= '0;
      detached <= '0;
      detach_reused <= '0;
      for (int h = 0; h < NUM_HARTS; h++) blk_mshr[h] <= '0;
    end else begin
      csr_state_d1 <= csr_state;
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (ra_enter_i[h]) begin
          blk_mshr[h] <= head_mshr_d1[h];
          free_seen[h] <= 1'b0;
          blk_bi[h] <= 1'b0;
          detach_reused[h] <= 1'b0;
        end
        if (ra_active_i[h] && !cause_seen[h] && mshr_busy_i < 5'd16 && pf_busy_i < pf_cap_i && !mshr_kept_i[h])
          free_seen[h] <= 1'b1;
        if (ra_active_i[h] && bi_valid_i && bi_line_i == mshr_line[blk_now[h]]) blk_bi[h] <= 1'b1;
        if (now_fill[h] || now_irq[h] || now_disable[h]) begin
          cause_seen[h] <= 1'b1;
          cause_fill[h] <= now_fill[h];
          cause_irq[h] <= now_irq[h] && !now_fill[h];
          cause_disable[h] <= now_disable[h] && !now_fill[h] && !now_irq[h];
        end
        if (!ra_active_i[h] || ra_exit_i[h]) cause_seen[h] <= 1'b0;
      end

      // At entry every load of the hart waiting on an MSHR is detached. A new result for the
      // entry ends the watch, because the entry then waits on its own miss.
      for (int e = 0; e < 32; e++) begin
        if (ra_enter_i[mk_hart[e]] && mk_wait[e]) detached[e] <= 1'b1;
      end
      for (int p = 0; p < 2; p++) begin
        if (ld_res_valid_i[p])
          detached[ld_res_lq_i[p*5+:5]] <= ld_res_miss_i[p] && ra_enter_i[ld_res_hart_i[p]];
      end
      for (int l = 0; l < 4; l++) begin
        if (ds_valid_i[l] && ds_lq_i[l] && detached[ds_lq_idx_i[l*5+:5]] && ds_hart_i != mk_hart[ds_lq_idx_i[l*5+:5]])
          detach_reused[mk_hart[ds_lq_idx_i[l*5+:5]]] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      int n;
      n = 0;
      for (int e = 0; e < 32; e++) if (mk_wait[e] && mk_hart[e] == h[0]) n++;
      detach_many[h] = ra_enter_i[h] && n >= 2;
    end
  end

  // Stores committed for real and not yet written to the L1D, by SQ entry
  logic [23:0] sq_pend;
  logic [23:0] sq_hart;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_pend <= '0;
      sq_hart <= '0;
    end else begin
      logic [23:0] pend;
      pend = sq_pend;
      if (dr_done_valid_i) pend[dr_done_sq_idx_i] = 1'b0;
      for (int l = 0; l < 4; l++) begin
        if (cm_valid_i[l] && cm_sq_i[l]) begin
          pend[cm_sq_idx_i[l*5+:5]] = !cm_ra_i[l];
          sq_hart[cm_sq_idx_i[l*5+:5]] <= cm_hart_i[l];
        end
      end
      sq_pend <= pend;
    end
  end

  // I/O stores on the trace and I/O writes sent, per hart
  longint unsigned io_traced[NUM_HARTS];
  longint unsigned io_sent[NUM_HARTS];
  longint unsigned io_sent_hist[NUM_HARTS][IO_LAG+1];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        io_traced[h] <= 0;
        io_sent[h] <= 0;
        for (int d = 1; d <= IO_LAG; d++) io_sent_hist[h][d] <= 0;
      end
    end else begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        longint unsigned traced;
        traced = io_traced[h];
        for (int s = 0; s < 4; s++)
        if (trc_valid_i[s] && !trc_trap_i[s] && trc_st_valid_i[s] && trc_hart_i[s] == h[0] &&
            trc_st_addr_i[s*64+:64] < IO_TOP)
          traced++;
        io_traced[h] <= traced;
        if (io_wr_valid_i && io_wr_ready_i && io_wr_hart_i == h[0]) io_sent[h] <= io_sent[h] + 1;
        io_sent_hist[h][1] <= io_sent[h];
        for (int d = 2; d <= IO_LAG; d++) io_sent_hist[h][d] <= io_sent_hist[h][d-1];
      end
    end
  end

  // Hart of the locked operation in progress
  logic lk_owner;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lk_owner <= 1'b0;
    else if (lk_req_valid_i && lk_req_ready_i) lk_owner <= lk_req_hart_i;
  end

  // Reservation of each hart by its last LR, until its next SC or a back-invalidate of the line
  logic [NUM_HARTS-1:0] resv_valid;
  logic [33:0] resv_line[NUM_HARTS];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid <= '0;
      for (int h = 0; h < NUM_HARTS; h++) resv_line[h] <= '0;
    end else begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (bi_valid_i && bi_line_i == resv_line[h]) resv_valid[h] <= 1'b0;
        if (lk_req_valid_i && lk_req_ready_i && lk_req_hart_i == h[0]) begin
          resv_valid[h] <= lk_req_kind_i == 2'd0;
          resv_line[h]  <= lk_req_paddr_i[39:6];
        end
      end
    end
  end

  // Branches dispatched and not resolved, and those still open when their hart left runahead
  logic [127:0] br_open[NUM_HARTS];
  logic [127:0] br_killed[NUM_HARTS];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        br_open[h] <= '0;
        br_killed[h] <= '0;
      end
    end else begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        logic [127:0] open;
        logic [127:0] killed;
        open   = br_open[h];
        killed = br_killed[h];
        if (ra_exit_i[h]) begin
          killed = killed | open;
          open   = '0;
        end
        if (br_valid_i && br_hart_i == h[0]) begin
          open[br_rob_id_i]   = 1'b0;
          killed[br_rob_id_i] = 1'b0;
        end
        for (int l = 0; l < 4; l++) begin
          if (ds_valid_i[l] && ds_hart_i == h[0]) begin
            killed[{ds_rob_row_i, l[1:0]}] = 1'b0;
            open[{ds_rob_row_i, l[1:0]}] = ds_fu_i[l*4+:4] == FU_BRU && ds_op_i[l*5+:5] < OP_BR_JAL;
          end
        end
        br_open[h]   <= open;
        br_killed[h] <= killed;
      end
    end
  end

  // PTE reads begun in runahead, and those still open at their hart's exit
  logic [1:0] walk_ra;
  logic [1:0] walk_hart;
  logic [1:0] walk_crossed;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_ra <= '0;
      walk_hart <= '0;
      walk_crossed <= '0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        if (walk_ra[w] && ra_exit_i[walk_hart[w]]) walk_crossed[w] <= 1'b1;
        if (ptw_rsp_valid_i && ptw_rsp_id_i == w[0]) begin
          walk_ra[w] <= 1'b0;
          walk_crossed[w] <= 1'b0;
        end
        if (ptw_req_valid_i && ptw_req_ready_i && ptw_req_id_i == w[0]) begin
          walk_ra[w] <= ptw_req_ra_i && ra_active_i[ptw_req_hart_i];
          walk_hart[w] <= ptw_req_hart_i;
          walk_crossed[w] <= 1'b0;
        end
      end
    end
  end

  // First trace slot of a hart after an exit by interrupt
  logic [NUM_HARTS-1:0] irq_exit_wait;
  logic [NUM_HARTS-1:0] irq_at_load;
  logic [40:0] irq_exit_pc[NUM_HARTS];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_exit_wait <= '0;
      irq_at_load <= '0;
      for (int h = 0; h < NUM_HARTS; h++) irq_exit_pc[h] <= '0;
    end else begin
      irq_at_load <= '0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        logic first;
        first = 1'b1;
        for (int s = 0; s < 4; s++) begin
          if (trc_valid_i[s] && trc_hart_i[s] == h[0] && first && irq_exit_wait[h]) begin
            first = 1'b0;
            irq_exit_wait[h] <= 1'b0;
            irq_at_load[h] <= trc_trap_i[s] && trc_intr_i[s] && trc_pc_i[s*64+:41] == irq_exit_pc[h];
          end
        end
        if (ra_exit_i[h] && cause_irq[h]) begin
          irq_exit_wait[h] <= 1'b1;
          irq_exit_pc[h] <= ra_exit_pc_i[h*41+:41];
        end
      end
    end
  end

  // MSHR ages as jc_ra keeps them, counted from the allocation report
  logic [15:0] age_q[16];
  logic [15:0] age_now[16];
  always_comb for (int m = 0; m < 16; m++) age_now[m] = mshr_alloc_i[m] ? 16'd0 : age_q[m];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < 16; m++) age_q[m] <= '0;
    end else begin
      for (int m = 0; m < 16; m++)
        age_q[m] <= age_now[m] == 16'hFFFF ? age_now[m] : age_now[m] + 16'd1;
    end
  end

  // Overlap marks of each hart's early prefetches
  logic [15:0] ov_mark[NUM_HARTS];
  logic [NUM_HARTS-1:0] ov_mark_d1;
  logic [NUM_HARTS-1:0] ov_en_d1;
  logic [NUM_HARTS-1:0] ov_kept;
  logic [NUM_HARTS-1:0] ov_dropped;
  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      logic [15:0] half;
      half = age_now[blk_now[h]] >> 1;
      ov_kept[h] = 1'b0;
      ov_dropped[h] = 1'b0;
      for (int m = 0; m < 16; m++) begin
        if (now_fill[h] && ov_mark[h][m] && !mshr_alloc_i[m]) begin
          if (age_now[m] >= half) ov_kept[h] = 1'b1;
          else ov_dropped[h] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ov_mark_d1 <= '0;
      ov_en_d1 <= '0;
      for (int h = 0; h < NUM_HARTS; h++) ov_mark[h] <= '0;
    end else begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        logic [15:0] mark;
        logic [15:0] half;
        mark = ov_mark[h];
        half = age_now[blk_now[h]] >> 1;

        // Read in the decision cycle, before an entry clears the marks
        ov_mark_d1[h] <= mark[mk_mshr[head_lq_i[h*5+:5]]];
        ov_en_d1[h] <= ra_overlap_en_i[h];
        // The entry decision clears the marks. Nothing sets one before ra_enter_i, so they
        // are cleared in that cycle.
        if (ra_enter_i[h]) mark = '0;

        // Keep at the exit cause only the prefetches at least half the blocking MSHR's age
        if (now_fill[h]) begin
          for (int m = 0; m < 16; m++) if (age_now[m] < half) mark[m] = 1'b0;
        end else if (now_irq[h] || now_disable[h]) begin
          mark = '0;
        end

        // Allocation reports, marked only while the period still runs
        for (int m = 0; m < 16; m++) begin
          if (mshr_alloc_i[m])
            mark[m] = mshr_alloc_pf_i[h*16+m] && ra_active_i[h] && !cause_seen[h] &&
                !(now_fill[h] || now_irq[h] || now_disable[h]);
        end
        ov_mark[h] <= mark;
      end
    end
  end
  // Per-hart conditions of the cover points
  logic [NUM_HARTS-1:0] watch_drain;
  logic [NUM_HARTS-1:0] watch_store;
  logic [NUM_HARTS-1:0] watch_locked;
  logic [NUM_HARTS-1:0] watch_io;
  logic [NUM_HARTS-1:0] watch_csr;
  logic [NUM_HARTS-1:0] watch_trap;
  logic [NUM_HARTS-1:0] watch_commit;
  logic [NUM_HARTS-1:0] watch_fence;
  logic [NUM_HARTS-1:0] br_late;
  logic [NUM_HARTS-1:0] pf_capped;
  logic [NUM_HARTS-1:0] bi_resv_ra;
  logic [NUM_HARTS-1:0] irq_with_fill;
  logic [NUM_HARTS-1:0] amo_other_resv;
  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      logic mine_ds_amo;
      logic mine_ds_csr;
      logic mine_ds_trap;
      logic mine_ds_fence;
      logic other_commit;
      logic mine_ra_store;
      mine_ds_amo = 1'b0;
      mine_ds_csr = 1'b0;
      mine_ds_trap = 1'b0;
      mine_ds_fence = 1'b0;
      other_commit = 1'b0;
      mine_ra_store = 1'b0;
      for (int l = 0; l < 4; l++) begin
        if (ds_valid_i[l] && ds_hart_i == h[0]) begin
          mine_ds_amo |= ds_fu_i[l*4+:4] == FU_AMO;
          mine_ds_csr |= ds_fu_i[l*4+:4] == FU_CSR;
          mine_ds_trap |= ds_fu_i[l*4+:4] == FU_SYS &&
              (ds_op_i[l*5+:5] == OP_SYS_ECALL || ds_op_i[l*5+:5] == OP_SYS_EBREAK);
          mine_ds_fence |= ds_fu_i[l*4+:4] == FU_SYS && ds_op_i[l*5+:5] == OP_SYS_FENCE;
        end
        if (cm_valid_i[l] && !cm_ra_i[l] && cm_hart_i[l] != h[0]) other_commit = 1'b1;
        if (cm_valid_i[l] && cm_ra_i[l] && cm_sq_i[l] && cm_hart_i[l] == h[0]) mine_ra_store = 1'b1;
      end
      watch_drain[h] = ra_active_i[h] && dr_valid_i && dr_ready_i[dr_hart_i];
      watch_store[h] = ra_active_i[h] && mine_ra_store;
      watch_locked[h] = ra_active_i[h] && ((lk_req_valid_i && lk_req_ready_i && lk_req_hart_i != h[0]) ||
                                           mine_ds_amo);
      watch_io[h] = ra_active_i[h] && ((io_rd_valid_i && io_rd_hart_i != h[0]) ||
                                       (io_wr_valid_i && io_wr_hart_i != h[0]));
      watch_csr[h] = ra_active_i[h] && (mine_ds_csr || (pmp_wr_valid_i && pmp_wr_hart_i != h[0]));
      watch_trap[h] = ra_active_i[h] && (mine_ds_trap ||
                                         (mem_cmp_valid_i[0] && mem_cmp_exc_i[0] && mem_cmp_hart_i[0] == h[0]) ||
                                         (mem_cmp_valid_i[1] && mem_cmp_exc_i[1] && mem_cmp_hart_i[1] == h[0]) ||
                                         (flush_valid_i && flush_hart_i != h[0] && !flush_ra_exit_i));
      watch_commit[h] = ra_active_i[h] && other_commit;
      watch_fence[h] = ra_active_i[h] && mine_ds_fence;
      br_late[h] = br_valid_i && br_hart_i == h[0] && br_killed[h][br_rob_id_i];
      pf_capped[h] = ra_active_i[h] && (pf_busy_i >= pf_cap_i || mshr_kept_i[h]);
      bi_resv_ra[h] = ra_active_i[h] && bi_valid_i && resv_valid[h] && bi_line_i == resv_line[h];
      irq_with_fill[h] = ra_active_i[h] && !cause_seen[h] && now_fill[h] && irq_pending_i[h];
      amo_other_resv[h] = ra_active_i[h] && mine_ds_amo && NUM_HARTS == 2 && resv_valid[NUM_HARTS-1-h];
    end
  end

  logic [NUM_HARTS-1:0] exit_fill;
  logic [NUM_HARTS-1:0] exit_irq;
  logic [NUM_HARTS-1:0] exit_disable;
  logic [NUM_HARTS-1:0] exit_no_free;
  logic [NUM_HARTS-1:0] exit_uninstalled;
  logic [NUM_HARTS-1:0] exit_div;
  assign exit_fill = ra_exit_i & cause_fill;
  assign exit_irq = ra_exit_i & cause_irq;
  assign exit_disable = ra_exit_i & cause_disable;
  assign exit_no_free = ra_exit_i & ~free_seen;
  assign exit_uninstalled = ra_exit_i & cause_fill & blk_bi;
  assign exit_div = ra_exit_i & {NUM_HARTS{div_busy_i}};
  logic [NUM_HARTS-1:0] exit_br_open;
  always_comb for (int h = 0; h < NUM_HARTS; h++) exit_br_open[h] = ra_exit_i[h] && div_busy_i && br_open[h] != '0;

  // Prefetch of the named line, and a prefetch whose fill failed
  logic probe_hit;
  logic pf_err;
  assign probe_hit = rd_req_valid_i && rd_req_ready_i && rd_req_pf_i && rd_req_line_i >= probe_lo &&
      rd_req_line_i < probe_hi;
  assign pf_err = bfill_valid_i && bfill_ready_i && bfill_last_i && bfill_err_i && mshr_pf[bfill_mshr_i];

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    wire long_cm = ra_active_i[h] && active_hist[CM_LAG][h] && since_reset > HIST;
    wire long_trc = ra_active_i[h] && active_hist[TRC_LAG][h] && since_reset > HIST;

    // No commit, trace slot, trap or CSR change
    for (genvar l = 0; l < 4; l++) begin : g_lane
      a_ra_no_commit :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          cm_valid_i[l] && !cm_ra_i[l] && cm_hart_i[l] == h |-> !long_cm)
      else begin
      $error("jc_ra_inv_checker: hart %0d committed lane %0d in runahead", h, l);
      jc_sva_pkg::failures++;
    end
      a_ra_no_trace :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          trc_valid_i[l] && trc_hart_i[l] == h |-> !long_trc)
      else begin
      $error("jc_ra_inv_checker: hart %0d shows trace slot %0d in runahead", h, l);
      jc_sva_pkg::failures++;
    end
    end
    a_ra_no_trap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_valid_i && flush_hart_i == h && ra_active_i[h] |-> flush_ra_exit_i && ra_exit_req_i[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d flushed in runahead other than by its exit", h);
      jc_sva_pkg::failures++;
    end
    a_ra_no_pmp_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pmp_wr_valid_i && pmp_wr_hart_i == h |-> !long_cm)
    else begin
      $error("jc_ra_inv_checker: hart %0d wrote a PMP CSR in runahead", h);
      jc_sva_pkg::failures++;
    end
    a_ra_csr_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        long_cm |-> csr_state[h*CSR_W+:CSR_W] == csr_state_d1[h*CSR_W+:CSR_W])
    else begin
      $error("jc_ra_inv_checker: hart %0d changed mode, frm, mstatus or satp state in runahead", h);
      jc_sva_pkg::failures++;
    end

    // No memory write, locked access or I/O access of its own
    a_ra_no_drain :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dr_valid_i && dr_ready_i[dr_hart_i] && dr_hart_i == h |-> sq_pend[dr_sq_idx_i] && sq_hart[dr_sq_idx_i] == h)
    else begin
      $error("jc_ra_inv_checker: hart %0d drained SQ entry %0d, which has no committed store", h, dr_sq_idx_i);
      jc_sva_pkg::failures++;
    end
    a_ra_no_locked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lk_req_valid_i && lk_req_ready_i && lk_req_hart_i == h |-> !ra_active_i[h])
    else begin
      $error("jc_ra_inv_checker: the locked path accepted a request of hart %0d in runahead", h);
      jc_sva_pkg::failures++;
    end
    a_ra_no_locked_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lk_wr_valid_i && lk_wr_mask_i != '0 && lk_owner == h |-> !long_cm)
    else begin
      $error("jc_ra_inv_checker: hart %0d wrote through the locked path in runahead", h);
      jc_sva_pkg::failures++;
    end
    a_ra_no_io_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) io_rd_valid_i && io_rd_hart_i == h |-> !ra_active_i[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d requested an I/O read in runahead", h);
      jc_sva_pkg::failures++;
    end
    a_ra_io_write_traced :
    assert property (@(posedge clk_i) disable iff (!rst_ni) io_sent_hist[h][IO_LAG] <= io_traced[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d sent %0d I/O writes, the trace shows %0d I/O stores", h,
                io_sent_hist[h][IO_LAG], io_traced[h]);
      jc_sva_pkg::failures++;
    end

    // Detached loads are never served by their old fill
    a_ra_detached :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fl_valid_i && fl_ready_i && mk_hart[fl_lq_idx_i] == h |-> !detached[fl_lq_idx_i])
    else begin
      $error("jc_ra_inv_checker: a fill served LQ entry %0d, detached at runahead entry of hart %0d",
                fl_lq_idx_i, h);
      jc_sva_pkg::failures++;
    end

    // Entry decisions as the jc_ra document gives them
    a_ra_enter_decided :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evt_entered_i[h] || evt_short_i[h] || evt_overlap_i[h] || evt_useless_i[h] |-> decide_go_d1[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d decision event without a decision in the cycle before", h);
      jc_sva_pkg::failures++;
    end
    a_ra_decision_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        decide_go_d1[h] |-> $onehot({evt_entered_i[h], evt_short_i[h], evt_overlap_i[h], evt_useless_i[h]}))
    else begin
      $error("jc_ra_inv_checker: hart %0d decision without exactly one outcome", h);
      jc_sva_pkg::failures++;
    end
    a_ra_fill_at_decision :
    assert property (@(posedge clk_i) disable iff (!rst_ni) decide_fill_d1[h] |-> !ra_enter_i[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d entered although the blocking fill came in the decision cycle", h);
      jc_sva_pkg::failures++;
    end

    // The overlap filter blocks exactly when the head's MSHR carries the hart's mark. Short
    // comes first, so a marked MSHR may also end as short.
    a_ra_overlap_marked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) evt_overlap_i[h] |-> ov_en_d1[h] && ov_mark_d1[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d entry blocked as overlapping, mark %0d, enable %0d", h,
             ov_mark_d1[h], ov_en_d1[h]);
      jc_sva_pkg::failures++;
    end
    a_ra_overlap_blocks :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        decide_go_d1[h] && ov_en_d1[h] && ov_mark_d1[h] |-> evt_short_i[h] || evt_overlap_i[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d decision on a marked MSHR %0d was not blocked", h, head_mshr_d1[h]);
      jc_sva_pkg::failures++;
    end
    a_ra_pf_alloc_reported :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (mshr_alloc_pf_i[h*16+:16] & ~mshr_alloc_i) == '0)
    else begin
      $error("jc_ra_inv_checker: hart %0d prefetch allocation %h outside the allocation report %h", h,
             mshr_alloc_pf_i[h*16+:16], mshr_alloc_i);
      jc_sva_pkg::failures++;
    end

    // Exits
    a_ra_fill_exits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) now_fill[h] && !ra_exit_req_i[h] |=> ra_exit_req_i[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d kept running ahead after its blocking fill", h);
      jc_sva_pkg::failures++;
    end
    a_ra_disable_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_active_i[h] && !ra_en_i[h] |-> ##[0:EXIT_BOUND] !ra_active_i[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d still in runahead %0d cycles after EN was cleared", h, EXIT_BOUND);
      jc_sva_pkg::failures++;
    end

    // jc_ex drops the resolution of a branch whose hart is flushed (jc_ex unit document,
    // Kills), so no branch that the exit killed resolves after it
    a_ra_no_late_resolve :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !br_late[h])
    else begin
      $error("jc_ra_inv_checker: hart %0d branch %0d resolved after the runahead exit that killed it", h,
             br_rob_id_i);
      jc_sva_pkg::failures++;
    end

    // Lines that the test names
    a_ra_bad_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(rd_req_valid_i && rd_req_line_i >= bad_lo && rd_req_line_i < bad_hi))
    else begin
      $error("jc_ra_inv_checker: line %h was read, which only a stale runahead load reaches", rd_req_line_i);
      jc_sva_pkg::failures++;
    end
  end

  // Runahead loads dropped by jc_dc for want of an MSHR (all 16 in use) and at the prefetch
  // cap, seen on jc_ra's counter increments one cycle after jc_dc's report. A cycle with a
  // failed prefetch fill is left out, because that fill counts as dropped too.
  logic [4:0] drop_busy_d1;
  logic [4:0] drop_pf_busy_d1;
  logic [4:0] drop_cap_d1;
  logic drop_err_d1;
  logic [NUM_HARTS-1:0] drop_active_d1;
  logic [NUM_HARTS-1:0] drop_no_mshr;
  logic [NUM_HARTS-1:0] drop_at_cap;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_busy_d1 <= '0;
      drop_pf_busy_d1 <= '0;
      drop_cap_d1 <= '0;
      drop_err_d1 <= 1'b0;
      drop_active_d1 <= '0;
    end else begin
      drop_busy_d1 <= mshr_busy_i;
      drop_pf_busy_d1 <= pf_busy_i;
      drop_cap_d1 <= pf_cap_i;
      drop_err_d1 <= bfill_valid_i && bfill_err_i;
      drop_active_d1 <= ra_active_i;
    end
  end
  always_comb
    for (int h = 0; h < NUM_HARTS; h++) begin
      drop_no_mshr[h] = drop_active_d1[h] && !drop_err_d1 && evt_pf_dropped_i[h*2+:2] != 2'd0 &&
          drop_busy_d1 == 5'd16;
      drop_at_cap[h] = drop_active_d1[h] && !drop_err_d1 && evt_pf_dropped_i[h*2+:2] != 2'd0 &&
          drop_busy_d1 < 5'd16 && drop_pf_busy_d1 >= drop_cap_d1;
    end

  // Event log of decisions, periods, MSHRs and load results, printed with +ra_log
  bit ra_log;
  longint unsigned log_cycle;
  initial ra_log = $test$plusargs("ra_log");
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_cycle <= 0;
    end else begin
      log_cycle <= log_cycle + 1;
      if (ra_log) begin
        for (int h = 0; h < NUM_HARTS; h++) begin
          if (decide[h])
            $display("ra_log %0d: hart %0d decision lq %0d mshr %0d age %0d mark %b fill %b", log_cycle, h,
                     head_lq_i[h*5+:5], mk_mshr[head_lq_i[h*5+:5]], age_now[mk_mshr[head_lq_i[h*5+:5]]],
                     ov_mark[h][mk_mshr[head_lq_i[h*5+:5]]], decide_fill[h]);
          if (evt_entered_i[h] || evt_short_i[h] || evt_overlap_i[h] || evt_useless_i[h])
            $display("ra_log %0d: hart %0d outcome entered %b short %b overlap %b useless %b", log_cycle, h,
                     evt_entered_i[h], evt_short_i[h], evt_overlap_i[h], evt_useless_i[h]);
          if (now_fill[h] || now_irq[h] || now_disable[h])
            $display("ra_log %0d: hart %0d exit cause fill %b irq %b disable %b, blocking mshr %0d age %0d marks %h",
                     log_cycle, h, now_fill[h], now_irq[h], now_disable[h], blk_now[h], age_now[blk_now[h]],
                     ov_mark[h]);
          if (ra_exit_i[h]) $display("ra_log %0d: hart %0d exit", log_cycle, h);
        end
        for (int m = 0; m < 16; m++)
        if (mshr_alloc_i[m])
          $display("ra_log %0d: mshr %0d allocated, prefetch of harts %b, busy %0d pf %0d", log_cycle, m,
                   {mshr_alloc_pf_i[(NUM_HARTS-1)*16+m], mshr_alloc_pf_i[m]}, mshr_busy_i, pf_busy_i);
        if (fill_valid_i) $display("ra_log %0d: mshr %0d filled, age %0d", log_cycle, fill_mshr_i, age_now[fill_mshr_i]);
        if (rd_req_valid_i && rd_req_ready_i)
          $display("ra_log %0d: mshr %0d reads line %h prefetch %b", log_cycle, rd_req_mshr_i, rd_req_line_i,
                   rd_req_pf_i);
        for (int p = 0; p < 2; p++)
        if (ld_res_valid_i[p] && ld_res_miss_i[p])
          $display("ra_log %0d: hart %0d load lq %0d misses on mshr %0d", log_cycle, ld_res_hart_i[p],
                   ld_res_lq_i[p*5+:5], ld_res_mshr_i[p*4+:4]);
      end
    end
  end

  // Cover points of the runahead periods
  cp_ra_enter :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |ra_enter_i);
  cp_ra_flt_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |evt_short_i);
  cp_ra_flt_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |evt_overlap_i);
  cp_ra_ovl_kept :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |ov_kept);
  cp_ra_ovl_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |ov_dropped);
  cp_ra_flt_useless :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |evt_useless_i);
  cp_ra_fill_at_decision :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |decide_fill);
  cp_ra_fill_at_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(ra_enter_i & now_fill));
  cp_ra_exit_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |exit_fill);
  cp_ra_exit_irq :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |exit_irq);
  cp_ra_exit_disable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |exit_disable);
  cp_ra_exit_uninstalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |exit_uninstalled);
  cp_ra_irq_at_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |irq_at_load);
  cp_ra_irq_with_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |irq_with_fill);
  cp_ra_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &ra_active_i && NUM_HARTS == 2);
  cp_mshr_full_both_ra :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &ra_active_i && NUM_HARTS == 2 && mshr_busy_i == 5'd16);
  cp_ra_no_free_mshr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |exit_no_free);
  cp_ra_drop_no_mshr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |drop_no_mshr);
  cp_ra_drop_at_cap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |drop_at_cap);
  cp_pf_cap_reached :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |pf_capped);
  cp_br_resolve_after_exit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |br_late);
  cp_ra_exit_div_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |exit_div);
  cp_ra_exit_branch_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |exit_br_open);
  cp_walk_across_exit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ptw_rsp_valid_i && walk_crossed[ptw_rsp_id_i]);
  cp_ra_bi_reserved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |bi_resv_ra);
  cp_ra_amo_other_resv :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |amo_other_resv);
  cp_ra_detach :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |detach_many);
  cp_ra_detach_reused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(detach_reused & ra_exit_i));
  cp_ra_pf_bus_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pf_err);
  cp_ra_probe_prefetch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) probe_hit);

  // Each watched path was busy, or tried, while a hart ran ahead
  cp_ra_watch_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |watch_drain);
  cp_ra_watch_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |watch_store);
  cp_ra_watch_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |watch_locked);
  cp_ra_watch_io :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |watch_io);
  cp_ra_watch_csr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |watch_csr);
  cp_ra_watch_trap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |watch_trap);
  cp_ra_watch_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |watch_commit);
  cp_ra_watch_fence :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |watch_fence);

endmodule
