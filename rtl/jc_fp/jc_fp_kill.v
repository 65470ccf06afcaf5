// Kill check of one operation

module jc_fp_kill (
    valid_i,
    mask_i,
    hart_i,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    alive_o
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

  wire fp_brk_hit = brk_valid_i && brk_mispredict_i && mask_i[brk_tag_i];
  wire fp_flush_hit = flush_valid_i && (flush_hart_i == hart_i);

  assign alive_o = valid_i && !fp_brk_hit && !fp_flush_hit;

endmodule
