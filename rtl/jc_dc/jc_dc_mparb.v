// Main pipe arbiter

module jc_dc_mparb (
    req_valid_i,
    req_set_i,
    req_rd_i,
    req_exact_i,
    req_wbb_i,
    req_wbset_i,
    inst_bi_i,
    mp0_valid_i,
    mp0_set_i,
    mp0_wr_i,
    mp0_writer_i,
    mp0_wbb_i,
    mp1_valid_i,
    mp1_set_i,
    mp1_writer_i,
    wbb_free_i,
    grant_o
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  localparam CNT_W = 4;

  // One request per operation kind, in priority order
  input wire [DC_REQ_N-1:0] req_valid_i;
  input wire [DC_REQ_N*L1D_SET_W-1:0] req_set_i;
  input wire [DC_REQ_N*L1D_BANKS-1:0] req_rd_i;
  input wire [DC_REQ_N-1:0] req_exact_i;
  input wire [DC_REQ_N-1:0] req_wbb_i;
  input wire [DC_REQ_N-1:0] req_wbset_i;
  input wire inst_bi_i;

  // Operations ahead in MP0 and MP1
  input wire mp0_valid_i;
  input wire [L1D_SET_W-1:0] mp0_set_i;
  input wire [L1D_BANKS-1:0] mp0_wr_i;
  input wire mp0_writer_i;
  input wire mp0_wbb_i;
  input wire mp1_valid_i;
  input wire [L1D_SET_W-1:0] mp1_set_i;
  input wire mp1_writer_i;
  input wire [CNT_W-1:0] wbb_free_i;

  output wire [DC_REQ_N-1:0] grant_o;

  reg [DC_REQ_N-1:0] ok;
  reg hold_drain;
  integer req;

  // Wait for banks, for exact dirty bits and for a write-back entry
  always @(*) begin : p_ok
    reg [L1D_SET_W-1:0] set;
    reg bank_clash;
    reg dirty_clash;
    reg wbb_short;
    hold_drain = 1'b0;
    for (req = 0; req < DC_REQ_N; req = req + 1) begin
      set = req_set_i[req*L1D_SET_W+:L1D_SET_W];
      bank_clash = mp0_valid_i && (|(req_rd_i[req*L1D_BANKS+:L1D_BANKS] & mp0_wr_i));
      dirty_clash = req_exact_i[req] && ((mp0_valid_i && mp0_writer_i && (mp0_set_i == set)) ||
          (mp1_valid_i && mp1_writer_i && (mp1_set_i == set)));
      wbb_short = req_wbb_i[req] && ((wbb_free_i == {CNT_W{1'b0}}) ||
          ((wbb_free_i == {{(CNT_W - 1) {1'b0}}, 1'b1}) && mp0_valid_i && mp0_wbb_i));
      ok[req] = req_valid_i[req] && !bank_clash && !dirty_clash && !wbb_short && !req_wbset_i[req] &&
          !((req[DC_OP_W-1:0] == DC_OP_INSTALL) && inst_bi_i);
      if ((req < DC_OP_DRAIN) && req_valid_i[req] && (dirty_clash || bank_clash)) begin
        hold_drain = 1'b1;
      end
    end
  end

  // Drains and walks wait while an earlier kind waits for a bank or for a drain to leave its set
  wire [DC_REQ_N-1:0] eligible = ok & ~((hold_drain ? {{(DC_REQ_N - 2) {1'b0}}, 2'b11} :
      {DC_REQ_N{1'b0}}) << DC_OP_DRAIN);

  assign grant_o = eligible & (~eligible + {{(DC_REQ_N - 1) {1'b0}}, 1'b1});

endmodule
