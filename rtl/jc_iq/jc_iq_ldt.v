// Load tracking from EX to LW

module jc_iq_ldt (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ex_valid_i,
    ex_hart_i,
    ex_mask_i,
    ex_pay_i,
    da_valid_o,
    da_pay_o,
    lw_valid_o,
    lw_pay_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_iq_defs.vh"

  localparam LT_W = PREG_W + 1;

  genvar k;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Loads with a destination in EX, and their FP flag and destination
  input wire [IQ_LD_N-1:0] ex_valid_i;
  input wire [IQ_LD_N*HART_W-1:0] ex_hart_i;
  input wire [IQ_LD_N*BR_MASK_W-1:0] ex_mask_i;
  input wire [IQ_LD_N*LT_W-1:0] ex_pay_i;

  // The same loads in DA and LW
  output wire [IQ_LD_N-1:0] da_valid_o;
  output wire [IQ_LD_N*LT_W-1:0] da_pay_o;
  output wire [IQ_LD_N-1:0] lw_valid_o;
  output wire [IQ_LD_N*LT_W-1:0] lw_pay_o;

  wire [IQ_LD_N*(2*HART_W+2*BR_MASK_W)-1:0] iq_unused;

  generate
    for (k = 0; k < IQ_LD_N; k = k + 1) begin : g_ldt
      wire tg_valid;
      wire [HART_W-1:0] tg_hart;
      wire [BR_MASK_W-1:0] tg_mask;
      wire [LT_W-1:0] tg_pay;
      wire [HART_W-1:0] da_hart;
      wire [BR_MASK_W-1:0] da_mask;
      wire [HART_W-1:0] lw_hart;
      wire [BR_MASK_W-1:0] lw_mask;

      jc_iq_dly #(
          .PW(LT_W)
      ) u_tg (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .brk_valid_i     (brk_valid_i),
          .brk_mispredict_i(brk_mispredict_i),
          .brk_tag_i       (brk_tag_i),
          .flush_valid_i   (flush_valid_i),
          .flush_hart_i    (flush_hart_i),
          .valid_i         (ex_valid_i[k]),
          .hart_i          (ex_hart_i[k*HART_W+:HART_W]),
          .mask_i          (ex_mask_i[k*BR_MASK_W+:BR_MASK_W]),
          .pay_i           (ex_pay_i[k*LT_W+:LT_W]),
          .valid_o         (tg_valid),
          .hart_o          (tg_hart),
          .mask_o          (tg_mask),
          .pay_o           (tg_pay)
      );

      jc_iq_dly #(
          .PW(LT_W)
      ) u_da (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .brk_valid_i     (brk_valid_i),
          .brk_mispredict_i(brk_mispredict_i),
          .brk_tag_i       (brk_tag_i),
          .flush_valid_i   (flush_valid_i),
          .flush_hart_i    (flush_hart_i),
          .valid_i         (tg_valid),
          .hart_i          (tg_hart),
          .mask_i          (tg_mask),
          .pay_i           (tg_pay),
          .valid_o         (da_valid_o[k]),
          .hart_o          (da_hart),
          .mask_o          (da_mask),
          .pay_o           (da_pay_o[k*LT_W+:LT_W])
      );

      jc_iq_dly #(
          .PW(LT_W)
      ) u_lw (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .brk_valid_i     (brk_valid_i),
          .brk_mispredict_i(brk_mispredict_i),
          .brk_tag_i       (brk_tag_i),
          .flush_valid_i   (flush_valid_i),
          .flush_hart_i    (flush_hart_i),
          .valid_i         (da_valid_o[k]),
          .hart_i          (da_hart),
          .mask_i          (da_mask),
          .pay_i           (da_pay_o[k*LT_W+:LT_W]),
          .valid_o         (lw_valid_o[k]),
          .hart_o          (lw_hart),
          .mask_o          (lw_mask),
          .pay_o           (lw_pay_o[k*LT_W+:LT_W])
      );

      assign iq_unused[k*(2*HART_W+2*BR_MASK_W)+:2*HART_W+2*BR_MASK_W] = {
        lw_hart, lw_mask, da_hart, da_mask
      };
    end
  endgenerate


  wire ldt_unused = ^iq_unused;

endmodule
