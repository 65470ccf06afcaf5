// One-read one-write RAM wrapper

module jc_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                     clk_i,
    input  wire                     re_i,
    input  wire [$clog2(DEPTH)-1:0] raddr_i,
    output wire [        WIDTH-1:0] rdata_o,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] waddr_i,
    input  wire [        WIDTH-1:0] wdata_i
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;

  // Macro shapes, rows and bits
  localparam SHAPE_N = 3;
  localparam SHAPE_32X46 = 0;
  localparam SHAPE_64X64 = 1;
  localparam SHAPE_128X64 = 2;

  function integer shape_rows;
    input integer shape;
    begin
      case (shape)
        SHAPE_32X46: shape_rows = 32;
        SHAPE_64X64: shape_rows = 64;
        SHAPE_128X64: shape_rows = 128;
        default: shape_rows = 128;
      endcase
    end
  endfunction

  function integer shape_bits;
    input integer shape;
    begin
      case (shape)
        SHAPE_32X46: shape_bits = 46;
        default: shape_bits = 64;
      endcase
    end
  endfunction

  // Pick the shape with the fewest allocated bits, counting each macro's overhead as 1024 bits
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
        cost = tiles * (shape_rows(shape) * shape_bits(shape) + 1024);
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

      // Write one word and read one word, the read sees the old word
      always @(posedge clk_i) begin
        if (we_i) begin
          mem_q[waddr_i] <= wdata_i;
        end
        if (re_i) begin
          rdata_q <= mem_q[raddr_i];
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
      wire [PAD_W-1:0] tile_rdata [0:ROW_TILES-1];
      wire [ROW_W-1:0] tile_raddr;
      wire [ROW_W-1:0] tile_waddr;
      wire [SEL_W-1:0] tile_rsel;
      wire [SEL_W-1:0] tile_wsel;

      assign wdata_pad  = {{(PAD_W - WIDTH) {1'b0}}, wdata_i};
      assign tile_raddr = raddr_i[ROW_W-1:0];
      assign tile_waddr = waddr_i[ROW_W-1:0];
      if (ROW_TILES > 1) begin : g_sel
        assign tile_rsel = raddr_i[ADDR_W-1:ROW_W];
        assign tile_wsel = waddr_i[ADDR_W-1:ROW_W];
      end else begin : g_nosel
        assign tile_rsel = {SEL_W{1'b0}};
        assign tile_wsel = {SEL_W{1'b0}};
      end


      genvar row;
      genvar col;
      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        wire row_re = re_i && (tile_rsel == row);
        wire row_we = we_i && (tile_wsel == row);
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          if (SHAPE == SHAPE_32X46) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[row][col*BITS+:BITS]),
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*BITS+:BITS]),
                .wmask_in ({BITS{1'b1}})
            );
          end else if (SHAPE == SHAPE_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[row][col*BITS+:BITS]),
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*BITS+:BITS]),
                .wmask_in ({BITS{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata[row][col*BITS+:BITS]),
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (wdata_pad[col*BITS+:BITS]),
                .wmask_in ({BITS{1'b1}})
            );
          end
        end
      end

      // Pick the row of tiles that was read
      if (ROW_TILES > 1) begin : g_rmux
        reg [SEL_W-1:0] tile_rsel_q;

        // Remember which row of tiles was read
        always @(posedge clk_i) begin
          if (re_i) begin
            tile_rsel_q <= tile_rsel;
          end
        end

        assign rdata_o = tile_rdata[tile_rsel_q][WIDTH-1:0];
      end else begin : g_rone
        assign rdata_o = tile_rdata[0][WIDTH-1:0];
      end
    end
  endgenerate

endmodule
