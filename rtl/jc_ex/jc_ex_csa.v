// Carry-save adder layer

module jc_ex_csa #(
    parameter ROWS_IN = 3,
    parameter WIDTH   = 8
) (
    rows_i,
    rows_o
);

  localparam GROUPS = ROWS_IN / 3;
  localparam LEFT = ROWS_IN - 3 * GROUPS;
  localparam ROWS_OUT = 2 * GROUPS + LEFT;

  input wire [ROWS_IN*WIDTH-1:0] rows_i;
  output wire [ROWS_OUT*WIDTH-1:0] rows_o;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [WIDTH-1:0] ex_a = rows_i[(3*group)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] ex_b = rows_i[(3*group+1)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] ex_c = rows_i[(3*group+2)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] ex_majority = (ex_a & ex_b) | (ex_a & ex_c) | (ex_b & ex_c);

      // Keep sums and carries modulo two to the WIDTH
      assign rows_o[(2*group)*WIDTH+:WIDTH]   = ex_a ^ ex_b ^ ex_c;
      assign rows_o[(2*group+1)*WIDTH+:WIDTH] = ex_majority << 1;
    end

    if (LEFT > 0) begin : g_left
      assign rows_o[ROWS_OUT*WIDTH-1:2*GROUPS*WIDTH] = rows_i[ROWS_IN*WIDTH-1:3*GROUPS*WIDTH];
    end
  endgenerate

endmodule
