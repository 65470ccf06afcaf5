// F3 alignment, predecode and delivery

module jc_fe_f3 #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    f3_valid_i,
    f3_hart_i,
    f3_pc_i,
    f3_data_i,
    f3_hwfault_i,
    f3_cause_i,
    kill_i,
    iq_count_i,
    bp_valid_o,
    bp_pd_cond_o,
    bp_pd_jump_o,
    bp_pd_call_o,
    bp_pd_ret_o,
    bp_taken_i,
    bp_pos_i,
    bp_npc_i,
    bp_redirect_i,
    bp_stall_i,
    bp_bpq_i,
    drop_o,
    drop_pc_o,
    stop_o,
    deliver_o,
    de_valid_o,
    de_hart_o,
    de_insn_o,
    de_rvc_o,
    de_cinsn_o,
    de_pc_o,
    de_exc_o,
    de_cause_o,
    de_pred_taken_o,
    de_pred_target_o,
    de_bpq_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_fe_defs.vh"

  localparam CINSN_W = 16;
  localparam SLOT_N = 2 * DECODE_W;
  localparam CNT_W = 4;

  input wire clk_i;
  input wire rst_ni;

  // Block in F3
  input wire f3_valid_i;
  input wire [HART_W-1:0] f3_hart_i;
  input wire [PC_W-1:0] f3_pc_i;
  input wire [BLOCK_BITS-1:0] f3_data_i;
  input wire [HW_N-1:0] f3_hwfault_i;
  input wire [CAUSE_W-1:0] f3_cause_i;

  // Kills and decode room
  input wire [NUM_HARTS-1:0] kill_i;
  input wire [NUM_HARTS*IQ_COUNT_W-1:0] iq_count_i;

  // Predictor F3
  output wire bp_valid_o;
  output reg [HW_N-1:0] bp_pd_cond_o;
  output reg [HW_N-1:0] bp_pd_jump_o;
  output reg [HW_N-1:0] bp_pd_call_o;
  output reg [HW_N-1:0] bp_pd_ret_o;
  input wire bp_taken_i;
  input wire [HW_W-1:0] bp_pos_i;
  input wire [PC_W-1:0] bp_npc_i;
  input wire bp_redirect_i;
  input wire bp_stall_i;
  input wire [BPQ_IDX_W-1:0] bp_bpq_i;

  // Outcome for the hart of the block
  output wire drop_o;
  output wire [PC_W-1:0] drop_pc_o;
  output wire stop_o;
  output wire deliver_o;

  // Decode group in DE, from flops
  output reg [DECODE_W-1:0] de_valid_o;
  output reg [HART_W-1:0] de_hart_o;
  output reg [DECODE_W*INSN_W-1:0] de_insn_o;
  output reg [DECODE_W-1:0] de_rvc_o;
  output reg [DECODE_W*CINSN_W-1:0] de_cinsn_o;
  output reg [DECODE_W*PC_W-1:0] de_pc_o;
  output reg [DECODE_W-1:0] de_exc_o;
  output reg [DECODE_W*CAUSE_W-1:0] de_cause_o;
  output reg [DECODE_W-1:0] de_pred_taken_o;
  output reg [DECODE_W*PC_W-1:0] de_pred_target_o;
  output reg [DECODE_W*BPQ_IDX_W-1:0] de_bpq_o;

  // Straddle state per hart, padded to two harts
  reg [NUM_HARTS-1:0] strad_v_q;
  reg [HW_BITS-1:0] strad_half_q[0:NUM_HARTS-1];
  reg [PC_W-1:0] strad_pc_q[0:NUM_HARTS-1];

  // Leftover group
  reg left_v_q;
  reg [HART_W-1:0] left_hart_q;
  reg [DECODE_W-1:0] left_valid_q;
  reg [DECODE_W*INSN_W-1:0] left_insn_q;
  reg [DECODE_W-1:0] left_rvc_q;
  reg [DECODE_W*CINSN_W-1:0] left_cinsn_q;
  reg [DECODE_W*PC_W-1:0] left_pc_q;
  reg [DECODE_W-1:0] left_exc_q;
  reg [DECODE_W*CAUSE_W-1:0] left_cause_q;
  reg [DECODE_W-1:0] left_pred_taken_q;
  reg [DECODE_W*PC_W-1:0] left_pred_target_q;
  reg [DECODE_W*BPQ_IDX_W-1:0] left_bpq_q;

  wire [PC_W-1:0] blk_pc = {f3_pc_i[PC_W-1:BLOCK_OFF_W], {BLOCK_OFF_W{1'b0}}};
  wire [HW_W-1:0] offset = f3_pc_i[BLOCK_OFF_W-1:1];

  // State of the block's hart
  reg strad_in;
  reg [HW_BITS-1:0] strad_half;
  reg [PC_W-1:0] strad_pc;
  reg [IQ_COUNT_W-1:0] hart_count;
  reg hart_kill;

  always @(*) begin : b_strad_in
    integer h;
    strad_in   = 1'b0;
    strad_half = {HW_BITS{1'b0}};
    strad_pc   = {PC_W{1'b0}};
    hart_count = {IQ_COUNT_W{1'b0}};
    hart_kill  = 1'b0;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (f3_hart_i == h[HART_W-1:0]) begin
        strad_in   = strad_v_q[h];
        strad_half = strad_half_q[h];
        strad_pc   = strad_pc_q[h];
        hart_count = iq_count_i[h*IQ_COUNT_W+:IQ_COUNT_W];
        hart_kill  = kill_i[h];
      end
    end
  end

  // Expand every halfword
  wire [HW_N*INSN_W-1:0] rvc_insn;

  genvar g;
  generate
    for (g = 0; g < HW_N; g = g + 1) begin : g_rvc
      wire unused_illegal;

      jc_fe_rvc u_rvc (
          .cinsn_i  (f3_data_i[g*HW_BITS+:HW_BITS]),
          .insn_o   (rvc_insn[g*INSN_W+:INSN_W]),
          .illegal_o(unused_illegal)
      );
    end
  endgenerate

  // Instruction boundaries, one instruction per end position
  reg [HW_N-1:0] hw_start;
  reg [HW_N-1:0] hw_wide;
  reg [HW_N-1:0] end_v;
  reg [HW_N-1:0] end_fault;
  reg [HW_N-1:0] end_late;
  reg [HW_N*INSN_W-1:0] end_insn;
  reg [HW_N-1:0] end_rvc;
  reg [HW_N*CINSN_W-1:0] end_cinsn;
  reg [HW_N*PC_W-1:0] end_pc;
  reg [CNT_W-1:0] next_start;
  reg [HW_W-1:0] qm1;
  reg [HW_W:0] q_ext;

  always @(*) begin : b_next_start
    integer q;
    next_start = strad_in ? 4'd1 : {1'b0, offset};
    for (q = 0; q < HW_N; q = q + 1) begin
      hw_wide[q]  = f3_data_i[q*HW_BITS+:2] == 2'b11;
      hw_start[q] = next_start == q[CNT_W-1:0];
      if (hw_start[q]) next_start = q[CNT_W-1:0] + (hw_wide[q] ? 4'd2 : 4'd1);
    end

    for (q = 0; q < HW_N; q = q + 1) begin
      qm1 = q[HW_W-1:0] - 1'b1;
      q_ext = {1'b0, q[HW_W-1:0]};
      end_v[q] = 1'b0;
      end_fault[q] = 1'b0;
      end_late[q] = 1'b0;
      end_insn[q*INSN_W+:INSN_W] = {INSN_W{1'b0}};
      end_rvc[q] = 1'b0;
      end_cinsn[q*CINSN_W+:CINSN_W] = {CINSN_W{1'b0}};
      end_pc[q*PC_W+:PC_W] = blk_pc + {{(PC_W - HW_W - 2) {1'b0}}, q_ext, 1'b0};
      if (q == 0 && strad_in) begin
        // Second half of an instruction begun in the previous block
        end_v[q] = 1'b1;
        end_fault[q] = f3_hwfault_i[0];
        end_late[q] = 1'b1;
        end_insn[q*INSN_W+:INSN_W] = {f3_data_i[HW_BITS-1:0], strad_half};
        end_pc[q*PC_W+:PC_W] = strad_pc;
      end else if (hw_start[q] && !hw_wide[q]) begin
        end_v[q] = 1'b1;
        end_fault[q] = f3_hwfault_i[q];
        end_rvc[q] = 1'b1;
        end_insn[q*INSN_W+:INSN_W] = rvc_insn[q*INSN_W+:INSN_W];
        end_cinsn[q*CINSN_W+:CINSN_W] = f3_data_i[q*HW_BITS+:HW_BITS];
      end else if (q > 0 && hw_start[qm1] && hw_wide[qm1]) begin
        end_v[q] = 1'b1;
        end_fault[q] = f3_hwfault_i[qm1] || f3_hwfault_i[q];
        end_late[q] = !f3_hwfault_i[qm1];
        end_insn[q*INSN_W+:INSN_W] = f3_data_i[qm1*HW_BITS+:2*HW_BITS];
        end_pc[q*PC_W+:PC_W] = blk_pc + {{(PC_W - HW_W - 2) {1'b0}}, 1'b0, qm1, 1'b0};
      end else if (q == HW_N - 1 && hw_start[q] && f3_hwfault_i[q]) begin
        // A faulting first half needs no second half
        end_v[q] = 1'b1;
        end_fault[q] = 1'b1;
      end
    end
  end

  // Stop at the first fault
  reg [HW_N-1:0] end_ok;
  reg seen_fault;

  always @(*) begin : b_seen_fault
    integer q;
    seen_fault = 1'b0;
    for (q = 0; q < HW_N; q = q + 1) begin
      end_ok[q] = end_v[q] && !seen_fault;
      if (end_v[q] && end_fault[q]) seen_fault = 1'b1;
    end
  end

  // Predecode by end position
  reg [HW_N-1:0] pd_branch;
  reg [19:0] word;
  reg is_jal;
  reg is_jalr;
  reg rd_link;
  reg rs1_link;

  always @(*) begin : b_word
    integer q;
    for (q = 0; q < HW_N; q = q + 1) begin
      word = end_insn[q*INSN_W+:20];
      is_jal = word[6:0] == 7'b1101111;
      is_jalr = word[6:0] == 7'b1100111 && word[14:12] == 3'b000;
      rd_link = word[11:7] == 5'd1 || word[11:7] == 5'd5;
      rs1_link = word[19:15] == 5'd1 || word[19:15] == 5'd5;
      bp_pd_cond_o[q] = end_ok[q] && !end_fault[q] && word[6:0] == 7'b1100011 &&
          word[14:13] != 2'b01;
      bp_pd_call_o[q] = end_ok[q] && !end_fault[q] && (is_jal || is_jalr) && rd_link;
      bp_pd_ret_o[q] = end_ok[q] && !end_fault[q] && is_jalr && rs1_link && !rd_link;
      bp_pd_jump_o[q] = end_ok[q] && !end_fault[q] && ((is_jal && !rd_link) ||
          (is_jalr && !rd_link && !rs1_link));
      pd_branch[q] = bp_pd_cond_o[q] || bp_pd_call_o[q] || bp_pd_ret_o[q] || bp_pd_jump_o[q];
    end
  end

  // Room in decode, decided before the predictor answers
  reg [CNT_W-1:0] count_all;

  always @(*) begin : b_count_all
    integer q;
    count_all = {CNT_W{1'b0}};
    for (q = 0; q < HW_N; q = q + 1) begin
      count_all = count_all + {{(CNT_W - 1) {1'b0}}, end_ok[q]};
    end
  end

  // Leftover of the previous block, always the lowest slots of its group
  wire left_same = left_v_q && (left_hart_q == f3_hart_i);
  wire [2:0] left_count = !left_v_q ? 3'd0 : left_valid_q[3] ? 3'd4 : left_valid_q[2] ? 3'd3 :
      left_valid_q[1] ? 3'd2 : {2'b00, left_valid_q[0]};
  wire [CNT_W-1:0] left_rank = {{(CNT_W - 3) {1'b0}}, left_count};
  wire left_fit = count_all <= (SLOT_N[CNT_W-1:0] - left_rank);
  wire wide_group = count_all > (DECODE_W[CNT_W-1:0] - left_rank);

  // Count the group in DE too, so that every group in DE fits in the queue
  reg [2:0] de_count;

  always @(*) begin : b_de_count
    integer q;
    de_count = 3'd0;
    for (q = 0; q < DECODE_W; q = q + 1) de_count = de_count + {2'b00, de_valid_o[q]};
  end

  wire [IQ_COUNT_W:0] hart_load = {1'b0, hart_count} +
      ((de_hart_o == f3_hart_i) ? {{(IQ_COUNT_W - 2) {1'b0}}, de_count} : {(IQ_COUNT_W + 1) {1'b0}}) +
      {{(IQ_COUNT_W - 2) {1'b0}}, left_count};
  wire room = hart_load <= (wide_group ? {1'b0, WIDE_IQ_LIMIT} : {1'b0, NARROW_IQ_LIMIT});

  // A block of the leftover's hart joins the leftover in DE when both fit in two groups
  assign bp_valid_o = f3_valid_i && (!left_v_q || (left_same && left_fit)) && room;
  wire deliver = bp_valid_o && !bp_stall_i && !hart_kill;

  // Instructions delivered, their order and queue indices
  reg [HW_N-1:0] in_range;
  reg [HW_N*CNT_W-1:0] rank;
  reg [HW_N*BPQ_IDX_W-1:0] bpq;
  reg [CNT_W-1:0] rank_run;
  reg [BPQ_IDX_W-1:0] bpq_run;
  reg any_fault;

  always @(*) begin : b_rank_run
    integer q;
    rank_run  = left_rank;
    bpq_run   = bp_bpq_i;
    any_fault = 1'b0;
    for (q = 0; q < HW_N; q = q + 1) begin
      in_range[q] = end_ok[q] && q[HW_W-1:0] <= bp_pos_i;
      rank[q*CNT_W+:CNT_W] = rank_run;
      bpq[q*BPQ_IDX_W+:BPQ_IDX_W] = bpq_run;
      if (in_range[q]) rank_run = rank_run + 1'b1;
      if (in_range[q] && pd_branch[q]) bpq_run = bpq_run + 1'b1;
      if (in_range[q] && end_fault[q]) any_fault = 1'b1;
    end
  end

  wire strad_out = bp_pos_i == HW_N[HW_W-1:0] - 1'b1 && hw_start[HW_N-1] && hw_wide[HW_N-1] &&
      !f3_hwfault_i[HW_N-1] && !any_fault;

  assign stop_o = deliver && any_fault;
  assign deliver_o = deliver;
  assign drop_o = f3_valid_i && !hart_kill && (!deliver || bp_redirect_i || any_fault);
  assign drop_pc_o = deliver ? bp_npc_i : f3_pc_i;

  // Gather the slots in program order
  reg [SLOT_N-1:0] slot_v;
  reg [SLOT_N*INSN_W-1:0] slot_insn;
  reg [SLOT_N-1:0] slot_rvc;
  reg [SLOT_N*CINSN_W-1:0] slot_cinsn;
  reg [SLOT_N*PC_W-1:0] slot_pc;
  reg [SLOT_N-1:0] slot_exc;
  reg [SLOT_N-1:0] slot_taken;
  reg [SLOT_N*BPQ_IDX_W-1:0] slot_bpq;

  always @(*) begin : b_slot_v
    integer q;
    integer s;
    slot_v = {SLOT_N{1'b0}};
    slot_insn = {SLOT_N * INSN_W{1'b0}};
    slot_rvc = {SLOT_N{1'b0}};
    slot_cinsn = {SLOT_N * CINSN_W{1'b0}};
    slot_pc = {SLOT_N * PC_W{1'b0}};
    slot_exc = {SLOT_N{1'b0}};
    slot_taken = {SLOT_N{1'b0}};
    slot_bpq = {SLOT_N * BPQ_IDX_W{1'b0}};
    for (s = 0; s < SLOT_N; s = s + 1) begin
      for (q = 0; q < HW_N; q = q + 1) begin
        if (in_range[q] && rank[q*CNT_W+:CNT_W] == s[CNT_W-1:0]) begin
          slot_v[s] = 1'b1;
          slot_rvc[s] = end_rvc[q] && !end_fault[q];
          slot_cinsn[s*CINSN_W+:CINSN_W] = end_fault[q] ? {CINSN_W{1'b0}} :
              end_cinsn[q*CINSN_W+:CINSN_W];
          slot_insn[s*INSN_W+:INSN_W] = !end_fault[q] ? end_insn[q*INSN_W+:INSN_W] :
              end_late[q] ? TVAL_NEXT_HALF : {INSN_W{1'b0}};
          slot_pc[s*PC_W+:PC_W] = end_pc[q*PC_W+:PC_W];
          slot_exc[s] = end_fault[q];
          slot_taken[s] = bp_taken_i && q[HW_W-1:0] == bp_pos_i;
          slot_bpq[s*BPQ_IDX_W+:BPQ_IDX_W] = bpq[q*BPQ_IDX_W+:BPQ_IDX_W];
        end
      end
    end
  end

  // Next group in DE: the leftover first, else the first four slots
  reg [DECODE_W-1:0] de_valid_d;
  reg [HART_W-1:0] de_hart_d;
  reg [DECODE_W*INSN_W-1:0] de_insn_d;
  reg [DECODE_W-1:0] de_rvc_d;
  reg [DECODE_W*CINSN_W-1:0] de_cinsn_d;
  reg [DECODE_W*PC_W-1:0] de_pc_d;
  reg [DECODE_W-1:0] de_exc_d;
  reg [DECODE_W*CAUSE_W-1:0] de_cause_d;
  reg [DECODE_W-1:0] de_pred_taken_d;
  reg [DECODE_W*PC_W-1:0] de_pred_target_d;
  reg [DECODE_W*BPQ_IDX_W-1:0] de_bpq_d;
  reg kill_left;

  always @(*) begin : b_kill_left
    integer d;
    kill_left = 1'b0;
    for (d = 0; d < NUM_HARTS; d = d + 1) begin
      if (left_hart_q == d[HART_W-1:0] && kill_i[d]) kill_left = 1'b1;
    end
  end

  always @(*) begin : b_de_next
    integer d;
    de_hart_d = left_v_q ? left_hart_q : f3_hart_i;
    for (d = 0; d < DECODE_W; d = d + 1) begin
      if (left_v_q && left_valid_q[d]) begin
        de_valid_d[d] = !kill_left;
        de_insn_d[d*INSN_W+:INSN_W] = left_insn_q[d*INSN_W+:INSN_W];
        de_rvc_d[d] = left_rvc_q[d];
        de_cinsn_d[d*CINSN_W+:CINSN_W] = left_cinsn_q[d*CINSN_W+:CINSN_W];
        de_pc_d[d*PC_W+:PC_W] = left_pc_q[d*PC_W+:PC_W];
        de_exc_d[d] = left_exc_q[d];
        de_cause_d[d*CAUSE_W+:CAUSE_W] = left_cause_q[d*CAUSE_W+:CAUSE_W];
        de_pred_taken_d[d] = left_pred_taken_q[d];
        de_pred_target_d[d*PC_W+:PC_W] = left_pred_target_q[d*PC_W+:PC_W];
        de_bpq_d[d*BPQ_IDX_W+:BPQ_IDX_W] = left_bpq_q[d*BPQ_IDX_W+:BPQ_IDX_W];
      end else begin
        de_valid_d[d] = deliver && slot_v[d];
        de_insn_d[d*INSN_W+:INSN_W] = slot_insn[d*INSN_W+:INSN_W];
        de_rvc_d[d] = slot_rvc[d];
        de_cinsn_d[d*CINSN_W+:CINSN_W] = slot_cinsn[d*CINSN_W+:CINSN_W];
        de_pc_d[d*PC_W+:PC_W] = slot_pc[d*PC_W+:PC_W];
        de_exc_d[d] = slot_exc[d];
        de_cause_d[d*CAUSE_W+:CAUSE_W] = f3_cause_i;
        de_pred_taken_d[d] = slot_taken[d];
        de_pred_target_d[d*PC_W+:PC_W] = bp_npc_i;
        de_bpq_d[d*BPQ_IDX_W+:BPQ_IDX_W] = slot_bpq[d*BPQ_IDX_W+:BPQ_IDX_W];
      end
    end
  end

  // DE registers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      de_valid_o <= {DECODE_W{1'b0}};
      de_hart_o  <= {HART_W{1'b0}};
    end else begin
      de_valid_o <= de_valid_d;
      if (de_valid_d[0]) de_hart_o <= de_hart_d;
    end
  end

  always @(posedge clk_i) begin
    if (de_valid_d[0]) begin
      de_insn_o <= de_insn_d;
      de_rvc_o <= de_rvc_d;
      de_cinsn_o <= de_cinsn_d;
      de_pc_o <= de_pc_d;
      de_exc_o <= de_exc_d;
      de_cause_o <= de_cause_d;
      de_pred_taken_o <= de_pred_taken_d;
      de_pred_target_o <= de_pred_target_d;
      de_bpq_o <= de_bpq_d;
    end
  end

  // Straddle and leftover registers

  always @(posedge clk_i or negedge rst_ni) begin : b_straddle
    integer h;
    if (!rst_ni) begin
      strad_v_q <= {NUM_HARTS{1'b0}};
      left_v_q  <= 1'b0;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        strad_half_q[h] <= {HW_BITS{1'b0}};
        strad_pc_q[h]   <= {PC_W{1'b0}};
      end
    end else begin
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (deliver && f3_hart_i == h[HART_W-1:0]) begin
          strad_v_q[h] <= strad_out;
          strad_half_q[h] <= f3_data_i[BLOCK_BITS-1-:HW_BITS];
          strad_pc_q[h] <= blk_pc + {{(PC_W - BLOCK_OFF_W) {1'b0}}, 4'he};
        end
        if (kill_i[h]) strad_v_q[h] <= 1'b0;
      end
      left_v_q <= deliver && slot_v[DECODE_W];
    end
  end

  // Leftover payload needs no reset
  always @(posedge clk_i) begin : b_left
    integer d;
    if (deliver) begin
      left_hart_q <= f3_hart_i;
      left_valid_q <= slot_v[SLOT_N-1:DECODE_W];
      left_insn_q <= slot_insn[SLOT_N*INSN_W-1:DECODE_W*INSN_W];
      left_rvc_q <= slot_rvc[SLOT_N-1:DECODE_W];
      left_cinsn_q <= slot_cinsn[SLOT_N*CINSN_W-1:DECODE_W*CINSN_W];
      left_pc_q <= slot_pc[SLOT_N*PC_W-1:DECODE_W*PC_W];
      left_exc_q <= slot_exc[SLOT_N-1:DECODE_W];
      left_pred_taken_q <= slot_taken[SLOT_N-1:DECODE_W];
      left_bpq_q <= slot_bpq[SLOT_N*BPQ_IDX_W-1:DECODE_W*BPQ_IDX_W];
      for (d = 0; d < DECODE_W; d = d + 1) begin
        left_pred_target_q[d*PC_W+:PC_W] <= bp_npc_i;
        left_cause_q[d*CAUSE_W+:CAUSE_W] <= f3_cause_i;
      end
    end
  end

endmodule
