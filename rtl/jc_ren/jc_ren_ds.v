// Rename DS stage

module jc_ren_ds #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    r2_go_i,
    r2_hart_i,
    n2_lane_i,
    n2_uop_i,
    n2_class_i,
    n2_pdst_i,
    n2_psrc_i,
    n2_ready_i,
    n2_inv_i,
    n2_mask_i,
    n2_tag_i,
    n2_snap_i,
    n2_done_i,
    n2_inv_done_i,
    n2_iqa_i,
    n2_iqb_i,
    n2_iqm_i,
    n2_iqf_i,
    n2_lq_i,
    n2_sq_i,
    n2_lq_ord_i,
    n2_sq_ord_i,
    n2_need_i,
    n2_iq_need_i,
    rec_valid_i,
    rec_tag_i,
    hart_kill_i,
    clear_i,
    int_busy_i,
    int_inv_i,
    fp_busy_i,
    fp_inv_i,
    wb_int_valid_i,
    wb_int_preg_i,
    wb_int_inv_i,
    wb_fp_valid_i,
    wb_fp_preg_i,
    wb_fp_inv_i,
    rob_row_valid_i,
    rob_row_i,
    iqa_free_i,
    iqb_free_i,
    iqm_free_i,
    iqf_free_i,
    lq_free_cnt_i,
    lq_free_idx_i,
    sq_free_cnt_i,
    sq_free_idx_i,
    ds_ready_o,
    ds_held_o,
    ds_hart_o,
    ds_need_o,
    ds_pdst_o,
    ds_rob_alloc_o,
    ds_rob_row_o,
    ds_valid_o,
    ds_uop_o,
    ds_mask_o,
    ds_br_snap_o,
    ds_br_tag_o,
    ds_pdst_we_o,
    ds_pdst_old_o,
    ds_psrc_o,
    ds_src_ready_o,
    ds_src_inv_o,
    ds_done_o,
    ds_inv_o,
    ds_iqa_o,
    ds_iqb_o,
    ds_iqm_o,
    ds_iqf_o,
    ds_lq_o,
    ds_lq_idx_o,
    ds_sq_o,
    ds_sq_idx_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_ren_defs.vh"

  localparam LANES = REN_LANES;
  localparam SRCS = LANES * REN_SRC_N;
  localparam OPNDS = LANES * REN_OPND_N;
  localparam NEED_REC_W = REN_RES_N * REN_NEED_W;
  localparam FP_IDX_W = $clog2(PREG_FP_N);
  localparam OFFER_W = REN_LANE_W + 1;

  input wire clk_i;
  input wire rst_ni;
  input wire r2_go_i;
  input wire [HART_W-1:0] r2_hart_i;
  input wire [LANES-1:0] n2_lane_i;
  input wire [LANES*DU_W-1:0] n2_uop_i;
  input wire [LANES*REN_CL_W-1:0] n2_class_i;
  input wire [LANES*PREG_W-1:0] n2_pdst_i;
  input wire [SRCS*PREG_W-1:0] n2_psrc_i;
  input wire [OPNDS-1:0] n2_ready_i;
  input wire [OPNDS-1:0] n2_inv_i;
  input wire [LANES*BR_MASK_W-1:0] n2_mask_i;
  input wire [LANES*BR_TAG_W-1:0] n2_tag_i;
  input wire [LANES-1:0] n2_snap_i;
  input wire [LANES-1:0] n2_done_i;
  input wire [LANES-1:0] n2_inv_done_i;
  input wire [LANES-1:0] n2_iqa_i;
  input wire [LANES-1:0] n2_iqb_i;
  input wire [LANES-1:0] n2_iqm_i;
  input wire [LANES-1:0] n2_iqf_i;
  input wire [LANES-1:0] n2_lq_i;
  input wire [LANES-1:0] n2_sq_i;
  input wire [LANES*REN_LANE_W-1:0] n2_lq_ord_i;
  input wire [LANES*REN_LANE_W-1:0] n2_sq_ord_i;
  input wire [NEED_REC_W-1:0] n2_need_i;
  input wire [4*REN_NEED_W-1:0] n2_iq_need_i;
  input wire rec_valid_i;
  input wire [BR_TAG_W-1:0] rec_tag_i;
  input wire [NUM_HARTS-1:0] hart_kill_i;
  input wire [BR_MASK_W-1:0] clear_i;
  input wire [PREG_INT_N-1:0] int_busy_i;
  input wire [PREG_INT_N-1:0] int_inv_i;
  input wire [PREG_FP_N-1:0] fp_busy_i;
  input wire [PREG_FP_N-1:0] fp_inv_i;
  input wire [INT_WB_PORTS-1:0] wb_int_valid_i;
  input wire [INT_WB_PORTS*PREG_W-1:0] wb_int_preg_i;
  input wire [INT_WB_PORTS-1:0] wb_int_inv_i;
  input wire [FP_WB_PORTS-1:0] wb_fp_valid_i;
  input wire [FP_WB_PORTS*PREG_W-1:0] wb_fp_preg_i;
  input wire [FP_WB_PORTS-1:0] wb_fp_inv_i;
  input wire rob_row_valid_i;
  input wire [ROB_ROW_W-1:0] rob_row_i;
  input wire [REN_CNT_W-1:0] iqa_free_i;
  input wire [REN_CNT_W-1:0] iqb_free_i;
  input wire [REN_CNT_W-1:0] iqm_free_i;
  input wire [REN_CNT_W-1:0] iqf_free_i;
  input wire [OFFER_W-1:0] lq_free_cnt_i;
  input wire [LANES*LQ_IDX_W-1:0] lq_free_idx_i;
  input wire [OFFER_W-1:0] sq_free_cnt_i;
  input wire [LANES*SQ_IDX_W-1:0] sq_free_idx_i;
  output wire ds_ready_o;
  output wire ds_held_o;
  output wire [HART_W-1:0] ds_hart_o;
  output wire [NEED_REC_W-1:0] ds_need_o;
  output wire [LANES*PREG_W-1:0] ds_pdst_o;
  output wire ds_rob_alloc_o;
  output wire [ROB_ROW_W-1:0] ds_rob_row_o;
  output wire [LANES-1:0] ds_valid_o;
  output wire [LANES*DU_W-1:0] ds_uop_o;
  output wire [LANES*BR_MASK_W-1:0] ds_mask_o;
  output wire [LANES-1:0] ds_br_snap_o;
  output wire [LANES*BR_TAG_W-1:0] ds_br_tag_o;
  output wire [LANES-1:0] ds_pdst_we_o;
  output wire [LANES*PREG_W-1:0] ds_pdst_old_o;
  output wire [OPNDS*PREG_W-1:0] ds_psrc_o;
  output wire [OPNDS-1:0] ds_src_ready_o;
  output wire [OPNDS-1:0] ds_src_inv_o;
  output wire [LANES-1:0] ds_done_o;
  output wire [LANES-1:0] ds_inv_o;
  output wire [LANES-1:0] ds_iqa_o;
  output wire [LANES-1:0] ds_iqb_o;
  output wire [LANES-1:0] ds_iqm_o;
  output wire [LANES-1:0] ds_iqf_o;
  output wire [LANES-1:0] ds_lq_o;
  output wire [LANES*LQ_IDX_W-1:0] ds_lq_idx_o;
  output wire [LANES-1:0] ds_sq_o;
  output wire [LANES*SQ_IDX_W-1:0] ds_sq_idx_o;

  // Read one bit of an integer register vector, zero past its end
  function int_bit;
    input [PREG_INT_N-1:0] vec;
    input [PREG_W-1:0] index;
    reg [(1<<PREG_W)-1:0] padded;
    begin
      padded = {(1 << PREG_W) {1'b0}};
      padded[PREG_INT_N-1:0] = vec;
      int_bit = padded[index];
    end
  endfunction

  // Match a register against this cycle's integer writebacks
  function int_wb_hit;
    input [INT_WB_PORTS-1:0] valid;
    input [INT_WB_PORTS*PREG_W-1:0] pregs;
    input [PREG_W-1:0] index;
    integer w;
    begin
      int_wb_hit = 1'b0;
      for (w = 0; w < INT_WB_PORTS; w = w + 1) begin
        if (valid[w] && pregs[w*PREG_W+:PREG_W] == index) begin
          int_wb_hit = 1'b1;
        end
      end
    end
  endfunction

  // Match a register against this cycle's FP writebacks
  function fp_wb_hit;
    input [FP_WB_PORTS-1:0] valid;
    input [FP_WB_PORTS*PREG_W-1:0] pregs;
    input [PREG_W-1:0] index;
    integer w;
    begin
      fp_wb_hit = 1'b0;
      for (w = 0; w < FP_WB_PORTS; w = w + 1) begin
        if (valid[w] && pregs[w*PREG_W+:PREG_W] == index) begin
          fp_wb_hit = 1'b1;
        end
      end
    end
  endfunction

  // Stage registers
  reg ds_valid_q;
  reg [HART_W-1:0] hart_q;
  reg [LANES-1:0] lane_q;
  reg [LANES*DU_W-1:0] uop_q;
  reg [LANES*REN_CL_W-1:0] cls_q;
  reg [LANES*PREG_W-1:0] pdst_q;
  reg [SRCS*PREG_W-1:0] psrc_q;
  reg [OPNDS-1:0] ready_q;
  reg [OPNDS-1:0] inv_q;
  reg [LANES*BR_MASK_W-1:0] mask_q;
  reg [LANES*BR_TAG_W-1:0] tag_q;
  reg [LANES-1:0] snap_q;
  reg [LANES-1:0] done_q;
  reg [LANES-1:0] inv_done_q;
  reg [LANES-1:0] iqa_q;
  reg [LANES-1:0] iqb_q;
  reg [LANES-1:0] iqm_q;
  reg [LANES-1:0] iqf_q;
  reg [LANES-1:0] lq_q;
  reg [LANES-1:0] sq_q;
  reg [LANES*REN_LANE_W-1:0] lq_ord_q;
  reg [LANES*REN_LANE_W-1:0] sq_ord_q;
  reg [NEED_REC_W-1:0] need_q;
  reg [4*REN_NEED_W-1:0] iq_need_q;

  function [REN_SUM_W-1:0] wide_need;
    input [REN_NEED_W-1:0] count;
    begin
      wide_need = {{(REN_SUM_W - REN_NEED_W) {1'b0}}, count};
    end
  endfunction

  function [REN_SUM_W-1:0] wide;
    input [REN_CNT_W-1:0] count;
    begin
      wide = {{(REN_SUM_W - REN_CNT_W) {1'b0}}, count};
    end
  endfunction

  // Kill by the group's branch mask or by its hart
  wire [BR_MASK_W-1:0] base_mask = mask_q[0+:BR_MASK_W];
  reg kill;
  integer h;
  always @* begin
    kill = rec_valid_i && base_mask[rec_tag_i];
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (hart_q == h[HART_W-1:0] && hart_kill_i[h]) begin
        kill = 1'b1;
      end
    end
    kill = kill && ds_valid_q;
  end

  // Room in the ROB, the issue queues, the LQ and the SQ
  wire [REN_NEED_W-1:0] lq_need = need_q[REN_RES_LQ*REN_NEED_W+:REN_NEED_W];
  wire [REN_NEED_W-1:0] sq_need = need_q[REN_RES_SQ*REN_NEED_W+:REN_NEED_W];
  wire room = rob_row_valid_i && wide_need(
      iq_need_q[0*REN_NEED_W+:REN_NEED_W]
  ) <= wide(
      iqa_free_i
  ) && wide_need(
      iq_need_q[1*REN_NEED_W+:REN_NEED_W]
  ) <= wide(
      iqb_free_i
  ) && wide_need(
      iq_need_q[2*REN_NEED_W+:REN_NEED_W]
  ) <= wide(
      iqm_free_i
  ) && wide_need(
      iq_need_q[3*REN_NEED_W+:REN_NEED_W]
  ) <= wide(
      iqf_free_i
  ) && lq_need <= {{(REN_NEED_W - OFFER_W) {1'b0}}, lq_free_cnt_i} &&
      sq_need <= {{(REN_NEED_W - OFFER_W) {1'b0}}, sq_free_cnt_i};
  wire ds_go = ds_valid_q && !kill && room;
  wire ds_ready = !ds_valid_q || ds_go || kill;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_valid_q <= 1'b0;
    end else begin
      ds_valid_q <= r2_go_i || (ds_valid_q && !ds_go && !kill);
    end
  end

  // Lanes and operand readiness of the held group
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= {LANES{1'b0}};
      ready_q <= {OPNDS{1'b0}};
    end else if (r2_go_i) begin
      lane_q <= n2_lane_i;
      ready_q <= n2_ready_i;
    end
  end

  // Drop resolved branch bits while the group waits
  integer k;
  always @(posedge clk_i) begin
    if (r2_go_i) begin
      hart_q <= r2_hart_i;
      uop_q <= n2_uop_i;
      cls_q <= n2_class_i;
      pdst_q <= n2_pdst_i;
      psrc_q <= n2_psrc_i;
      inv_q <= n2_inv_i;
      mask_q <= n2_mask_i;
      tag_q <= n2_tag_i;
      snap_q <= n2_snap_i;
      done_q <= n2_done_i;
      inv_done_q <= n2_inv_done_i;
      iqa_q <= n2_iqa_i;
      iqb_q <= n2_iqb_i;
      iqm_q <= n2_iqm_i;
      iqf_q <= n2_iqf_i;
      lq_q <= n2_lq_i;
      sq_q <= n2_sq_i;
      lq_ord_q <= n2_lq_ord_i;
      sq_ord_q <= n2_sq_ord_i;
      need_q <= n2_need_i;
      iq_need_q <= n2_iq_need_i;
    end else begin
      for (k = 0; k < LANES; k = k + 1) begin
        mask_q[k*BR_MASK_W+:BR_MASK_W] <= mask_q[k*BR_MASK_W+:BR_MASK_W] & ~clear_i;
      end
    end
  end

  // Operands, with this cycle's writebacks
  // Clear the readiness of an empty lane, whose source registers hold no reset value
  reg [OPNDS*PREG_W-1:0] psrc;
  reg [OPNDS-1:0] src_ready;
  reg [OPNDS-1:0] src_inv;
  reg [PREG_W-1:0] preg;
  reg src_fp;
  reg src_en;
  reg bit_ready;
  reg bit_inv;
  integer s;
  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      for (s = 0; s < REN_OPND_N; s = s + 1) begin
        preg = psrc_q[(k*REN_SRC_N+s)*PREG_W+:PREG_W];
        psrc[(k*REN_OPND_N+s)*PREG_W+:PREG_W] = preg;
        case (s)
          0: begin
            src_fp = uop_q[k*DU_W+DU_RS1_FP_BIT];
            src_en = uop_q[k*DU_W+DU_RS1_EN_BIT];
          end
          1: begin
            src_fp = uop_q[k*DU_W+DU_RS2_FP_BIT];
            src_en = uop_q[k*DU_W+DU_RS2_EN_BIT];
          end
          default: begin
            src_fp = 1'b1;
            src_en = uop_q[k*DU_W+DU_RS3_EN_BIT];
          end
        endcase
        if (src_fp) begin
          bit_ready = fp_busy_i[preg[FP_IDX_W-1:0]] || fp_wb_hit(wb_fp_valid_i, wb_fp_preg_i, preg);
          bit_inv = fp_inv_i[preg[FP_IDX_W-1:0]] ||
              fp_wb_hit(wb_fp_valid_i & wb_fp_inv_i, wb_fp_preg_i, preg);
        end else begin
          bit_ready = int_bit(int_busy_i, preg) || int_wb_hit(wb_int_valid_i, wb_int_preg_i, preg);
          bit_inv = int_bit(int_inv_i, preg) ||
              (preg != {PREG_W{1'b0}} &&
               int_wb_hit(wb_int_valid_i & wb_int_inv_i, wb_int_preg_i, preg));
        end
        src_ready[k*REN_OPND_N+s] = lane_q[k] && (ready_q[k*REN_OPND_N+s] || bit_ready);
        src_inv[k*REN_OPND_N+s]   = inv_q[k*REN_OPND_N+s] || (src_en && bit_inv);
      end
    end
  end

  // Outputs of the dispatching group
  reg [LANES-1:0] lane_go;
  reg [LANES*BR_MASK_W-1:0] mask;
  reg [LANES-1:0] pdst_we;
  reg [LANES*PREG_W-1:0] pdst_old;
  reg [LANES*LQ_IDX_W-1:0] lq_idx;
  reg [LANES*SQ_IDX_W-1:0] sq_idx;
  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      lane_go[k] = ds_go && lane_q[k];
      mask[k*BR_MASK_W+:BR_MASK_W] = mask_q[k*BR_MASK_W+:BR_MASK_W] & ~clear_i;
      pdst_we[k] = lane_q[k] && cls_q[k*REN_CL_W+REN_CL_DST];
      pdst_old[k*PREG_W+:PREG_W] = psrc_q[(k*REN_SRC_N+REN_SRC_OLD)*PREG_W+:PREG_W];
      lq_idx[k*LQ_IDX_W+:LQ_IDX_W] = lq_free_idx_i[lq_ord_q[k*REN_LANE_W+:REN_LANE_W]*LQ_IDX_W+:LQ_IDX_W];
      sq_idx[k*SQ_IDX_W+:SQ_IDX_W] = sq_free_idx_i[sq_ord_q[k*REN_LANE_W+:REN_LANE_W]*SQ_IDX_W+:SQ_IDX_W];
    end
  end

  assign ds_ready_o = ds_ready;
  assign ds_held_o = ds_valid_q;
  assign ds_hart_o = hart_q;
  assign ds_need_o = need_q;
  assign ds_pdst_o = pdst_q;
  assign ds_rob_alloc_o = ds_go;
  assign ds_rob_row_o = rob_row_i;
  assign ds_valid_o = lane_go;
  assign ds_uop_o = uop_q;
  assign ds_mask_o = mask;
  assign ds_br_snap_o = lane_go & snap_q;
  assign ds_br_tag_o = tag_q;
  assign ds_pdst_we_o = lane_go & pdst_we;
  assign ds_pdst_old_o = pdst_old;
  assign ds_psrc_o = psrc;
  assign ds_src_ready_o = src_ready;
  assign ds_src_inv_o = src_inv;
  assign ds_done_o = lane_go & done_q;
  assign ds_inv_o = lane_go & inv_done_q;
  assign ds_iqa_o = lane_go & iqa_q;
  assign ds_iqb_o = lane_go & iqb_q;
  assign ds_iqm_o = lane_go & iqm_q;
  assign ds_iqf_o = lane_go & iqf_q;
  assign ds_lq_o = lane_go & lq_q;
  assign ds_lq_idx_o = lq_idx;
  assign ds_sq_o = lane_go & sq_q;
  assign ds_sq_idx_o = sq_idx;

endmodule
