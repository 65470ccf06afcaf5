// Committed-store drain to jc_dc and I/O writes, oldest first per hart

module jc_lsu_drain #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    dr_cand_i,
    sq_io_i,
    sq_pa_i,
    sq_bm_i,
    sq_data_i,
    sq_va_i,
    sq_size_i,
    dr_valid_o,
    dr_ready_i,
    dr_hart_o,
    dr_sq_idx_o,
    dr_paddr_o,
    dr_mask_o,
    dr_data_o,
    dr_done_valid_i,
    dr_done_sq_idx_i,
    io_wr_req_valid_o,
    io_wr_req_ready_i,
    io_wr_req_hart_o,
    io_wr_req_addr_o,
    io_wr_req_size_o,
    io_wr_req_data_o,
    io_wr_req_strb_o,
    io_wr_rsp_valid_i,
    io_wr_rsp_hart_i,
    dr_sent_o,
    dr_free_o,
    io_out_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NH = NUM_HARTS;
  localparam N = SQ_N;
  localparam IOC_W = 4;

  input wire clk_i;
  input wire rst_ni;

  // Oldest unsent committed store of each hart, and SQ payload
  input wire [NH*N-1:0] dr_cand_i;
  input wire [N-1:0] sq_io_i;
  input wire [N*GRAN_W-1:0] sq_pa_i;
  input wire [N*BYTES_W-1:0] sq_bm_i;
  input wire [N*XLEN-1:0] sq_data_i;
  input wire [N*XLEN-1:0] sq_va_i;
  input wire [N*SIZE_W-1:0] sq_size_i;

  // Drain port of jc_dc
  output wire dr_valid_o;
  input wire dr_ready_i;
  output wire [HART_W-1:0] dr_hart_o;
  output wire [SQ_IDX_W-1:0] dr_sq_idx_o;
  output wire [PADDR_W-1:0] dr_paddr_o;
  output wire [BYTES_W-1:0] dr_mask_o;
  output wire [XLEN-1:0] dr_data_o;
  input wire dr_done_valid_i;
  input wire [SQ_IDX_W-1:0] dr_done_sq_idx_i;

  // I/O write channel
  output wire io_wr_req_valid_o;
  input wire io_wr_req_ready_i;
  output wire [HART_W-1:0] io_wr_req_hart_o;
  output wire [PADDR_W-1:0] io_wr_req_addr_o;
  output wire [SIZE_W-1:0] io_wr_req_size_o;
  output wire [XLEN-1:0] io_wr_req_data_o;
  output wire [BYTES_W-1:0] io_wr_req_strb_o;
  input wire io_wr_rsp_valid_i;
  input wire [HART_W-1:0] io_wr_rsp_hart_i;

  // SQ updates and I/O writes in flight per hart
  output reg [N-1:0] dr_sent_o;
  output reg [N-1:0] dr_free_o;
  output wire [NH-1:0] io_out_o;

  // Reads by a store index see 32 entries; the eight past the SQ read as zero
  wire [32*(GRAN_W)-1:0] sq_pa_i_pad = {{(8 * (GRAN_W)) {1'b0}}, sq_pa_i};
  wire [32*(BYTES_W)-1:0] sq_bm_i_pad = {{(8 * (BYTES_W)) {1'b0}}, sq_bm_i};
  wire [32*(XLEN)-1:0] sq_data_i_pad = {{(8 * (XLEN)) {1'b0}}, sq_data_i};
  wire [32*(XLEN)-1:0] sq_va_i_pad = {{(8 * (XLEN)) {1'b0}}, sq_va_i};
  wire [32*(SIZE_W)-1:0] sq_size_i_pad = {{(8 * (SIZE_W)) {1'b0}}, sq_size_i};

  reg prio_q;
  reg [NH*IOC_W-1:0] ioc_q;

  // Candidate of each hart for each channel
  reg [NH-1:0] c_found;
  reg [NH-1:0] c_io;
  reg [NH*SQ_IDX_W-1:0] c_idx;
  integer h;
  integer e;
  always @* begin
    c_found = {NH{1'b0}};
    c_io = {NH{1'b0}};
    c_idx = {NH * SQ_IDX_W{1'b0}};
    for (h = 0; h < NH; h = h + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        if (dr_cand_i[h*N+e]) begin
          c_found[h] = 1'b1;
          c_io[h] = sq_io_i[e];
          c_idx[h*SQ_IDX_W+:SQ_IDX_W] = e[SQ_IDX_W-1:0];
        end
      end
    end
  end

  // One store a cycle on each channel, alternating between the harts
  reg d_found;
  reg i_found;
  reg [HART_W-1:0] d_hart;
  reg [HART_W-1:0] i_hart;
  integer pass;
  always @* begin
    d_found = 1'b0;
    i_found = 1'b0;
    d_hart  = {HART_W{1'b0}};
    i_hart  = {HART_W{1'b0}};
    for (pass = 0; pass < 2; pass = pass + 1) begin
      for (h = 0; h < NH; h = h + 1) begin
        if (((h[0] == prio_q) == (pass == 0)) && c_found[h]) begin
          if (!c_io[h] && !d_found) begin
            d_found = 1'b1;
            d_hart  = h[HART_W-1:0];
          end
          if (c_io[h] && !i_found && (ioc_q[h*IOC_W+:IOC_W] != 4'd8)) begin
            i_found = 1'b1;
            i_hart  = h[HART_W-1:0];
          end
        end
      end
    end
  end

  wire [MAX_HARTS*SQ_IDX_W-1:0] c_idx_all = {{(MAX_HARTS - NUM_HARTS) * SQ_IDX_W{1'b0}}, c_idx};
  wire [SQ_IDX_W-1:0] d_idx = c_idx_all[d_hart*SQ_IDX_W+:SQ_IDX_W];
  wire [SQ_IDX_W-1:0] i_idx = c_idx_all[i_hart*SQ_IDX_W+:SQ_IDX_W];

  assign dr_valid_o = d_found;
  assign dr_hart_o = d_hart;
  assign dr_sq_idx_o = d_idx;
  assign dr_paddr_o = {sq_pa_i_pad[d_idx*GRAN_W+:GRAN_W], 3'b000};
  assign dr_mask_o = sq_bm_i_pad[d_idx*BYTES_W+:BYTES_W];
  assign dr_data_o = sq_data_i_pad[d_idx*XLEN+:XLEN];

  assign io_wr_req_valid_o = i_found;
  assign io_wr_req_hart_o = i_hart;
  assign io_wr_req_addr_o = {sq_pa_i_pad[i_idx*GRAN_W+:GRAN_W], sq_va_i_pad[i_idx*XLEN+:3]};
  assign io_wr_req_size_o = sq_size_i_pad[i_idx*SIZE_W+:SIZE_W];
  assign io_wr_req_data_o = sq_data_i_pad[i_idx*XLEN+:XLEN];
  assign io_wr_req_strb_o = sq_bm_i_pad[i_idx*BYTES_W+:BYTES_W];

  wire d_go = d_found && dr_ready_i;
  wire i_go = i_found && io_wr_req_ready_i;

  always @* begin
    dr_sent_o = {N{1'b0}};
    dr_free_o = {N{1'b0}};
    if (d_go) begin
      dr_sent_o[d_idx] = 1'b1;
    end
    if (i_go) begin
      dr_sent_o[i_idx] = 1'b1;
      dr_free_o[i_idx] = 1'b1;
    end
    if (dr_done_valid_i) begin
      dr_free_o[dr_done_sq_idx_i] = 1'b1;
    end
  end

  // I/O writes of each hart waiting for their response
  reg [NH*IOC_W-1:0] ioc_nx;
  integer ch;
  always @* begin
    ioc_nx = ioc_q;
    for (ch = 0; ch < NH; ch = ch + 1) begin
      if (i_go && (i_hart == ch[HART_W-1:0])) begin
        ioc_nx[ch*IOC_W+:IOC_W] = ioc_nx[ch*IOC_W+:IOC_W] + 1'b1;
      end
      if (io_wr_rsp_valid_i && (io_wr_rsp_hart_i == ch[HART_W-1:0])) begin
        ioc_nx[ch*IOC_W+:IOC_W] = ioc_nx[ch*IOC_W+:IOC_W] - 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= 1'b0;
      ioc_q  <= {NH * IOC_W{1'b0}};
    end else begin
      if (NH > 1) begin
        prio_q <= !prio_q;
      end
      ioc_q <= ioc_nx;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NH; g = g + 1) begin : g_out
      assign io_out_o[g] = (ioc_q[g*IOC_W+:IOC_W] != {IOC_W{1'b0}});
    end
  endgenerate

endmodule
