// Slot state of every row

module jc_rob_slots #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    row_valid_i,
    row_hart_i,
    row_kill_i,
    head_row_i,
    al_valid_i,
    al_row_i,
    al_slot_i,
    al_cmp_i,
    al_inv_i,
    al_exc_i,
    al_cause_i,
    al_tsrc_i,
    al_kind_i,
    al_fps_i,
    al_dyn_i,
    al_pwe_i,
    al_rfp_i,
    ex_valid_i,
    ex_hart_i,
    ex_rob_id_i,
    mem_valid_i,
    mem_hart_i,
    mem_rob_id_i,
    mem_exc_i,
    mem_cause_i,
    mem_inv_i,
    mem_replay_i,
    fp_valid_i,
    fp_hart_i,
    fp_rob_id_i,
    fp_exc_i,
    fp_fflags_i,
    iq_valid_i,
    iq_hart_i,
    iq_rob_id_i,
    hx_valid_i,
    hx_hart_i,
    hx_rob_id_i,
    hx_illegal_i,
    hx_inv_i,
    res_valid_i,
    res_mispredict_i,
    res_hart_i,
    res_rob_id_i,
    res_taken_i,
    cm_mask_i,
    hd_valid_o,
    hd_cmp_o,
    hd_exc_o,
    hd_replay_o,
    hd_inv_o,
    hd_kind_o,
    hd_fps_o,
    hd_dyn_o,
    hd_pwe_o,
    hd_rfp_o,
    hd_taken_o,
    hd_fflags_o,
    hd_cause_o,
    hd_tsrc_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  localparam SLOTS_N = ROB_ROWS * ROB_SLOTS;
  localparam EX_N = 4;
  localparam MEM_N = 2;
  localparam IQ_N = 3;
  localparam FP_N = 2;

  input wire clk_i;
  input wire rst_ni;

  // Rows
  input wire [ROB_ROWS-1:0] row_valid_i;
  input wire [ROB_ROWS*HART_W-1:0] row_hart_i;
  input wire [ROB_ROWS-1:0] row_kill_i;
  input wire [NUM_HARTS*ROB_ROW_W-1:0] head_row_i;

  // Allocation of one row
  input wire al_valid_i;
  input wire [ROB_ROW_W-1:0] al_row_i;
  input wire [ROB_SLOTS-1:0] al_slot_i;
  input wire [ROB_SLOTS-1:0] al_cmp_i;
  input wire [ROB_SLOTS-1:0] al_inv_i;
  input wire [ROB_SLOTS-1:0] al_exc_i;
  input wire [ROB_SLOTS*CAUSE_W-1:0] al_cause_i;
  input wire [ROB_SLOTS*TSRC_W-1:0] al_tsrc_i;
  input wire [ROB_SLOTS*ROB_KIND_W-1:0] al_kind_i;
  input wire [ROB_SLOTS-1:0] al_fps_i;
  input wire [ROB_SLOTS-1:0] al_dyn_i;
  input wire [ROB_SLOTS-1:0] al_pwe_i;
  input wire [ROB_SLOTS-1:0] al_rfp_i;

  // Completions
  input wire [EX_N-1:0] ex_valid_i;
  input wire [EX_N*HART_W-1:0] ex_hart_i;
  input wire [EX_N*ROB_ID_W-1:0] ex_rob_id_i;
  input wire [MEM_N-1:0] mem_valid_i;
  input wire [MEM_N*HART_W-1:0] mem_hart_i;
  input wire [MEM_N*ROB_ID_W-1:0] mem_rob_id_i;
  input wire [MEM_N-1:0] mem_exc_i;
  input wire [MEM_N*CAUSE_W-1:0] mem_cause_i;
  input wire [MEM_N-1:0] mem_inv_i;
  input wire [MEM_N-1:0] mem_replay_i;
  input wire [FP_N-1:0] fp_valid_i;
  input wire [FP_N*HART_W-1:0] fp_hart_i;
  input wire [FP_N*ROB_ID_W-1:0] fp_rob_id_i;
  input wire [FP_N-1:0] fp_exc_i;
  input wire [FP_N*FFLAGS_W-1:0] fp_fflags_i;
  input wire [IQ_N-1:0] iq_valid_i;
  input wire [IQ_N*HART_W-1:0] iq_hart_i;
  input wire [IQ_N*ROB_ID_W-1:0] iq_rob_id_i;
  input wire hx_valid_i;
  input wire [HART_W-1:0] hx_hart_i;
  input wire [ROB_ID_W-1:0] hx_rob_id_i;
  input wire hx_illegal_i;
  input wire hx_inv_i;

  // Branch resolution
  input wire res_valid_i;
  input wire res_mispredict_i;
  input wire [HART_W-1:0] res_hart_i;
  input wire [ROB_ID_W-1:0] res_rob_id_i;
  input wire res_taken_i;

  // Slots leaving the head rows
  input wire [NUM_HARTS*ROB_SLOTS-1:0] cm_mask_i;

  // Head rows
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_valid_o;
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_cmp_o;
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_exc_o;
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_replay_o;
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_inv_o;
  output reg [NUM_HARTS*ROB_SLOTS*ROB_KIND_W-1:0] hd_kind_o;
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_fps_o;
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_dyn_o;
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_pwe_o;
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_rfp_o;
  output reg [NUM_HARTS*ROB_SLOTS-1:0] hd_taken_o;
  output reg [NUM_HARTS*ROB_SLOTS*FFLAGS_W-1:0] hd_fflags_o;
  output reg [NUM_HARTS*ROB_SLOTS*CAUSE_W-1:0] hd_cause_o;
  output reg [NUM_HARTS*ROB_SLOTS*TSRC_W-1:0] hd_tsrc_o;

  reg [SLOTS_N-1:0] valid_q;
  reg [SLOTS_N-1:0] cmp_q;
  reg [SLOTS_N-1:0] exc_q;
  reg [SLOTS_N-1:0] replay_q;
  reg [SLOTS_N-1:0] inv_q;
  reg [SLOTS_N-1:0] fps_q;
  reg [SLOTS_N-1:0] dyn_q;
  reg [SLOTS_N-1:0] pwe_q;
  reg [SLOTS_N-1:0] rfp_q;
  reg [SLOTS_N-1:0] taken_q;
  reg [ROB_SLOTS*ROB_KIND_W-1:0] kind_q[0:ROB_ROWS-1];
  reg [FFLAGS_W-1:0] fflags_q[0:SLOTS_N-1];
  reg [CAUSE_W-1:0] cause_q[0:SLOTS_N-1];
  reg [TSRC_W-1:0] tsrc_q[0:SLOTS_N-1];

  localparam [SLOTS_N-1:0] ONE = 1;
  localparam [ROB_SLOTS-1:0] ROW_ONES = {ROB_SLOTS{1'b1}};

  // Keep a completion only if its row is live and held by its hart
  function live;
    input [ROB_ROWS-1:0] valid;
    input [ROB_ROWS*HART_W-1:0] hart;
    input [ROB_ROW_W-1:0] row;
    input [HART_W-1:0] who;
    begin
      live = valid[row] && (hart[row*HART_W+:HART_W] == who);
    end
  endfunction

  // One-hot slot of a ROB ID
  function [SLOTS_N-1:0] hit;
    input enable;
    input [ROB_ID_W-1:0] rob_id;
    begin
      hit = enable ? (ONE << rob_id) : {SLOTS_N{1'b0}};
    end
  endfunction

  // Slots of one row
  function [SLOTS_N-1:0] row_bits;
    input [ROB_SLOTS-1:0] bits;
    input [ROB_ROW_W-1:0] row;
    begin
      row_bits = {{(SLOTS_N - ROB_SLOTS) {1'b0}}, bits} << {row, {ROB_SLOT_W{1'b0}}};
    end
  endfunction

  // Completion hits per source
  wire [ROB_ROW_W-1:0] ex0_row = ex_rob_id_i[0*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
  wire [ROB_ROW_W-1:0] ex1_row = ex_rob_id_i[1*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
  wire [ROB_ROW_W-1:0] ex2_row = ex_rob_id_i[2*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
  wire [ROB_ROW_W-1:0] ex3_row = ex_rob_id_i[3*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
  wire [ROB_ROW_W-1:0] mem0_row = mem_rob_id_i[0*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
  wire [ROB_ROW_W-1:0] mem1_row = mem_rob_id_i[1*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
  wire [ROB_ROW_W-1:0] iq0_row = iq_rob_id_i[0*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
  wire [ROB_ROW_W-1:0] iq1_row = iq_rob_id_i[1*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
  wire [ROB_ROW_W-1:0] iq2_row = iq_rob_id_i[2*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
  wire [ROB_ROW_W-1:0] res_row = res_rob_id_i[ROB_ID_W-1:ROB_SLOT_W];

  wire ex0_go = ex_valid_i[0] && live(
      row_valid_i, row_hart_i, ex0_row, ex_hart_i[0*HART_W+:HART_W]
  );
  wire ex1_go = ex_valid_i[1] && live(
      row_valid_i, row_hart_i, ex1_row, ex_hart_i[1*HART_W+:HART_W]
  );
  wire ex2_go = ex_valid_i[2] && live(
      row_valid_i, row_hart_i, ex2_row, ex_hart_i[2*HART_W+:HART_W]
  );
  wire ex3_go = ex_valid_i[3] && live(
      row_valid_i, row_hart_i, ex3_row, ex_hart_i[3*HART_W+:HART_W]
  );
  wire mem0_go = mem_valid_i[0] && live(
      row_valid_i, row_hart_i, mem0_row, mem_hart_i[0*HART_W+:HART_W]
  );
  wire mem1_go = mem_valid_i[1] && live(
      row_valid_i, row_hart_i, mem1_row, mem_hart_i[1*HART_W+:HART_W]
  );
  wire fp0_go = fp_valid_i[0] && live(
      row_valid_i,
      row_hart_i,
      fp_rob_id_i[0*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W],
      fp_hart_i[0*HART_W+:HART_W]
  );
  wire fp1_go = fp_valid_i[1] && live(
      row_valid_i,
      row_hart_i,
      fp_rob_id_i[1*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W],
      fp_hart_i[1*HART_W+:HART_W]
  );
  wire [ROB_ID_W-1:0] fp0_id = fp_rob_id_i[0*ROB_ID_W+:ROB_ID_W];
  wire [ROB_ID_W-1:0] fp1_id = fp_rob_id_i[1*ROB_ID_W+:ROB_ID_W];
  wire iq0_go = iq_valid_i[0] && live(
      row_valid_i, row_hart_i, iq0_row, iq_hart_i[0*HART_W+:HART_W]
  );
  wire iq1_go = iq_valid_i[1] && live(
      row_valid_i, row_hart_i, iq1_row, iq_hart_i[1*HART_W+:HART_W]
  );
  wire iq2_go = iq_valid_i[2] && live(
      row_valid_i, row_hart_i, iq2_row, iq_hart_i[2*HART_W+:HART_W]
  );
  wire hx_go = hx_valid_i && live(
      row_valid_i, row_hart_i, hx_rob_id_i[ROB_ID_W-1:ROB_SLOT_W], hx_hart_i
  );
  wire res_go = res_valid_i && live(row_valid_i, row_hart_i, res_row, res_hart_i);

  wire [SLOTS_N-1:0] ex_hit = hit(
      ex0_go, ex_rob_id_i[0*ROB_ID_W+:ROB_ID_W]
  ) | hit(
      ex1_go, ex_rob_id_i[1*ROB_ID_W+:ROB_ID_W]
  ) | hit(
      ex2_go, ex_rob_id_i[2*ROB_ID_W+:ROB_ID_W]
  ) | hit(
      ex3_go, ex_rob_id_i[3*ROB_ID_W+:ROB_ID_W]
  );
  wire [SLOTS_N-1:0] mem0_hit = hit(mem0_go, mem_rob_id_i[0*ROB_ID_W+:ROB_ID_W]);
  wire [SLOTS_N-1:0] mem1_hit = hit(mem1_go, mem_rob_id_i[1*ROB_ID_W+:ROB_ID_W]);
  wire [SLOTS_N-1:0] fp0_hit = hit(fp0_go, fp0_id);
  wire [SLOTS_N-1:0] fp1_hit = hit(fp1_go, fp1_id);
  wire [SLOTS_N-1:0] iq_hit = hit(
      iq0_go, iq_rob_id_i[0*ROB_ID_W+:ROB_ID_W]
  ) | hit(
      iq1_go, iq_rob_id_i[1*ROB_ID_W+:ROB_ID_W]
  ) | hit(
      iq2_go, iq_rob_id_i[2*ROB_ID_W+:ROB_ID_W]
  );
  wire [SLOTS_N-1:0] hx_hit = hit(hx_go, hx_rob_id_i);
  wire [SLOTS_N-1:0] res_hit = hit(res_go, res_rob_id_i);

  // Slots allocated, and slots that leave by commit, truncation or flush
  wire [SLOTS_N-1:0] alloc_hit = al_valid_i ? row_bits(ROW_ONES, al_row_i) : {SLOTS_N{1'b0}};
  wire [ROB_SLOTS-1:0] trunc_slots = ~({ROB_SLOTS{1'b1}} >> (ROB_SLOTS - 1 - res_rob_id_i[ROB_SLOT_W-1:0]));
  reg [SLOTS_N-1:0] leave;
  integer r;
  integer h;
  always @* begin
    for (r = 0; r < ROB_ROWS; r = r + 1) begin
      leave[r*ROB_SLOTS+:ROB_SLOTS] = {ROB_SLOTS{row_kill_i[r]}};
    end
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      leave = leave |
          row_bits(cm_mask_i[h*ROB_SLOTS+:ROB_SLOTS], head_row_i[h*ROB_ROW_W+:ROB_ROW_W]);
    end
    if (res_go && res_mispredict_i) begin
      leave = leave | row_bits(trunc_slots, res_row);
    end
  end

  // First slot of the allocated row
  wire [ROB_ID_W-1:0] al_base = {al_row_i, {ROB_SLOT_W{1'b0}}};

  // Completion effects
  wire [SLOTS_N-1:0] cmp_set = ex_hit | mem0_hit | mem1_hit | fp0_hit | fp1_hit | iq_hit | hx_hit;
  wire [SLOTS_N-1:0] inv_set = (mem0_hit & {SLOTS_N{mem_inv_i[0]}}) |
      (mem1_hit & {SLOTS_N{mem_inv_i[1]}}) | iq_hit | (hx_hit & {SLOTS_N{hx_inv_i}});
  wire [SLOTS_N-1:0] replay_set = (mem0_hit & {SLOTS_N{mem_replay_i[0]}}) |
      (mem1_hit & {SLOTS_N{mem_replay_i[1]}});
  wire [SLOTS_N-1:0] exc_set = (mem0_hit & {SLOTS_N{mem_exc_i[0]}}) |
      (mem1_hit & {SLOTS_N{mem_exc_i[1]}}) | (fp0_hit & {SLOTS_N{fp_exc_i[0]}}) |
      (fp1_hit & {SLOTS_N{fp_exc_i[1]}}) |
      (hx_hit & {SLOTS_N{hx_illegal_i}});

  // Single-bit state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {SLOTS_N{1'b0}};
      cmp_q <= {SLOTS_N{1'b0}};
      inv_q <= {SLOTS_N{1'b0}};
      exc_q <= {SLOTS_N{1'b0}};
      fps_q <= {SLOTS_N{1'b0}};
      dyn_q <= {SLOTS_N{1'b0}};
      pwe_q <= {SLOTS_N{1'b0}};
      rfp_q <= {SLOTS_N{1'b0}};
      replay_q <= {SLOTS_N{1'b0}};
      taken_q <= {SLOTS_N{1'b0}};
    end else begin
      valid_q <= valid_q & ~leave;
      cmp_q <= cmp_q | cmp_set;
      inv_q <= inv_q | inv_set;
      exc_q <= exc_q | exc_set;
      replay_q <= replay_q | replay_set;
      taken_q <= (taken_q & ~res_hit) | (res_hit & {SLOTS_N{res_taken_i}});

      // The allocated row starts afresh
      if (al_valid_i) begin
        valid_q[al_base+:ROB_SLOTS] <= al_slot_i;
        cmp_q[al_base+:ROB_SLOTS] <= al_cmp_i;
        inv_q[al_base+:ROB_SLOTS] <= al_inv_i;
        exc_q[al_base+:ROB_SLOTS] <= al_exc_i;
        fps_q[al_base+:ROB_SLOTS] <= al_fps_i;
        dyn_q[al_base+:ROB_SLOTS] <= al_dyn_i;
        pwe_q[al_base+:ROB_SLOTS] <= al_pwe_i;
        rfp_q[al_base+:ROB_SLOTS] <= al_rfp_i;
        replay_q[al_base+:ROB_SLOTS] <= {ROB_SLOTS{1'b0}};
        taken_q[al_base+:ROB_SLOTS] <= {ROB_SLOTS{1'b0}};
      end
    end
  end

  // Kinds, written once a row
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (r = 0; r < ROB_ROWS; r = r + 1) begin
        kind_q[r] <= {ROB_SLOTS * ROB_KIND_W{1'b0}};
      end
    end else if (al_valid_i) begin
      kind_q[al_row_i] <= al_kind_i;
    end
  end

  // Exception details and FP flags, by slot
  integer s;
  always @(posedge clk_i) begin
    if (al_valid_i) begin
      for (s = 0; s < ROB_SLOTS; s = s + 1) begin
        cause_q[al_base+s[ROB_ID_W-1:0]]  <= al_cause_i[s*CAUSE_W+:CAUSE_W];
        tsrc_q[al_base+s[ROB_ID_W-1:0]]   <= al_tsrc_i[s*TSRC_W+:TSRC_W];
        fflags_q[al_base+s[ROB_ID_W-1:0]] <= {FFLAGS_W{1'b0}};
      end
    end
    if (mem0_go && mem_exc_i[0] && !alloc_hit[mem_rob_id_i[0*ROB_ID_W+:ROB_ID_W]]) begin
      cause_q[mem_rob_id_i[0*ROB_ID_W+:ROB_ID_W]] <= mem_cause_i[0*CAUSE_W+:CAUSE_W];
      tsrc_q[mem_rob_id_i[0*ROB_ID_W+:ROB_ID_W]]  <= TSRC_MEM;
    end
    if (mem1_go && mem_exc_i[1] && !alloc_hit[mem_rob_id_i[1*ROB_ID_W+:ROB_ID_W]]) begin
      cause_q[mem_rob_id_i[1*ROB_ID_W+:ROB_ID_W]] <= mem_cause_i[1*CAUSE_W+:CAUSE_W];
      tsrc_q[mem_rob_id_i[1*ROB_ID_W+:ROB_ID_W]]  <= TSRC_MEM;
    end
    if (fp0_go && !alloc_hit[fp0_id]) begin
      fflags_q[fp0_id] <= fp_fflags_i[0*FFLAGS_W+:FFLAGS_W];
      if (fp_exc_i[0]) begin
        cause_q[fp0_id] <= CAUSE_ILLEGAL;
        tsrc_q[fp0_id] <= TSRC_INSN;
      end
    end
    if (fp1_go && !alloc_hit[fp1_id]) begin
      fflags_q[fp1_id] <= fp_fflags_i[1*FFLAGS_W+:FFLAGS_W];
      if (fp_exc_i[1]) begin
        cause_q[fp1_id] <= CAUSE_ILLEGAL;
        tsrc_q[fp1_id] <= TSRC_INSN;
      end
    end
    if (hx_go && hx_illegal_i && !alloc_hit[hx_rob_id_i]) begin
      cause_q[hx_rob_id_i] <= CAUSE_ILLEGAL;
      tsrc_q[hx_rob_id_i]  <= TSRC_INSN;
    end
  end

  // Head row of each hart
  reg [ROB_ROW_W-1:0] row;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      row = head_row_i[h*ROB_ROW_W+:ROB_ROW_W];
      hd_valid_o[h*ROB_SLOTS+:ROB_SLOTS] = valid_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_cmp_o[h*ROB_SLOTS+:ROB_SLOTS] = cmp_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_exc_o[h*ROB_SLOTS+:ROB_SLOTS] = exc_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_replay_o[h*ROB_SLOTS+:ROB_SLOTS] = replay_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_inv_o[h*ROB_SLOTS+:ROB_SLOTS] = inv_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_fps_o[h*ROB_SLOTS+:ROB_SLOTS] = fps_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_dyn_o[h*ROB_SLOTS+:ROB_SLOTS] = dyn_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_pwe_o[h*ROB_SLOTS+:ROB_SLOTS] = pwe_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_rfp_o[h*ROB_SLOTS+:ROB_SLOTS] = rfp_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_taken_o[h*ROB_SLOTS+:ROB_SLOTS] = taken_q[row*ROB_SLOTS+:ROB_SLOTS];
      hd_kind_o[h*ROB_SLOTS*ROB_KIND_W+:ROB_SLOTS*ROB_KIND_W] = kind_q[row];
      for (s = 0; s < ROB_SLOTS; s = s + 1) begin
        hd_fflags_o[(h*ROB_SLOTS+s)*FFLAGS_W+:FFLAGS_W] = fflags_q[{row, s[ROB_SLOT_W-1:0]}];
        hd_cause_o[(h*ROB_SLOTS+s)*CAUSE_W+:CAUSE_W] = cause_q[{row, s[ROB_SLOT_W-1:0]}];
        hd_tsrc_o[(h*ROB_SLOTS+s)*TSRC_W+:TSRC_W] = tsrc_q[{row, s[ROB_SLOT_W-1:0]}];
      end
    end
  end

endmodule
