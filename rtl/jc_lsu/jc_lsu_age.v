// Age matrix of one queue within a hart

module jc_lsu_age #(
    parameter N = 32,
    parameter LANES = 4
) (
    clk_i,
    rst_ni,
    same_i,
    alloc_i,
    older_o
);

  input wire clk_i;
  input wire rst_ni;

  // Valid entries of the allocating hart, and the entry each lane allocates (one-hot)
  input wire [N-1:0] same_i;
  input wire [LANES*N-1:0] alloc_i;

  // Bit N*i+j: entry j is older than entry i and of the same hart
  output wire [N*N-1:0] older_o;

  reg [N*N-1:0] age_q;
  reg [N*N-1:0] age_nx;
  reg [N-1:0] any_new;
  reg [N-1:0] prior;
  integer i;
  integer j;
  integer l;

  // A new entry is younger than every valid entry of its hart and than earlier lanes
  always @* begin
    any_new = {N{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      any_new = any_new | alloc_i[l*N+:N];
    end
    age_nx = age_q;
    for (i = 0; i < N; i = i + 1) begin
      if (!any_new[i]) begin
        age_nx[N*i+:N] = age_q[N*i+:N] & ~any_new;
      end
    end
    prior = {N{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (alloc_i[l*N+i]) begin
          for (j = 0; j < N; j = j + 1) begin
            age_nx[N*i+j] = (i != j) && (same_i[j] || prior[j]);
          end
        end
      end
      prior = prior | alloc_i[l*N+:N];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= {N * N{1'b0}};
    end else begin
      age_q <= age_nx;
    end
  end

  assign older_o = age_q;

endmodule
