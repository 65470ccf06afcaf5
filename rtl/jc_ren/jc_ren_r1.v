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
  reg [REN_CL_W-1:0] one;
  reg [1:0] branches;
  reg open;
  integer h;
  integer k;
  always @* begin
    take = {NUM_HARTS * LANES{1'b0}};
    need = {NUM_HARTS * NEED_REC_W{1'b0}};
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
          need[(h*REN_RES_N+REN_RES_ROB)*REN_NEED_W+:REN_NEED_W] = bit_n(1'b1);
          need[(h*REN_RES_N+REN_RES_IQI)*REN_NEED_W+:REN_NEED_W] =
              need[(h*REN_RES_N+REN_RES_IQI)*REN_NEED_W+:REN_NEED_W] +
              bit_n(one[REN_CL_QA] || one[REN_CL_QB] || one[REN_CL_FLEX]);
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

  // Check each hart's group against its caps, counting groups already in R2 and DS
  reg [NUM_HARTS-1:0] fits;
  reg [REN_SUM_W-1:0] held;
  reg [REN_SUM_W-1:0] snap_want;
  integer r;
  always @* begin
    snap_want = r2_valid_i ?
        wide_need(r2_need_i[REN_RES_SNAP*REN_NEED_W+:REN_NEED_W]) : {REN_SUM_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      fits[h] = (wide_need(need[(h*REN_RES_N+REN_RES_SNAP)*REN_NEED_W+:REN_NEED_W]) + snap_want) <=
          wide(snap_free_i);
      for (r = 0; r < REN_RES_N; r = r + 1) begin
        held = wide(used_i[(h*REN_RES_N+r)*REN_CNT_W+:REN_CNT_W]);
        if (r2_valid_i && r2_hart_i == h[HART_W-1:0]) begin
          held = held + wide_need(r2_need_i[r*REN_NEED_W+:REN_NEED_W]);
        end
        if (ds_valid_i && ds_hart_i == h[HART_W-1:0]) begin
          held = held + wide_need(ds_need_i[r*REN_NEED_W+:REN_NEED_W]);
        end
        if (held != {REN_SUM_W{1'b0}} && held + wide_need(
                need[(h*REN_RES_N+r)*REN_NEED_W+:REN_NEED_W]
            ) > wide(
                cap_i[(h*REN_RES_N+r)*REN_CNT_W+:REN_CNT_W]
            )) begin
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
  integer count;
  always @* begin
    pop = {NUM_HARTS * REN_POP_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      count = 0;
      for (k = 0; k < LANES; k = k + 1) begin
        count = count + (take[h*LANES+k] ? 1 : 0);
      end
      if (r1_go && pick == h[HART_W-1:0]) begin
        pop[h*REN_POP_W+:REN_POP_W] = count[REN_POP_W-1:0];
      end
    end
  end

  // Select the picked hart's group and maps
  reg [LANES-1:0] lane;
  reg [LANES*DU_W-1:0] uop;
  reg [LANES*REN_CL_W-1:0] lane_cls;
  reg [NEED_REC_W-1:0] group_need;
  reg [MAP_W-1:0] int_map;
  reg [MAP_W-1:0] fp_map;
  always @* begin
    lane = {LANES{1'b0}};
    uop = {LANES * DU_W{1'b0}};
    lane_cls = {LANES * REN_CL_W{1'b0}};
    group_need = {NEED_REC_W{1'b0}};
    int_map = {MAP_W{1'b0}};
    fp_map = {MAP_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (pick == h[HART_W-1:0]) begin
        lane = take[h*LANES+:LANES];
        uop  = inq_uop_i[h*LANES*DU_W+:LANES*DU_W];
        for (k = 0; k < LANES; k = k + 1) begin
          lane_cls[k*REN_CL_W+:REN_CL_W] = take[h*LANES+k] ? cls[(h*LANES+k)*REN_CL_W+:REN_CL_W] :
              {REN_CL_W{1'b0}};
        end
        group_need = need[h*NEED_REC_W+:NEED_REC_W];
        int_map = int_map_i[h*MAP_W+:MAP_W];
        fp_map = fp_map_i[h*MAP_W+:MAP_W];
      end
    end
  end

  // Operand slots: rs1, rs2, rs3 and the previous destination mapping
  reg [SRCS-1:0] src_en;
  reg [SRCS-1:0] src_fp;
  reg [SRCS*AREG_W-1:0] src_reg;
  reg [DU_W-1:0] cur;
  integer s;
  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      cur = uop[k*DU_W+:DU_W];
      src_en[k*REN_SRC_N+0] = cur[DU_RS1_EN_BIT];
      src_fp[k*REN_SRC_N+0] = cur[DU_RS1_FP_BIT];
      src_reg[(k*REN_SRC_N+0)*AREG_W+:AREG_W] = cur[DU_RS1_LSB+:AREG_W];
      src_en[k*REN_SRC_N+1] = cur[DU_RS2_EN_BIT];
      src_fp[k*REN_SRC_N+1] = cur[DU_RS2_FP_BIT];
      src_reg[(k*REN_SRC_N+1)*AREG_W+:AREG_W] = cur[DU_RS2_LSB+:AREG_W];
      src_en[k*REN_SRC_N+2] = cur[DU_RS3_EN_BIT];
      src_fp[k*REN_SRC_N+2] = 1'b1;
      src_reg[(k*REN_SRC_N+2)*AREG_W+:AREG_W] = cur[DU_RS3_LSB+:AREG_W];
      src_en[k*REN_SRC_N+REN_SRC_OLD] = lane_cls[k*REN_CL_W+REN_CL_DST];
      src_fp[k*REN_SRC_N+REN_SRC_OLD] = lane_cls[k*REN_CL_W+REN_CL_DFP];
      src_reg[(k*REN_SRC_N+REN_SRC_OLD)*AREG_W+:AREG_W] = cur[DU_RD_LSB+:AREG_W];
    end
  end

  // Map read, and the youngest older writer in this group and in the group ahead
  reg [SRCS*PREG_W-1:0] src_map;
  reg [SRCS-1:0] in_hit;
  reg [SRCS*REN_LANE_W-1:0] in_lane;
  reg [SRCS-1:0] prev_hit;
  reg [SRCS*REN_LANE_W-1:0] prev_lane;
  reg [AREG_W-1:0] areg;
  reg fp;
  reg prev_same;
  integer j;
  always @* begin
    prev_same = r2_valid_i && r2_hart_i == pick;
    for (k = 0; k < LANES; k = k + 1) begin
      for (s = 0; s < REN_SRC_N; s = s + 1) begin
        areg = src_reg[(k*REN_SRC_N+s)*AREG_W+:AREG_W];
        fp = src_fp[k*REN_SRC_N+s];
        src_map[(k*REN_SRC_N+s)*PREG_W+:PREG_W] = fp ? fp_map[areg*PREG_W+:PREG_W] :
            int_map[areg*PREG_W+:PREG_W];
        in_hit[k*REN_SRC_N+s] = 1'b0;
        in_lane[(k*REN_SRC_N+s)*REN_LANE_W+:REN_LANE_W] = {REN_LANE_W{1'b0}};
        for (j = 0; j < k; j = j + 1) begin
          if (lane_cls[j*REN_CL_W+REN_CL_DST] && lane_cls[j*REN_CL_W+REN_CL_DFP] == fp &&
              uop[j*DU_W+DU_RD_LSB+:AREG_W] == areg) begin
            in_hit[k*REN_SRC_N+s] = 1'b1;
            in_lane[(k*REN_SRC_N+s)*REN_LANE_W+:REN_LANE_W] = j[REN_LANE_W-1:0];
          end
        end
        prev_hit[k*REN_SRC_N+s] = 1'b0;
        prev_lane[(k*REN_SRC_N+s)*REN_LANE_W+:REN_LANE_W] = {REN_LANE_W{1'b0}};
        for (j = 0; j < LANES; j = j + 1) begin
          if (prev_same && r2_lane_i[j] && r2_class_i[j*REN_CL_W+REN_CL_DST] &&
              r2_class_i[j*REN_CL_W+REN_CL_DFP] == fp && r2_rd_i[j*AREG_W+:AREG_W] == areg) begin
            prev_hit[k*REN_SRC_N+s] = 1'b1;
            prev_lane[(k*REN_SRC_N+s)*REN_LANE_W+:REN_LANE_W] = j[REN_LANE_W-1:0];
          end
        end
      end
    end
  end

  assign inq_pop_o = pop;
  assign r1_go_o = r1_go;
  assign r1_hart_o = pick;
  assign r1_lane_o = lane;
  assign r1_uop_o = uop;
  assign r1_class_o = lane_cls;
  assign r1_need_o = group_need;
  assign r1_src_en_o = src_en;
  assign r1_src_fp_o = src_fp;
  assign r1_src_map_o = src_map;
  assign r1_in_hit_o = in_hit;
  assign r1_in_lane_o = in_lane;
  assign r1_prev_hit_o = prev_hit;
  assign r1_prev_lane_o = prev_lane;

endmodule
