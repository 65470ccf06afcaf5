// One memory pipe: address generation in EX, SQ search and outcome in TG, result in RES

module jc_lsu_pipe #(
    parameter NUM_HARTS = 2,
    parameter PIPE = 0
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ra_active_i,
    is_valid_i,
    is_kind_i,
    is_hart_i,
    is_rob_i,
    is_mask_i,
    is_lq_i,
    is_sq_i,
    is_rs1_i,
    is_imm_i,
    is_rs2_i,
    in_valid_i,
    in_kind_i,
    in_lq_i,
    in_sq_i,
    in_hart_i,
    in_rob_i,
    in_mask_i,
    in_va_i,
    lq_size_i,
    lq_uns_i,
    lq_osq_i,
    lq_ssdv_i,
    lq_ssd_i,
    lq_prd_i,
    lq_rdfp_i,
    lq_box_i,
    sq_v_i,
    sq_av_i,
    sq_dv_i,
    sq_pa_i,
    sq_bm_i,
    sq_data_i,
    sq_old_i,
    sq_atom_i,
    sq_kind_i,
    sq_size_i,
    sq_va_i,
    sta_any_i,
    sta_ok_i,
    sta_hart_i,
    sta_idx_i,
    sta_pa_i,
    sta_bm_i,
    sta_off_i,
    rac_idx_o,
    rac_hit_i,
    rac_bv_i,
    rac_binv_i,
    rac_data_i,
    rac_tag_i,
    lev_valid_i,
    lev_kind_i,
    lev_hart_i,
    lev_line_i,
    dtlb_valid_o,
    dtlb_hart_o,
    dtlb_vpage_o,
    dtlb_addr_o,
    dtlb_size_o,
    dtlb_store_o,
    dtlb_rob_id_o,
    dtlb_br_mask_o,
    dtlb_status_i,
    dtlb_cause_i,
    dtlb_paddr_i,
    dc_tg_valid_o,
    dc_tg_hart_o,
    dc_tg_rob_id_o,
    dc_tg_br_mask_o,
    dc_tg_lq_idx_o,
    dc_tg_paddr_o,
    dc_tg_size_o,
    dc_tg_unsigned_o,
    dc_tg_ra_o,
    dc_da_fwd_mask_o,
    dc_da_fwd_data_o,
    dc_da_fwd_stall_o,
    dc_res_valid_i,
    dc_res_status_i,
    dc_res_data_i,
    tgw_valid_o,
    tgw_idx_o,
    tgw_out_o,
    tgw_cause_o,
    tgw_va_o,
    tgw_pa_o,
    tgw_bm_o,
    tgw_fwd_o,
    tgw_fsq_o,
    tgw_wk_o,
    tgw_widx_o,
    tgw_mark_o,
    staw_valid_o,
    staw_idx_o,
    staw_out_o,
    staw_cause_o,
    staw_twait_o,
    staw_hart_o,
    staw_va_o,
    staw_pa_o,
    staw_bm_o,
    staw_io_o,
    stdw_valid_o,
    stdw_idx_o,
    stdw_data_o,
    stdw_aligned_o,
    resw_valid_o,
    resw_idx_o,
    resw_out_o,
    wb_valid_o,
    wb_prd_o,
    wb_fp_o,
    wb_data_o,
    wb_inv_o,
    cancel_o,
    cancel_why_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NH = NUM_HARTS;
  localparam QN = SQ_N;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus and runahead
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire [NH-1:0] ra_active_i;

  // Issue from jc_iq in EX
  input wire is_valid_i;
  input wire [LSU_KIND_W-1:0] is_kind_i;
  input wire [HART_W-1:0] is_hart_i;
  input wire [ROB_ID_W-1:0] is_rob_i;
  input wire [BR_MASK_W-1:0] is_mask_i;
  input wire [LQ_IDX_W-1:0] is_lq_i;
  input wire [SQ_IDX_W-1:0] is_sq_i;
  input wire [XLEN-1:0] is_rs1_i;
  input wire [DU_IMM_W-1:0] is_imm_i;
  input wire [XLEN-1:0] is_rs2_i;

  // Replay injected by the unit in EX
  input wire in_valid_i;
  input wire [LSU_KIND_W-1:0] in_kind_i;
  input wire [LQ_IDX_W-1:0] in_lq_i;
  input wire [SQ_IDX_W-1:0] in_sq_i;
  input wire [HART_W-1:0] in_hart_i;
  input wire [ROB_ID_W-1:0] in_rob_i;
  input wire [BR_MASK_W-1:0] in_mask_i;
  input wire [XLEN-1:0] in_va_i;

  // LQ entry fields
  input wire [LQ_N*SIZE_W-1:0] lq_size_i;
  input wire [LQ_N-1:0] lq_uns_i;
  input wire [LQ_N*QN-1:0] lq_osq_i;
  input wire [LQ_N-1:0] lq_ssdv_i;
  input wire [LQ_N*SQ_IDX_W-1:0] lq_ssd_i;
  input wire [LQ_N*PREG_W-1:0] lq_prd_i;
  input wire [LQ_N-1:0] lq_rdfp_i;
  input wire [LQ_N-1:0] lq_box_i;

  // SQ state
  input wire [QN-1:0] sq_v_i;
  input wire [QN-1:0] sq_av_i;
  input wire [QN-1:0] sq_dv_i;
  input wire [QN*GRAN_W-1:0] sq_pa_i;
  input wire [QN*BYTES_W-1:0] sq_bm_i;
  input wire [QN*XLEN-1:0] sq_data_i;
  input wire [QN*QN-1:0] sq_old_i;
  input wire [QN-1:0] sq_atom_i;
  input wire [QN*SK_W-1:0] sq_kind_i;
  input wire [QN*SIZE_W-1:0] sq_size_i;
  input wire [QN*XLEN-1:0] sq_va_i;

  // Store address in TG of pipe 1
  input wire sta_any_i;
  input wire sta_ok_i;
  input wire [HART_W-1:0] sta_hart_i;
  input wire [SQ_IDX_W-1:0] sta_idx_i;
  input wire [GRAN_W-1:0] sta_pa_i;
  input wire [BYTES_W-1:0] sta_bm_i;
  input wire [2:0] sta_off_i;

  // Runahead cache word read in EX
  output wire [RAC_IDX_W-1:0] rac_idx_o;
  input wire [NH-1:0] rac_hit_i;
  input wire [BYTES_W-1:0] rac_bv_i;
  input wire [BYTES_W-1:0] rac_binv_i;
  input wire [XLEN-1:0] rac_data_i;
  input wire [RAC_TAG_W-1:0] rac_tag_i;

  // Line events
  input wire [LEV_N-1:0] lev_valid_i;
  input wire [LEV_N-1:0] lev_kind_i;
  input wire [LEV_N*HART_W-1:0] lev_hart_i;
  input wire [LEV_N*LINE_ADDR_W-1:0] lev_line_i;

  // DTLB port: request in EX, result in TG
  output wire dtlb_valid_o;
  output wire [HART_W-1:0] dtlb_hart_o;
  output wire [VPAGE_W-1:0] dtlb_vpage_o;
  output wire [PC_W-1:0] dtlb_addr_o;
  output wire [SIZE_W-1:0] dtlb_size_o;
  output wire dtlb_store_o;
  output wire [ROB_ID_W-1:0] dtlb_rob_id_o;
  output wire [BR_MASK_W-1:0] dtlb_br_mask_o;
  input wire [DST_W-1:0] dtlb_status_i;
  input wire [CAUSE_W-1:0] dtlb_cause_i;
  input wire [PADDR_W-1:0] dtlb_paddr_i;

  // jc_dc load pipe: TG request, DA forwarding, RES result
  output wire dc_tg_valid_o;
  output wire [HART_W-1:0] dc_tg_hart_o;
  output wire [ROB_ID_W-1:0] dc_tg_rob_id_o;
  output wire [BR_MASK_W-1:0] dc_tg_br_mask_o;
  output wire [LQ_IDX_W-1:0] dc_tg_lq_idx_o;
  output wire [PADDR_W-1:0] dc_tg_paddr_o;
  output wire [SIZE_W-1:0] dc_tg_size_o;
  output wire dc_tg_unsigned_o;
  output wire dc_tg_ra_o;
  output wire [BYTES_W-1:0] dc_da_fwd_mask_o;
  output wire [XLEN-1:0] dc_da_fwd_data_o;
  output wire dc_da_fwd_stall_o;
  input wire dc_res_valid_i;
  input wire [DCS_W-1:0] dc_res_status_i;
  input wire [XLEN-1:0] dc_res_data_i;

  // LQ write at the end of TG
  output wire tgw_valid_o;
  output wire [LQ_IDX_W-1:0] tgw_idx_o;
  output reg [TO_W-1:0] tgw_out_o;
  output reg [CAUSE_W-1:0] tgw_cause_o;
  output wire [XLEN-1:0] tgw_va_o;
  output wire [GRAN_W-1:0] tgw_pa_o;
  output wire [BYTES_W-1:0] tgw_bm_o;
  output reg tgw_fwd_o;
  output reg [SQ_IDX_W-1:0] tgw_fsq_o;
  output reg [WK_W-1:0] tgw_wk_o;
  output reg [SQ_IDX_W-1:0] tgw_widx_o;
  output wire tgw_mark_o;

  // SQ address write at the end of TG
  output wire staw_valid_o;
  output wire [SQ_IDX_W-1:0] staw_idx_o;
  output reg [TO_W-1:0] staw_out_o;
  output reg [CAUSE_W-1:0] staw_cause_o;
  output wire staw_twait_o;
  output wire [HART_W-1:0] staw_hart_o;
  output wire [XLEN-1:0] staw_va_o;
  output wire [GRAN_W-1:0] staw_pa_o;
  output wire [BYTES_W-1:0] staw_bm_o;
  output wire staw_io_o;

  // SQ data write at the end of EX
  output wire stdw_valid_o;
  output wire [SQ_IDX_W-1:0] stdw_idx_o;
  output wire [XLEN-1:0] stdw_data_o;
  output wire stdw_aligned_o;

  // LQ write at the end of RES
  output wire resw_valid_o;
  output wire [LQ_IDX_W-1:0] resw_idx_o;
  output reg [RO_W-1:0] resw_out_o;

  // Register write in RES, and the cancel of a load that jc_iq issued and that does not write
  output wire wb_valid_o;
  output wire [PREG_W-1:0] wb_prd_o;
  output wire wb_fp_o;
  output wire [XLEN-1:0] wb_data_o;
  output wire wb_inv_o;
  output wire cancel_o;
  output wire [RR_W-1:0] cancel_why_o;

  // Per-hart inputs padded to the largest hart count, so that a hart selects in range
  wire [MAX_HARTS*(1)-1:0] ra_active_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, ra_active_i};

  // Reads by a store index see 32 entries; the eight past the SQ read as zero
  wire [32*(1)-1:0] sq_v_i_pad = {{(8 * (1)) {1'b0}}, sq_v_i};
  wire [32*(1)-1:0] sq_av_i_pad = {{(8 * (1)) {1'b0}}, sq_av_i};
  wire [32*(1)-1:0] sq_dv_i_pad = {{(8 * (1)) {1'b0}}, sq_dv_i};
  wire [32*(BYTES_W)-1:0] sq_bm_i_pad = {{(8 * (BYTES_W)) {1'b0}}, sq_bm_i};
  wire [32*(XLEN)-1:0] sq_data_i_pad = {{(8 * (XLEN)) {1'b0}}, sq_data_i};
  wire [32*(SK_W)-1:0] sq_kind_i_pad = {{(8 * (SK_W)) {1'b0}}, sq_kind_i};
  wire [32*(SIZE_W)-1:0] sq_size_i_pad = {{(8 * (SIZE_W)) {1'b0}}, sq_size_i};
  wire [32*(XLEN)-1:0] sq_va_i_pad = {{(8 * (XLEN)) {1'b0}}, sq_va_i};

  // ---------------------------------------------------------------- EX
  wire ex_inj = in_valid_i;
  wire ex_v = is_valid_i || in_valid_i;
  wire [LSU_KIND_W-1:0] ex_kind = ex_inj ? in_kind_i : ((PIPE == 0) ? LK_LOAD : is_kind_i);
  wire [HART_W-1:0] ex_hart = ex_inj ? in_hart_i : is_hart_i;
  wire [ROB_ID_W-1:0] ex_rob = ex_inj ? in_rob_i : is_rob_i;
  wire [BR_MASK_W-1:0] ex_mask_in = ex_inj ? in_mask_i : is_mask_i;
  wire [LQ_IDX_W-1:0] ex_lq = ex_inj ? in_lq_i : is_lq_i;
  wire [SQ_IDX_W-1:0] ex_sq = ex_inj ? in_sq_i : is_sq_i;
  wire ex_load = (ex_kind == LK_LOAD);
  wire ex_sta = (ex_kind == LK_STA);
  wire ex_std = (ex_kind == LK_STD);
  wire ex_alive;
  wire [BR_MASK_W-1:0] ex_mask;

  jc_lsu_kill u_ex_kill (
      .valid_i         (ex_v),
      .mask_i          (ex_mask_in),
      .hart_i          (ex_hart),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (ex_alive),
      .mask_o          (ex_mask)
  );

  // Address add, or the address of a replayed entry
  wire [XLEN-1:0] ex_imm = {{(XLEN - DU_IMM_W) {is_imm_i[DU_IMM_W-1]}}, is_imm_i};
  wire [XLEN-1:0] ex_va = ex_inj ? in_va_i : (is_rs1_i + ex_imm);
  wire [XLEN-1:0] ex_base = ex_inj ? in_va_i : is_rs1_i;

  // Fold a 64-bit address to 41 bits; one that does not fit faults in either mode
  function [PC_W-1:0] fold;
    input [XLEN-1:0] a;
    begin
      if (a[XLEN-1:PC_W-1] == {(XLEN - PC_W + 1) {a[PC_W-1]}}) begin
        fold = a[PC_W-1:0];
      end else begin
        fold = {2'b10, a[PC_W-3:0]};
      end
    end
  endfunction

  wire [PC_W-1:0] ex_addr = fold(ex_va);
  wire [PC_W-1:0] ex_base_addr = fold(ex_base);
  wire base_off_unused = ^ex_base_addr[PAGE_OFF_W-1:0];

  // Size, sign and kind of the entry
  wire [SIZE_W-1:0] ex_size = ex_load ? lq_size_i[ex_lq*SIZE_W+:SIZE_W] : sq_size_i_pad[ex_sq*SIZE_W+:SIZE_W];
  wire ex_uns = lq_uns_i[ex_lq];
  wire [SK_W-1:0] ex_skind = sq_kind_i_pad[ex_sq*SK_W+:SK_W];
  wire ex_ra = ra_active_i_all[ex_hart];
  reg [BYTES_W-1:0] ex_size_bytes;
  reg [XLEN-1:0] ex_size_mask;
  always @* begin
    case (ex_size)
      MEM_SIZE_B: begin
        ex_size_bytes = 8'h01;
        ex_size_mask  = 64'h0000_0000_0000_00FF;
      end
      MEM_SIZE_H: begin
        ex_size_bytes = 8'h03;
        ex_size_mask  = 64'h0000_0000_0000_FFFF;
      end
      MEM_SIZE_W: begin
        ex_size_bytes = 8'h0F;
        ex_size_mask  = 64'h0000_0000_FFFF_FFFF;
      end
      default: begin
        ex_size_bytes = 8'hFF;
        ex_size_mask  = {XLEN{1'b1}};
      end
    endcase
  end
  wire [2:0] ex_low_mask = ex_size_bytes[3:1];
  wire ex_misal = (ex_va[2:0] & ex_low_mask) != 3'b000;
  wire [BYTES_W-1:0] ex_bm = ex_size_bytes << ex_va[2:0];

  // DTLB request with the base register's page
  assign dtlb_valid_o = ex_alive && !ex_std && !ex_misal;
  assign dtlb_hart_o = ex_hart;
  assign dtlb_vpage_o = ex_base_addr[PC_W-1:PAGE_OFF_W];
  assign dtlb_addr_o = ex_addr;
  assign dtlb_size_o = ex_size;
  assign dtlb_store_o = ex_sta && (ex_skind != SK_LR);
  assign dtlb_rob_id_o = ex_rob;
  assign dtlb_br_mask_o = ex_mask;

  // Older stores of the load, barrier and store-set wait
  wire [QN-1:0] ex_osq = lq_osq_i[ex_lq*QN+:QN];
  wire [31:0] ex_osq_pad = {8'd0, ex_osq};
  wire [SQ_IDX_W-1:0] ex_ssd = lq_ssd_i[ex_lq*SQ_IDX_W+:SQ_IDX_W];
  wire ex_barrier = !ex_ra && ((ex_osq & sq_v_i & sq_atom_i) != {QN{1'b0}});
  wire ex_sswait = !ex_ra && lq_ssdv_i[ex_lq] && ex_osq_pad[ex_ssd] && sq_v_i_pad[ex_ssd] && !sq_av_i_pad[ex_ssd];

  // Page-offset match against older stores, with the store address now in TG
  wire [31:0] sta_bit = 32'd1 << sta_idx_i;
  wire sta_bit_unused = ^sta_bit[31:QN];
  reg [QN-1:0] ex_offm;
  integer j;
  always @* begin
    for (j = 0; j < QN; j = j + 1) begin
      ex_offm[j] = ex_osq[j] && sq_v_i[j] && sq_av_i[j] &&
          (sq_pa_i[j*GRAN_W+:PAGE_OFF_W-3] == ex_va[PAGE_OFF_W-1:3]) &&
          ((sq_bm_i[j*BYTES_W+:BYTES_W] & ex_bm) != {BYTES_W{1'b0}});
    end
    if (sta_any_i && (sta_hart_i == ex_hart) && ex_osq_pad[sta_idx_i] &&
        (sta_pa_i[PAGE_OFF_W-4:0] == ex_va[PAGE_OFF_W-1:3]) &&
        ((sta_bm_i & ex_bm) != {BYTES_W{1'b0}})) begin
      ex_offm = ex_offm | sta_bit[QN-1:0];
    end
  end

  // Runahead cache word of the load
  assign rac_idx_o = ex_va[RAC_IDX_W+2:3];

  // Store data, aligned when the address offset is known
  wire ex_sta_now = sta_any_i && (sta_idx_i == ex_sq);
  wire ex_off_known = sq_av_i_pad[ex_sq] || ex_sta_now;
  wire [2:0] ex_off = ex_sta_now ? sta_off_i : sq_va_i_pad[ex_sq*XLEN+:3];
  wire [XLEN-1:0] ex_data = is_rs2_i & ex_size_mask;
  assign stdw_valid_o = (PIPE == 1) && ex_alive && ex_std;
  assign stdw_idx_o = ex_sq;
  assign stdw_aligned_o = ex_off_known;
  assign stdw_data_o = ex_off_known ? (ex_data << {ex_off, 3'b000}) : ex_data;

  // ---------------------------------------------------------------- TG
  reg tg_v_q;
  reg [LSU_KIND_W-1:0] tg_kind_q;
  reg tg_inj_q;
  reg [HART_W-1:0] tg_hart_q;
  reg [ROB_ID_W-1:0] tg_rob_q;
  reg [BR_MASK_W-1:0] tg_mask_q;
  reg [LQ_IDX_W-1:0] tg_lq_q;
  reg [SQ_IDX_W-1:0] tg_sq_q;
  reg [XLEN-1:0] tg_va_q;
  reg [VPAGE_W-1:0] tg_base_q;
  reg [BYTES_W-1:0] tg_bm_q;
  reg [SIZE_W-1:0] tg_size_q;
  reg tg_uns_q;
  reg [SK_W-1:0] tg_skind_q;
  reg tg_misal_q;
  reg tg_barrier_q;
  reg tg_sswait_q;
  reg [SQ_IDX_W-1:0] tg_ssd_q;
  reg [QN-1:0] tg_offm_q;
  reg [QN-1:0] tg_osq_q;
  reg [NH-1:0] tg_rac_hit_q;
  reg [BYTES_W-1:0] tg_rac_bv_q;
  reg [BYTES_W-1:0] tg_rac_binv_q;
  reg [XLEN-1:0] tg_rac_data_q;
  reg [RAC_TAG_W-1:0] tg_rac_tag_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tg_v_q <= 1'b0;
    end else begin
      tg_v_q <= ex_alive && !ex_std;
    end
  end

  always @(posedge clk_i) begin
    if (ex_v) begin
      tg_kind_q <= ex_kind;
      tg_inj_q <= ex_inj;
      tg_hart_q <= ex_hart;
      tg_rob_q <= ex_rob;
      tg_mask_q <= ex_mask;
      tg_lq_q <= ex_lq;
      tg_sq_q <= ex_sq;
      tg_va_q <= ex_va;
      tg_base_q <= ex_base_addr[PC_W-1:PAGE_OFF_W];
      tg_bm_q <= ex_bm;
      tg_size_q <= ex_size;
      tg_uns_q <= ex_uns;
      tg_skind_q <= ex_skind;
      tg_misal_q <= ex_misal;
      tg_barrier_q <= ex_barrier;
      tg_sswait_q <= ex_sswait;
      tg_ssd_q <= ex_ssd;
      tg_offm_q <= ex_offm;
      tg_osq_q <= ex_osq;
      tg_rac_hit_q <= rac_hit_i;
      tg_rac_bv_q <= rac_bv_i;
      tg_rac_binv_q <= rac_binv_i;
      tg_rac_data_q <= rac_data_i;
      tg_rac_tag_q <= rac_tag_i;
    end
  end

  wire tg_alive;
  wire [BR_MASK_W-1:0] tg_mask;

  jc_lsu_kill u_tg_kill (
      .valid_i         (tg_v_q),
      .mask_i          (tg_mask_q),
      .hart_i          (tg_hart_q),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (tg_alive),
      .mask_o          (tg_mask)
  );

  wire tg_load = (tg_kind_q == LK_LOAD);
  wire [31:0] tg_osq_pad = {8'd0, tg_osq_q};
  wire tg_ra = ra_active_i_all[tg_hart_q];
  wire [PC_W-1:0] tg_addr = fold(tg_va_q);
  wire tg_cross = (tg_addr[PC_W-1:PAGE_OFF_W] != tg_base_q);
  wire tg_off_unused = ^tg_addr[PAGE_OFF_W-1:0];
  wire [GRAN_W-1:0] tg_pa = dtlb_paddr_i[PADDR_W-1:3];
  wire tg_io = (dtlb_paddr_i < IO_LIMIT);
  wire tg_ok = !tg_misal_q && !tg_cross && (dtlb_status_i == DST_OK);

  // Full match of older stores and the youngest of them
  reg [QN-1:0] tg_match;
  reg [QN-1:0] tg_young;
  reg [SQ_IDX_W-1:0] tg_fsq;
  reg tg_found;
  integer s;
  always @* begin
    for (s = 0; s < QN; s = s + 1) begin
      tg_match[s] = tg_offm_q[s] && sq_v_i[s] && sq_av_i[s] &&
          (sq_pa_i[s*GRAN_W+PAGE_OFF_W-3+:GRAN_W-PAGE_OFF_W+3] == tg_pa[GRAN_W-1:PAGE_OFF_W-3]);
    end
    tg_found = 1'b0;
    tg_fsq   = {SQ_IDX_W{1'b0}};
    for (s = 0; s < QN; s = s + 1) begin
      tg_young[s] = 1'b0;
    end
    for (s = 0; s < QN; s = s + 1) begin
      if (tg_match[s] && !tg_found) begin
        tg_young[s] = 1'b1;
        for (j = 0; j < QN; j = j + 1) begin
          if (tg_match[j] && sq_old_i[j*QN+s]) begin
            tg_young[s] = 1'b0;
          end
        end
        if (tg_young[s]) begin
          tg_found = 1'b1;
          tg_fsq   = s[SQ_IDX_W-1:0];
        end
      end
    end
  end

  wire [BYTES_W-1:0] tg_st_bm = sq_bm_i_pad[tg_fsq*BYTES_W+:BYTES_W];
  wire tg_cover = ((tg_st_bm & tg_bm_q) == tg_bm_q);
  wire tg_st_dv = sq_dv_i_pad[tg_fsq];
  wire [XLEN-1:0] tg_st_data = sq_data_i_pad[tg_fsq*XLEN+:XLEN];

  // A store address of the same hart in TG of pipe 1 that this load cannot see yet
  wire tg_sta_now = (PIPE == 0) && sta_ok_i && (sta_hart_i == tg_hart_q) && tg_osq_pad[sta_idx_i] &&
      (sta_pa_i == tg_pa) && ((sta_bm_i & tg_bm_q) != {BYTES_W{1'b0}});

  // Runahead cache
  wire [MAX_HARTS-1:0] tg_rac_hit_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, tg_rac_hit_q};
  wire tg_rac_hit = tg_rac_hit_all[tg_hart_q] && (tg_rac_tag_q == dtlb_paddr_i[PADDR_W-1:9]);
  wire [BYTES_W-1:0] tg_rac_have = tg_rac_hit ? (tg_rac_bv_q & tg_bm_q) : {BYTES_W{1'b0}};
  wire tg_rac_full = (tg_rac_have == tg_bm_q) && ((tg_rac_binv_q & tg_bm_q) == {BYTES_W{1'b0}});

  // A line event on the line this load reads now
  reg tg_lev;
  integer m;
  always @* begin
    tg_lev = 1'b0;
    for (m = 0; m < LEV_N; m = m + 1) begin
      if (lev_valid_i[m] && (lev_line_i[m*LINE_ADDR_W+:LINE_ADDR_W] == dtlb_paddr_i[PADDR_W-1:LINE_OFF_W]) &&
          ((lev_kind_i[m] == LEV_EVICT) || (lev_hart_i[m*HART_W+:HART_W] != tg_hart_q))) begin
        tg_lev = 1'b1;
      end
    end
  end

  // Load outcome in TG; TO_CACHE with tg_own goes on to jc_dc for its result
  reg tg_own;
  reg [BYTES_W-1:0] tg_fwd_mask;
  reg [XLEN-1:0] tg_fwd_data;
  reg [RR_W-1:0] tg_why;
  always @* begin
    tgw_out_o = TO_CACHE;
    tgw_cause_o = CAUSE_LOAD_MISALIGNED;
    tgw_fwd_o = 1'b0;
    tgw_fsq_o = tg_fsq;
    tgw_wk_o = WK_NONE;
    tgw_widx_o = tg_fsq;
    tg_own = 1'b0;
    tg_fwd_mask = {BYTES_W{1'b0}};
    tg_fwd_data = tg_st_data;
    tg_why = RR_NONE;
    if (tg_misal_q) begin
      tgw_out_o = TO_EXC;
    end else if (tg_cross) begin
      tgw_out_o = TO_RPL;
      tg_why = RR_PAGE;
    end else if (dtlb_status_i == DST_FAULT) begin
      tgw_out_o   = TO_EXC;
      tgw_cause_o = dtlb_cause_i;
    end else if (dtlb_status_i == DST_WAIT) begin
      tgw_out_o = TO_RPL;
      tgw_wk_o = WK_TLB;
      tg_why = RR_TLB;
    end else if (dtlb_status_i == DST_REPLAY) begin
      tgw_out_o = TO_RPL;
      tg_why = RR_TLB;
    end else if (tg_io) begin
      tgw_out_o = tg_ra ? TO_INV : TO_IOW;
      tg_why = RR_ORDER;
    end else if (tg_barrier_q) begin
      tgw_out_o = TO_RPL;
      tgw_wk_o = WK_BAR;
      tg_why = RR_ORDER;
    end else if (tg_sswait_q) begin
      tgw_out_o = TO_RPL;
      tgw_wk_o = WK_ADDR;
      tgw_widx_o = tg_ssd_q;
      tg_why = RR_SSET;
    end else if (tg_sta_now) begin
      tgw_out_o = tg_ra ? TO_INV : TO_RPL;
      tg_why = RR_STORE;
    end else if (tg_found) begin
      if (tg_cover && tg_st_dv) begin
        tg_own = 1'b1;
        tgw_fwd_o = 1'b1;
        tg_fwd_mask = tg_st_bm;
      end else begin
        tgw_out_o = tg_ra ? TO_INV : TO_RPL;
        tgw_wk_o = tg_cover ? WK_DATA : WK_GONE;
        tg_why = RR_STORE;
      end
    end else if (tg_ra && (tg_rac_have != {BYTES_W{1'b0}})) begin
      if (tg_rac_full) begin
        tg_own = 1'b1;
        tg_fwd_mask = tg_bm_q;
        tg_fwd_data = tg_rac_data_q;
      end else begin
        tgw_out_o = TO_INV;
      end
    end else begin
      tg_own = 1'b1;
    end
    if (tg_ra && (tgw_out_o == TO_EXC)) begin
      tgw_out_o = TO_INV;
    end
  end

  // Loads reach jc_dc once translation passed; later TG findings stall them in DA
  wire tg_to_dc = tg_alive && tg_load && tg_ok && !tg_io && !tg_barrier_q && !tg_sswait_q;

  assign dc_tg_valid_o = tg_to_dc;
  assign dc_tg_hart_o = tg_hart_q;
  assign dc_tg_rob_id_o = tg_rob_q;
  assign dc_tg_br_mask_o = tg_mask_q;
  assign dc_tg_lq_idx_o = tg_lq_q;
  assign dc_tg_paddr_o = {dtlb_paddr_i[PADDR_W-1:3], tg_va_q[2:0]};
  assign dc_tg_size_o = tg_size_q;
  assign dc_tg_unsigned_o = tg_uns_q;
  assign dc_tg_ra_o = tg_ra;

  assign tgw_valid_o = tg_alive && tg_load;
  assign tgw_idx_o = tg_lq_q;
  assign tgw_va_o = tg_va_q;
  assign tgw_pa_o = tg_pa;
  assign tgw_bm_o = tg_bm_q;
  assign tgw_mark_o = tg_lev && !tg_ra;

  // Store address outcome in TG
  wire tg_lr = (tg_skind_q == SK_LR);
  wire tg_atom = (tg_skind_q != SK_STORE);
  always @* begin
    staw_out_o   = TO_CACHE;
    staw_cause_o = tg_lr ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
    if (tg_misal_q) begin
      staw_out_o = TO_EXC;
    end else if (tg_cross || (dtlb_status_i == DST_WAIT) || (dtlb_status_i == DST_REPLAY)) begin
      staw_out_o = TO_RPL;
    end else if (dtlb_status_i == DST_FAULT) begin
      staw_out_o   = TO_EXC;
      staw_cause_o = dtlb_cause_i;
    end else if (tg_io && tg_atom) begin
      staw_out_o   = TO_EXC;
      staw_cause_o = tg_lr ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
    end else if (tg_io && tg_ra) begin
      staw_out_o = TO_INV;
    end
    if (tg_ra && (staw_out_o == TO_EXC)) begin
      staw_out_o = TO_INV;
    end
  end

  assign staw_valid_o = (PIPE == 1) && tg_alive && (tg_kind_q == LK_STA);
  assign staw_idx_o = tg_sq_q;
  assign staw_twait_o = !tg_cross && (dtlb_status_i == DST_WAIT);
  assign staw_hart_o = tg_hart_q;
  assign staw_va_o = tg_va_q;
  assign staw_pa_o = tg_pa;
  assign staw_bm_o = tg_bm_q;
  assign staw_io_o = tg_io;

  // ---------------------------------------------------------------- DA, LW, RES
  reg da_v_q;
  reg da_own_q;
  reg da_iss_q;
  reg [HART_W-1:0] da_hart_q;
  reg [BR_MASK_W-1:0] da_mask_q;
  reg [LQ_IDX_W-1:0] da_lq_q;
  reg [RR_W-1:0] da_why_q;
  reg [BYTES_W-1:0] da_fwd_mask_q;
  reg [XLEN-1:0] da_fwd_data_q;
  reg da_stall_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      da_v_q <= 1'b0;
    end else begin
      da_v_q <= tg_alive && tg_load;
    end
  end

  always @(posedge clk_i) begin
    if (tg_v_q) begin
      da_own_q <= tg_to_dc && tg_own;
      da_iss_q <= !tg_inj_q;
      da_hart_q <= tg_hart_q;
      da_mask_q <= tg_mask;
      da_lq_q <= tg_lq_q;
      da_why_q <= tg_why;
      da_fwd_mask_q <= tg_fwd_mask;
      da_fwd_data_q <= tg_fwd_data;
      da_stall_q <= !tg_own;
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

  reg lw_v_q;
  reg lw_own_q;
  reg lw_iss_q;
  reg [HART_W-1:0] lw_hart_q;
  reg [BR_MASK_W-1:0] lw_mask_q;
  reg [LQ_IDX_W-1:0] lw_lq_q;
  reg [RR_W-1:0] lw_why_q;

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
      lw_why_q  <= da_why_q;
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

  reg rs_v_q;
  reg rs_own_q;
  reg rs_iss_q;
  reg [HART_W-1:0] rs_hart_q;
  reg [BR_MASK_W-1:0] rs_mask_q;
  reg [LQ_IDX_W-1:0] rs_lq_q;
  reg [RR_W-1:0] rs_why_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_v_q <= 1'b0;
    end else begin
      rs_v_q <= lw_alive;
    end
  end

  always @(posedge clk_i) begin
    if (lw_v_q) begin
      rs_own_q  <= lw_own_q;
      rs_iss_q  <= lw_iss_q;
      rs_hart_q <= lw_hart_q;
      rs_mask_q <= lw_mask;
      rs_lq_q   <= lw_lq_q;
      rs_why_q  <= lw_why_q;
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

  // Result of a load that went to jc_dc on its own account
  wire rs_own = rs_alive && rs_own_q && dc_res_valid_i;
  always @* begin
    case (dc_res_status_i)
      DCS_HIT: resw_out_o = RO_HIT;
      DCS_MISS: resw_out_o = RO_MISS;
      DCS_INV: resw_out_o = RO_INV;
      DCS_POISON: resw_out_o = RO_POISON;
      default: resw_out_o = RO_RPL;
    endcase
  end

  assign resw_valid_o = rs_own;
  assign resw_idx_o   = rs_lq_q;

  wire rs_box = lq_box_i[rs_lq_q];
  assign wb_valid_o = rs_own && ((dc_res_status_i == DCS_HIT) || (dc_res_status_i == DCS_INV));
  assign wb_prd_o = lq_prd_i[rs_lq_q*PREG_W+:PREG_W];
  assign wb_fp_o = lq_rdfp_i[rs_lq_q];
  assign wb_inv_o = (dc_res_status_i == DCS_INV);
  assign wb_data_o = rs_box ? {32'hFFFF_FFFF, dc_res_data_i[31:0]} : dc_res_data_i;

  assign cancel_o = rs_alive && rs_iss_q && !wb_valid_o;
  assign cancel_why_o = rs_own ? RR_CACHE : rs_why_q;

endmodule
