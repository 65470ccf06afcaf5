// Repair request register

module jc_dc_repair (
    clk_i,
    rst_ni,
    in_valid_i,
    in_kind_i,
    in_set_i,
    in_way_i,
    in_bank_i,
    in_line_i,
    rep_valid_o,
    rep_kind_o,
    rep_set_o,
    rep_way_o,
    rep_bank_o,
    rep_line_o,
    grant_i,
    rpt_valid_i,
    rpt_outcome_i
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  // Sources in priority order: main pipe, P4 and P5 data errors, P4 and P5 tag errors
  localparam SRC_N = 5;

  input wire clk_i;
  input wire rst_ni;

  input wire [SRC_N-1:0] in_valid_i;
  input wire [SRC_N*DC_RK_W-1:0] in_kind_i;
  input wire [SRC_N*L1D_SET_W-1:0] in_set_i;
  input wire [SRC_N*DC_WAY_W-1:0] in_way_i;
  input wire [SRC_N*L1D_BANK_W-1:0] in_bank_i;
  input wire [SRC_N*LINE_ADDR_W-1:0] in_line_i;

  output wire rep_valid_o;
  output reg [DC_RK_W-1:0] rep_kind_o;
  output reg [L1D_SET_W-1:0] rep_set_o;
  output reg [DC_WAY_W-1:0] rep_way_o;
  output reg [L1D_BANK_W-1:0] rep_bank_o;
  output reg [LINE_ADDR_W-1:0] rep_line_o;
  input wire grant_i;
  input wire rpt_valid_i;
  input wire [DC_OC_W-1:0] rpt_outcome_i;

  reg valid_q;
  reg flight_q;

  assign rep_valid_o = valid_q && !flight_q;

  // Pick the first source; others are dropped and found again by their next access
  reg [SRC_N-1:0] pick;
  integer src;

  always @(*) begin
    pick = in_valid_i & (~in_valid_i + {{(SRC_N - 1) {1'b0}}, 1'b1});
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      flight_q <= 1'b0;
      rep_kind_o <= DC_RK_TAGCHK;
      rep_set_o <= {L1D_SET_W{1'b0}};
      rep_way_o <= {DC_WAY_W{1'b0}};
      rep_bank_o <= {L1D_BANK_W{1'b0}};
      rep_line_o <= {LINE_ADDR_W{1'b0}};
    end else begin
      if (grant_i) begin
        flight_q <= 1'b1;
      end
      if (rpt_valid_i) begin
        flight_q <= 1'b0;
        if (rpt_outcome_i == DC_OC_INVAL) begin
          rep_kind_o <= DC_RK_INVAL;
        end else if (rpt_outcome_i != DC_OC_RETRY) begin
          valid_q <= 1'b0;
        end
      end
      if (!valid_q && (|in_valid_i)) begin
        valid_q <= 1'b1;
        for (src = 0; src < SRC_N; src = src + 1) begin
          if (pick[src]) begin
            rep_kind_o <= in_kind_i[src*DC_RK_W+:DC_RK_W];
            rep_set_o  <= in_set_i[src*L1D_SET_W+:L1D_SET_W];
            rep_way_o  <= in_way_i[src*DC_WAY_W+:DC_WAY_W];
            rep_bank_o <= in_bank_i[src*L1D_BANK_W+:L1D_BANK_W];
            rep_line_o <= in_line_i[src*LINE_ADDR_W+:LINE_ADDR_W];
          end
        end
      end
    end
  end

endmodule
