// Branch target buffer

module jc_bp_btb (
    clk_i,
    rst_ni,
    init_i,
    init_addr_i,
    lk_en_i,
    lk_blk_i,
    lk_valid_o,
    lk_hit_o,
    lk_pos_o,
    lk_kind_o,
    lk_target_o,
    tr_en_i,
    tr_blk_i,
    tr_pos_i,
    tr_kind_i,
    tr_target_i,
    tr_hit_i,
    tr_valid_i,
    tr_wpos_i
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Initialization sweep
  input wire init_i;
  input wire [BP_BTB_SET_W-1:0] init_addr_i;

  // Lookup in F1, ways in F2
  input wire lk_en_i;
  input wire [BP_BLK_W-1:0] lk_blk_i;
  output wire [BP_BTB_WAYS-1:0] lk_valid_o;
  output wire [BP_BTB_WAYS-1:0] lk_hit_o;
  output wire [BP_BTB_WAYS*BP_POS_W-1:0] lk_pos_o;
  output wire [BP_BTB_WAYS*BR_KIND_W-1:0] lk_kind_o;
  output wire [BP_BTB_WAYS*PC_W-1:0] lk_target_o;

  // Training of one taken branch, with the ways seen by its lookup
  input wire tr_en_i;
  input wire [BP_BLK_W-1:0] tr_blk_i;
  input wire [BP_POS_W-1:0] tr_pos_i;
  input wire [BR_KIND_W-1:0] tr_kind_i;
  input wire [PC_W-1:0] tr_target_i;
  input wire [BP_BTB_WAYS-1:0] tr_hit_i;
  input wire [BP_BTB_WAYS-1:0] tr_valid_i;
  input wire [BP_BTB_WAYS*BP_POS_W-1:0] tr_wpos_i;

  // Tag of a block above its set bits
  function [BP_BTB_TAG_W-1:0] btb_tag;
    input [BP_BTB_HI_W-1:0] high;
    begin
      btb_tag = high[11:0] ^ high[23:12] ^ {7'b0, high[28:24]};
    end
  endfunction

  // F1 to F2
  reg bt_ok_f2;
  reg [BP_BTB_TAG_W-1:0] bt_tag_f2;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bt_ok_f2 <= 1'b0;
    end else begin
      bt_ok_f2 <= lk_en_i && !init_i;
    end
  end

  always @(posedge clk_i) begin
    if (lk_en_i) begin
      bt_tag_f2 <= btb_tag(lk_blk_i[BP_BLK_W-1:BP_BTB_SET_W]);
    end
  end

  // Write stage
  reg bt_we_c2;
  reg [BP_BTB_SET_W-1:0] bt_set_c2;
  reg [BP_BTB_WAY_W-1:0] bt_way_c2;
  reg [BP_BE_W-1:0] bt_entry_c2;

  // One RAM per way
  wire [BP_BE_W-1:0] bt_rdata_f2[0:BP_BTB_WAYS-1];

  genvar way;
  generate
    for (way = 0; way < BP_BTB_WAYS; way = way + 1) begin : g_way
      jc_ram_1r1w #(
          .DEPTH(BP_BTB_SETS),
          .WIDTH(BP_BE_W)
      ) u_ram (
          .clk_i  (clk_i),
          .re_i   (lk_en_i),
          .raddr_i(lk_blk_i[BP_BTB_SET_W-1:0]),
          .rdata_o(bt_rdata_f2[way]),
          .we_i   (init_i || (bt_we_c2 && (bt_way_c2 == way))),
          .waddr_i(init_i ? init_addr_i : bt_set_c2),
          .wdata_i(init_i ? {BP_BE_W{1'b0}} : bt_entry_c2)
      );

      // Ignore ways read before the sweep finished
      assign lk_valid_o[way] = bt_ok_f2 && bt_rdata_f2[way][BP_BE_VALID_BIT];
      assign lk_hit_o[way] = lk_valid_o[way] && (bt_rdata_f2[way][BP_BE_TAG_LSB+:BP_BTB_TAG_W] == bt_tag_f2);
      assign lk_pos_o[way*BP_POS_W+:BP_POS_W] = bt_rdata_f2[way][BP_BE_POS_LSB+:BP_POS_W];
      assign lk_kind_o[way*BR_KIND_W+:BR_KIND_W] = bt_rdata_f2[way][BP_BE_KIND_LSB+:BR_KIND_W];
      assign lk_target_o[way*PC_W+:PC_W] = bt_rdata_f2[way][BP_BE_TARGET_LSB+:PC_W];
    end
  endgenerate

  // Recent allocations, newest first
  reg [BP_BTB_FILTER_N-1:0] bt_fv_q;
  reg [BP_BTB_SET_W-1:0] bt_fset_q[0:BP_BTB_FILTER_N-1];
  reg [BP_BTB_TAG_W-1:0] bt_ftag_q[0:BP_BTB_FILTER_N-1];
  reg [BP_POS_W-1:0] bt_fpos_q[0:BP_BTB_FILTER_N-1];
  reg [BP_BTB_WAY_W-1:0] bt_fway_q[0:BP_BTB_FILTER_N-1];
  reg [BP_BTB_WAY_W-1:0] bt_rr_q;

  wire [BP_BTB_SET_W-1:0] bt_set_c1 = tr_blk_i[BP_BTB_SET_W-1:0];
  wire [BP_BTB_TAG_W-1:0] bt_tag_c1 = btb_tag(tr_blk_i[BP_BLK_W-1:BP_BTB_SET_W]);

  // Choose the written way
  reg bt_hit_c1;
  reg bt_fhit_c1;
  reg bt_inv_c1;
  reg [BP_BTB_WAY_W-1:0] bt_hway_c1;
  reg [BP_BTB_WAY_W-1:0] bt_fway_c1;
  reg [BP_BTB_WAY_W-1:0] bt_iway_c1;
  reg [BP_BTB_WAY_W-1:0] bt_way_c1;
  integer sel_index;

  always @(*) begin
    bt_hit_c1  = 1'b0;
    bt_fhit_c1 = 1'b0;
    bt_inv_c1  = 1'b0;
    bt_hway_c1 = {BP_BTB_WAY_W{1'b0}};
    bt_fway_c1 = {BP_BTB_WAY_W{1'b0}};
    bt_iway_c1 = {BP_BTB_WAY_W{1'b0}};
    for (sel_index = BP_BTB_WAYS - 1; sel_index >= 0; sel_index = sel_index - 1) begin
      if (tr_hit_i[sel_index] && (tr_wpos_i[sel_index*BP_POS_W+:BP_POS_W] == tr_pos_i)) begin
        bt_hit_c1  = 1'b1;
        bt_hway_c1 = sel_index[BP_BTB_WAY_W-1:0];
      end
      if (!tr_valid_i[sel_index]) begin
        bt_inv_c1  = 1'b1;
        bt_iway_c1 = sel_index[BP_BTB_WAY_W-1:0];
      end
    end
    for (sel_index = BP_BTB_FILTER_N - 1; sel_index >= 0; sel_index = sel_index - 1) begin
      if (bt_fv_q[sel_index] && (bt_fset_q[sel_index] == bt_set_c1) &&
          (bt_ftag_q[sel_index] == bt_tag_c1) && (bt_fpos_q[sel_index] == tr_pos_i)) begin
        bt_fhit_c1 = 1'b1;
        bt_fway_c1 = bt_fway_q[sel_index];
      end
    end
    if (bt_hit_c1) begin
      bt_way_c1 = bt_hway_c1;
    end else if (bt_fhit_c1) begin
      bt_way_c1 = bt_fway_c1;
    end else if (bt_inv_c1) begin
      bt_way_c1 = bt_iway_c1;
    end else begin
      bt_way_c1 = bt_rr_q;
    end
  end

  wire bt_wr_c1 = tr_en_i && !init_i;
  wire bt_alloc_c1 = bt_wr_c1 && !bt_hit_c1 && !bt_fhit_c1;

  // Write register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bt_we_c2 <= 1'b0;
    end else begin
      bt_we_c2 <= bt_wr_c1;
    end
  end

  always @(posedge clk_i) begin
    if (bt_wr_c1) begin
      bt_set_c2   <= bt_set_c1;
      bt_way_c2   <= bt_way_c1;
      bt_entry_c2 <= {1'b1, bt_tag_c1, tr_pos_i, tr_kind_i, tr_target_i};
    end
  end

  // Update recent allocations
  reg [BP_BTB_FILTER_N-1:0] bt_fkeep;
  integer keep_index;

  always @(*) begin
    for (keep_index = 0; keep_index < BP_BTB_FILTER_N; keep_index = keep_index + 1) begin
      bt_fkeep[keep_index] = bt_fv_q[keep_index] &&
          !(bt_wr_c1 && (bt_fset_q[keep_index] == bt_set_c1) && (bt_fway_q[keep_index] == bt_way_c1) &&
            ((bt_ftag_q[keep_index] != bt_tag_c1) || (bt_fpos_q[keep_index] != tr_pos_i)));
    end
  end

  integer shift_index;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bt_fv_q <= {BP_BTB_FILTER_N{1'b0}};
      bt_rr_q <= {BP_BTB_WAY_W{1'b0}};
    end else begin
      if (bt_alloc_c1) begin
        bt_fv_q <= {bt_fkeep[BP_BTB_FILTER_N-2:0], 1'b1};
      end else begin
        bt_fv_q <= bt_fkeep;
      end
      if (bt_alloc_c1 && !bt_inv_c1) begin
        bt_rr_q <= bt_rr_q + 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (bt_alloc_c1) begin
      for (shift_index = BP_BTB_FILTER_N - 1; shift_index > 0; shift_index = shift_index - 1) begin
        bt_fset_q[shift_index] <= bt_fset_q[shift_index-1];
        bt_ftag_q[shift_index] <= bt_ftag_q[shift_index-1];
        bt_fpos_q[shift_index] <= bt_fpos_q[shift_index-1];
        bt_fway_q[shift_index] <= bt_fway_q[shift_index-1];
      end
      bt_fset_q[0] <= bt_set_c1;
      bt_ftag_q[0] <= bt_tag_c1;
      bt_fpos_q[0] <= tr_pos_i;
      bt_fway_q[0] <= bt_way_c1;
    end
  end

endmodule
