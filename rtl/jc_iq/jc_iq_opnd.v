// Operand bypass: write-back of the RR cycle, and of the EX cycle by a select made in RR

module jc_iq_opnd #(
    parameter NW = 7
) (
    clk_i,
    rr_tag_i,
    rf_data_i,
    rf_inv_i,
    wb_valid_i,
    wb_preg_i,
    wb_data_i,
    wb_inv_i,
    nx_valid_i,
    nx_preg_i,
    ex_data_o,
    ex_inv_o
);

  `include "jc_params.vh"

  input wire clk_i;

  // RR: register file read and the write-backs of this cycle
  input wire [PREG_W-1:0] rr_tag_i;
  input wire [XLEN-1:0] rf_data_i;
  input wire rf_inv_i;
  input wire [NW-1:0] wb_valid_i;
  input wire [NW*PREG_W-1:0] wb_preg_i;
  input wire [NW*XLEN-1:0] wb_data_i;
  input wire [NW-1:0] wb_inv_i;

  // Registers each write port writes in the next cycle
  input wire [NW-1:0] nx_valid_i;
  input wire [NW*PREG_W-1:0] nx_preg_i;

  // Operand at the start of EX
  output wire [XLEN-1:0] ex_data_o;
  output wire ex_inv_o;

  reg [XLEN-1:0] iq_rr_data;
  reg iq_rr_inv;
  reg iq_rr_hit;
  reg [NW-1:0] iq_sel;
  integer w;

  always @* begin
    iq_rr_data = {XLEN{1'b0}};
    iq_rr_inv = 1'b0;
    iq_rr_hit = 1'b0;
    for (w = 0; w < NW; w = w + 1) begin
      if (wb_valid_i[w] && (wb_preg_i[w*PREG_W+:PREG_W] == rr_tag_i)) begin
        iq_rr_data = iq_rr_data | wb_data_i[w*XLEN+:XLEN];
        iq_rr_inv = iq_rr_inv | wb_inv_i[w];
        iq_rr_hit = 1'b1;
      end
      iq_sel[w] = nx_valid_i[w] && (nx_preg_i[w*PREG_W+:PREG_W] == rr_tag_i);
    end
  end

  reg [XLEN-1:0] iq_data_ex;
  reg iq_inv_ex;
  reg [NW-1:0] iq_sel_ex;

  always @(posedge clk_i) begin
    iq_data_ex <= iq_rr_hit ? iq_rr_data : rf_data_i;
    iq_inv_ex <= iq_rr_hit ? iq_rr_inv : rf_inv_i;
    iq_sel_ex <= iq_sel;
  end

  // EX: one-hot select among the write-backs of this cycle
  reg [XLEN-1:0] iq_ex_data;
  reg iq_ex_inv;

  always @* begin
    iq_ex_data = {XLEN{1'b0}};
    iq_ex_inv = 1'b0;
    for (w = 0; w < NW; w = w + 1) begin
      iq_ex_data = iq_ex_data | ({XLEN{iq_sel_ex[w]}} & wb_data_i[w*XLEN+:XLEN]);
      iq_ex_inv = iq_ex_inv | (iq_sel_ex[w] & wb_inv_i[w]);
    end
  end

  assign ex_data_o = (iq_sel_ex != {NW{1'b0}}) ? iq_ex_data : iq_data_ex;
  assign ex_inv_o = (iq_sel_ex != {NW{1'b0}}) ? iq_ex_inv : iq_inv_ex;

endmodule
