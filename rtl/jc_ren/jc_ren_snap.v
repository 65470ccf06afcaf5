// Branch snapshot tags

module jc_ren_snap #(
    parameter NUM_HARTS = 2,
    parameter HART_W = 1,
    parameter SNAP_N = 16,
    parameter SNAP_W = 4,
    parameter TAKES = 2,
    parameter CNT_W = 6
) (
    input  wire                        clk_i,
    input  wire                        rst_ni,
    output wire [           TAKES-1:0] pick_valid_o,
    output wire [    TAKES*SNAP_W-1:0] pick_tag_o,
    input  wire [           TAKES-1:0] take_fire_i,
    input  wire [          HART_W-1:0] take_hart_i,
    input  wire                        brk_valid_i,
    input  wire                        brk_mispredict_i,
    input  wire [          SNAP_W-1:0] brk_tag_i,
    input  wire [       NUM_HARTS-1:0] kill_i,
    output wire [          SNAP_N-1:0] live_o,
    output wire [   SNAP_N*HART_W-1:0] hart_o,
    output wire [NUM_HARTS*SNAP_N-1:0] hart_mask_o,
    output wire [ NUM_HARTS*CNT_W-1:0] used_o,
    output wire [           CNT_W-1:0] free_o,
    output wire [          SNAP_N-1:0] clear_o,
    output wire                        rec_valid_o,
    output wire [          HART_W-1:0] rec_hart_o
);

  reg     [       SNAP_N-1:0] live_q;
  reg     [SNAP_N*HART_W-1:0] hart_q;
  reg     [SNAP_N*SNAP_N-1:0] mask_q;

  // Pick the lowest free tags
  reg     [        TAKES-1:0] pick_valid;
  reg     [ TAKES*SNAP_W-1:0] pick_tag;
  reg     [       SNAP_N-1:0] avail;
  reg     [       SNAP_N-1:0] low;
  reg     [       SNAP_W-1:0] low_tag;
  integer                     t;
  integer                     s;
  always @* begin
    avail = ~live_q;
    for (t = 0; t < TAKES; t = t + 1) begin
      low     = avail & (~avail + 1'b1);
      low_tag = {SNAP_W{1'b0}};
      for (s = 0; s < SNAP_N; s = s + 1) begin
        if (low[s]) begin
          low_tag = low_tag | s[SNAP_W-1:0];
        end
      end
      pick_valid[t] = (avail != {SNAP_N{1'b0}});
      pick_tag[t*SNAP_W+:SNAP_W] = low_tag;
      avail = avail & ~low;
    end
  end

  // Resolution of a live snapshot
  wire brk_live = brk_valid_i && live_q[brk_tag_i];
  wire rec_valid = brk_live && brk_mispredict_i;
  wire [SNAP_N-1:0] clear = (brk_live && !brk_mispredict_i) ? (1 << brk_tag_i) : {SNAP_N{1'b0}};
  wire [HART_W-1:0] rec_hart = hart_q[brk_tag_i*HART_W+:HART_W];

  // Live snapshots of each hart
  reg [NUM_HARTS*SNAP_N-1:0] hart_mask;
  reg [NUM_HARTS*CNT_W-1:0] used;
  reg [CNT_W-1:0] free_n;
  integer h;
  always @* begin
    free_n = {CNT_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      used[h*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      for (s = 0; s < SNAP_N; s = s + 1) begin
        hart_mask[h*SNAP_N+s] = live_q[s] && hart_q[s*HART_W+:HART_W] == h[HART_W-1:0];
        used[h*CNT_W+:CNT_W] = used[h*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, hart_mask[h*SNAP_N+s]};
      end
    end
    for (s = 0; s < SNAP_N; s = s + 1) begin
      free_n = free_n + {{(CNT_W - 1) {1'b0}}, !live_q[s]};
    end
  end

  // Older snapshots of the taking hart, and earlier takes of the group
  reg [SNAP_N-1:0] base;
  reg [TAKES*SNAP_N-1:0] take_mask;
  always @* begin
    base = {SNAP_N{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (take_hart_i == h[HART_W-1:0]) begin
        base = hart_mask[h*SNAP_N+:SNAP_N];
      end
    end
    base = base & ~clear;
    for (t = 0; t < TAKES; t = t + 1) begin
      take_mask[t*SNAP_N+:SNAP_N] = base;
      if (take_fire_i[t]) begin
        base = base | (1 << pick_tag[t*SNAP_W+:SNAP_W]);
      end
    end
  end

  // Release and take
  reg [SNAP_N-1:0] live_next;
  reg [SNAP_N*SNAP_N-1:0] mask_next;
  reg [SNAP_N*HART_W-1:0] hart_next;
  reg [SNAP_N-1:0] row;
  always @* begin
    live_next = live_q;
    mask_next = mask_q;
    hart_next = hart_q;
    for (s = 0; s < SNAP_N; s = s + 1) begin
      mask_next[s*SNAP_N+:SNAP_N] = mask_q[s*SNAP_N+:SNAP_N] & ~clear;
      if (clear[s]) begin
        live_next[s] = 1'b0;
      end
      row = mask_q[s*SNAP_N+:SNAP_N];
      if (rec_valid && (s[SNAP_W-1:0] == brk_tag_i || row[brk_tag_i])) begin
        live_next[s] = 1'b0;
      end
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (kill_i[h] && hart_q[s*HART_W+:HART_W] == h[HART_W-1:0]) begin
          live_next[s] = 1'b0;
        end
      end
    end
    for (t = 0; t < TAKES; t = t + 1) begin
      if (take_fire_i[t] && pick_valid[t]) begin
        for (s = 0; s < SNAP_N; s = s + 1) begin
          if (pick_tag[t*SNAP_W+:SNAP_W] == s[SNAP_W-1:0]) begin
            live_next[s] = 1'b1;
            mask_next[s*SNAP_N+:SNAP_N] = take_mask[t*SNAP_N+:SNAP_N];
            hart_next[s*HART_W+:HART_W] = take_hart_i;
          end
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= {SNAP_N{1'b0}};
      hart_q <= {SNAP_N * HART_W{1'b0}};
      mask_q <= {SNAP_N * SNAP_N{1'b0}};
    end else begin
      live_q <= live_next;
      hart_q <= hart_next;
      mask_q <= mask_next;
    end
  end

  assign pick_valid_o = pick_valid;
  assign pick_tag_o   = pick_tag;
  assign live_o       = live_q;
  assign hart_o       = hart_q;
  assign hart_mask_o  = hart_mask;
  assign used_o       = used;
  assign free_o       = free_n;
  assign clear_o      = clear;
  assign rec_valid_o  = rec_valid;
  assign rec_hart_o   = rec_hart;

endmodule
