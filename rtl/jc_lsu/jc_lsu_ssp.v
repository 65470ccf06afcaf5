// Store-set predictor: SSIT indexed by PC and LFST per store set, per hart

module jc_lsu_ssp #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    ds_valid_i,
    ds_load_i,
    ds_store_i,
    ds_hart_i,
    ds_ssidx_i,
    ds_lq_i,
    ds_sq_i,
    tr_valid_i,
    tr_hart_i,
    tr_load_i,
    tr_store_i,
    ssd_valid_o,
    ssd_lq_o,
    ssd_sq_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NH = NUM_HARTS;
  localparam L = LSU_LANES;

  input wire clk_i;
  input wire rst_ni;

  // Dispatched group, one cycle after dispatch
  input wire [L-1:0] ds_valid_i;
  input wire [L-1:0] ds_load_i;
  input wire [L-1:0] ds_store_i;
  input wire [HART_W-1:0] ds_hart_i;
  input wire [L*SSIT_W-1:0] ds_ssidx_i;
  input wire [L*LQ_IDX_W-1:0] ds_lq_i;
  input wire [L*SQ_IDX_W-1:0] ds_sq_i;

  // Training by an ordering violation
  input wire tr_valid_i;
  input wire [HART_W-1:0] tr_hart_i;
  input wire [SSIT_W-1:0] tr_load_i;
  input wire [SSIT_W-1:0] tr_store_i;

  // Predicted dependences of loads
  output reg [L-1:0] ssd_valid_o;
  output wire [L*LQ_IDX_W-1:0] ssd_lq_o;
  output reg [L*SQ_IDX_W-1:0] ssd_sq_o;

  // Tables are laid out for two harts; with one hart the upper half is never addressed
  localparam TH = MAX_HARTS;

  reg [TH*SSIT_N-1:0] ssit_v_q;
  reg [TH*SSIT_N*SSID_W-1:0] ssit_id_q;
  reg [TH*SSID_N-1:0] lfst_v_q;
  reg [TH*SSID_N*SQ_IDX_W-1:0] lfst_sq_q;
  wire [HART_W-1:0] ds_h = (NH > 1) ? ds_hart_i : {HART_W{1'b0}};
  wire [HART_W-1:0] tr_h = (NH > 1) ? tr_hart_i : {HART_W{1'b0}};
  reg [SSP_CLEAR_W-1:0] clear_q;

  // Look up the group in lane order; a store of an earlier lane is seen by later loads
  reg [TH*SSID_N-1:0] lfst_v_nx;
  reg [TH*SSID_N*SQ_IDX_W-1:0] lfst_sq_nx;
  reg [SSIT_W-1:0] pc;
  reg [SSID_W-1:0] sid;
  reg [HART_W+SSIT_W-1:0] base;
  reg [HART_W+SSID_W-1:0] fi;
  integer k;
  always @* begin
    lfst_v_nx = lfst_v_q;
    lfst_sq_nx = lfst_sq_q;
    ssd_valid_o = {L{1'b0}};
    ssd_sq_o = {L * SQ_IDX_W{1'b0}};
    for (k = 0; k < L; k = k + 1) begin
      pc   = ds_ssidx_i[k*SSIT_W+:SSIT_W];
      base = {ds_h, pc};
      sid  = ssit_id_q[base*SSID_W+:SSID_W];
      fi   = {ds_h, sid};
      if (ds_valid_i[k] && ssit_v_q[base]) begin
        if (ds_load_i[k] && lfst_v_nx[fi]) begin
          ssd_valid_o[k] = 1'b1;
          ssd_sq_o[k*SQ_IDX_W+:SQ_IDX_W] = lfst_sq_nx[fi*SQ_IDX_W+:SQ_IDX_W];
        end
        if (ds_store_i[k]) begin
          lfst_v_nx[fi] = 1'b1;
          lfst_sq_nx[fi*SQ_IDX_W+:SQ_IDX_W] = ds_sq_i[k*SQ_IDX_W+:SQ_IDX_W];
        end
      end
    end
  end
  assign ssd_lq_o = ds_lq_i;

  // Register the training pair, which is not urgent
  reg tr_v_q;
  reg [HART_W-1:0] tr_h_q;
  reg [SSIT_W-1:0] tr_load_q;
  reg [SSIT_W-1:0] tr_store_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tr_v_q <= 1'b0;
    end else begin
      tr_v_q <= tr_valid_i;
    end
  end

  always @(posedge clk_i) begin
    tr_h_q     <= tr_h;
    tr_load_q  <= tr_load_i;
    tr_store_q <= tr_store_i;
  end

  // Training: join the load and the store in one set, the lower set number wins
  wire [SSIT_W+HART_W-1:0] tl = {tr_h_q, tr_load_q};
  wire [SSIT_W+HART_W-1:0] ts = {tr_h_q, tr_store_q};
  wire lv = ssit_v_q[tl];
  wire sv = ssit_v_q[ts];
  wire [SSID_W-1:0] lid = ssit_id_q[tl*SSID_W+:SSID_W];
  wire [SSID_W-1:0] sidt = ssit_id_q[ts*SSID_W+:SSID_W];
  reg [SSID_W-1:0] joined;
  always @* begin
    if (lv && sv) begin
      joined = (lid < sidt) ? lid : sidt;
    end else if (lv) begin
      joined = lid;
    end else if (sv) begin
      joined = sidt;
    end else begin
      joined = tr_load_q[SSID_W-1:0];
    end
  end

  // Clear every set now and then so that stale dependences die out
  wire clear_now = (clear_q == {SSP_CLEAR_W{1'b1}});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ssit_v_q <= {TH * SSIT_N{1'b0}};
      lfst_v_q <= {TH * SSID_N{1'b0}};
      clear_q  <= {SSP_CLEAR_W{1'b0}};
    end else begin
      clear_q  <= clear_q + 1'b1;
      lfst_v_q <= lfst_v_nx;
      if (clear_now) begin
        ssit_v_q <= {TH * SSIT_N{1'b0}};
        lfst_v_q <= {TH * SSID_N{1'b0}};
      end else if (tr_v_q) begin
        ssit_v_q[tl] <= 1'b1;
        ssit_v_q[ts] <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    lfst_sq_q <= lfst_sq_nx;
    if (tr_v_q) begin
      ssit_id_q[tl*SSID_W+:SSID_W] <= joined;
      ssit_id_q[ts*SSID_W+:SSID_W] <= joined;
    end
  end

endmodule
