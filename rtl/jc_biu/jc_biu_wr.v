// Write arbitration, AW and W issue, B return

module jc_biu_wr (
    clk_i,
    rst_ni,
    wb_req_valid_i,
    wb_req_ready_o,
    wb_req_idx_i,
    wb_req_line_i,
    wb_req_data_i,
    ar_valid_i,
    ar_line_i,
    wb_done_valid_o,
    wb_done_ready_i,
    wb_done_idx_o,
    wb_done_err_o,
    io_wr_req_valid_i,
    io_wr_req_ready_o,
    io_wr_req_hart_i,
    io_wr_req_addr_i,
    io_wr_req_size_i,
    io_wr_req_data_i,
    io_wr_req_strb_i,
    io_wr_rsp_valid_o,
    io_wr_rsp_ready_i,
    io_wr_rsp_hart_o,
    io_wr_rsp_err_o,
    axi_awid_o,
    axi_awaddr_o,
    axi_awlen_o,
    axi_awsize_o,
    axi_awburst_o,
    axi_awcache_o,
    axi_awvalid_o,
    axi_awready_i,
    axi_wdata_o,
    axi_wstrb_o,
    axi_wlast_o,
    axi_wvalid_o,
    axi_wready_i,
    axi_bid_i,
    axi_bresp_i,
    axi_bvalid_i,
    axi_bready_o,
    wb_busy_o,
    wb_line_o,
    wb_new_valid_o,
    wb_new_idx_o,
    wb_clear_o,
    wr_fail_o,
    evt_valid_o,
    evt_code_o,
    evt_addr_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_biu_defs.vh"

  localparam B_W = AXI_ID_W + 2;
  localparam SKID_N = 2;
  localparam IOQ_W = HART_W + PADDR_W;

  input wire clk_i;
  input wire rst_ni;

  // Write-backs
  input wire wb_req_valid_i;
  output wire wb_req_ready_o;
  input wire [WBB_IDX_W-1:0] wb_req_idx_i;
  input wire [LINE_ADDR_W-1:0] wb_req_line_i;
  input wire [BIU_LINE_DATA_W-1:0] wb_req_data_i;

  // Read presented on AR
  input wire ar_valid_i;
  input wire [LINE_ADDR_W-1:0] ar_line_i;
  output wire wb_done_valid_o;
  input wire wb_done_ready_i;
  output wire [WBB_IDX_W-1:0] wb_done_idx_o;
  output wire wb_done_err_o;

  // I/O writes
  input wire io_wr_req_valid_i;
  output wire io_wr_req_ready_o;
  input wire [HART_W-1:0] io_wr_req_hart_i;
  input wire [PADDR_W-1:0] io_wr_req_addr_i;
  input wire [BIU_IO_SIZE_W-1:0] io_wr_req_size_i;
  input wire [BIU_IO_DATA_W-1:0] io_wr_req_data_i;
  input wire [BIU_IO_STRB_W-1:0] io_wr_req_strb_i;
  output wire io_wr_rsp_valid_o;
  input wire io_wr_rsp_ready_i;
  output wire [HART_W-1:0] io_wr_rsp_hart_o;
  output wire io_wr_rsp_err_o;

  // AXI write channels
  output wire [AXI_ID_W-1:0] axi_awid_o;
  output wire [AXI_ADDR_W-1:0] axi_awaddr_o;
  output wire [AXI_LEN_W-1:0] axi_awlen_o;
  output wire [2:0] axi_awsize_o;
  output wire [1:0] axi_awburst_o;
  output wire [3:0] axi_awcache_o;
  output wire axi_awvalid_o;
  input wire axi_awready_i;
  output wire [AXI_DATA_W-1:0] axi_wdata_o;
  output wire [AXI_STRB_W-1:0] axi_wstrb_o;
  output wire axi_wlast_o;
  output wire axi_wvalid_o;
  input wire axi_wready_i;
  input wire [AXI_ID_W-1:0] axi_bid_i;
  input wire [1:0] axi_bresp_i;
  input wire axi_bvalid_i;
  output wire axi_bready_o;

  // Write-backs between acceptance and B
  output wire [WBB_N-1:0] wb_busy_o;
  output wire [WBB_N*LINE_ADDR_W-1:0] wb_line_o;
  output wire wb_new_valid_o;
  output wire [WBB_IDX_W-1:0] wb_new_idx_o;
  output wire [WBB_N-1:0] wb_clear_o;

  // Failed writes
  output wire wr_fail_o;
  output wire evt_valid_o;
  output wire [BIU_ERR_CODE_W-1:0] evt_code_o;
  output wire [PADDR_W-1:0] evt_addr_o;

  localparam [AXI_ID_W-1:0] WB_ID_END = WBB_N;

  reg     [            WBB_N-1:0] wb_busy_q;
  reg     [WBB_N*LINE_ADDR_W-1:0] wb_line_q;

  reg                             aw_valid_q;
  reg     [         AXI_ID_W-1:0] aw_id_q;
  reg     [       AXI_ADDR_W-1:0] aw_addr_q;
  reg     [        AXI_LEN_W-1:0] aw_len_q;
  reg     [                  2:0] aw_size_q;
  reg     [                  1:0] aw_burst_q;
  reg     [                  3:0] aw_cache_q;

  reg                             w_valid_q;
  reg     [  BIU_LINE_DATA_W-1:0] w_data_q;
  reg     [       AXI_STRB_W-1:0] w_strb_q;
  reg     [       BIU_BEAT_W-1:0] w_left_q;
  reg                             w_last_q;

  // Hold a write-back whose line or entry still waits for B
  reg                             wb_line_hit;
  integer                         w;

  always @(*) begin
    wb_line_hit = 1'b0;
    for (w = 0; w < WBB_N; w = w + 1) begin
      if (wb_busy_q[w] && (wb_line_q[w*LINE_ADDR_W+:LINE_ADDR_W] == wb_req_line_i)) begin
        wb_line_hit = 1'b1;
      end
    end
  end

  wire ioq_full;
  wire ioq_empty;
  wire [IOQ_W-1:0] ioq_head;
  // A read of the line in the AR register goes first, because it was ordered before the
  // write-back and AXI does not order the two channels
  wire ar_line_hit = ar_valid_i && (ar_line_i == wb_req_line_i);
  wire wb_ok = wb_req_valid_i && !wb_busy_q[wb_req_idx_i] && !wb_line_hit && !ar_line_hit;
  wire io_ok = io_wr_req_valid_i && !ioq_full;
  wire aw_free = !aw_valid_q || axi_awready_i;
  wire w_free = !w_valid_q || (axi_wready_i && w_last_q);
  reg run_q;
  wire wr_free = run_q && aw_free && w_free;

  // Take no write in reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end
  wire [1:0] grant;

  jc_biu_rr #(
      .N(2)
  ) u_write_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    ({io_ok, wb_ok}),
      .advance_i(wr_free),
      .grant_o  (grant)
  );

  wire wb_take = wr_free && grant[0];
  wire io_take = wr_free && grant[1];

  assign wb_req_ready_o = wb_take;
  assign io_wr_req_ready_o = io_take;

  // Place the I/O bytes on their lanes
  wire [AXI_STRB_W-1:0] io_strb = io_wr_req_addr_i[3] ? {io_wr_req_strb_i, {BIU_IO_STRB_W{1'b0}}}
                                                      : {{BIU_IO_STRB_W{1'b0}}, io_wr_req_strb_i};
  wire [BIU_LINE_DATA_W-1:0] io_data = {
    {(BIU_LINE_DATA_W - AXI_DATA_W) {1'b0}}, io_wr_req_data_i, io_wr_req_data_i
  };

  // AW register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= {AXI_ID_W{1'b0}};
      aw_addr_q  <= {AXI_ADDR_W{1'b0}};
      aw_len_q   <= {AXI_LEN_W{1'b0}};
      aw_size_q  <= 3'd0;
      aw_burst_q <= 2'd0;
      aw_cache_q <= 4'd0;
    end else if (wb_take) begin
      aw_valid_q <= 1'b1;
      aw_id_q    <= {{(AXI_ID_W - WBB_IDX_W) {1'b0}}, wb_req_idx_i};
      aw_addr_q  <= {wb_req_line_i, {LINE_OFF_W{1'b0}}};
      aw_len_q   <= BIU_LEN_LINE;
      aw_size_q  <= BIU_SIZE_BEAT;
      aw_burst_q <= BIU_BURST_INCR;
      aw_cache_q <= BIU_CACHE_MEM;
    end else if (io_take) begin
      aw_valid_q <= 1'b1;
      aw_id_q    <= BIU_IO_AWID;
      aw_addr_q  <= io_wr_req_addr_i;
      aw_len_q   <= BIU_LEN_ONE;
      aw_size_q  <= {1'b0, io_wr_req_size_i};
      aw_burst_q <= BIU_BURST_INCR;
      aw_cache_q <= BIU_CACHE_IO;
    end else if (axi_awready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  // W beats leave from the bottom of a shift register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_data_q  <= {BIU_LINE_DATA_W{1'b0}};
      w_strb_q  <= {AXI_STRB_W{1'b0}};
      w_left_q  <= {BIU_BEAT_W{1'b0}};
      w_last_q  <= 1'b0;
    end else if (wb_take) begin
      w_valid_q <= 1'b1;
      w_data_q  <= wb_req_data_i;
      w_strb_q  <= {AXI_STRB_W{1'b1}};
      w_left_q  <= AXI_BEATS_PER_LINE[BIU_BEAT_W-1:0] - 1'b1;
      w_last_q  <= 1'b0;
    end else if (io_take) begin
      w_valid_q <= 1'b1;
      w_data_q  <= io_data;
      w_strb_q  <= io_strb;
      w_left_q  <= {BIU_BEAT_W{1'b0}};
      w_last_q  <= 1'b1;
    end else if (w_valid_q && axi_wready_i) begin
      if (w_last_q) begin
        w_valid_q <= 1'b0;
      end else begin
        w_data_q <= {{AXI_DATA_W{1'b0}}, w_data_q[BIU_LINE_DATA_W-1:AXI_DATA_W]};
        w_left_q <= w_left_q - 1'b1;
        w_last_q <= (w_left_q == 2'd1);
      end
    end
  end

  assign axi_awid_o = aw_id_q;
  assign axi_awaddr_o = aw_addr_q;
  assign axi_awlen_o = aw_len_q;
  assign axi_awsize_o = aw_size_q;
  assign axi_awburst_o = aw_burst_q;
  assign axi_awcache_o = aw_cache_q;
  assign axi_awvalid_o = aw_valid_q;
  assign axi_wdata_o = w_data_q[AXI_DATA_W-1:0];
  assign axi_wstrb_o = w_strb_q;
  assign axi_wlast_o = w_last_q;
  assign axi_wvalid_o = w_valid_q;

  // I/O writes in flight, oldest first
  wire ioq_pop;
  wire [$clog2(BIU_IOW_MAX+1)-1:0] unused_ioq_count;

  jc_fifo #(
      .DEPTH(BIU_IOW_MAX),
      .WIDTH(IOQ_W)
  ) u_io_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (io_take),
      .push_data_i({io_wr_req_hart_i, io_wr_req_addr_i}),
      .full_o     (ioq_full),
      .pop_i      (ioq_pop),
      .pop_data_o (ioq_head),
      .empty_o    (ioq_empty),
      .count_o    (unused_ioq_count)
  );

  // B skid buffer
  wire skid_push;
  wire skid_pop;
  wire skid_empty;
  wire skid_full;
  wire [$clog2(SKID_N+1)-1:0] skid_count;
  wire [B_W-1:0] skid_head;
  reg bready_q;

  jc_fifo #(
      .DEPTH(SKID_N),
      .WIDTH(B_W)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (skid_push),
      .push_data_i({axi_bid_i, axi_bresp_i}),
      .full_o     (skid_full),
      .pop_i      (skid_pop),
      .pop_data_o (skid_head),
      .empty_o    (skid_empty),
      .count_o    (skid_count)
  );

  wire [1:0] skid_next = skid_count + {1'b0, skid_push} - {1'b0, skid_pop};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= (skid_next != SKID_N[1:0]);
    end
  end

  assign axi_bready_o = bready_q;
  assign skid_push = axi_bvalid_i && bready_q && !skid_full;

  // Route B by ID
  wire [AXI_ID_W-1:0] head_id = skid_head[B_W-1:2];
  wire head_err = skid_head[BIU_RESP_ERR_BIT];
  wire head_valid = !skid_empty;
  wire head_wb = (head_id < WB_ID_END);
  wire head_io = (head_id == BIU_IO_AWID) && !ioq_empty;
  wire [WBB_IDX_W-1:0] head_idx = head_id[WBB_IDX_W-1:0];

  // Each requester has a buffer for all of its writes in flight, so a held ready never
  // stalls the other requester's responses
  localparam DONE_W = WBB_IDX_W + 1;
  localparam IORSP_W = HART_W + 1;

  wire done_full;
  wire done_empty;
  wire iorsp_full;
  wire iorsp_empty;
  wire [DONE_W-1:0] done_head_raw;
  wire [IORSP_W-1:0] iorsp_head_raw;
  wire [$clog2(WBB_N+1)-1:0] unused_done_count;
  wire [$clog2(BIU_IOW_MAX+1)-1:0] unused_iorsp_count;

  wire route_wb = head_valid && head_wb && !done_full;
  wire route_io = head_valid && head_io && !iorsp_full;

  // A response with an ID that has no write in flight is dropped
  assign skid_pop = route_wb || route_io || (head_valid && !head_wb && !head_io);
  assign ioq_pop  = route_io;

  jc_fifo #(
      .DEPTH(WBB_N),
      .WIDTH(DONE_W)
  ) u_done_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (route_wb),
      .push_data_i({head_idx, head_err}),
      .full_o     (done_full),
      .pop_i      (!done_empty && wb_done_ready_i),
      .pop_data_o (done_head_raw),
      .empty_o    (done_empty),
      .count_o    (unused_done_count)
  );

  jc_fifo #(
      .DEPTH(BIU_IOW_MAX),
      .WIDTH(IORSP_W)
  ) u_iorsp_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (route_io),
      .push_data_i({ioq_head[IOQ_W-1:PADDR_W], head_err}),
      .full_o     (iorsp_full),
      .pop_i      (!iorsp_empty && io_wr_rsp_ready_i),
      .pop_data_o (iorsp_head_raw),
      .empty_o    (iorsp_empty),
      .count_o    (unused_iorsp_count)
  );

  // An empty buffer shows zeros, not the unwritten entry
  wire [DONE_W-1:0] done_head = done_empty ? {DONE_W{1'b0}} : done_head_raw;
  wire [IORSP_W-1:0] iorsp_head = iorsp_empty ? {IORSP_W{1'b0}} : iorsp_head_raw;
  wire done_valid_q = !done_empty;
  wire [WBB_IDX_W-1:0] done_idx_q = done_head[DONE_W-1:1];
  wire done_err_q = done_head[0];
  wire iorsp_valid_q = !iorsp_empty;
  wire [HART_W-1:0] iorsp_hart_q = iorsp_head[IORSP_W-1:1];
  wire iorsp_err_q = iorsp_head[0];

  assign wb_done_valid_o = done_valid_q;
  assign wb_done_idx_o = done_idx_q;
  assign wb_done_err_o = done_err_q;
  assign io_wr_rsp_valid_o = iorsp_valid_q;
  assign io_wr_rsp_hart_o = iorsp_hart_q;
  assign io_wr_rsp_err_o = iorsp_err_q;

  // Write-back table
  wire [WBB_N-1:0] wb_set = wb_take ? ({{(WBB_N - 1) {1'b0}}, 1'b1} << wb_req_idx_i) : {WBB_N{1'b0}};
  wire [WBB_N-1:0] wb_clear = route_wb ? ({{(WBB_N - 1) {1'b0}}, 1'b1} << head_idx) : {WBB_N{1'b0}};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_busy_q <= {WBB_N{1'b0}};
      wb_line_q <= {(WBB_N * LINE_ADDR_W) {1'b0}};
    end else begin
      wb_busy_q <= (wb_busy_q & ~wb_clear) | wb_set;
      if (wb_take) begin
        wb_line_q[wb_req_idx_i*LINE_ADDR_W+:LINE_ADDR_W] <= wb_req_line_i;
      end
    end
  end

  assign wb_busy_o = wb_busy_q;
  assign wb_line_o = wb_line_q;
  assign wb_new_valid_o = wb_take;
  assign wb_new_idx_o = wb_req_idx_i;
  assign wb_clear_o = wb_clear;

  // Failed writes
  reg fail_q;
  reg evt_valid_q;
  reg [BIU_ERR_CODE_W-1:0] evt_code_q;
  reg [PADDR_W-1:0] evt_addr_q;
  wire fail_wb = route_wb && head_err;
  wire fail_io = route_io && head_err;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q      <= 1'b0;
      evt_valid_q <= 1'b0;
      evt_code_q  <= APB_ERR_EVT_NONE;
      evt_addr_q  <= {PADDR_W{1'b0}};
    end else begin
      fail_q      <= fail_wb || fail_io;
      evt_valid_q <= fail_wb || fail_io;
      if (fail_wb) begin
        evt_code_q <= APB_ERR_EVT_BUS_WB;
        evt_addr_q <= {wb_line_q[head_idx*LINE_ADDR_W+:LINE_ADDR_W], {LINE_OFF_W{1'b0}}};
      end else if (fail_io) begin
        evt_code_q <= APB_ERR_EVT_BUS_IO_ST;
        evt_addr_q <= ioq_head[PADDR_W-1:0];
      end
    end
  end

  assign wr_fail_o   = fail_q;
  assign evt_valid_o = evt_valid_q;
  assign evt_code_o  = evt_code_q;
  assign evt_addr_o  = evt_addr_q;

endmodule
