// Load pipe: tag compare, bank read, check and align

module jc_dc_ldpipe (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ra_now_i,
    tg_valid_i,
    tg_hart_i,
    tg_br_mask_i,
    tg_lq_idx_i,
    tg_paddr_i,
    tg_size_i,
    tg_unsigned_i,
    tg_ra_i,
    tg_set_o,
    tg_tags_i,
    tg_lines_valid_i,
    tg_lines_dirty_i,
    tg_busy_i,
    da_fwd_mask_i,
    da_fwd_data_i,
    da_fwd_stall_i,
    da_re_o,
    da_bank_o,
    da_row_o,
    da_touch_o,
    da_mreq_valid_o,
    da_mreq_kind_o,
    da_mreq_line_o,
    da_mreq_hart_o,
    da_mreq_lq_idx_o,
    da_mreq_br_mask_o,
    da_mreq_offset_o,
    da_mreq_size_o,
    da_mreq_unsigned_o,
    da_mrsp_outcome_i,
    da_mrsp_idx_i,
    da_emark_i,
    da_rep_valid_o,
    da_rep_set_o,
    lw_rdata_i,
    lw_rep_valid_o,
    lw_rep_kind_o,
    lw_rep_set_o,
    lw_rep_way_o,
    lw_rep_bank_o,
    lw_rep_line_o,
    lw_ok_o,
    lw_hit_o,
    res_valid_o,
    res_hart_o,
    res_lq_idx_o,
    res_status_o,
    res_data_o,
    res_mshr_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_dc_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Harts in runahead or entering it
  input wire [MAX_HARTS-1:0] ra_now_i;

  // TG: load from jc_lsu
  input wire tg_valid_i;
  input wire [HART_W-1:0] tg_hart_i;
  input wire [BR_MASK_W-1:0] tg_br_mask_i;
  input wire [LQ_IDX_W-1:0] tg_lq_idx_i;
  input wire [PADDR_W-1:0] tg_paddr_i;
  input wire [DC_SIZE_W-1:0] tg_size_i;
  input wire tg_unsigned_i;
  input wire tg_ra_i;

  // TG: tag port and bank availability
  output wire [L1D_SET_W-1:0] tg_set_o;
  input wire [L1D_WAYS*DC_TAG_WORD_W-1:0] tg_tags_i;
  input wire [L1D_WAYS-1:0] tg_lines_valid_i;
  input wire [L1D_WAYS-1:0] tg_lines_dirty_i;
  input wire [L1D_BANKS-1:0] tg_busy_i;

  // DA: forwarding from jc_lsu
  input wire [DC_WORD_BYTES-1:0] da_fwd_mask_i;
  input wire [XLEN-1:0] da_fwd_data_i;
  input wire da_fwd_stall_i;

  // DA: early outcome, bank read and LRU touch
  output wire da_re_o;
  output wire [L1D_BANK_W-1:0] da_bank_o;
  output wire [DC_ROW_W-1:0] da_row_o;
  output wire da_touch_o;

  // DA: miss request to the MSHRs
  output wire da_mreq_valid_o;
  output reg [DC_MK_W-1:0] da_mreq_kind_o;
  output wire [LINE_ADDR_W-1:0] da_mreq_line_o;
  output wire [HART_W-1:0] da_mreq_hart_o;
  output wire [LQ_IDX_W-1:0] da_mreq_lq_idx_o;
  output wire [BR_MASK_W-1:0] da_mreq_br_mask_o;
  output wire [LINE_OFF_W-1:0] da_mreq_offset_o;
  output wire [DC_SIZE_W-1:0] da_mreq_size_o;
  output wire da_mreq_unsigned_o;
  input wire [DC_MO_W-1:0] da_mrsp_outcome_i;
  input wire [MSHR_IDX_W-1:0] da_mrsp_idx_i;

  // DA: the hart's error mark holds the line
  input wire da_emark_i;

  // DA: tag error found
  output wire da_rep_valid_o;
  output wire [L1D_SET_W-1:0] da_rep_set_o;

  // LW: bank words and data error found
  input wire [L1D_BANKS*ECC_WORD_W-1:0] lw_rdata_i;
  output wire lw_rep_valid_o;
  output wire [DC_RK_W-1:0] lw_rep_kind_o;
  output wire [L1D_SET_W-1:0] lw_rep_set_o;
  output wire [DC_WAY_W-1:0] lw_rep_way_o;
  output wire [L1D_BANK_W-1:0] lw_rep_bank_o;
  output wire [LINE_ADDR_W-1:0] lw_rep_line_o;

  // Result, the cycle after LW
  output wire lw_ok_o;
  output wire lw_hit_o;
  output reg res_valid_o;
  output reg [HART_W-1:0] res_hart_o;
  output reg [LQ_IDX_W-1:0] res_lq_idx_o;
  output reg [DC_LD_ST_W-1:0] res_status_o;
  output reg [XLEN-1:0] res_data_o;
  output reg [MSHR_IDX_W-1:0] res_mshr_o;

  // DA paths decided from the TG outcome
  localparam PATH_W = 2;
  localparam [1:0] PATH_READ = 2'd0;
  localparam [1:0] PATH_FINAL = 2'd1;
  localparam [1:0] PATH_FWD = 2'd2;
  localparam [1:0] PATH_MISS = 2'd3;

  // ---------------------------------------------------------------- TG
  wire tg_alive;
  wire [BR_MASK_W-1:0] tg_mask_next;
  wire [L1D_TAG_W-1:0] tg_tag = tg_paddr_i[PADDR_W-1:LINE_OFF_W+L1D_SET_W];
  wire [L1D_BANK_W-1:0] tg_bank = tg_paddr_i[LINE_OFF_W-1:3];
  wire [L1D_WAYS-1:0] tg_hit;
  wire [L1D_WAYS-1:0] tg_terr;
  reg [DC_WAY_W-1:0] tg_way;

  assign tg_set_o = tg_paddr_i[LINE_OFF_W+:L1D_SET_W];

  jc_dc_kill u_tg_kill (
      .valid_i         (tg_valid_i),
      .mask_i          (tg_br_mask_i),
      .hart_i          (tg_hart_i),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (tg_alive),
      .mask_o          (tg_mask_next)
  );

  // Compare every way and check every valid tag
  genvar way;
  generate
    for (way = 0; way < L1D_WAYS; way = way + 1) begin : g_way
      wire [DC_TAG_WORD_W-1:0] word = tg_tags_i[way*DC_TAG_WORD_W+:DC_TAG_WORD_W];
      wire single;
      wire double;

      jc_dc_secded_chk #(
          .DATA_W (L1D_TAG_W),
          .CHECK_W(DC_TAG_CHK_W)
      ) u_chk (
          .data_i  (word[L1D_TAG_W-1:0]),
          .check_i (word[DC_TAG_WORD_W-1:L1D_TAG_W]),
          .single_o(single),
          .double_o(double)
      );

      assign tg_hit[way]  = tg_lines_valid_i[way] && (word[L1D_TAG_W-1:0] == tg_tag);
      assign tg_terr[way] = tg_lines_valid_i[way] && (single || double);
    end
  endgenerate

  integer index;

  always @(*) begin
    tg_way = {DC_WAY_W{1'b0}};
    for (index = 0; index < L1D_WAYS; index = index + 1) begin
      if (tg_hit[index]) begin
        tg_way = index[DC_WAY_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- DA
  reg da_v_q;
  reg [HART_W-1:0] da_hart_q;
  reg [BR_MASK_W-1:0] da_mask_q;
  reg [LQ_IDX_W-1:0] da_lq_q;
  reg [PADDR_W-1:0] da_paddr_q;
  reg [DC_SIZE_W-1:0] da_size_q;
  reg da_uns_q;
  reg da_ra_q;
  reg da_hit_q;
  reg [DC_WAY_W-1:0] da_way_q;
  reg da_dirty_q;
  reg da_terr_q;
  reg da_lost_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      da_v_q <= 1'b0;
    end else begin
      da_v_q <= tg_alive;
    end
  end

  always @(posedge clk_i) begin
    if (tg_valid_i) begin
      da_hart_q <= tg_hart_i;
      da_mask_q <= tg_mask_next;
      da_lq_q <= tg_lq_idx_i;
      da_paddr_q <= tg_paddr_i;
      da_size_q <= tg_size_i;
      da_uns_q <= tg_unsigned_i;
      da_ra_q <= tg_ra_i;
      da_hit_q <= |tg_hit;
      da_way_q <= tg_way;
      da_dirty_q <= |(tg_hit & tg_lines_dirty_i);
      da_terr_q <= |tg_terr;
      da_lost_q <= tg_busy_i[tg_bank];
    end
  end

  wire da_alive;
  wire [BR_MASK_W-1:0] da_mask_next;
  wire [L1D_BANK_W-1:0] da_bank = da_paddr_q[LINE_OFF_W-1:3];
  wire [L1D_SET_W-1:0] da_set = da_paddr_q[LINE_OFF_W+:L1D_SET_W];
  wire da_ra = da_ra_q || ra_now_i[da_hart_q];
  wire da_read = da_hit_q && !da_lost_q && !da_terr_q;
  wire da_err = da_emark_i && !da_ra;
  reg [DC_WORD_BYTES-1:0] da_bytes;

  jc_dc_kill u_da_kill (
      .valid_i         (da_v_q),
      .mask_i          (da_mask_q),
      .hart_i          (da_hart_q),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (da_alive),
      .mask_o          (da_mask_next)
  );

  // Bytes of the load within its 8-byte word
  always @(*) begin
    case (da_size_q)
      MEM_SIZE_B: da_bytes = 8'h01 << da_paddr_q[2:0];
      MEM_SIZE_H: da_bytes = 8'h03 << da_paddr_q[2:0];
      MEM_SIZE_W: da_bytes = 8'h0F << da_paddr_q[2:0];
      default: da_bytes = 8'hFF;
    endcase
  end

  wire [DC_WORD_BYTES-1:0] da_fwd_cover = da_fwd_mask_i & da_bytes;
  wire da_full_fwd = (da_fwd_cover == da_bytes);
  wire da_part_fwd = (|da_fwd_cover) && !da_full_fwd;

  assign da_re_o = da_v_q && da_read;
  assign da_bank_o = da_bank;
  assign da_row_o = {da_set, da_way_q};
  assign da_touch_o = da_alive && da_read && !da_err;

  assign da_rep_valid_o = da_v_q && da_terr_q;
  assign da_rep_set_o = da_set;

  // Misses go to the MSHRs unless forwarding covers the load or its line is marked
  wire da_miss = da_alive && !da_fwd_stall_i && !da_full_fwd && !da_err && !da_terr_q && !da_hit_q;

  assign da_mreq_valid_o = da_miss;
  always @(*) begin
    if (da_part_fwd) begin
      da_mreq_kind_o = DC_MK_TOUCH;
    end else if (da_ra) begin
      da_mreq_kind_o = DC_MK_PF;
    end else begin
      da_mreq_kind_o = DC_MK_LOAD;
    end
  end
  assign da_mreq_line_o = da_paddr_q[PADDR_W-1:LINE_OFF_W];
  assign da_mreq_hart_o = da_hart_q;
  assign da_mreq_lq_idx_o = da_lq_q;
  assign da_mreq_br_mask_o = da_mask_next;
  assign da_mreq_offset_o = da_paddr_q[LINE_OFF_W-1:0];
  assign da_mreq_size_o = da_size_q;
  assign da_mreq_unsigned_o = da_uns_q;

  // DA outcome
  reg [1:0] da_path;
  reg [DC_LD_ST_W-1:0] da_status;

  always @(*) begin
    da_path   = PATH_FINAL;
    da_status = DC_LD_REPLAY;
    if (da_fwd_stall_i) begin
      da_status = DC_LD_REPLAY;
    end else if (da_full_fwd) begin
      da_path   = PATH_FWD;
      da_status = DC_LD_HIT;
    end else if (da_err) begin
      da_status = DC_LD_ERR;
    end else if (da_terr_q || (da_hit_q && da_lost_q)) begin
      da_status = DC_LD_REPLAY;
    end else if (da_hit_q) begin
      da_path   = PATH_READ;
      da_status = DC_LD_HIT;
    end else if (da_part_fwd) begin
      da_status = DC_LD_REPLAY;
    end else if (da_ra) begin
      da_status = DC_LD_INV;
    end else if (da_mrsp_outcome_i == DC_MO_OK) begin
      da_path   = PATH_MISS;
      da_status = DC_LD_MISS;
    end
  end

  // ---------------------------------------------------------------- LW
  reg lw_v_q;
  reg [HART_W-1:0] lw_hart_q;
  reg [BR_MASK_W-1:0] lw_mask_q;
  reg [LQ_IDX_W-1:0] lw_lq_q;
  reg [1:0] lw_path_q;
  reg [DC_LD_ST_W-1:0] lw_status_q;
  reg [DC_WORD_BYTES-1:0] lw_fwd_mask_q;
  reg [XLEN-1:0] lw_fwd_data_q;
  reg [PADDR_W-1:0] lw_paddr_q;
  reg [DC_SIZE_W-1:0] lw_size_q;
  reg lw_uns_q;
  reg lw_ra_q;
  reg [DC_WAY_W-1:0] lw_way_q;
  reg lw_dirty_q;
  reg [MSHR_IDX_W-1:0] lw_mshr_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_v_q <= 1'b0;
    end else begin
      lw_v_q <= da_alive;
    end
  end

  always @(posedge clk_i) begin
    if (da_v_q) begin
      lw_hart_q <= da_hart_q;
      lw_mask_q <= da_mask_next;
      lw_lq_q <= da_lq_q;
      lw_path_q <= da_path;
      lw_status_q <= da_status;
      lw_fwd_mask_q <= da_fwd_mask_i;
      lw_fwd_data_q <= da_fwd_data_i;
      lw_paddr_q <= da_paddr_q;
      lw_size_q <= da_size_q;
      lw_uns_q <= da_uns_q;
      lw_ra_q <= da_ra;
      lw_way_q <= da_way_q;
      lw_dirty_q <= da_dirty_q;
      lw_mshr_q <= da_mrsp_idx_i;
    end
  end

  wire lw_alive;
  wire [L1D_BANK_W-1:0] lw_bank = lw_paddr_q[LINE_OFF_W-1:3];
  wire [ECC_WORD_W-1:0] lw_word = lw_rdata_i[lw_bank*ECC_WORD_W+:ECC_WORD_W];
  wire lw_single;
  wire lw_double;
  wire lw_ra = lw_ra_q || ra_now_i[lw_hart_q];

  // Kill in LW; the mask is not carried further
  assign lw_alive = lw_v_q && !(brk_valid_i && brk_mispredict_i && lw_mask_q[brk_tag_i]) &&
      !(flush_valid_i && (flush_hart_i == lw_hart_q));

  // Check only, the corrected word is written back by a scrub
  jc_dc_secded_chk #(
      .DATA_W (XLEN),
      .CHECK_W(ECC_CHECK_W)
  ) u_chk (
      .data_i  (lw_word[XLEN-1:0]),
      .check_i (lw_word[ECC_WORD_W-1:XLEN]),
      .single_o(lw_single),
      .double_o(lw_double)
  );

  // Merge forwarded bytes over the bank word
  reg [XLEN-1:0] lw_merged;
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < DC_WORD_BYTES; byte_index = byte_index + 1) begin
      lw_merged[byte_index*8+:8] = lw_fwd_mask_q[byte_index] ?
          lw_fwd_data_q[byte_index*8+:8] : lw_word[byte_index*8+:8];
    end
  end

  // Align and extend
  wire [XLEN-1:0] lw_shifted = lw_merged >> {lw_paddr_q[2:0], 3'b000};
  reg  [XLEN-1:0] lw_value;

  always @(*) begin
    case (lw_size_q)
      MEM_SIZE_B: lw_value = {{(XLEN - 8) {!lw_uns_q && lw_shifted[7]}}, lw_shifted[7:0]};
      MEM_SIZE_H: lw_value = {{(XLEN - 16) {!lw_uns_q && lw_shifted[15]}}, lw_shifted[15:0]};
      MEM_SIZE_W: lw_value = {{(XLEN - 32) {!lw_uns_q && lw_shifted[31]}}, lw_shifted[31:0]};
      default: lw_value = lw_shifted;
    endcase
  end

  // Early outcome in LW for the cancel of speculative dependents
  assign lw_ok_o = lw_v_q && ((lw_status_q == DC_LD_HIT) || (lw_status_q == DC_LD_INV));
  assign lw_hit_o = lw_v_q && (lw_status_q == DC_LD_HIT);

  // Final outcome
  wire lw_read = (lw_path_q == PATH_READ);
  wire lw_ecc_err = lw_read && (lw_single || lw_double);
  reg [DC_LD_ST_W-1:0] lw_status;

  always @(*) begin
    lw_status = lw_status_q;
    if (lw_read && lw_single) begin
      lw_status = DC_LD_REPLAY;
    end else if (lw_read && lw_double) begin
      if (lw_ra) begin
        lw_status = DC_LD_INV;
      end else if (lw_dirty_q) begin
        lw_status = DC_LD_POISON;
      end else begin
        lw_status = DC_LD_REPLAY;
      end
    end else if ((lw_path_q == PATH_MISS) && lw_ra) begin
      lw_status = DC_LD_INV;
    end
  end

  // Scrub a single error, drop a clean line with a double error
  assign lw_rep_valid_o = lw_v_q && lw_ecc_err && (lw_single || !lw_dirty_q);
  assign lw_rep_kind_o  = lw_single ? DC_RK_SCRUB : DC_RK_INVAL;
  assign lw_rep_set_o   = lw_paddr_q[LINE_OFF_W+:L1D_SET_W];
  assign lw_rep_way_o   = lw_way_q;
  assign lw_rep_bank_o  = lw_bank;
  assign lw_rep_line_o  = lw_paddr_q[PADDR_W-1:LINE_OFF_W];

  // Result registers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= 1'b0;
    end else begin
      res_valid_o <= lw_alive;
    end
  end

  always @(posedge clk_i) begin
    if (lw_v_q) begin
      res_hart_o   <= lw_hart_q;
      res_lq_idx_o <= lw_lq_q;
      res_status_o <= lw_status;
      res_data_o   <= (lw_status == DC_LD_HIT) ? lw_value : {XLEN{1'b0}};
      res_mshr_o   <= lw_mshr_q;
    end
  end

endmodule
