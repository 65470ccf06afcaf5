// MSHR outstanding flags and ages

module jc_ra_mshr (
    clk_i,
    rst_ni,
    alloc_i,
    fill_valid_i,
    fill_mshr_i,
    out_o,
    age_o
);

  `include "jc_params.vh"
  `include "jc_ra_defs.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire [MSHR_N-1:0] alloc_i;
  input wire fill_valid_i;
  input wire [MSHR_IDX_W-1:0] fill_mshr_i;
  output wire [MSHR_N-1:0] out_o;
  output wire [MSHR_N*RA_CNT_W-1:0] age_o;

  reg [MSHR_N-1:0] out_q;
  reg [MSHR_N*RA_CNT_W-1:0] age_q;

  // Age counts cycles since the allocation pulse
  genvar entry;
  generate
    for (entry = 0; entry < MSHR_N; entry = entry + 1) begin : g_entry
      localparam [MSHR_IDX_W-1:0] IDX = entry;
      wire fill = fill_valid_i && (fill_mshr_i == IDX);
      wire [RA_CNT_W-1:0] age = age_q[entry*RA_CNT_W+:RA_CNT_W];

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          out_q[entry] <= 1'b0;
          age_q[entry*RA_CNT_W+:RA_CNT_W] <= {RA_CNT_W{1'b0}};
        end else if (alloc_i[entry]) begin
          out_q[entry] <= 1'b1;
          age_q[entry*RA_CNT_W+:RA_CNT_W] <= {{(RA_CNT_W - 1) {1'b0}}, 1'b1};
        end else if (fill) begin
          out_q[entry] <= 1'b0;
        end else if (out_q[entry] && (age != RA_CNT_MAX)) begin
          age_q[entry*RA_CNT_W+:RA_CNT_W] <= age + {{(RA_CNT_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  endgenerate

  assign out_o = out_q;
  assign age_o = age_q;

endmodule
