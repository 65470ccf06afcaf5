// Rename R1 stage

module jc_ren_r1 #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    inq_valid_i,
    inq_uop_i,
    inq_pop_o,
    icount_i,
    hart_yield_i,
    hart_kill_i,
    cap_i,
    used_i,
    snap_free_i,
    iqa_free_i,
    iqb_free_i,
    r2_ready_i,
    r2_valid_i,
    r2_hart_i,
    r2_lane_i,
    r2_class_i,
    r2_rd_i,
    r2_need_i,
    ds_valid_i,
    ds_hart_i,
    ds_need_i,
    int_map_i,
    fp_map_i,
    r1_go_o,
    r1_hart_o,
    r1_lane_o,
    r1_uop_o,
    r1_class_o,
    r1_need_o,
    r1_to_a_o,
    r1_src_en_o,
    r1_src_fp_o,
    r1_src_map_o,
    r1_in_hit_o,
    r1_in_lane_o,
    r1_prev_hit_o,
    r1_prev_lane_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_ren_defs.vh"

  localparam LANES = REN_LANES;
  localparam SRCS = LANES * REN_SRC_N;
  localparam NEED_REC_W = REN_RES_N * REN_NEED_W;
  localparam CNT_REC_W = REN_RES_N * REN_CNT_W;
  localparam MAP_W = AREG_N * PREG_W;
  localparam [1:0] BRANCH_MAX = REN_TAKES;

  input wire clk_i;
  input wire rst_ni;
  input wire [NUM_HARTS*LANES-1:0] inq_valid_i;
  input wire [NUM_HARTS*LANES*DU_W-1:0] inq_uop_i;
  output wire [NUM_HARTS*REN_POP_W-1:0] inq_pop_o;
  input wire [NUM_HARTS*REN_ICOUNT_W-1:0] icount_i;
  input wire [NUM_HARTS-1:0] hart_yield_i;
  input wire [NUM_HARTS-1:0] hart_kill_i;
  input wire [NUM_HARTS*CNT_REC_W-1:0] cap_i;
  input wire [NUM_HARTS*CNT_REC_W-1:0] used_i;
  input wire [REN_CNT_W-1:0] snap_free_i;
  input wire [REN_CNT_W-1:0] iqa_free_i;
  input wire [REN_CNT_W-1:0] iqb_free_i;
  input wire r2_ready_i;
  input wire r2_valid_i;
  input wire [HART_W-1:0] r2_hart_i;
  input wire [LANES-1:0] r2_lane_i;
  input wire [LANES*REN_CL_W-1:0] r2_class_i;
  input wire [LANES*AREG_W-1:0] r2_rd_i;
  input wire [NEED_REC_W-1:0] r2_need_i;
  input wire ds_valid_i;
  input wire [HART_W-1:0] ds_hart_i;
  input wire [NEED_REC_W-1:0] ds_need_i;
  input wire [NUM_HARTS*MAP_W-1:0] int_map_i;
  input wire [NUM_HARTS*MAP_W-1:0] fp_map_i;
  output wire r1_go_o;
  output wire [HART_W-1:0] r1_hart_o;
  output wire [LANES-1:0] r1_lane_o;
  output wire [LANES*DU_W-1:0] r1_uop_o;
  output wire [LANES*REN_CL_W-1:0] r1_class_o;
  output wire [NEED_REC_W-1:0] r1_need_o;
  output wire [REN_NEED_W-1:0] r1_to_a_o;
  output wire [SRCS-1:0] r1_src_en_o;
  output wire [SRCS-1:0] r1_src_fp_o;
  output wire [SRCS*PREG_W-1:0] r1_src_map_o;
  output wire [SRCS-1:0] r1_in_hit_o;
  output wire [SRCS*REN_LANE_W-1:0] r1_in_lane_o;
  output wire [SRCS-1:0] r1_prev_hit_o;
  output wire [SRCS*REN_LANE_W-1:0] r1_prev_lane_o;

  // Class of one decoded micro-op
  function [REN_CL_W-1:0] classify;
    input [DU_W-1:0] uop;
    reg [FU_W-1:0] fu;
    reg exc;
    begin
      fu = uop[DU_FU_LSB+:DU_FU_W];
      exc = uop[DU_EXC_BIT];
      classify = {REN_CL_W{1'b0}};
      if (exc) begin
        classify[REN_CL_EXC]  = 1'b1;
        classify[REN_CL_NONE] = 1'b1;
      end else begin
        case (fu)
          FU_ALU: classify[REN_CL_FLEX] = 1'b1;
          FU_BRU: begin
            classify[REN_CL_QA] = 1'b1;
            classify[REN_CL_BR] = 1'b1;
          end
          FU_MUL: classify[REN_CL_QA] = 1'b1;
          FU_DIV: classify[REN_CL_QB] = 1'b1;
          FU_CSR, FU_SYS: begin
            classify[REN_CL_QB]   = 1'b1;
            classify[REN_CL_SUPP] = 1'b1;
          end
          FU_LOAD: begin
            classify[REN_CL_MEM] = 1'b1;
            classify[REN_CL_LQ]  = 1'b1;
          end
          FU_STORE: begin
            classify[REN_CL_MEM]  = 1'b1;
            classify[REN_CL_MEM2] = 1'b1;
            classify[REN_CL_SQ]   = 1'b1;
          end
          FU_AMO: begin
            classify[REN_CL_MEM]  = 1'b1;
            classify[REN_CL_MEM2] = 1'b1;
            classify[REN_CL_LQ]   = 1'b1;
            classify[REN_CL_SQ]   = 1'b1;
            classify[REN_CL_SUPP] = 1'b1;
          end
          FU_FPU, FU_FDIV: classify[REN_CL_QF] = 1'b1;
          default: classify[REN_CL_NONE] = 1'b1;
        endcase
      end
      classify[REN_CL_DFP] = uop[DU_RD_FP_BIT];
      classify[REN_CL_DST] = uop[DU_RD_WE_BIT] && !classify[REN_CL_NONE] &&
          (uop[DU_RD_FP_BIT] || uop[DU_RD_LSB+:AREG_W] != {AREG_W{1'b0}});
    end
  endfunction

  function [REN_NEED_W-1:0] bit_n;
    input bit_i;
    begin
      bit_n = {{(REN_NEED_W - 1) {1'b0}}, bit_i};
    end
  endfunction

  function [REN_SUM_W-1:0] wide;
    input [REN_CNT_W-1:0] count;
    begin
      wide = {{(REN_SUM_W - REN_CNT_W) {1'b0}}, count};
    end
  endfunction

  function [REN_SUM_W-1:0] wide_need;
    input [REN_NEED_W-1:0] count;
    begin
      wide_need = {{(REN_SUM_W - REN_NEED_W) {1'b0}}, count};
    end
  endfunction

  // Cut each hart's group before its third branch and count what it needs
  reg [NUM_HARTS*LANES-1:0] take;
  reg [NUM_HARTS*LANES*REN_CL_W-1:0] cls;
  reg [NUM_HARTS*NEED_REC_W-1:0] need;
  reg [NUM_HARTS*REN_NEED_W-1:0] fix_a;
  reg [NUM_HARTS*REN_NEED_W-1:0] fix_b;
  reg [NUM_HARTS*REN_NEED_W-1:0] flex;
  reg [REN_CL_W-1:0] one;
  reg [1:0] branches;
  reg open;
  integer h;
  integer k;
  always @* begin
    take  = {NUM_HARTS * LANES{1'b0}};
    need  = {NUM_HARTS * NEED_REC_W{1'b0}};
    fix_a = {NUM_HARTS * REN_NEED_W{1'b0}};
    fix_b = {NUM_HARTS * REN_NEED_W{1'b0}};
    flex  = {NUM_HARTS * REN_NEED_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      branches = 2'd0;
      open = 1'b1;
      for (k = 0; k < LANES; k = k + 1) begin
        one = classify(inq_uop_i[(h*LANES+k)*DU_W+:DU_W]);
        cls[(h*LANES+k)*REN_CL_W+:REN_CL_W] = one;
        if (one[REN_CL_BR] && branches == BRANCH_MAX) begin
          open = 1'b0;
        end
        if (!inq_valid_i[h*LANES+k]) begin
          open = 1'b0;
        end
        if (open) begin
          take[h*LANES+k] = 1'b1;
          branches = branches + {1'b0, one[REN_CL_BR]};
          fix_a[h*REN_NEED_W+:REN_NEED_W] = fix_a[h*REN_NEED_W+:REN_NEED_W] + bit_n(one[REN_CL_QA]);
          fix_b[h*REN_NEED_W+:REN_NEED_W] = fix_b[h*REN_NEED_W+:REN_NEED_W] + bit_n(one[REN_CL_QB]);
          flex[h*REN_NEED_W+:REN_NEED_W] = flex[h*REN_NEED_W+:REN_NEED_W] + bit_n(one[REN_CL_FLEX]);
          need[(h*REN_RES_N+REN_RES_ROB)*REN_NEED_W+:REN_NEED_W] = bit_n(1'b1);
          need[(h*REN_RES_N+REN_RES_IQM)*REN_NEED_W+:REN_NEED_W] =
              need[(h*REN_RES_N+REN_RES_IQM)*REN_NEED_W+:REN_NEED_W] +
              bit_n(one[REN_CL_MEM]) + bit_n(one[REN_CL_MEM2]);
          need[(h*REN_RES_N+REN_RES_IQF)*REN_NEED_W+:REN_NEED_W] =
              need[(h*REN_RES_N+REN_RES_IQF)*REN_NEED_W+:REN_NEED_W] + bit_n(one[REN_CL_QF]);
          need[(h*REN_RES_N+REN_RES_LQ)*REN_NEED_W+:REN_NEED_W] =
              need[(h*REN_RES_N+REN_RES_LQ)*REN_NEED_W+:REN_NEED_W] + bit_n(one[REN_CL_LQ]);
          need[(h*REN_RES_N+REN_RES_SQ)*REN_NEED_W+:REN_NEED_W] =
              need[(h*REN_RES_N+REN_RES_SQ)*REN_NEED_W+:REN_NEED_W] + bit_n(one[REN_CL_SQ]);
          need[(h*REN_RES_N+REN_RES_SNAP)*REN_NEED_W+:REN_NEED_W] =
              need[(h*REN_RES_N+REN_RES_SNAP)*REN_NEED_W+:REN_NEED_W] + bit_n(one[REN_CL_BR]);
        end
      end
    end
  end

  // Room under each cap, from inputs and stage registers only, so that the group's needs meet
  // it in one compare. A resource is open when the hart and its groups in R2 and DS hold none of
  // it, and shut when they hold more than the cap.
  reg [NUM_HARTS*REN_RES_N*REN_SUM_W-1:0] room;
  reg [NUM_HARTS*REN_RES_N-1:0] res_open;
  reg [NUM_HARTS*REN_RES_N-1:0] res_shut;
  reg [REN_SUM_W-1:0] held;
  reg [REN_SUM_W-1:0] cap;
  integer r;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      for (r = 0; r < REN_RES_N; r = r + 1) begin
        held = wide(used_i[(h*REN_RES_N+r)*REN_CNT_W+:REN_CNT_W]);
        if (r2_valid_i && r2_hart_i == h[HART_W-1:0]) begin
          held = held + wide_need(r2_need_i[r*REN_NEED_W+:REN_NEED_W]);
        end
        if (ds_valid_i && ds_hart_i == h[HART_W-1:0]) begin
          held = held + wide_need(ds_need_i[r*REN_NEED_W+:REN_NEED_W]);
        end
        cap = wide(cap_i[(h*REN_RES_N+r)*REN_CNT_W+:REN_CNT_W]);
        res_open[h*REN_RES_N+r] = (held == {REN_SUM_W{1'b0}});
        res_shut[h*REN_RES_N+r] = (held > cap);
        room[(h*REN_RES_N+r)*REN_SUM_W+:REN_SUM_W] = cap - held;
      end
    end
  end

  // Room in queues A and B together
  reg [NUM_HARTS*(REN_SUM_W+1)-1:0] room_ab;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      room_ab[h*(REN_SUM_W+1)+:REN_SUM_W+1] =
          {1'b0, room[(h*REN_RES_N+REN_RES_IQA)*REN_SUM_W+:REN_SUM_W]} +
          {1'b0, room[(h*REN_RES_N+REN_RES_IQB)*REN_SUM_W+:REN_SUM_W]};
    end
  end

  // Free space of queues A and B once the groups in R2 and DS have dispatched
  wire [REN_SUM_W-1:0] ahead_a = (r2_valid_i ? wide_need(
      r2_need_i[REN_RES_IQA*REN_NEED_W+:REN_NEED_W]
  ) : {REN_SUM_W{1'b0}}) + (ds_valid_i ? wide_need(
      ds_need_i[REN_RES_IQA*REN_NEED_W+:REN_NEED_W]
  ) : {REN_SUM_W{1'b0}});
  wire [REN_SUM_W-1:0] ahead_b = (r2_valid_i ? wide_need(
      r2_need_i[REN_RES_IQB*REN_NEED_W+:REN_NEED_W]
  ) : {REN_SUM_W{1'b0}}) + (ds_valid_i ? wide_need(
      ds_need_i[REN_RES_IQB*REN_NEED_W+:REN_NEED_W]
  ) : {REN_SUM_W{1'b0}});
  wire signed [REN_SUM_W-1:0] free_gap = $signed(
      wide(iqa_free_i) - ahead_a
  ) - $signed(
      wide(iqb_free_i) - ahead_b
  ) + $signed(
      8'sd1
  );

  // Split ALU work between queues A and B, within both caps and towards equal free space
  reg [NUM_HARTS*REN_NEED_W-1:0] to_a;
  reg [NUM_HARTS-1:0] fits_int;
  reg signed [REN_SUM_W-1:0] balance;
  reg [REN_NEED_W-1:0] even_a;
  reg [REN_NEED_W-1:0] most_a;
  reg [REN_NEED_W-1:0] least_a;
  reg fit_a;
  reg fit_b;
  reg fit_ab;
  reg [REN_NEED_W-1:0] lanes_a;
  reg [REN_NEED_W-1:0] lanes_b;
  reg [REN_NEED_W-1:0] lanes_alu;
  integer res_a;
  integer res_b;
  integer x;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      lanes_a = fix_a[h*REN_NEED_W+:REN_NEED_W];
      lanes_b = fix_b[h*REN_NEED_W+:REN_NEED_W];
      lanes_alu = flex[h*REN_NEED_W+:REN_NEED_W];
      res_a = h * REN_RES_N + REN_RES_IQA;
      res_b = h * REN_RES_N + REN_RES_IQB;

      // Balance the free space
      balance = free_gap - $signed(wide_need(lanes_a)) + $signed(wide_need(lanes_b)) +
          $signed(wide_need(lanes_alu));
      if (balance <= $signed(8'sd0)) begin
        even_a = {REN_NEED_W{1'b0}};
      end else if ((balance >>> 1) >= $signed(wide_need(lanes_alu))) begin
        even_a = lanes_alu;
      end else begin
        even_a = balance[REN_NEED_W:1];
      end

      // Find the range of lanes to A that keeps each queue within its cap
      most_a  = {REN_NEED_W{1'b0}};
      least_a = lanes_alu;
      for (x = 0; x <= LANES; x = x + 1) begin
        if (x[REN_NEED_W-1:0] <= lanes_alu && (res_open[res_a] || (!res_shut[res_a] && wide_need(
                lanes_a
            ) + x[REN_SUM_W-1:0] <= room[res_a*REN_SUM_W+:REN_SUM_W]))) begin
          most_a = x[REN_NEED_W-1:0];
        end
      end
      for (x = LANES; x >= 0; x = x - 1) begin
        if (x[REN_NEED_W-1:0] <= lanes_alu && (res_open[res_b] || (!res_shut[res_b] && wide_need(
                lanes_b
            ) + wide_need(
                lanes_alu
            ) - x[REN_SUM_W-1:0] <= room[res_b*REN_SUM_W+:REN_SUM_W]))) begin
          least_a = x[REN_NEED_W-1:0];
        end
      end

      // Admit the group when the fixed lanes fit each queue and all lanes fit both together,
      // which is the same as a split existing but needs no search
      fit_a = res_open[res_a] ||
          (!res_shut[res_a] && wide_need(lanes_a) <= room[res_a*REN_SUM_W+:REN_SUM_W]);
      fit_b = res_open[res_b] ||
          (!res_shut[res_b] && wide_need(lanes_b) <= room[res_b*REN_SUM_W+:REN_SUM_W]);
      fit_ab = res_open[res_a] || res_open[res_b] ||
          {1'b0, wide_need(lanes_a + lanes_b + lanes_alu)} <= room_ab[h*(REN_SUM_W+1)+:REN_SUM_W+1];
      fits_int[h] = fit_a && fit_b && fit_ab;
      if (even_a > most_a) begin
        to_a[h*REN_NEED_W+:REN_NEED_W] = most_a;
      end else if (even_a < least_a) begin
        to_a[h*REN_NEED_W+:REN_NEED_W] = least_a;
      end else begin
        to_a[h*REN_NEED_W+:REN_NEED_W] = even_a;
      end
    end
  end

  // Check the other resources against the caps, and snapshots against the free ones
  wire [REN_SUM_W-1:0] snap_want = r2_valid_i ? wide_need(
      r2_need_i[REN_RES_SNAP*REN_NEED_W+:REN_NEED_W]
  ) : {REN_SUM_W{1'b0}};
  wire snap_short = snap_want > wide(snap_free_i);
  wire [REN_SUM_W-1:0] snap_room = wide(snap_free_i) - snap_want;
  reg [NUM_HARTS-1:0] fits;
  reg [REN_SUM_W-1:0] want;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      fits[h] = fits_int[h] && !snap_short &&
          wide_need(need[(h*REN_RES_N+REN_RES_SNAP)*REN_NEED_W+:REN_NEED_W]) <= snap_room;
      for (r = 0; r < REN_RES_N; r = r + 1) begin
        want = wide_need(need[(h*REN_RES_N+r)*REN_NEED_W+:REN_NEED_W]);
        if (r != REN_RES_IQA && r != REN_RES_IQB && !res_open[h*REN_RES_N+r] &&
            (res_shut[h*REN_RES_N+r] || want > room[(h*REN_RES_N+r)*REN_SUM_W+:REN_SUM_W])) begin
          fits[h] = 1'b0;
        end
      end
    end
  end

  // Pick normal harts before yielding ones, then the lower ICOUNT, then alternate
  reg [HART_W-1:0] last_q;
  reg [NUM_HARTS-1:0] ready;
  reg pick_valid;
  reg [HART_W-1:0] pick;
  reg better;
  integer best;
  always @* begin
    pick_valid = 1'b0;
    pick = {HART_W{1'b0}};
    best = 0;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      ready[h] = take[h*LANES] && fits[h] && !hart_kill_i[h];
      better   = !pick_valid;
      if (pick_valid) begin
        if (hart_yield_i[h] != hart_yield_i[best]) begin
          better = !hart_yield_i[h];
        end else if (icount_i[h*REN_ICOUNT_W+:REN_ICOUNT_W] !=
                     icount_i[best*REN_ICOUNT_W+:REN_ICOUNT_W]) begin
          better = icount_i[h*REN_ICOUNT_W+:REN_ICOUNT_W] <
              icount_i[best*REN_ICOUNT_W+:REN_ICOUNT_W];
        end else begin
          better = (last_q == best[HART_W-1:0]);
        end
      end
      if (ready[h] && better) begin
        pick_valid = 1'b1;
        pick = h[HART_W-1:0];
        best = h;
      end
    end
  end

  wire r1_go = pick_valid && r2_ready_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= {HART_W{1'b0}};
    end else if (r1_go) begin
      last_q <= pick;
    end
  end

  // Pop the taken entries
  reg [NUM_HARTS*REN_POP_W-1:0] pop;
  integer taken;
  always @* begin
    pop = {NUM_HARTS * REN_POP_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      taken = 0;
      for (k = 0; k < LANES; k = k + 1) begin
        taken = taken + (take[h*LANES+k] ? 1 : 0);
      end
      if (r1_go && pick == h[HART_W-1:0]) begin
        pop[h*REN_POP_W+:REN_POP_W] = taken[REN_POP_W-1:0];
      end
    end
  end

  // Operand slots of every hart: rs1, rs2, rs3 and the previous destination mapping
  reg [NUM_HARTS*LANES*REN_CL_W-1:0] lane_cls;
  reg [NUM_HARTS*SRCS-1:0] src_en;
  reg [NUM_HARTS*SRCS-1:0] src_fp;
  reg [NUM_HARTS*SRCS*AREG_W-1:0] src_reg;
  reg [DU_W-1:0] cur;
  integer o;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      for (k = 0; k < LANES; k = k + 1) begin
        o = h * SRCS + k * REN_SRC_N;
        cur = inq_uop_i[(h*LANES+k)*DU_W+:DU_W];
        lane_cls[(h*LANES+k)*REN_CL_W+:REN_CL_W] = take[h*LANES+k] ?
            cls[(h*LANES+k)*REN_CL_W+:REN_CL_W] : {REN_CL_W{1'b0}};
        src_en[o+0] = cur[DU_RS1_EN_BIT];
        src_fp[o+0] = cur[DU_RS1_FP_BIT];
        src_reg[(o+0)*AREG_W+:AREG_W] = cur[DU_RS1_LSB+:AREG_W];
        src_en[o+1] = cur[DU_RS2_EN_BIT];
        src_fp[o+1] = cur[DU_RS2_FP_BIT];
        src_reg[(o+1)*AREG_W+:AREG_W] = cur[DU_RS2_LSB+:AREG_W];
        src_en[o+2] = cur[DU_RS3_EN_BIT];
        src_fp[o+2] = 1'b1;
        src_reg[(o+2)*AREG_W+:AREG_W] = cur[DU_RS3_LSB+:AREG_W];
        src_en[o+REN_SRC_OLD] = lane_cls[(h*LANES+k)*REN_CL_W+REN_CL_DST];
        src_fp[o+REN_SRC_OLD] = lane_cls[(h*LANES+k)*REN_CL_W+REN_CL_DFP];
        src_reg[(o+REN_SRC_OLD)*AREG_W+:AREG_W] = cur[DU_RD_LSB+:AREG_W];
      end
    end
  end

  // Read every hart's map and find the youngest older writer in its group and in the group
  // ahead, so that the hart choice, which settles late, only selects the results
  reg [NUM_HARTS*SRCS*PREG_W-1:0] src_map;
  reg [NUM_HARTS*SRCS-1:0] in_hit;
  reg [NUM_HARTS*SRCS*REN_LANE_W-1:0] in_lane;
  reg [NUM_HARTS*SRCS-1:0] prev_hit;
  reg [NUM_HARTS*SRCS*REN_LANE_W-1:0] prev_lane;
  reg [AREG_W-1:0] areg;
  reg fp;
  reg prev_same;
  integer s;
  integer j;
  integer i;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      prev_same = r2_valid_i && r2_hart_i == h[HART_W-1:0];
      for (k = 0; k < LANES; k = k + 1) begin
        for (s = 0; s < REN_SRC_N; s = s + 1) begin
          i = h * SRCS + k * REN_SRC_N + s;
          areg = src_reg[i*AREG_W+:AREG_W];
          fp = src_fp[i];
          src_map[i*PREG_W+:PREG_W] = fp ? fp_map_i[h*MAP_W+areg*PREG_W+:PREG_W] :
              int_map_i[h*MAP_W+areg*PREG_W+:PREG_W];
          in_hit[i] = 1'b0;
          in_lane[i*REN_LANE_W+:REN_LANE_W] = {REN_LANE_W{1'b0}};
          for (j = 0; j < k; j = j + 1) begin
            if (lane_cls[(h*LANES+j)*REN_CL_W+REN_CL_DST] &&
                lane_cls[(h*LANES+j)*REN_CL_W+REN_CL_DFP] == fp &&
                inq_uop_i[(h*LANES+j)*DU_W+DU_RD_LSB+:AREG_W] == areg) begin
              in_hit[i] = 1'b1;
              in_lane[i*REN_LANE_W+:REN_LANE_W] = j[REN_LANE_W-1:0];
            end
          end
          prev_hit[i] = 1'b0;
          prev_lane[i*REN_LANE_W+:REN_LANE_W] = {REN_LANE_W{1'b0}};
          for (j = 0; j < LANES; j = j + 1) begin
            if (prev_same && r2_lane_i[j] && r2_class_i[j*REN_CL_W+REN_CL_DST] &&
                r2_class_i[j*REN_CL_W+REN_CL_DFP] == fp && r2_rd_i[j*AREG_W+:AREG_W] == areg) begin
              prev_hit[i] = 1'b1;
              prev_lane[i*REN_LANE_W+:REN_LANE_W] = j[REN_LANE_W-1:0];
            end
          end
        end
      end
    end
  end

  // Select the picked hart's group
  reg [LANES-1:0] sel_lane;
  reg [LANES*DU_W-1:0] sel_uop;
  reg [LANES*REN_CL_W-1:0] sel_cls;
  reg [NEED_REC_W-1:0] sel_need;
  reg [REN_NEED_W-1:0] sel_to_a;
  reg [SRCS-1:0] sel_src_en;
  reg [SRCS-1:0] sel_src_fp;
  reg [SRCS*PREG_W-1:0] sel_src_map;
  reg [SRCS-1:0] sel_in_hit;
  reg [SRCS*REN_LANE_W-1:0] sel_in_lane;
  reg [SRCS-1:0] sel_prev_hit;
  reg [SRCS*REN_LANE_W-1:0] sel_prev_lane;
  always @* begin
    sel_lane = take[0+:LANES];
    sel_uop = inq_uop_i[0+:LANES*DU_W];
    sel_cls = lane_cls[0+:LANES*REN_CL_W];
    sel_need = need[0+:NEED_REC_W];
    sel_to_a = to_a[0+:REN_NEED_W];
    sel_src_en = src_en[0+:SRCS];
    sel_src_fp = src_fp[0+:SRCS];
    sel_src_map = src_map[0+:SRCS*PREG_W];
    sel_in_hit = in_hit[0+:SRCS];
    sel_in_lane = in_lane[0+:SRCS*REN_LANE_W];
    sel_prev_hit = prev_hit[0+:SRCS];
    sel_prev_lane = prev_lane[0+:SRCS*REN_LANE_W];
    for (h = 1; h < NUM_HARTS; h = h + 1) begin
      if (pick == h[HART_W-1:0]) begin
        sel_lane = take[h*LANES+:LANES];
        sel_uop = inq_uop_i[h*LANES*DU_W+:LANES*DU_W];
        sel_cls = lane_cls[h*LANES*REN_CL_W+:LANES*REN_CL_W];
        sel_need = need[h*NEED_REC_W+:NEED_REC_W];
        sel_to_a = to_a[h*REN_NEED_W+:REN_NEED_W];
        sel_src_en = src_en[h*SRCS+:SRCS];
        sel_src_fp = src_fp[h*SRCS+:SRCS];
        sel_src_map = src_map[h*SRCS*PREG_W+:SRCS*PREG_W];
        sel_in_hit = in_hit[h*SRCS+:SRCS];
        sel_in_lane = in_lane[h*SRCS*REN_LANE_W+:SRCS*REN_LANE_W];
        sel_prev_hit = prev_hit[h*SRCS+:SRCS];
        sel_prev_lane = prev_lane[h*SRCS*REN_LANE_W+:SRCS*REN_LANE_W];
      end
    end
  end

  assign inq_pop_o = pop;
  assign r1_go_o = r1_go;
  assign r1_hart_o = pick;
  assign r1_lane_o = sel_lane;
  assign r1_uop_o = sel_uop;
  assign r1_class_o = sel_cls;
  assign r1_need_o = sel_need;
  assign r1_to_a_o = sel_to_a;
  assign r1_src_en_o = sel_src_en;
  assign r1_src_fp_o = sel_src_fp;
  assign r1_src_map_o = sel_src_map;
  assign r1_in_hit_o = sel_in_hit;
  assign r1_in_lane_o = sel_in_lane;
  assign r1_prev_hit_o = sel_prev_hit;
  assign r1_prev_lane_o = sel_prev_lane;

endmodule
