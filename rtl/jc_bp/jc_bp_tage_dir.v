// Tagged direction of one position

module jc_bp_tage_dir (
    rows_i,
    tags_i,
    pos_i,
    bim_taken_i,
    pred_o
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  input wire [BP_TAGE_N*BP_TROW_W-1:0] rows_i;
  input wire [BP_TAGE_N*BP_TAGE_TAG_W-1:0] tags_i;
  input wire [BP_POS_W-1:0] pos_i;
  input wire bim_taken_i;
  output reg pred_o;

  reg hit;
  reg [BP_TAGE_CTR_W-1:0] hit_ctr;
  reg [BP_TAGE_U_W-1:0] hit_u;
  reg prov_found;
  reg alt_pred;
  reg [BP_TAGE_CTR_W-1:0] prov_ctr;
  reg [BP_TAGE_U_W-1:0] prov_u;
  integer table_index;
  integer way_index;

  // Longest hit provides, the one before it is the alternate
  always @(*) begin
    prov_found = 1'b0;
    alt_pred = bim_taken_i;
    prov_ctr = {BP_TAGE_CTR_W{1'b0}};
    prov_u = {BP_TAGE_U_W{1'b0}};
    hit = 1'b0;
    hit_ctr = {BP_TAGE_CTR_W{1'b0}};
    hit_u = {BP_TAGE_U_W{1'b0}};
    for (table_index = 0; table_index < BP_TAGE_N; table_index = table_index + 1) begin
      hit = 1'b0;
      for (way_index = BP_TAGE_WAYS - 1; way_index >= 0; way_index = way_index - 1) begin
        if (rows_i[(table_index*BP_TAGE_WAYS+way_index)*BP_TE_W+BP_TE_VALID_BIT] &&
            (rows_i[(table_index*BP_TAGE_WAYS+way_index)*BP_TE_W+BP_TE_TAG_LSB+:BP_TAGE_TAG_W] ==
             tags_i[table_index*BP_TAGE_TAG_W+:BP_TAGE_TAG_W]) &&
            (rows_i[(table_index*BP_TAGE_WAYS+way_index)*BP_TE_W+BP_TE_POS_LSB+:BP_POS_W] == pos_i)) begin
          hit = 1'b1;
          hit_ctr = rows_i[(table_index*BP_TAGE_WAYS+way_index)*BP_TE_W+BP_TE_CTR_LSB+:BP_TAGE_CTR_W];
          hit_u = rows_i[(table_index*BP_TAGE_WAYS+way_index)*BP_TE_W+BP_TE_U_LSB+:BP_TAGE_U_W];
        end
      end
      if (hit) begin
        if (prov_found) begin
          alt_pred = prov_ctr[BP_TAGE_CTR_W-1];
        end
        prov_found = 1'b1;
        prov_ctr = hit_ctr;
        prov_u = hit_u;
      end
    end

    // Take the alternate while the provider is new and weak
    if (!prov_found) begin
      pred_o = bim_taken_i;
    end else if (((prov_ctr == 3'd3) || (prov_ctr == 3'd4)) && (prov_u == {BP_TAGE_U_W{1'b0}})) begin
      pred_o = alt_pred;
    end else begin
      pred_o = prov_ctr[BP_TAGE_CTR_W-1];
    end
  end

endmodule
