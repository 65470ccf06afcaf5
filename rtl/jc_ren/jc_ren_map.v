// Map tables, committed maps, runahead checkpoints and snapshot maps

module jc_ren_map #(
    parameter NUM_HARTS = 2,
    parameter HART_W = 1,
    parameter PREG_N = 192,
    parameter PREG_W = 8,
    parameter AREG_N = 32,
    parameter AREG_W = 5,
    parameter FIRST_AREG = 1,
    parameter SNAP_N = 16,
    parameter SNAP_W = 4,
    parameter LANES = 4,
    parameter LANE_W = 2,
    parameter TAKES = 2,
    parameter COMMIT_N = 4
) (
    input  wire                               clk_i,
    input  wire                               rst_ni,
    input  wire                               wr_fire_i,
    input  wire [                 HART_W-1:0] wr_hart_i,
    input  wire [                  LANES-1:0] wr_lane_i,
    input  wire [           LANES*AREG_W-1:0] wr_rd_i,
    input  wire [           LANES*PREG_W-1:0] wr_preg_i,
    input  wire [                  TAKES-1:0] take_fire_i,
    input  wire [           TAKES*SNAP_W-1:0] take_tag_i,
    input  wire [           TAKES*LANE_W-1:0] take_lane_i,
    input  wire                               rec_valid_i,
    input  wire [                 HART_W-1:0] rec_hart_i,
    input  wire [                 SNAP_W-1:0] rec_tag_i,
    input  wire [              NUM_HARTS-1:0] flush_i,
    input  wire [              NUM_HARTS-1:0] enter_i,
    input  wire [              NUM_HARTS-1:0] exit_i,
    input  wire [               COMMIT_N-1:0] cm_valid_i,
    input  wire [        COMMIT_N*HART_W-1:0] cm_hart_i,
    input  wire [        COMMIT_N*AREG_W-1:0] cm_rd_i,
    input  wire [        COMMIT_N*PREG_W-1:0] cm_preg_i,
    output wire [NUM_HARTS*AREG_N*PREG_W-1:0] spec_map_o,
    output wire [       NUM_HARTS*PREG_N-1:0] cmap_hold_o
);

  localparam MAP_W = AREG_N * PREG_W;

  // Architectural register i of hart h starts in physical register h*AREG_N+i
  localparam [PREG_W-1:0] AREG_STEP = AREG_N;

  function [MAP_W-1:0] reset_map;
    input integer hart;
    integer a;
    reg [PREG_W-1:0] preg;
    begin
      reset_map = {MAP_W{1'b0}};
      preg = {PREG_W{1'b0}};
      for (a = 0; a < hart; a = a + 1) begin
        preg = preg + AREG_STEP;
      end
      for (a = 0; a < AREG_N; a = a + 1) begin
        if (a >= FIRST_AREG) begin
          reset_map[a*PREG_W+:PREG_W] = preg;
        end
        preg = preg + 1'b1;
      end
    end
  endfunction

  // Entries below FIRST_AREG are never renamed and read as zero
  function [MAP_W-1:0] live_entries;
    input integer unused;
    integer a;
    begin
      live_entries = {MAP_W{1'b1}};
      for (a = 0; a < FIRST_AREG; a = a + 1) begin
        live_entries[a*PREG_W+:PREG_W] = {PREG_W{1'b0}};
      end
    end
  endfunction

  localparam [MAP_W-1:0] LIVE = live_entries(0);

  reg     [NUM_HARTS*MAP_W-1:0] spec_q;
  reg     [NUM_HARTS*MAP_W-1:0] cmap_q;
  reg     [NUM_HARTS*MAP_W-1:0] ckpt_q;
  reg     [   SNAP_N*MAP_W-1:0] snap_q;

  // Select the writing hart's map
  reg     [          MAP_W-1:0] wr_base;
  integer                       h;
  always @* begin
    wr_base = {MAP_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (wr_hart_i == h[HART_W-1:0]) begin
        wr_base = spec_q[h*MAP_W+:MAP_W];
      end
    end
  end

  // Lay the group's destinations over the map, lane by lane
  reg     [      MAP_W-1:0] wr_map;
  reg     [TAKES*MAP_W-1:0] take_map;
  reg     [      MAP_W-1:0] take_one;
  integer                   k;
  integer                   t;
  always @* begin
    wr_map = wr_base;
    for (k = 0; k < LANES; k = k + 1) begin
      if (wr_lane_i[k]) begin
        wr_map[wr_rd_i[k*AREG_W+:AREG_W]*PREG_W+:PREG_W] = wr_preg_i[k*PREG_W+:PREG_W];
      end
    end
    for (t = 0; t < TAKES; t = t + 1) begin
      take_one = wr_base;
      for (k = 0; k < LANES; k = k + 1) begin
        if (wr_lane_i[k] && k <= take_lane_i[t*LANE_W+:LANE_W]) begin
          take_one[wr_rd_i[k*AREG_W+:AREG_W]*PREG_W+:PREG_W] = wr_preg_i[k*PREG_W+:PREG_W];
        end
      end
      take_map[t*MAP_W+:MAP_W] = take_one & LIVE;
    end
    wr_map = wr_map & LIVE;
  end

  // Apply commits in slot order
  reg [NUM_HARTS*MAP_W-1:0] cmap_next;
  integer c;
  integer a;
  integer p;
  always @* begin
    cmap_next = cmap_q;
    for (c = 0; c < COMMIT_N; c = c + 1) begin
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        for (a = 0; a < AREG_N; a = a + 1) begin
          if (cm_valid_i[c] && cm_hart_i[c*HART_W+:HART_W] == h[HART_W-1:0] &&
              cm_rd_i[c*AREG_W+:AREG_W] == a[AREG_W-1:0]) begin
            cmap_next[(h*AREG_N+a)*PREG_W+:PREG_W] = cm_preg_i[c*PREG_W+:PREG_W];
          end
        end
      end
    end
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      cmap_next[h*MAP_W+:MAP_W] = cmap_next[h*MAP_W+:MAP_W] & LIVE;
    end
  end

  // Registers held by the committed maps
  reg [NUM_HARTS*PREG_N-1:0] cmap_hold;
  always @* begin
    cmap_hold = {NUM_HARTS * PREG_N{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      for (a = FIRST_AREG; a < AREG_N; a = a + 1) begin
        for (p = 0; p < PREG_N; p = p + 1) begin
          if (cmap_next[(h*AREG_N+a)*PREG_W+:PREG_W] == p[PREG_W-1:0]) begin
            cmap_hold[h*PREG_N+p] = 1'b1;
          end
        end
      end
    end
  end

  // Snapshot being restored
  reg [MAP_W-1:0] rec_map;
  integer r;
  always @* begin
    rec_map = {MAP_W{1'b0}};
    for (r = 0; r < SNAP_N; r = r + 1) begin
      if (rec_tag_i == r[SNAP_W-1:0]) begin
        rec_map = snap_q[r*MAP_W+:MAP_W];
      end
    end
  end

  // Restore on exit, flush or mispredict, otherwise write the group
  reg [NUM_HARTS*MAP_W-1:0] spec_next;
  reg [NUM_HARTS*MAP_W-1:0] cmap_after;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      cmap_after[h*MAP_W+:MAP_W] = cmap_next[h*MAP_W+:MAP_W];
      spec_next[h*MAP_W+:MAP_W]  = spec_q[h*MAP_W+:MAP_W];
      if (exit_i[h]) begin
        cmap_after[h*MAP_W+:MAP_W] = ckpt_q[h*MAP_W+:MAP_W];
        spec_next[h*MAP_W+:MAP_W]  = ckpt_q[h*MAP_W+:MAP_W];
      end else if (flush_i[h]) begin
        spec_next[h*MAP_W+:MAP_W] = cmap_next[h*MAP_W+:MAP_W];
      end else if (rec_valid_i && rec_hart_i == h[HART_W-1:0]) begin
        spec_next[h*MAP_W+:MAP_W] = rec_map;
      end else if (wr_fire_i && wr_hart_i == h[HART_W-1:0]) begin
        spec_next[h*MAP_W+:MAP_W] = wr_map;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        spec_q[h*MAP_W+:MAP_W] <= reset_map(h);
        cmap_q[h*MAP_W+:MAP_W] <= reset_map(h);
        ckpt_q[h*MAP_W+:MAP_W] <= reset_map(h);
      end
    end else begin
      spec_q <= spec_next;
      cmap_q <= cmap_after;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (enter_i[h]) begin
          ckpt_q[h*MAP_W+:MAP_W] <= cmap_next[h*MAP_W+:MAP_W];
        end
      end
    end
  end

  // Snapshot maps
  reg [SNAP_N-1:0] take_hit;
  reg [SNAP_N*MAP_W-1:0] take_sel;
  integer s;
  always @* begin
    take_hit = {SNAP_N{1'b0}};
    take_sel = {SNAP_N * MAP_W{1'b0}};
    for (s = 0; s < SNAP_N; s = s + 1) begin
      for (t = TAKES - 1; t >= 0; t = t - 1) begin
        if (wr_fire_i && take_fire_i[t] && take_tag_i[t*SNAP_W+:SNAP_W] == s[SNAP_W-1:0]) begin
          take_hit[s] = 1'b1;
          take_sel[s*MAP_W+:MAP_W] = take_map[t*MAP_W+:MAP_W];
        end
      end
    end
  end

  always @(posedge clk_i) begin
    for (s = 0; s < SNAP_N; s = s + 1) begin
      if (take_hit[s]) begin
        snap_q[s*MAP_W+:MAP_W] <= take_sel[s*MAP_W+:MAP_W];
      end
    end
  end

  assign spec_map_o  = spec_q;
  assign cmap_hold_o = cmap_hold;

endmodule
