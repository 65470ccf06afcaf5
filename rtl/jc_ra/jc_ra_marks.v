// Miss marks of the load queue entries

module jc_ra_marks (
    clk_i,
    rst_ni,
    ds_valid_i,
    ds_lq_i,
    ds_lq_idx_i,
    res_valid_i,
    res_miss_i,
    res_hart_i,
    res_lq_i,
    res_mshr_i,
    mshr_alloc_i,
    mshr_out_i,
    fill_valid_i,
    fill_mshr_i,
    dec_set_i,
    dec_lq_i,
    rd_lq_i,
    rd_wait_o,
    rd_hart_o,
    rd_mshr_o,
    rd_dec_o
);

  `include "jc_params.vh"
  `include "jc_ra_defs.vh"

  parameter NUM_HARTS = 2;

  localparam LANES = DECODE_W;
  localparam PIPES = 2;

  input wire clk_i;
  input wire rst_ni;

  // Dispatch of new loads
  input wire [LANES-1:0] ds_valid_i;
  input wire [LANES-1:0] ds_lq_i;
  input wire [LANES*LQ_IDX_W-1:0] ds_lq_idx_i;

  // Load results of the two load pipes
  input wire [PIPES-1:0] res_valid_i;
  input wire [PIPES-1:0] res_miss_i;
  input wire [PIPES*HART_W-1:0] res_hart_i;
  input wire [PIPES*LQ_IDX_W-1:0] res_lq_i;
  input wire [PIPES*MSHR_IDX_W-1:0] res_mshr_i;

  // MSHR allocations, outstanding MSHRs and fills
  input wire [MSHR_N-1:0] mshr_alloc_i;
  input wire [MSHR_N-1:0] mshr_out_i;
  input wire fill_valid_i;
  input wire [MSHR_IDX_W-1:0] fill_mshr_i;

  // Entry decisions taken
  input wire [NUM_HARTS-1:0] dec_set_i;
  input wire [NUM_HARTS*LQ_IDX_W-1:0] dec_lq_i;

  // Lookup of each hart's head load
  input wire [NUM_HARTS*LQ_IDX_W-1:0] rd_lq_i;
  output reg [NUM_HARTS-1:0] rd_wait_o;
  output reg [NUM_HARTS*HART_W-1:0] rd_hart_o;
  output reg [NUM_HARTS*MSHR_IDX_W-1:0] rd_mshr_o;
  output reg [NUM_HARTS-1:0] rd_dec_o;

  reg [LQ_N-1:0] wait_q;
  reg [LQ_N*HART_W-1:0] hart_q;
  reg [LQ_N*MSHR_IDX_W-1:0] mshr_q;
  reg [LQ_N-1:0] dec_q;

  // A miss waits only on an MSHR that is outstanding and not filled now
  reg [PIPES-1:0] res_wait;
  integer pipe;
  always @* begin
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin
      res_wait[pipe] = res_miss_i[pipe] &&
          (mshr_out_i[res_mshr_i[pipe*MSHR_IDX_W+:MSHR_IDX_W]] ||
           mshr_alloc_i[res_mshr_i[pipe*MSHR_IDX_W+:MSHR_IDX_W]]) &&
          !(fill_valid_i && (fill_mshr_i == res_mshr_i[pipe*MSHR_IDX_W+:MSHR_IDX_W]));
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < LQ_N; entry = entry + 1) begin : g_entry
      localparam [LQ_IDX_W-1:0] IDX = entry;
      reg alloc;
      reg res_hit;
      reg res_wait_e;
      reg [HART_W-1:0] res_hart_e;
      reg [MSHR_IDX_W-1:0] res_mshr_e;
      reg dec_hit;
      integer lane;
      integer port;
      integer h;

      always @* begin
        alloc = 1'b0;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (ds_valid_i[lane] && ds_lq_i[lane] && (ds_lq_idx_i[lane*LQ_IDX_W+:LQ_IDX_W] == IDX)) begin
            alloc = 1'b1;
          end
        end
        res_hit = 1'b0;
        res_wait_e = 1'b0;
        res_hart_e = {HART_W{1'b0}};
        res_mshr_e = {MSHR_IDX_W{1'b0}};
        for (port = 0; port < PIPES; port = port + 1) begin
          if (res_valid_i[port] && (res_lq_i[port*LQ_IDX_W+:LQ_IDX_W] == IDX)) begin
            res_hit = 1'b1;
            res_wait_e = res_wait[port];
            res_hart_e = res_hart_i[port*HART_W+:HART_W];
            res_mshr_e = res_mshr_i[port*MSHR_IDX_W+:MSHR_IDX_W];
          end
        end
        dec_hit = 1'b0;
        for (h = 0; h < NUM_HARTS; h = h + 1) begin
          if (dec_set_i[h] && (dec_lq_i[h*LQ_IDX_W+:LQ_IDX_W] == IDX)) begin
            dec_hit = 1'b1;
          end
        end
      end

      // Dispatch, then the entry's own result, then a fill of its MSHR
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q[entry] <= 1'b0;
          hart_q[entry*HART_W+:HART_W] <= {HART_W{1'b0}};
          mshr_q[entry*MSHR_IDX_W+:MSHR_IDX_W] <= {MSHR_IDX_W{1'b0}};
          dec_q[entry] <= 1'b0;
        end else if (alloc) begin
          wait_q[entry] <= 1'b0;
          dec_q[entry]  <= 1'b0;
        end else begin
          if (res_hit) begin
            wait_q[entry] <= res_wait_e;
            hart_q[entry*HART_W+:HART_W] <= res_hart_e;
            mshr_q[entry*MSHR_IDX_W+:MSHR_IDX_W] <= res_mshr_e;
          end else if (fill_valid_i && (fill_mshr_i == mshr_q[entry*MSHR_IDX_W+:MSHR_IDX_W])) begin
            wait_q[entry] <= 1'b0;
          end
          if (dec_hit) begin
            dec_q[entry] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // Head lookups
  integer rd;
  reg [LQ_IDX_W-1:0] rd_idx;
  always @* begin
    for (rd = 0; rd < NUM_HARTS; rd = rd + 1) begin
      rd_idx = rd_lq_i[rd*LQ_IDX_W+:LQ_IDX_W];
      rd_wait_o[rd] = wait_q[rd_idx];
      rd_hart_o[rd*HART_W+:HART_W] = hart_q[rd_idx*HART_W+:HART_W];
      rd_mshr_o[rd*MSHR_IDX_W+:MSHR_IDX_W] = mshr_q[rd_idx*MSHR_IDX_W+:MSHR_IDX_W];
      rd_dec_o[rd] = dec_q[rd_idx];
    end
  end

endmodule
