// Reset synchronizer

module jc_rst_sync (
    input  wire clk_i,
    input  wire rst_ni,
    output wire rst_sync_no
);

  reg [1:0] sync_q;

  // Assert at once, release after two edges
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_sync_no = sync_q[1];

endmodule
