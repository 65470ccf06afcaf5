// History folding

module jc_bp_fold (
    hist_i,
    fold_o
);

  parameter IN_W = 8;
  parameter OUT_W = 9;

  input wire [IN_W-1:0] hist_i;
  output reg [OUT_W-1:0] fold_o;

  integer bit_index;

  // Fold bit i onto bit i mod OUT_W
  always @(*) begin
    fold_o = {OUT_W{1'b0}};
    for (bit_index = 0; bit_index < IN_W; bit_index = bit_index + 1) begin
      fold_o[bit_index%OUT_W] = fold_o[bit_index%OUT_W] ^ hist_i[bit_index];
    end
  end

endmodule
