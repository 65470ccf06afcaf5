// Read data return and routing

module jc_biu_rd_return (
    clk_i,
    rst_ni,
    axi_rid_i,
    axi_rdata_i,
    axi_rresp_i,
    axi_rlast_i,
    axi_rvalid_i,
    axi_rready_o,
    rid_look_id_o,
    rid_look_src_i,
    rid_look_valid_i,
    rid_pop_o,
    src_line_i,
    io_offset_i,
    io_hart_i,
    dc_fill_valid_o,
    dc_fill_ready_i,
    dc_fill_mshr_o,
    dc_fill_beat_o,
    dc_fill_last_o,
    dc_fill_data_o,
    dc_fill_err_o,
    fe_fill_valid_o,
    fe_fill_ready_i,
    fe_fill_hart_o,
    fe_fill_beat_o,
    fe_fill_last_o,
    fe_fill_data_o,
    fe_fill_err_o,
    io_rd_rsp_valid_o,
    io_rd_rsp_ready_i,
    io_rd_rsp_hart_o,
    io_rd_rsp_data_o,
    io_rd_rsp_err_o,
    src_done_o,
    rd_fail_o,
    evt_valid_o,
    evt_hart_o,
    evt_addr_o
);

  `include "jc_params.vh"
  `include "jc_biu_defs.vh"

  localparam R_W = AXI_ID_W + AXI_DATA_W + 2 + 1;
  localparam SKID_N = 2;

  input wire clk_i;
  input wire rst_ni;

  // AXI read data
  input wire [AXI_ID_W-1:0] axi_rid_i;
  input wire [AXI_DATA_W-1:0] axi_rdata_i;
  input wire [1:0] axi_rresp_i;
  input wire axi_rlast_i;
  input wire axi_rvalid_i;
  output wire axi_rready_o;

  // Read ID queues
  output wire [AXI_ID_W-1:0] rid_look_id_o;
  input wire [BIU_SRC_W-1:0] rid_look_src_i;
  input wire rid_look_valid_i;
  output wire rid_pop_o;

  // Source table
  input wire [BIU_SRC_N*LINE_ADDR_W-1:0] src_line_i;
  input wire [LINE_OFF_W-1:0] io_offset_i;
  input wire [HART_W-1:0] io_hart_i;

  // Fills of the MSHRs
  output wire dc_fill_valid_o;
  input wire dc_fill_ready_i;
  output wire [MSHR_IDX_W-1:0] dc_fill_mshr_o;
  output wire [BIU_BEAT_W-1:0] dc_fill_beat_o;
  output wire dc_fill_last_o;
  output wire [AXI_DATA_W-1:0] dc_fill_data_o;
  output wire dc_fill_err_o;

  // Fills of the L1I
  output wire fe_fill_valid_o;
  input wire fe_fill_ready_i;
  output wire [HART_W-1:0] fe_fill_hart_o;
  output wire [BIU_BEAT_W-1:0] fe_fill_beat_o;
  output wire fe_fill_last_o;
  output wire [AXI_DATA_W-1:0] fe_fill_data_o;
  output wire fe_fill_err_o;

  // I/O read response
  output wire io_rd_rsp_valid_o;
  input wire io_rd_rsp_ready_i;
  output wire [HART_W-1:0] io_rd_rsp_hart_o;
  output wire [BIU_IO_DATA_W-1:0] io_rd_rsp_data_o;
  output wire io_rd_rsp_err_o;

  // Completions and errors
  output wire [BIU_SRC_N-1:0] src_done_o;
  output wire rd_fail_o;
  output wire evt_valid_o;
  output wire [HART_W-1:0] evt_hart_o;
  output wire [PADDR_W-1:0] evt_addr_o;

  localparam [BIU_SRC_W-1:0] SRC_FE = BIU_SRC_FE;
  localparam [BIU_SRC_W-1:0] SRC_IO = BIU_SRC_IO;
  localparam [BIU_SRC_W-1:0] SRC_MSHR_END = MSHR_N;

  // Skid buffer in front of the routing stage
  wire                        skid_push;
  wire                        skid_pop;
  wire                        skid_empty;
  wire                        skid_full;
  wire [$clog2(SKID_N+1)-1:0] skid_count;
  wire [             R_W-1:0] skid_head;
  reg                         rready_q;

  jc_fifo #(
      .DEPTH(SKID_N),
      .WIDTH(R_W)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (skid_push),
      .push_data_i({axi_rid_i, axi_rresp_i, axi_rlast_i, axi_rdata_i}),
      .full_o     (skid_full),
      .pop_i      (skid_pop),
      .pop_data_o (skid_head),
      .empty_o    (skid_empty),
      .count_o    (skid_count)
  );

  // Keep RREADY high while a slot stays free after this edge
  wire [1:0] skid_next = skid_count + {1'b0, skid_push} - {1'b0, skid_pop};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= (skid_next != SKID_N[1:0]);
    end
  end

  assign axi_rready_o = rready_q;
  assign skid_push = axi_rvalid_i && rready_q && !skid_full;

  wire [  AXI_ID_W-1:0] head_id = skid_head[R_W-1-:AXI_ID_W];
  wire [           1:0] head_resp = skid_head[AXI_DATA_W+2:AXI_DATA_W+1];
  wire                  head_last = skid_head[AXI_DATA_W];
  wire [AXI_DATA_W-1:0] head_data = skid_head[AXI_DATA_W-1:0];
  wire                  head_valid = !skid_empty;

  assign rid_look_id_o = head_id;

  // Route by the head source of the beat's ID
  wire [BIU_SRC_W-1:0] src = rid_look_src_i;
  wire to_dc = (src < SRC_MSHR_END);
  wire to_io = (src == SRC_IO);
  wire to_fe = !to_dc && !to_io;
  // The L1I sources start at a multiple of MAX_HARTS, so the low bits give the hart
  wire [HART_W-1:0] fe_index = src[HART_W-1:0];

  // Each line requester has a buffer of one line, so a held ready stalls the others only
  // once that buffer is full
  localparam DCF_W = MSHR_IDX_W + BIU_BEAT_W + 1 + AXI_DATA_W + 1;
  localparam FEF_W = HART_W + BIU_BEAT_W + 1 + AXI_DATA_W + 1;
  localparam FILL_N = 4;

  wire dc_full;
  wire dc_empty;
  wire fe_full;
  wire fe_empty;
  reg  io_valid_q;
  wire dc_free = !dc_full;
  wire fe_free = !fe_full;
  wire io_free = !io_valid_q || io_rd_rsp_ready_i;
  wire dest_free = (to_dc && dc_free) || (to_fe && fe_free) || (to_io && io_free);

  // A beat for an ID with no read is dropped
  assign skid_pop = head_valid && (!rid_look_valid_i || dest_free);
  wire deliver = head_valid && rid_look_valid_i && dest_free;

  reg [BIU_RID_N*BIU_BEAT_W-1:0] beat_q;
  reg [BIU_RID_N-1:0] err_q;
  wire [BIU_BEAT_W-1:0] head_beat = beat_q[head_id*BIU_BEAT_W+:BIU_BEAT_W];
  wire head_err = err_q[head_id] || head_resp[BIU_RESP_ERR_BIT];

  // Beat count and sticky error per ID
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= {(BIU_RID_N * BIU_BEAT_W) {1'b0}};
      err_q  <= {BIU_RID_N{1'b0}};
    end else if (deliver) begin
      beat_q[head_id*BIU_BEAT_W+:BIU_BEAT_W] <= head_last ? {BIU_BEAT_W{1'b0}} : head_beat + 1'b1;
      err_q[head_id] <= head_last ? 1'b0 : head_err;
    end
  end

  assign rid_pop_o = deliver && head_last;

  // Line buffers of the L1D and the L1I
  wire [DCF_W-1:0] dc_head_raw;
  wire [FEF_W-1:0] fe_head_raw;
  wire [$clog2(FILL_N+1)-1:0] unused_dc_count;
  wire [$clog2(FILL_N+1)-1:0] unused_fe_count;
  wire dc_take = !dc_empty && dc_fill_ready_i;
  wire fe_take = !fe_empty && fe_fill_ready_i;

  jc_fifo #(
      .DEPTH(FILL_N),
      .WIDTH(DCF_W)
  ) u_dc_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (deliver && to_dc),
      .push_data_i({src[MSHR_IDX_W-1:0], head_beat, head_last, head_data, head_err}),
      .full_o     (dc_full),
      .pop_i      (dc_take),
      .pop_data_o (dc_head_raw),
      .empty_o    (dc_empty),
      .count_o    (unused_dc_count)
  );

  jc_fifo #(
      .DEPTH(FILL_N),
      .WIDTH(FEF_W)
  ) u_fe_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (deliver && to_fe),
      .push_data_i({fe_index, head_beat, head_last, head_data, head_err}),
      .full_o     (fe_full),
      .pop_i      (fe_take),
      .pop_data_o (fe_head_raw),
      .empty_o    (fe_empty),
      .count_o    (unused_fe_count)
  );

  // An empty buffer shows zeros, not the unwritten entry
  wire [DCF_W-1:0] dc_head = dc_empty ? {DCF_W{1'b0}} : dc_head_raw;
  wire [FEF_W-1:0] fe_head = fe_empty ? {FEF_W{1'b0}} : fe_head_raw;

  wire [MSHR_IDX_W-1:0] dc_mshr_q = dc_head[DCF_W-1-:MSHR_IDX_W];
  wire [BIU_BEAT_W-1:0] dc_beat_q = dc_head[AXI_DATA_W+2+:BIU_BEAT_W];
  wire dc_last_q = dc_head[AXI_DATA_W+1];
  wire [AXI_DATA_W-1:0] dc_data_q = dc_head[1+:AXI_DATA_W];
  wire dc_err_q = dc_head[0];
  wire dc_valid_q = !dc_empty;
  wire [HART_W-1:0] fe_hart_q = fe_head[FEF_W-1-:HART_W];
  wire [BIU_BEAT_W-1:0] fe_beat_q = fe_head[AXI_DATA_W+2+:BIU_BEAT_W];
  wire fe_last_q = fe_head[AXI_DATA_W+1];
  wire [AXI_DATA_W-1:0] fe_data_q = fe_head[1+:AXI_DATA_W];
  wire fe_err_q = fe_head[0];
  wire fe_valid_q = !fe_empty;

  // I/O response register
  reg [HART_W-1:0] io_hart_q;
  reg [BIU_IO_DATA_W-1:0] io_data_q;
  reg io_err_q;

  // Return the aligned 8 bytes that hold the I/O address
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_valid_q <= 1'b0;
      io_hart_q  <= {HART_W{1'b0}};
      io_data_q  <= {BIU_IO_DATA_W{1'b0}};
      io_err_q   <= 1'b0;
    end else if (deliver && to_io) begin
      io_valid_q <= 1'b1;
      io_hart_q <= io_hart_i;
      io_data_q  <= io_offset_i[3] ? head_data[2*BIU_IO_DATA_W-1:BIU_IO_DATA_W]
                                   : head_data[BIU_IO_DATA_W-1:0];
      io_err_q <= head_err;
    end else if (io_rd_rsp_ready_i) begin
      io_valid_q <= 1'b0;
    end
  end

  assign dc_fill_valid_o = dc_valid_q;
  assign dc_fill_mshr_o = dc_mshr_q;
  assign dc_fill_beat_o = dc_beat_q;
  assign dc_fill_last_o = dc_last_q;
  assign dc_fill_data_o = dc_data_q;
  assign dc_fill_err_o = dc_err_q;
  assign fe_fill_valid_o = fe_valid_q;
  assign fe_fill_hart_o = fe_hart_q;
  assign fe_fill_beat_o = fe_beat_q;
  assign fe_fill_last_o = fe_last_q;
  assign fe_fill_data_o = fe_data_q;
  assign fe_fill_err_o = fe_err_q;
  assign io_rd_rsp_valid_o = io_valid_q;
  assign io_rd_rsp_hart_o = io_hart_q;
  assign io_rd_rsp_data_o = io_data_q;
  assign io_rd_rsp_err_o = io_err_q;

  // Free a source when its last beat is taken
  wire [BIU_SRC_N-1:0] dc_done_vec = (dc_valid_q && dc_last_q && dc_fill_ready_i)
      ? ({{(BIU_SRC_N - 1) {1'b0}}, 1'b1} << dc_mshr_q) : {BIU_SRC_N{1'b0}};
  wire [BIU_SRC_N-1:0] fe_done_vec = (fe_valid_q && fe_last_q && fe_fill_ready_i)
      ? ({{(BIU_SRC_N - 1) {1'b0}}, 1'b1} << (SRC_FE + {{(BIU_SRC_W - HART_W) {1'b0}}, fe_hart_q}))
      : {BIU_SRC_N{1'b0}};
  wire [BIU_SRC_N-1:0] io_done_vec = (io_valid_q && io_rd_rsp_ready_i)
      ? ({{(BIU_SRC_N - 1) {1'b0}}, 1'b1} << SRC_IO) : {BIU_SRC_N{1'b0}};

  assign src_done_o = dc_done_vec | fe_done_vec | io_done_vec;

  // Failed reads, and the events of L1I and I/O reads
  reg fail_q;
  reg evt_valid_q;
  reg [HART_W-1:0] evt_hart_q;
  reg [PADDR_W-1:0] evt_addr_q;
  wire fail_now = deliver && head_last && head_err;
  wire [LINE_ADDR_W-1:0] io_line = src_line_i[BIU_SRC_IO*LINE_ADDR_W+:LINE_ADDR_W];
  wire [LINE_ADDR_W-1:0] fe_line = src_line_i[(BIU_SRC_FE+fe_index)*LINE_ADDR_W+:LINE_ADDR_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q      <= 1'b0;
      evt_valid_q <= 1'b0;
      evt_hart_q  <= {HART_W{1'b0}};
      evt_addr_q  <= {PADDR_W{1'b0}};
    end else begin
      fail_q      <= fail_now;
      evt_valid_q <= fail_now && !to_dc;
      if (fail_now && !to_dc) begin
        evt_hart_q <= to_io ? io_hart_i : fe_index;
        evt_addr_q <= to_io ? {io_line, io_offset_i} : {fe_line, {LINE_OFF_W{1'b0}}};
      end
    end
  end

  assign rd_fail_o   = fail_q;
  assign evt_valid_o = evt_valid_q;
  assign evt_hart_o  = evt_hart_q;
  assign evt_addr_o  = evt_addr_q;

endmodule
