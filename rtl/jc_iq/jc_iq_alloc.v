// Entry allocation: the k-th write takes the k-th free entry

module jc_iq_alloc #(
    parameter N  = 20,
    parameter NW = 4
) (
    free_i,
    req_i,
    take_o,
    alloc_o
);

  localparam RANK_W = $clog2(N + 1);

  input wire [N-1:0] free_i;
  input wire [NW-1:0] req_i;

  // Bit NW*i+k: entry i takes write k
  output reg [N*NW-1:0] take_o;
  output reg [N-1:0] alloc_o;

  reg [RANK_W-1:0] iq_free_rank[0:N-1];
  reg [RANK_W-1:0] iq_req_rank[0:NW-1];
  reg [RANK_W-1:0] iq_sum;
  integer i;
  integer k;

  // Count the free entries and the writes below each position
  always @* begin
    iq_sum = {RANK_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      iq_free_rank[i] = iq_sum;
      iq_sum = iq_sum + {{(RANK_W - 1) {1'b0}}, free_i[i]};
    end
    iq_sum = {RANK_W{1'b0}};
    for (k = 0; k < NW; k = k + 1) begin
      iq_req_rank[k] = iq_sum;
      iq_sum = iq_sum + {{(RANK_W - 1) {1'b0}}, req_i[k]};
    end
  end

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      alloc_o[i] = 1'b0;
      for (k = 0; k < NW; k = k + 1) begin
        take_o[NW*i+k] = free_i[i] && req_i[k] && (iq_free_rank[i] == iq_req_rank[k]);
        alloc_o[i] = alloc_o[i] | take_o[NW*i+k];
      end
    end
  end

endmodule
