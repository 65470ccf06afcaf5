// Data banks with the injection hook

module jc_dc_banks (
    clk_i,
    mp_rd_banks_i,
    mp_rd_row_i,
    mp_wr_banks_i,
    mp_wr_row_i,
    mp_wr_data_i,
    ld_re_i,
    ld_bank_i,
    ld_row_i,
    rdata_o,
    inj_arm_i,
    inj_double_i,
    inj_target_i,
    inj_bit0_i,
    inj_bit1_i,
    inj_done_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_dc_defs.vh"

  input wire clk_i;

  // Main pipe reads in MP1 and writes in MP2
  input wire [L1D_BANKS-1:0] mp_rd_banks_i;
  input wire [DC_ROW_W-1:0] mp_rd_row_i;
  input wire [L1D_BANKS-1:0] mp_wr_banks_i;
  input wire [DC_ROW_W-1:0] mp_wr_row_i;
  input wire [L1D_BANKS*ECC_WORD_W-1:0] mp_wr_data_i;

  // Load reads in DA, pipe p in slice p
  input wire [1:0] ld_re_i;
  input wire [2*L1D_BANK_W-1:0] ld_bank_i;
  input wire [2*DC_ROW_W-1:0] ld_row_i;

  output wire [L1D_BANKS*ECC_WORD_W-1:0] rdata_o;

  // Error injection
  input wire inj_arm_i;
  input wire inj_double_i;
  input wire [APB_ARRAY_W-1:0] inj_target_i;
  input wire [APB_ERR_INJ_POS_W-1:0] inj_bit0_i;
  input wire [APB_ERR_INJ_POS_W-1:0] inj_bit1_i;
  output wire inj_done_o;

  wire [ECC_WORD_W-1:0] inj_flip;
  wire [L1D_BANKS-1:0] inj_bank;
  wire inj_hit;

  genvar pos;
  generate
    for (pos = 0; pos < ECC_WORD_W; pos = pos + 1) begin : g_flip
      assign inj_flip[pos] = (inj_bit0_i == pos) || (inj_double_i && (inj_bit1_i == pos));
    end
  endgenerate

  // Flip the lowest word written, which for a fill is the word at offset 0
  assign inj_hit = (|mp_wr_banks_i) && inj_arm_i && (inj_target_i == APB_ARRAY_L1D_DATA);
  assign inj_bank = mp_wr_banks_i & (~mp_wr_banks_i + {{(L1D_BANKS - 1) {1'b0}}, 1'b1});
  assign inj_done_o = inj_hit;

  genvar bank;
  generate
    for (bank = 0; bank < L1D_BANKS; bank = bank + 1) begin : g_bank
      localparam [L1D_BANK_W-1:0] BANK = bank;
      wire ld0 = ld_re_i[0] && (ld_bank_i[0+:L1D_BANK_W] == BANK);
      wire ld1 = ld_re_i[1] && (ld_bank_i[L1D_BANK_W+:L1D_BANK_W] == BANK);
      wire we = mp_wr_banks_i[bank];
      wire en = we || mp_rd_banks_i[bank] || ld0 || ld1;
      wire [ECC_WORD_W-1:0] wdata = mp_wr_data_i[bank*ECC_WORD_W+:ECC_WORD_W] ^
          ((inj_hit && inj_bank[bank]) ? inj_flip : {ECC_WORD_W{1'b0}});
      reg [DC_ROW_W-1:0] row;

      // Write, then main pipe read, then P4, then P5
      always @(*) begin
        if (we) begin
          row = mp_wr_row_i;
        end else if (mp_rd_banks_i[bank]) begin
          row = mp_rd_row_i;
        end else if (ld0) begin
          row = ld_row_i[0+:DC_ROW_W];
        end else begin
          row = ld_row_i[DC_ROW_W+:DC_ROW_W];
        end
      end

      jc_ram_sp #(
          .DEPTH(L1D_BANK_ROWS),
          .WIDTH(ECC_WORD_W)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (en),
          .we_i   (we),
          .addr_i (row),
          .wdata_i(wdata),
          .rdata_o(rdata_o[bank*ECC_WORD_W+:ECC_WORD_W])
      );
    end
  endgenerate

endmodule
