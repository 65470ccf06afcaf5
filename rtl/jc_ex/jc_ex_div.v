// Radix-4 integer divider

module jc_ex_div (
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
    busy_o,
    wb_req_o,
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
  localparam TRIAL_W = XLEN + 2;
  localparam DIGIT_W = 2;

  // Iterations and the counts that mark the last three cycles before FINAL
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] ITER_LONG = 6'd32;
  localparam [COUNT_W-1:0] ITER_SHORT = 6'd16;
  localparam [COUNT_W-1:0] COUNT_REQ = 6'd2;
  localparam [COUNT_W-1:0] COUNT_LAST = 6'd1;

  // States
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_SETUP = 2'd1;
  localparam [STATE_W-1:0] ST_ITER = 2'd2;
  localparam [STATE_W-1:0] ST_FINAL = 2'd3;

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

  // Issue handshake
  output wire busy_o;
  output wire wb_req_o;
  output wire wkup_valid_o;
  output wire [PREG_W-1:0] wkup_prd_o;

  // Result in FINAL
  output wire done_o;
  output wire [XLEN-1:0] result_o;
  output wire [PREG_W-1:0] prd_o;
  output wire rd_we_o;
  output wire [ROB_ID_W-1:0] rob_id_o;
  output wire [HART_W-1:0] hart_o;
  output wire [BR_MASK_W-1:0] mask_o;

  reg [STATE_W-1:0] ex_state_dv;
  reg [COUNT_W-1:0] ex_count_dv;
  reg [XLEN-1:0] ex_quot_dv;
  reg [XLEN-1:0] ex_rem_dv;
  reg [XLEN-1:0] ex_divisor_dv;
  reg [TRIAL_W-1:0] ex_divisor3_dv;
  reg ex_rem_op_dv;
  reg ex_word_dv;
  reg ex_negate_dv;
  reg [PREG_W-1:0] ex_prd_dv;
  reg ex_rd_we_dv;
  reg [ROB_ID_W-1:0] ex_rob_id_dv;
  reg [HART_W-1:0] ex_hart_dv;
  reg [BR_MASK_W-1:0] ex_mask_dv;

  // Bit of the resolved branch, cleared from masks
  wire [BR_MASK_W-1:0] ex_brk_clear = brk_valid_i ?
      ({{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i) : {BR_MASK_W{1'b0}};

  // Accept in EX: extend word operands and take magnitudes
  wire ex_accept = valid_i && ((ex_state_dv == ST_IDLE) || (ex_state_dv == ST_FINAL));
  wire ex_signed = (op_i == OP_DIV_DIV) || (op_i == OP_DIV_REM);
  wire ex_rem_op = (op_i == OP_DIV_REM) || (op_i == OP_DIV_REMU);
  wire [XLEN-1:0] ex_dividend = word_i ?
      {{WORD_W{ex_signed && rs1_i[WORD_W-1]}}, rs1_i[WORD_W-1:0]} : rs1_i;
  wire [XLEN-1:0] ex_divisor = word_i ?
      {{WORD_W{ex_signed && rs2_i[WORD_W-1]}}, rs2_i[WORD_W-1:0]} : rs2_i;
  wire ex_dividend_neg = ex_signed && ex_dividend[XLEN-1];
  wire ex_divisor_neg = ex_signed && ex_divisor[XLEN-1];
  wire ex_by_zero = (ex_divisor == {XLEN{1'b0}});

  // A quotient by zero stays all ones, so it is never negated
  wire ex_negate = ex_rem_op ? ex_dividend_neg : (ex_dividend_neg ^ ex_divisor_neg) && !ex_by_zero;

  wire [XLEN-1:0] ex_dividend_abs = ex_dividend_neg ? (~ex_dividend + 1'b1) : ex_dividend;
  wire [XLEN-1:0] ex_divisor_abs = ex_divisor_neg ? (~ex_divisor + 1'b1) : ex_divisor;

  // SETUP: three times the divisor, and the short form for 32-bit dividends.
  // A zero divisor takes the long form, so the quotient is 64 ones.
  wire ex_short = ex_word_dv || ((ex_quot_dv[XLEN-1:WORD_W] == {(XLEN - WORD_W) {1'b0}}) &&
      (ex_divisor_dv != {XLEN{1'b0}}));
  wire [TRIAL_W-1:0] ex_divisor3 = {2'b00, ex_divisor_dv} + {1'b0, ex_divisor_dv, 1'b0};

  // ITER: subtract one, two and three divisors and keep the largest fit.
  // With a zero divisor every trial fits, which yields the all-ones quotient
  // and the dividend as remainder.
  wire [TRIAL_W-1:0] ex_trial = {ex_rem_dv, ex_quot_dv[XLEN-1:XLEN-DIGIT_W]};
  wire [TRIAL_W:0] ex_minus1 = {1'b0, ex_trial} - {3'b000, ex_divisor_dv};
  wire [TRIAL_W:0] ex_minus2 = {1'b0, ex_trial} - {2'b00, ex_divisor_dv, 1'b0};
  wire [TRIAL_W:0] ex_minus3 = {1'b0, ex_trial} - {1'b0, ex_divisor3_dv};
  wire ex_fit1 = (ex_minus1[TRIAL_W:XLEN] == 3'b000);
  wire ex_fit2 = (ex_minus2[TRIAL_W:XLEN] == 3'b000);
  wire ex_fit3 = (ex_minus3[TRIAL_W:XLEN] == 3'b000);

  reg [DIGIT_W-1:0] ex_digit;
  reg [XLEN-1:0] ex_rem_next;
  always @* begin
    if (ex_fit3) begin
      ex_digit = 2'd3;
      ex_rem_next = ex_minus3[XLEN-1:0];
    end else if (ex_fit2) begin
      ex_digit = 2'd2;
      ex_rem_next = ex_minus2[XLEN-1:0];
    end else if (ex_fit1) begin
      ex_digit = 2'd1;
      ex_rem_next = ex_minus1[XLEN-1:0];
    end else begin
      ex_digit = 2'd0;
      ex_rem_next = ex_trial[XLEN-1:0];
    end
  end

  // FINAL: apply the sign and sign-extend word forms
  wire [XLEN-1:0] ex_magnitude = ex_rem_op_dv ? ex_rem_dv : ex_quot_dv;
  wire [XLEN-1:0] ex_signed_result = ex_negate_dv ? (~ex_magnitude + 1'b1) : ex_magnitude;

  // Kill check of the held operation
  wire ex_alive_dv;

  jc_ex_kill u_kill (
      .valid_i         (ex_state_dv != ST_IDLE),
      .mask_i          (ex_mask_dv),
      .hart_i          (ex_hart_dv),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (ex_alive_dv)
  );

  // Sequence
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_state_dv <= ST_IDLE;
      ex_count_dv <= {COUNT_W{1'b0}};
    end else begin
      if (ex_accept) begin
        ex_state_dv <= ST_SETUP;
      end else if (!ex_alive_dv || (ex_state_dv == ST_FINAL)) begin
        ex_state_dv <= ST_IDLE;
      end else if (ex_state_dv == ST_SETUP) begin
        ex_state_dv <= ST_ITER;
      end else if ((ex_state_dv == ST_ITER) && (ex_count_dv == COUNT_LAST)) begin
        ex_state_dv <= ST_FINAL;
      end

      if (ex_state_dv == ST_SETUP) begin
        ex_count_dv <= ex_short ? ITER_SHORT : ITER_LONG;
      end else if (ex_state_dv == ST_ITER) begin
        ex_count_dv <= ex_count_dv - 1'b1;
      end
    end
  end

  // Datapath
  always @(posedge clk_i) begin
    if (ex_accept) begin
      ex_quot_dv <= ex_dividend_abs;
      ex_divisor_dv <= ex_divisor_abs;
      ex_rem_op_dv <= ex_rem_op;
      ex_word_dv <= word_i;
      ex_negate_dv <= ex_negate;
      ex_prd_dv <= prd_i;
      ex_rd_we_dv <= rd_we_i;
      ex_rob_id_dv <= rob_id_i;
      ex_hart_dv <= hart_i;
    end else if (ex_state_dv == ST_SETUP) begin
      ex_quot_dv <= ex_short ? {ex_quot_dv[WORD_W-1:0], {(XLEN - WORD_W) {1'b0}}} : ex_quot_dv;
      ex_rem_dv <= {XLEN{1'b0}};
      ex_divisor3_dv <= ex_divisor3;
    end else if (ex_state_dv == ST_ITER) begin
      ex_quot_dv <= {ex_quot_dv[XLEN-DIGIT_W-1:0], ex_digit};
      ex_rem_dv  <= ex_rem_next;
    end
  end

  always @(posedge clk_i) begin
    ex_mask_dv <= ex_accept ? mask_i : (ex_mask_dv & ~ex_brk_clear);
  end

  // Outputs
  assign busy_o = (ex_state_dv == ST_SETUP) || ((ex_state_dv == ST_ITER) && (ex_count_dv > COUNT_REQ));
  assign wb_req_o = (ex_state_dv == ST_ITER) && (ex_count_dv == COUNT_REQ);
  assign wkup_valid_o = (ex_state_dv == ST_ITER) && (ex_count_dv == COUNT_LAST) && ex_alive_dv &&
      ex_rd_we_dv;
  assign wkup_prd_o = ex_prd_dv;
  assign done_o = (ex_state_dv == ST_FINAL) && ex_alive_dv;
  assign result_o = ex_word_dv ?
      {{WORD_W{ex_signed_result[WORD_W-1]}}, ex_signed_result[WORD_W-1:0]} : ex_signed_result;
  assign prd_o = ex_prd_dv;
  assign rd_we_o = ex_rd_we_dv;
  assign rob_id_o = ex_rob_id_dv;
  assign hart_o = ex_hart_dv;
  assign mask_o = ex_mask_dv & ~ex_brk_clear;

endmodule
