// Age matrix of one queue

module jc_iq_age #(
    parameter N = 20
) (
    clk_i,
    rst_ni,
    valid_i,
    alloc_i,
    older_o
);

  input wire clk_i;
  input wire rst_ni;
  input wire [N-1:0] valid_i;
  input wire [N-1:0] alloc_i;

  // Bit N*i+j: entry j is older than entry i
  output wire [N*N-1:0] older_o;

  reg [N*N-1:0] iq_older_q;
  reg [N*N-1:0] iq_older_nx;
  integer i;
  integer j;

  // A new entry is younger than every valid entry and than new entries of earlier writes
  always @* begin
    iq_older_nx = iq_older_q;
    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        if (alloc_i[i]) begin
          iq_older_nx[N*i+j] = (i != j) && (valid_i[j] || (alloc_i[j] && (j < i)));
        end else if (alloc_i[j]) begin
          iq_older_nx[N*i+j] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_older_q <= {N * N{1'b0}};
    end else begin
      iq_older_q <= iq_older_nx;
    end
  end

  assign older_o = iq_older_q;

endmodule
