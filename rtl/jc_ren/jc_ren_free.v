// Free list, ownership and snapshot allocation records

module jc_ren_free #(
    parameter NUM_HARTS = 2,
    parameter HART_W = 1,
    parameter PREG_N = 192,
    parameter PREG_W = 8,
    parameter AREG_N = 32,
    parameter FIRST_AREG = 1,
    parameter SNAP_N = 16,
    parameter SNAP_W = 4,
    parameter LANES = 4,
    parameter LANE_W = 2,
    parameter TAKES = 2,
    parameter COMMIT_N = 4,
    parameter POOL_N = 16,
    parameter BANKS = 4
) (
    input  wire                        clk_i,
    input  wire                        rst_ni,
    input  wire                        alloc_fire_i,
    input  wire [          HART_W-1:0] alloc_hart_i,
    input  wire [           LANES-1:0] alloc_lane_i,
    output wire                        alloc_ready_o,
    output wire [    LANES*PREG_W-1:0] alloc_preg_o,
    input  wire [           TAKES-1:0] take_fire_i,
    input  wire [    TAKES*SNAP_W-1:0] take_tag_i,
    input  wire [    TAKES*LANE_W-1:0] take_lane_i,
    input  wire [          SNAP_N-1:0] snap_live_i,
    input  wire [   SNAP_N*HART_W-1:0] snap_hart_i,
    input  wire                        rec_valid_i,
    input  wire [          HART_W-1:0] rec_hart_i,
    input  wire [          SNAP_W-1:0] rec_tag_i,
    input  wire [       NUM_HARTS-1:0] flush_i,
    input  wire [       NUM_HARTS-1:0] enter_i,
    input  wire [       NUM_HARTS-1:0] exit_i,
    input  wire [       NUM_HARTS-1:0] ra_active_i,
    input  wire [NUM_HARTS*PREG_N-1:0] cmap_hold_i,
    input  wire [        COMMIT_N-1:0] cm_valid_i,
    input  wire [ COMMIT_N*HART_W-1:0] cm_hart_i,
    input  wire [ COMMIT_N*PREG_W-1:0] cm_old_i
);

  localparam POP_W = $clog2(LANES + 1);
  localparam POOL_CNT_W = $clog2(POOL_N + 1);

  // Give architectural register i of hart h the physical register h*AREG_N+i at reset
  function [PREG_N-1:0] reset_owned;
    input integer hart;
    integer a;
    begin
      reset_owned = {PREG_N{1'b0}};
      for (a = FIRST_AREG; a < AREG_N; a = a + 1) begin
        reset_owned[hart*AREG_N+a] = 1'b1;
      end
    end
  endfunction

  function [PREG_N-1:0] reset_free;
    input integer harts;
    integer h;
    integer p;
    begin
      reset_free = {PREG_N{1'b1}};
      for (p = 0; p < FIRST_AREG; p = p + 1) begin
        reset_free[p] = 1'b0;
      end
      for (h = 0; h < harts; h = h + 1) begin
        reset_free = reset_free & ~reset_owned(h);
      end
    end
  endfunction

  function [PREG_N-1:0] onehot;
    input [PREG_W-1:0] preg;
    integer p;
    begin
      for (p = 0; p < PREG_N; p = p + 1) begin
        onehot[p] = (preg == p[PREG_W-1:0]);
      end
    end
  endfunction

  reg     [          PREG_N-1:0] free_q;
  reg     [NUM_HARTS*PREG_N-1:0] owned_q;
  reg     [NUM_HARTS*PREG_N-1:0] ckpt_hold_q;
  reg     [   SNAP_N*PREG_N-1:0] salloc_q;

  // Pool in front of the free vector
  wire    [          PREG_N-1:0] pool_pick;
  wire    [    LANES*PREG_W-1:0] pool_head;
  wire    [      POOL_CNT_W-1:0] pool_count;
  reg     [           POP_W-1:0] lane_count;
  reg     [    LANES*PREG_W-1:0] lane_preg;
  reg     [     LANES*POP_W-1:0] lane_slot;
  integer                        k;
  always @* begin
    lane_count = {POP_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      lane_slot[k*POP_W+:POP_W] = lane_count;
      lane_count = lane_count + {{(POP_W - 1) {1'b0}}, alloc_lane_i[k]};
    end
    for (k = 0; k < LANES; k = k + 1) begin
      lane_preg[k*PREG_W+:PREG_W] = pool_head[lane_slot[k*POP_W+:POP_W]*PREG_W+:PREG_W];
    end
  end

  assign alloc_ready_o = ({{(POOL_CNT_W - POP_W) {1'b0}}, lane_count} <= pool_count);
  assign alloc_preg_o  = lane_preg;

  wire alloc_go = alloc_fire_i && alloc_ready_o;

  jc_ren_pool #(
      .PREG_N(PREG_N),
      .PREG_W(PREG_W),
      .POOL_N(POOL_N),
      .BANKS (BANKS),
      .LANES (LANES)
  ) u_pool (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .free_i (free_q),
      .pick_o (pool_pick),
      .pop_i  (alloc_go ? lane_count : {POP_W{1'b0}}),
      .head_o (pool_head),
      .count_o(pool_count)
  );

  // Registers handed out, in all and after each snapshot lane
  reg     [      PREG_N-1:0] alloc_vec;
  reg     [TAKES*PREG_N-1:0] after_vec;
  integer                    t;
  always @* begin
    alloc_vec = {PREG_N{1'b0}};
    after_vec = {TAKES * PREG_N{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      if (alloc_go && alloc_lane_i[k]) begin
        alloc_vec = alloc_vec | onehot(lane_preg[k*PREG_W+:PREG_W]);
        for (t = 0; t < TAKES; t = t + 1) begin
          if (k > take_lane_i[t*LANE_W+:LANE_W]) begin
            after_vec[t*PREG_N+:PREG_N] = after_vec[t*PREG_N+:PREG_N] |
                onehot(lane_preg[k*PREG_W+:PREG_W]);
          end
        end
      end
    end
  end

  // Allocation record of the snapshot being restored
  reg [PREG_N-1:0] rec_vec;
  integer r;
  always @* begin
    rec_vec = {PREG_N{1'b0}};
    for (r = 0; r < SNAP_N; r = r + 1) begin
      if (rec_tag_i == r[SNAP_W-1:0]) begin
        rec_vec = salloc_q[r*PREG_N+:PREG_N];
      end
    end
  end

  // Registers each hart gives back this cycle
  reg     [NUM_HARTS*PREG_N-1:0] freed;
  reg     [NUM_HARTS*PREG_N-1:0] owned_next;
  reg     [          PREG_N-1:0] release_vec;
  reg     [          PREG_N-1:0] guard;
  reg     [          PREG_N-1:0] freed_all;
  integer                        h;
  integer                        c;
  always @* begin
    freed_all = {PREG_N{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      release_vec = {PREG_N{1'b0}};

      // Commit and pseudo-retirement
      for (c = 0; c < COMMIT_N; c = c + 1) begin
        if (cm_valid_i[c] && cm_hart_i[c*HART_W+:HART_W] == h[HART_W-1:0]) begin
          release_vec = release_vec | onehot(cm_old_i[c*PREG_W+:PREG_W]);
        end
      end

      // Mispredict recovery
      if (rec_valid_i && rec_hart_i == h[HART_W-1:0]) begin
        release_vec = release_vec | rec_vec;
      end

      // Hart flush and runahead exit
      if (flush_i[h]) begin
        release_vec = release_vec | ~cmap_hold_i[h*PREG_N+:PREG_N];
      end
      if (exit_i[h]) begin
        release_vec = release_vec | ~ckpt_hold_q[h*PREG_N+:PREG_N];
      end

      // Keep what the runahead checkpoint holds
      guard = ra_active_i[h] ? ckpt_hold_q[h*PREG_N+:PREG_N] : {PREG_N{1'b0}};
      freed[h*PREG_N+:PREG_N] = owned_q[h*PREG_N+:PREG_N] & release_vec & ~guard;
      freed_all = freed_all | freed[h*PREG_N+:PREG_N];

      owned_next[h*PREG_N+:PREG_N] = owned_q[h*PREG_N+:PREG_N] & ~freed[h*PREG_N+:PREG_N];
      if (alloc_go && alloc_hart_i == h[HART_W-1:0]) begin
        owned_next[h*PREG_N+:PREG_N] = owned_next[h*PREG_N+:PREG_N] | alloc_vec;
      end
    end
  end

  // Free vector and ownership
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= reset_free(NUM_HARTS);
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        owned_q[h*PREG_N+:PREG_N] <= reset_owned(h);
        ckpt_hold_q[h*PREG_N+:PREG_N] <= {PREG_N{1'b0}};
      end
    end else begin
      free_q  <= (free_q & ~pool_pick) | freed_all;
      owned_q <= owned_next;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (enter_i[h]) begin
          ckpt_hold_q[h*PREG_N+:PREG_N] <= cmap_hold_i[h*PREG_N+:PREG_N];
        end
      end
    end
  end

  // Record registers handed out after each live snapshot of the hart
  reg [SNAP_N-1:0] take_hit;
  reg [SNAP_N*PREG_N-1:0] take_vec;
  integer s;
  always @* begin
    take_hit = {SNAP_N{1'b0}};
    take_vec = {SNAP_N * PREG_N{1'b0}};
    for (s = 0; s < SNAP_N; s = s + 1) begin
      for (t = TAKES - 1; t >= 0; t = t - 1) begin
        if (alloc_go && take_fire_i[t] && take_tag_i[t*SNAP_W+:SNAP_W] == s[SNAP_W-1:0]) begin
          take_hit[s] = 1'b1;
          take_vec[s*PREG_N+:PREG_N] = after_vec[t*PREG_N+:PREG_N];
        end
      end
    end
  end

  always @(posedge clk_i) begin
    for (s = 0; s < SNAP_N; s = s + 1) begin
      if (take_hit[s]) begin
        salloc_q[s*PREG_N+:PREG_N] <= take_vec[s*PREG_N+:PREG_N];
      end else if (alloc_go && snap_live_i[s] &&
                   snap_hart_i[s*HART_W+:HART_W] == alloc_hart_i) begin
        salloc_q[s*PREG_N+:PREG_N] <= salloc_q[s*PREG_N+:PREG_N] | alloc_vec;
      end
    end
  end

endmodule
