// Runahead cache: 64 words of 8 bytes with a valid and an INV bit per byte

module jc_lsu_rac #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    rd_idx_i,
    rd_valid_o,
    rd_hart_o,
    rd_bv_o,
    rd_binv_o,
    rd_data_o,
    rd_tag_o,
    wr_valid_i,
    wr_hart_i,
    wr_pa_i,
    wr_bm_i,
    wr_inv_i,
    wr_data_i,
    clear_i
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NH = NUM_HARTS;
  localparam P = LSU_PIPES;
  localparam WL = COMMIT_W;

  input wire clk_i;
  input wire rst_ni;

  // Word reads of the pipes in EX
  input wire [P*RAC_IDX_W-1:0] rd_idx_i;
  output reg [P-1:0] rd_valid_o;
  output reg [P*HART_W-1:0] rd_hart_o;
  output reg [P*BYTES_W-1:0] rd_bv_o;
  output reg [P*BYTES_W-1:0] rd_binv_o;
  output reg [P*XLEN-1:0] rd_data_o;
  output reg [P*RAC_TAG_W-1:0] rd_tag_o;

  // Stores at pseudo-retirement, in program order by lane
  input wire [WL-1:0] wr_valid_i;
  input wire [WL*HART_W-1:0] wr_hart_i;
  input wire [WL*GRAN_W-1:0] wr_pa_i;
  input wire [WL*BYTES_W-1:0] wr_bm_i;
  input wire [WL-1:0] wr_inv_i;
  input wire [WL*XLEN-1:0] wr_data_i;

  // Clear the words of a hart at runahead exit
  input wire [NH-1:0] clear_i;

  // Per-hart inputs padded to the largest hart count, so that a hart selects in range
  wire [MAX_HARTS*(1)-1:0] clear_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, clear_i};

  reg [RAC_N-1:0] rac_v_q;
  reg [RAC_N*HART_W-1:0] rac_hart_q;
  reg [RAC_N*RAC_TAG_W-1:0] rac_tag_q;
  reg [RAC_N*BYTES_W-1:0] rac_bv_q;
  reg [RAC_N*BYTES_W-1:0] rac_binv_q;
  reg [RAC_N*XLEN-1:0] rac_data_q;

  // Reads
  reg [RAC_IDX_W-1:0] ri;
  integer p;
  always @* begin
    for (p = 0; p < P; p = p + 1) begin
      ri = rd_idx_i[p*RAC_IDX_W+:RAC_IDX_W];
      rd_valid_o[p] = rac_v_q[ri];
      rd_hart_o[p*HART_W+:HART_W] = rac_hart_q[ri*HART_W+:HART_W];
      rd_bv_o[p*BYTES_W+:BYTES_W] = rac_bv_q[ri*BYTES_W+:BYTES_W];
      rd_binv_o[p*BYTES_W+:BYTES_W] = rac_binv_q[ri*BYTES_W+:BYTES_W];
      rd_data_o[p*XLEN+:XLEN] = rac_data_q[ri*XLEN+:XLEN];
      rd_tag_o[p*RAC_TAG_W+:RAC_TAG_W] = rac_tag_q[ri*RAC_TAG_W+:RAC_TAG_W];
    end
  end

  // Writes, lane by lane; a word of another address or hart is replaced
  reg [RAC_N-1:0] v_nx;
  reg [RAC_N*HART_W-1:0] hart_nx;
  reg [RAC_N*RAC_TAG_W-1:0] tag_nx;
  reg [RAC_N*BYTES_W-1:0] bv_nx;
  reg [RAC_N*BYTES_W-1:0] binv_nx;
  reg [RAC_N*XLEN-1:0] data_nx;
  reg [RAC_IDX_W-1:0] wi;
  reg [RAC_TAG_W-1:0] wt;
  reg [HART_W-1:0] wh;
  reg [BYTES_W-1:0] wm;
  reg same;
  integer l;
  integer b;
  integer e;
  always @* begin
    v_nx = rac_v_q;
    hart_nx = rac_hart_q;
    tag_nx = rac_tag_q;
    bv_nx = rac_bv_q;
    binv_nx = rac_binv_q;
    data_nx = rac_data_q;
    same = 1'b0;
    for (l = 0; l < WL; l = l + 1) begin
      wi = wr_pa_i[l*GRAN_W+:RAC_IDX_W];
      wt = wr_pa_i[l*GRAN_W+RAC_IDX_W+:RAC_TAG_W];
      wh = wr_hart_i[l*HART_W+:HART_W];
      wm = wr_bm_i[l*BYTES_W+:BYTES_W];
      if (wr_valid_i[l]) begin
        same = v_nx[wi] && (hart_nx[wi*HART_W+:HART_W] == wh) && (tag_nx[wi*RAC_TAG_W+:RAC_TAG_W] == wt);
        if (!same) begin
          bv_nx[wi*BYTES_W+:BYTES_W]   = {BYTES_W{1'b0}};
          binv_nx[wi*BYTES_W+:BYTES_W] = {BYTES_W{1'b0}};
        end
        v_nx[wi] = 1'b1;
        hart_nx[wi*HART_W+:HART_W] = wh;
        tag_nx[wi*RAC_TAG_W+:RAC_TAG_W] = wt;
        bv_nx[wi*BYTES_W+:BYTES_W] = bv_nx[wi*BYTES_W+:BYTES_W] | wm;
        for (b = 0; b < BYTES_W; b = b + 1) begin
          if (wm[b]) begin
            binv_nx[wi*BYTES_W+b] = wr_inv_i[l];
            data_nx[(wi*BYTES_W+b)*8+:8] = wr_data_i[l*XLEN+b*8+:8];
          end
        end
      end
    end
    for (e = 0; e < RAC_N; e = e + 1) begin
      if (clear_i_all[hart_nx[e*HART_W+:HART_W]]) begin
        v_nx[e] = 1'b0;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rac_v_q <= {RAC_N{1'b0}};
    end else begin
      rac_v_q <= v_nx;
    end
  end

  always @(posedge clk_i) begin
    rac_hart_q <= hart_nx;
    rac_tag_q  <= tag_nx;
    rac_bv_q   <= bv_nx;
    rac_binv_q <= binv_nx;
    rac_data_q <= data_nx;
  end

endmodule
