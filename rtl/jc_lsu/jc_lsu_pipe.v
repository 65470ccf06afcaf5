// One memory pipe from EX to TG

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
    is_inv_i,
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
    lq_blk_err_i,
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
    rac_valid_i,
    rac_hart_i,
    rac_bv_i,
    rac_binv_i,
    rac_data_i,
    rac_tag_i,
    rw_valid_i,
    rw_hart_i,
    rw_pa_i,
    rw_bm_i,
    rw_inv_i,
    rw_data_i,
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
    dc_lw_ok_i,
    dc_lw_hit_i,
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
    stdw_inv_o,
    stdw_idx_o,
    stdw_data_o,
    stdw_aligned_o,
    resw_valid_o,
    resw_idx_o,
    resw_out_o,
    wb_claim_o,
    wb_valid_o,
    wb_prd_o,
    wb_fp_o,
    wb_data_o,
    wb_inv_o,
    cancel_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NH = NUM_HARTS;
  localparam QN = SQ_N;
  localparam RWL = 2 * COMMIT_W;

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
  input wire is_inv_i;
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
  input wire [LQ_N-1:0] lq_blk_err_i;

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
  input wire rac_valid_i;
  input wire [HART_W-1:0] rac_hart_i;
  input wire [BYTES_W-1:0] rac_bv_i;
  input wire [BYTES_W-1:0] rac_binv_i;
  input wire [XLEN-1:0] rac_data_i;
  input wire [RAC_TAG_W-1:0] rac_tag_i;

  // Runahead cache writes of the cycle before and of this cycle, oldest lane first
  input wire [RWL-1:0] rw_valid_i;
  input wire [RWL*HART_W-1:0] rw_hart_i;
  input wire [RWL*GRAN_W-1:0] rw_pa_i;
  input wire [RWL*BYTES_W-1:0] rw_bm_i;
  input wire [RWL-1:0] rw_inv_i;
  input wire [RWL*XLEN-1:0] rw_data_i;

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
  input wire dc_lw_ok_i;
  input wire dc_lw_hit_i;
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
  output wire [SQ_IDX_W-1:0] tgw_fsq_o;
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
  output wire stdw_inv_o;
  output wire [SQ_IDX_W-1:0] stdw_idx_o;
  output wire [XLEN-1:0] stdw_data_o;
  output wire stdw_aligned_o;

  // LQ write at the end of RES
  output wire resw_valid_o;
  output wire [LQ_IDX_W-1:0] resw_idx_o;
  output wire [RO_W-1:0] resw_out_o;

  // Register write in RES, and the cancel in LW of a load that jc_iq issued
  output wire wb_claim_o;
  output wire wb_valid_o;
  output wire [PREG_W-1:0] wb_prd_o;
  output wire wb_fp_o;
  output wire [XLEN-1:0] wb_data_o;
  output wire wb_inv_o;
  output wire cancel_o;

  // Per-hart inputs padded to the largest hart count, so that a hart selects in range
  wire [MAX_HARTS*(1)-1:0] ra_active_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, ra_active_i};


  // Reads by a store index see 32 entries; the eight past the SQ read as zero
  wire [32*(1)-1:0] sq_v_i_pad = {{(8 * (1)) {1'b0}}, sq_v_i};
  wire [32*(1)-1:0] sq_av_i_pad = {{(8 * (1)) {1'b0}}, sq_av_i};
  wire [32*(SK_W)-1:0] sq_kind_i_pad = {{(8 * (SK_W)) {1'b0}}, sq_kind_i};
  wire [32*(SIZE_W)-1:0] sq_size_i_pad = {{(8 * (SIZE_W)) {1'b0}}, sq_size_i};
  wire [32*(XLEN)-1:0] sq_va_i_pad = {{(8 * (XLEN)) {1'b0}}, sq_va_i};

  // ---------------------------------------------------------------- EX
  wire ex_inj = in_valid_i;
  wire ex_v = is_valid_i || in_valid_i;
  wire ex_inv = !ex_inj && is_inv_i;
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

  // Address add, or the address of a replayed entry. The immediate of an atomic holds its aq and
  // rl bits, so an atomic adds zero.
  wire is_atom = (PIPE == 1) && (is_kind_i == LK_STA) &&
      (sq_kind_i_pad[is_sq_i*SK_W+:SK_W] != SK_STORE);
  wire [XLEN-1:0] ex_imm = is_atom ? {XLEN{1'b0}} :
      {{(XLEN - DU_IMM_W) {is_imm_i[DU_IMM_W-1]}}, is_imm_i};
  wire [XLEN-1:0] is_va = is_rs1_i + ex_imm;
  wire [XLEN-1:0] ex_va = ex_inj ? in_va_i : is_va;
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

  // Fold the issued address with carry select: the upper sum is ready for both carries
  localparam HI_W = XLEN - PC_W;
  wire [PC_W:0] lo_sum = {1'b0, is_rs1_i[PC_W-1:0]} + {1'b0, ex_imm[PC_W-1:0]};
  wire [HI_W-1:0] hi_sum0 = is_rs1_i[XLEN-1:PC_W] + ex_imm[XLEN-1:PC_W];
  wire [HI_W-1:0] hi_sum1 = is_rs1_i[XLEN-1:PC_W] + ex_imm[XLEN-1:PC_W] + 1'b1;
  wire hi0_pos = (hi_sum0 == {HI_W{1'b0}});
  wire hi0_neg = (hi_sum0 == {HI_W{1'b1}});
  wire hi1_pos = (hi_sum1 == {HI_W{1'b0}});
  wire hi1_neg = (hi_sum1 == {HI_W{1'b1}});
  wire lo_top = lo_sum[PC_W-1];
  wire is_fits = lo_sum[PC_W] ? (lo_top ? hi1_neg : hi1_pos) : (lo_top ? hi0_neg : hi0_pos);
  wire [PC_W-1:0] is_addr = is_fits ? lo_sum[PC_W-1:0] : {2'b10, lo_sum[PC_W-3:0]};
  wire [PC_W-1:0] ex_addr = ex_inj ? fold(in_va_i) : is_addr;
  wire [PC_W-1:0] ex_base_addr = fold(ex_base);
  wire base_off_unused = ^ex_base_addr[PAGE_OFF_W-1:0];

  // Size, sign and kind of the entry
  wire [SIZE_W-1:0] ex_size = ex_load ? lq_size_i[ex_lq*SIZE_W+:SIZE_W] : sq_size_i_pad[ex_sq*SIZE_W+:SIZE_W];
  wire ex_uns = lq_uns_i[ex_lq];
  wire ex_blk_err = ex_load && lq_blk_err_i[ex_lq];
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
  wire [2:0] ex_low_mask = {ex_size_bytes[7], ex_size_bytes[3], ex_size_bytes[1]};
  wire ex_misal = (ex_va[2:0] & ex_low_mask) != 3'b000;
  wire [BYTES_W-1:0] ex_bm = ex_size_bytes << ex_va[2:0];

  // DTLB request with the base register's page; an INV micro-op makes no access
  assign dtlb_valid_o = ex_alive && !ex_std && !ex_misal && !ex_inv;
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

  // Runahead cache word of the load
  assign rac_idx_o = ex_va[RAC_IDX_W+2:3];

  // Store data, aligned when the address offset is known; written whatever the kill
  wire ex_sta_now = sta_any_i && (sta_idx_i == ex_sq);
  wire ex_off_known = sq_av_i_pad[ex_sq] || ex_sta_now;
  wire [2:0] ex_off = ex_sta_now ? sta_off_i : sq_va_i_pad[ex_sq*XLEN+:3];
  wire [XLEN-1:0] ex_data = is_rs2_i & ex_size_mask;
  assign stdw_valid_o = (PIPE == 1) && ex_v && ex_std;
  assign stdw_inv_o = ex_inv;
  assign stdw_idx_o = ex_sq;
  assign stdw_aligned_o = ex_off_known;
  assign stdw_data_o = ex_off_known ? (ex_data << {ex_off, 3'b000}) : ex_data;

  // ---------------------------------------------------------------- TG
  reg tg_v_q;
  reg [LSU_KIND_W-1:0] tg_kind_q;
  reg tg_inj_q;
  reg tg_inv_q;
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
  reg tg_blk_err_q;
  reg [SQ_IDX_W-1:0] tg_ssd_q;
  reg tg_rac_v_q;
  reg [HART_W-1:0] tg_rac_hart_q;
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
      tg_inv_q <= ex_inv;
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
      tg_blk_err_q <= ex_blk_err;
      tg_ssd_q <= ex_ssd;
      tg_rac_v_q <= rac_valid_i;
      tg_rac_hart_q <= rac_hart_i;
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
  wire tg_ra = ra_active_i_all[tg_hart_q];
  wire [PC_W-1:0] tg_addr = fold(tg_va_q);
  wire tg_cross = (tg_addr[PC_W-1:PAGE_OFF_W] != tg_base_q);
  wire tg_off_unused = ^tg_addr[PAGE_OFF_W-1:0];
  wire [GRAN_W-1:0] tg_pa = dtlb_paddr_i[PADDR_W-1:3];
  wire tg_io = (dtlb_paddr_i < IO_LIMIT);
  wire tg_ok = !tg_misal_q && !tg_cross && (dtlb_status_i == DST_OK);

  // Store queue search: page offset in EX, page and youngest match in TG
  wire tg_found;
  wire [BYTES_W-1:0] tg_st_bm;
  wire tg_st_dv;
  wire tg_st_atom;
  wire [XLEN-1:0] tg_st_data;
  wire tg_sta_now;

  jc_lsu_fwd #(
      .PIPE(PIPE)
  ) u_fwd (
      .clk_i       (clk_i),
      .ex_valid_i  (ex_v),
      .ex_hart_i   (ex_hart),
      .ex_osq_i    (ex_osq),
      .ex_off_i    (ex_va[PAGE_OFF_W-1:3]),
      .ex_bm_i     (ex_bm),
      .tg_hart_i   (tg_hart_q),
      .tg_pa_i     (tg_pa),
      .tg_bm_i     (tg_bm_q),
      .sq_v_i      (sq_v_i),
      .sq_av_i     (sq_av_i),
      .sq_dv_i     (sq_dv_i),
      .sq_atom_i   (sq_atom_i),
      .sq_pa_i     (sq_pa_i),
      .sq_bm_i     (sq_bm_i),
      .sq_data_i   (sq_data_i),
      .sq_old_i    (sq_old_i),
      .sta_any_i   (sta_any_i),
      .sta_ok_i    (sta_ok_i),
      .sta_hart_i  (sta_hart_i),
      .sta_idx_i   (sta_idx_i),
      .sta_pa_i    (sta_pa_i),
      .sta_bm_i    (sta_bm_i),
      .tg_found_o  (tg_found),
      .tg_fsq_o    (tgw_fsq_o),
      .tg_st_bm_o  (tg_st_bm),
      .tg_st_dv_o  (tg_st_dv),
      .tg_st_atom_o(tg_st_atom),
      .tg_st_data_o(tg_st_data),
      .tg_sta_now_o(tg_sta_now)
  );

  wire tg_cover = ((tg_st_bm & tg_bm_q) == tg_bm_q);

  // Runahead cache. A store reaches the array one cycle after it leaves the SQ, so the EX read
  // misses the stores that left in the cycle before EX and in EX, and their writes apply here.
  wire tg_rac_v;
  wire [HART_W-1:0] tg_rac_hart;
  wire [RAC_TAG_W-1:0] tg_rac_tag;
  wire [BYTES_W-1:0] tg_rac_bv;
  wire [BYTES_W-1:0] tg_rac_binv;
  wire [XLEN-1:0] tg_rac_data;

  jc_lsu_racfwd #(
      .LANES(RWL)
  ) u_racfwd (
      .idx_i     (tg_va_q[RAC_IDX_W+2:3]),
      .valid_i   (tg_rac_v_q),
      .hart_i    (tg_rac_hart_q),
      .tag_i     (tg_rac_tag_q),
      .bv_i      (tg_rac_bv_q),
      .binv_i    (tg_rac_binv_q),
      .data_i    (tg_rac_data_q),
      .wr_valid_i(rw_valid_i),
      .wr_hart_i (rw_hart_i),
      .wr_pa_i   (rw_pa_i),
      .wr_bm_i   (rw_bm_i),
      .wr_inv_i  (rw_inv_i),
      .wr_data_i (rw_data_i),
      .valid_o   (tg_rac_v),
      .hart_o    (tg_rac_hart),
      .tag_o     (tg_rac_tag),
      .bv_o      (tg_rac_bv),
      .binv_o    (tg_rac_binv),
      .data_o    (tg_rac_data)
  );

  wire tg_rac_hit = tg_rac_v && (tg_rac_hart == tg_hart_q) && (tg_rac_tag == dtlb_paddr_i[PADDR_W-1:9]);
  wire [BYTES_W-1:0] tg_rac_have = tg_rac_hit ? (tg_rac_bv & tg_bm_q) : {BYTES_W{1'b0}};
  wire tg_rac_full = (tg_rac_have == tg_bm_q) && ((tg_rac_binv & tg_bm_q) == {BYTES_W{1'b0}});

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
  always @* begin
    tgw_out_o = TO_CACHE;
    tgw_cause_o = CAUSE_LOAD_MISALIGNED;
    tgw_fwd_o = 1'b0;
    tgw_wk_o = WK_NONE;
    tgw_widx_o = tgw_fsq_o;
    tg_own = 1'b0;
    tg_fwd_mask = {BYTES_W{1'b0}};
    tg_fwd_data = tg_st_data;
    if (tg_inv_q) begin
      tgw_out_o = TO_INV;
    end else if (tg_misal_q) begin
      tgw_out_o = TO_EXC;
    end else if (tg_cross) begin
      tgw_out_o = TO_RPL;
    end else if (dtlb_status_i == DST_FAULT) begin
      tgw_out_o   = TO_EXC;
      tgw_cause_o = dtlb_cause_i;
    end else if (dtlb_status_i == DST_WAIT) begin
      tgw_out_o = TO_RPL;
      tgw_wk_o  = WK_TLB;
    end else if (dtlb_status_i == DST_REPLAY) begin
      tgw_out_o = TO_RPL;
    end else if (tg_blk_err_q) begin
      tgw_out_o   = TO_EXC;
      tgw_cause_o = CAUSE_LOAD_ACCESS;
    end else if (tg_io) begin
      tgw_out_o = tg_ra ? TO_INV : TO_IOW;
    end else if (tg_barrier_q) begin
      tgw_out_o = TO_RPL;
      tgw_wk_o  = WK_BAR;
    end else if (tg_sswait_q) begin
      tgw_out_o  = TO_RPL;
      tgw_wk_o   = WK_ADDR;
      tgw_widx_o = tg_ssd_q;
    end else if (tg_sta_now) begin
      tgw_out_o = tg_ra ? TO_INV : TO_RPL;
    end else if (tg_found) begin
      // An atomic in runahead writes nothing, so its operand is no value to forward
      if (tg_cover && tg_st_dv && !tg_st_atom) begin
        tg_own = 1'b1;
        tgw_fwd_o = 1'b1;
        tg_fwd_mask = tg_st_bm;
      end else begin
        tgw_out_o = tg_ra ? TO_INV : TO_RPL;
        tgw_wk_o  = (tg_cover && !tg_st_atom) ? WK_DATA : WK_GONE;
      end
    end else if (tg_ra && (tg_rac_have != {BYTES_W{1'b0}})) begin
      if (tg_rac_full) begin
        tg_own = 1'b1;
        tg_fwd_mask = tg_bm_q;
        tg_fwd_data = tg_rac_data;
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
  wire tg_to_dc = tg_alive && tg_load && !tg_inv_q && tg_ok && !tg_blk_err_q && !tg_io && !tg_barrier_q &&
      !tg_sswait_q;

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
    if (tg_inv_q) begin
      staw_out_o = TO_INV;
    end else if (tg_misal_q) begin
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
  assign staw_twait_o = !tg_inv_q && !tg_misal_q && !tg_cross && (dtlb_status_i == DST_WAIT);
  assign staw_hart_o = tg_hart_q;
  assign staw_va_o = tg_va_q;
  assign staw_pa_o = tg_pa;
  assign staw_bm_o = tg_bm_q;
  assign staw_io_o = tg_io;

  // ---------------------------------------------------------------- DA, LW, RES
  jc_lsu_res #(
      .NUM_HARTS(NUM_HARTS)
  ) u_res (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .brk_valid_i      (brk_valid_i),
      .brk_mispredict_i (brk_mispredict_i),
      .brk_tag_i        (brk_tag_i),
      .flush_valid_i    (flush_valid_i),
      .flush_hart_i     (flush_hart_i),
      .ra_active_i      (ra_active_i),
      .tg_valid_i       (tg_alive && tg_load),
      .tg_any_i         (tg_v_q),
      .tg_own_i         (tg_to_dc && tg_own),
      .tg_iss_i         (!tg_inj_q),
      .tg_hart_i        (tg_hart_q),
      .tg_mask_i        (tg_mask),
      .tg_lq_i          (tg_lq_q),
      .tg_fwd_mask_i    (tg_fwd_mask),
      .tg_fwd_data_i    (tg_fwd_data),
      .lq_prd_i         (lq_prd_i),
      .lq_rdfp_i        (lq_rdfp_i),
      .lq_box_i         (lq_box_i),
      .dc_da_fwd_mask_o (dc_da_fwd_mask_o),
      .dc_da_fwd_data_o (dc_da_fwd_data_o),
      .dc_da_fwd_stall_o(dc_da_fwd_stall_o),
      .dc_lw_ok_i       (dc_lw_ok_i),
      .dc_lw_hit_i      (dc_lw_hit_i),
      .dc_res_valid_i   (dc_res_valid_i),
      .dc_res_status_i  (dc_res_status_i),
      .dc_res_data_i    (dc_res_data_i),
      .cancel_o         (cancel_o),
      .resw_valid_o     (resw_valid_o),
      .resw_idx_o       (resw_idx_o),
      .resw_out_o       (resw_out_o),
      .wb_claim_o       (wb_claim_o),
      .wb_valid_o       (wb_valid_o),
      .wb_prd_o         (wb_prd_o),
      .wb_fp_o          (wb_fp_o),
      .wb_data_o        (wb_data_o),
      .wb_inv_o         (wb_inv_o)
  );

endmodule
