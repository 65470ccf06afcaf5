// Data cache testbench definitions

package jc_dc_tb_pkg;

  // Load status, as the unit document gives it
  localparam logic [2:0] ST_HIT = 3'd0;
  localparam logic [2:0] ST_MISS = 3'd1;
  localparam logic [2:0] ST_REPLAY = 3'd2;
  localparam logic [2:0] ST_INV = 3'd3;
  localparam logic [2:0] ST_POISON = 3'd4;
  localparam logic [2:0] ST_ERR = 3'd5;
  // Not a unit code: the bench's record of a fill response with the error
  localparam logic [2:0] ST_FAULT = 3'd7;

  // Locked access kinds
  localparam logic [1:0] LK_LR = 2'd0;
  localparam logic [1:0] LK_SC = 2'd1;
  localparam logic [1:0] LK_AMO = 2'd2;

  // AMO operations that the bench performs as jc_lsu
  localparam int AMO_SWAP = 0;
  localparam int AMO_ADD = 1;
  localparam int AMO_XOR = 2;
  localparam int AMO_AND = 3;
  localparam int AMO_OR = 4;
  localparam int AMO_MIN = 5;
  localparam int AMO_MAX = 6;
  localparam int AMO_MINU = 7;
  localparam int AMO_MAXU = 8;

  // Error event codes of ERR_STATUS
  localparam logic [3:0] EV_CORRECTED = 4'd1;
  localparam logic [3:0] EV_REFETCHED = 4'd2;
  localparam logic [3:0] EV_WB_POISON = 4'd4;
  localparam logic [3:0] EV_TAG_LOSS = 4'd5;
  localparam logic [3:0] EV_BUS_ST_FILL = 4'd8;
  localparam logic [3:0] EV_BUS_FAULT = 4'd9;

  // AMO result on the old value, 32-bit forms on the low word
  function automatic logic [63:0] amo_calc(int op, bit word, logic [63:0] old_v, logic [63:0] src);
    logic signed [63:0] a = word ? {{32{old_v[31]}}, old_v[31:0]} : old_v;
    logic signed [63:0] b = word ? {{32{src[31]}}, src[31:0]} : src;
    logic [63:0] ua = word ? {32'd0, old_v[31:0]} : old_v;
    logic [63:0] ub = word ? {32'd0, src[31:0]} : src;
    case (op)
      AMO_SWAP: return src;
      AMO_ADD: return old_v + src;
      AMO_XOR: return old_v ^ src;
      AMO_AND: return old_v & src;
      AMO_OR: return old_v | src;
      AMO_MIN: return (a < b) ? old_v : src;
      AMO_MAX: return (a > b) ? old_v : src;
      AMO_MINU: return (ua < ub) ? old_v : src;
      default: return (ua > ub) ? old_v : src;
    endcase
  endfunction

endpackage
