// Runahead control of one hart

module jc_ra_hart (
    clk_i,
    rst_ni,
    en_i,
    short_en_i,
    overlap_en_i,
    useless_en_i,
    threshold_i,
    short_limit_i,
    head_valid_i,
    head_lq_i,
    head_pc_i,
    head_dst_we_i,
    head_dst_fp_i,
    head_dst_preg_i,
    mark_wait_i,
    mark_hart_i,
    mark_mshr_i,
    mark_dec_i,
    mshr_age_i,
    irq_pending_i,
    flush_i,
    flush_exit_i,
    mshr_alloc_i,
    mshr_alloc_pf_i,
    fill_valid_i,
    fill_mshr_i,
    fill_err_i,
    pf_issued_i,
    pf_room_i,
    pf_capped_i,
    yield_slot_i,
    dec_set_o,
    dec_lq_o,
    enter_o,
    active_o,
    exit_o,
    exit_req_o,
    exit_pc_o,
    blk_err_o,
    dst_valid_o,
    dst_fp_o,
    dst_preg_o,
    fetch_stop_o,
    yield_o,
    evt_entered_o,
    evt_short_o,
    evt_overlap_o,
    evt_useless_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_ra_defs.vh"

  parameter HART = 0;

  localparam [HART_W-1:0] HART_ID = HART;

  input wire clk_i;
  input wire rst_ni;

  // Controls
  input wire en_i;
  input wire short_en_i;
  input wire overlap_en_i;
  input wire useless_en_i;
  input wire [APB_RA_LIMIT_W-1:0] threshold_i;
  input wire [APB_RA_LIMIT_W-1:0] short_limit_i;

  // ROB head and its miss mark
  input wire head_valid_i;
  input wire [LQ_IDX_W-1:0] head_lq_i;
  input wire [PC_W-1:0] head_pc_i;
  input wire head_dst_we_i;
  input wire head_dst_fp_i;
  input wire [PREG_W-1:0] head_dst_preg_i;
  input wire mark_wait_i;
  input wire [HART_W-1:0] mark_hart_i;
  input wire [MSHR_IDX_W-1:0] mark_mshr_i;
  input wire mark_dec_i;
  input wire [MSHR_N*RA_CNT_W-1:0] mshr_age_i;

  // Interrupts and kills of this hart
  input wire irq_pending_i;
  input wire flush_i;
  input wire flush_exit_i;

  // MSHR allocations, and those that prefetches of this hart made
  input wire [MSHR_N-1:0] mshr_alloc_i;
  input wire [MSHR_N-1:0] mshr_alloc_pf_i;

  // L1D
  input wire fill_valid_i;
  input wire [MSHR_IDX_W-1:0] fill_mshr_i;
  input wire fill_err_i;
  input wire [RA_PF_EVT_W-1:0] pf_issued_i;
  input wire pf_room_i;
  input wire pf_capped_i;
  input wire yield_slot_i;

  // Decision taken for an LQ entry
  output wire dec_set_o;
  output wire [LQ_IDX_W-1:0] dec_lq_o;

  // Period control
  output reg enter_o;
  output wire active_o;
  output wire exit_o;
  output wire exit_req_o;
  output reg [PC_W-1:0] exit_pc_o;
  output reg blk_err_o;
  output reg dst_valid_o;
  output reg dst_fp_o;
  output reg [PREG_W-1:0] dst_preg_o;
  output reg fetch_stop_o;
  output reg yield_o;

  // Decision events
  output reg evt_entered_o;
  output reg evt_short_o;
  output reg evt_overlap_o;
  output reg evt_useless_o;

  function [RA_CNT_W-1:0] sat_add;
    input [RA_CNT_W-1:0] value;
    input [RA_LANE_CNT_W-1:0] step;
    reg [RA_CNT_W:0] sum;
    begin
      sum = {1'b0, value} + {{(RA_CNT_W + 1 - RA_LANE_CNT_W) {1'b0}}, step};
      sat_add = sum[RA_CNT_W] ? RA_CNT_MAX : sum[RA_CNT_W-1:0];
    end
  endfunction

  reg [RA_ST_W-1:0] state_q;
  wire idle = (state_q == RA_ST_IDLE);

  // ---------------------------------------------------------------- decision
  // The head load waits on a miss of this hart and nothing takes the hart away now
  wire head_wait = head_valid_i && mark_wait_i && (mark_hart_i == HART_ID) && idle &&
      !irq_pending_i && !flush_i;

  // Cycles the head has already waited without a break. A waiting load leaves the head
  // only through a cycle in which it does not wait, so a run belongs to one load.
  reg run_q;
  reg [RA_CNT_W-1:0] run_cnt_q;
  wire [RA_CNT_W-1:0] waited = run_q ? run_cnt_q : {RA_CNT_W{1'b0}};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      run_cnt_q <= {RA_CNT_W{1'b0}};
    end else begin
      run_q <= head_wait;
      run_cnt_q <= sat_add(waited, {{(RA_LANE_CNT_W - 1) {1'b0}}, 1'b1});
    end
  end

  // The first head load after an exit is the blocking load refetched, which keeps its decision
  reg keep_q;
  wire kept = keep_q && head_valid_i && (head_pc_i == exit_pc_o);

  wire decide = head_wait && !mark_dec_i && !kept && (waited >= threshold_i);
  assign dec_set_o = decide || kept;
  assign dec_lq_o  = head_lq_i;

  // Compare every MSHR's age with the limit beside the mark lookup, then select
  reg [MSHR_N-1:0] old_mshr;
  integer mshr_index;
  always @* begin
    for (mshr_index = 0; mshr_index < MSHR_N; mshr_index = mshr_index + 1) begin
      old_mshr[mshr_index] = (mshr_age_i[mshr_index*RA_CNT_W+:RA_CNT_W] > short_limit_i);
    end
  end

  // Filters in their order
  wire head_fill = fill_valid_i && (fill_mshr_i == mark_mshr_i);

  reg [MSHR_N-1:0] ovl_mark_q;

  wire [RA_USE_IDX_W-1:0] use_idx = head_pc_i[RA_USE_PC_LSB+:RA_USE_IDX_W];
  wire [RA_USE_CTR_W-1:0] use_ctr;
  wire [RA_USE_BLK_W-1:0] use_blk;

  wire short_hit = short_en_i && old_mshr[mark_mshr_i];
  wire overlap_hit = overlap_en_i && ovl_mark_q[mark_mshr_i];
  wire useless_low = useless_en_i && (use_ctr < RA_USE_CTR_PASS);
  wire useless_hit = useless_low && (use_blk != RA_USE_BLK_LAST);

  wire go = decide && en_i && !head_fill;
  wire take_short = go && short_hit;
  wire take_overlap = go && !short_hit && overlap_hit;
  wire reach_useless = go && !short_hit && !overlap_hit;
  wire take_useless = reach_useless && useless_hit;
  wire enter = reach_useless && !useless_hit;

  // Count a low entry's blocked decisions, the eighth runs and restarts the count
  wire blk_we = reach_useless && useless_low;
  wire [RA_USE_BLK_W-1:0] blk_next = useless_hit ?
      (use_blk + {{(RA_USE_BLK_W - 1) {1'b0}}, 1'b1}) : {RA_USE_BLK_W{1'b0}};

  // ---------------------------------------------------------------- period
  reg [MSHR_IDX_W-1:0] blk_mshr_q;
  wire blk_fill = fill_valid_i && (fill_mshr_i == blk_mshr_q);
  wire cause = blk_fill || irq_pending_i || !en_i;
  assign exit_o = flush_exit_i;

  reg [RA_ST_W-1:0] state_d;
  always @* begin
    state_d = state_q;
    case (state_q)
      RA_ST_IDLE: begin
        if (enter) begin
          state_d = RA_ST_RUN;
        end
      end
      RA_ST_RUN: begin
        if (cause) begin
          state_d = RA_ST_EXIT;
        end
      end
      RA_ST_EXIT: begin
        if (flush_exit_i) begin
          state_d = RA_ST_IDLE;
        end
      end
      default: begin
        state_d = RA_ST_IDLE;
      end
    endcase
  end

  wire active_d = (state_d != RA_ST_IDLE);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RA_ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign active_o   = !idle;
  assign exit_req_o = (state_q == RA_ST_EXIT);

  // Follow the blocking fill past the exit, because an interrupt or EN cleared can end the
  // period first; its bus error goes to the refetched load
  reg trk_q;
  wire trk_fill = trk_q && blk_fill;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q <= 1'b0;
      blk_err_o <= 1'b0;
      keep_q <= 1'b0;
    end else begin
      if (enter) begin
        trk_q <= 1'b1;
        blk_err_o <= 1'b0;
      end else if (trk_fill) begin
        trk_q <= 1'b0;
        blk_err_o <= fill_err_i;
      end
      if (flush_exit_i) begin
        keep_q <= 1'b1;
      end else if (flush_i || head_valid_i) begin
        keep_q <= 1'b0;
      end
    end
  end

  // Period statistics
  reg pf_seen_q;
  reg room_seen_q;
  reg [RA_USE_IDX_W-1:0] period_idx_q;

  wire pf_now = active_o && (pf_issued_i != {RA_PF_EVT_W{1'b0}});
  wire pf_seen_d = pf_seen_q || pf_now;
  wire room_seen_d = room_seen_q || ((state_q == RA_ST_RUN) && pf_room_i);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_seen_q <= 1'b0;
      room_seen_q <= 1'b0;
      period_idx_q <= {RA_USE_IDX_W{1'b0}};
    end else if (enter) begin
      pf_seen_q <= 1'b0;
      room_seen_q <= 1'b0;
      period_idx_q <= use_idx;
    end else if (active_o) begin
      pf_seen_q   <= pf_seen_d;
      room_seen_q <= room_seen_d;
    end
  end

  // Overlap marks: the prefetches of the running period, kept at an exit on the blocking fill
  // only when at least half as old as the blocking MSHR
  wire running = (state_q == RA_ST_RUN);
  wire [RA_CNT_W-2:0] blk_age_upper = mshr_age_i[blk_mshr_q*RA_CNT_W+1+:RA_CNT_W-1];
  wire [RA_CNT_W-1:0] blk_half = {1'b0, blk_age_upper};
  reg [MSHR_N-1:0] ovl_early;
  reg [MSHR_N-1:0] ovl_mark_d;
  integer ovl_index;
  always @* begin
    for (ovl_index = 0; ovl_index < MSHR_N; ovl_index = ovl_index + 1) begin
      ovl_early[ovl_index] = (mshr_age_i[ovl_index*RA_CNT_W+:RA_CNT_W] >= blk_half);
    end
    ovl_mark_d = ovl_mark_q;
    if (running && cause) begin
      ovl_mark_d = ovl_mark_q & ovl_early & {MSHR_N{blk_fill}};
    end
    ovl_mark_d = (ovl_mark_d & ~mshr_alloc_i) |
        (mshr_alloc_i & mshr_alloc_pf_i & {MSHR_N{running && !cause}});
    if (enter) begin
      ovl_mark_d = {MSHR_N{1'b0}};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovl_mark_q <= {MSHR_N{1'b0}};
    end else begin
      ovl_mark_q <= ovl_mark_d;
    end
  end

  // Useless-period table, trained when the period ends
  jc_ra_useless u_useless (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_idx_i    (use_idx),
      .rd_ctr_o    (use_ctr),
      .rd_blk_o    (use_blk),
      .blk_we_i    (blk_we),
      .blk_idx_i   (use_idx),
      .blk_i       (blk_next),
      .train_i     (exit_o),
      .train_idx_i (period_idx_q),
      .train_up_i  (pf_seen_d),
      .train_down_i(room_seen_d)
  );

  // ---------------------------------------------------------------- outputs
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enter_o <= 1'b0;
      dst_valid_o <= 1'b0;
      dst_fp_o <= 1'b0;
      dst_preg_o <= {PREG_W{1'b0}};
      exit_pc_o <= {PC_W{1'b0}};
      blk_mshr_q <= {MSHR_IDX_W{1'b0}};
      fetch_stop_o <= 1'b0;
      yield_o <= 1'b0;
      evt_entered_o <= 1'b0;
      evt_short_o <= 1'b0;
      evt_overlap_o <= 1'b0;
      evt_useless_o <= 1'b0;
    end else begin
      enter_o <= enter;
      dst_valid_o <= enter && head_dst_we_i;
      if (enter) begin
        dst_fp_o   <= head_dst_fp_i;
        dst_preg_o <= head_dst_preg_i;
        exit_pc_o  <= head_pc_i;
        blk_mshr_q <= mark_mshr_i;
      end
      fetch_stop_o <= active_d && pf_capped_i;
      yield_o <= active_d && yield_slot_i;
      evt_entered_o <= enter;
      evt_short_o <= take_short;
      evt_overlap_o <= take_overlap;
      evt_useless_o <= take_useless;
    end
  end

endmodule
