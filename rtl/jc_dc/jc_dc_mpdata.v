// Main pipe MP2 data path: correct, merge, encode

module jc_dc_mpdata (
    rdata_i,
    fill_i,
    fill_mode_i,
    bank_i,
    st_mask_i,
    st_data_i,
    direct_i,
    direct_data_i,
    direct_poison_i,
    keep_poison_i,
    fixed_o,
    single_o,
    double_o,
    word_single_o,
    word_double_o,
    word_fixed_o,
    wdata_o
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  input wire [L1D_BANKS*ECC_WORD_W-1:0] rdata_i;
  input wire [DC_LINE_DATA_W-1:0] fill_i;
  input wire fill_mode_i;
  input wire [L1D_BANK_W-1:0] bank_i;
  input wire [DC_WORD_BYTES-1:0] st_mask_i;
  input wire [XLEN-1:0] st_data_i;
  input wire direct_i;
  input wire [XLEN-1:0] direct_data_i;
  input wire direct_poison_i;
  input wire keep_poison_i;
  output wire [DC_LINE_DATA_W-1:0] fixed_o;
  output wire [L1D_BANKS-1:0] single_o;
  output wire [L1D_BANKS-1:0] double_o;
  output wire word_single_o;
  output wire word_double_o;
  output wire [XLEN-1:0] word_fixed_o;
  output wire [L1D_BANKS*ECC_WORD_W-1:0] wdata_o;

  // Correct every bank word
  genvar bank;
  generate
    for (bank = 0; bank < L1D_BANKS; bank = bank + 1) begin : g_dec
      jc_dc_secded_dec #(
          .DATA_W (XLEN),
          .CHECK_W(ECC_CHECK_W)
      ) u_dec (
          .data_i  (rdata_i[bank*ECC_WORD_W+:XLEN]),
          .check_i (rdata_i[bank*ECC_WORD_W+XLEN+:ECC_CHECK_W]),
          .data_o  (fixed_o[bank*XLEN+:XLEN]),
          .single_o(single_o[bank]),
          .double_o(double_o[bank])
      );
    end
  endgenerate

  assign word_fixed_o  = fixed_o[bank_i*XLEN+:XLEN];
  assign word_single_o = single_o[bank_i];
  assign word_double_o = double_o[bank_i];

  // Merge store bytes over the corrected word
  reg [XLEN-1:0] merged;
  integer index;

  always @(*) begin
    for (index = 0; index < DC_WORD_BYTES; index = index + 1) begin
      merged[index*8+:8] = st_mask_i[index] ? st_data_i[index*8+:8] : word_fixed_o[index*8+:8];
    end
  end

  wire [XLEN-1:0] word = direct_i ? direct_data_i : merged;

  // A partial write into a poisoned word keeps it poisoned
  wire poison = direct_i ? direct_poison_i :
      (word_double_o && keep_poison_i && (st_mask_i != 8'hFF));

  generate
    for (bank = 0; bank < L1D_BANKS; bank = bank + 1) begin : g_enc
      wire [XLEN-1:0] data = fill_mode_i ? fill_i[bank*XLEN+:XLEN] : word;
      wire [ECC_CHECK_W-1:0] check;

      jc_dc_secded_enc #(
          .DATA_W (XLEN),
          .CHECK_W(ECC_CHECK_W)
      ) u_enc (
          .data_i (data),
          .check_o(check)
      );

      assign wdata_o[bank*ECC_WORD_W+:ECC_WORD_W] = {
        check ^ ((poison && !fill_mode_i) ? DC_POISON_FLIP : {ECC_CHECK_W{1'b0}}), data
      };
    end
  endgenerate

endmodule
