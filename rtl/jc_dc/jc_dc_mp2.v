// Main pipe MP2: correct, merge and write, and the outcome of each access

module jc_dc_mp2 (
    mp2_v_i,
    mp2_retry_i,
    mp2_cancel_i,
    mp2_op_i,
    mp2_sub_i,
    mp2_line_i,
    mp2_vict_line_i,
    mp2_bank_i,
    mp2_mask_i,
    mp2_data_i,
    mp2_flag_i,
    mp2_hit_i,
    mp2_dirty_i,
    mp2_oc_i,
    mp2_wb_i,
    mp2_m_outcome_i,
    rdata_i,
    fill_data_i,
    fixed_o,
    word_fixed_o,
    wdata_o,
    rpt_outcome_o,
    rq_valid_o,
    rq_kind_o,
    e2_valid_o,
    e2_code_o,
    e2_line_o,
    w_write_o,
    w_dirty_o,
    w_store_o,
    drain_retry_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_dc_defs.vh"

  // Access in MP2
  input wire mp2_v_i;
  input wire mp2_retry_i;
  input wire mp2_cancel_i;
  input wire [DC_OP_W-1:0] mp2_op_i;
  input wire [1:0] mp2_sub_i;
  input wire [LINE_ADDR_W-1:0] mp2_line_i;
  input wire [LINE_ADDR_W-1:0] mp2_vict_line_i;
  input wire [L1D_BANK_W-1:0] mp2_bank_i;
  input wire [DC_WORD_BYTES-1:0] mp2_mask_i;
  input wire [XLEN-1:0] mp2_data_i;
  input wire mp2_flag_i;
  input wire mp2_hit_i;
  input wire mp2_dirty_i;
  input wire [DC_OC_W-1:0] mp2_oc_i;
  input wire mp2_wb_i;
  input wire [DC_MO_W-1:0] mp2_m_outcome_i;

  // Bank words read in MP1 and the line of an install
  input wire [L1D_BANKS*ECC_WORD_W-1:0] rdata_i;
  input wire [DC_LINE_DATA_W-1:0] fill_data_i;
  output wire [DC_LINE_DATA_W-1:0] fixed_o;
  output wire [XLEN-1:0] word_fixed_o;
  output wire [L1D_BANKS*ECC_WORD_W-1:0] wdata_o;

  // Outcome, scrub requests, data events and writes
  output reg [DC_OC_W-1:0] rpt_outcome_o;
  output reg rq_valid_o;
  output reg [DC_RK_W-1:0] rq_kind_o;
  output reg e2_valid_o;
  output reg [APB_ERR_EVT_W-1:0] e2_code_o;
  output reg [LINE_ADDR_W-1:0] e2_line_o;
  output reg w_write_o;
  output reg w_dirty_o;
  output reg w_store_o;
  output reg drain_retry_o;

  wire [L1D_BANKS-1:0] single;
  wire [L1D_BANKS-1:0] double;
  wire word_single;
  wire word_double;
  wire mp2_install = (mp2_op_i == DC_OP_INSTALL);

  jc_dc_mpdata u_data (
      .rdata_i        (rdata_i),
      .fill_i         (fill_data_i),
      .fill_mode_i    (mp2_install),
      .bank_i         (mp2_bank_i),
      .st_mask_i      ((mp2_op_i == DC_OP_DRAIN) ? mp2_mask_i : {DC_WORD_BYTES{1'b0}}),
      .st_data_i      (mp2_data_i),
      .direct_i       (mp2_op_i == DC_OP_LOCKWR),
      .direct_data_i  (mp2_data_i),
      .direct_poison_i(mp2_flag_i),
      .keep_poison_i  (mp2_dirty_i),
      .fixed_o        (fixed_o),
      .single_o       (single),
      .double_o       (double),
      .word_single_o  (word_single),
      .word_double_o  (word_double),
      .word_fixed_o   (word_fixed_o),
      .wdata_o        (wdata_o)
  );

  // MP2 outcome, writes and requests

  always @(*) begin
    rpt_outcome_o = mp2_retry_i ? DC_OC_RETRY : mp2_oc_i;
    w_write_o = 1'b0;
    w_dirty_o = 1'b0;
    w_store_o = 1'b0;
    drain_retry_o = 1'b0;
    rq_valid_o = 1'b0;
    rq_kind_o = DC_RK_INVAL;
    e2_valid_o = 1'b0;
    e2_code_o = APB_ERR_EVT_CORRECTED;
    e2_line_o = mp2_line_i;
    if (mp2_v_i && !mp2_retry_i && !mp2_cancel_i) begin
      case (mp2_op_i)
        DC_OP_INSTALL: begin
          w_write_o = 1'b1;
        end
        DC_OP_REPAIR: begin
          if ((mp2_sub_i == DC_RK_SCRUB) && mp2_hit_i) begin
            if (word_single) begin
              w_write_o  = 1'b1;
              e2_valid_o = 1'b1;
            end else if (word_double && !mp2_dirty_i) begin
              rpt_outcome_o = DC_OC_INVAL;
            end
          end
        end
        DC_OP_LOCKRD: begin
          if (mp2_hit_i) begin
            if (word_double) begin
              rpt_outcome_o = mp2_dirty_i ? DC_OC_POISON : DC_OC_RETRY;
              rq_valid_o = !mp2_dirty_i;
            end else begin
              rpt_outcome_o = DC_OC_DATA;
              rq_valid_o = word_single && !mp2_flag_i;
              rq_kind_o = DC_RK_SCRUB;
              e2_valid_o = word_single && mp2_flag_i;
            end
          end else begin
            rpt_outcome_o = (mp2_m_outcome_i == DC_MO_OK) ? DC_OC_WAIT : DC_OC_RETRY;
          end
        end
        DC_OP_LOCKWR: begin
          w_write_o = 1'b1;
          w_dirty_o = 1'b1;
          w_store_o = 1'b1;
        end
        DC_OP_DRAIN: begin
          if (mp2_hit_i) begin
            if (word_double && !mp2_dirty_i) begin
              drain_retry_o = 1'b1;
              rpt_outcome_o = DC_OC_RETRY;
              rq_valid_o = 1'b1;
            end else begin
              w_write_o  = 1'b1;
              w_dirty_o  = 1'b1;
              w_store_o  = 1'b1;
              e2_valid_o = word_single;
            end
          end else if (mp2_m_outcome_i == DC_MO_OK) begin
            w_store_o = 1'b1;
          end else begin
            drain_retry_o = 1'b1;
            rpt_outcome_o = DC_OC_RETRY;
          end
        end
        DC_OP_WALK: begin
          if (mp2_hit_i) begin
            if (word_double) begin
              rpt_outcome_o = mp2_dirty_i ? DC_OC_POISON : DC_OC_RETRY;
              rq_valid_o = !mp2_dirty_i;
            end else if (word_single) begin
              rpt_outcome_o = DC_OC_RETRY;
              rq_valid_o = 1'b1;
              rq_kind_o = DC_RK_SCRUB;
            end else begin
              rpt_outcome_o = DC_OC_DATA;
            end
          end else if (mp2_oc_i != DC_OC_MISS) begin
            rpt_outcome_o = (mp2_m_outcome_i == DC_MO_OK) ? DC_OC_WAIT : DC_OC_RETRY;
          end
        end
        default: begin
        end
      endcase

      // Victim data for the write-back buffer
      if (mp2_wb_i) begin
        e2_valid_o = |(single | double);
        e2_code_o  = (|double) ? APB_ERR_EVT_WB_POISON : APB_ERR_EVT_CORRECTED;
        e2_line_o  = mp2_vict_line_i;
      end
    end
    if (mp2_v_i && mp2_retry_i && (mp2_op_i == DC_OP_DRAIN) && !mp2_cancel_i) begin
      drain_retry_o = 1'b1;
    end
  end

endmodule
