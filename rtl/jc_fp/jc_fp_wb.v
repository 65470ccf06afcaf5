// Write-back register of one result port

module jc_fp_wb (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    valid_i,
    rd_we_i,
    prd_i,
    data_i,
    flags_i,
    illegal_i,
    rob_id_i,
    hart_i,
    mask_i,
    cmp_valid_o,
    wb_valid_o,
    wb_prd_o,
    wb_data_o,
    fflags_o,
    illegal_o,
    rob_id_o,
    hart_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Kills
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Result at the end of its last stage
  input wire valid_i;
  input wire rd_we_i;
  input wire [PREG_W-1:0] prd_i;
  input wire [XLEN-1:0] data_i;
  input wire [FP_FLAGS_W-1:0] flags_i;
  input wire illegal_i;
  input wire [ROB_ID_W-1:0] rob_id_i;
  input wire [HART_W-1:0] hart_i;
  input wire [BR_MASK_W-1:0] mask_i;

  // Write-back and completion
  output wire cmp_valid_o;
  output wire wb_valid_o;
  output wire [PREG_W-1:0] wb_prd_o;
  output wire [XLEN-1:0] wb_data_o;
  output wire [FP_FLAGS_W-1:0] fflags_o;
  output wire illegal_o;
  output wire [ROB_ID_W-1:0] rob_id_o;
  output wire [HART_W-1:0] hart_o;

  reg fp_valid_wb;
  reg fp_rd_we_wb;
  reg [PREG_W-1:0] fp_prd_wb;
  reg [XLEN-1:0] fp_data_wb;
  reg [FP_FLAGS_W-1:0] fp_flags_wb;
  reg fp_illegal_wb;
  reg [ROB_ID_W-1:0] fp_rob_id_wb;
  reg [HART_W-1:0] fp_hart_wb;
  reg [BR_MASK_W-1:0] fp_mask_wb;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fp_valid_wb <= 1'b0;
    end else begin
      fp_valid_wb <= valid_i;
    end
  end

  always @(posedge clk_i) begin
    if (valid_i) begin
      fp_rd_we_wb <= rd_we_i;
      fp_prd_wb <= prd_i;
      fp_data_wb <= data_i;
      fp_flags_wb <= flags_i;
      fp_illegal_wb <= illegal_i;
      fp_rob_id_wb <= rob_id_i;
      fp_hart_wb <= hart_i;
      fp_mask_wb <= mask_i;
    end
  end

  // Drop the result if a kill arrives in the write-back cycle
  wire fp_alive_wb;

  jc_fp_kill u_kill (
      .valid_i         (fp_valid_wb),
      .mask_i          (fp_mask_wb),
      .hart_i          (fp_hart_wb),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (fp_alive_wb)
  );

  assign cmp_valid_o = fp_alive_wb;
  assign wb_valid_o = fp_alive_wb && fp_rd_we_wb;
  assign wb_prd_o = fp_prd_wb;
  assign wb_data_o = fp_data_wb;
  assign fflags_o = fp_flags_wb;
  assign illegal_o = fp_illegal_wb;
  assign rob_id_o = fp_rob_id_wb;
  assign hart_o = fp_hart_wb;

endmodule
