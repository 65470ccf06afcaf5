// PMP check of one access

module jc_mmu_pmp_chk (
    state_i,
    priv_i,
    acc_i,
    block_i,
    words_i,
    word_ok_o,
    ok_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_mmu_defs.vh"

  // Entries of the access's hart
  input wire [PMP_HART_W-1:0] state_i;

  // Effective privilege and access kind
  input wire [1:0] priv_i;
  input wire [ACC_W-1:0] acc_i;

  // 16-byte block and the 4-byte words that the access covers
  input wire [BLOCK_ADDR_W-1:0] block_i;
  input wire [PMP_WORDS-1:0] words_i;

  // Each word as an access of its own, and the whole access
  output reg [PMP_WORDS-1:0] word_ok_o;
  output reg ok_o;

  localparam WORD_W = 2;
  localparam HI_W = PMP_ADDR_W - WORD_W;

  // Words of the block at or above a word offset, and the word at it
  function [PMP_WORDS-1:0] at_or_above;
    input [WORD_W-1:0] lo;
    begin
      case (lo)
        2'd0: at_or_above = 4'b1111;
        2'd1: at_or_above = 4'b1110;
        2'd2: at_or_above = 4'b1100;
        default: at_or_above = 4'b1000;
      endcase
    end
  endfunction

  function [PMP_WORDS-1:0] word_at;
    input [WORD_W-1:0] lo;
    begin
      word_at = {{(PMP_WORDS - 1) {1'b0}}, 1'b1} << lo;
    end
  endfunction

  // Match of every entry on every word of the block
  reg [PMP_N*PMP_WORDS-1:0] match;
  reg [PMP_WORDS-1:0] ge_prev;
  reg [PMP_WORDS-1:0] ge_this;
  reg [PMP_WORDS-1:0] napot_lo;
  reg [1:0] amode;
  reg [PMP_ADDR_W-1:0] addr;
  reg [PMP_ADDR_W-1:0] mask;
  reg hi_gt;
  reg hi_eq;
  reg napot_hi;
  integer i;

  always @(*) begin
    match   = {PMP_N * PMP_WORDS{1'b0}};
    ge_prev = {PMP_WORDS{1'b1}};
    for (i = 0; i < PMP_N; i = i + 1) begin
      amode = state_i[i*PMP_ENTRY_W+PMP_CFG_A_LSB+:2];
      addr = state_i[i*PMP_ENTRY_W+PMP_CFG_W+:PMP_ADDR_W];
      mask = state_i[i*PMP_ENTRY_W+PMP_CFG_W+PMP_ADDR_W+:PMP_ADDR_W];
      hi_gt = block_i > addr[PMP_ADDR_W-1:WORD_W];
      hi_eq = block_i == addr[PMP_ADDR_W-1:WORD_W];
      napot_hi = ((block_i ^ addr[PMP_ADDR_W-1:WORD_W]) & ~mask[PMP_ADDR_W-1:WORD_W]) ==
          {HI_W{1'b0}};
      ge_this = {PMP_WORDS{hi_gt}} | ({PMP_WORDS{hi_eq}} & at_or_above(addr[WORD_W-1:0]));
      if (mask[1]) napot_lo = {PMP_WORDS{1'b1}};
      else if (mask[0]) napot_lo = addr[1] ? 4'b1100 : 4'b0011;
      else napot_lo = word_at(addr[WORD_W-1:0]);
      case (amode)
        PMP_A_TOR: match[i*PMP_WORDS+:PMP_WORDS] = ge_prev & ~ge_this;
        PMP_A_NA4: match[i*PMP_WORDS+:PMP_WORDS] = {PMP_WORDS{hi_eq}} & word_at(addr[WORD_W-1:0]);
        PMP_A_NAPOT: match[i*PMP_WORDS+:PMP_WORDS] = {PMP_WORDS{napot_hi}} & napot_lo;
        default: match[i*PMP_WORDS+:PMP_WORDS] = {PMP_WORDS{1'b0}};
      endcase
      ge_prev = ge_this;
    end
  end

  // Permission of an entry for this access
  function entry_allows;
    input [PMP_CFG_W-1:0] cfg_in;
    input [1:0] priv;
    input [ACC_W-1:0] acc;
    reg rwx;
    begin
      case (acc)
        ACC_FETCH: rwx = cfg_in[PMP_CFG_X];
        ACC_LOAD:  rwx = cfg_in[PMP_CFG_R];
        default:   rwx = cfg_in[PMP_CFG_WR];
      endcase
      entry_allows = (priv == PRIV_M && !cfg_in[PMP_CFG_L]) || rwx;
    end
  endfunction

  // Permission of every entry for this access
  reg [PMP_N-1:0] allow;
  integer e;

  always @(*) begin
    for (e = 0; e < PMP_N; e = e + 1) begin
      allow[e] = entry_allows(state_i[e*PMP_ENTRY_W+:PMP_CFG_W], priv_i, acc_i);
    end
  end

  // Lowest matching entry decides, no match allows M only
  reg [PMP_WORDS-1:0] word_found;
  reg found;
  reg [PMP_WORDS-1:0] m;
  integer j;

  always @(*) begin
    word_ok_o = {PMP_WORDS{priv_i == PRIV_M}};
    word_found = {PMP_WORDS{1'b0}};
    ok_o = (priv_i == PRIV_M);
    found = 1'b0;
    for (j = 0; j < PMP_N; j = j + 1) begin
      m = match[j*PMP_WORDS+:PMP_WORDS];
      word_ok_o = (word_ok_o & ~(m & ~word_found)) | (m & ~word_found & {PMP_WORDS{allow[j]}});
      word_found = word_found | m;
      if (!found && |(m & words_i)) begin
        found = 1'b1;
        ok_o  = (&(m | ~words_i)) && allow[j];
      end
    end
  end

endmodule
