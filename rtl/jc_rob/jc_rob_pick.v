// Commit choice of one hart within a budget

module jc_rob_pick (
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
    lanes_i,
    br_ok_i,
    flush_ok_i,
    start_ok_i,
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

  input wire any_i;
  input wire [ROB_SLOTS-1:0] valid_i;
  input wire [ROB_SLOTS-1:0] cmp_i;
  input wire [ROB_SLOTS-1:0] exc_i;
  input wire [ROB_SLOTS-1:0] replay_i;
  input wire [ROB_SLOTS-1:0] inv_i;
  input wire [ROB_SLOTS*ROB_KIND_W-1:0] kind_i;
  input wire [ROB_SLOTS-1:0] fps_i;
  input wire [ROB_SLOTS-1:0] dyn_i;
  input wire ra_i;
  input wire fs_off_i;
  input wire frm_bad_i;
  input wire blocked_i;
  input wire irq_i;
  input wire irq_empty_i;
  input wire eng_idle_i;
  input wire eng_done_i;
  input wire drained_i;
  input wire csr_flush_i;
  input wire csr_fence_i;
  input wire exit_i;
  input wire [ROB_CAP_W-1:0] cap_i;
  input wire [ROB_LANE_CNT_W-1:0] lanes_i;
  input wire br_ok_i;
  input wire flush_ok_i;
  input wire start_ok_i;
  output reg [ACT_W-1:0] act_o;
  output reg [ROB_SLOTS-1:0] mask_o;
  output reg [ROB_LANE_CNT_W-1:0] lanes_o;
  output reg br_o;
  output reg flush_o;
  output reg start_o;
  output reg wait_o;
  output reg [ROB_SLOT_W-1:0] first_o;
  output wire fpf_o;

  localparam [ROB_LANE_CNT_W-1:0] ONE = 1;
  localparam [ROB_LANE_CNT_W-1:0] FULL = ROB_SLOTS;

  // Per-slot classes
  reg [ROB_SLOTS-1:0] branch;
  reg [ROB_SLOTS-1:0] fpf;
  reg [ROB_SLOTS-1:0] special;
  reg [ROB_SLOTS-1:0] ok;
  reg [ROB_SLOTS-1:0] cand;
  reg [ROB_SLOTS-1:0] first;
  reg [ROB_SLOTS-1:0] run_mask;
  reg [ROB_LANE_CNT_W-1:0] count;
  reg [ROB_LANE_CNT_W-1:0] branches;
  reg [ROB_LANE_CNT_W-1:0] limit;
  reg [ROB_LANE_CNT_W-1:0] run_lanes;
  reg run;
  reg seen;
  reg [ROB_KIND_W-1:0] first_kind;
  integer s;
  always @* begin
    // Cap of zero or above the width acts as the width
    limit = ((cap_i == {ROB_CAP_W{1'b0}}) || (cap_i > FULL)) ? FULL : cap_i;
    if (lanes_i < limit) begin
      limit = lanes_i;
    end

    run = 1'b1;
    seen = 1'b0;
    count = {ROB_LANE_CNT_W{1'b0}};
    branches = {ROB_LANE_CNT_W{1'b0}};
    run_lanes = {ROB_LANE_CNT_W{1'b0}};
    first_o = {ROB_SLOT_W{1'b0}};
    first_kind = KIND_PLAIN;
    for (s = 0; s < ROB_SLOTS; s = s + 1) begin
      branch[s] = (kind_i[s*ROB_KIND_W+:ROB_KIND_W] == KIND_BRANCH);
      fpf[s] = (fps_i[s] && fs_off_i) || (dyn_i[s] && frm_bad_i);
      special[s] = exc_i[s] || replay_i[s] || inv_i[s] || fpf[s] ||
          kind_i[s*ROB_KIND_W+KIND_SERIAL_BIT];
      ok[s] = !valid_i[s] || (cmp_i[s] && (ra_i || !special[s]));
      run = run && ok[s];
      cand[s] = valid_i[s] && run;
      first[s] = valid_i[s] && !seen;
      if (valid_i[s] && !seen) begin
        first_o = s[ROB_SLOT_W-1:0];
        first_kind = kind_i[s*ROB_KIND_W+:ROB_KIND_W];
      end
      seen = seen || valid_i[s];

      // Take the run up to the lane limit and one branch
      if (cand[s]) begin
        count = count + ONE;
      end
      if (cand[s] && branch[s]) begin
        branches = branches + ONE;
      end
      run_mask[s] = cand[s] && (count <= limit) &&
          (branches <= {{(ROB_LANE_CNT_W - 1) {1'b0}}, br_ok_i});
      if (run_mask[s]) begin
        run_lanes = run_lanes + ONE;
      end
    end
  end

  // Head of the row
  wire f_cmp = |(first & cmp_i);
  wire f_stop = |(first & (replay_i | inv_i));
  wire f_trap = |(first & (exc_i | fpf));
  wire f_serial = first_kind[KIND_SERIAL_BIT];
  wire f_fence = (first_kind == KIND_FENCE) || (first_kind == KIND_FENCE_I) ||
      (first_kind == KIND_SFENCE) || ((first_kind == KIND_CSR) && csr_fence_i);
  wire f_flush = (first_kind != KIND_CSR) || csr_flush_i;
  wire lane_ok = (limit != {ROB_LANE_CNT_W{1'b0}});

  always @* begin
    act_o = ACT_NONE;
    mask_o = {ROB_SLOTS{1'b0}};
    lanes_o = {ROB_LANE_CNT_W{1'b0}};
    br_o = 1'b0;
    flush_o = 1'b0;
    start_o = 1'b0;
    wait_o = 1'b0;
    if (blocked_i) begin
      act_o = ACT_NONE;
    end else if (ra_i) begin
      if (exit_i) begin
        if (flush_ok_i) begin
          act_o   = ACT_EXIT;
          flush_o = 1'b1;
        end
      end else begin
        act_o   = ACT_RUN;
        mask_o  = run_mask;
        lanes_o = run_lanes;
        br_o    = |(run_mask & branch);
      end
    end else if (irq_i && (any_i || irq_empty_i)) begin
      if (flush_ok_i && lane_ok) begin
        act_o   = ACT_INTR;
        lanes_o = ONE;
        flush_o = 1'b1;
      end
    end else if (any_i && f_cmp && f_stop) begin
      if (flush_ok_i) begin
        act_o   = ACT_REPLAY;
        flush_o = 1'b1;
      end
    end else if (any_i && f_cmp && f_trap) begin
      if (flush_ok_i && lane_ok) begin
        act_o   = ACT_TRAP;
        lanes_o = ONE;
        flush_o = 1'b1;
      end
    end else if (any_i && f_cmp && f_serial) begin
      // Claim the shared sequencer only once the hart's own stores have drained, so that
      // a fence never waits for the other hart's store fills.
      if (f_fence && !eng_done_i) begin
        if (eng_idle_i && start_ok_i && drained_i) begin
          act_o   = ACT_START;
          start_o = 1'b1;
        end else begin
          wait_o = 1'b1;
        end
      end else if (lane_ok && (flush_ok_i || !f_flush)) begin
        act_o   = ACT_SERIAL;
        mask_o  = first;
        lanes_o = ONE;
        flush_o = f_flush;
      end
    end else begin
      act_o   = ACT_RUN;
      mask_o  = run_mask;
      lanes_o = run_lanes;
      br_o    = |(run_mask & branch);
    end
  end

  assign fpf_o = |(first & fpf);

endmodule
