// SECDED checker

module jc_dc_secded_chk #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data_i,
    input  wire [CHECK_W-1:0] check_i,
    output wire               single_o,
    output wire               double_o
);

  localparam HAM_W = CHECK_W - 1;
  localparam LAST_POS = DATA_W + HAM_W;

  `include "jc_dc_secded.vh"

  wire [HAM_W-1:0] syndrome;
  wire parity;
  wire pos_ok;

  // Recompute the Hamming bits from the stored data
  genvar check;
  generate
    for (check = 0; check < HAM_W; check = check + 1) begin : g_syn
      localparam [DATA_W-1:0] COVER = secded_mask(check);
      assign syndrome[check] = (^(data_i & COVER)) ^ check_i[check];
    end
  endgenerate

  assign parity   = (^data_i) ^ (^check_i);

  // A syndrome past the last codeword position means more than one flip
  assign pos_ok   = ({{(32 - HAM_W) {1'b0}}, syndrome} <= LAST_POS);

  assign single_o = parity && pos_ok;
  assign double_o = (!parity && (syndrome != {HAM_W{1'b0}})) || (parity && !pos_ok);

endmodule
