// One pipeline stage of a tracked operation, with both kills

module jc_iq_dly #(
    parameter PW = 8
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    valid_i,
    hart_i,
    mask_i,
    pay_i,
    valid_o,
    hart_o,
    mask_o,
    pay_o
);

  `include "jc_params.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire valid_i;
  input wire [HART_W-1:0] hart_i;
  input wire [BR_MASK_W-1:0] mask_i;
  input wire [PW-1:0] pay_i;
  output reg valid_o;
  output reg [HART_W-1:0] hart_o;
  output reg [BR_MASK_W-1:0] mask_o;
  output reg [PW-1:0] pay_o;

  wire iq_kill;
  wire [BR_MASK_W-1:0] iq_mask;

  jc_iq_kill u_kill (
      .mask_i          (mask_i),
      .hart_i          (hart_i),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .kill_o          (iq_kill),
      .mask_o          (iq_mask)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i && !iq_kill;
    end
  end

  always @(posedge clk_i) begin
    hart_o <= hart_i;
    mask_o <= iq_mask;
    pay_o <= pay_i;
  end

endmodule
