// Bimodal and tagged direction tables

module jc_bp_tage (
    clk_i,
    rst_ni,
    init_i,
    init_addr_i,
    lk_en_i,
    lk_blk_i,
    lk_hist_i,
    lk_ok_o,
    lk_idx_o,
    lk_tag_o,
    lk_rows_o,
    lk_brow_o,
    lk_pred_o,
    lk_bim_taken_o,
    tr_en_i,
    tr_blk_i,
    tr_pos_i,
    tr_taken_i,
    tr_idx_i,
    tr_tag_i,
    tr_rows_i,
    tr_brow_i
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  localparam TSEL_W = 3;
  localparam IDX_ALL_W = BP_TAGE_N * BP_TAGE_IDX_W;
  localparam TAG_ALL_W = BP_TAGE_N * BP_TAGE_TAG_W;
  localparam ROWS_ALL_W = BP_TAGE_N * BP_TROW_W;

  input wire clk_i;
  input wire rst_ni;

  // Initialization sweep
  input wire init_i;
  input wire [BP_INIT_W-1:0] init_addr_i;

  // Lookup in F1, results in F2
  input wire lk_en_i;
  input wire [BP_TAGE_BLK_W-1:0] lk_blk_i;
  input wire [BP_HIST_W-1:0] lk_hist_i;
  output wire lk_ok_o;
  output wire [IDX_ALL_W-1:0] lk_idx_o;
  output wire [TAG_ALL_W-1:0] lk_tag_o;
  output wire [ROWS_ALL_W-1:0] lk_rows_o;
  output wire [BP_BIM_ROW_W-1:0] lk_brow_o;
  output wire [BP_POS_N-1:0] lk_pred_o;
  output wire [BP_POS_N-1:0] lk_bim_taken_o;

  // Training of one conditional branch
  input wire tr_en_i;
  input wire [BP_BIM_BLK_W-1:0] tr_blk_i;
  input wire [BP_POS_W-1:0] tr_pos_i;
  input wire tr_taken_i;
  input wire [IDX_ALL_W-1:0] tr_idx_i;
  input wire [TAG_ALL_W-1:0] tr_tag_i;
  input wire [ROWS_ALL_W-1:0] tr_rows_i;
  input wire [BP_BIM_ROW_W-1:0] tr_brow_i;

  // Lookup indices and tags
  wire [IDX_ALL_W-1:0] tg_idx_f1;
  wire [TAG_ALL_W-1:0] tg_tag_f1;
  wire [BP_BIM_IDX_W-1:0] tg_bidx_f1 = lk_blk_i[BP_BIM_SLOT_W+:BP_BIM_IDX_W];

  genvar tbl;
  generate
    for (tbl = 0; tbl < BP_TAGE_N; tbl = tbl + 1) begin : g_hash
      localparam HLEN = BP_TAGE_HLEN[8*tbl+:8];
      wire [BP_TAGE_IDX_W-1:0] fold_idx;
      wire [BP_TAGE_TAG_W-1:0] fold_tag;

      jc_bp_fold #(
          .IN_W (HLEN),
          .OUT_W(BP_TAGE_IDX_W)
      ) u_fold_idx (
          .hist_i(lk_hist_i[HLEN-1:0]),
          .fold_o(fold_idx)
      );

      jc_bp_fold #(
          .IN_W (HLEN),
          .OUT_W(BP_TAGE_TAG_W)
      ) u_fold_tag (
          .hist_i(lk_hist_i[HLEN-1:0]),
          .fold_o(fold_tag)
      );

      assign tg_idx_f1[tbl*BP_TAGE_IDX_W+:BP_TAGE_IDX_W] = lk_blk_i[8:0] ^ lk_blk_i[17:9] ^ fold_idx;
      assign tg_tag_f1[tbl*BP_TAGE_TAG_W+:BP_TAGE_TAG_W] = lk_blk_i[18:9] ^ fold_tag ^ {fold_idx, 1'b0};
    end
  endgenerate

  // F1 to F2
  reg tg_ok_f2;
  reg [IDX_ALL_W-1:0] tg_idx_f2;
  reg [TAG_ALL_W-1:0] tg_tag_f2;
  reg [BP_BIM_SLOT_W-1:0] tg_slot_f2;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tg_ok_f2 <= 1'b0;
    end else begin
      tg_ok_f2 <= lk_en_i && !init_i;
    end
  end

  always @(posedge clk_i) begin
    if (lk_en_i) begin
      tg_idx_f2  <= tg_idx_f1;
      tg_tag_f2  <= tg_tag_f1;
      tg_slot_f2 <= lk_blk_i[BP_BIM_SLOT_W-1:0];
    end
  end

  // Training writes, held as the last write of each table
  reg [BP_TAGE_N-1:0] tg_we_c2;
  reg [BP_TAGE_N-1:0] tg_lw_ok_c2;
  reg [IDX_ALL_W-1:0] tg_lw_idx_c2;
  reg [ROWS_ALL_W-1:0] tg_lw_row_c2;
  reg tg_bwe_c2;
  reg tg_lw_bok_c2;
  reg [BP_BIM_IDX_W-1:0] tg_lw_bidx_c2;
  reg [BP_BIM_ROW_W-1:0] tg_lw_brow_c2;

  // Tables
  wire [ROWS_ALL_W-1:0] tg_rows_f2;
  wire [BP_BIM_ROW_W-1:0] tg_brow_f2;

  generate
    for (tbl = 0; tbl < BP_TAGE_N; tbl = tbl + 1) begin : g_table
      jc_ram_1r1w #(
          .DEPTH(BP_TAGE_ROWS),
          .WIDTH(BP_TROW_W)
      ) u_ram (
          .clk_i  (clk_i),
          .re_i   (lk_en_i),
          .raddr_i(tg_idx_f1[tbl*BP_TAGE_IDX_W+:BP_TAGE_IDX_W]),
          .rdata_o(tg_rows_f2[tbl*BP_TROW_W+:BP_TROW_W]),
          .we_i   (init_i || tg_we_c2[tbl]),
          .waddr_i(init_i ? init_addr_i : tg_lw_idx_c2[tbl*BP_TAGE_IDX_W+:BP_TAGE_IDX_W]),
          .wdata_i(init_i ? {BP_TROW_W{1'b0}} : tg_lw_row_c2[tbl*BP_TROW_W+:BP_TROW_W])
      );
    end
  endgenerate

  jc_ram_1r1w #(
      .DEPTH(BP_BIM_ROWS),
      .WIDTH(BP_BIM_ROW_W)
  ) u_bim_ram (
      .clk_i  (clk_i),
      .re_i   (lk_en_i),
      .raddr_i(tg_bidx_f1),
      .rdata_o(tg_brow_f2),
      .we_i   (init_i || tg_bwe_c2),
      .waddr_i(init_i ? init_addr_i[BP_BIM_IDX_W-1:0] : tg_lw_bidx_c2),
      .wdata_i(init_i ? BP_BIM_INIT : tg_lw_brow_c2)
  );

  // Ignore rows read before the sweep finished
  assign lk_ok_o   = tg_ok_f2;
  assign lk_idx_o  = tg_idx_f2;
  assign lk_tag_o  = tg_tag_f2;
  assign lk_rows_o = tg_ok_f2 ? tg_rows_f2 : {ROWS_ALL_W{1'b0}};
  assign lk_brow_o = tg_ok_f2 ? tg_brow_f2 : BP_BIM_INIT;

  // Direction per position
  genvar pos;
  generate
    for (pos = 0; pos < BP_POS_N; pos = pos + 1) begin : g_pos
      wire bim_taken = lk_brow_o[(tg_slot_f2*BP_POS_N+pos)*2+1];
      jc_bp_tage_dir u_dir (
          .rows_i     (lk_rows_o),
          .tags_i     (tg_tag_f2),
          .pos_i      (pos[BP_POS_W-1:0]),
          .bim_taken_i(bim_taken),
          .pred_o     (lk_pred_o[pos])
      );

      assign lk_bim_taken_o[pos] = bim_taken;
    end
  endgenerate

  // Take a row from the last write of its table when that write went to the same row
  reg [ROWS_ALL_W-1:0] tg_view_c1;
  integer view_tbl;

  always @(*) begin
    for (view_tbl = 0; view_tbl < BP_TAGE_N; view_tbl = view_tbl + 1) begin
      if (tg_lw_ok_c2[view_tbl] &&
          (tg_lw_idx_c2[view_tbl*BP_TAGE_IDX_W+:BP_TAGE_IDX_W] ==
           tr_idx_i[view_tbl*BP_TAGE_IDX_W+:BP_TAGE_IDX_W])) begin
        tg_view_c1[view_tbl*BP_TROW_W+:BP_TROW_W] = tg_lw_row_c2[view_tbl*BP_TROW_W+:BP_TROW_W];
      end else begin
        tg_view_c1[view_tbl*BP_TROW_W+:BP_TROW_W] = tr_rows_i[view_tbl*BP_TROW_W+:BP_TROW_W];
      end
    end
  end

  wire [BP_BIM_IDX_W-1:0] tg_bidx_c1 = tr_blk_i[BP_BIM_SLOT_W+:BP_BIM_IDX_W];
  wire [BP_BIM_SLOT_W-1:0] tg_slot_c1 = tr_blk_i[BP_BIM_SLOT_W-1:0];
  wire [BP_BIM_ROW_W-1:0] tg_bview_c1 = (tg_lw_bok_c2 && (tg_lw_bidx_c2 == tg_bidx_c1)) ?
      tg_lw_brow_c2 : tr_brow_i;
  wire [BP_POS_W+BP_BIM_SLOT_W-1:0] tg_bctr_idx_c1 = {tg_slot_c1, tr_pos_i};
  wire [1:0] tg_bctr_c1 = tg_bview_c1[tg_bctr_idx_c1*2+:2];

  wire [BP_TAGE_N-1:0] tr_way;
  wire [TSEL_W-1:0] tr_prov;
  wire [BP_TAGE_CTR_W-1:0] tr_ctr;
  wire [BP_TAGE_U_W-1:0] tr_u;
  wire tr_prov_pred;
  wire tr_alt_pred;
  wire tr_pred;

  jc_bp_tage_sel u_tr_sel (
      .rows_i     (tg_view_c1),
      .tags_i     (tr_tag_i),
      .pos_i      (tr_pos_i),
      .bim_taken_i(tg_bctr_c1[1]),
      .way_o      (tr_way),
      .prov_o     (tr_prov),
      .prov_ctr_o (tr_ctr),
      .prov_u_o   (tr_u),
      .prov_pred_o(tr_prov_pred),
      .alt_pred_o (tr_alt_pred),
      .pred_o     (tr_pred)
  );

  // Updated provider counter and usefulness
  wire [BP_TAGE_CTR_W-1:0] tg_ctr_new = tr_taken_i ?
      ((tr_ctr == 3'd7) ? tr_ctr : tr_ctr + 1'b1) : ((tr_ctr == 3'd0) ? tr_ctr : tr_ctr - 1'b1);
  wire tg_u_up = (tr_prov_pred == tr_taken_i);
  wire [BP_TAGE_U_W-1:0] tg_u_new = (tr_prov_pred == tr_alt_pred) ? tr_u :
      (tg_u_up ? ((tr_u == 2'd3) ? tr_u : tr_u + 1'b1) : ((tr_u == 2'd0) ? tr_u : tr_u - 1'b1));
  wire tg_alloc = (tr_pred != tr_taken_i) && (tr_prov != BP_TAGE_N[TSEL_W-1:0]);

  // New rows
  reg [ROWS_ALL_W-1:0] tg_new_c1;
  reg [BP_TE_W-1:0] new_entry;
  reg alloc_done;
  reg [BP_TAGE_N-1:0] alloc_free;
  integer upd_tbl;
  integer upd_way;

  always @(*) begin
    tg_new_c1 = tg_view_c1;
    alloc_done = 1'b0;
    alloc_free = {BP_TAGE_N{1'b0}};
    new_entry = {BP_TE_W{1'b0}};
    new_entry[BP_TE_VALID_BIT] = 1'b1;
    new_entry[BP_TE_TAG_LSB+:BP_TAGE_TAG_W] = {BP_TAGE_TAG_W{1'b0}};
    new_entry[BP_TE_POS_LSB+:BP_POS_W] = tr_pos_i;
    new_entry[BP_TE_CTR_LSB+:BP_TAGE_CTR_W] = tr_taken_i ? 3'd4 : 3'd3;
    new_entry[BP_TE_U_LSB+:BP_TAGE_U_W] = 2'd0;

    for (upd_tbl = 0; upd_tbl < BP_TAGE_N; upd_tbl = upd_tbl + 1) begin
      // Provider counter and usefulness
      if (tr_prov == upd_tbl[TSEL_W-1:0] + 1'b1) begin
        tg_new_c1[(upd_tbl*BP_TAGE_WAYS+tr_way[upd_tbl])*BP_TE_W+BP_TE_CTR_LSB+:BP_TAGE_CTR_W] =
            tg_ctr_new;
        tg_new_c1[(upd_tbl*BP_TAGE_WAYS+tr_way[upd_tbl])*BP_TE_W+BP_TE_U_LSB+:BP_TAGE_U_W] = tg_u_new;
      end

      // Free ways of longer tables
      for (upd_way = 0; upd_way < BP_TAGE_WAYS; upd_way = upd_way + 1) begin
        if (!tg_view_c1[(upd_tbl*BP_TAGE_WAYS+upd_way)*BP_TE_W+BP_TE_VALID_BIT] ||
            (tg_view_c1[(upd_tbl*BP_TAGE_WAYS+upd_way)*BP_TE_W+BP_TE_U_LSB+:BP_TAGE_U_W] == 2'd0)) begin
          alloc_free[upd_tbl] = 1'b1;
        end
      end
    end

    // Allocate in the shortest longer table with a free way, an invalid way first
    for (upd_tbl = 0; upd_tbl < BP_TAGE_N; upd_tbl = upd_tbl + 1) begin
      if (tg_alloc && !alloc_done && (upd_tbl[TSEL_W-1:0] >= tr_prov) && alloc_free[upd_tbl]) begin
        alloc_done = 1'b1;
        new_entry[BP_TE_TAG_LSB+:BP_TAGE_TAG_W] = tr_tag_i[upd_tbl*BP_TAGE_TAG_W+:BP_TAGE_TAG_W];
        if (!tg_view_c1[(upd_tbl*BP_TAGE_WAYS)*BP_TE_W+BP_TE_VALID_BIT]) begin
          tg_new_c1[(upd_tbl*BP_TAGE_WAYS)*BP_TE_W+:BP_TE_W] = new_entry;
        end else if (!tg_view_c1[(upd_tbl*BP_TAGE_WAYS+1)*BP_TE_W+BP_TE_VALID_BIT]) begin
          tg_new_c1[(upd_tbl*BP_TAGE_WAYS+1)*BP_TE_W+:BP_TE_W] = new_entry;
        end else if (tg_view_c1[(upd_tbl*BP_TAGE_WAYS)*BP_TE_W+BP_TE_U_LSB+:BP_TAGE_U_W] == 2'd0) begin
          tg_new_c1[(upd_tbl*BP_TAGE_WAYS)*BP_TE_W+:BP_TE_W] = new_entry;
        end else begin
          tg_new_c1[(upd_tbl*BP_TAGE_WAYS+1)*BP_TE_W+:BP_TE_W] = new_entry;
        end
      end
    end

    // Age the longer tables when no way was free
    for (upd_tbl = 0; upd_tbl < BP_TAGE_N; upd_tbl = upd_tbl + 1) begin
      if (tg_alloc && !alloc_done && (upd_tbl[TSEL_W-1:0] >= tr_prov)) begin
        for (upd_way = 0; upd_way < BP_TAGE_WAYS; upd_way = upd_way + 1) begin
          if (tg_view_c1[(upd_tbl*BP_TAGE_WAYS+upd_way)*BP_TE_W+BP_TE_U_LSB+:BP_TAGE_U_W] != 2'd0) begin
            tg_new_c1[(upd_tbl*BP_TAGE_WAYS+upd_way)*BP_TE_W+BP_TE_U_LSB+:BP_TAGE_U_W] =
                tg_view_c1[(upd_tbl*BP_TAGE_WAYS+upd_way)*BP_TE_W+BP_TE_U_LSB+:BP_TAGE_U_W] - 1'b1;
          end
        end
      end
    end
  end

  // New bimodal row
  wire [1:0] tg_bctr_new = tr_taken_i ? ((tg_bctr_c1 == 2'd3) ? tg_bctr_c1 : tg_bctr_c1 + 1'b1) :
      ((tg_bctr_c1 == 2'd0) ? tg_bctr_c1 : tg_bctr_c1 - 1'b1);
  reg [BP_BIM_ROW_W-1:0] tg_bnew_c1;

  always @(*) begin
    tg_bnew_c1 = tg_bview_c1;
    tg_bnew_c1[tg_bctr_idx_c1*2+:2] = tg_bctr_new;
  end

  // Write only rows that change
  wire tg_tr_en = tr_en_i && !init_i;
  integer wr_tbl;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tg_we_c2 <= {BP_TAGE_N{1'b0}};
      tg_lw_ok_c2 <= {BP_TAGE_N{1'b0}};
      tg_bwe_c2 <= 1'b0;
      tg_lw_bok_c2 <= 1'b0;
    end else begin
      for (wr_tbl = 0; wr_tbl < BP_TAGE_N; wr_tbl = wr_tbl + 1) begin
        tg_we_c2[wr_tbl] <= tg_tr_en &&
            (tg_new_c1[wr_tbl*BP_TROW_W+:BP_TROW_W] != tg_view_c1[wr_tbl*BP_TROW_W+:BP_TROW_W]);
        if (tg_tr_en &&
            (tg_new_c1[wr_tbl*BP_TROW_W+:BP_TROW_W] != tg_view_c1[wr_tbl*BP_TROW_W+:BP_TROW_W])) begin
          tg_lw_ok_c2[wr_tbl] <= 1'b1;
        end
      end
      tg_bwe_c2 <= tg_tr_en && (tg_bnew_c1 != tg_bview_c1);
      if (tg_tr_en && (tg_bnew_c1 != tg_bview_c1)) begin
        tg_lw_bok_c2 <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    for (wr_tbl = 0; wr_tbl < BP_TAGE_N; wr_tbl = wr_tbl + 1) begin
      if (tg_tr_en &&
          (tg_new_c1[wr_tbl*BP_TROW_W+:BP_TROW_W] != tg_view_c1[wr_tbl*BP_TROW_W+:BP_TROW_W])) begin
        tg_lw_idx_c2[wr_tbl*BP_TAGE_IDX_W+:BP_TAGE_IDX_W] <=
            tr_idx_i[wr_tbl*BP_TAGE_IDX_W+:BP_TAGE_IDX_W];
        tg_lw_row_c2[wr_tbl*BP_TROW_W+:BP_TROW_W] <= tg_new_c1[wr_tbl*BP_TROW_W+:BP_TROW_W];
      end
    end
    if (tg_tr_en && (tg_bnew_c1 != tg_bview_c1)) begin
      tg_lw_bidx_c2 <= tg_bidx_c1;
      tg_lw_brow_c2 <= tg_bnew_c1;
    end
  end

endmodule
