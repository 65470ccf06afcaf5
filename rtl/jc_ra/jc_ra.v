// Runahead controller

module jc_ra (
    clk_i,
    rst_ni,
    ra_en_i,
    ra_short_en_i,
    ra_overlap_en_i,
    ra_useless_en_i,
    ra_threshold_i,
    ra_short_limit_i,
    smt_ra_yield_i,
    smt_pf_cap_i,
    flush_valid_i,
    flush_hart_i,
    flush_ra_exit_i,
    ra_head_valid_i,
    ra_head_lq_i,
    ra_head_pc_i,
    ra_head_dst_we_i,
    ra_head_dst_fp_i,
    ra_head_dst_preg_i,
    irq_pending_i,
    ds_valid_i,
    ds_lq_i,
    ds_lq_idx_i,
    ld_res_valid_i,
    ld_res_miss_i,
    ld_res_hart_i,
    ld_res_lq_idx_i,
    ld_res_mshr_i,
    mshr_alloc_i,
    mshr_alloc_pf_i,
    fill_valid_i,
    fill_mshr_i,
    dc_fill_valid_i,
    dc_fill_last_i,
    dc_fill_err_i,
    mshr_busy_i,
    mshr_kept_i,
    pf_busy_i,
    pf_issued_i,
    pf_dropped_i,
    ra_enter_o,
    ra_active_o,
    ra_exit_o,
    ra_dst_valid_o,
    ra_dst_fp_o,
    ra_dst_preg_o,
    ra_exit_req_o,
    ra_exit_pc_o,
    ra_blk_err_o,
    fetch_stop_o,
    hart_yield_o,
    evt_ra_entered_o,
    evt_ra_flt_short_o,
    evt_ra_flt_overlap_o,
    evt_ra_flt_useless_o,
    evt_pf_issued_o,
    evt_pf_dropped_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_ra_defs.vh"

  parameter NUM_HARTS = 2;

  localparam H = NUM_HARTS;
  localparam LANES = DECODE_W;
  localparam PIPES = 2;
  localparam LIM_W = APB_RA_LIMIT_W;

  input wire clk_i;
  input wire rst_ni;

  // APB controls
  input wire [H-1:0] ra_en_i;
  input wire [H-1:0] ra_short_en_i;
  input wire [H-1:0] ra_overlap_en_i;
  input wire [H-1:0] ra_useless_en_i;
  input wire [H*LIM_W-1:0] ra_threshold_i;
  input wire [H*LIM_W-1:0] ra_short_limit_i;
  input wire [RA_YIELD_W-1:0] smt_ra_yield_i;
  input wire [RA_CAP_W-1:0] smt_pf_cap_i;

  // Hart flush
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire flush_ra_exit_i;

  // ROB head loads, interrupts and commit lanes
  input wire [H-1:0] ra_head_valid_i;
  input wire [H*LQ_IDX_W-1:0] ra_head_lq_i;
  input wire [H*PC_W-1:0] ra_head_pc_i;
  input wire [H-1:0] ra_head_dst_we_i;
  input wire [H-1:0] ra_head_dst_fp_i;
  input wire [H*PREG_W-1:0] ra_head_dst_preg_i;
  input wire [H-1:0] irq_pending_i;

  // Dispatch into the LQ
  input wire [LANES-1:0] ds_valid_i;
  input wire [LANES-1:0] ds_lq_i;
  input wire [LANES*LQ_IDX_W-1:0] ds_lq_idx_i;

  // L1D load results, MSHRs and prefetches
  input wire [PIPES-1:0] ld_res_valid_i;
  input wire [PIPES-1:0] ld_res_miss_i;
  input wire [PIPES*HART_W-1:0] ld_res_hart_i;
  input wire [PIPES*LQ_IDX_W-1:0] ld_res_lq_idx_i;
  input wire [PIPES*MSHR_IDX_W-1:0] ld_res_mshr_i;
  input wire [MSHR_N-1:0] mshr_alloc_i;
  input wire [H*MSHR_N-1:0] mshr_alloc_pf_i;
  input wire fill_valid_i;
  input wire [MSHR_IDX_W-1:0] fill_mshr_i;
  input wire [RA_CAP_W-1:0] mshr_busy_i;
  input wire [H-1:0] mshr_kept_i;

  // L1D fill beats from jc_biu, for the error of the last beat
  input wire dc_fill_valid_i;
  input wire dc_fill_last_i;
  input wire dc_fill_err_i;
  input wire [RA_CAP_W-1:0] pf_busy_i;
  input wire [H*RA_PF_EVT_W-1:0] pf_issued_i;
  input wire [H*RA_PF_EVT_W-1:0] pf_dropped_i;

  // Period control
  output wire [H-1:0] ra_enter_o;
  output wire [H-1:0] ra_active_o;
  output wire [H-1:0] ra_exit_o;
  output wire [H-1:0] ra_dst_valid_o;
  output wire [H-1:0] ra_dst_fp_o;
  output wire [H*PREG_W-1:0] ra_dst_preg_o;
  output wire [H-1:0] ra_exit_req_o;
  output wire [H*PC_W-1:0] ra_exit_pc_o;
  output wire [H-1:0] ra_blk_err_o;
  output wire [H-1:0] fetch_stop_o;
  output wire [H-1:0] hart_yield_o;

  // Counter increments
  output wire [H-1:0] evt_ra_entered_o;
  output wire [H-1:0] evt_ra_flt_short_o;
  output wire [H-1:0] evt_ra_flt_overlap_o;
  output wire [H-1:0] evt_ra_flt_useless_o;
  output reg [H*RA_PF_EVT_W-1:0] evt_pf_issued_o;
  output reg [H*RA_PF_EVT_W-1:0] evt_pf_dropped_o;

  // ---------------------------------------------------------------- shared state
  wire [MSHR_N-1:0] mshr_out;
  wire [MSHR_N*RA_CNT_W-1:0] mshr_age;

  jc_ra_mshr u_mshr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (mshr_alloc_i),
      .fill_valid_i(fill_valid_i),
      .fill_mshr_i (fill_mshr_i),
      .out_o       (mshr_out),
      .age_o       (mshr_age)
  );

  wire [H-1:0] dec_set;
  wire [H*LQ_IDX_W-1:0] dec_lq;
  wire [H-1:0] mark_wait;
  wire [H*HART_W-1:0] mark_hart;
  wire [H*MSHR_IDX_W-1:0] mark_mshr;
  wire [H-1:0] mark_dec;

  jc_ra_marks #(
      .NUM_HARTS(NUM_HARTS)
  ) u_marks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ds_valid_i  (ds_valid_i),
      .ds_lq_i     (ds_lq_i),
      .ds_lq_idx_i (ds_lq_idx_i),
      .res_valid_i (ld_res_valid_i),
      .res_miss_i  (ld_res_miss_i),
      .res_hart_i  (ld_res_hart_i),
      .res_lq_i    (ld_res_lq_idx_i),
      .res_mshr_i  (ld_res_mshr_i),
      .mshr_alloc_i(mshr_alloc_i),
      .mshr_out_i  (mshr_out),
      .fill_valid_i(fill_valid_i),
      .fill_mshr_i (fill_mshr_i),
      .dec_set_i   (dec_set),
      .dec_lq_i    (dec_lq),
      .rd_lq_i     (ra_head_lq_i),
      .rd_wait_o   (mark_wait),
      .rd_hart_o   (mark_hart),
      .rd_mshr_o   (mark_mshr),
      .rd_dec_o    (mark_dec)
  );

  // Error of the fill that ends in this cycle, registered as jc_dc registers the fill
  reg fill_err_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_err_q <= 1'b0;
    end else begin
      fill_err_q <= dc_fill_valid_i && dc_fill_last_i && dc_fill_err_i;
    end
  end

  // Room for a prefetch of each hart, and the cap that stops its fetch. MSHRs that jc_dc keeps
  // for the other hart's share, or for a store or locked read of the hart, leave no room.
  wire [H-1:0] pf_room = {H{(mshr_busy_i < RA_MSHR_ALL) && (pf_busy_i < smt_pf_cap_i)}} & ~mshr_kept_i;
  wire [H-1:0] pf_capped = {H{pf_busy_i >= smt_pf_cap_i}} | mshr_kept_i;

  // Yield window of RA_YIELD cycles, whose first cycle does not yield
  reg [RA_YIELD_W-1:0] yield_pos_q;
  wire [RA_YIELD_W-1:0] yield_last = (smt_ra_yield_i == {RA_YIELD_W{1'b0}}) ?
      {RA_YIELD_W{1'b0}} : (smt_ra_yield_i - {{(RA_YIELD_W - 1) {1'b0}}, 1'b1});
  wire [RA_YIELD_W-1:0] yield_pos_d = (yield_pos_q >= yield_last) ?
      {RA_YIELD_W{1'b0}} : (yield_pos_q + {{(RA_YIELD_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_pos_q <= {RA_YIELD_W{1'b0}};
    end else begin
      yield_pos_q <= yield_pos_d;
    end
  end

  wire yield_slot = (yield_pos_d != {RA_YIELD_W{1'b0}});

  // ---------------------------------------------------------------- harts
  genvar g;
  generate
    for (g = 0; g < H; g = g + 1) begin : g_hart
      localparam [HART_W-1:0] HART_ID = g;
      wire flush_here = flush_valid_i && (flush_hart_i == HART_ID);

      jc_ra_hart #(
          .HART(g)
      ) u_hart (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .en_i           (ra_en_i[g]),
          .short_en_i     (ra_short_en_i[g]),
          .overlap_en_i   (ra_overlap_en_i[g]),
          .useless_en_i   (ra_useless_en_i[g]),
          .threshold_i    (ra_threshold_i[g*LIM_W+:LIM_W]),
          .short_limit_i  (ra_short_limit_i[g*LIM_W+:LIM_W]),
          .head_valid_i   (ra_head_valid_i[g]),
          .head_lq_i      (ra_head_lq_i[g*LQ_IDX_W+:LQ_IDX_W]),
          .head_pc_i      (ra_head_pc_i[g*PC_W+:PC_W]),
          .head_dst_we_i  (ra_head_dst_we_i[g]),
          .head_dst_fp_i  (ra_head_dst_fp_i[g]),
          .head_dst_preg_i(ra_head_dst_preg_i[g*PREG_W+:PREG_W]),
          .mark_wait_i    (mark_wait[g]),
          .mark_hart_i    (mark_hart[g*HART_W+:HART_W]),
          .mark_mshr_i    (mark_mshr[g*MSHR_IDX_W+:MSHR_IDX_W]),
          .mark_dec_i     (mark_dec[g]),
          .mshr_age_i     (mshr_age),
          .irq_pending_i  (irq_pending_i[g]),
          .flush_i        (flush_here),
          .flush_exit_i   (flush_here && flush_ra_exit_i),
          .mshr_alloc_i   (mshr_alloc_i),
          .mshr_alloc_pf_i(mshr_alloc_pf_i[g*MSHR_N+:MSHR_N]),
          .fill_valid_i   (fill_valid_i),
          .fill_mshr_i    (fill_mshr_i),
          .fill_err_i     (fill_err_q),
          .pf_issued_i    (pf_issued_i[g*RA_PF_EVT_W+:RA_PF_EVT_W]),
          .pf_room_i      (pf_room[g]),
          .pf_capped_i    (pf_capped[g]),
          .yield_slot_i   (yield_slot),
          .dec_set_o      (dec_set[g]),
          .dec_lq_o       (dec_lq[g*LQ_IDX_W+:LQ_IDX_W]),
          .enter_o        (ra_enter_o[g]),
          .active_o       (ra_active_o[g]),
          .exit_o         (ra_exit_o[g]),
          .exit_req_o     (ra_exit_req_o[g]),
          .exit_pc_o      (ra_exit_pc_o[g*PC_W+:PC_W]),
          .blk_err_o      (ra_blk_err_o[g]),
          .dst_valid_o    (ra_dst_valid_o[g]),
          .dst_fp_o       (ra_dst_fp_o[g]),
          .dst_preg_o     (ra_dst_preg_o[g*PREG_W+:PREG_W]),
          .fetch_stop_o   (fetch_stop_o[g]),
          .yield_o        (hart_yield_o[g]),
          .evt_entered_o  (evt_ra_entered_o[g]),
          .evt_short_o    (evt_ra_flt_short_o[g]),
          .evt_overlap_o  (evt_ra_flt_overlap_o[g]),
          .evt_useless_o  (evt_ra_flt_useless_o[g])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- prefetch counters
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_pf_issued_o  <= {(H * RA_PF_EVT_W) {1'b0}};
      evt_pf_dropped_o <= {(H * RA_PF_EVT_W) {1'b0}};
    end else begin
      evt_pf_issued_o  <= pf_issued_i;
      evt_pf_dropped_o <= pf_dropped_i;
    end
  end

endmodule
