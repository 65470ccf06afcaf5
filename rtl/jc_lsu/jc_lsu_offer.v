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

  // Hold offered entries out of the search until they leave the list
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

  // Lowest set bit of a vector, through a prefix OR of logarithmic depth
  function [N-1:0] lowest;
    input [N-1:0] v;
    reg [N-1:0] below;
    begin
      below  = v << 1;
      below  = below | (below << 1);
      below  = below | (below << 2);
      below  = below | (below << 4);
      below  = below | (below << 8);
      below  = below | (below << 16);
      lowest = v & ~below;
    end
  endfunction

  // Index of a one-hot vector
  function [IDX_W-1:0] index_of;
    input [N-1:0] v;
    integer b;
    begin
      index_of = {IDX_W{1'b0}};
      for (b = 0; b < N; b = b + 1) begin
        if (v[b]) begin
          index_of = index_of | b[IDX_W-1:0];
        end
      end
    end
  endfunction

  // Find up to four fresh free entries, lowest first
  wire [N-1:0] left = free_i & ~listed;
  reg [K*N-1:0] pick;
  reg [K*IDX_W-1:0] fresh_idx;
  reg [KW-1:0] fresh_cnt;
  reg [N-1:0] rest;
  integer f;
  always @* begin
    rest = left;
    fresh_cnt = {KW{1'b0}};
    for (f = 0; f < K; f = f + 1) begin
      pick[f*N+:N] = lowest(rest);
      rest = rest & ~pick[f*N+:N];
      fresh_idx[f*IDX_W+:IDX_W] = index_of(pick[f*N+:N]);
      if (pick[f*N+:N] != {N{1'b0}}) begin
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
