// Commit of queue entries

module jc_lsu_cm #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    cm_valid_i,
    cm_hart_i,
    cm_ra_i,
    cm_lq_i,
    cm_lq_idx_i,
    cm_sq_i,
    cm_sq_idx_i,
    sq_v_i,
    sq_av_i,
    sq_dv_i,
    sq_atom_i,
    sq_io_i,
    sq_pa_i,
    sq_bm_i,
    sq_data_i,
    lq_free_o,
    sq_commit_o,
    sq_free_o,
    rw_valid_o,
    rw_hart_o,
    rw_pa_o,
    rw_bm_o,
    rw_inv_o,
    rw_data_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam CW = COMMIT_W;

  input wire clk_i;
  input wire rst_ni;

  // Commit lanes of jc_rob
  input wire [CW-1:0] cm_valid_i;
  input wire [CW*HART_W-1:0] cm_hart_i;
  input wire [CW-1:0] cm_ra_i;
  input wire [CW-1:0] cm_lq_i;
  input wire [CW*LQ_IDX_W-1:0] cm_lq_idx_i;
  input wire [CW-1:0] cm_sq_i;
  input wire [CW*SQ_IDX_W-1:0] cm_sq_idx_i;

  // SQ fields of the committing stores
  input wire [SQ_N-1:0] sq_v_i;
  input wire [SQ_N-1:0] sq_av_i;
  input wire [SQ_N-1:0] sq_dv_i;
  input wire [SQ_N-1:0] sq_atom_i;
  input wire [SQ_N-1:0] sq_io_i;
  input wire [SQ_N*GRAN_W-1:0] sq_pa_i;
  input wire [SQ_N*BYTES_W-1:0] sq_bm_i;
  input wire [SQ_N*XLEN-1:0] sq_data_i;

  // Entries freed or committed
  output reg [LQ_N-1:0] lq_free_o;
  output reg [SQ_N-1:0] sq_commit_o;
  output reg [SQ_N-1:0] sq_free_o;

  // Pseudo-retired stores for the runahead cache, one cycle later
  output reg [CW-1:0] rw_valid_o;
  output reg [CW*HART_W-1:0] rw_hart_o;
  output reg [CW*GRAN_W-1:0] rw_pa_o;
  output reg [CW*BYTES_W-1:0] rw_bm_o;
  output reg [CW-1:0] rw_inv_o;
  output reg [CW*XLEN-1:0] rw_data_o;

  // Reads by a store index see 32 entries; the eight past the SQ read as zero
  wire [32*(1)-1:0] sq_v_pad = {{(8 * (1)) {1'b0}}, sq_v_i};
  wire [32*(1)-1:0] sq_av_pad = {{(8 * (1)) {1'b0}}, sq_av_i};
  wire [32*(1)-1:0] sq_dv_pad = {{(8 * (1)) {1'b0}}, sq_dv_i};
  wire [32*(1)-1:0] sq_atom_pad = {{(8 * (1)) {1'b0}}, sq_atom_i};
  wire [32*(1)-1:0] sq_io_pad = {{(8 * (1)) {1'b0}}, sq_io_i};
  wire [32*(GRAN_W)-1:0] sq_pa_pad = {{(8 * (GRAN_W)) {1'b0}}, sq_pa_i};
  wire [32*(BYTES_W)-1:0] sq_bm_pad = {{(8 * (BYTES_W)) {1'b0}}, sq_bm_i};
  wire [32*(XLEN)-1:0] sq_data_pad = {{(8 * (XLEN)) {1'b0}}, sq_data_i};

  // Free loads at commit; mark stores committed; free atomics and pseudo-retired stores
  reg [CW-1:0] rw_valid;
  reg [CW*GRAN_W-1:0] rw_pa;
  reg [CW*BYTES_W-1:0] rw_bm;
  reg [CW-1:0] rw_inv;
  reg [CW*XLEN-1:0] rw_data;
  reg [SQ_IDX_W-1:0] ci;
  integer w;
  always @* begin
    lq_free_o   = {LQ_N{1'b0}};
    sq_commit_o = {SQ_N{1'b0}};
    sq_free_o   = {SQ_N{1'b0}};
    for (w = 0; w < CW; w = w + 1) begin
      ci = cm_sq_idx_i[w*SQ_IDX_W+:SQ_IDX_W];
      rw_valid[w] = cm_valid_i[w] && cm_sq_i[w] && cm_ra_i[w] && sq_v_pad[ci] && sq_av_pad[ci] &&
          !sq_atom_pad[ci] && !sq_io_pad[ci];
      rw_pa[w*GRAN_W+:GRAN_W] = sq_pa_pad[ci*GRAN_W+:GRAN_W];
      rw_bm[w*BYTES_W+:BYTES_W] = sq_bm_pad[ci*BYTES_W+:BYTES_W];
      rw_inv[w] = !sq_dv_pad[ci];
      rw_data[w*XLEN+:XLEN] = sq_data_pad[ci*XLEN+:XLEN];
      if (cm_valid_i[w] && cm_lq_i[w]) begin
        lq_free_o[cm_lq_idx_i[w*LQ_IDX_W+:LQ_IDX_W]] = 1'b1;
      end
      if (cm_valid_i[w] && cm_sq_i[w]) begin
        if (cm_ra_i[w] || sq_atom_pad[ci]) begin
          sq_free_o[ci] = 1'b1;
        end else begin
          sq_commit_o[ci] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rw_valid_o <= {CW{1'b0}};
    end else begin
      rw_valid_o <= rw_valid;
    end
  end

  always @(posedge clk_i) begin
    rw_hart_o <= cm_hart_i;
    rw_pa_o   <= rw_pa;
    rw_bm_o   <= rw_bm;
    rw_inv_o  <= rw_inv;
    rw_data_o <= rw_data;
  end

endmodule
