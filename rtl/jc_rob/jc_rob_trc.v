// Commit trace registers

module jc_rob_trc (
    clk_i,
    rst_ni,
    tr_valid_i,
    tr_hart_i,
    tr_pc_i,
    tr_insn_i,
    tr_trap_i,
    tr_intr_i,
    tr_cause_i,
    tr_tval_i,
    tr_rd_we_i,
    tr_rd_fp_i,
    tr_rd_i,
    tr_st_i,
    tr_fflags_i,
    rf_rd_data_i,
    sq_lk_store_i,
    sq_lk_addr_i,
    sq_lk_mask_i,
    sq_lk_data_i,
    trc_valid_o,
    trc_hart_o,
    trc_pc_o,
    trc_insn_o,
    trc_trap_o,
    trc_intr_o,
    trc_cause_o,
    trc_tval_o,
    trc_rd_we_o,
    trc_rd_fp_o,
    trc_rd_o,
    trc_rd_data_o,
    trc_st_valid_o,
    trc_st_addr_o,
    trc_st_mask_o,
    trc_st_data_o,
    trc_fflags_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  localparam LN = COMMIT_W;

  input wire clk_i;
  input wire rst_ni;

  // Lanes leaving C2
  input wire [LN-1:0] tr_valid_i;
  input wire [LN*HART_W-1:0] tr_hart_i;
  input wire [LN*XLEN-1:0] tr_pc_i;
  input wire [LN*INSN_W-1:0] tr_insn_i;
  input wire [LN-1:0] tr_trap_i;
  input wire [LN-1:0] tr_intr_i;
  input wire [LN*CAUSE_W-1:0] tr_cause_i;
  input wire [LN*XLEN-1:0] tr_tval_i;
  input wire [LN-1:0] tr_rd_we_i;
  input wire [LN-1:0] tr_rd_fp_i;
  input wire [LN*AREG_W-1:0] tr_rd_i;
  input wire [LN-1:0] tr_st_i;
  input wire [LN*FFLAGS_W-1:0] tr_fflags_i;

  // Register file and store queue reads, one cycle after the request
  input wire [LN*XLEN-1:0] rf_rd_data_i;
  input wire [LN-1:0] sq_lk_store_i;
  input wire [LN*XLEN-1:0] sq_lk_addr_i;
  input wire [LN*8-1:0] sq_lk_mask_i;
  input wire [LN*XLEN-1:0] sq_lk_data_i;

  // Trace
  output reg [LN-1:0] trc_valid_o;
  output reg [LN-1:0] trc_hart_o;
  output reg [LN*XLEN-1:0] trc_pc_o;
  output reg [LN*INSN_W-1:0] trc_insn_o;
  output reg [LN-1:0] trc_trap_o;
  output reg [LN-1:0] trc_intr_o;
  output reg [LN*CAUSE_W-1:0] trc_cause_o;
  output reg [LN*XLEN-1:0] trc_tval_o;
  output reg [LN-1:0] trc_rd_we_o;
  output reg [LN-1:0] trc_rd_fp_o;
  output reg [LN*AREG_W-1:0] trc_rd_o;
  output reg [LN*XLEN-1:0] trc_rd_data_o;
  output reg [LN-1:0] trc_st_valid_o;
  output reg [LN*XLEN-1:0] trc_st_addr_o;
  output reg [LN*8-1:0] trc_st_mask_o;
  output reg [LN*XLEN-1:0] trc_st_data_o;
  output reg [LN*FFLAGS_W-1:0] trc_fflags_o;

  // Lanes of CM+3, beside the read data that returns in the same cycle
  reg [LN-1:0] c3_st_q;

  integer j;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trc_valid_o <= {LN{1'b0}};
      trc_hart_o <= {LN{1'b0}};
      trc_pc_o <= {LN * XLEN{1'b0}};
      trc_insn_o <= {LN * INSN_W{1'b0}};
      trc_trap_o <= {LN{1'b0}};
      trc_intr_o <= {LN{1'b0}};
      trc_cause_o <= {LN * CAUSE_W{1'b0}};
      trc_tval_o <= {LN * XLEN{1'b0}};
      trc_rd_we_o <= {LN{1'b0}};
      trc_rd_fp_o <= {LN{1'b0}};
      trc_rd_o <= {LN * AREG_W{1'b0}};
      trc_fflags_o <= {LN * FFLAGS_W{1'b0}};
      c3_st_q <= {LN{1'b0}};
    end else begin
      for (j = 0; j < LN; j = j + 1) begin
        trc_valid_o[j] <= tr_valid_i[j];
        trc_hart_o[j] <= tr_valid_i[j] && (tr_hart_i[j*HART_W+:HART_W] != {HART_W{1'b0}});
        trc_pc_o[j*XLEN+:XLEN] <= tr_valid_i[j] ? tr_pc_i[j*XLEN+:XLEN] : {XLEN{1'b0}};
        trc_insn_o[j*INSN_W+:INSN_W] <= tr_valid_i[j] ? tr_insn_i[j*INSN_W+:INSN_W] :
            {INSN_W{1'b0}};
        trc_trap_o[j] <= tr_valid_i[j] && tr_trap_i[j];
        trc_intr_o[j] <= tr_valid_i[j] && tr_intr_i[j];
        trc_cause_o[j*CAUSE_W+:CAUSE_W] <= tr_cause_i[j*CAUSE_W+:CAUSE_W];
        trc_tval_o[j*XLEN+:XLEN] <= tr_tval_i[j*XLEN+:XLEN];
        trc_rd_we_o[j] <= tr_rd_we_i[j];
        trc_rd_fp_o[j] <= tr_rd_we_i[j] && tr_rd_fp_i[j];
        trc_rd_o[j*AREG_W+:AREG_W] <= tr_rd_we_i[j] ? tr_rd_i[j*AREG_W+:AREG_W] : {AREG_W{1'b0}};
        trc_fflags_o[j*FFLAGS_W+:FFLAGS_W] <= tr_fflags_i[j*FFLAGS_W+:FFLAGS_W];
        c3_st_q[j] <= tr_st_i[j];
      end
    end
  end

  // Register and store values, taken from the registered reads of jc_iq and the LSU
  always @* begin
    for (j = 0; j < LN; j = j + 1) begin
      trc_rd_data_o[j*XLEN+:XLEN] = trc_rd_we_o[j] ? rf_rd_data_i[j*XLEN+:XLEN] : {XLEN{1'b0}};
      trc_st_valid_o[j] = c3_st_q[j] && sq_lk_store_i[j];
      trc_st_addr_o[j*XLEN+:XLEN] = trc_st_valid_o[j] ? sq_lk_addr_i[j*XLEN+:XLEN] : {XLEN{1'b0}};
      trc_st_mask_o[j*8+:8] = trc_st_valid_o[j] ? sq_lk_mask_i[j*8+:8] : 8'd0;
      trc_st_data_o[j*XLEN+:XLEN] = trc_st_valid_o[j] ? sq_lk_data_i[j*XLEN+:XLEN] :
          {XLEN{1'b0}};
    end
  end

endmodule
