// F3 prediction from predecode, tagged directions and the return stack

module jc_bp_f3 (
    blk_i,
    off_i,
    hit_i,
    wpos_i,
    target_i,
    pred_i,
    pd_cond_i,
    pd_jump_i,
    pd_call_i,
    pd_ret_i,
    ras_top_i,
    f2_taken_i,
    f2_target_i,
    taken_o,
    pos_o,
    npc_o,
    redirect_o,
    cnt_o,
    ncond_o,
    hbit_o,
    push_o,
    pop_o,
    push_value_o,
    rank_data_o
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  localparam [BP_POS_W-1:0] LAST_POS = {BP_POS_W{1'b1}};
  localparam [PC_W-1:0] HALFWORD = 2;

  input wire [BP_BLK_W-1:0] blk_i;
  input wire [BP_POS_W-1:0] off_i;
  input wire [BP_BTB_WAYS-1:0] hit_i;
  input wire [BP_BTB_WAYS*BP_POS_W-1:0] wpos_i;
  input wire [BP_BTB_WAYS*PC_W-1:0] target_i;
  input wire [BP_POS_N-1:0] pred_i;
  input wire [BP_POS_N-1:0] pd_cond_i;
  input wire [BP_POS_N-1:0] pd_jump_i;
  input wire [BP_POS_N-1:0] pd_call_i;
  input wire [BP_POS_N-1:0] pd_ret_i;
  input wire [PC_W-1:0] ras_top_i;
  input wire f2_taken_i;
  input wire [PC_W-1:0] f2_target_i;
  output reg taken_o;
  output wire [BP_POS_W-1:0] pos_o;
  output wire [PC_W-1:0] npc_o;
  output wire redirect_o;
  output reg [BP_CNT_W-1:0] cnt_o;
  output reg [BP_CNT_W-1:0] ncond_o;
  output wire hbit_o;
  output wire push_o;
  output wire pop_o;
  output wire [PC_W-1:0] push_value_o;
  output reg [BP_POS_N*BP_QE_W-1:0] rank_data_o;

  // Kinds by position, calls first
  wire [BP_POS_N-1:0] f3_call = pd_call_i;
  wire [BP_POS_N-1:0] f3_ret = pd_ret_i & ~pd_call_i;
  wire [BP_POS_N-1:0] f3_jump = pd_jump_i & ~pd_call_i & ~pd_ret_i;
  wire [BP_POS_N-1:0] f3_cond = pd_cond_i & ~pd_call_i & ~pd_ret_i & ~pd_jump_i;

  // Target buffer per position, the lowest way first
  reg [BP_POS_N-1:0] f3_known;
  reg [PC_W-1:0] f3_btb_target[0:BP_POS_N-1];
  integer pos_index;
  integer way_index;

  always @(*) begin
    for (pos_index = 0; pos_index < BP_POS_N; pos_index = pos_index + 1) begin
      f3_known[pos_index] = 1'b0;
      f3_btb_target[pos_index] = {PC_W{1'b0}};
      for (way_index = BP_BTB_WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
        if (hit_i[way_index] && (wpos_i[way_index*BP_POS_W+:BP_POS_W] == pos_index[BP_POS_W-1:0])) begin
          f3_known[pos_index] = 1'b1;
          f3_btb_target[pos_index] = target_i[way_index*PC_W+:PC_W];
        end
      end
    end
  end

  // Taken positions
  reg [BP_POS_N-1:0] f3_taken_at;
  reg [BP_POS_W-1:0] f3_first;
  reg [PC_W-1:0] f3_target;

  always @(*) begin
    for (pos_index = 0; pos_index < BP_POS_N; pos_index = pos_index + 1) begin
      f3_taken_at[pos_index] = (pos_index >= off_i) &&
          (f3_ret[pos_index] || ((f3_jump[pos_index] || f3_call[pos_index]) && f3_known[pos_index]) ||
           (f3_cond[pos_index] && f3_known[pos_index] && pred_i[pos_index]));
    end
    taken_o   = 1'b0;
    f3_first  = {BP_POS_W{1'b0}};
    f3_target = {PC_W{1'b0}};
    for (pos_index = BP_POS_N - 1; pos_index >= 0; pos_index = pos_index - 1) begin
      if (f3_taken_at[pos_index]) begin
        taken_o   = 1'b1;
        f3_first  = pos_index[BP_POS_W-1:0];
        f3_target = f3_ret[pos_index] ? ras_top_i : f3_btb_target[pos_index];
      end
    end
  end

  // Redirect against F2
  wire [PC_W-1:0] f3_seq = {blk_i + 1'b1, 4'b0};
  wire [PC_W-1:0] f2_npc = f2_taken_i ? f2_target_i : f3_seq;

  assign pos_o = taken_o ? f3_first : LAST_POS;
  assign npc_o = taken_o ? f3_target : f3_seq;
  assign redirect_o = (npc_o != f2_npc);

  // Delivered branches up to the end of the block
  wire [BP_POS_N-1:0] f3_branch = f3_call | f3_ret | f3_jump | f3_cond;
  reg  [BP_POS_N-1:0] f3_deliv;

  always @(*) begin
    for (pos_index = 0; pos_index < BP_POS_N; pos_index = pos_index + 1) begin
      f3_deliv[pos_index] = f3_branch[pos_index] && (pos_index >= off_i) && (pos_index <= pos_o);
    end
  end

  // Rank, position and older conditionals of each delivered branch
  always @(*) begin
    cnt_o = {BP_CNT_W{1'b0}};
    ncond_o = {BP_CNT_W{1'b0}};
    rank_data_o = {(BP_POS_N * BP_QE_W) {1'b0}};
    for (pos_index = 0; pos_index < BP_POS_N; pos_index = pos_index + 1) begin
      if (f3_deliv[pos_index]) begin
        rank_data_o[cnt_o[BP_POS_W-1:0]*BP_QE_W+:BP_QE_W] = {
          ncond_o[BP_POS_W-1:0], pos_index[BP_POS_W-1:0], cnt_o[BP_POS_W-1:0]
        };
        cnt_o = cnt_o + 1'b1;
        if (f3_cond[pos_index]) begin
          ncond_o = ncond_o + 1'b1;
        end
      end
    end
  end

  assign hbit_o = taken_o && f3_cond[f3_first];
  assign push_o = taken_o && f3_call[f3_first];
  assign pop_o = taken_o && f3_ret[f3_first];
  assign push_value_o = {blk_i, f3_first, 1'b0} + HALFWORD;

endmodule
