// Free-entry offers of one queue to rename

module jc_lsu_offer #(
    parameter N = 32,
    parameter IDX_W = 5
) (
    clk_i,
    rst_ni,
    free_i,
    take_i,
    cnt_o,
    idx_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam K = LSU_OFFERS;
  localparam KW = LSU_OFFER_CNT_W;

  input wire clk_i;
  input wire rst_ni;

  // Free entries, and offers that rename takes this cycle (a prefix of the list)
  input wire [N-1:0] free_i;
  input wire [KW-1:0] take_i;

  // Offer list, registered
  output wire [KW-1:0] cnt_o;
  output wire [K*IDX_W-1:0] idx_o;

  reg [KW-1:0] cnt_q;
  reg [K*IDX_W-1:0] idx_q;

  // Offered entries are held out of the search until they leave the list
  reg [N-1:0] listed;
  integer k;
  always @* begin
    listed = {N{1'b0}};
    for (k = 0; k < K; k = k + 1) begin
      if (k < cnt_q) begin
        listed[idx_q[k*IDX_W+:IDX_W]] = 1'b1;
      end
    end
  end

  // Find up to four fresh free entries, lowest first
  reg [K*IDX_W-1:0] fresh_idx;
  reg [KW-1:0] fresh_cnt;
  reg [N-1:0] left;
  reg found;
  integer f;
  integer e;
  always @* begin
    left = free_i & ~listed;
    fresh_idx = {K * IDX_W{1'b0}};
    fresh_cnt = {KW{1'b0}};
    for (f = 0; f < K; f = f + 1) begin
      found = 1'b0;
      for (e = 0; e < N; e = e + 1) begin
        if (left[e] && !found) begin
          found = 1'b1;
          fresh_idx[f*IDX_W+:IDX_W] = e[IDX_W-1:0];
        end
      end
      if (found) begin
        left[fresh_idx[f*IDX_W+:IDX_W]] = 1'b0;
        fresh_cnt = fresh_cnt + 1'b1;
      end
    end
  end

  // Keep the offers not taken in front, then append fresh ones
  reg [K*IDX_W-1:0] next_idx;
  reg [KW-1:0] next_cnt;
  reg [KW-1:0] kept;
  reg [KW:0] limit;
  reg [K*IDX_W-1:0] shifted;
  reg [K*IDX_W-1:0] placed;
  integer n;
  always @* begin
    kept = (take_i >= cnt_q) ? {KW{1'b0}} : (cnt_q - take_i);
    shifted = idx_q >> (take_i * IDX_W);
    placed = fresh_idx << (kept * IDX_W);
    limit = {1'b0, kept} + {1'b0, fresh_cnt};
    next_idx = {K * IDX_W{1'b0}};
    next_cnt = {KW{1'b0}};
    for (n = 0; n < K; n = n + 1) begin
      if (n < kept) begin
        next_idx[n*IDX_W+:IDX_W] = shifted[n*IDX_W+:IDX_W];
        next_cnt = next_cnt + 1'b1;
      end else if (n < limit) begin
        next_idx[n*IDX_W+:IDX_W] = placed[n*IDX_W+:IDX_W];
        next_cnt = next_cnt + 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= {KW{1'b0}};
      idx_q <= {K * IDX_W{1'b0}};
    end else begin
      cnt_q <= next_cnt;
      idx_q <= next_idx;
    end
  end

  assign cnt_o = cnt_q;
  assign idx_o = idx_q;

endmodule
