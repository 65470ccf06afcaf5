// Single-port RAM wrapper

module jc_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                     clk_i,
    input  wire                     en_i,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] addr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    output wire [        WIDTH-1:0] rdata_o
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;

  // Macro shapes, rows and bits
  localparam SHAPE_N = 5;
  localparam SHAPE_256X32 = 0;
  localparam SHAPE_256X34 = 1;
  localparam SHAPE_128X64 = 2;
  localparam SHAPE_2048X39 = 3;
  localparam SHAPE_256X256 = 4;

  function integer shape_rows;
    input integer shape;
    begin
      case (shape)
        SHAPE_256X32: shape_rows = 256;
        SHAPE_256X34: shape_rows = 256;
        SHAPE_128X64: shape_rows = 128;
        SHAPE_2048X39: shape_rows = 2048;
        SHAPE_256X256: shape_rows = 256;
        default: shape_rows = 256;
      endcase
    end
  endfunction

  function integer shape_bits;
    input integer shape;
    begin
      case (shape)
        SHAPE_256X32: shape_bits = 32;
        SHAPE_256X34: shape_bits = 34;
        SHAPE_128X64: shape_bits = 64;
        SHAPE_2048X39: shape_bits = 39;
        SHAPE_256X256: shape_bits = 256;
        default: shape_bits = 256;
      endcase
    end
  endfunction

  // Pick the shape with the fewest allocated bits, counting each macro's overhead as 2048 bits
  function integer best_shape;
    input integer depth;
    input integer width;
    integer shape;
    integer cost;
    integer best_cost;
    integer tiles;
    begin
      best_shape = 0;
      best_cost  = 0;
      for (shape = 0; shape < SHAPE_N; shape = shape + 1) begin
        tiles = ((depth + shape_rows(shape) - 1) / shape_rows(shape)) *
            ((width + shape_bits(shape) - 1) / shape_bits(shape));
        cost = tiles * (shape_rows(shape) * shape_bits(shape) + 2048);
        if (shape == 0 || cost < best_cost) begin
          best_shape = shape;
          best_cost  = cost;
        end
      end
    end
  endfunction

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      // Write or read one word
      always @(posedge clk_i) begin
        if (en_i && we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
        if (en_i && !we_i) begin
          rdata_q <= mem_q[addr_i];
        end
      end

      assign rdata_o = rdata_q;
    end else begin : g_macros
      localparam SHAPE = best_shape(DEPTH, WIDTH);
      localparam ROWS = shape_rows(SHAPE);
      localparam BITS = shape_bits(SHAPE);
      localparam ROW_W = $clog2(ROWS);
      localparam ROW_TILES = (DEPTH + ROWS - 1) / ROWS;
      localparam COL_TILES = (WIDTH + BITS - 1) / BITS;
      localparam SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
      localparam PAD_W = COL_TILES * BITS;

      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] tile_rdata[0:ROW_TILES-1];
      wire [ROW_W-1:0] tile_addr;
      wire [SEL_W-1:0] tile_sel;

      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata_i};
      assign tile_addr = addr_i[ROW_W-1:0];
      if (ROW_TILES > 1) begin : g_sel
        assign tile_sel = addr_i[ADDR_W-1:ROW_W];
      end else begin : g_nosel
        assign tile_sel = {SEL_W{1'b0}};
      end


      genvar row;
      genvar col;
      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        wire row_en = en_i && (tile_sel == row);
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          if (SHAPE == SHAPE_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*BITS+:BITS]),
                .rd_out (tile_rdata[row][col*BITS+:BITS])
            );
          end else if (SHAPE == SHAPE_256X34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*BITS+:BITS]),
                .rd_out (tile_rdata[row][col*BITS+:BITS])
            );
          end else if (SHAPE == SHAPE_128X64) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*BITS+:BITS]),
                .rd_out (tile_rdata[row][col*BITS+:BITS])
            );
          end else if (SHAPE == SHAPE_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*BITS+:BITS]),
                .rd_out (tile_rdata[row][col*BITS+:BITS])
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_en),
                .we_in  (we_i),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[col*BITS+:BITS]),
                .rd_out (tile_rdata[row][col*BITS+:BITS])
            );
          end
        end
      end

      // Pick the row of tiles that was read
      if (ROW_TILES > 1) begin : g_rmux
        reg [SEL_W-1:0] tile_sel_q;

        // Remember which row of tiles was read
        always @(posedge clk_i) begin
          if (en_i && !we_i) begin
            tile_sel_q <= tile_sel;
          end
        end

        assign rdata_o = tile_rdata[tile_sel_q][WIDTH-1:0];
      end else begin : g_rone
        assign rdata_o = tile_rdata[0][WIDTH-1:0];
      end
    end
  endgenerate

endmodule
