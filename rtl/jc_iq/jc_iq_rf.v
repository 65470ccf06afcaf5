// Physical register file in flops, with an INV bit per register

module jc_iq_rf #(
    parameter N = 192,
    parameter NR = 11,
    parameter NWP = 7,
    parameter NT = 4,
    parameter ZERO = 1
) (
    clk_i,
    rst_ni,
    wr_valid_i,
    wr_preg_i,
    wr_data_i,
    wr_inv_i,
    rd_preg_i,
    rd_data_o,
    rd_inv_o,
    trc_valid_i,
    trc_preg_i,
    trc_data_o
);

  `include "jc_params.vh"

  input wire clk_i;
  input wire rst_ni;

  // Write ports
  input wire [NWP-1:0] wr_valid_i;
  input wire [NWP*PREG_W-1:0] wr_preg_i;
  input wire [NWP*XLEN-1:0] wr_data_i;
  input wire [NWP-1:0] wr_inv_i;

  // Operand read ports, combinational
  input wire [NR*PREG_W-1:0] rd_preg_i;
  output reg [NR*XLEN-1:0] rd_data_o;
  output reg [NR-1:0] rd_inv_o;

  // Trace read ports, data in the cycle after the request
  input wire [NT-1:0] trc_valid_i;
  input wire [NT*PREG_W-1:0] trc_preg_i;
  output reg [NT*XLEN-1:0] trc_data_o;

  wire [N*XLEN-1:0] iq_data_q;
  wire [N-1:0] iq_inv_q;
  reg [NT*PREG_W-1:0] iq_trc_preg_q;

  integer p;
  integer r;

  // Decode the write ports per register; no two ports write one register in a cycle
  genvar g;

  generate
    for (g = ZERO; g < N; g = g + 1) begin : g_reg
      reg we;
      reg [XLEN-1:0] data;
      reg inv;
      reg [XLEN-1:0] value_q;
      reg inv_q;
      integer w;

      always @* begin
        we = 1'b0;
        data = {XLEN{1'b0}};
        inv = 1'b0;
        for (w = 0; w < NWP; w = w + 1) begin
          if (wr_valid_i[w] && (wr_preg_i[w*PREG_W+:PREG_W] == g[PREG_W-1:0])) begin
            we = 1'b1;
            data = data | wr_data_i[w*XLEN+:XLEN];
            inv = inv | wr_inv_i[w];
          end
        end
      end

      always @(posedge clk_i) begin
        if (we) begin
          value_q <= data;
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          inv_q <= 1'b0;
        end else if (we) begin
          inv_q <= inv;
        end
      end

      assign iq_data_q[g*XLEN+:XLEN] = value_q;
      assign iq_inv_q[g] = inv_q;
    end

    if (ZERO != 0) begin : g_zero_reg
      assign iq_data_q[0+:XLEN] = {XLEN{1'b0}};
      assign iq_inv_q[0] = 1'b0;
    end
  endgenerate

  // Read as an AND-OR multiplexer; register 0 of the integer file reads zero
  always @* begin
    for (p = 0; p < NR; p = p + 1) begin
      rd_data_o[p*XLEN+:XLEN] = {XLEN{1'b0}};
      rd_inv_o[p] = 1'b0;
      for (r = 0; r < N; r = r + 1) begin
        if (rd_preg_i[p*PREG_W+:PREG_W] == r[PREG_W-1:0]) begin
          rd_data_o[p*XLEN+:XLEN] = rd_data_o[p*XLEN+:XLEN] | iq_data_q[r*XLEN+:XLEN];
          rd_inv_o[p] = rd_inv_o[p] | iq_inv_q[r];
        end
      end
    end
  end

  always @(posedge clk_i) begin
    for (p = 0; p < NT; p = p + 1) begin
      if (trc_valid_i[p]) begin
        iq_trc_preg_q[p*PREG_W+:PREG_W] <= trc_preg_i[p*PREG_W+:PREG_W];
      end
    end
  end

  always @* begin
    for (p = 0; p < NT; p = p + 1) begin
      trc_data_o[p*XLEN+:XLEN] = {XLEN{1'b0}};
      for (r = 0; r < N; r = r + 1) begin
        if (iq_trc_preg_q[p*PREG_W+:PREG_W] == r[PREG_W-1:0]) begin
          trc_data_o[p*XLEN+:XLEN] = trc_data_o[p*XLEN+:XLEN] | iq_data_q[r*XLEN+:XLEN];
        end
      end
    end
  end

endmodule
