// Error marks of failed fills that detached loads waited on

module jc_dc_errmark #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    clear_i,
    wr_valid_i,
    wr_line_i,
    wr_harts_i,
    lk_line_i,
    lk_hart_i,
    lk_hit_o
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Harts whose marks end in this cycle
  input wire [NUM_HARTS-1:0] clear_i;

  // New mark from an MSHR
  input wire wr_valid_i;
  input wire [LINE_ADDR_W-1:0] wr_line_i;
  input wire [NUM_HARTS-1:0] wr_harts_i;

  // Lookups of the two load pipes in DA
  input wire [2*LINE_ADDR_W-1:0] lk_line_i;
  input wire [2*HART_W-1:0] lk_hart_i;
  output reg [1:0] lk_hit_o;

  reg [LINE_ADDR_W-1:0] line_q[0:DC_EMARK_N-1];
  reg [NUM_HARTS-1:0] harts_q[0:DC_EMARK_N-1];
  reg [DC_EMARK_W-1:0] next_q;

  integer index;
  integer port;

  // Slot of the write: the mark of the same line, else a free slot, else the oldest one
  reg [DC_EMARK_N-1:0] same;
  reg [DC_EMARK_N-1:0] empty;
  reg [DC_EMARK_W-1:0] slot;
  reg replace;

  always @(*) begin
    for (index = 0; index < DC_EMARK_N; index = index + 1) begin
      empty[index] = (harts_q[index] == {NUM_HARTS{1'b0}});
      same[index] = !empty[index] && (line_q[index] == wr_line_i);
    end
    slot = next_q;
    replace = 1'b1;
    for (index = DC_EMARK_N - 1; index >= 0; index = index - 1) begin
      if (empty[index]) begin
        slot = index[DC_EMARK_W-1:0];
        replace = 1'b0;
      end
    end
    for (index = DC_EMARK_N - 1; index >= 0; index = index - 1) begin
      if (same[index]) begin
        slot = index[DC_EMARK_W-1:0];
        replace = 1'b0;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (index = 0; index < DC_EMARK_N; index = index + 1) begin
        line_q[index]  <= {LINE_ADDR_W{1'b0}};
        harts_q[index] <= {NUM_HARTS{1'b0}};
      end
      next_q <= {DC_EMARK_W{1'b0}};
    end else begin
      for (index = 0; index < DC_EMARK_N; index = index + 1) begin
        if (wr_valid_i && (slot == index[DC_EMARK_W-1:0])) begin
          line_q[index]  <= wr_line_i;
          harts_q[index] <= ((same[index] ? harts_q[index] : {NUM_HARTS{1'b0}}) | wr_harts_i) & ~clear_i;
        end else begin
          harts_q[index] <= harts_q[index] & ~clear_i;
        end
      end
      if (wr_valid_i && replace) begin
        next_q <= next_q + {{(DC_EMARK_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // A load of a marked hart that looks up a marked line
  reg [MAX_HARTS-1:0] harts_all;

  always @(*) begin
    for (port = 0; port < 2; port = port + 1) begin
      lk_hit_o[port] = 1'b0;
      for (index = 0; index < DC_EMARK_N; index = index + 1) begin
        harts_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, harts_q[index]};
        if ((line_q[index] == lk_line_i[port*LINE_ADDR_W+:LINE_ADDR_W]) &&
            harts_all[lk_hart_i[port*HART_W+:HART_W]]) begin
          lk_hit_o[port] = 1'b1;
        end
      end
    end
  end

endmodule
