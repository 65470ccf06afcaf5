// Decoder test vectors and expected micro-ops

package jc_fe_dec_tb_pkg;

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  // Columns of a vector line
  localparam int COL_INDEX = 0;
  localparam int COL_IS16 = 1;
  localparam int COL_ENC = 2;
  localparam int COL_EXPAND = 3;
  localparam int COL_CILL = 4;
  localparam int COL_PC = 5;
  localparam int COL_EXC = 6;
  localparam int COL_CAUSE = 7;
  localparam int COL_PRED_TAKEN = 8;
  localparam int COL_PRED_TARGET = 9;
  localparam int COL_BPQ = 10;
  localparam int COL_JUNK = 11;
  localparam int COL_FU = 12;
  localparam int COL_OP = 13;
  localparam int COL_WORD = 14;
  localparam int COL_FMT = 15;
  localparam int COL_RM = 16;
  localparam int COL_CVT = 17;
  localparam int COL_USE_IMM = 18;
  localparam int COL_IMM = 19;
  localparam int COL_RD = 20;
  localparam int COL_RD_WE = 21;
  localparam int COL_RD_FP = 22;
  localparam int COL_RS1 = 23;
  localparam int COL_RS1_EN = 24;
  localparam int COL_RS1_FP = 25;
  localparam int COL_RS2 = 26;
  localparam int COL_RS2_EN = 27;
  localparam int COL_RS2_FP = 28;
  localparam int COL_RS3 = 29;
  localparam int COL_RS3_EN = 30;
  localparam int COL_CALL = 31;
  localparam int COL_RET = 32;
  localparam int COL_INSN = 33;
  localparam int COL_EXC_OUT = 34;
  localparam int COL_CAUSE_OUT = 35;
  localparam int COLS = 36;

  localparam int FIELDS = 28;

  logic [63:0] vec_data[];
  int vec_count;

  // Load the vector file; a missing or short file ends the run
  function automatic void load_vectors(string path);
    int fd;
    int got;
    logic [63:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_jc_fe_dec: cannot open vector file %s", path);
    end
    got = $fscanf(fd, "%h", value);
    if (got != 1 || value == 0) begin
      $fatal(1, "tb_jc_fe_dec: no vector count in %s", path);
    end
    vec_count = int'(value);
    vec_data  = new[vec_count * COLS];
    for (int row = 0; row < vec_count; row++) begin
      for (int col = 0; col < COLS; col++) begin
        got = $fscanf(fd, "%h", value);
        if (got != 1) begin
          $fatal(1, "tb_jc_fe_dec: %s ends at vector %0d column %0d", path, row, col);
        end
        vec_data[row*COLS+col] = value;
      end
      if (vec_data[row*COLS+COL_INDEX] != 64'(row)) begin
        $fatal(1, "tb_jc_fe_dec: vector %0d out of order", row);
      end
    end
    $fclose(fd);
  endfunction

  function automatic logic [63:0] vec(int row, int col);
    return vec_data[row*COLS+col];
  endfunction

  // Expected micro-op of a vector, packed by the shared layout
  function automatic logic [DU_W-1:0] expected_uop(int row);
    logic [DU_W-1:0] uop;
    uop = '0;
    uop[DU_FU_LSB+:DU_FU_W] = vec(row, COL_FU) [DU_FU_W-1:0];
    uop[DU_OP_LSB+:DU_OP_W] = vec(row, COL_OP) [DU_OP_W-1:0];
    uop[DU_WORD_BIT] = vec(row, COL_WORD) [0];
    uop[DU_FMT_BIT] = vec(row, COL_FMT) [0];
    uop[DU_RM_LSB+:DU_RM_W] = vec(row, COL_RM) [DU_RM_W-1:0];
    uop[DU_CVT_LSB+:DU_CVT_W] = vec(row, COL_CVT) [DU_CVT_W-1:0];
    uop[DU_USE_IMM_BIT] = vec(row, COL_USE_IMM) [0];
    uop[DU_IMM_LSB+:DU_IMM_W] = vec(row, COL_IMM) [DU_IMM_W-1:0];
    uop[DU_RD_LSB+:AREG_W] = vec(row, COL_RD) [AREG_W-1:0];
    uop[DU_RD_WE_BIT] = vec(row, COL_RD_WE) [0];
    uop[DU_RD_FP_BIT] = vec(row, COL_RD_FP) [0];
    uop[DU_RS1_LSB+:AREG_W] = vec(row, COL_RS1) [AREG_W-1:0];
    uop[DU_RS1_EN_BIT] = vec(row, COL_RS1_EN) [0];
    uop[DU_RS1_FP_BIT] = vec(row, COL_RS1_FP) [0];
    uop[DU_RS2_LSB+:AREG_W] = vec(row, COL_RS2) [AREG_W-1:0];
    uop[DU_RS2_EN_BIT] = vec(row, COL_RS2_EN) [0];
    uop[DU_RS2_FP_BIT] = vec(row, COL_RS2_FP) [0];
    uop[DU_RS3_LSB+:AREG_W] = vec(row, COL_RS3) [AREG_W-1:0];
    uop[DU_RS3_EN_BIT] = vec(row, COL_RS3_EN) [0];
    uop[DU_RVC_BIT] = vec(row, COL_IS16) [0];
    uop[DU_PC_LSB+:PC_W] = vec(row, COL_PC) [PC_W-1:0];
    uop[DU_INSN_LSB+:INSN_W] = vec(row, COL_INSN) [INSN_W-1:0];
    uop[DU_EXC_BIT] = vec(row, COL_EXC_OUT) [0];
    uop[DU_CAUSE_LSB+:CAUSE_W] = vec(row, COL_CAUSE_OUT) [CAUSE_W-1:0];
    uop[DU_PRED_TAKEN_BIT] = vec(row, COL_PRED_TAKEN) [0];
    uop[DU_PRED_TARGET_LSB+:PC_W] = vec(row, COL_PRED_TARGET) [PC_W-1:0];
    uop[DU_BPQ_LSB+:BPQ_IDX_W] = vec(row, COL_BPQ) [BPQ_IDX_W-1:0];
    uop[DU_CALL_BIT] = vec(row, COL_CALL) [0];
    uop[DU_RET_BIT] = vec(row, COL_RET) [0];
    return uop;
  endfunction

  // Field table of the layout, for reports
  function automatic string field_name(int field);
    case (field)
      0: return "FU";
      1: return "OP";
      2: return "WORD";
      3: return "FMT";
      4: return "RM";
      5: return "CVT";
      6: return "USE_IMM";
      7: return "IMM";
      8: return "RD";
      9: return "RD_WE";
      10: return "RD_FP";
      11: return "RS1";
      12: return "RS1_EN";
      13: return "RS1_FP";
      14: return "RS2";
      15: return "RS2_EN";
      16: return "RS2_FP";
      17: return "RS3";
      18: return "RS3_EN";
      19: return "RVC";
      20: return "PC";
      21: return "INSN";
      22: return "EXC";
      23: return "CAUSE";
      24: return "PRED_TAKEN";
      25: return "PRED_TARGET";
      26: return "BPQ";
      default: return "CALL_RET";
    endcase
  endfunction

  function automatic int field_lsb(int field);
    case (field)
      0: return DU_FU_LSB;
      1: return DU_OP_LSB;
      2: return DU_WORD_BIT;
      3: return DU_FMT_BIT;
      4: return DU_RM_LSB;
      5: return DU_CVT_LSB;
      6: return DU_USE_IMM_BIT;
      7: return DU_IMM_LSB;
      8: return DU_RD_LSB;
      9: return DU_RD_WE_BIT;
      10: return DU_RD_FP_BIT;
      11: return DU_RS1_LSB;
      12: return DU_RS1_EN_BIT;
      13: return DU_RS1_FP_BIT;
      14: return DU_RS2_LSB;
      15: return DU_RS2_EN_BIT;
      16: return DU_RS2_FP_BIT;
      17: return DU_RS3_LSB;
      18: return DU_RS3_EN_BIT;
      19: return DU_RVC_BIT;
      20: return DU_PC_LSB;
      21: return DU_INSN_LSB;
      22: return DU_EXC_BIT;
      23: return DU_CAUSE_LSB;
      24: return DU_PRED_TAKEN_BIT;
      25: return DU_PRED_TARGET_LSB;
      26: return DU_BPQ_LSB;
      default: return DU_CALL_BIT;
    endcase
  endfunction

  function automatic int field_width(int field);
    case (field)
      0: return DU_FU_W;
      1: return DU_OP_W;
      4: return DU_RM_W;
      5: return DU_CVT_W;
      7: return DU_IMM_W;
      8, 11, 14, 17: return AREG_W;
      20, 25: return PC_W;
      21: return INSN_W;
      23: return CAUSE_W;
      26: return BPQ_IDX_W;
      27: return 2;
      default: return 1;
    endcase
  endfunction

  // Report every field that differs; return the count
  function automatic int report_uop(string where, logic [DU_W-1:0] got, logic [DU_W-1:0] want);
    int errors;
    logic [63:0] got_field;
    logic [63:0] want_field;
    errors = 0;
    for (int field = 0; field < FIELDS; field++) begin
      got_field  = '0;
      want_field = '0;
      for (int bit_index = 0; bit_index < field_width(field); bit_index++) begin
        got_field[bit_index]  = got[field_lsb(field)+bit_index];
        want_field[bit_index] = want[field_lsb(field)+bit_index];
      end
      if (got_field !== want_field) begin
        $display("tb_jc_fe_dec: %s: %s is %h, expected %h", where, field_name(field), got_field,
                 want_field);
        errors++;
      end
    end
    if (errors == 0 && got !== want) begin
      $display("tb_jc_fe_dec: %s: micro-op %h, expected %h", where, got, want);
      errors++;
    end
    return errors;
  endfunction

  // Seeded generator, the same on every simulator
  function automatic logic [63:0] next_random(ref logic [63:0] state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

endpackage
