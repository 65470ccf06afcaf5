// Wakeup of one source operand

module jc_iq_src #(
    parameter NB = 14
) (
    tag_i,
    fp_i,
    ready_i,
    inv_i,
    spec_i,
    cancel_i,
    bc_valid_i,
    bc_fp_i,
    bc_preg_i,
    bc_inv_i,
    bc_dcur_i,
    bc_dnext_i,
    ready_o,
    inv_o,
    dcur_o,
    dnext_o,
    ready_nx_o,
    inv_nx_o,
    spec_nx_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_iq_defs.vh"

  // Source and its state
  input wire [PREG_W-1:0] tag_i;
  input wire fp_i;
  input wire ready_i;
  input wire inv_i;
  input wire [IQ_DEP_W-1:0] spec_i;
  input wire [IQ_DEP_W-1:0] cancel_i;

  // Broadcast bus
  input wire [NB-1:0] bc_valid_i;
  input wire [NB-1:0] bc_fp_i;
  input wire [NB*PREG_W-1:0] bc_preg_i;
  input wire [NB-1:0] bc_inv_i;
  input wire [NB*IQ_DEP_W-1:0] bc_dcur_i;
  input wire [NB*IQ_DEP_W-1:0] bc_dnext_i;

  // State seen by select in this cycle
  output wire ready_o;
  output wire inv_o;
  output wire [IQ_DEP_W-1:0] dcur_o;
  output wire [IQ_DEP_W-1:0] dnext_o;

  // State for the next cycle
  output wire ready_nx_o;
  output wire inv_nx_o;
  output wire [IQ_DEP_W-1:0] spec_nx_o;

  // Compare with every broadcast
  reg [NB-1:0] iq_match;
  reg [NB-1:0] iq_ok;
  reg iq_hit;
  reg iq_hit_inv;
  reg iq_ok_any;
  reg iq_ok_inv;
  reg [IQ_DEP_W-1:0] iq_hit_cur;
  reg [IQ_DEP_W-1:0] iq_hit_next;
  reg [IQ_DEP_W-1:0] iq_ok_next;
  integer b;

  always @* begin
    iq_hit = 1'b0;
    iq_hit_inv = 1'b0;
    iq_ok_any = 1'b0;
    iq_ok_inv = 1'b0;
    iq_hit_cur = {IQ_DEP_W{1'b0}};
    iq_hit_next = {IQ_DEP_W{1'b0}};
    iq_ok_next = {IQ_DEP_W{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      iq_match[b] = bc_valid_i[b] && (bc_fp_i[b] == fp_i) &&
          (bc_preg_i[b*PREG_W+:PREG_W] == tag_i);
      iq_ok[b] = iq_match[b] && ((bc_dcur_i[b*IQ_DEP_W+:IQ_DEP_W] & cancel_i) == {IQ_DEP_W{1'b0}});
      iq_hit = iq_hit | iq_match[b];
      iq_hit_inv = iq_hit_inv | (iq_match[b] & bc_inv_i[b]);
      iq_ok_any = iq_ok_any | iq_ok[b];
      iq_ok_inv = iq_ok_inv | (iq_ok[b] & bc_inv_i[b]);
      iq_hit_cur = iq_hit_cur | ({IQ_DEP_W{iq_match[b]}} & bc_dcur_i[b*IQ_DEP_W+:IQ_DEP_W]);
      iq_hit_next = iq_hit_next | ({IQ_DEP_W{iq_match[b]}} & bc_dnext_i[b*IQ_DEP_W+:IQ_DEP_W]);
      iq_ok_next = iq_ok_next | ({IQ_DEP_W{iq_ok[b]}} & bc_dnext_i[b*IQ_DEP_W+:IQ_DEP_W]);
    end
  end

  // A ready source ignores the bus and keeps its state until a cancel
  assign ready_o = ready_i || iq_hit;
  assign inv_o = ready_i ? inv_i : iq_hit_inv;
  assign dcur_o = ready_i ? spec_i : iq_hit_cur;
  assign dnext_o = ready_i ? {IQ_DEP_W{1'b0}} : iq_hit_next;

  // Drop readiness that rested on a cancelled load
  wire iq_keep = ready_i && ((spec_i & cancel_i) == {IQ_DEP_W{1'b0}});
  wire iq_take = !ready_i && iq_ok_any;

  assign ready_nx_o = iq_keep || iq_take;
  assign inv_nx_o = iq_keep ? inv_i : (iq_take && iq_ok_inv);
  assign spec_nx_o = iq_take ? iq_ok_next : {IQ_DEP_W{1'b0}};

endmodule
