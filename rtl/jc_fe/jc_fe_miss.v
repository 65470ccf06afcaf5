// L1I misses, one per hart

module jc_fe_miss #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    start_i,
    start_hart_i,
    start_line_i,
    start_way_i,
    start_block_i,
    busy_o,
    line_o,
    way_o,
    fe_rd_req_valid_o,
    fe_rd_req_ready_i,
    fe_rd_req_hart_o,
    fe_rd_req_line_o,
    fe_fill_valid_i,
    fe_fill_ready_o,
    fe_fill_hart_i,
    fe_fill_beat_i,
    fe_fill_last_i,
    fe_fill_data_i,
    fe_fill_err_i,
    bi_valid_i,
    bi_line_i,
    fencei_i,
    kill_i,
    err_use_i,
    err_valid_o,
    err_line_o,
    srv_take_i,
    srv_valid_o,
    srv_block_o,
    srv_data_o,
    wr_en_o,
    wr_first_o,
    wr_way_o,
    wr_row_o,
    wr_data_o,
    ins_valid_o,
    ins_set_o,
    ins_way_o,
    ins_tag_o
);

  `include "jc_params.vh"
  `include "jc_fe_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // New miss from F2
  input wire start_i;
  input wire [HART_W-1:0] start_hart_i;
  input wire [LINE_ADDR_W-1:0] start_line_i;
  input wire [L1I_WAY_W-1:0] start_way_i;
  input wire [L1I_BEAT_W-1:0] start_block_i;

  // Miss state per hart
  output wire [NUM_HARTS-1:0] busy_o;
  output wire [NUM_HARTS*LINE_ADDR_W-1:0] line_o;
  output wire [NUM_HARTS*L1I_WAY_W-1:0] way_o;

  // Line read request to jc_biu
  output reg fe_rd_req_valid_o;
  input wire fe_rd_req_ready_i;
  output reg [HART_W-1:0] fe_rd_req_hart_o;
  output reg [LINE_ADDR_W-1:0] fe_rd_req_line_o;

  // Fill beats from jc_biu
  input wire fe_fill_valid_i;
  output wire fe_fill_ready_o;
  input wire [HART_W-1:0] fe_fill_hart_i;
  input wire [L1I_BEAT_W-1:0] fe_fill_beat_i;
  input wire fe_fill_last_i;
  input wire [BLOCK_BITS-1:0] fe_fill_data_i;
  input wire fe_fill_err_i;

  // Lines that must not be installed
  input wire bi_valid_i;
  input wire [LINE_ADDR_W-1:0] bi_line_i;
  input wire fencei_i;

  // Failed fill per hart, kept for the refetch
  input wire [NUM_HARTS-1:0] kill_i;
  input wire [NUM_HARTS-1:0] err_use_i;
  output wire [NUM_HARTS-1:0] err_valid_o;
  output wire [NUM_HARTS*LINE_ADDR_W-1:0] err_line_o;

  // Fetch block of a fill that was not installed, kept for the fetch that missed
  input wire [NUM_HARTS-1:0] srv_take_i;
  output wire [NUM_HARTS-1:0] srv_valid_o;
  output wire [NUM_HARTS*L1I_BEAT_W-1:0] srv_block_o;
  output wire [NUM_HARTS*BLOCK_BITS-1:0] srv_data_o;

  // Array writes
  output wire wr_en_o;
  output wire wr_first_o;
  output wire [L1I_WAY_W-1:0] wr_way_o;
  output wire [L1I_ROW_W-1:0] wr_row_o;
  output wire [BLOCK_BITS-1:0] wr_data_o;
  output wire ins_valid_o;
  output wire [L1I_SET_W-1:0] ins_set_o;
  output wire [L1I_WAY_W-1:0] ins_way_o;
  output wire [L1I_TAG_W-1:0] ins_tag_o;

  // Per-hart registers, padded to two harts
  reg [NUM_HARTS-1:0] busy_q;
  reg [NUM_HARTS-1:0] pend_q;
  reg [NUM_HARTS-1:0] noins_q;
  reg [NUM_HARTS-1:0] err_q;
  reg [LINE_ADDR_W-1:0] line_q[0:NUM_HARTS-1];
  reg [LINE_ADDR_W-1:0] err_line_q[0:NUM_HARTS-1];
  reg [L1I_WAY_W-1:0] way_q[0:NUM_HARTS-1];
  reg [NUM_HARTS-1:0] att_q;
  reg [NUM_HARTS-1:0] srv_q;
  reg [L1I_BEAT_W-1:0] blk_q[0:NUM_HARTS-1];
  reg [BLOCK_BITS-1:0] srv_data_q[0:NUM_HARTS-1];

  // Fill beat register
  reg fill_v_q;
  reg [HART_W-1:0] fill_hart_q;
  reg [L1I_BEAT_W-1:0] fill_beat_q;
  reg fill_last_q;
  reg fill_err_q;
  reg [BLOCK_BITS-1:0] fill_data_q;

  // Take beats from the first cycle after reset
  reg ready_q;

  assign fe_fill_ready_o = ready_q;

  // Write the registered beat into the victim way
  reg [LINE_ADDR_W-1:0] fill_line;
  reg [L1I_WAY_W-1:0] fill_way;
  reg fill_noins;

  always @(*) begin : b_fill_line
    integer h;
    fill_line  = {LINE_ADDR_W{1'b0}};
    fill_way   = {L1I_WAY_W{1'b0}};
    fill_noins = 1'b0;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (fill_hart_q == h[HART_W-1:0]) begin
        fill_line  = line_q[h];
        fill_way   = way_q[h];
        fill_noins = noins_q[h];
      end
    end
  end

  wire fill_block = fill_noins || fencei_i || (bi_valid_i && bi_line_i == fill_line);

  assign wr_en_o = fill_v_q;
  assign wr_first_o = fill_beat_q == {L1I_BEAT_W{1'b0}};
  assign wr_way_o = fill_way;
  assign wr_row_o = {fill_line[L1I_SET_W-1:0], fill_beat_q};
  assign wr_data_o = fill_data_q;
  assign ins_valid_o = fill_v_q && fill_last_q && !fill_err_q && !fill_block;
  assign ins_set_o = fill_line[L1I_SET_W-1:0];
  assign ins_way_o = fill_way;
  assign ins_tag_o = fill_line[LINE_ADDR_W-1:L1I_SET_W];

  // Next pending request, lowest hart first
  wire out_free = !fe_rd_req_valid_o || fe_rd_req_ready_i;
  reg load_req;
  reg [HART_W-1:0] load_hart;
  reg [LINE_ADDR_W-1:0] load_line;

  always @(*) begin : b_load_req
    integer h;
    load_req  = 1'b0;
    load_hart = {HART_W{1'b0}};
    load_line = {LINE_ADDR_W{1'b0}};
    for (h = NUM_HARTS - 1; h >= 0; h = h - 1) begin
      if (pend_q[h]) begin
        load_req  = out_free;
        load_hart = h[HART_W-1:0];
        load_line = line_q[h];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : b_state
    integer h;
    if (!rst_ni) begin
      busy_q <= {NUM_HARTS{1'b0}};
      pend_q <= {NUM_HARTS{1'b0}};
      noins_q <= {NUM_HARTS{1'b0}};
      err_q <= {NUM_HARTS{1'b0}};
      att_q <= {NUM_HARTS{1'b0}};
      srv_q <= {NUM_HARTS{1'b0}};
      fe_rd_req_valid_o <= 1'b0;
      fe_rd_req_hart_o <= {HART_W{1'b0}};
      fe_rd_req_line_o <= {LINE_ADDR_W{1'b0}};
      ready_q <= 1'b0;
      fill_v_q <= 1'b0;
      fill_hart_q <= {HART_W{1'b0}};
      fill_beat_q <= {L1I_BEAT_W{1'b0}};
      fill_last_q <= 1'b0;
      fill_err_q <= 1'b0;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        line_q[h] <= {LINE_ADDR_W{1'b0}};
        err_line_q[h] <= {LINE_ADDR_W{1'b0}};
        way_q[h] <= {L1I_WAY_W{1'b0}};
        blk_q[h] <= {L1I_BEAT_W{1'b0}};
      end
    end else begin
      // Request register
      if (load_req) begin
        fe_rd_req_valid_o <= 1'b1;
        fe_rd_req_hart_o  <= load_hart;
        fe_rd_req_line_o  <= load_line;
      end else if (fe_rd_req_ready_i) begin
        fe_rd_req_valid_o <= 1'b0;
      end

      // Capture a fill beat
      ready_q  <= 1'b1;
      fill_v_q <= fe_fill_valid_i && ready_q;
      if (fe_fill_valid_i && ready_q) begin
        fill_hart_q <= fe_fill_hart_i;
        fill_beat_q <= fe_fill_beat_i;
        fill_last_q <= fe_fill_last_i;
        fill_err_q  <= fe_fill_err_i;
      end

      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (load_req && load_hart == h[HART_W-1:0]) pend_q[h] <= 1'b0;

        // Mark a miss whose fill must not be installed
        if (busy_q[h] && (fencei_i || (bi_valid_i && bi_line_i == line_q[h]))) noins_q[h] <= 1'b1;

        // Drop a failed line on a kill or when the fault has been taken
        if (kill_i[h] || err_use_i[h]) err_q[h] <= 1'b0;

        // Detach the fetch from its miss on a kill, and drop a kept block once it is delivered
        if (kill_i[h]) att_q[h] <= 1'b0;
        if (kill_i[h] || srv_take_i[h]) srv_q[h] <= 1'b0;

        // Finish on the last beat
        if (fill_v_q && fill_last_q && fill_hart_q == h[HART_W-1:0]) begin
          busy_q[h] <= 1'b0;
          if (fill_err_q && !kill_i[h]) begin
            err_q[h] <= 1'b1;
            err_line_q[h] <= line_q[h];
          end

          // Keep the missed block of a fill that is not installed for the attached fetch
          if (!fill_err_q && fill_block && att_q[h] && !kill_i[h]) srv_q[h] <= 1'b1;
        end

        // Start a miss
        if (start_i && start_hart_i == h[HART_W-1:0]) begin
          busy_q[h]  <= 1'b1;
          pend_q[h]  <= 1'b1;
          noins_q[h] <= 1'b0;
          line_q[h]  <= start_line_i;
          way_q[h]   <= start_way_i;
          blk_q[h]   <= start_block_i;
          att_q[h]   <= 1'b1;
          srv_q[h]   <= 1'b0;
        end
      end
    end
  end

  // Fill data needs no reset
  always @(posedge clk_i) begin : b_fill_data
    integer h;
    if (fe_fill_valid_i && ready_q) fill_data_q <= fe_fill_data_i;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (fill_v_q && fill_hart_q == h[HART_W-1:0] && fill_beat_q == blk_q[h]) begin
        srv_data_q[h] <= fill_data_q;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_out
      assign busy_o[g] = busy_q[g];
      assign line_o[g*LINE_ADDR_W+:LINE_ADDR_W] = line_q[g];
      assign way_o[g*L1I_WAY_W+:L1I_WAY_W] = way_q[g];
      assign err_valid_o[g] = err_q[g];
      assign err_line_o[g*LINE_ADDR_W+:LINE_ADDR_W] = err_line_q[g];
      assign srv_valid_o[g] = srv_q[g];
      assign srv_block_o[g*L1I_BEAT_W+:L1I_BEAT_W] = blk_q[g];
      assign srv_data_o[g*BLOCK_BITS+:BLOCK_BITS] = srv_data_q[g];
    end
  endgenerate

endmodule
