// Three-stage 64x64 multiplier

module jc_ex_mul (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    valid_i,
    op_i,
    word_i,
    rs1_i,
    rs2_i,
    prd_i,
    rd_we_i,
    rob_id_i,
    hart_i,
    mask_i,
    wkup_valid_o,
    wkup_prd_o,
    done_o,
    result_o,
    prd_o,
    rd_we_o,
    rob_id_o,
    hart_o,
    mask_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam WORD_W = 32;
  localparam PROD_W = 2 * XLEN;

  function integer csa_rows;
    input integer rows;
    begin
      csa_rows = 2 * (rows / 3) + rows % 3;
    end
  endfunction

  // Rows left after each carry-save layer
  localparam ROWS_M1 = (XLEN + 2) / 2 + 2;
  localparam ROWS_M1A = csa_rows(ROWS_M1);
  localparam ROWS_M1B = csa_rows(ROWS_M1A);
  localparam ROWS_M1C = csa_rows(ROWS_M1B);
  localparam ROWS_M2 = csa_rows(ROWS_M1C);
  localparam ROWS_M2A = csa_rows(ROWS_M2);
  localparam ROWS_M2B = csa_rows(ROWS_M2A);
  localparam ROWS_M2C = csa_rows(ROWS_M2B);
  localparam ROWS_M2D = csa_rows(ROWS_M2C);

  input wire clk_i;
  input wire rst_ni;

  // Kills
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Operation in EX
  input wire valid_i;
  input wire [OP_W-1:0] op_i;
  input wire word_i;
  input wire [XLEN-1:0] rs1_i;
  input wire [XLEN-1:0] rs2_i;
  input wire [PREG_W-1:0] prd_i;
  input wire rd_we_i;
  input wire [ROB_ID_W-1:0] rob_id_i;
  input wire [HART_W-1:0] hart_i;
  input wire [BR_MASK_W-1:0] mask_i;

  // Wakeup, two cycles ahead of the write-back
  output wire wkup_valid_o;
  output wire [PREG_W-1:0] wkup_prd_o;

  // Result in M3
  output wire done_o;
  output wire [XLEN-1:0] result_o;
  output wire [PREG_W-1:0] prd_o;
  output wire rd_we_o;
  output wire [ROB_ID_W-1:0] rob_id_o;
  output wire [HART_W-1:0] hart_o;
  output wire [BR_MASK_W-1:0] mask_o;

  // Bit of the resolved branch, cleared from masks
  wire [BR_MASK_W-1:0] ex_brk_clear = brk_valid_i ?
      ({{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i) : {BR_MASK_W{1'b0}};

  // M1: partial products and four carry-save layers
  wire ex_a_signed_m1 = (op_i == OP_MUL_MULH) || (op_i == OP_MUL_MULHSU);
  wire ex_b_signed_m1 = (op_i == OP_MUL_MULH);
  wire [ROWS_M1*PROD_W-1:0] ex_rows_m1;
  wire [ROWS_M1A*PROD_W-1:0] ex_rows_m1a;
  wire [ROWS_M1B*PROD_W-1:0] ex_rows_m1b;
  wire [ROWS_M1C*PROD_W-1:0] ex_rows_m1c;
  wire [ROWS_M2*PROD_W-1:0] ex_rows_m1d;

  jc_ex_mul_booth u_booth (
      .a_i       (rs1_i),
      .b_i       (rs2_i),
      .a_signed_i(ex_a_signed_m1),
      .b_signed_i(ex_b_signed_m1),
      .rows_o    (ex_rows_m1)
  );

  jc_ex_csa #(
      .ROWS_IN(ROWS_M1),
      .WIDTH  (PROD_W)
  ) u_csa_m1a (
      .rows_i(ex_rows_m1),
      .rows_o(ex_rows_m1a)
  );

  jc_ex_csa #(
      .ROWS_IN(ROWS_M1A),
      .WIDTH  (PROD_W)
  ) u_csa_m1b (
      .rows_i(ex_rows_m1a),
      .rows_o(ex_rows_m1b)
  );

  jc_ex_csa #(
      .ROWS_IN(ROWS_M1B),
      .WIDTH  (PROD_W)
  ) u_csa_m1c (
      .rows_i(ex_rows_m1b),
      .rows_o(ex_rows_m1c)
  );

  jc_ex_csa #(
      .ROWS_IN(ROWS_M1C),
      .WIDTH  (PROD_W)
  ) u_csa_m1d (
      .rows_i(ex_rows_m1c),
      .rows_o(ex_rows_m1d)
  );

  // M2 registers
  reg ex_valid_m2;
  reg [ROWS_M2*PROD_W-1:0] ex_rows_m2;
  reg [OP_W-1:0] ex_op_m2;
  reg ex_word_m2;
  reg [PREG_W-1:0] ex_prd_m2;
  reg ex_rd_we_m2;
  reg [ROB_ID_W-1:0] ex_rob_id_m2;
  reg [HART_W-1:0] ex_hart_m2;
  reg [BR_MASK_W-1:0] ex_mask_m2;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_m2 <= 1'b0;
    end else begin
      ex_valid_m2 <= valid_i;
    end
  end

  always @(posedge clk_i) begin
    if (valid_i) begin
      ex_rows_m2 <= ex_rows_m1d;
      ex_op_m2 <= op_i;
      ex_word_m2 <= word_i;
      ex_prd_m2 <= prd_i;
      ex_rd_we_m2 <= rd_we_i;
      ex_rob_id_m2 <= rob_id_i;
      ex_hart_m2 <= hart_i;
      ex_mask_m2 <= mask_i;
    end
  end

  // M2: four more layers and the low half of the final add
  wire ex_alive_m2;
  wire [ROWS_M2A*PROD_W-1:0] ex_rows_m2a;
  wire [ROWS_M2B*PROD_W-1:0] ex_rows_m2b;
  wire [ROWS_M2C*PROD_W-1:0] ex_rows_m2c;
  wire [ROWS_M2D*PROD_W-1:0] ex_rows_m2d;

  jc_ex_kill u_kill_m2 (
      .valid_i         (ex_valid_m2),
      .mask_i          (ex_mask_m2),
      .hart_i          (ex_hart_m2),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (ex_alive_m2)
  );

  jc_ex_csa #(
      .ROWS_IN(ROWS_M2),
      .WIDTH  (PROD_W)
  ) u_csa_m2a (
      .rows_i(ex_rows_m2),
      .rows_o(ex_rows_m2a)
  );

  jc_ex_csa #(
      .ROWS_IN(ROWS_M2A),
      .WIDTH  (PROD_W)
  ) u_csa_m2b (
      .rows_i(ex_rows_m2a),
      .rows_o(ex_rows_m2b)
  );

  jc_ex_csa #(
      .ROWS_IN(ROWS_M2B),
      .WIDTH  (PROD_W)
  ) u_csa_m2c (
      .rows_i(ex_rows_m2b),
      .rows_o(ex_rows_m2c)
  );

  jc_ex_csa #(
      .ROWS_IN(ROWS_M2C),
      .WIDTH  (PROD_W)
  ) u_csa_m2d (
      .rows_i(ex_rows_m2c),
      .rows_o(ex_rows_m2d)
  );

  wire [XLEN-1:0] ex_sum_row_m2 = ex_rows_m2d[PROD_W-1:XLEN];
  wire [XLEN-1:0] ex_carry_row_m2 = ex_rows_m2d[2*PROD_W-1:PROD_W+XLEN];
  wire [XLEN:0] ex_low_m2 = {1'b0, ex_rows_m2d[XLEN-1:0]} +
      {1'b0, ex_rows_m2d[PROD_W+XLEN-1:PROD_W]};

  assign wkup_valid_o = ex_alive_m2 && ex_rd_we_m2;
  assign wkup_prd_o   = ex_prd_m2;

  // M3 registers
  reg ex_valid_m3;
  reg [XLEN-1:0] ex_low_m3;
  reg ex_low_carry_m3;
  reg [XLEN-1:0] ex_sum_row_m3;
  reg [XLEN-1:0] ex_carry_row_m3;
  reg [OP_W-1:0] ex_op_m3;
  reg ex_word_m3;
  reg [PREG_W-1:0] ex_prd_m3;
  reg ex_rd_we_m3;
  reg [ROB_ID_W-1:0] ex_rob_id_m3;
  reg [HART_W-1:0] ex_hart_m3;
  reg [BR_MASK_W-1:0] ex_mask_m3;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_m3 <= 1'b0;
    end else begin
      ex_valid_m3 <= ex_alive_m2;
    end
  end

  always @(posedge clk_i) begin
    if (ex_alive_m2) begin
      ex_low_m3 <= ex_low_m2[XLEN-1:0];
      ex_low_carry_m3 <= ex_low_m2[XLEN];
      ex_sum_row_m3 <= ex_sum_row_m2;
      ex_carry_row_m3 <= ex_carry_row_m2;
      ex_op_m3 <= ex_op_m2;
      ex_word_m3 <= ex_word_m2;
      ex_prd_m3 <= ex_prd_m2;
      ex_rd_we_m3 <= ex_rd_we_m2;
      ex_rob_id_m3 <= ex_rob_id_m2;
      ex_hart_m3 <= ex_hart_m2;
      ex_mask_m3 <= ex_mask_m2 & ~ex_brk_clear;
    end
  end

  // M3: high half and result select
  wire [XLEN-1:0] ex_high_m3 = ex_sum_row_m3 + ex_carry_row_m3 +
      {{(XLEN - 1) {1'b0}}, ex_low_carry_m3};

  jc_ex_kill u_kill_m3 (
      .valid_i         (ex_valid_m3),
      .mask_i          (ex_mask_m3),
      .hart_i          (ex_hart_m3),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (done_o)
  );

  assign result_o = ex_word_m3 ? {{WORD_W{ex_low_m3[WORD_W-1]}}, ex_low_m3[WORD_W-1:0]} :
      (ex_op_m3 == OP_MUL_MUL) ? ex_low_m3 : ex_high_m3;
  assign prd_o = ex_prd_m3;
  assign rd_we_o = ex_rd_we_m3;
  assign rob_id_o = ex_rob_id_m3;
  assign hart_o = ex_hart_m3;
  assign mask_o = ex_mask_m3 & ~ex_brk_clear;

endmodule
