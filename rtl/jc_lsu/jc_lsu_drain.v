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
    dr_stage_o,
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
  input wire [NH-1:0] dr_ready_i;
  output wire [HART_W-1:0] dr_hart_o;
  output wire [SQ_IDX_W-1:0] dr_sq_idx_o;
  output wire [GRAN_W-1:0] dr_paddr_o;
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

  // Staged stores, SQ updates and I/O writes in flight per hart
  output reg [N-1:0] dr_stage_o;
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

  // Output stages: one per hart for jc_dc, one for I/O writes, each held until accepted
  reg [NH-1:0] dq_v_q;
  reg [NH*SQ_IDX_W-1:0] dq_idx_q;
  reg [NH*GRAN_W-1:0] dq_pa_q;
  reg [NH*BYTES_W-1:0] dq_bm_q;
  reg [NH*XLEN-1:0] dq_data_q;
  reg iq_v_q;
  reg [HART_W-1:0] iq_hart_q;
  reg [SQ_IDX_W-1:0] iq_idx_q;
  reg [PADDR_W-1:0] iq_addr_q;
  reg [SIZE_W-1:0] iq_size_q;
  reg [BYTES_W-1:0] iq_bm_q;
  reg [XLEN-1:0] iq_data_q;

  // Present a staged store whose hart jc_dc takes, the harts alternating when both can go
  reg [MAX_HARTS-1:0] d_ready;
  reg [MAX_HARTS-1:0] d_staged;
  reg [NH-1:0] d_go;
  reg [HART_W-1:0] d_port;
  integer port_h;
  always @* begin
    d_ready  = {MAX_HARTS{1'b0}};
    d_staged = {MAX_HARTS{1'b0}};
    for (port_h = 0; port_h < NH; port_h = port_h + 1) begin
      d_ready[port_h]  = dq_v_q[port_h] && dr_ready_i[port_h];
      d_staged[port_h] = dq_v_q[port_h];
    end
    if (d_ready[0] && d_ready[1]) begin
      d_port = prio_q;
    end else if (d_ready[0] || d_ready[1]) begin
      d_port = d_ready[1];
    end else begin
      d_port = d_staged[1] && (!d_staged[0] || prio_q);
    end
    for (port_h = 0; port_h < NH; port_h = port_h + 1) begin
      d_go[port_h] = d_ready[port_h] && (d_port == port_h[HART_W-1:0]);
    end
  end

  wire [NH-1:0] d_free = ~dq_v_q | d_go;
  wire i_go = iq_v_q && io_wr_req_ready_i;
  wire i_free = !iq_v_q || io_wr_req_ready_i;

  // Index of a one-hot candidate vector
  function [SQ_IDX_W-1:0] index_of;
    input [N-1:0] v;
    integer b;
    begin
      index_of = {SQ_IDX_W{1'b0}};
      for (b = 0; b < N; b = b + 1) begin
        if (v[b]) begin
          index_of = index_of | b[SQ_IDX_W-1:0];
        end
      end
    end
  endfunction

  // Candidate of each hart; a hart whose staged store stays staged waits, to keep its order
  reg [NH-1:0] c_found;
  reg [NH-1:0] c_io;
  reg [NH*SQ_IDX_W-1:0] c_idx;
  reg [NH-1:0] busy;
  reg [NH-1:0] io_room;
  reg [NH-1:0] d_load;
  integer h;
  always @* begin
    for (h = 0; h < NH; h = h + 1) begin
      c_found[h] = (dr_cand_i[h*N+:N] != {N{1'b0}});
      c_io[h] = ((dr_cand_i[h*N+:N] & sq_io_i) != {N{1'b0}});
      c_idx[h*SQ_IDX_W+:SQ_IDX_W] = index_of(dr_cand_i[h*N+:N]);
      busy[h] = (dq_v_q[h] && !d_go[h]) ||
          (iq_v_q && !io_wr_req_ready_i && (iq_hart_q == h[HART_W-1:0]));
      d_load[h] = c_found[h] && !c_io[h] && !busy[h] && d_free[h];
      io_room[h] = ({1'b0, ioc_q[h*IOC_W+:IOC_W]} +
                    ((iq_v_q && (iq_hart_q == h[HART_W-1:0])) ? 5'd1 : 5'd0)) < 5'd8;
    end
  end

  // One I/O write a cycle, alternating between the harts
  reg i_found;
  reg [HART_W-1:0] i_hart;
  integer pass;
  always @* begin
    i_found = 1'b0;
    i_hart  = {HART_W{1'b0}};
    for (pass = 0; pass < 2; pass = pass + 1) begin
      for (h = 0; h < NH; h = h + 1) begin
        if (((h[0] == prio_q) == (pass == 0)) && c_found[h] && !busy[h]) begin
          if (c_io[h] && !i_found && i_free && io_room[h]) begin
            i_found = 1'b1;
            i_hart  = h[HART_W-1:0];
          end
        end
      end
    end
  end

  wire [MAX_HARTS*SQ_IDX_W-1:0] c_idx_all = {{(MAX_HARTS - NUM_HARTS) * SQ_IDX_W{1'b0}}, c_idx};
  wire [SQ_IDX_W-1:0] i_idx = c_idx_all[i_hart*SQ_IDX_W+:SQ_IDX_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dq_v_q <= {NH{1'b0}};
      iq_v_q <= 1'b0;
    end else begin
      dq_v_q <= (dq_v_q & ~d_free) | d_load;
      if (i_free) begin
        iq_v_q <= i_found;
      end
    end
  end

  // Load each hart's stage from its oldest cached store
  genvar g;
  generate
    for (g = 0; g < NH; g = g + 1) begin : g_stage
      wire [SQ_IDX_W-1:0] d_idx = c_idx[g*SQ_IDX_W+:SQ_IDX_W];

      always @(posedge clk_i) begin
        if (d_load[g]) begin
          dq_idx_q[g*SQ_IDX_W+:SQ_IDX_W] <= d_idx;
          dq_pa_q[g*GRAN_W+:GRAN_W] <= sq_pa_i_pad[d_idx*GRAN_W+:GRAN_W];
          dq_bm_q[g*BYTES_W+:BYTES_W] <= sq_bm_i_pad[d_idx*BYTES_W+:BYTES_W];
          dq_data_q[g*XLEN+:XLEN] <= sq_data_i_pad[d_idx*XLEN+:XLEN];
        end
      end
    end
  endgenerate

  always @(posedge clk_i) begin
    if (i_free && i_found) begin
      iq_hart_q <= i_hart;
      iq_idx_q  <= i_idx;
      iq_addr_q <= {sq_pa_i_pad[i_idx*GRAN_W+:GRAN_W], sq_va_i_pad[i_idx*XLEN+:3]};
      iq_size_q <= sq_size_i_pad[i_idx*SIZE_W+:SIZE_W];
      iq_bm_q   <= sq_bm_i_pad[i_idx*BYTES_W+:BYTES_W];
      iq_data_q <= sq_data_i_pad[i_idx*XLEN+:XLEN];
    end
  end

  assign dr_valid_o = |dq_v_q;
  assign dr_hart_o = d_port;
  assign dr_sq_idx_o = dq_idx_q[d_port*SQ_IDX_W+:SQ_IDX_W];
  assign dr_paddr_o = dq_pa_q[d_port*GRAN_W+:GRAN_W];
  assign dr_mask_o = dq_bm_q[d_port*BYTES_W+:BYTES_W];
  assign dr_data_o = dq_data_q[d_port*XLEN+:XLEN];

  assign io_wr_req_valid_o = iq_v_q;
  assign io_wr_req_hart_o = iq_hart_q;
  assign io_wr_req_addr_o = iq_addr_q;
  assign io_wr_req_size_o = iq_size_q;
  assign io_wr_req_data_o = iq_data_q;
  assign io_wr_req_strb_o = iq_bm_q;

  // Staged entries leave the candidate search; handed-over ones are sent
  always @* begin
    dr_stage_o = {N{1'b0}};
    dr_sent_o = {N{1'b0}};
    dr_free_o = {N{1'b0}};
    for (h = 0; h < NH; h = h + 1) begin
      if (dq_v_q[h]) begin
        dr_stage_o[dq_idx_q[h*SQ_IDX_W+:SQ_IDX_W]] = 1'b1;
      end
    end
    if (iq_v_q) begin
      dr_stage_o[iq_idx_q] = 1'b1;
    end
    if (|d_go) begin
      dr_sent_o[dr_sq_idx_o] = 1'b1;
    end
    if (i_go) begin
      dr_sent_o[iq_idx_q] = 1'b1;
      dr_free_o[iq_idx_q] = 1'b1;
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
      if (i_go && (iq_hart_q == ch[HART_W-1:0])) begin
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

  generate
    for (g = 0; g < NH; g = g + 1) begin : g_out
      assign io_out_o[g] = (ioc_q[g*IOC_W+:IOC_W] != {IOC_W{1'b0}});
    end
  endgenerate

endmodule
