// F2 prediction from the target buffer and the bimodal table

module jc_bp_f2 (
    off_i,
    hit_i,
    pos_i,
    kind_i,
    target_i,
    bim_taken_i,
    ras_top_i,
    taken_o,
    target_o
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  input wire [BP_POS_W-1:0] off_i;
  input wire [BP_BTB_WAYS-1:0] hit_i;
  input wire [BP_BTB_WAYS*BP_POS_W-1:0] pos_i;
  input wire [BP_BTB_WAYS*BR_KIND_W-1:0] kind_i;
  input wire [BP_BTB_WAYS*PC_W-1:0] target_i;
  input wire [BP_POS_N-1:0] bim_taken_i;
  input wire [PC_W-1:0] ras_top_i;
  output reg taken_o;
  output reg [PC_W-1:0] target_o;

  reg [BP_BTB_WAYS-1:0] cand;
  reg [BP_POS_W-1:0] way_pos;
  reg [BR_KIND_W-1:0] way_kind;
  integer way_index;
  integer pos_index;

  // Taken ways at or after the offset
  always @(*) begin
    for (way_index = 0; way_index < BP_BTB_WAYS; way_index = way_index + 1) begin
      way_pos = pos_i[way_index*BP_POS_W+:BP_POS_W];
      way_kind = kind_i[way_index*BR_KIND_W+:BR_KIND_W];
      cand[way_index] = hit_i[way_index] && (way_pos >= off_i) &&
          ((way_kind != BR_KIND_COND) || bim_taken_i[way_pos]);
    end
  end

  // First taken position, the lowest way among equals
  always @(*) begin
    taken_o  = 1'b0;
    target_o = {PC_W{1'b0}};
    for (pos_index = BP_POS_N - 1; pos_index >= 0; pos_index = pos_index - 1) begin
      for (way_index = BP_BTB_WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
        if (cand[way_index] && (pos_i[way_index*BP_POS_W+:BP_POS_W] == pos_index[BP_POS_W-1:0])) begin
          taken_o = 1'b1;
          if (kind_i[way_index*BR_KIND_W+:BR_KIND_W] == BR_KIND_RET) begin
            target_o = ras_top_i;
          end else begin
            target_o = target_i[way_index*PC_W+:PC_W];
          end
        end
      end
    end
  end

endmodule
