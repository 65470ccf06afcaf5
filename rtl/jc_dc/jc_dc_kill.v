// Kill check and branch mask update of one operation

module jc_dc_kill (
    valid_i,
    mask_i,
    hart_i,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    alive_o,
    mask_o
);

  `include "jc_params.vh"

  input wire valid_i;
  input wire [BR_MASK_W-1:0] mask_i;
  input wire [HART_W-1:0] hart_i;
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  output wire alive_o;
  output wire [BR_MASK_W-1:0] mask_o;

  wire brk_hit = brk_valid_i && brk_mispredict_i && mask_i[brk_tag_i];
  wire flush_hit = flush_valid_i && (flush_hart_i == hart_i);
  wire [BR_MASK_W-1:0] resolved = brk_valid_i ? ({{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i) :
      {BR_MASK_W{1'b0}};

  assign alive_o = valid_i && !brk_hit && !flush_hit;
  assign mask_o  = mask_i & ~resolved;

endmodule
