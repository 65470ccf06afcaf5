// Provider and alternate selection for training

module jc_bp_tage_sel (
    rows_i,
    tags_i,
    pos_i,
    bim_taken_i,
    way_o,
    prov_o,
    prov_ctr_o,
    prov_u_o,
    prov_pred_o,
    alt_pred_o,
    pred_o
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  localparam TSEL_W = 3;

  input wire [BP_TAGE_N*BP_TROW_W-1:0] rows_i;
  input wire [BP_TAGE_N*BP_TAGE_TAG_W-1:0] tags_i;
  input wire [BP_POS_W-1:0] pos_i;
  input wire bim_taken_i;
  output reg [BP_TAGE_N-1:0] way_o;
  output reg [TSEL_W-1:0] prov_o;
  output reg [BP_TAGE_CTR_W-1:0] prov_ctr_o;
  output reg [BP_TAGE_U_W-1:0] prov_u_o;
  output wire prov_pred_o;
  output reg alt_pred_o;
  output wire pred_o;

  reg [BP_TAGE_N-1:0] hit;
  reg [TSEL_W-1:0] alt_sel;
  reg [BP_TE_W-1:0] entry;
  reg match;
  reg [BP_TAGE_CTR_W-1:0] alt_ctr;
  integer table_index;
  integer way_index;

  // Match tag and position per way, the lower way first
  always @(*) begin
    hit   = {BP_TAGE_N{1'b0}};
    way_o = {BP_TAGE_N{1'b0}};
    entry = {BP_TE_W{1'b0}};
    match = 1'b0;
    for (table_index = 0; table_index < BP_TAGE_N; table_index = table_index + 1) begin
      for (way_index = BP_TAGE_WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
        entry = rows_i[(table_index*BP_TAGE_WAYS+way_index)*BP_TE_W+:BP_TE_W];
        match = entry[BP_TE_VALID_BIT] &&
            (entry[BP_TE_TAG_LSB+:BP_TAGE_TAG_W] == tags_i[table_index*BP_TAGE_TAG_W+:BP_TAGE_TAG_W]) &&
            (entry[BP_TE_POS_LSB+:BP_POS_W] == pos_i);
        if (match) begin
          hit[table_index]   = 1'b1;
          way_o[table_index] = (way_index != 0);
        end
      end
    end
  end

  // Longest hit provides, the next longest is the alternate
  always @(*) begin
    prov_o = {TSEL_W{1'b0}};
    alt_sel = {TSEL_W{1'b0}};
    prov_ctr_o = {BP_TAGE_CTR_W{1'b0}};
    prov_u_o = {BP_TAGE_U_W{1'b0}};
    alt_ctr = {BP_TAGE_CTR_W{1'b0}};
    for (table_index = 0; table_index < BP_TAGE_N; table_index = table_index + 1) begin
      if (hit[table_index]) begin
        alt_sel = prov_o;
        alt_ctr = prov_ctr_o;
        prov_o = table_index[TSEL_W-1:0] + 1'b1;
        prov_ctr_o = rows_i[(table_index*BP_TAGE_WAYS+way_o[table_index])*BP_TE_W+BP_TE_CTR_LSB+:BP_TAGE_CTR_W];
        prov_u_o = rows_i[(table_index*BP_TAGE_WAYS+way_o[table_index])*BP_TE_W+BP_TE_U_LSB+:BP_TAGE_U_W];
      end
    end
    alt_pred_o = (alt_sel == {TSEL_W{1'b0}}) ? bim_taken_i : alt_ctr[BP_TAGE_CTR_W-1];
  end

  // Take the alternate while the provider is new and weak
  wire prov_weak = (prov_ctr_o == 3'd3) || (prov_ctr_o == 3'd4);
  wire prov_new = prov_weak && (prov_u_o == {BP_TAGE_U_W{1'b0}});

  assign prov_pred_o = prov_ctr_o[BP_TAGE_CTR_W-1];
  assign pred_o = (prov_o == {TSEL_W{1'b0}}) ? bim_taken_i : (prov_new ? alt_pred_o : prov_pred_o);

endmodule
