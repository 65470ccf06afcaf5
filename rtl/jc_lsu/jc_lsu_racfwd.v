// Runahead cache word of a load in TG, with the writes it read too early

module jc_lsu_racfwd #(
    parameter LANES = 8
) (
    idx_i,
    valid_i,
    hart_i,
    tag_i,
    bv_i,
    binv_i,
    data_i,
    wr_valid_i,
    wr_hart_i,
    wr_pa_i,
    wr_bm_i,
    wr_inv_i,
    wr_data_i,
    valid_o,
    hart_o,
    tag_o,
    bv_o,
    binv_o,
    data_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  // Word as read in EX
  input wire [RAC_IDX_W-1:0] idx_i;
  input wire valid_i;
  input wire [HART_W-1:0] hart_i;
  input wire [RAC_TAG_W-1:0] tag_i;
  input wire [BYTES_W-1:0] bv_i;
  input wire [BYTES_W-1:0] binv_i;
  input wire [XLEN-1:0] data_i;

  // Writes that reach the array after that read, oldest lane first
  input wire [LANES-1:0] wr_valid_i;
  input wire [LANES*HART_W-1:0] wr_hart_i;
  input wire [LANES*GRAN_W-1:0] wr_pa_i;
  input wire [LANES*BYTES_W-1:0] wr_bm_i;
  input wire [LANES-1:0] wr_inv_i;
  input wire [LANES*XLEN-1:0] wr_data_i;

  // Word as the array holds it after those writes
  output reg valid_o;
  output reg [HART_W-1:0] hart_o;
  output reg [RAC_TAG_W-1:0] tag_o;
  output reg [BYTES_W-1:0] bv_o;
  output reg [BYTES_W-1:0] binv_o;
  output reg [XLEN-1:0] data_o;

  // Same update as the array's write, applied to one word
  reg [RAC_TAG_W-1:0] wt;
  reg [HART_W-1:0] wh;
  reg [BYTES_W-1:0] wm;
  reg same;
  integer l;
  integer b;
  always @* begin
    valid_o = valid_i;
    hart_o = hart_i;
    tag_o = tag_i;
    bv_o = bv_i;
    binv_o = binv_i;
    data_o = data_i;
    same = 1'b0;
    for (l = 0; l < LANES; l = l + 1) begin
      wt = wr_pa_i[l*GRAN_W+RAC_IDX_W+:RAC_TAG_W];
      wh = wr_hart_i[l*HART_W+:HART_W];
      wm = wr_bm_i[l*BYTES_W+:BYTES_W];
      if (wr_valid_i[l] && (wr_pa_i[l*GRAN_W+:RAC_IDX_W] == idx_i)) begin
        same = valid_o && (hart_o == wh) && (tag_o == wt);
        if (!same) begin
          bv_o   = {BYTES_W{1'b0}};
          binv_o = {BYTES_W{1'b0}};
        end
        valid_o = 1'b1;
        hart_o = wh;
        tag_o = wt;
        bv_o = bv_o | wm;
        for (b = 0; b < BYTES_W; b = b + 1) begin
          if (wm[b]) begin
            binv_o[b] = wr_inv_i[l];
            data_o[b*8+:8] = wr_data_i[l*XLEN+b*8+:8];
          end
        end
      end
    end
  end

endmodule
