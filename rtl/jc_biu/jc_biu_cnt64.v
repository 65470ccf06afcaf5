// Event counter

module jc_biu_cnt64 #(
    parameter INC_W = 5
) (
    input  wire             clk_i,
    input  wire             rst_ni,
    input  wire [INC_W-1:0] inc_i,
    input  wire             load_i,
    input  wire [     63:0] load_value_i,
    output wire [     63:0] value_o
);

  reg [63:0] count_q;

  // The written value wins over the increment
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= 64'd0;
    end else if (load_i) begin
      count_q <= load_value_i;
    end else begin
      count_q <= count_q + {{(64 - INC_W) {1'b0}}, inc_i};
    end
  end

  assign value_o = count_q;

endmodule
