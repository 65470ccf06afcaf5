// Oldest-first select of two grants

module jc_iq_pick #(
    parameter N = 20
) (
    older_i,
    first_i,
    second_i,
    gnt_first_o,
    gnt_second_o
);

  // The first grant takes the oldest entry of first_i. The second takes the oldest entry of
  // second_i other than the first grant.
  input wire [N*N-1:0] older_i;
  input wire [N-1:0] first_i;
  input wire [N-1:0] second_i;
  output wire [N-1:0] gnt_first_o;
  output wire [N-1:0] gnt_second_o;

  localparam LEVELS = $clog2(N);
  localparam WIDTH = 1 << LEVELS;

  genvar i;
  genvar l;
  genvar k;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      wire [N-1:0] row = older_i[N*i+:N];
      wire [N-1:0] older_first = row & first_i;
      wire [N-1:0] older_second = row & second_i;

      // Any and at-least-two over the older second requests, as a tree
      wire [WIDTH-1:0] any_l[0:LEVELS];
      wire [WIDTH-1:0] two_l[0:LEVELS];

      assign any_l[0] = {{(WIDTH - N) {1'b0}}, older_second};
      assign two_l[0] = {WIDTH{1'b0}};

      for (l = 0; l < LEVELS; l = l + 1) begin : g_level
        for (k = 0; k < (WIDTH >> (l + 1)); k = k + 1) begin : g_node
          assign any_l[l+1][k] = any_l[l][2*k] | any_l[l][2*k+1];
          assign two_l[l+1][k] = two_l[l][2*k] | two_l[l][2*k+1] |
              (any_l[l][2*k] & any_l[l][2*k+1]);
        end
        if ((WIDTH >> (l + 1)) < WIDTH) begin : g_pad
          assign any_l[l+1][WIDTH-1:(WIDTH>>(l+1))] = {(WIDTH - (WIDTH >> (l + 1))) {1'b0}};
          assign two_l[l+1][WIDTH-1:(WIDTH>>(l+1))] = {(WIDTH - (WIDTH >> (l + 1))) {1'b0}};
        end
      end

      wire none_older = !any_l[LEVELS][0];
      wire one_older = any_l[LEVELS][0] && !two_l[LEVELS][0];

      assign gnt_first_o[i] = first_i[i] && (older_first == {N{1'b0}});
      assign gnt_second_o[i] = second_i[i] && !gnt_first_o[i] &&
          (none_older || (one_older && ((older_second & gnt_first_o) != {N{1'b0}})));
    end
  endgenerate

endmodule
