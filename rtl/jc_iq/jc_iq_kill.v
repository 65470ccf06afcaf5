// Kill check and mask update of one operation

module jc_iq_kill (
    mask_i,
    hart_i,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    kill_o,
    mask_o
);

  `include "jc_params.vh"

  input wire [BR_MASK_W-1:0] mask_i;
  input wire [HART_W-1:0] hart_i;
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  output wire kill_o;
  output wire [BR_MASK_W-1:0] mask_o;

  wire [BR_MASK_W-1:0] iq_tag_bit = {{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i;

  assign kill_o = (brk_valid_i && brk_mispredict_i && mask_i[brk_tag_i]) ||
      (flush_valid_i && (flush_hart_i == hart_i));

  // Clear the bit of a correctly predicted branch
  assign mask_o = (brk_valid_i && !brk_mispredict_i) ? (mask_i & ~iq_tag_bit) : mask_i;

endmodule
