// Dispatch decode and queue use counts

module jc_lsu_disp #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ra_active_i,
    ds_valid_i,
    ds_hart_i,
    ds_rob_row_i,
    ds_uop_i,
    ds_mask_i,
    ds_lq_i,
    ds_lq_idx_i,
    ds_sq_i,
    ds_sq_idx_i,
    lq_v_i,
    lq_hart_i,
    sq_v_i,
    sq_hart_i,
    lq_al_o,
    sq_al_o,
    ds_ra_o,
    ds_amo_o,
    ds_rob_o,
    ds_size_o,
    ds_uns_o,
    ds_box_o,
    ds_rdfp_o,
    ds_word_o,
    ds_op_o,
    ds_skind_o,
    ds_ssidx_o,
    ds_osq_o,
    sq_alloc_o,
    lq_take_o,
    sq_take_o,
    lq_used_o,
    sq_used_o,
    d1_valid_o,
    d1_load_o,
    d1_store_o,
    d1_hart_o,
    d1_ssidx_o,
    d1_lq_o,
    d1_sq_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NH = NUM_HARTS;
  localparam L = LSU_LANES;
  localparam USED_W = 6;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus and runahead
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire [NH-1:0] ra_active_i;

  // Dispatch from jc_ren
  input wire [L-1:0] ds_valid_i;
  input wire [HART_W-1:0] ds_hart_i;
  input wire [ROB_ROW_W-1:0] ds_rob_row_i;
  input wire [L*DU_W-1:0] ds_uop_i;
  input wire [L*BR_MASK_W-1:0] ds_mask_i;
  input wire [L-1:0] ds_lq_i;
  input wire [L*LQ_IDX_W-1:0] ds_lq_idx_i;
  input wire [L-1:0] ds_sq_i;
  input wire [L*SQ_IDX_W-1:0] ds_sq_idx_i;

  // Queue occupancy
  input wire [LQ_N-1:0] lq_v_i;
  input wire [LQ_N*HART_W-1:0] lq_hart_i;
  input wire [SQ_N-1:0] sq_v_i;
  input wire [SQ_N*HART_W-1:0] sq_hart_i;

  // Allocations and the decoded fields of each lane
  output reg [L-1:0] lq_al_o;
  output reg [L-1:0] sq_al_o;
  output wire ds_ra_o;
  output reg [L-1:0] ds_amo_o;
  output reg [L*ROB_ID_W-1:0] ds_rob_o;
  output reg [L*SIZE_W-1:0] ds_size_o;
  output reg [L-1:0] ds_uns_o;
  output reg [L-1:0] ds_box_o;
  output reg [L-1:0] ds_rdfp_o;
  output reg [L-1:0] ds_word_o;
  output reg [L*OP_W-1:0] ds_op_o;
  output reg [L*SK_W-1:0] ds_skind_o;
  output reg [L*SSIT_W-1:0] ds_ssidx_o;
  output reg [L*SQ_N-1:0] ds_osq_o;
  output reg [SQ_N-1:0] sq_alloc_o;

  // Offers taken, and entries held per hart, registered
  output reg [LSU_OFFER_CNT_W-1:0] lq_take_o;
  output reg [LSU_OFFER_CNT_W-1:0] sq_take_o;
  output reg [NH*USED_W-1:0] lq_used_o;
  output reg [NH*USED_W-1:0] sq_used_o;

  // Loads and stores of the group one cycle after dispatch, for the store-set predictor
  output reg [L-1:0] d1_valid_o;
  output reg [L-1:0] d1_load_o;
  output reg [L-1:0] d1_store_o;
  output reg [HART_W-1:0] d1_hart_o;
  output reg [L*SSIT_W-1:0] d1_ssidx_o;
  output reg [L*LQ_IDX_W-1:0] d1_lq_o;
  output reg [L*SQ_IDX_W-1:0] d1_sq_o;

  // Per-hart inputs padded to the largest hart count, so that a hart selects in range
  wire [MAX_HARTS*(1)-1:0] ra_active_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, ra_active_i};

  integer k;
  integer e;
  integer h;

  // Decode the lanes; a lane killed in its dispatch cycle takes no entry
  wire [BR_MASK_W-1:0] brk_bit = {{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i;
  wire ds_flushed = flush_valid_i && (flush_hart_i == ds_hart_i);
  assign ds_ra_o = ra_active_i_all[ds_hart_i];

  reg [L-1:0] ds_live;
  reg [L-1:0] ds_load;
  reg [L-1:0] ds_store;
  reg [SQ_N-1:0] sq_prior;
  reg [FU_W-1:0] fu;
  reg [OP_W-1:0] op;
  reg [DU_W-1:0] uop;

  always @* begin
    sq_prior   = {SQ_N{1'b0}};
    sq_alloc_o = {SQ_N{1'b0}};
    for (e = 0; e < SQ_N; e = e + 1) begin
      sq_prior[e] = sq_v_i[e] && (sq_hart_i[e*HART_W+:HART_W] == ds_hart_i);
    end
    for (k = 0; k < L; k = k + 1) begin
      uop = ds_uop_i[k*DU_W+:DU_W];
      fu = uop[DU_FU_LSB+:DU_FU_W];
      op = uop[DU_OP_LSB+:DU_OP_W];
      ds_live[k] = ds_valid_i[k] && !ds_flushed &&
          !(brk_valid_i && brk_mispredict_i && ((ds_mask_i[k*BR_MASK_W+:BR_MASK_W] & brk_bit) != 0));
      lq_al_o[k] = ds_live[k] && ds_lq_i[k];
      sq_al_o[k] = ds_live[k] && ds_sq_i[k];
      ds_amo_o[k] = (fu == FU_AMO);
      ds_load[k] = lq_al_o[k] && !ds_amo_o[k];
      ds_store[k] = sq_al_o[k] && !ds_amo_o[k];
      ds_rob_o[k*ROB_ID_W+:ROB_ID_W] = {ds_rob_row_i, k[ROB_SLOT_W-1:0]};
      ds_word_o[k] = uop[DU_WORD_BIT];
      ds_rdfp_o[k] = uop[DU_RD_FP_BIT];
      ds_op_o[k*OP_W+:OP_W] = op;
      ds_size_o[k*SIZE_W+:SIZE_W] = ds_amo_o[k] ? (uop[DU_WORD_BIT] ? MEM_SIZE_W : MEM_SIZE_D) : op[1:0];
      ds_uns_o[k] = op[OP_MEM_UNSIGNED_BIT] || (uop[DU_RD_FP_BIT] && !ds_amo_o[k]);
      ds_box_o[k] = uop[DU_RD_FP_BIT] && !ds_amo_o[k] && (op[1:0] == MEM_SIZE_W);
      ds_skind_o[k*SK_W+:SK_W] = !ds_amo_o[k] ? SK_STORE :
          ((op == OP_AMO_LR) ? SK_LR : ((op == OP_AMO_SC) ? SK_SC : SK_AMO));
      ds_ssidx_o[k*SSIT_W+:SSIT_W] = uop[DU_PC_LSB+1+:SSIT_W];
      ds_osq_o[k*SQ_N+:SQ_N] = sq_prior;
      if (sq_al_o[k]) begin
        sq_prior[ds_sq_idx_i[k*SQ_IDX_W+:SQ_IDX_W]] = 1'b1;
        sq_alloc_o[ds_sq_idx_i[k*SQ_IDX_W+:SQ_IDX_W]] = 1'b1;
      end
    end
  end

  // Count the offers taken: rename takes them as a prefix, one per lane that needs an entry
  always @* begin
    lq_take_o = {LSU_OFFER_CNT_W{1'b0}};
    sq_take_o = {LSU_OFFER_CNT_W{1'b0}};
    for (k = 0; k < L; k = k + 1) begin
      lq_take_o = lq_take_o + {{(LSU_OFFER_CNT_W - 1) {1'b0}}, lq_al_o[k]};
      sq_take_o = sq_take_o + {{(LSU_OFFER_CNT_W - 1) {1'b0}}, sq_al_o[k]};
    end
  end

  // Count the entries held per hart, with this cycle's allocations
  reg [NH*USED_W-1:0] lq_cnt;
  reg [NH*USED_W-1:0] sq_cnt;
  always @* begin
    lq_cnt = {NH * USED_W{1'b0}};
    sq_cnt = {NH * USED_W{1'b0}};
    for (h = 0; h < NH; h = h + 1) begin
      for (e = 0; e < LQ_N; e = e + 1) begin
        if (lq_v_i[e] && (lq_hart_i[e*HART_W+:HART_W] == h[HART_W-1:0])) begin
          lq_cnt[h*USED_W+:USED_W] = lq_cnt[h*USED_W+:USED_W] + 1'b1;
        end
      end
      for (e = 0; e < SQ_N; e = e + 1) begin
        if (sq_v_i[e] && (sq_hart_i[e*HART_W+:HART_W] == h[HART_W-1:0])) begin
          sq_cnt[h*USED_W+:USED_W] = sq_cnt[h*USED_W+:USED_W] + 1'b1;
        end
      end
      if (ds_hart_i == h[HART_W-1:0]) begin
        lq_cnt[h*USED_W+:USED_W] = lq_cnt[h*USED_W+:USED_W] +
            {{(USED_W - LSU_OFFER_CNT_W) {1'b0}}, lq_take_o};
        sq_cnt[h*USED_W+:USED_W] = sq_cnt[h*USED_W+:USED_W] +
            {{(USED_W - LSU_OFFER_CNT_W) {1'b0}}, sq_take_o};
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_used_o  <= {NH * USED_W{1'b0}};
      sq_used_o  <= {NH * USED_W{1'b0}};
      d1_valid_o <= {L{1'b0}};
    end else begin
      lq_used_o  <= lq_cnt;
      sq_used_o  <= sq_cnt;
      d1_valid_o <= (ds_load | ds_store) & {L{!ds_ra_o}};
    end
  end

  always @(posedge clk_i) begin
    d1_load_o  <= ds_load;
    d1_store_o <= ds_store;
    d1_hart_o  <= ds_hart_i;
    d1_ssidx_o <= ds_ssidx_o;
    d1_lq_o    <= ds_lq_idx_i;
    d1_sq_o    <= ds_sq_idx_i;
  end

endmodule
