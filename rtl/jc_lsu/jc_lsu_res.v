// Load pipe from DA to RES

module jc_lsu_res #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ra_active_i,
    tg_valid_i,
    tg_any_i,
    tg_own_i,
    tg_iss_i,
    tg_hart_i,
    tg_mask_i,
    tg_lq_i,
    tg_fwd_mask_i,
    tg_fwd_data_i,
    lq_prd_i,
    lq_rdfp_i,
    lq_box_i,
    dc_da_fwd_mask_o,
    dc_da_fwd_data_o,
    dc_da_fwd_stall_o,
    dc_lw_ok_i,
    dc_lw_hit_i,
    dc_res_valid_i,
    dc_res_status_i,
    dc_res_data_i,
    cancel_o,
    resw_valid_o,
    resw_idx_o,
    resw_out_o,
    wb_claim_o,
    wb_valid_o,
    wb_prd_o,
    wb_fp_o,
    wb_data_o,
    wb_inv_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire [NUM_HARTS-1:0] ra_active_i;

  // Load leaving TG: live, any load in TG, sent to jc_dc unstalled, issued by jc_iq
  input wire tg_valid_i;
  input wire tg_any_i;
  input wire tg_own_i;
  input wire tg_iss_i;
  input wire [HART_W-1:0] tg_hart_i;
  input wire [BR_MASK_W-1:0] tg_mask_i;
  input wire [LQ_IDX_W-1:0] tg_lq_i;
  input wire [BYTES_W-1:0] tg_fwd_mask_i;
  input wire [XLEN-1:0] tg_fwd_data_i;

  // LQ destination fields
  input wire [LQ_N*PREG_W-1:0] lq_prd_i;
  input wire [LQ_N-1:0] lq_rdfp_i;
  input wire [LQ_N-1:0] lq_box_i;

  // jc_dc: forwarding in DA, early outcome in LW, result in RES
  output wire [BYTES_W-1:0] dc_da_fwd_mask_o;
  output wire [XLEN-1:0] dc_da_fwd_data_o;
  output wire dc_da_fwd_stall_o;
  input wire dc_lw_ok_i;
  input wire dc_lw_hit_i;
  input wire dc_res_valid_i;
  input wire [DCS_W-1:0] dc_res_status_i;
  input wire [XLEN-1:0] dc_res_data_i;

  // Cancel in LW of a load that jc_iq issued
  output wire cancel_o;

  // LQ write at the end of RES
  output wire resw_valid_o;
  output wire [LQ_IDX_W-1:0] resw_idx_o;
  output reg [RO_W-1:0] resw_out_o;

  // Register write in RES: the port is claimed from flops, the kill drops the write
  output wire wb_claim_o;
  output wire wb_valid_o;
  output wire [PREG_W-1:0] wb_prd_o;
  output wire wb_fp_o;
  output wire [XLEN-1:0] wb_data_o;
  output wire wb_inv_o;

  // ---------------------------------------------------------------- DA
  reg da_v_q;
  reg da_own_q;
  reg da_iss_q;
  reg [HART_W-1:0] da_hart_q;
  reg [BR_MASK_W-1:0] da_mask_q;
  reg [LQ_IDX_W-1:0] da_lq_q;
  reg [BYTES_W-1:0] da_fwd_mask_q;
  reg [XLEN-1:0] da_fwd_data_q;
  reg da_stall_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      da_v_q <= 1'b0;
      da_stall_q <= 1'b0;
    end else begin
      da_v_q <= tg_valid_i;
      if (tg_any_i) da_stall_q <= !tg_own_i;
    end
  end

  always @(posedge clk_i) begin
    if (tg_any_i) begin
      da_own_q <= tg_own_i;
      da_iss_q <= tg_iss_i;
      da_hart_q <= tg_hart_i;
      da_mask_q <= tg_mask_i;
      da_lq_q <= tg_lq_i;
      da_fwd_mask_q <= tg_fwd_mask_i;
      da_fwd_data_q <= tg_fwd_data_i;
    end
  end

  assign dc_da_fwd_mask_o  = da_fwd_mask_q;
  assign dc_da_fwd_data_o  = da_fwd_data_q;
  assign dc_da_fwd_stall_o = da_stall_q;

  wire da_alive;
  wire [BR_MASK_W-1:0] da_mask;

  jc_lsu_kill u_da_kill (
      .valid_i         (da_v_q),
      .mask_i          (da_mask_q),
      .hart_i          (da_hart_q),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (da_alive),
      .mask_o          (da_mask)
  );

  // ---------------------------------------------------------------- LW
  reg lw_v_q;
  reg lw_own_q;
  reg lw_iss_q;
  reg [HART_W-1:0] lw_hart_q;
  reg [BR_MASK_W-1:0] lw_mask_q;
  reg [LQ_IDX_W-1:0] lw_lq_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_v_q <= 1'b0;
    end else begin
      lw_v_q <= da_alive;
    end
  end

  always @(posedge clk_i) begin
    if (da_v_q) begin
      lw_own_q  <= da_own_q;
      lw_iss_q  <= da_iss_q;
      lw_hart_q <= da_hart_q;
      lw_mask_q <= da_mask;
      lw_lq_q   <= da_lq_q;
    end
  end

  wire lw_alive;
  wire [BR_MASK_W-1:0] lw_mask;

  jc_lsu_kill u_lw_kill (
      .valid_i         (lw_v_q),
      .mask_i          (lw_mask_q),
      .hart_i          (lw_hart_q),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (lw_alive),
      .mask_o          (lw_mask)
  );

  // A load writes in RES exactly when jc_dc promised its outcome in LW. A wakeup carries no
  // INV, so a load of a hart in runahead keeps its wakeup only when jc_dc promised a hit.
  wire [MAX_HARTS-1:0] ra_active_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, ra_active_i};
  wire lw_ok = lw_own_q && dc_lw_ok_i;
  wire lw_keep = lw_ok && (!ra_active_all[lw_hart_q] || dc_lw_hit_i);
  assign cancel_o = lw_alive && lw_iss_q && !lw_keep;

  // ---------------------------------------------------------------- RES
  reg rs_v_q;
  reg rs_own_q;
  reg rs_ok_q;
  reg rs_keep_q;
  reg [HART_W-1:0] rs_hart_q;
  reg [BR_MASK_W-1:0] rs_mask_q;
  reg [LQ_IDX_W-1:0] rs_lq_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_v_q    <= 1'b0;
      rs_ok_q   <= 1'b0;
      rs_keep_q <= 1'b0;
    end else begin
      rs_v_q    <= lw_alive;
      rs_ok_q   <= lw_alive && lw_ok;
      rs_keep_q <= lw_alive && lw_iss_q && lw_keep;
    end
  end

  always @(posedge clk_i) begin
    if (lw_v_q) begin
      rs_own_q  <= lw_own_q;
      rs_hart_q <= lw_hart_q;
      rs_mask_q <= lw_mask;
      rs_lq_q   <= lw_lq_q;
    end
  end

  wire rs_alive;
  wire [BR_MASK_W-1:0] rs_mask_unused;

  jc_lsu_kill u_rs_kill (
      .valid_i         (rs_v_q),
      .mask_i          (rs_mask_q),
      .hart_i          (rs_hart_q),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (rs_alive),
      .mask_o          (rs_mask_unused)
  );

  // Map the result; a promised load that fails in LW has written and replays from the head
  always @* begin
    if (rs_ok_q) begin
      case (dc_res_status_i)
        DCS_HIT: resw_out_o = RO_HIT;
        DCS_INV: resw_out_o = RO_INV;
        DCS_POISON: resw_out_o = RO_POISON;
        default: resw_out_o = RO_LATE;
      endcase
    end else begin
      case (dc_res_status_i)
        DCS_MISS: resw_out_o = RO_MISS;
        DCS_POISON: resw_out_o = RO_POISON;
        DCS_ERR: resw_out_o = RO_ERR;
        default: resw_out_o = RO_RPL;
      endcase
    end
  end

  assign resw_valid_o = rs_alive && rs_own_q && dc_res_valid_i;
  assign resw_idx_o   = rs_lq_q;

  wire rs_box = lq_box_i[rs_lq_q];
  assign wb_claim_o = rs_ok_q;
  assign wb_valid_o = rs_ok_q && rs_alive;
  assign wb_prd_o = lq_prd_i[rs_lq_q*PREG_W+:PREG_W];
  assign wb_fp_o = lq_rdfp_i[rs_lq_q];
  // A runahead hit that LW found uncorrectable has woken its dependents with the word as read.
  // It completes INV but writes the word valid, as the wakeup promised.
  assign wb_inv_o = (dc_res_status_i == DCS_INV) && !rs_keep_q;
  assign wb_data_o = rs_box ? {32'hFFFF_FFFF, dc_res_data_i[31:0]} : dc_res_data_i;

endmodule
