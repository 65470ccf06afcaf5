// Valid, branch mask and metadata of one pipeline stage

module jc_fp_stage #(
    parameter META_W = 8
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    valid_i,
    mask_i,
    hart_i,
    meta_i,
    alive_o,
    mask_o,
    hart_o,
    meta_o
);

  `include "jc_params.vh"

  input wire clk_i;
  input wire rst_ni;

  // Kills
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // From the previous stage, already checked against the kills
  input wire valid_i;
  input wire [BR_MASK_W-1:0] mask_i;
  input wire [HART_W-1:0] hart_i;
  input wire [META_W-1:0] meta_i;

  // This stage; the mask has the bit of a branch resolving now cleared
  output wire alive_o;
  output wire [BR_MASK_W-1:0] mask_o;
  output wire [HART_W-1:0] hart_o;
  output wire [META_W-1:0] meta_o;

  reg fp_valid;
  reg [BR_MASK_W-1:0] fp_mask;
  reg [HART_W-1:0] fp_hart;
  reg [META_W-1:0] fp_meta;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fp_valid <= 1'b0;
    end else begin
      fp_valid <= valid_i;
    end
  end

  always @(posedge clk_i) begin
    if (valid_i) begin
      fp_mask <= mask_i;
      fp_hart <= hart_i;
      fp_meta <= meta_i;
    end
  end

  jc_fp_kill u_kill (
      .valid_i         (fp_valid),
      .mask_i          (fp_mask),
      .hart_i          (fp_hart),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (alive_o)
  );

  wire [BR_MASK_W-1:0] fp_clear = brk_valid_i ?
      ({{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i) : {BR_MASK_W{1'b0}};

  assign mask_o = fp_mask & ~fp_clear;
  assign hart_o = fp_hart;
  assign meta_o = fp_meta;

endmodule
