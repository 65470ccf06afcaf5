// Write-back buffer

module jc_dc_wbb (
    clk_i,
    rst_ni,
    alloc_valid_i,
    alloc_line_i,
    alloc_idx_o,
    free_count_o,
    data_valid_i,
    data_idx_i,
    data_i,
    busy_o,
    unsent_o,
    lines_o,
    freed_o,
    dc_wb_req_valid_o,
    dc_wb_req_ready_i,
    dc_wb_req_idx_o,
    dc_wb_req_line_o,
    dc_wb_req_data_o,
    dc_wb_done_valid_i,
    dc_wb_done_ready_o,
    dc_wb_done_idx_i
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  localparam ST_W = 2;
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_FILL = 2'd1;
  localparam [1:0] ST_READY = 2'd2;
  localparam [1:0] ST_SENT = 2'd3;
  localparam CNT_W = 4;

  input wire clk_i;
  input wire rst_ni;

  // Allocation in MP0, data in MP2
  input wire alloc_valid_i;
  input wire [LINE_ADDR_W-1:0] alloc_line_i;
  output wire [WBB_IDX_W-1:0] alloc_idx_o;
  output wire [CNT_W-1:0] free_count_o;
  input wire data_valid_i;
  input wire [WBB_IDX_W-1:0] data_idx_i;
  input wire [DC_LINE_DATA_W-1:0] data_i;

  // Entry view
  output wire [WBB_N-1:0] busy_o;
  output wire [WBB_N-1:0] unsent_o;
  output wire [WBB_N*LINE_ADDR_W-1:0] lines_o;
  output wire [WBB_N-1:0] freed_o;

  // jc_biu
  output reg dc_wb_req_valid_o;
  input wire dc_wb_req_ready_i;
  output reg [WBB_IDX_W-1:0] dc_wb_req_idx_o;
  output wire [LINE_ADDR_W-1:0] dc_wb_req_line_o;
  output wire [DC_LINE_DATA_W-1:0] dc_wb_req_data_o;
  input wire dc_wb_done_valid_i;
  output wire dc_wb_done_ready_o;
  input wire [WBB_IDX_W-1:0] dc_wb_done_idx_i;

  reg [ST_W-1:0] state_q[0:WBB_N-1];
  reg [LINE_ADDR_W-1:0] line_q[0:WBB_N-1];
  reg [WBB_N-1:0] blk_q[0:WBB_N-1];
  reg [DC_LINE_DATA_W-1:0] data_q[0:WBB_N-1];

  wire [WBB_N-1:0] free;
  wire [WBB_N-1:0] sendable;
  wire [WBB_N-1:0] same_line;
  // Select after the shift, so an index left unknown while valid is low does no harm
  wire [WBB_N-1:0] done_vec = dc_wb_done_valid_i ?
      ({{(WBB_N - 1) {1'b0}}, 1'b1} << dc_wb_done_idx_i) : {WBB_N{1'b0}};
  wire take = dc_wb_req_valid_o && dc_wb_req_ready_i;

  genvar entry;
  generate
    for (entry = 0; entry < WBB_N; entry = entry + 1) begin : g_view
      assign free[entry] = (state_q[entry] == ST_FREE);
      assign busy_o[entry] = !free[entry];
      assign unsent_o[entry] = (state_q[entry] == ST_FILL) || (state_q[entry] == ST_READY);
      assign lines_o[entry*LINE_ADDR_W+:LINE_ADDR_W] = line_q[entry];
      assign sendable[entry] = (state_q[entry] == ST_READY) && (blk_q[entry] == {WBB_N{1'b0}}) &&
          !(dc_wb_req_valid_o && (dc_wb_req_idx_o == entry));
      assign same_line[entry] = !free[entry] && (line_q[entry] == alloc_line_i);
    end
  endgenerate

  assign freed_o = done_vec;
  assign dc_wb_done_ready_o = 1'b1;

  // Lowest free entry and free count
  wire [WBB_N-1:0] free_pick = free & (~free + {{(WBB_N - 1) {1'b0}}, 1'b1});
  wire [WBB_N-1:0] send_pick = sendable & (~sendable + {{(WBB_N - 1) {1'b0}}, 1'b1});
  reg [WBB_IDX_W-1:0] alloc_idx;
  reg [WBB_IDX_W-1:0] send_idx;
  reg [CNT_W-1:0] free_count;
  integer index;

  always @(*) begin
    alloc_idx  = {WBB_IDX_W{1'b0}};
    send_idx   = {WBB_IDX_W{1'b0}};
    free_count = {CNT_W{1'b0}};
    for (index = 0; index < WBB_N; index = index + 1) begin
      if (free_pick[index]) begin
        alloc_idx = index[WBB_IDX_W-1:0];
      end
      if (send_pick[index]) begin
        send_idx = index[WBB_IDX_W-1:0];
      end
      free_count = free_count + {{(CNT_W - 1) {1'b0}}, free[index]};
    end
  end

  assign alloc_idx_o  = alloc_idx;
  assign free_count_o = free_count;

  // Request register, held until jc_biu takes it
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_wb_req_valid_o <= 1'b0;
      dc_wb_req_idx_o   <= {WBB_IDX_W{1'b0}};
    end else if (!dc_wb_req_valid_o || take) begin
      dc_wb_req_valid_o <= |sendable;
      dc_wb_req_idx_o   <= send_idx;
    end
  end

  assign dc_wb_req_line_o = line_q[dc_wb_req_idx_o];
  assign dc_wb_req_data_o = data_q[dc_wb_req_idx_o];

  // Entries; a second write-back of a line waits for the first to complete
  generate
    for (entry = 0; entry < WBB_N; entry = entry + 1) begin : g_entry
      localparam [WBB_IDX_W-1:0] IDX = entry;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[entry] <= ST_FREE;
          line_q[entry]  <= {LINE_ADDR_W{1'b0}};
          blk_q[entry]   <= {WBB_N{1'b0}};
        end else begin
          blk_q[entry] <= blk_q[entry] & ~done_vec;
          if (alloc_valid_i && (alloc_idx == IDX)) begin
            state_q[entry] <= ST_FILL;
            line_q[entry]  <= alloc_line_i;
            blk_q[entry]   <= same_line & ~done_vec;
          end
          if (data_valid_i && (data_idx_i == IDX)) begin
            state_q[entry] <= ST_READY;
          end
          if (take && (dc_wb_req_idx_o == IDX)) begin
            state_q[entry] <= ST_SENT;
          end
          if (done_vec[entry]) begin
            state_q[entry] <= ST_FREE;
          end
        end
      end

      always @(posedge clk_i) begin
        if (data_valid_i && (data_idx_i == IDX)) begin
          data_q[entry] <= data_i;
        end
      end
    end
  endgenerate

endmodule
