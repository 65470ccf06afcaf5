// Carry-save adder layer

module jc_fp_csa #(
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
      wire [WIDTH-1:0] fp_a = rows_i[(3*group)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] fp_b = rows_i[(3*group+1)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] fp_c = rows_i[(3*group+2)*WIDTH+:WIDTH];
      wire [WIDTH-2:0] fp_majority = (fp_a[WIDTH-2:0] & fp_b[WIDTH-2:0]) |
          (fp_a[WIDTH-2:0] & fp_c[WIDTH-2:0]) | (fp_b[WIDTH-2:0] & fp_c[WIDTH-2:0]);

      assign rows_o[(2*group)*WIDTH+:WIDTH]   = fp_a ^ fp_b ^ fp_c;
      assign rows_o[(2*group+1)*WIDTH+:WIDTH] = {fp_majority, 1'b0};
    end

    if (LEFT > 0) begin : g_left
      assign rows_o[ROWS_OUT*WIDTH-1:2*GROUPS*WIDTH] = rows_i[ROWS_IN*WIDTH-1:3*GROUPS*WIDTH];
    end
  endgenerate

endmodule
