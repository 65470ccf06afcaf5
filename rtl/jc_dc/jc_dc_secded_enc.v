// SECDED encoder

module jc_dc_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  wire [ DATA_W-1:0] data_i,
    output wire [CHECK_W-1:0] check_o
);

  localparam HAM_W = CHECK_W - 1;

  `include "jc_dc_secded.vh"

  wire [HAM_W-1:0] ham;

  genvar check;
  generate
    for (check = 0; check < HAM_W; check = check + 1) begin : g_ham
      localparam [DATA_W-1:0] COVER = secded_mask(check);
      assign ham[check] = ^(data_i & COVER);
    end
  endgenerate

  // Overall parity over data and Hamming bits
  assign check_o = {(^data_i) ^ (^ham), ham};

endmodule
