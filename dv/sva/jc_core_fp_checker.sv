// FP work in runahead, seen inside jc_core

module jc_core_fp_checker #(
    parameter int NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    ds_hart_i,
    ds_valid_i,
    ds_uop_i,
    ra_active_i,
    ra_enter_i,
    ra_dst_valid_i,
    ra_dst_fp_i,
    fq_inv_valid_i,
    fq_inv_hart_i,
    p6_valid_i,
    p6_hart_i
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam int NH = NUM_HARTS;

  input logic clk_i;
  input logic rst_ni;
  input logic [HART_W-1:0] ds_hart_i;
  input logic [DECODE_W-1:0] ds_valid_i;
  input logic [DECODE_W*DU_W-1:0] ds_uop_i;
  input logic [NH-1:0] ra_active_i;
  input logic [NH-1:0] ra_enter_i;
  input logic [NH-1:0] ra_dst_valid_i;
  input logic [NH-1:0] ra_dst_fp_i;
  input logic fq_inv_valid_i;
  input logic [HART_W-1:0] fq_inv_hart_i;
  input logic p6_valid_i;
  input logic [HART_W-1:0] p6_hart_i;

  // FP stores dispatched by a hart in runahead
  logic fp_store_in_ra;
  always_comb begin
    fp_store_in_ra = 1'b0;
    for (int l = 0; l < DECODE_W; l++) begin
      if (ds_valid_i[l] && ra_active_i[ds_hart_i] &&
          (ds_uop_i[l*DU_W+DU_FU_LSB+:DU_FU_W] == FU_STORE) && ds_uop_i[l*DU_W+DU_RS2_FP_BIT])
        fp_store_in_ra = 1'b1;
    end
  end

  // An INV completion of the FP queue belongs to a hart in runahead
  a_fq_inv_in_ra :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fq_inv_valid_i |-> ra_active_i[fq_inv_hart_i])
  else $error("jc_core_fp_checker: FP queue INV completion of hart %0d outside runahead", fq_inv_hart_i);

  cp_ra_fp_inv :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fq_inv_valid_i);

  cp_ra_fp_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fp_store_in_ra);

  cp_ra_fp_exec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p6_valid_i && ra_active_i[p6_hart_i]);

  cp_ra_fp_load_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (ra_enter_i & ra_dst_valid_i & ra_dst_fp_i) != '0);

endmodule

bind jc_core jc_core_fp_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_core_fp_checker (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    .ds_hart_i(ren_ds_hart),
    .ds_valid_i(ren_ds_valid),
    .ds_uop_i(ren_ds_uop),
    .ra_active_i(ra_active),
    .ra_enter_i(ra_enter),
    .ra_dst_valid_i(ra_dst_valid),
    .ra_dst_fp_i(ra_dst_fp),
    .fq_inv_valid_i(iq_fq_inv_valid),
    .fq_inv_hart_i(iq_fq_inv_hart),
    .p6_valid_i(iq_p6_valid),
    .p6_hart_i(iq_p6_hart)
);
