// F0 hart choice and next fetch address

module jc_fe_f0 #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    boot_pc_i,
    iq_count_i,
    be_icount_i,
    ra_active_i,
    ra_fetch_stop_i,
    wfi_stop_i,
    smt_ra_yield_i,
    redir_valid_i,
    redir_pc_i,
    hold_i,
    kill_i,
    stop_set_i,
    busy_i,
    itlb_wait_i,
    fill_busy_i,
    hint_valid_i,
    hint_hart_i,
    hint_vpage_i,
    hint_flip_i,
    tb_valid_i,
    tb_taken_i,
    tb_hart_i,
    tb_block_i,
    f1_valid_o,
    f1_hart_o,
    f1_pc_o,
    f1_set_o
);

  `include "jc_params.vh"
  `include "jc_fe_defs.vh"

  localparam VPAGE_BITS = PC_W - PAGE_OFF_W;
  localparam SUM_W = ICOUNT_W + 1;

  input wire clk_i;
  input wire rst_ni;

  // Configuration and policy inputs
  input wire [NUM_HARTS*PC_W-1:0] boot_pc_i;
  input wire [NUM_HARTS*IQ_COUNT_W-1:0] iq_count_i;
  input wire [NUM_HARTS*ICOUNT_W-1:0] be_icount_i;
  input wire [NUM_HARTS-1:0] ra_active_i;
  input wire [NUM_HARTS-1:0] ra_fetch_stop_i;
  input wire [NUM_HARTS-1:0] wfi_stop_i;
  input wire [YIELD_W-1:0] smt_ra_yield_i;

  // Redirects of this cycle, by hart
  input wire [NUM_HARTS-1:0] redir_valid_i;
  input wire [NUM_HARTS*PC_W-1:0] redir_pc_i;
  input wire [NUM_HARTS-1:0] hold_i;
  input wire [NUM_HARTS-1:0] kill_i;
  input wire [NUM_HARTS-1:0] stop_set_i;

  // Waiting harts and the fill port
  input wire [NUM_HARTS-1:0] busy_i;
  input wire [NUM_HARTS-1:0] itlb_wait_i;
  input wire fill_busy_i;

  // Index bit 12 of the last translation
  input wire hint_valid_i;
  input wire [HART_W-1:0] hint_hart_i;
  input wire [VPAGE_BITS-1:0] hint_vpage_i;
  input wire hint_flip_i;

  // F2 outcome of a block, for the taken-block handoff
  input wire tb_valid_i;
  input wire tb_taken_i;
  input wire [HART_W-1:0] tb_hart_i;
  input wire [BLOCK_PC_W-1:0] tb_block_i;

  // F1 request
  output reg f1_valid_o;
  output reg [HART_W-1:0] f1_hart_o;
  output reg [PC_W-1:0] f1_pc_o;
  output reg [L1I_SET_W-1:0] f1_set_o;

  reg [PC_W-1:0] pc_q[0:NUM_HARTS-1];
  reg [NUM_HARTS-1:0] boot_q;
  reg [NUM_HARTS-1:0] stop_q;
  reg [VPAGE_BITS-1:0] hint_vpage_q[0:NUM_HARTS-1];
  reg [NUM_HARTS-1:0] hint_flip_q;
  reg [YIELD_W-1:0] yield_q;
  reg turn_q;

  // Address of each hart this cycle
  reg [PC_W-1:0] pc_sel[0:NUM_HARTS-1];
  reg [NUM_HARTS-1:0] elig;

  always @(*) begin : b_pc_sel
    integer h;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      pc_sel[h] = redir_valid_i[h] ? redir_pc_i[h*PC_W+:PC_W] :
          boot_q[h] ? boot_pc_i[h*PC_W+:PC_W] : pc_q[h];
      elig[h] = !busy_i[h] && !itlb_wait_i[h] && !stop_q[h] && !ra_fetch_stop_i[h] && !wfi_stop_i[h] &&
          iq_count_i[h*IQ_COUNT_W+:IQ_COUNT_W] <= FETCH_IQ_LIMIT && !fill_busy_i;
    end
  end

  // Pick a hart by the taken block, the runahead yield and ICOUNT
  wire yield_now = yield_q != {YIELD_W{1'b0}};
  reg pick_valid;
  reg [HART_W-1:0] pick;

  generate
    if (NUM_HARTS == 1) begin : g_one
      always @(*) begin
        pick_valid = elig[0];
        pick = {HART_W{1'b0}};
      end

      wire unused_policy = ^{be_icount_i, ra_active_i, turn_q, yield_now, tb_valid_i, tb_taken_i, tb_hart_i,
          tb_block_i};
    end else begin : g_two
      // Taken block of each hart: the last block in which F2 found a predicted-taken branch
      reg [BLOCK_PC_W-1:0] taken_block_q[0:NUM_HARTS-1];
      reg [NUM_HARTS-1:0] taken_valid_q;
      reg [NUM_HARTS-1:0] f1_taken;

      always @(posedge clk_i or negedge rst_ni) begin : b_taken_valid
        integer h;
        if (!rst_ni) begin
          taken_valid_q <= {NUM_HARTS{1'b0}};
        end else begin
          for (h = 0; h < NUM_HARTS; h = h + 1) begin
            if (tb_valid_i && tb_hart_i == h[HART_W-1:0]) begin
              if (tb_taken_i) begin
                taken_valid_q[h] <= 1'b1;
              end else if (tb_block_i == taken_block_q[h]) begin
                taken_valid_q[h] <= 1'b0;
              end
            end
          end
        end
      end

      always @(posedge clk_i) begin : b_taken_block
        integer h;
        for (h = 0; h < NUM_HARTS; h = h + 1) begin
          if (tb_valid_i && tb_taken_i && tb_hart_i == h[HART_W-1:0]) begin
            taken_block_q[h] <= tb_block_i;
          end
        end
      end

      // A hart whose taken block is in F1 would fetch what F2 squashes in the next cycle
      always @(*) begin : b_f1_taken
        integer h;
        for (h = 0; h < NUM_HARTS; h = h + 1) begin
          f1_taken[h] = f1_valid_o && f1_hart_o == h[HART_W-1:0] && taken_valid_q[h] &&
              f1_pc_o[PC_W-1:BLOCK_OFF_W] == taken_block_q[h];
        end
      end

      wire [SUM_W-1:0] count0 = {2'b00, iq_count_i[IQ_COUNT_W-1:0]} + {1'b0, be_icount_i[ICOUNT_W-1:0]};
      wire [SUM_W-1:0] count1 = {2'b00, iq_count_i[2*IQ_COUNT_W-1:IQ_COUNT_W]} +
          {1'b0, be_icount_i[2*ICOUNT_W-1:ICOUNT_W]};
      wire yield0 = yield_now && ra_active_i[0] && !ra_active_i[1];
      wire yield1 = yield_now && ra_active_i[1] && !ra_active_i[0];
      wire fewer1 = count1 < count0 || (count1 == count0 && turn_q);

      // Apply the taken block and then the runahead yield as enables from flops, so that the
      // late ICOUNT compare passes only the last select
      wire taken_may0 = elig[0] && !(f1_taken[0] && elig[1]);
      wire taken_may1 = elig[1] && !(f1_taken[1] && elig[0]);
      wire may0 = taken_may0 && !(yield0 && taken_may1);
      wire may1 = taken_may1 && !(yield1 && taken_may0);

      always @(*) begin
        pick_valid = |elig;
        pick = may1 && (!may0 || fewer1);
      end
    end
  endgenerate

  // Address and hint of the chosen hart
  reg pick_hold;
  reg [PC_W-1:0] go_pc;
  reg [VPAGE_BITS-1:0] pick_vpage;
  reg pick_flip;

  always @(*) begin : b_pick_hold
    integer h;
    pick_hold = 1'b0;
    go_pc = {PC_W{1'b0}};
    pick_vpage = {VPAGE_BITS{1'b0}};
    pick_flip = 1'b0;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (pick == h[HART_W-1:0]) begin
        pick_hold = hold_i[h];
        go_pc = pc_sel[h];
        pick_vpage = hint_vpage_q[h];
        pick_flip = hint_flip_q[h];
      end
    end
  end

  wire go = pick_valid && !pick_hold;
  wire [PC_W-1:0] next_block = {go_pc[PC_W-1:BLOCK_OFF_W] + 1'b1, {BLOCK_OFF_W{1'b0}}};
  wire hint_hit = pick_vpage == go_pc[PC_W-1:PAGE_OFF_W];
  wire set_top = go_pc[PAGE_OFF_W] ^ (hint_hit && pick_flip);
  wire [YIELD_W-1:0] yield_next = yield_q + 1'b1;

  always @(posedge clk_i or negedge rst_ni) begin : b_state
    integer h;
    if (!rst_ni) begin
      f1_valid_o <= 1'b0;
      f1_hart_o <= {HART_W{1'b0}};
      f1_pc_o <= {PC_W{1'b0}};
      f1_set_o <= {L1I_SET_W{1'b0}};
      boot_q <= {NUM_HARTS{1'b1}};
      stop_q <= {NUM_HARTS{1'b0}};
      hint_flip_q <= {NUM_HARTS{1'b0}};
      yield_q <= {YIELD_W{1'b0}};
      turn_q <= 1'b0;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        pc_q[h] <= {PC_W{1'b0}};
        hint_vpage_q[h] <= {VPAGE_BITS{1'b0}};
      end
    end else begin
      f1_valid_o <= go;
      if (go) begin
        f1_hart_o <= pick;
        f1_pc_o <= go_pc;
        f1_set_o <= {set_top, go_pc[PAGE_OFF_W-1:LINE_OFF_W]};
        turn_q <= !pick[0];
      end
      boot_q  <= {NUM_HARTS{1'b0}};
      yield_q <= (yield_next >= smt_ra_yield_i) ? {YIELD_W{1'b0}} : yield_next;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        pc_q[h] <= (go && pick == h[HART_W-1:0]) ? next_block : pc_sel[h];
        if (stop_set_i[h]) stop_q[h] <= 1'b1;
        if (kill_i[h]) stop_q[h] <= 1'b0;
        if (hint_valid_i && hint_hart_i == h[HART_W-1:0]) begin
          hint_vpage_q[h] <= hint_vpage_i;
          hint_flip_q[h]  <= hint_flip_i;
        end
      end
    end
  end

endmodule
