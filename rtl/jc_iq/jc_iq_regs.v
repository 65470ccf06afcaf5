// Register files and bypass

module jc_iq_regs #(
    parameter IRP = 11,
    parameter FRP = 4
) (
    clk_i,
    rst_ni,
    p0_wb_valid_i,
    p0_wb_prd_i,
    p0_wb_data_i,
    p1_wb_valid_i,
    p1_wb_prd_i,
    p1_wb_data_i,
    p2_wb_valid_i,
    p2_wb_prd_i,
    p2_wb_data_i,
    p3_wb_valid_i,
    p3_wb_prd_i,
    p3_wb_data_i,
    mul_wkup_valid_i,
    mul_wkup_prd_i,
    div_wkup_valid_i,
    div_wkup_prd_i,
    hx_wb_valid_i,
    hx_wb_prd_i,
    hx_wb_data_i,
    hx_wb_inv_i,
    ld4_wb_valid_i,
    ld4_wb_fp_i,
    ld4_wb_prd_i,
    ld4_wb_data_i,
    ld4_wb_inv_i,
    ld5_wb_valid_i,
    ld5_wb_fp_i,
    ld5_wb_prd_i,
    ld5_wb_data_i,
    ld5_wb_inv_i,
    p6_fp_wb_valid_i,
    p6_fp_wb_prd_i,
    p6_fp_wb_data_i,
    p6_int_wb_valid_i,
    p6_int_wb_prd_i,
    p6_int_wb_data_i,
    pipe_fp_wkup_valid_i,
    pipe_int_wkup_valid_i,
    pipe_wkup_prd_i,
    fdiv_wkup_valid_i,
    fdiv_wkup_prd_i,
    iv1_we_i,
    iv1_pdst_i,
    iv3_we_i,
    iv3_pdst_i,
    fv_int_we_i,
    fv_fp_we_i,
    fv_pdst_i,
    nx_alu_i,
    ex_pdst_i,
    ld_lw_valid_i,
    ld_lw_pay_i,
    rd_int_tag_i,
    rd_fp_tag_i,
    int_data_o,
    int_inv_o,
    fp_data_o,
    fp_inv_o,
    wb_int_valid_o,
    wb_int_preg_o,
    wb_int_inv_o,
    wb_fp_valid_o,
    wb_fp_preg_o,
    wb_fp_inv_o,
    rf_rd_valid_i,
    rf_rd_fp_i,
    rf_rd_preg_i,
    rf_rd_data_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_iq_defs.vh"

  localparam IWP = IQ_INT_WP;
  localparam FWP = IQ_FP_WP;
  localparam TN = IQ_TRC_N;
  localparam LT_W = PREG_W + 1;

  genvar k;

  input wire clk_i;
  input wire rst_ni;

  // Results of the execute units, the head port and the load pipes
  input wire p0_wb_valid_i;
  input wire [PREG_W-1:0] p0_wb_prd_i;
  input wire [XLEN-1:0] p0_wb_data_i;
  input wire p1_wb_valid_i;
  input wire [PREG_W-1:0] p1_wb_prd_i;
  input wire [XLEN-1:0] p1_wb_data_i;
  input wire p2_wb_valid_i;
  input wire [PREG_W-1:0] p2_wb_prd_i;
  input wire [XLEN-1:0] p2_wb_data_i;
  input wire p3_wb_valid_i;
  input wire [PREG_W-1:0] p3_wb_prd_i;
  input wire [XLEN-1:0] p3_wb_data_i;
  input wire mul_wkup_valid_i;
  input wire [PREG_W-1:0] mul_wkup_prd_i;
  input wire div_wkup_valid_i;
  input wire [PREG_W-1:0] div_wkup_prd_i;
  input wire hx_wb_valid_i;
  input wire [PREG_W-1:0] hx_wb_prd_i;
  input wire [XLEN-1:0] hx_wb_data_i;
  input wire hx_wb_inv_i;
  input wire ld4_wb_valid_i;
  input wire ld4_wb_fp_i;
  input wire [PREG_W-1:0] ld4_wb_prd_i;
  input wire [XLEN-1:0] ld4_wb_data_i;
  input wire ld4_wb_inv_i;
  input wire ld5_wb_valid_i;
  input wire ld5_wb_fp_i;
  input wire [PREG_W-1:0] ld5_wb_prd_i;
  input wire [XLEN-1:0] ld5_wb_data_i;
  input wire ld5_wb_inv_i;
  input wire p6_fp_wb_valid_i;
  input wire [PREG_W-1:0] p6_fp_wb_prd_i;
  input wire [XLEN-1:0] p6_fp_wb_data_i;
  input wire p6_int_wb_valid_i;
  input wire [PREG_W-1:0] p6_int_wb_prd_i;
  input wire [XLEN-1:0] p6_int_wb_data_i;
  input wire pipe_fp_wkup_valid_i;
  input wire pipe_int_wkup_valid_i;
  input wire [PREG_W-1:0] pipe_wkup_prd_i;
  input wire fdiv_wkup_valid_i;
  input wire [PREG_W-1:0] fdiv_wkup_prd_i;

  // INV completions
  input wire iv1_we_i;
  input wire [PREG_W-1:0] iv1_pdst_i;
  input wire iv3_we_i;
  input wire [PREG_W-1:0] iv3_pdst_i;
  input wire fv_int_we_i;
  input wire fv_fp_we_i;
  input wire [PREG_W-1:0] fv_pdst_i;

  // Single-cycle results of P0 to P3 and loads that write in the next cycle
  input wire [3:0] nx_alu_i;
  input wire [4*PREG_W-1:0] ex_pdst_i;
  input wire [IQ_LD_N-1:0] ld_lw_valid_i;
  input wire [IQ_LD_N*LT_W-1:0] ld_lw_pay_i;

  // Operand reads in RR, values in EX
  input wire [IRP*PREG_W-1:0] rd_int_tag_i;
  input wire [FRP*PREG_W-1:0] rd_fp_tag_i;
  output wire [IRP*XLEN-1:0] int_data_o;
  output wire [IRP-1:0] int_inv_o;
  output wire [FRP*XLEN-1:0] fp_data_o;
  output wire [FRP-1:0] fp_inv_o;

  // Register writes, for the ready and INV bits of rename
  output wire [IWP-1:0] wb_int_valid_o;
  output wire [IWP*PREG_W-1:0] wb_int_preg_o;
  output wire [IWP-1:0] wb_int_inv_o;
  output wire [FWP-1:0] wb_fp_valid_o;
  output wire [FWP*PREG_W-1:0] wb_fp_preg_o;
  output wire [FWP-1:0] wb_fp_inv_o;

  // Trace reads
  input wire [TN-1:0] rf_rd_valid_i;
  input wire [TN-1:0] rf_rd_fp_i;
  input wire [TN*PREG_W-1:0] rf_rd_preg_i;
  output wire [TN*XLEN-1:0] rf_rd_data_o;

  // Long-latency results, one cycle before their write-back
  reg iq_mul_nx_q;
  reg iq_div_nx_q;
  reg iq_fpi_nx_q;
  reg iq_fpf_nx_q;
  reg iq_fdv_nx_q;
  reg [PREG_W-1:0] iq_mul_prd_q;
  reg [PREG_W-1:0] iq_div_prd_q;
  reg [PREG_W-1:0] iq_fpp_prd_q;
  reg [PREG_W-1:0] iq_fdv_prd_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_mul_nx_q <= 1'b0;
      iq_div_nx_q <= 1'b0;
      iq_fpi_nx_q <= 1'b0;
      iq_fpf_nx_q <= 1'b0;
      iq_fdv_nx_q <= 1'b0;
    end else begin
      iq_mul_nx_q <= mul_wkup_valid_i;
      iq_div_nx_q <= div_wkup_valid_i;
      iq_fpi_nx_q <= pipe_int_wkup_valid_i;
      iq_fpf_nx_q <= pipe_fp_wkup_valid_i;
      iq_fdv_nx_q <= fdiv_wkup_valid_i;
    end
  end

  always @(posedge clk_i) begin
    iq_mul_prd_q <= mul_wkup_prd_i;
    iq_div_prd_q <= div_wkup_prd_i;
    iq_fpp_prd_q <= pipe_wkup_prd_i;
    iq_fdv_prd_q <= fdiv_wkup_prd_i;
  end

  // Write ports of the register files
  wire [IWP-1:0] iwp_valid;
  wire [IWP*PREG_W-1:0] iwp_preg;
  wire [IWP*XLEN-1:0] iwp_data;
  wire [IWP-1:0] iwp_inv;
  wire [FWP-1:0] fwp_valid;
  wire [FWP*PREG_W-1:0] fwp_preg;
  wire [FWP*XLEN-1:0] fwp_data;
  wire [FWP-1:0] fwp_inv;

  assign iwp_valid = {
    p6_int_wb_valid_i || fv_int_we_i,
    ld5_wb_valid_i && !ld5_wb_fp_i,
    ld4_wb_valid_i && !ld4_wb_fp_i,
    p3_wb_valid_i || hx_wb_valid_i || iv3_we_i,
    p2_wb_valid_i,
    p1_wb_valid_i || iv1_we_i,
    p0_wb_valid_i
  };
  assign iwp_preg = {
    p6_int_wb_valid_i ? p6_int_wb_prd_i : fv_pdst_i,
    ld5_wb_prd_i,
    ld4_wb_prd_i,
    p3_wb_valid_i ? p3_wb_prd_i : hx_wb_valid_i ? hx_wb_prd_i : iv3_pdst_i,
    p2_wb_prd_i,
    p1_wb_valid_i ? p1_wb_prd_i : iv1_pdst_i,
    p0_wb_prd_i
  };
  assign iwp_data = {
    p6_int_wb_data_i,
    ld5_wb_data_i,
    ld4_wb_data_i,
    p3_wb_valid_i ? p3_wb_data_i : hx_wb_data_i,
    p2_wb_data_i,
    p1_wb_data_i,
    p0_wb_data_i
  };
  assign iwp_inv = {
    !p6_int_wb_valid_i && fv_int_we_i,
    ld5_wb_inv_i,
    ld4_wb_inv_i,
    !p3_wb_valid_i && (hx_wb_valid_i ? hx_wb_inv_i : iv3_we_i),
    1'b0,
    !p1_wb_valid_i && iv1_we_i,
    1'b0
  };
  assign fwp_valid = {
    ld5_wb_valid_i && ld5_wb_fp_i, ld4_wb_valid_i && ld4_wb_fp_i, p6_fp_wb_valid_i || fv_fp_we_i
  };
  assign fwp_preg = {
    ld5_wb_prd_i, ld4_wb_prd_i, p6_fp_wb_valid_i ? p6_fp_wb_prd_i : fv_pdst_i
  };
  assign fwp_data = {ld5_wb_data_i, ld4_wb_data_i, p6_fp_wb_data_i};
  assign fwp_inv = {ld5_wb_inv_i, ld4_wb_inv_i, !p6_fp_wb_valid_i && fv_fp_we_i};

  assign wb_int_valid_o = iwp_valid;
  assign wb_int_preg_o = iwp_preg;
  assign wb_int_inv_o = iwp_inv;
  assign wb_fp_valid_o = fwp_valid;
  assign wb_fp_preg_o = fwp_preg;
  assign wb_fp_inv_o = fwp_inv;

  // Registers each write port writes in the next cycle, for the EX bypass select
  wire [IWP-1:0] inx_valid = {
    iq_fpi_nx_q,
    ld_lw_valid_i[1] && !ld_lw_pay_i[LT_W+PREG_W],
    ld_lw_valid_i[0] && !ld_lw_pay_i[PREG_W],
    nx_alu_i[3],
    nx_alu_i[2] || iq_div_nx_q,
    nx_alu_i[1],
    nx_alu_i[0] || iq_mul_nx_q
  };
  wire [IWP*PREG_W-1:0] inx_preg = {
    iq_fpp_prd_q,
    ld_lw_pay_i[LT_W+:PREG_W],
    ld_lw_pay_i[0+:PREG_W],
    ex_pdst_i[3*PREG_W+:PREG_W],
    iq_div_nx_q ? iq_div_prd_q : ex_pdst_i[2*PREG_W+:PREG_W],
    ex_pdst_i[1*PREG_W+:PREG_W],
    iq_mul_nx_q ? iq_mul_prd_q : ex_pdst_i[0+:PREG_W]
  };
  wire [FWP-1:0] fnx_valid = {
    ld_lw_valid_i[1] && ld_lw_pay_i[LT_W+PREG_W],
    ld_lw_valid_i[0] && ld_lw_pay_i[PREG_W],
    iq_fpf_nx_q || iq_fdv_nx_q
  };
  wire [FWP*PREG_W-1:0] fnx_preg = {
    ld_lw_pay_i[LT_W+:PREG_W], ld_lw_pay_i[0+:PREG_W], iq_fdv_nx_q ? iq_fdv_prd_q : iq_fpp_prd_q
  };

  // Register files: both in flops, because no macro offers this many ports
  wire [IRP*XLEN-1:0] irp_data;
  wire [IRP-1:0] irp_inv;
  wire [FRP*XLEN-1:0] frp_data;
  wire [FRP-1:0] frp_inv;
  wire [TN*XLEN-1:0] itrc_data;
  wire [TN*XLEN-1:0] ftrc_data;

  jc_iq_rf #(
      .N   (PREG_INT_N),
      .NR  (IRP),
      .NWP (IWP),
      .NT  (TN),
      .ZERO(1)
  ) u_rf_int (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (iwp_valid),
      .wr_preg_i  (iwp_preg),
      .wr_data_i  (iwp_data),
      .wr_inv_i   (iwp_inv),
      .rd_preg_i  (rd_int_tag_i),
      .rd_data_o  (irp_data),
      .rd_inv_o   (irp_inv),
      .trc_valid_i(rf_rd_valid_i & ~rf_rd_fp_i),
      .trc_preg_i (rf_rd_preg_i),
      .trc_data_o (itrc_data)
  );

  jc_iq_rf #(
      .N   (PREG_FP_N),
      .NR  (FRP),
      .NWP (FWP),
      .NT  (TN),
      .ZERO(0)
  ) u_rf_fp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (fwp_valid),
      .wr_preg_i  (fwp_preg),
      .wr_data_i  (fwp_data),
      .wr_inv_i   (fwp_inv),
      .rd_preg_i  (rd_fp_tag_i),
      .rd_data_o  (frp_data),
      .rd_inv_o   (frp_inv),
      .trc_valid_i(rf_rd_valid_i & rf_rd_fp_i),
      .trc_preg_i (rf_rd_preg_i),
      .trc_data_o (ftrc_data)
  );

  reg [TN-1:0] iq_trc_fp_q;

  always @(posedge clk_i) begin : p_trc
    integer t;
    for (t = 0; t < TN; t = t + 1) begin
      if (rf_rd_valid_i[t]) begin
        iq_trc_fp_q[t] <= rf_rd_fp_i[t];
      end
    end
  end

  generate
    for (k = 0; k < TN; k = k + 1) begin : g_trc
      assign rf_rd_data_o[k*XLEN+:XLEN] = iq_trc_fp_q[k] ? ftrc_data[k*XLEN+:XLEN] :
          itrc_data[k*XLEN+:XLEN];
    end
  endgenerate

  // Operands: RR read with the RR bypass, then the EX bypass

  generate
    for (k = 0; k < IRP; k = k + 1) begin : g_iop
      jc_iq_opnd #(
          .NW(IWP)
      ) u_opnd (
          .clk_i     (clk_i),
          .rr_tag_i  (rd_int_tag_i[k*PREG_W+:PREG_W]),
          .rf_data_i (irp_data[k*XLEN+:XLEN]),
          .rf_inv_i  (irp_inv[k]),
          .wb_valid_i(iwp_valid),
          .wb_preg_i (iwp_preg),
          .wb_data_i (iwp_data),
          .wb_inv_i  (iwp_inv),
          .nx_valid_i(inx_valid),
          .nx_preg_i (inx_preg),
          .ex_data_o (int_data_o[k*XLEN+:XLEN]),
          .ex_inv_o  (int_inv_o[k])
      );
    end

    for (k = 0; k < FRP; k = k + 1) begin : g_fop
      jc_iq_opnd #(
          .NW(FWP)
      ) u_opnd (
          .clk_i     (clk_i),
          .rr_tag_i  (rd_fp_tag_i[k*PREG_W+:PREG_W]),
          .rf_data_i (frp_data[k*XLEN+:XLEN]),
          .rf_inv_i  (frp_inv[k]),
          .wb_valid_i(fwp_valid),
          .wb_preg_i (fwp_preg),
          .wb_data_i (fwp_data),
          .wb_inv_i  (fwp_inv),
          .nx_valid_i(fnx_valid),
          .nx_preg_i (fnx_preg),
          .ex_data_o (fp_data_o[k*XLEN+:XLEN]),
          .ex_inv_o  (fp_inv_o[k])
      );
    end
  endgenerate


endmodule
