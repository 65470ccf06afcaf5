// Issue port pipeline from select through register read to EX

module jc_iq_port #(
    parameter NS = 2,
    parameter PW = 8,
    parameter BC = 1
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    cancel_i,
    gnt_i,
    g_hart_i,
    g_rob_id_i,
    g_mask_i,
    g_pdst_i,
    g_rd_we_i,
    g_rd_fp_i,
    g_kind_i,
    g_pay_i,
    g_tag_i,
    g_sfp_i,
    g_inv_i,
    g_dcur_i,
    g_dnext_i,
    g_kill_i,
    g_bc_i,
    rr_tag_o,
    ex_valid_o,
    ex_hart_o,
    ex_rob_id_o,
    ex_mask_o,
    ex_pdst_o,
    ex_rd_we_o,
    ex_rd_fp_o,
    ex_kind_o,
    ex_pay_o,
    ex_sfp_o,
    ex_inv_o,
    bc_valid_o,
    bc_fp_o,
    bc_preg_o,
    bc_inv_o,
    bc_dcur_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_iq_defs.vh"

  localparam KW = IQ_KIND_W;
  localparam DW = IQ_DEP_W;

  input wire clk_i;
  input wire rst_ni;

  // Kills and load cancels
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire [DW-1:0] cancel_i;

  // Grant of this port (IS)
  input wire gnt_i;
  input wire [HART_W-1:0] g_hart_i;
  input wire [ROB_ID_W-1:0] g_rob_id_i;
  input wire [BR_MASK_W-1:0] g_mask_i;
  input wire [PREG_W-1:0] g_pdst_i;
  input wire g_rd_we_i;
  input wire g_rd_fp_i;
  input wire [KW-1:0] g_kind_i;
  input wire [PW-1:0] g_pay_i;
  input wire [NS*PREG_W-1:0] g_tag_i;
  input wire [NS-1:0] g_sfp_i;
  input wire g_inv_i;
  input wire [DW-1:0] g_dcur_i;
  input wire [DW-1:0] g_dnext_i;
  input wire g_kill_i;
  input wire g_bc_i;

  // Register read (RR)
  output reg [NS*PREG_W-1:0] rr_tag_o;

  reg iq_valid_rr;

  // Operation in EX
  output reg ex_valid_o;
  output reg [HART_W-1:0] ex_hart_o;
  output reg [ROB_ID_W-1:0] ex_rob_id_o;
  output reg [BR_MASK_W-1:0] ex_mask_o;
  output reg [PREG_W-1:0] ex_pdst_o;
  output reg ex_rd_we_o;
  output reg ex_rd_fp_o;
  output reg [KW-1:0] ex_kind_o;
  output reg [PW-1:0] ex_pay_o;
  output reg [NS-1:0] ex_sfp_o;
  output reg ex_inv_o;

  // Wakeup of the dependents of a single-cycle or INV operation, one cycle after the grant
  output wire bc_valid_o;
  output wire bc_fp_o;
  output wire [PREG_W-1:0] bc_preg_o;
  output wire bc_inv_o;
  output wire [DW-1:0] bc_dcur_o;

  // A grant whose speculative source was cancelled this cycle goes no further
  wire iq_squash = (g_dcur_i & cancel_i) != {DW{1'b0}};
  wire iq_rr_load = gnt_i && !iq_squash && !g_kill_i;

  // RR stage
  reg [HART_W-1:0] iq_hart_rr;
  reg [ROB_ID_W-1:0] iq_rob_rr;
  reg [BR_MASK_W-1:0] iq_mask_rr;
  reg [PREG_W-1:0] iq_pdst_rr;
  reg iq_rd_we_rr;
  reg iq_rd_fp_rr;
  reg [KW-1:0] iq_kind_rr;
  reg [PW-1:0] iq_pay_rr;
  reg [NS-1:0] iq_sfp_rr;
  reg iq_inv_rr;
  reg [DW-1:0] iq_dnext_rr;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_valid_rr <= 1'b0;
    end else begin
      iq_valid_rr <= iq_rr_load;
    end
  end

  always @(posedge clk_i) begin
    rr_tag_o <= g_tag_i;
    iq_hart_rr <= g_hart_i;
    iq_rob_rr <= g_rob_id_i;
    iq_mask_rr <= g_mask_i;
    iq_pdst_rr <= g_pdst_i;
    iq_rd_we_rr <= g_rd_we_i;
    iq_rd_fp_rr <= g_rd_fp_i;
    iq_kind_rr <= g_kind_i;
    iq_pay_rr <= g_pay_i;
    iq_sfp_rr <= g_sfp_i;
    iq_inv_rr <= g_inv_i;
    iq_dnext_rr <= g_dnext_i;
  end

  // Grant broadcast; it carries the grant's pending load dependence
  generate
    if (BC != 0) begin : g_bc
      reg bc_valid_q;
      reg bc_fp_q;
      reg [PREG_W-1:0] bc_preg_q;
      reg bc_inv_q;
      reg [DW-1:0] bc_dcur_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bc_valid_q <= 1'b0;
        end else begin
          bc_valid_q <= iq_rr_load && g_bc_i;
        end
      end

      always @(posedge clk_i) begin
        bc_fp_q <= g_rd_fp_i;
        bc_preg_q <= g_pdst_i;
        bc_inv_q <= g_inv_i;
        bc_dcur_q <= g_dnext_i;
      end

      assign bc_valid_o = bc_valid_q;
      assign bc_fp_o = bc_fp_q;
      assign bc_preg_o = bc_preg_q;
      assign bc_inv_o = bc_inv_q;
      assign bc_dcur_o = bc_dcur_q;
    end else begin : g_no_bc
      wire bc_unused = g_bc_i;
      assign bc_valid_o = 1'b0;
      assign bc_fp_o = 1'b0;
      assign bc_preg_o = {PREG_W{1'b0}};
      assign bc_inv_o = 1'b0;
      assign bc_dcur_o = {DW{1'b0}};
    end
  endgenerate

  // Kill and cancel in RR
  wire iq_kill_rr;
  wire [BR_MASK_W-1:0] iq_mask_rr_upd;

  jc_iq_kill u_kill_rr (
      .mask_i          (iq_mask_rr),
      .hart_i          (iq_hart_rr),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .kill_o          (iq_kill_rr),
      .mask_o          (iq_mask_rr_upd)
  );

  wire iq_cancel_rr = (iq_dnext_rr & cancel_i) != {DW{1'b0}};
  wire iq_ex_load = iq_valid_rr && !iq_kill_rr && !iq_cancel_rr;

  // EX stage
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_o <= 1'b0;
    end else begin
      ex_valid_o <= iq_ex_load;
    end
  end

  always @(posedge clk_i) begin
    ex_hart_o <= iq_hart_rr;
    ex_rob_id_o <= iq_rob_rr;
    ex_mask_o <= iq_mask_rr_upd;
    ex_pdst_o <= iq_pdst_rr;
    ex_rd_we_o <= iq_rd_we_rr;
    ex_rd_fp_o <= iq_rd_fp_rr;
    ex_kind_o <= iq_kind_rr;
    ex_pay_o <= iq_pay_rr;
    ex_sfp_o <= iq_sfp_rr;
    ex_inv_o <= iq_inv_rr;
  end

endmodule
