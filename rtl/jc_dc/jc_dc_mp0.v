// Main pipe MP0: tag lookup and the decision of each access

module jc_dc_mp0 (
    mp0_v_i,
    mp0_cancel_i,
    mp0_op_i,
    mp0_sub_i,
    mp0_line_i,
    mp0_set_i,
    mp0_bank_i,
    mp0_way_i,
    mp0_ref_i,
    mp0_flag_i,
    inst_has_store_i,
    tag_words_i,
    tag_valid_i,
    tag_dirty_i,
    tag_plru_i,
    lock_valid_i,
    lock_set_i,
    lock_way_i,
    rx_valid_i,
    rx_set_i,
    rx_way_i,
    ld_tg_valid_i,
    ld_tg_bank_i,
    d_retry_o,
    d_hit_o,
    d_dirty_o,
    d_way_o,
    d_miss_mshr_o,
    d_oc_o,
    d_vict_line_o,
    d_wb_o,
    d_evict_o,
    d_aborted_o,
    d_lock_o,
    d_touch_o,
    d_rd_o,
    d_wr_o,
    tag_we_o,
    tag_way_o,
    tag_data_o,
    tag_install_o,
    line_we_o,
    line_way_o,
    line_valid_o,
    line_dirty_o,
    rc_line_valid_o,
    rc_line_o,
    rc_sw_valid_o,
    rc_sw_way_o,
    e0_valid_o,
    e0_code_o,
    e0_array_o,
    e0_line_o,
    hit_way_o,
    vict_way_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_dc_defs.vh"

  localparam [L1D_BANKS-1:0] NO_BANKS = {L1D_BANKS{1'b0}};
  localparam [L1D_BANKS-1:0] ALL_BANKS = {L1D_BANKS{1'b1}};

  // Access in MP0
  input wire mp0_v_i;
  input wire mp0_cancel_i;
  input wire [DC_OP_W-1:0] mp0_op_i;
  input wire [1:0] mp0_sub_i;
  input wire [LINE_ADDR_W-1:0] mp0_line_i;
  input wire [L1D_SET_W-1:0] mp0_set_i;
  input wire [L1D_BANK_W-1:0] mp0_bank_i;
  input wire [DC_WAY_W-1:0] mp0_way_i;
  input wire [3:0] mp0_ref_i;
  input wire mp0_flag_i;
  input wire [MSHR_N-1:0] inst_has_store_i;

  // Tags of the set, locks and reservations
  input wire [L1D_WAYS*DC_TAG_WORD_W-1:0] tag_words_i;
  input wire [L1D_WAYS-1:0] tag_valid_i;
  input wire [L1D_WAYS-1:0] tag_dirty_i;
  input wire [DC_PLRU_W-1:0] tag_plru_i;
  input wire lock_valid_i;
  input wire [L1D_SET_W-1:0] lock_set_i;
  input wire [DC_WAY_W-1:0] lock_way_i;
  input wire [MAX_HARTS-1:0] rx_valid_i;
  input wire [MAX_HARTS*L1D_SET_W-1:0] rx_set_i;
  input wire [MAX_HARTS*DC_WAY_W-1:0] rx_way_i;

  // Loads in TG, whose banks a walk leaves alone
  input wire [1:0] ld_tg_valid_i;
  input wire [2*L1D_BANK_W-1:0] ld_tg_bank_i;

  // Decision
  output reg d_retry_o;
  output reg d_hit_o;
  output reg d_dirty_o;
  output reg [DC_WAY_W-1:0] d_way_o;
  output reg d_miss_mshr_o;
  output reg [DC_OC_W-1:0] d_oc_o;
  output reg [LINE_ADDR_W-1:0] d_vict_line_o;
  output reg d_wb_o;
  output reg d_evict_o;
  output reg d_aborted_o;
  output reg d_lock_o;
  output reg d_touch_o;
  output reg [L1D_BANKS-1:0] d_rd_o;
  output reg [L1D_BANKS-1:0] d_wr_o;
  output wire [DC_WAY_W-1:0] hit_way_o;
  output wire [DC_WAY_W-1:0] vict_way_o;

  // Tag, valid and dirty writes, reservation clears and tag errors
  output reg tag_we_o;
  output reg [DC_WAY_W-1:0] tag_way_o;
  output reg [L1D_TAG_W-1:0] tag_data_o;
  output reg tag_install_o;
  output reg line_we_o;
  output reg [DC_WAY_W-1:0] line_way_o;
  output reg line_valid_o;
  output reg line_dirty_o;
  output reg rc_line_valid_o;
  output reg [LINE_ADDR_W-1:0] rc_line_o;
  output reg rc_sw_valid_o;
  output reg [DC_WAY_W-1:0] rc_sw_way_o;
  output reg e0_valid_o;
  output reg [APB_ERR_EVT_W-1:0] e0_code_o;
  output reg [APB_ARRAY_W-1:0] e0_array_o;
  output reg [LINE_ADDR_W-1:0] e0_line_o;

  function [L1D_BANKS-1:0] bank_bit;
    input [L1D_BANK_W-1:0] bank;
    begin
      bank_bit = {{(L1D_BANKS - 1) {1'b0}}, 1'b1} << bank;
    end
  endfunction

  wire [L1D_TAG_W-1:0] mp0_tag = mp0_line_i[LINE_ADDR_W-1:L1D_SET_W];
  wire [L1D_WAYS-1:0] way_hit;
  wire any_hit;
  wire hit_dirty;
  wire locked_hit;
  wire any_terr;
  wire [DC_WAY_W-1:0] err_way;
  wire err_single;
  wire [L1D_TAG_W-1:0] err_tag_raw;
  wire [L1D_TAG_W-1:0] err_tag_fixed;
  wire vict_valid;
  wire vict_dirty;
  wire [LINE_ADDR_W-1:0] vict_line;
  wire dirty_any;
  wire [DC_WAY_W-1:0] clean_way;
  wire [LINE_ADDR_W-1:0] clean_line;
  wire clean_locked;

  jc_dc_mplookup u_lookup (
      .set_i          (mp0_set_i),
      .tag_i          (mp0_tag),
      .tag_words_i    (tag_words_i),
      .tag_valid_i    (tag_valid_i),
      .tag_dirty_i    (tag_dirty_i),
      .tag_plru_i     (tag_plru_i),
      .lock_valid_i   (lock_valid_i),
      .lock_set_i     (lock_set_i),
      .lock_way_i     (lock_way_i),
      .rx_valid_i     (rx_valid_i),
      .rx_set_i       (rx_set_i),
      .rx_way_i       (rx_way_i),
      .way_hit_o      (way_hit),
      .hit_way_o      (hit_way_o),
      .any_hit_o      (any_hit),
      .hit_dirty_o    (hit_dirty),
      .locked_hit_o   (locked_hit),
      .any_terr_o     (any_terr),
      .err_way_o      (err_way),
      .err_single_o   (err_single),
      .err_tag_raw_o  (err_tag_raw),
      .err_tag_fixed_o(err_tag_fixed),
      .vict_way_o     (vict_way_o),
      .vict_valid_o   (vict_valid),
      .vict_dirty_o   (vict_dirty),
      .vict_line_o    (vict_line),
      .dirty_any_o    (dirty_any),
      .clean_way_o    (clean_way),
      .clean_line_o   (clean_line),
      .clean_locked_o (clean_locked)
  );

  wire rep_holds = way_hit[mp0_way_i];
  wire rep_locked = lock_valid_i && (lock_set_i == mp0_set_i) && (lock_way_i == mp0_way_i);
  wire walk_clash = !mp0_flag_i && ((ld_tg_valid_i[0] && (ld_tg_bank_i[0+:L1D_BANK_W] == mp0_bank_i)) ||
      (ld_tg_valid_i[1] && (ld_tg_bank_i[L1D_BANK_W+:L1D_BANK_W] == mp0_bank_i)));

  always @(*) begin
    d_retry_o = 1'b0;
    d_hit_o = any_hit;
    d_dirty_o = hit_dirty;
    d_way_o = hit_way_o;
    d_miss_mshr_o = 1'b0;
    d_oc_o = DC_OC_DONE;
    d_vict_line_o = mp0_line_i;
    d_wb_o = 1'b0;
    d_evict_o = 1'b0;
    d_aborted_o = 1'b0;
    d_lock_o = 1'b0;
    d_touch_o = 1'b0;
    d_rd_o = NO_BANKS;
    d_wr_o = NO_BANKS;
    tag_we_o = 1'b0;
    tag_way_o = err_way;
    tag_data_o = err_tag_fixed;
    tag_install_o = 1'b0;
    line_we_o = 1'b0;
    line_way_o = err_way;
    line_valid_o = 1'b0;
    line_dirty_o = 1'b0;
    rc_line_valid_o = 1'b0;
    rc_line_o = mp0_line_i;
    rc_sw_valid_o = 1'b0;
    rc_sw_way_o = err_way;
    e0_valid_o = 1'b0;
    e0_code_o = APB_ERR_EVT_CORRECTED;
    e0_array_o = APB_ARRAY_L1D_TAG;
    e0_line_o = mp0_line_i;

    if (mp0_v_i && !mp0_cancel_i && any_terr && (mp0_op_i != DC_OP_LOCKWR)) begin
      // Repair the first bad tag, then run the operation again
      d_retry_o  = !((mp0_op_i == DC_OP_REPAIR) && (mp0_sub_i == DC_RK_TAGCHK));
      e0_valid_o = 1'b1;
      // Log the line of the access. A back-invalidate or clean step is no access of the core,
      // so it logs the stored tag.
      if ((mp0_op_i == DC_OP_BI) || (mp0_op_i == DC_OP_CLEAN)) begin
        e0_line_o = {err_single ? err_tag_fixed : err_tag_raw, mp0_set_i};
      end
      if (err_single) begin
        tag_we_o = 1'b1;
      end else begin
        line_we_o = 1'b1;
        rc_sw_valid_o = 1'b1;
        e0_code_o = tag_dirty_i[err_way] ? APB_ERR_EVT_TAG_LOSS : APB_ERR_EVT_REFETCHED;
      end
    end else if (mp0_v_i && !mp0_cancel_i) begin
      case (mp0_op_i)
        DC_OP_INSTALL: begin
          d_way_o = vict_way_o;
          d_vict_line_o = vict_line;
          d_wb_o = vict_dirty;
          d_evict_o = vict_valid;
          d_touch_o = 1'b1;
          d_rd_o = vict_dirty ? ALL_BANKS : NO_BANKS;
          d_wr_o = ALL_BANKS;
          tag_we_o = 1'b1;
          tag_way_o = vict_way_o;
          tag_data_o = mp0_tag;
          tag_install_o = 1'b1;
          line_we_o = 1'b1;
          line_way_o = vict_way_o;
          line_valid_o = 1'b1;
          // Stores merged up to the grant cycle make the line dirty
          line_dirty_o = inst_has_store_i[mp0_ref_i];
          rc_line_valid_o = vict_valid;
          rc_line_o = vict_line;
        end
        DC_OP_REPAIR: begin
          d_way_o   = mp0_way_i;
          d_hit_o   = rep_holds;
          d_dirty_o = tag_dirty_i[mp0_way_i];
          if ((mp0_sub_i == DC_RK_SCRUB) && rep_holds) begin
            d_rd_o = bank_bit(mp0_bank_i);
            d_wr_o = bank_bit(mp0_bank_i);
          end
          if ((mp0_sub_i == DC_RK_INVAL) && rep_holds && !tag_dirty_i[mp0_way_i] && !rep_locked) begin
            d_evict_o = 1'b1;
            line_we_o = 1'b1;
            line_way_o = mp0_way_i;
            rc_line_valid_o = 1'b1;
            e0_valid_o = 1'b1;
            e0_code_o = APB_ERR_EVT_REFETCHED;
            e0_array_o = APB_ARRAY_L1D_DATA;
            e0_line_o = mp0_line_i;
          end
        end
        DC_OP_BI: begin
          if (any_hit && locked_hit) begin
            d_retry_o = 1'b1;
          end else if (any_hit) begin
            d_wb_o = hit_dirty;
            d_evict_o = 1'b1;
            d_rd_o = hit_dirty ? ALL_BANKS : NO_BANKS;
            line_we_o = 1'b1;
            line_way_o = hit_way_o;
            rc_line_valid_o = 1'b1;
          end else if (mp0_flag_i) begin
            // The fill met at arrival may have served loads, so the line leaves as if evicted
            d_evict_o = 1'b1;
          end
        end
        DC_OP_LOCKRD: begin
          if (any_hit) begin
            d_lock_o = 1'b1;
            d_rd_o   = bank_bit(mp0_bank_i);
          end else begin
            d_miss_mshr_o = 1'b1;
          end
        end
        DC_OP_LOCKWR: begin
          d_way_o = mp0_way_i;
          d_hit_o = 1'b1;
          d_wr_o  = bank_bit(mp0_bank_i);
        end
        DC_OP_CLEAN: begin
          d_way_o = clean_way;
          if (!dirty_any) begin
            d_oc_o = DC_OC_EMPTY;
          end else if (clean_locked) begin
            d_retry_o = 1'b1;
          end else begin
            d_wb_o = 1'b1;
            d_vict_line_o = clean_line;
            d_rd_o = ALL_BANKS;
            line_we_o = 1'b1;
            line_way_o = clean_way;
            line_valid_o = 1'b1;
          end
        end
        DC_OP_DRAIN: begin
          if (any_hit && locked_hit) begin
            d_retry_o = 1'b1;
          end else if (any_hit) begin
            d_rd_o = bank_bit(mp0_bank_i);
            d_wr_o = bank_bit(mp0_bank_i);
          end else begin
            d_miss_mshr_o = 1'b1;
          end
        end
        default: begin
          // Walk: loads keep their banks unless the walk has waited too long
          if (any_hit && walk_clash) begin
            d_retry_o   = 1'b1;
            d_aborted_o = 1'b1;
          end else if (any_hit) begin
            d_rd_o = bank_bit(mp0_bank_i);
          end else if (mp0_sub_i[0]) begin
            d_oc_o = DC_OC_MISS;
          end else begin
            d_miss_mshr_o = 1'b1;
          end
        end
      endcase
    end
  end

endmodule
