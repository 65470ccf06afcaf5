// Commit choice of both harts, alternating priority

module jc_rob_sel #(
    parameter NUM_HARTS = 2
) (
    prio_i,
    any_i,
    valid_i,
    cmp_i,
    exc_i,
    replay_i,
    inv_i,
    kind_i,
    fps_i,
    dyn_i,
    ra_i,
    fs_off_i,
    frm_bad_i,
    blocked_i,
    irq_i,
    irq_empty_i,
    eng_idle_i,
    eng_done_i,
    drained_i,
    csr_flush_i,
    csr_fence_i,
    exit_i,
    cap_i,
    act_o,
    mask_o,
    lanes_o,
    br_o,
    flush_o,
    start_o,
    wait_o,
    first_o,
    fpf_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  localparam SL = ROB_SLOTS;
  localparam KW = ROB_SLOTS * ROB_KIND_W;

  input wire [HART_W-1:0] prio_i;
  input wire [NUM_HARTS-1:0] any_i;
  input wire [NUM_HARTS*SL-1:0] valid_i;
  input wire [NUM_HARTS*SL-1:0] cmp_i;
  input wire [NUM_HARTS*SL-1:0] exc_i;
  input wire [NUM_HARTS*SL-1:0] replay_i;
  input wire [NUM_HARTS*SL-1:0] inv_i;
  input wire [NUM_HARTS*KW-1:0] kind_i;
  input wire [NUM_HARTS*SL-1:0] fps_i;
  input wire [NUM_HARTS*SL-1:0] dyn_i;
  input wire [NUM_HARTS-1:0] ra_i;
  input wire [NUM_HARTS-1:0] fs_off_i;
  input wire [NUM_HARTS-1:0] frm_bad_i;
  input wire [NUM_HARTS-1:0] blocked_i;
  input wire [NUM_HARTS-1:0] irq_i;
  input wire [NUM_HARTS-1:0] irq_empty_i;
  input wire eng_idle_i;
  input wire [NUM_HARTS-1:0] eng_done_i;
  input wire [NUM_HARTS-1:0] drained_i;
  input wire [NUM_HARTS-1:0] csr_flush_i;
  input wire [NUM_HARTS-1:0] csr_fence_i;
  input wire [NUM_HARTS-1:0] exit_i;
  input wire [NUM_HARTS*ROB_CAP_W-1:0] cap_i;
  output wire [NUM_HARTS*ACT_W-1:0] act_o;
  output wire [NUM_HARTS*SL-1:0] mask_o;
  output wire [NUM_HARTS*ROB_LANE_CNT_W-1:0] lanes_o;
  output wire [NUM_HARTS-1:0] br_o;
  output wire [NUM_HARTS-1:0] flush_o;
  output wire [NUM_HARTS-1:0] start_o;
  output wire [NUM_HARTS-1:0] wait_o;
  output wire [NUM_HARTS*ROB_SLOT_W-1:0] first_o;
  output wire [NUM_HARTS-1:0] fpf_o;

  localparam [ROB_LANE_CNT_W-1:0] FULL = ROB_SLOTS;

  // Priority hart with the whole budget
  wire [ACT_W-1:0] a_act;
  wire [SL-1:0] a_mask;
  wire [ROB_LANE_CNT_W-1:0] a_lanes;
  wire a_br;
  wire a_flush;
  wire a_start;
  wire a_wait;
  wire [ROB_SLOT_W-1:0] a_first;
  wire a_fpf;

  // Inputs of the priority hart
  reg a_any;
  reg [SL-1:0] a_valid;
  reg [SL-1:0] a_cmp;
  reg [SL-1:0] a_exc;
  reg [SL-1:0] a_replay;
  reg [SL-1:0] a_inv;
  reg [KW-1:0] a_kind;
  reg [SL-1:0] a_fps;
  reg [SL-1:0] a_dyn;
  reg a_ra;
  reg a_fs_off;
  reg a_frm_bad;
  reg a_blocked;
  reg a_irq;
  reg a_irq_empty;
  reg a_eng_done;
  reg a_drained;
  reg a_csr_flush;
  reg a_csr_fence;
  reg a_exit;
  reg [ROB_CAP_W-1:0] a_cap;
  integer h;
  always @* begin
    a_any = 1'b0;
    a_valid = {SL{1'b0}};
    a_cmp = {SL{1'b0}};
    a_exc = {SL{1'b0}};
    a_replay = {SL{1'b0}};
    a_inv = {SL{1'b0}};
    a_kind = {KW{1'b0}};
    a_fps = {SL{1'b0}};
    a_dyn = {SL{1'b0}};
    a_ra = 1'b0;
    a_fs_off = 1'b0;
    a_frm_bad = 1'b0;
    a_blocked = 1'b0;
    a_irq = 1'b0;
    a_irq_empty = 1'b0;
    a_eng_done = 1'b0;
    a_drained = 1'b0;
    a_csr_flush = 1'b0;
    a_csr_fence = 1'b0;
    a_exit = 1'b0;
    a_cap = {ROB_CAP_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if ((NUM_HARTS == 1) || (prio_i == h[HART_W-1:0])) begin
        a_any = any_i[h];
        a_valid = valid_i[h*SL+:SL];
        a_cmp = cmp_i[h*SL+:SL];
        a_exc = exc_i[h*SL+:SL];
        a_replay = replay_i[h*SL+:SL];
        a_inv = inv_i[h*SL+:SL];
        a_kind = kind_i[h*KW+:KW];
        a_fps = fps_i[h*SL+:SL];
        a_dyn = dyn_i[h*SL+:SL];
        a_ra = ra_i[h];
        a_fs_off = fs_off_i[h];
        a_frm_bad = frm_bad_i[h];
        a_blocked = blocked_i[h];
        a_irq = irq_i[h];
        a_irq_empty = irq_empty_i[h];
        a_eng_done = eng_done_i[h];
        a_drained = drained_i[h];
        a_csr_flush = csr_flush_i[h];
        a_csr_fence = csr_fence_i[h];
        a_exit = exit_i[h];
        a_cap = cap_i[h*ROB_CAP_W+:ROB_CAP_W];
      end
    end
  end

  jc_rob_pick u_first (
      .any_i      (a_any),
      .valid_i    (a_valid),
      .cmp_i      (a_cmp),
      .exc_i      (a_exc),
      .replay_i   (a_replay),
      .inv_i      (a_inv),
      .kind_i     (a_kind),
      .fps_i      (a_fps),
      .dyn_i      (a_dyn),
      .ra_i       (a_ra),
      .fs_off_i   (a_fs_off),
      .frm_bad_i  (a_frm_bad),
      .blocked_i  (a_blocked),
      .irq_i      (a_irq),
      .irq_empty_i(a_irq_empty),
      .eng_idle_i (eng_idle_i),
      .eng_done_i (a_eng_done),
      .drained_i  (a_drained),
      .csr_flush_i(a_csr_flush),
      .csr_fence_i(a_csr_fence),
      .exit_i     (a_exit),
      .cap_i      (a_cap),
      .lanes_i    (FULL),
      .br_ok_i    (1'b1),
      .flush_ok_i (1'b1),
      .start_ok_i (1'b1),
      .act_o      (a_act),
      .mask_o     (a_mask),
      .lanes_o    (a_lanes),
      .br_o       (a_br),
      .flush_o    (a_flush),
      .start_o    (a_start),
      .wait_o     (a_wait),
      .first_o    (a_first),
      .fpf_o      (a_fpf)
  );

  generate
    if (NUM_HARTS > 1) begin : g_two
      // Other hart with what is left
      wire [HART_W-1:0] b = ~prio_i;
      wire [ACT_W-1:0] b_act;
      wire [SL-1:0] b_mask;
      wire [ROB_LANE_CNT_W-1:0] b_lanes;
      wire b_br;
      wire b_flush;
      wire b_start;
      wire b_wait;
      wire [ROB_SLOT_W-1:0] b_first;
      wire b_fpf;

      jc_rob_pick u_second (
          .any_i      (any_i[b]),
          .valid_i    (valid_i[b*SL+:SL]),
          .cmp_i      (cmp_i[b*SL+:SL]),
          .exc_i      (exc_i[b*SL+:SL]),
          .replay_i   (replay_i[b*SL+:SL]),
          .inv_i      (inv_i[b*SL+:SL]),
          .kind_i     (kind_i[b*KW+:KW]),
          .fps_i      (fps_i[b*SL+:SL]),
          .dyn_i      (dyn_i[b*SL+:SL]),
          .ra_i       (ra_i[b]),
          .fs_off_i   (fs_off_i[b]),
          .frm_bad_i  (frm_bad_i[b]),
          .blocked_i  (blocked_i[b]),
          .irq_i      (irq_i[b]),
          .irq_empty_i(irq_empty_i[b]),
          .eng_idle_i (eng_idle_i),
          .eng_done_i (eng_done_i[b]),
          .drained_i  (drained_i[b]),
          .csr_flush_i(csr_flush_i[b]),
          .csr_fence_i(csr_fence_i[b]),
          .exit_i     (exit_i[b]),
          .cap_i      (cap_i[b*ROB_CAP_W+:ROB_CAP_W]),
          .lanes_i    (FULL - a_lanes),
          .br_ok_i    (!a_br),
          .flush_ok_i (!a_flush),
          .start_ok_i (!a_start),
          .act_o      (b_act),
          .mask_o     (b_mask),
          .lanes_o    (b_lanes),
          .br_o       (b_br),
          .flush_o    (b_flush),
          .start_o    (b_start),
          .wait_o     (b_wait),
          .first_o    (b_first),
          .fpf_o      (b_fpf)
      );

      // Back to hart order
      assign act_o = prio_i[0] ? {a_act, b_act} : {b_act, a_act};
      assign mask_o = prio_i[0] ? {a_mask, b_mask} : {b_mask, a_mask};
      assign lanes_o = prio_i[0] ? {a_lanes, b_lanes} : {b_lanes, a_lanes};
      assign br_o = prio_i[0] ? {a_br, b_br} : {b_br, a_br};
      assign flush_o = prio_i[0] ? {a_flush, b_flush} : {b_flush, a_flush};
      assign start_o = prio_i[0] ? {a_start, b_start} : {b_start, a_start};
      assign wait_o = prio_i[0] ? {a_wait, b_wait} : {b_wait, a_wait};
      assign first_o = prio_i[0] ? {a_first, b_first} : {b_first, a_first};
      assign fpf_o = prio_i[0] ? {a_fpf, b_fpf} : {b_fpf, a_fpf};
    end else begin : g_one
      assign act_o   = a_act;
      assign mask_o  = a_mask;
      assign lanes_o = a_lanes;
      assign br_o    = a_br;
      assign flush_o = a_flush;
      assign start_o = a_start;
      assign wait_o  = a_wait;
      assign first_o = a_first;
      assign fpf_o   = a_fpf;
    end
  endgenerate

endmodule
