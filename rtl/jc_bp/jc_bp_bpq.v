// Prediction queue pointers and per-branch entries of one hart

module jc_bp_bpq (
    clk_i,
    rst_ni,
    tail_o,
    stall_o,
    al_en_i,
    al_cnt_i,
    wr_en_i,
    wr_base_i,
    wr_cnt_i,
    wr_data_i,
    rep_en_i,
    rep_idx_i,
    flush_i,
    cm_en_i,
    ex_idx_i,
    ex_rank_o,
    rs_idx_i,
    rs_pos_o,
    rs_ncond_o,
    cm_idx_i,
    cm_rank_o,
    cm_pos_o
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  localparam [BP_BPQ_PTR_W-1:0] STALL_COUNT = BP_BPQ_N - BP_BPQ_STALL_FREE;

  input wire clk_i;
  input wire rst_ni;
  output wire [BPQ_IDX_W-1:0] tail_o;
  output wire stall_o;

  // Allocation in F3, entry writes one cycle later
  input wire al_en_i;
  input wire [BP_CNT_W-1:0] al_cnt_i;
  input wire wr_en_i;
  input wire [BPQ_IDX_W-1:0] wr_base_i;
  input wire [BP_CNT_W-1:0] wr_cnt_i;
  input wire [BP_POS_N*BP_QE_W-1:0] wr_data_i;

  // Release
  input wire rep_en_i;
  input wire [BPQ_IDX_W-1:0] rep_idx_i;
  input wire flush_i;
  input wire cm_en_i;

  // Entry reads
  input wire [BPQ_IDX_W-1:0] ex_idx_i;
  output wire [BP_POS_W-1:0] ex_rank_o;
  input wire [BPQ_IDX_W-1:0] rs_idx_i;
  output wire [BP_POS_W-1:0] rs_pos_o;
  output wire [BP_POS_W-1:0] rs_ncond_o;
  input wire [BPQ_IDX_W-1:0] cm_idx_i;
  output wire [BP_POS_W-1:0] cm_rank_o;
  output wire [BP_POS_W-1:0] cm_pos_o;

  reg [BP_BPQ_PTR_W-1:0] bq_head_q;
  reg [BP_BPQ_PTR_W-1:0] bq_tail_q;
  reg [BP_POS_W-1:0] bq_rank_q[0:BP_BPQ_N-1];
  reg [BP_POS_W-1:0] bq_pos_q[0:BP_BPQ_N-1];
  reg [BP_POS_W-1:0] bq_ncond_q[0:BP_BPQ_N-1];

  wire [BP_BPQ_PTR_W-1:0] bq_head_next = bq_head_q + {{(BP_BPQ_PTR_W - 1) {1'b0}}, cm_en_i};

  // Tail after the repaired branch
  wire [BPQ_IDX_W-1:0] bq_rep_dist = rep_idx_i - bq_head_q[BPQ_IDX_W-1:0];
  wire [BP_BPQ_PTR_W-1:0] bq_rep_tail = bq_head_q + {1'b0, bq_rep_dist} + 1'b1;

  // Flush, then repair, then allocation
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_head_q <= {BP_BPQ_PTR_W{1'b0}};
      bq_tail_q <= {BP_BPQ_PTR_W{1'b0}};
    end else begin
      bq_head_q <= bq_head_next;
      if (flush_i) begin
        bq_tail_q <= bq_head_next;
      end else if (rep_en_i) begin
        bq_tail_q <= bq_rep_tail;
      end else if (al_en_i) begin
        bq_tail_q <= bq_tail_q + {{(BP_BPQ_PTR_W - BP_CNT_W) {1'b0}}, al_cnt_i};
      end
    end
  end

  // Write rank k of the block at base plus k
  integer wr_rank;

  always @(posedge clk_i) begin
    if (wr_en_i) begin
      for (wr_rank = 0; wr_rank < BP_POS_N; wr_rank = wr_rank + 1) begin
        if (wr_rank[BP_CNT_W-1:0] < wr_cnt_i) begin
          bq_rank_q[wr_base_i+wr_rank[BPQ_IDX_W-1:0]] <= wr_data_i[wr_rank*BP_QE_W+BP_QE_RANK_LSB+:BP_POS_W];
          bq_pos_q[wr_base_i+wr_rank[BPQ_IDX_W-1:0]] <= wr_data_i[wr_rank*BP_QE_W+BP_QE_POS_LSB+:BP_POS_W];
          bq_ncond_q[wr_base_i+wr_rank[BPQ_IDX_W-1:0]] <= wr_data_i[wr_rank*BP_QE_W+BP_QE_NCOND_LSB+:BP_POS_W];
        end
      end
    end
  end

  // Stall while fewer entries are free than a block can hold
  wire [BP_BPQ_PTR_W-1:0] bq_count = bq_tail_q - bq_head_q;

  assign tail_o = bq_tail_q[BPQ_IDX_W-1:0];
  assign stall_o = (bq_count > STALL_COUNT);
  assign ex_rank_o = bq_rank_q[ex_idx_i];
  assign rs_pos_o = bq_pos_q[rs_idx_i];
  assign rs_ncond_o = bq_ncond_q[rs_idx_i];
  assign cm_rank_o = bq_rank_q[cm_idx_i];
  assign cm_pos_o = bq_pos_q[cm_idx_i];

endmodule
