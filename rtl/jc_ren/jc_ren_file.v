// Renaming state of one register file

module jc_ren_file #(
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
    parameter COMMIT_N = 4,
    parameter POOL_N = 16,
    parameter BANKS = 4
) (
    input  wire                               clk_i,
    input  wire                               rst_ni,
    input  wire                               alloc_valid_i,
    input  wire [                 HART_W-1:0] alloc_hart_i,
    input  wire [                  LANES-1:0] alloc_lane_i,
    input  wire [           LANES*AREG_W-1:0] alloc_rd_i,
    output wire                               alloc_ready_o,
    output wire                               alloc_fire_o,
    output wire [           LANES*PREG_W-1:0] alloc_preg_o,
    input  wire [                  TAKES-1:0] take_valid_i,
    input  wire [           TAKES*SNAP_W-1:0] take_tag_i,
    input  wire [           TAKES*LANE_W-1:0] take_lane_i,
    input  wire [                 SNAP_N-1:0] snap_live_i,
    input  wire [          SNAP_N*HART_W-1:0] snap_hart_i,
    input  wire                               rec_valid_i,
    input  wire [                 HART_W-1:0] rec_hart_i,
    input  wire [                 SNAP_W-1:0] rec_tag_i,
    input  wire [              NUM_HARTS-1:0] flush_i,
    input  wire [              NUM_HARTS-1:0] enter_i,
    input  wire [              NUM_HARTS-1:0] exit_i,
    input  wire [              NUM_HARTS-1:0] ra_active_i,
    input  wire [               COMMIT_N-1:0] cm_valid_i,
    input  wire [        COMMIT_N*HART_W-1:0] cm_hart_i,
    input  wire [        COMMIT_N*AREG_W-1:0] cm_rd_i,
    input  wire [        COMMIT_N*PREG_W-1:0] cm_preg_i,
    input  wire [        COMMIT_N*PREG_W-1:0] cm_old_i,
    output wire [NUM_HARTS*AREG_N*PREG_W-1:0] spec_map_o
);

  // Drop a group whose hart is restored this cycle
  reg alloc_kill;
  integer h;
  always @* begin
    alloc_kill = rec_valid_i && rec_hart_i == alloc_hart_i;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (alloc_hart_i == h[HART_W-1:0] && (flush_i[h] || exit_i[h])) begin
        alloc_kill = 1'b1;
      end
    end
  end

  wire                        alloc_fire = alloc_valid_i && alloc_ready_o && !alloc_kill;
  wire [           TAKES-1:0] take_fire = alloc_fire ? take_valid_i : {TAKES{1'b0}};
  wire [NUM_HARTS*PREG_N-1:0] cmap_hold;

  jc_ren_map #(
      .NUM_HARTS (NUM_HARTS),
      .HART_W    (HART_W),
      .PREG_N    (PREG_N),
      .PREG_W    (PREG_W),
      .AREG_N    (AREG_N),
      .AREG_W    (AREG_W),
      .FIRST_AREG(FIRST_AREG),
      .SNAP_N    (SNAP_N),
      .SNAP_W    (SNAP_W),
      .LANES     (LANES),
      .LANE_W    (LANE_W),
      .TAKES     (TAKES),
      .COMMIT_N  (COMMIT_N)
  ) u_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_fire_i  (alloc_fire),
      .wr_hart_i  (alloc_hart_i),
      .wr_lane_i  (alloc_lane_i),
      .wr_rd_i    (alloc_rd_i),
      .wr_preg_i  (alloc_preg_o),
      .take_fire_i(take_fire),
      .take_tag_i (take_tag_i),
      .take_lane_i(take_lane_i),
      .rec_valid_i(rec_valid_i),
      .rec_hart_i (rec_hart_i),
      .rec_tag_i  (rec_tag_i),
      .flush_i    (flush_i),
      .enter_i    (enter_i),
      .exit_i     (exit_i),
      .cm_valid_i (cm_valid_i),
      .cm_hart_i  (cm_hart_i),
      .cm_rd_i    (cm_rd_i),
      .cm_preg_i  (cm_preg_i),
      .spec_map_o (spec_map_o),
      .cmap_hold_o(cmap_hold)
  );

  jc_ren_free #(
      .NUM_HARTS (NUM_HARTS),
      .HART_W    (HART_W),
      .PREG_N    (PREG_N),
      .PREG_W    (PREG_W),
      .AREG_N    (AREG_N),
      .FIRST_AREG(FIRST_AREG),
      .SNAP_N    (SNAP_N),
      .SNAP_W    (SNAP_W),
      .LANES     (LANES),
      .LANE_W    (LANE_W),
      .TAKES     (TAKES),
      .COMMIT_N  (COMMIT_N),
      .POOL_N    (POOL_N),
      .BANKS     (BANKS)
  ) u_free (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_fire_i (alloc_fire),
      .alloc_hart_i (alloc_hart_i),
      .alloc_lane_i (alloc_lane_i),
      .alloc_ready_o(alloc_ready_o),
      .alloc_preg_o (alloc_preg_o),
      .take_fire_i  (take_fire),
      .take_tag_i   (take_tag_i),
      .take_lane_i  (take_lane_i),
      .snap_live_i  (snap_live_i),
      .snap_hart_i  (snap_hart_i),
      .rec_valid_i  (rec_valid_i),
      .rec_hart_i   (rec_hart_i),
      .rec_tag_i    (rec_tag_i),
      .flush_i      (flush_i),
      .enter_i      (enter_i),
      .exit_i       (exit_i),
      .ra_active_i  (ra_active_i),
      .cmap_hold_i  (cmap_hold),
      .cm_valid_i   (cm_valid_i),
      .cm_hart_i    (cm_hart_i),
      .cm_old_i     (cm_old_i)
  );

  assign alloc_fire_o = alloc_fire;

endmodule
