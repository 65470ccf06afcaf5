// Round-robin arbiter

module jc_biu_rr #(
    parameter N = 4
) (
    input  wire         clk_i,
    input  wire         rst_ni,
    input  wire [N-1:0] req_i,
    input  wire         advance_i,
    output wire [N-1:0] grant_o
);

  localparam [N-1:0] ONE = {{(N - 1) {1'b0}}, 1'b1};

  reg  [N-1:0] above_q;

  wire [N-1:0] req_above = req_i & above_q;
  wire [N-1:0] pick_above = req_above & (~req_above + ONE);
  wire [N-1:0] pick_all = req_i & (~req_i + ONE);

  assign grant_o = (|req_above) ? pick_above : pick_all;

  // Give priority to the requests above the winner
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= {N{1'b1}};
    end else if (advance_i && (|req_i)) begin
      above_q <= ~((grant_o << 1) - ONE);
    end
  end

endmodule
