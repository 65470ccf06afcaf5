// Flop FIFO

module jc_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input  wire                       clk_i,
    input  wire                       rst_ni,
    input  wire                       flush_i,
    input  wire                       push_i,
    input  wire [          WIDTH-1:0] push_data_i,
    output wire                       full_o,
    input  wire                       pop_i,
    output wire [          WIDTH-1:0] pop_data_o,
    output wire                       empty_o,
    output wire [$clog2(DEPTH+1)-1:0] count_o
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam [CNT_W-1:0] FULL_COUNT = CNT_W'(DEPTH);

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] head_q;
  reg [PTR_W-1:0] tail_q;
  reg [CNT_W-1:0] count_q;

  wire do_push = push_i && !full_o;
  wire do_pop = pop_i && !empty_o;

  // Store pushed word
  always @(posedge clk_i) begin
    if (do_push) begin
      mem_q[tail_q] <= push_data_i;
    end
  end

  // Advance pointers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= {PTR_W{1'b0}};
      tail_q  <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else if (flush_i) begin
      head_q  <= {PTR_W{1'b0}};
      tail_q  <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        tail_q <= (tail_q == LAST) ? {PTR_W{1'b0}} : tail_q + 1'b1;
      end
      if (do_pop) begin
        head_q <= (head_q == LAST) ? {PTR_W{1'b0}} : head_q + 1'b1;
      end
      count_q <= count_q + {{(CNT_W - 1) {1'b0}}, do_push} - {{(CNT_W - 1) {1'b0}}, do_pop};
    end
  end

  assign full_o = (count_q == FULL_COUNT);
  assign empty_o = (count_q == {CNT_W{1'b0}});
  assign pop_data_o = mem_q[head_q];
  assign count_o = count_q;

endmodule
