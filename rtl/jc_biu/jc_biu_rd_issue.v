// Read request table and AR issue

module jc_biu_rd_issue (
    clk_i,
    rst_ni,
    dc_rd_req_valid_i,
    dc_rd_req_ready_o,
    dc_rd_req_mshr_i,
    dc_rd_req_line_i,
    dc_rd_req_pf_i,
    fe_rd_req_valid_i,
    fe_rd_req_ready_o,
    fe_rd_req_hart_i,
    fe_rd_req_line_i,
    io_rd_req_valid_i,
    io_rd_req_ready_o,
    io_rd_req_hart_i,
    io_rd_req_addr_i,
    io_rd_req_size_i,
    wb_busy_i,
    wb_line_i,
    wb_new_valid_i,
    wb_new_line_i,
    bi_busy_i,
    bi_line_i,
    axi_arid_o,
    axi_araddr_o,
    axi_arlen_o,
    axi_arsize_o,
    axi_arburst_o,
    axi_arcache_o,
    axi_arprot_o,
    axi_arvalid_o,
    axi_arready_i,
    rid_push_o,
    rid_push_src_o,
    rid_push_id_i,
    rid_push_ok_i,
    src_done_i,
    src_fly_o,
    src_line_o,
    bi_rsp_done_i,
    bi_rsp_line_i,
    bi_cap_line_i,
    bi_cap_owed_o,
    io_offset_o,
    io_hart_o
);

  `include "jc_params.vh"
  `include "jc_biu_defs.vh"

  localparam BI_TRACK_N = BIU_BI_SLOTS + 1;

  input wire clk_i;
  input wire rst_ni;

  // Line reads of the MSHRs
  input wire dc_rd_req_valid_i;
  output wire dc_rd_req_ready_o;
  input wire [MSHR_IDX_W-1:0] dc_rd_req_mshr_i;
  input wire [LINE_ADDR_W-1:0] dc_rd_req_line_i;
  input wire dc_rd_req_pf_i;

  // Line reads of the L1I
  input wire fe_rd_req_valid_i;
  output wire fe_rd_req_ready_o;
  input wire [HART_W-1:0] fe_rd_req_hart_i;
  input wire [LINE_ADDR_W-1:0] fe_rd_req_line_i;

  // I/O read
  input wire io_rd_req_valid_i;
  output wire io_rd_req_ready_o;
  input wire [HART_W-1:0] io_rd_req_hart_i;
  input wire [PADDR_W-1:0] io_rd_req_addr_i;
  input wire [BIU_IO_SIZE_W-1:0] io_rd_req_size_i;

  // Lines that hold reads back
  input wire [WBB_N-1:0] wb_busy_i;
  input wire [WBB_N*LINE_ADDR_W-1:0] wb_line_i;
  input wire wb_new_valid_i;
  input wire [LINE_ADDR_W-1:0] wb_new_line_i;
  input wire [BI_TRACK_N-1:0] bi_busy_i;
  input wire [BI_TRACK_N*LINE_ADDR_W-1:0] bi_line_i;

  // AXI read address
  output wire [AXI_ID_W-1:0] axi_arid_o;
  output wire [AXI_ADDR_W-1:0] axi_araddr_o;
  output wire [AXI_LEN_W-1:0] axi_arlen_o;
  output wire [2:0] axi_arsize_o;
  output wire [1:0] axi_arburst_o;
  output wire [3:0] axi_arcache_o;
  output wire [2:0] axi_arprot_o;
  output wire axi_arvalid_o;
  input wire axi_arready_i;

  // Read ID queues
  output wire rid_push_o;
  output wire [BIU_SRC_W-1:0] rid_push_src_o;
  input wire [AXI_ID_W-1:0] rid_push_id_i;
  input wire rid_push_ok_i;

  // Source state
  input wire [BIU_SRC_N-1:0] src_done_i;
  output wire [BIU_SRC_N-1:0] src_fly_o;
  output wire [BIU_SRC_N*LINE_ADDR_W-1:0] src_line_o;

  // Reads held for a back-invalidate leave before the next one of their line is captured
  input wire bi_rsp_done_i;
  input wire [LINE_ADDR_W-1:0] bi_rsp_line_i;
  input wire [LINE_ADDR_W-1:0] bi_cap_line_i;
  output wire bi_cap_owed_o;
  output wire [LINE_OFF_W-1:0] io_offset_o;
  output wire [HART_W-1:0] io_hart_o;

  localparam [BIU_SRC_W-1:0] SRC_IO = BIU_SRC_IO;

  reg  [            BIU_SRC_N-1:0] pend_q;
  reg  [            BIU_SRC_N-1:0] fly_q;
  reg  [               MSHR_N-1:0] pf_q;
  reg  [           LINE_OFF_W-1:0] io_offset_q;
  reg  [        BIU_IO_SIZE_W-1:0] io_size_q;
  reg  [               HART_W-1:0] io_hart_q;
  reg                              dc_ready_q;
  reg                              fe_ready_q;
  reg                              io_ready_q;

  reg                              sel_valid_q;
  reg  [            BIU_SRC_W-1:0] sel_src_q;
  reg  [          LINE_ADDR_W-1:0] sel_line_q;

  reg                              ar_valid_q;
  reg  [             AXI_ID_W-1:0] ar_id_q;
  reg  [           AXI_ADDR_W-1:0] ar_addr_q;
  reg  [            AXI_LEN_W-1:0] ar_len_q;
  reg  [                      2:0] ar_size_q;
  reg  [                      1:0] ar_burst_q;
  reg  [                      3:0] ar_cache_q;
  reg  [                      2:0] ar_prot_q;

  // Accepted requests
  wire                             dc_take = dc_rd_req_valid_i && dc_ready_q;
  wire                             fe_take = fe_rd_req_valid_i && fe_ready_q;
  wire                             io_take = io_rd_req_valid_i && io_ready_q;

  wire [            BIU_SRC_N-1:0] take_vec;
  wire [BIU_SRC_N*LINE_ADDR_W-1:0] line_all;

  genvar g;
  generate
    for (g = 0; g < BIU_SRC_N; g = g + 1) begin : g_src
      reg  [LINE_ADDR_W-1:0] line_q;
      wire                   take;
      wire [LINE_ADDR_W-1:0] take_line;

      if (g < MSHR_N) begin : g_mshr
        assign take = dc_take && (dc_rd_req_mshr_i == g[MSHR_IDX_W-1:0]);
        assign take_line = dc_rd_req_line_i;
      end else if (g < BIU_SRC_IO) begin : g_fe
        localparam integer HART = g - BIU_SRC_FE;
        assign take = fe_take && (fe_rd_req_hart_i == HART[HART_W-1:0]);
        assign take_line = fe_rd_req_line_i;
      end else begin : g_io
        assign take = io_take;
        assign take_line = io_rd_req_addr_i[PADDR_W-1:LINE_OFF_W];
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          line_q <= {LINE_ADDR_W{1'b0}};
        end else if (take) begin
          line_q <= take_line;
        end
      end

      assign take_vec[g] = take;
      assign line_all[g*LINE_ADDR_W+:LINE_ADDR_W] = line_q;
    end
  endgenerate

  // Select stage: demand reads ahead of prefetches
  wire [BIU_SRC_N-1:0] prefetch_vec = {{(BIU_SRC_N - MSHR_N) {1'b0}}, pf_q};
  wire [BIU_SRC_N-1:0] cand_high = pend_q & ~prefetch_vec;
  wire [BIU_SRC_N-1:0] cand_low = pend_q & prefetch_vec;
  wire [BIU_SRC_N-1:0] cand = (|cand_high) ? cand_high : cand_low;
  wire [BIU_SRC_N-1:0] grant;
  wire                 sel_leave;
  wire                 sel_load = (|pend_q) && (!sel_valid_q || sel_leave);

  jc_biu_rr #(
      .N(BIU_SRC_N)
  ) u_select_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cand),
      .advance_i(sel_load),
      .grant_o  (grant)
  );

  reg     [  BIU_SRC_W-1:0] grant_src;
  reg     [LINE_ADDR_W-1:0] grant_line;
  integer                   s;

  always @(*) begin
    grant_src  = {BIU_SRC_W{1'b0}};
    grant_line = {LINE_ADDR_W{1'b0}};
    for (s = 0; s < BIU_SRC_N; s = s + 1) begin
      if (grant[s]) begin
        grant_src  = grant_src | s[BIU_SRC_W-1:0];
        grant_line = grant_line | line_all[s*LINE_ADDR_W+:LINE_ADDR_W];
      end
    end
  end

  // Check stage: write-backs waiting for B and back-invalidates in progress
  reg     wb_hit;
  reg     bi_hit;
  integer w;

  always @(*) begin
    wb_hit = wb_new_valid_i && (wb_new_line_i == sel_line_q);
    for (w = 0; w < WBB_N; w = w + 1) begin
      if (wb_busy_i[w] && (wb_line_i[w*LINE_ADDR_W+:LINE_ADDR_W] == sel_line_q)) begin
        wb_hit = 1'b1;
      end
    end
    bi_hit = 1'b0;
    for (w = 0; w < BI_TRACK_N; w = w + 1) begin
      if (bi_busy_i[w] && (bi_line_i[w*LINE_ADDR_W+:LINE_ADDR_W] == sel_line_q)) begin
        bi_hit = 1'b1;
      end
    end
  end

  wire                 hazard = wb_hit || bi_hit;
  wire                 ar_free = !ar_valid_q || axi_arready_i;
  wire                 issue = sel_valid_q && !hazard && ar_free && rid_push_ok_i;
  wire                 drop = sel_valid_q && hazard;
  wire [BIU_SRC_N-1:0] sel_vec = {{(BIU_SRC_N - 1) {1'b0}}, 1'b1} << sel_src_q;
  wire                 sel_io = (sel_src_q == SRC_IO);
  wire                 sel_fe = (sel_src_q >= BIU_SRC_FE[BIU_SRC_W-1:0]) && !sel_io;

  assign sel_leave = issue || drop;

  // Next source state
  wire [BIU_SRC_N-1:0] pend_d = (pend_q & ~(sel_load ? grant : {BIU_SRC_N{1'b0}}))
      | take_vec | (drop ? sel_vec : {BIU_SRC_N{1'b0}});
  wire [BIU_SRC_N-1:0] fly_d = (fly_q | (issue ? sel_vec : {BIU_SRC_N{1'b0}})) & ~src_done_i;
  wire sel_valid_d = sel_load || (sel_valid_q && !sel_leave);
  wire [BIU_SRC_W-1:0] sel_src_d = sel_load ? grant_src : sel_src_q;
  wire io_busy_d = pend_d[BIU_SRC_IO] || fly_d[BIU_SRC_IO] || (sel_valid_d && (sel_src_d == SRC_IO));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= {BIU_SRC_N{1'b0}};
      fly_q       <= {BIU_SRC_N{1'b0}};
      pf_q        <= {MSHR_N{1'b0}};
      io_offset_q <= {LINE_OFF_W{1'b0}};
      io_size_q   <= {BIU_IO_SIZE_W{1'b0}};
      io_hart_q   <= {HART_W{1'b0}};
      dc_ready_q  <= 1'b0;
      fe_ready_q  <= 1'b0;
      io_ready_q  <= 1'b0;
      sel_valid_q <= 1'b0;
      sel_src_q   <= {BIU_SRC_W{1'b0}};
      sel_line_q  <= {LINE_ADDR_W{1'b0}};
    end else begin
      pend_q      <= pend_d;
      fly_q       <= fly_d;
      dc_ready_q  <= 1'b1;
      fe_ready_q  <= 1'b1;
      io_ready_q  <= !io_busy_d;
      sel_valid_q <= sel_valid_d;
      if (dc_take) begin
        pf_q[dc_rd_req_mshr_i] <= dc_rd_req_pf_i;
      end
      if (io_take) begin
        io_offset_q <= io_rd_req_addr_i[LINE_OFF_W-1:0];
        io_size_q   <= io_rd_req_size_i;
        io_hart_q   <= io_rd_req_hart_i;
      end
      if (sel_load) begin
        sel_src_q  <= grant_src;
        sel_line_q <= grant_line;
      end
    end
  end

  // AR register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= {AXI_ID_W{1'b0}};
      ar_addr_q  <= {AXI_ADDR_W{1'b0}};
      ar_len_q   <= {AXI_LEN_W{1'b0}};
      ar_size_q  <= 3'd0;
      ar_burst_q <= 2'd0;
      ar_cache_q <= 4'd0;
      ar_prot_q  <= 3'd0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
      ar_id_q    <= rid_push_id_i;
      ar_addr_q  <= {sel_line_q, sel_io ? io_offset_q : {LINE_OFF_W{1'b0}}};
      ar_len_q   <= sel_io ? BIU_LEN_ONE : BIU_LEN_LINE;
      ar_size_q  <= sel_io ? {1'b0, io_size_q} : BIU_SIZE_BEAT;
      ar_burst_q <= BIU_BURST_INCR;
      ar_cache_q <= sel_io ? BIU_CACHE_IO : BIU_CACHE_MEM;
      ar_prot_q  <= sel_fe ? BIU_PROT_INSN : BIU_PROT_DATA;
    end else if (axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign dc_rd_req_ready_o = dc_ready_q;
  assign fe_rd_req_ready_o = fe_ready_q;
  assign io_rd_req_ready_o = io_ready_q;

  assign axi_arid_o = ar_id_q;
  assign axi_araddr_o = ar_addr_q;
  assign axi_arlen_o = ar_len_q;
  assign axi_arsize_o = ar_size_q;
  assign axi_arburst_o = ar_burst_q;
  assign axi_arcache_o = ar_cache_q;
  assign axi_arprot_o = ar_prot_q;
  assign axi_arvalid_o = ar_valid_q;

  assign rid_push_o = issue;
  assign rid_push_src_o = sel_src_q;

  // Reads of a line still waiting at its back-invalidate's response handshake
  reg [BIU_SRC_N-1:0] owed_q;
  reg [BIU_SRC_N-1:0] owed_new;
  reg bi_cap_owed;
  integer o;

  always @(*) begin
    bi_cap_owed = 1'b0;
    for (o = 0; o < BIU_SRC_N; o = o + 1) begin
      owed_new[o] = bi_rsp_done_i && (o < BIU_LINE_SRC_N) &&
          (pend_q[o] || (sel_valid_q && (sel_src_q == o[BIU_SRC_W-1:0]))) &&
          (line_all[o*LINE_ADDR_W+:LINE_ADDR_W] == bi_rsp_line_i);
      if (owed_q[o] && (line_all[o*LINE_ADDR_W+:LINE_ADDR_W] == bi_cap_line_i)) begin
        bi_cap_owed = 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= {BIU_SRC_N{1'b0}};
    end else begin
      owed_q <= (owed_q | owed_new) & ~(issue ? sel_vec : {BIU_SRC_N{1'b0}});
    end
  end

  assign bi_cap_owed_o = bi_cap_owed;

  assign src_fly_o = fly_q;
  assign src_line_o = line_all;
  assign io_offset_o = io_offset_q;
  assign io_hart_o = io_hart_q;

endmodule
