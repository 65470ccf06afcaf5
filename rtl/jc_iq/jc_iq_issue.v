// Issue queue with its select and issue ports

module jc_iq_issue #(
    parameter NUM_HARTS = 2,
    parameter N = 20,
    parameter NW = 4,
    parameter NS = 2,
    parameter PW = 8,
    parameter NB = 14,
    parameter HEAD = 0,
    parameter SRC_FP = 0,
    parameter PORTS = 2,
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
    bc_valid_i,
    bc_fp_i,
    bc_preg_i,
    bc_inv_i,
    bc_dcur_i,
    bc_dnext_i,
    wr_valid_i,
    wr_hart_i,
    wr_rob_id_i,
    wr_mask_i,
    wr_pdst_i,
    wr_rd_we_i,
    wr_rd_fp_i,
    wr_kind_i,
    wr_pay_i,
    wr_tag_i,
    wr_sfp_i,
    wr_ready_i,
    wr_inv_i,
    wr_spec_i,
    head_valid_i,
    head_id_i,
    rdy_o,
    inv_o,
    kind_o,
    head_o,
    free_o,
    used_o,
    first_i,
    second_i,
    gnt_o,
    g_kind_o,
    g_rd_we_o,
    g_inv_o,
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
  localparam CW = IQ_CNT_W;
  localparam P = PORTS;

  input wire clk_i;
  input wire rst_ni;

  // Kills and load cancels
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire [DW-1:0] cancel_i;

  // Broadcast bus
  input wire [NB-1:0] bc_valid_i;
  input wire [NB-1:0] bc_fp_i;
  input wire [NB*PREG_W-1:0] bc_preg_i;
  input wire [NB-1:0] bc_inv_i;
  input wire [NB*DW-1:0] bc_dcur_i;
  input wire [NB*DW-1:0] bc_dnext_i;

  // Writes from dispatch
  input wire [NW-1:0] wr_valid_i;
  input wire [HART_W-1:0] wr_hart_i;
  input wire [NW*ROB_ID_W-1:0] wr_rob_id_i;
  input wire [NW*BR_MASK_W-1:0] wr_mask_i;
  input wire [NW*PREG_W-1:0] wr_pdst_i;
  input wire [NW-1:0] wr_rd_we_i;
  input wire [NW-1:0] wr_rd_fp_i;
  input wire [NW*KW-1:0] wr_kind_i;
  input wire [NW*PW-1:0] wr_pay_i;
  input wire [NW*NS*PREG_W-1:0] wr_tag_i;
  input wire [NW*NS-1:0] wr_sfp_i;
  input wire [NW*NS-1:0] wr_ready_i;
  input wire [NW*NS-1:0] wr_inv_i;
  input wire [NW*NS*DW-1:0] wr_spec_i;

  // ROB head of each hart
  input wire [NUM_HARTS-1:0] head_valid_i;
  input wire [NUM_HARTS*ROB_ID_W-1:0] head_id_i;

  // Entry state for the requests, and room
  output wire [N-1:0] rdy_o;
  output wire [N-1:0] inv_o;
  output wire [N*KW-1:0] kind_o;
  output wire [N-1:0] head_o;
  output wire [CW-1:0] free_o;
  output wire [NUM_HARTS*CW-1:0] used_o;

  // Requests of the first and second select
  input wire [N-1:0] first_i;
  input wire [N-1:0] second_i;

  // Grant of each port (IS)
  output wire [P-1:0] gnt_o;
  output wire [P*KW-1:0] g_kind_o;
  output wire [P-1:0] g_rd_we_o;
  output wire [P-1:0] g_inv_o;
  input wire [P-1:0] g_bc_i;

  // Register read (RR) and EX of each port
  output wire [P*NS*PREG_W-1:0] rr_tag_o;
  output wire [P-1:0] ex_valid_o;
  output wire [P*HART_W-1:0] ex_hart_o;
  output wire [P*ROB_ID_W-1:0] ex_rob_id_o;
  output wire [P*BR_MASK_W-1:0] ex_mask_o;
  output wire [P*PREG_W-1:0] ex_pdst_o;
  output wire [P-1:0] ex_rd_we_o;
  output wire [P-1:0] ex_rd_fp_o;
  output wire [P*KW-1:0] ex_kind_o;
  output wire [P*PW-1:0] ex_pay_o;
  output wire [P*NS-1:0] ex_sfp_o;
  output wire [P-1:0] ex_inv_o;

  // Grant broadcasts of each port
  output wire [P-1:0] bc_valid_o;
  output wire [P-1:0] bc_fp_o;
  output wire [P*PREG_W-1:0] bc_preg_o;
  output wire [P-1:0] bc_inv_o;
  output wire [P*DW-1:0] bc_dcur_o;

  // Granted entries of the two selects
  wire [HART_W-1:0] g0_hart;
  wire [ROB_ID_W-1:0] g0_rob_id;
  wire [BR_MASK_W-1:0] g0_mask;
  wire [PREG_W-1:0] g0_pdst;
  wire g0_rd_we;
  wire g0_rd_fp;
  wire [KW-1:0] g0_kind;
  wire [PW-1:0] g0_pay;
  wire [NS*PREG_W-1:0] g0_tag;
  wire [NS-1:0] g0_sfp;
  wire g0_inv;
  wire [DW-1:0] g0_dcur;
  wire [DW-1:0] g0_dnext;
  wire g0_kill;
  wire [HART_W-1:0] g1_hart;
  wire [ROB_ID_W-1:0] g1_rob_id;
  wire [BR_MASK_W-1:0] g1_mask;
  wire [PREG_W-1:0] g1_pdst;
  wire g1_rd_we;
  wire g1_rd_fp;
  wire [KW-1:0] g1_kind;
  wire [PW-1:0] g1_pay;
  wire [NS*PREG_W-1:0] g1_tag;
  wire [NS-1:0] g1_sfp;
  wire g1_inv;
  wire [DW-1:0] g1_dcur;
  wire [DW-1:0] g1_dnext;
  wire g1_kill;

  wire [N-1:0] iq_valid;
  wire [N*N-1:0] iq_older;
  wire [N-1:0] iq_gnt0;
  wire [N-1:0] iq_gnt1;

  // Entries
  jc_iq_queue #(
      .NUM_HARTS(NUM_HARTS),
      .N        (N),
      .NW       (NW),
      .NS       (NS),
      .PW       (PW),
      .NB       (NB),
      .HEAD     (HEAD),
      .SRC_FP   (SRC_FP)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .cancel_i        (cancel_i),
      .bc_valid_i      (bc_valid_i),
      .bc_fp_i         (bc_fp_i),
      .bc_preg_i       (bc_preg_i),
      .bc_inv_i        (bc_inv_i),
      .bc_dcur_i       (bc_dcur_i),
      .bc_dnext_i      (bc_dnext_i),
      .wr_valid_i      (wr_valid_i),
      .wr_hart_i       (wr_hart_i),
      .wr_rob_id_i     (wr_rob_id_i),
      .wr_mask_i       (wr_mask_i),
      .wr_pdst_i       (wr_pdst_i),
      .wr_rd_we_i      (wr_rd_we_i),
      .wr_rd_fp_i      (wr_rd_fp_i),
      .wr_kind_i       (wr_kind_i),
      .wr_pay_i        (wr_pay_i),
      .wr_tag_i        (wr_tag_i),
      .wr_sfp_i        (wr_sfp_i),
      .wr_ready_i      (wr_ready_i),
      .wr_inv_i        (wr_inv_i),
      .wr_spec_i       (wr_spec_i),
      .head_valid_i    (head_valid_i),
      .head_id_i       (head_id_i),
      .valid_o         (iq_valid),
      .rdy_o           (rdy_o),
      .inv_o           (inv_o),
      .kind_o          (kind_o),
      .head_o          (head_o),
      .older_o         (iq_older),
      .gnt0_i          (iq_gnt0),
      .gnt1_i          (iq_gnt1),
      .g0_hart_o       (g0_hart),
      .g0_rob_id_o     (g0_rob_id),
      .g0_mask_o       (g0_mask),
      .g0_pdst_o       (g0_pdst),
      .g0_rd_we_o      (g0_rd_we),
      .g0_rd_fp_o      (g0_rd_fp),
      .g0_kind_o       (g0_kind),
      .g0_pay_o        (g0_pay),
      .g0_tag_o        (g0_tag),
      .g0_sfp_o        (g0_sfp),
      .g0_inv_o        (g0_inv),
      .g0_dcur_o       (g0_dcur),
      .g0_dnext_o      (g0_dnext),
      .g0_kill_o       (g0_kill),
      .g1_hart_o       (g1_hart),
      .g1_rob_id_o     (g1_rob_id),
      .g1_mask_o       (g1_mask),
      .g1_pdst_o       (g1_pdst),
      .g1_rd_we_o      (g1_rd_we),
      .g1_rd_fp_o      (g1_rd_fp),
      .g1_kind_o       (g1_kind),
      .g1_pay_o        (g1_pay),
      .g1_tag_o        (g1_tag),
      .g1_sfp_o        (g1_sfp),
      .g1_inv_o        (g1_inv),
      .g1_dcur_o       (g1_dcur),
      .g1_dnext_o      (g1_dnext),
      .g1_kill_o       (g1_kill),
      .free_o          (free_o),
      .used_o          (used_o)
  );

  // Oldest-first select
  jc_iq_pick #(
      .N(N)
  ) u_pick (
      .older_i     (iq_older),
      .first_i     (first_i),
      .second_i    (second_i),
      .gnt_first_o (iq_gnt0),
      .gnt_second_o(iq_gnt1)
  );

  // First port
  assign gnt_o[0] = |iq_gnt0;
  assign g_kind_o[0+:KW] = g0_kind;
  assign g_rd_we_o[0] = g0_rd_we;
  assign g_inv_o[0] = g0_inv;

  jc_iq_port #(
      .NS(NS),
      .PW(PW),
      .BC(BC)
  ) u_port0 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .cancel_i        (cancel_i),
      .gnt_i           (gnt_o[0]),
      .g_hart_i        (g0_hart),
      .g_rob_id_i      (g0_rob_id),
      .g_mask_i        (g0_mask),
      .g_pdst_i        (g0_pdst),
      .g_rd_we_i       (g0_rd_we),
      .g_rd_fp_i       (g0_rd_fp),
      .g_kind_i        (g0_kind),
      .g_pay_i         (g0_pay),
      .g_tag_i         (g0_tag),
      .g_sfp_i         (g0_sfp),
      .g_inv_i         (g0_inv),
      .g_dcur_i        (g0_dcur),
      .g_dnext_i       (g0_dnext),
      .g_kill_i        (g0_kill),
      .g_bc_i          (g_bc_i[0]),
      .rr_tag_o        (rr_tag_o[0+:NS*PREG_W]),
      .ex_valid_o      (ex_valid_o[0]),
      .ex_hart_o       (ex_hart_o[0+:HART_W]),
      .ex_rob_id_o     (ex_rob_id_o[0+:ROB_ID_W]),
      .ex_mask_o       (ex_mask_o[0+:BR_MASK_W]),
      .ex_pdst_o       (ex_pdst_o[0+:PREG_W]),
      .ex_rd_we_o      (ex_rd_we_o[0]),
      .ex_rd_fp_o      (ex_rd_fp_o[0]),
      .ex_kind_o       (ex_kind_o[0+:KW]),
      .ex_pay_o        (ex_pay_o[0+:PW]),
      .ex_sfp_o        (ex_sfp_o[0+:NS]),
      .ex_inv_o        (ex_inv_o[0]),
      .bc_valid_o      (bc_valid_o[0]),
      .bc_fp_o         (bc_fp_o[0]),
      .bc_preg_o       (bc_preg_o[0+:PREG_W]),
      .bc_inv_o        (bc_inv_o[0]),
      .bc_dcur_o       (bc_dcur_o[0+:DW])
  );

  // Second port, where the queue has one
  generate
    if (P > 1) begin : g_second
      assign gnt_o[1] = |iq_gnt1;
      assign g_kind_o[KW+:KW] = g1_kind;
      assign g_rd_we_o[1] = g1_rd_we;
      assign g_inv_o[1] = g1_inv;

      jc_iq_port #(
          .NS(NS),
          .PW(PW),
          .BC(BC)
      ) u_port1 (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .brk_valid_i     (brk_valid_i),
          .brk_mispredict_i(brk_mispredict_i),
          .brk_tag_i       (brk_tag_i),
          .flush_valid_i   (flush_valid_i),
          .flush_hart_i    (flush_hart_i),
          .cancel_i        (cancel_i),
          .gnt_i           (gnt_o[1]),
          .g_hart_i        (g1_hart),
          .g_rob_id_i      (g1_rob_id),
          .g_mask_i        (g1_mask),
          .g_pdst_i        (g1_pdst),
          .g_rd_we_i       (g1_rd_we),
          .g_rd_fp_i       (g1_rd_fp),
          .g_kind_i        (g1_kind),
          .g_pay_i         (g1_pay),
          .g_tag_i         (g1_tag),
          .g_sfp_i         (g1_sfp),
          .g_inv_i         (g1_inv),
          .g_dcur_i        (g1_dcur),
          .g_dnext_i       (g1_dnext),
          .g_kill_i        (g1_kill),
          .g_bc_i          (g_bc_i[1]),
          .rr_tag_o        (rr_tag_o[NS*PREG_W+:NS*PREG_W]),
          .ex_valid_o      (ex_valid_o[1]),
          .ex_hart_o       (ex_hart_o[HART_W+:HART_W]),
          .ex_rob_id_o     (ex_rob_id_o[ROB_ID_W+:ROB_ID_W]),
          .ex_mask_o       (ex_mask_o[BR_MASK_W+:BR_MASK_W]),
          .ex_pdst_o       (ex_pdst_o[PREG_W+:PREG_W]),
          .ex_rd_we_o      (ex_rd_we_o[1]),
          .ex_rd_fp_o      (ex_rd_fp_o[1]),
          .ex_kind_o       (ex_kind_o[KW+:KW]),
          .ex_pay_o        (ex_pay_o[PW+:PW]),
          .ex_sfp_o        (ex_sfp_o[NS+:NS]),
          .ex_inv_o        (ex_inv_o[1]),
          .bc_valid_o      (bc_valid_o[1]),
          .bc_fp_o         (bc_fp_o[1]),
          .bc_preg_o       (bc_preg_o[PREG_W+:PREG_W]),
          .bc_inv_o        (bc_inv_o[1]),
          .bc_dcur_o       (bc_dcur_o[DW+:DW])
      );
    end else begin : g_one
      // The second select of a one-port queue has no requests, so its grant read-out is idle
      wire second_unused = ^{
        iq_gnt1,
        g1_hart,
        g1_rob_id,
        g1_mask,
        g1_pdst,
        g1_rd_we,
        g1_rd_fp,
        g1_kind,
        g1_pay,
        g1_tag,
        g1_sfp,
        g1_inv,
        g1_dcur,
        g1_dnext,
        g1_kill
      };
    end
  endgenerate

  wire valid_unused = ^iq_valid;

endmodule
