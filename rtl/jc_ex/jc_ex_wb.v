// Write-back register of one port

module jc_ex_wb (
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
    rob_id_i,
    hart_i,
    mask_i,
    cmp_valid_o,
    wb_valid_o,
    wb_prd_o,
    wb_data_o,
    rob_id_o,
    hart_o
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

  // Result at the end of its last stage
  input wire valid_i;
  input wire rd_we_i;
  input wire [PREG_W-1:0] prd_i;
  input wire [XLEN-1:0] data_i;
  input wire [ROB_ID_W-1:0] rob_id_i;
  input wire [HART_W-1:0] hart_i;
  input wire [BR_MASK_W-1:0] mask_i;

  // Write-back and completion
  output wire cmp_valid_o;
  output wire wb_valid_o;
  output wire [PREG_W-1:0] wb_prd_o;
  output wire [XLEN-1:0] wb_data_o;
  output wire [ROB_ID_W-1:0] rob_id_o;
  output wire [HART_W-1:0] hart_o;

  reg ex_valid_wb;
  reg ex_rd_we_wb;
  reg [PREG_W-1:0] ex_prd_wb;
  reg [XLEN-1:0] ex_data_wb;
  reg [ROB_ID_W-1:0] ex_rob_id_wb;
  reg [HART_W-1:0] ex_hart_wb;
  reg [BR_MASK_W-1:0] ex_mask_wb;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_wb <= 1'b0;
    end else begin
      ex_valid_wb <= valid_i;
    end
  end

  always @(posedge clk_i) begin
    if (valid_i) begin
      ex_rd_we_wb <= rd_we_i;
      ex_prd_wb <= prd_i;
      ex_data_wb <= data_i;
      ex_rob_id_wb <= rob_id_i;
      ex_hart_wb <= hart_i;
      ex_mask_wb <= mask_i;
    end
  end

  // Drop the result if a kill arrives in the write-back cycle
  wire ex_alive_wb;

  jc_ex_kill u_kill (
      .valid_i         (ex_valid_wb),
      .mask_i          (ex_mask_wb),
      .hart_i          (ex_hart_wb),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (ex_alive_wb)
  );

  assign cmp_valid_o = ex_alive_wb;
  assign wb_valid_o = ex_alive_wb && ex_rd_we_wb;
  assign wb_prd_o = ex_prd_wb;
  assign wb_data_o = ex_data_wb;
  assign rob_id_o = ex_rob_id_wb;
  assign hart_o = ex_hart_wb;

endmodule
