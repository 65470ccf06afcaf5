// Rename R2 stage

module jc_ren_r2 #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    r1_go_i,
    r1_hart_i,
    r1_lane_i,
    r1_uop_i,
    r1_class_i,
    r1_need_i,
    r1_to_a_i,
    r1_src_en_i,
    r1_src_fp_i,
    r1_src_map_i,
    r1_in_hit_i,
    r1_in_lane_i,
    r1_prev_hit_i,
    r1_prev_lane_i,
    rec_valid_i,
    rec_hart_i,
    hart_kill_i,
    ra_mode_i,
    ds_ready_i,
    ds_pdst_i,
    int_ready_i,
    int_preg_i,
    fp_ready_i,
    fp_preg_i,
    pick_valid_i,
    pick_tag_i,
    hart_mask_i,
    clear_i,
    int_busy_i,
    int_inv_i,
    fp_busy_i,
    fp_inv_i,
    r2_ready_o,
    r2_go_o,
    r2_valid_o,
    r2_hart_o,
    r2_lane_o,
    r2_class_o,
    r2_rd_o,
    r2_need_o,
    int_lane_o,
    fp_lane_o,
    take_valid_o,
    take_lane_o,
    n2_lane_o,
    n2_uop_o,
    n2_class_o,
    n2_pdst_o,
    n2_psrc_o,
    n2_ready_o,
    n2_inv_o,
    n2_mask_o,
    n2_tag_o,
    n2_snap_o,
    n2_done_o,
    n2_inv_done_o,
    n2_inv_dest_o,
    n2_iqa_o,
    n2_iqb_o,
    n2_iqm_o,
    n2_iqf_o,
    n2_lq_o,
    n2_sq_o,
    n2_lq_ord_o,
    n2_sq_ord_o,
    n2_need_o,
    n2_iq_need_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_ren_defs.vh"

  localparam LANES = REN_LANES;
  localparam SRCS = LANES * REN_SRC_N;
  localparam OPNDS = LANES * REN_OPND_N;
  localparam NEED_REC_W = REN_RES_N * REN_NEED_W;
  localparam FP_IDX_W = $clog2(PREG_FP_N);

  input wire clk_i;
  input wire rst_ni;
  input wire r1_go_i;
  input wire [HART_W-1:0] r1_hart_i;
  input wire [LANES-1:0] r1_lane_i;
  input wire [LANES*DU_W-1:0] r1_uop_i;
  input wire [LANES*REN_CL_W-1:0] r1_class_i;
  input wire [NEED_REC_W-1:0] r1_need_i;
  input wire [REN_NEED_W-1:0] r1_to_a_i;
  input wire [SRCS-1:0] r1_src_en_i;
  input wire [SRCS-1:0] r1_src_fp_i;
  input wire [SRCS*PREG_W-1:0] r1_src_map_i;
  input wire [SRCS-1:0] r1_in_hit_i;
  input wire [SRCS*REN_LANE_W-1:0] r1_in_lane_i;
  input wire [SRCS-1:0] r1_prev_hit_i;
  input wire [SRCS*REN_LANE_W-1:0] r1_prev_lane_i;
  input wire rec_valid_i;
  input wire [HART_W-1:0] rec_hart_i;
  input wire [NUM_HARTS-1:0] hart_kill_i;
  input wire [NUM_HARTS-1:0] ra_mode_i;
  input wire ds_ready_i;
  input wire [LANES*PREG_W-1:0] ds_pdst_i;
  input wire int_ready_i;
  input wire [LANES*PREG_W-1:0] int_preg_i;
  input wire fp_ready_i;
  input wire [LANES*PREG_W-1:0] fp_preg_i;
  input wire [REN_TAKES-1:0] pick_valid_i;
  input wire [REN_TAKES*BR_TAG_W-1:0] pick_tag_i;
  input wire [NUM_HARTS*BR_MASK_W-1:0] hart_mask_i;
  input wire [BR_MASK_W-1:0] clear_i;
  input wire [PREG_INT_N-1:0] int_busy_i;
  input wire [PREG_INT_N-1:0] int_inv_i;
  input wire [PREG_FP_N-1:0] fp_busy_i;
  input wire [PREG_FP_N-1:0] fp_inv_i;
  output wire r2_ready_o;
  output wire r2_go_o;
  output wire r2_valid_o;
  output wire [HART_W-1:0] r2_hart_o;
  output wire [LANES-1:0] r2_lane_o;
  output wire [LANES*REN_CL_W-1:0] r2_class_o;
  output wire [LANES*AREG_W-1:0] r2_rd_o;
  output wire [NEED_REC_W-1:0] r2_need_o;
  output wire [LANES-1:0] int_lane_o;
  output wire [LANES-1:0] fp_lane_o;
  output wire [REN_TAKES-1:0] take_valid_o;
  output wire [REN_TAKES*REN_LANE_W-1:0] take_lane_o;
  output wire [LANES-1:0] n2_lane_o;
  output wire [LANES*DU_W-1:0] n2_uop_o;
  output wire [LANES*REN_CL_W-1:0] n2_class_o;
  output wire [LANES*PREG_W-1:0] n2_pdst_o;
  output wire [SRCS*PREG_W-1:0] n2_psrc_o;
  output wire [OPNDS-1:0] n2_ready_o;
  output wire [OPNDS-1:0] n2_inv_o;
  output wire [LANES*BR_MASK_W-1:0] n2_mask_o;
  output wire [LANES*BR_TAG_W-1:0] n2_tag_o;
  output wire [LANES-1:0] n2_snap_o;
  output wire [LANES-1:0] n2_done_o;
  output wire [LANES-1:0] n2_inv_done_o;
  output wire [LANES-1:0] n2_inv_dest_o;
  output wire [LANES-1:0] n2_iqa_o;
  output wire [LANES-1:0] n2_iqb_o;
  output wire [LANES-1:0] n2_iqm_o;
  output wire [LANES-1:0] n2_iqf_o;
  output wire [LANES-1:0] n2_lq_o;
  output wire [LANES-1:0] n2_sq_o;
  output wire [LANES*REN_LANE_W-1:0] n2_lq_ord_o;
  output wire [LANES*REN_LANE_W-1:0] n2_sq_ord_o;
  output wire [NEED_REC_W-1:0] n2_need_o;
  output wire [4*REN_NEED_W-1:0] n2_iq_need_o;

  // Read one bit of an integer register vector, zero past its end
  function int_bit;
    input [PREG_INT_N-1:0] vec;
    input [PREG_W-1:0] index;
    reg [(1<<PREG_W)-1:0] padded;
    begin
      padded = {(1 << PREG_W) {1'b0}};
      padded[PREG_INT_N-1:0] = vec;
      int_bit = padded[index];
    end
  endfunction

  // Stage registers
  reg r2_valid_q;
  reg [HART_W-1:0] hart_q;
  reg [LANES-1:0] lane_q;
  reg [LANES*DU_W-1:0] uop_q;
  reg [LANES*REN_CL_W-1:0] cls_q;
  reg [NEED_REC_W-1:0] need_q;
  reg [REN_NEED_W-1:0] to_a_q;
  reg [SRCS-1:0] src_en_q;
  reg [SRCS-1:0] src_fp_q;
  reg [SRCS*PREG_W-1:0] src_map_q;
  reg [SRCS-1:0] in_hit_q;
  reg [SRCS*REN_LANE_W-1:0] in_lane_q;
  reg [SRCS-1:0] prev_hit_q;
  reg [SRCS*REN_LANE_W-1:0] prev_lane_q;

  // Kill and advance
  reg kill;
  reg [BR_MASK_W-1:0] base_mask;
  reg ra_mode;
  integer h;
  always @* begin
    kill = rec_valid_i && rec_hart_i == hart_q;
    base_mask = {BR_MASK_W{1'b0}};
    ra_mode = 1'b0;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (hart_q == h[HART_W-1:0]) begin
        kill = kill || hart_kill_i[h];
        base_mask = hart_mask_i[h*BR_MASK_W+:BR_MASK_W] & ~clear_i;
        ra_mode = ra_mode_i[h];
      end
    end
    kill = kill && r2_valid_q;
  end

  wire [REN_NEED_W-1:0] snap_need = need_q[REN_RES_SNAP*REN_NEED_W+:REN_NEED_W];
  wire [REN_NEED_W-1:0] snap_have = {{(REN_NEED_W - 1) {1'b0}}, pick_valid_i[0]} +
      {{(REN_NEED_W - 1) {1'b0}}, pick_valid_i[REN_TAKES-1]};
  wire r2_go = r2_valid_q && !kill && int_ready_i && fp_ready_i && snap_need <= snap_have &&
      ds_ready_i;
  wire r2_ready = !r2_valid_q || r2_go || kill;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= r1_go_i || (r2_valid_q && !r2_go && !kill);
    end
  end

  always @(posedge clk_i) begin
    if (r1_go_i) begin
      hart_q <= r1_hart_i;
      lane_q <= r1_lane_i;
      uop_q <= r1_uop_i;
      cls_q <= r1_class_i;
      need_q <= r1_need_i;
      to_a_q <= r1_to_a_i;
      src_en_q <= r1_src_en_i;
      src_fp_q <= r1_src_fp_i;
      src_map_q <= r1_src_map_i;
      in_hit_q <= r1_in_hit_i;
      in_lane_q <= r1_in_lane_i;
      prev_hit_q <= r1_prev_hit_i;
      prev_lane_q <= r1_prev_lane_i;
    end
  end

  // Destinations per file
  reg [LANES-1:0] int_lane;
  reg [LANES-1:0] fp_lane;
  reg [LANES*PREG_W-1:0] pdst;
  reg [LANES*AREG_W-1:0] rd;
  integer k;
  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      int_lane[k] = lane_q[k] && cls_q[k*REN_CL_W+REN_CL_DST] && !cls_q[k*REN_CL_W+REN_CL_DFP];
      fp_lane[k] = lane_q[k] && cls_q[k*REN_CL_W+REN_CL_DST] && cls_q[k*REN_CL_W+REN_CL_DFP];
      pdst[k*PREG_W+:PREG_W] = fp_lane[k] ? fp_preg_i[k*PREG_W+:PREG_W] :
          int_preg_i[k*PREG_W+:PREG_W];
      rd[k*AREG_W+:AREG_W] = uop_q[k*DU_W+DU_RD_LSB+:AREG_W];
    end
  end

  // Resolve operands lane by lane, carrying INV through the group
  reg [SRCS*PREG_W-1:0] psrc;
  reg [SRCS-1:0] src_ready;
  reg [SRCS-1:0] src_inv;
  reg [OPNDS-1:0] ready;
  reg [OPNDS-1:0] inv;
  reg [LANES-1:0] inv_done;
  reg [LANES-1:0] inv_dest;
  reg [LANES-1:0] done;
  reg [PREG_W-1:0] map_preg;
  reg [REN_LANE_W-1:0] in_from;
  reg [REN_LANE_W-1:0] prev_from;
  reg inv_src;
  integer s;
  integer i;
  always @* begin
    inv_done = {LANES{1'b0}};
    inv_dest = {LANES{1'b0}};
    done = {LANES{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      for (s = 0; s < REN_SRC_N; s = s + 1) begin
        i = k * REN_SRC_N + s;
        in_from = in_lane_q[i*REN_LANE_W+:REN_LANE_W];
        prev_from = prev_lane_q[i*REN_LANE_W+:REN_LANE_W];

        // Take the register of the group ahead, whose map write came after the R1 read
        map_preg = prev_hit_q[i] ? ds_pdst_i[prev_from*PREG_W+:PREG_W] :
            src_map_q[i*PREG_W+:PREG_W];
        psrc[i*PREG_W+:PREG_W] = map_preg;
        // Read the stored bits only, and leave this cycle's writebacks to DS
        src_ready[i] = src_fp_q[i] ? fp_busy_i[map_preg[FP_IDX_W-1:0]] :
            int_bit(int_busy_i, map_preg);
        src_inv[i] = src_fp_q[i] ? fp_inv_i[map_preg[FP_IDX_W-1:0]] : int_bit(int_inv_i, map_preg);
        if (in_hit_q[i]) begin
          psrc[i*PREG_W+:PREG_W] = pdst[in_from*PREG_W+:PREG_W];
          src_ready[i] = inv_dest[in_from];
          src_inv[i] = inv_dest[in_from];
        end
      end

      inv_src = 1'b0;
      for (s = 0; s < REN_OPND_N; s = s + 1) begin
        i = k * REN_SRC_N + s;
        ready[k*REN_OPND_N+s] = src_ready[i] || !src_en_q[i];
        inv[k*REN_OPND_N+s] = src_inv[i] && src_en_q[i];
        inv_src = inv_src || (src_inv[i] && src_en_q[i]);
      end

      // Complete INV at dispatch on an INV source or an operation runahead never performs
      inv_done[k] = lane_q[k] && (inv_src || (ra_mode && (cls_q[k*REN_CL_W+REN_CL_SUPP] ||
          cls_q[k*REN_CL_W+REN_CL_EXC])));
      inv_dest[k] = inv_done[k] && cls_q[k*REN_CL_W+REN_CL_DST];
      done[k] = inv_done[k] || (lane_q[k] && cls_q[k*REN_CL_W+REN_CL_NONE]);
    end
  end

  // Take snapshots for the first two branches that execute
  reg [REN_TAKES-1:0] take_valid;
  reg [REN_TAKES*REN_LANE_W-1:0] take_lane;
  reg [LANES-1:0] snap;
  reg [LANES*BR_TAG_W-1:0] tag;
  reg [LANES*BR_MASK_W-1:0] mask;
  reg [BR_MASK_W-1:0] run_mask;
  reg [REN_LANE_W-1:0] takes;
  integer t;
  always @* begin
    take_valid = {REN_TAKES{1'b0}};
    take_lane = {REN_TAKES * REN_LANE_W{1'b0}};
    tag = {LANES * BR_TAG_W{1'b0}};
    takes = {REN_LANE_W{1'b0}};
    run_mask = base_mask;
    for (k = 0; k < LANES; k = k + 1) begin
      mask[k*BR_MASK_W+:BR_MASK_W] = run_mask;
      snap[k] = lane_q[k] && cls_q[k*REN_CL_W+REN_CL_BR] && !done[k];
      for (t = 0; t < REN_TAKES; t = t + 1) begin
        if (snap[k] && takes == t[REN_LANE_W-1:0]) begin
          take_valid[t] = r2_go;
          take_lane[t*REN_LANE_W+:REN_LANE_W] = k[REN_LANE_W-1:0];
          tag[k*BR_TAG_W+:BR_TAG_W] = pick_tag_i[t*BR_TAG_W+:BR_TAG_W];
          run_mask[pick_tag_i[t*BR_TAG_W+:BR_TAG_W]] = 1'b1;
        end
      end
      takes = takes + {{(REN_LANE_W - 1) {1'b0}}, snap[k]};
    end
  end

  // Send the first ALU lanes that R1 assigned to queue A there, the rest to B
  function [REN_NEED_W-1:0] count4;
    input [LANES-1:0] bits;
    integer b;
    begin
      count4 = {REN_NEED_W{1'b0}};
      for (b = 0; b < LANES; b = b + 1) begin
        count4 = count4 + {{(REN_NEED_W - 1) {1'b0}}, bits[b]};
      end
    end
  endfunction

  reg [LANES-1:0] fix_a;
  reg [LANES-1:0] fix_b;
  reg [LANES-1:0] flex;
  reg [LANES*REN_NEED_W-1:0] flex_ord;
  reg [REN_NEED_W-1:0] flex_n;
  always @* begin
    flex_n = {REN_NEED_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      fix_a[k] = lane_q[k] && cls_q[k*REN_CL_W+REN_CL_QA];
      fix_b[k] = lane_q[k] && cls_q[k*REN_CL_W+REN_CL_QB];
      flex[k] = lane_q[k] && cls_q[k*REN_CL_W+REN_CL_FLEX];
      flex_ord[k*REN_NEED_W+:REN_NEED_W] = flex_n;
      flex_n = flex_n + {{(REN_NEED_W - 1) {1'b0}}, flex[k]};
    end
  end

  // Add the queue A and B entries of the split to the group's need
  reg [NEED_REC_W-1:0] held_need;
  always @* begin
    held_need = need_q;
    held_need[REN_RES_IQA*REN_NEED_W+:REN_NEED_W] = count4(fix_a) + to_a_q;
    held_need[REN_RES_IQB*REN_NEED_W+:REN_NEED_W] = count4(fix_b) + flex_n - to_a_q;
  end

  // Queue, LQ and SQ lanes of the operations that do not complete here
  reg [LANES-1:0] iqa;
  reg [LANES-1:0] iqb;
  reg [LANES-1:0] iqm;
  reg [LANES-1:0] iqm2;
  reg [LANES-1:0] iqf;
  reg [LANES-1:0] lq;
  reg [LANES-1:0] sq;
  reg [LANES*REN_LANE_W-1:0] lq_ord;
  reg [LANES*REN_LANE_W-1:0] sq_ord;
  reg [REN_LANE_W-1:0] lq_n;
  reg [REN_LANE_W-1:0] sq_n;
  always @* begin
    lq_n = {REN_LANE_W{1'b0}};
    sq_n = {REN_LANE_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      iqa[k] = !done[k] && (fix_a[k] || (flex[k] && flex_ord[k*REN_NEED_W+:REN_NEED_W] < to_a_q));
      iqb[k] = !done[k] && (fix_b[k] || (flex[k] && flex_ord[k*REN_NEED_W+:REN_NEED_W] >= to_a_q));
      iqm[k] = !done[k] && lane_q[k] && cls_q[k*REN_CL_W+REN_CL_MEM];
      iqm2[k] = iqm[k] && cls_q[k*REN_CL_W+REN_CL_MEM2];
      iqf[k] = !done[k] && lane_q[k] && cls_q[k*REN_CL_W+REN_CL_QF];
      lq[k] = !done[k] && lane_q[k] && cls_q[k*REN_CL_W+REN_CL_LQ];
      sq[k] = !done[k] && lane_q[k] && cls_q[k*REN_CL_W+REN_CL_SQ];
      lq_ord[k*REN_LANE_W+:REN_LANE_W] = lq_n;
      sq_ord[k*REN_LANE_W+:REN_LANE_W] = sq_n;
      lq_n = lq_n + {{(REN_LANE_W - 1) {1'b0}}, lq[k]};
      sq_n = sq_n + {{(REN_LANE_W - 1) {1'b0}}, sq[k]};
    end
  end

  // What the group holds once it reaches DS
  reg [  NEED_REC_W-1:0] ds_need;
  reg [4*REN_NEED_W-1:0] iq_need;
  always @* begin
    iq_need = {count4(iqf), count4(iqm) + count4(iqm2), count4(iqb), count4(iqa)};
    ds_need = {NEED_REC_W{1'b0}};
    ds_need[REN_RES_ROB*REN_NEED_W+:REN_NEED_W] = {{(REN_NEED_W - 1) {1'b0}}, 1'b1};
    ds_need[REN_RES_IQA*REN_NEED_W+:REN_NEED_W] = count4(iqa);
    ds_need[REN_RES_IQB*REN_NEED_W+:REN_NEED_W] = count4(iqb);
    ds_need[REN_RES_IQM*REN_NEED_W+:REN_NEED_W] = count4(iqm) + count4(iqm2);
    ds_need[REN_RES_IQF*REN_NEED_W+:REN_NEED_W] = count4(iqf);
    ds_need[REN_RES_LQ*REN_NEED_W+:REN_NEED_W] = count4(lq);
    ds_need[REN_RES_SQ*REN_NEED_W+:REN_NEED_W] = count4(sq);
  end

  assign r2_ready_o = r2_ready;
  assign r2_go_o = r2_go;
  assign r2_valid_o = r2_valid_q;
  assign r2_hart_o = hart_q;
  assign r2_lane_o = lane_q;
  assign r2_class_o = cls_q;
  assign r2_rd_o = rd;
  assign r2_need_o = held_need;
  assign int_lane_o = int_lane;
  assign fp_lane_o = fp_lane;
  assign take_valid_o = take_valid;
  assign take_lane_o = take_lane;
  assign n2_lane_o = lane_q;
  assign n2_uop_o = uop_q;
  assign n2_class_o = cls_q;
  assign n2_pdst_o = pdst;
  assign n2_psrc_o = psrc;
  assign n2_ready_o = ready;
  assign n2_inv_o = inv;
  assign n2_mask_o = mask;
  assign n2_tag_o = tag;
  assign n2_snap_o = snap;
  assign n2_done_o = done;
  assign n2_inv_done_o = inv_done;
  assign n2_inv_dest_o = inv_dest;
  assign n2_iqa_o = iqa;
  assign n2_iqb_o = iqb;
  assign n2_iqm_o = iqm;
  assign n2_iqf_o = iqf;
  assign n2_lq_o = lq;
  assign n2_sq_o = sq;
  assign n2_lq_ord_o = lq_ord;
  assign n2_sq_ord_o = sq_ord;
  assign n2_need_o = ds_need;
  assign n2_iq_need_o = iq_need;

endmodule
