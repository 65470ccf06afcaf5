// Replay picks and injection

module jc_lsu_rpl #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    lq_rp_cand_i,
    sq_rp_cand_i,
    lq_kill_i,
    sq_kill_i,
    lq_v_i,
    lq_hart_i,
    lq_rob_i,
    lq_mask_i,
    lq_va_i,
    sq_v_i,
    sq_hart_i,
    sq_rob_i,
    sq_mask_i,
    sq_va_i,
    lq_rp_take_o,
    sq_rp_take_o,
    slot_req_o,
    in_valid_o,
    in_kind_o,
    in_hart_o,
    in_rob_o,
    in_mask_o,
    in_va_o,
    in_lq_o,
    in_sq_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam P = LSU_PIPES;

  input wire clk_i;
  input wire rst_ni;

  // Entries ready to replay, and the entries that leave in this cycle by a kill or commit
  input wire [LQ_N-1:0] lq_rp_cand_i;
  input wire [SQ_N-1:0] sq_rp_cand_i;
  input wire [LQ_N-1:0] lq_kill_i;
  input wire [SQ_N-1:0] sq_kill_i;

  // Entry fields for the injection
  input wire [LQ_N-1:0] lq_v_i;
  input wire [LQ_N*HART_W-1:0] lq_hart_i;
  input wire [LQ_N*ROB_ID_W-1:0] lq_rob_i;
  input wire [LQ_N*BR_MASK_W-1:0] lq_mask_i;
  input wire [LQ_N*XLEN-1:0] lq_va_i;
  input wire [SQ_N-1:0] sq_v_i;
  input wire [SQ_N*HART_W-1:0] sq_hart_i;
  input wire [SQ_N*ROB_ID_W-1:0] sq_rob_i;
  input wire [SQ_N*BR_MASK_W-1:0] sq_mask_i;
  input wire [SQ_N*XLEN-1:0] sq_va_i;

  // Picks, slot requests to jc_iq, registered, and the operation injected into EX
  output reg [LQ_N-1:0] lq_rp_take_o;
  output reg [SQ_N-1:0] sq_rp_take_o;
  output reg [P-1:0] slot_req_o;
  output reg [P-1:0] in_valid_o;
  output reg [P*LSU_KIND_W-1:0] in_kind_o;
  output reg [P*HART_W-1:0] in_hart_o;
  output reg [P*ROB_ID_W-1:0] in_rob_o;
  output reg [P*BR_MASK_W-1:0] in_mask_o;
  output reg [P*XLEN-1:0] in_va_o;
  output wire [P*LQ_IDX_W-1:0] in_lq_o;
  output wire [SQ_IDX_W-1:0] in_sq_o;

  // Reads by a store index see 32 entries; the eight past the SQ read as zero
  wire [32*(1)-1:0] sq_v_pad = {{(8 * (1)) {1'b0}}, sq_v_i};
  wire [32*(1)-1:0] sq_kill_pad = {{(8 * (1)) {1'b0}}, sq_kill_i};
  wire [32*(HART_W)-1:0] sq_hart_pad = {{(8 * (HART_W)) {1'b0}}, sq_hart_i};
  wire [32*(ROB_ID_W)-1:0] sq_rob_pad = {{(8 * (ROB_ID_W)) {1'b0}}, sq_rob_i};
  wire [32*(BR_MASK_W)-1:0] sq_mask_pad = {{(8 * (BR_MASK_W)) {1'b0}}, sq_mask_i};
  wire [32*(XLEN)-1:0] sq_va_pad = {{(8 * (XLEN)) {1'b0}}, sq_va_i};

  integer e;

  // Rotating picks. Pipe 0 takes the first LQ candidate at or after the LQ pointer and pipe 1
  // the last one before it, or the first store address at or after the SQ pointer. Each pointer
  // moves past its pick, so an entry that stays ready is picked within one turn of its queue.
  reg [LQ_IDX_W-1:0] lq_ptr_q;
  reg [SQ_IDX_W-1:0] sq_ptr_q;

  reg a_found;
  reg b_found;
  reg s_found;
  reg [LQ_IDX_W-1:0] a_idx;
  reg [LQ_IDX_W-1:0] b_idx;
  reg [SQ_IDX_W-1:0] s_idx;
  reg a_up_found;
  reg b_low_found;
  reg s_up_found;
  reg [LQ_IDX_W-1:0] a_up_idx;
  reg [LQ_IDX_W-1:0] a_any_idx;
  reg [LQ_IDX_W-1:0] b_low_idx;
  reg [LQ_IDX_W-1:0] b_any_idx;
  reg [SQ_IDX_W-1:0] s_up_idx;
  reg [SQ_IDX_W-1:0] s_any_idx;
  always @* begin
    // Search the part at or after each pointer and the whole queue side by side
    a_found = 1'b0;
    a_up_found = 1'b0;
    a_up_idx = {LQ_IDX_W{1'b0}};
    a_any_idx = {LQ_IDX_W{1'b0}};
    for (e = LQ_N - 1; e >= 0; e = e - 1) begin
      if (lq_rp_cand_i[e]) begin
        a_found   = 1'b1;
        a_any_idx = e[LQ_IDX_W-1:0];
        if (e[LQ_IDX_W-1:0] >= lq_ptr_q) begin
          a_up_found = 1'b1;
          a_up_idx   = e[LQ_IDX_W-1:0];
        end
      end
    end
    a_idx = a_up_found ? a_up_idx : a_any_idx;

    b_low_found = 1'b0;
    b_low_idx = {LQ_IDX_W{1'b0}};
    b_any_idx = {LQ_IDX_W{1'b0}};
    for (e = 0; e < LQ_N; e = e + 1) begin
      if (lq_rp_cand_i[e]) begin
        b_any_idx = e[LQ_IDX_W-1:0];
        if (e[LQ_IDX_W-1:0] < lq_ptr_q) begin
          b_low_found = 1'b1;
          b_low_idx   = e[LQ_IDX_W-1:0];
        end
      end
    end
    b_idx   = b_low_found ? b_low_idx : b_any_idx;
    // The first and the last candidate differ whenever there are two
    b_found = a_found && (b_idx != a_idx);

    s_found = 1'b0;
    s_up_found = 1'b0;
    s_up_idx = {SQ_IDX_W{1'b0}};
    s_any_idx = {SQ_IDX_W{1'b0}};
    for (e = SQ_N - 1; e >= 0; e = e - 1) begin
      if (sq_rp_cand_i[e]) begin
        s_found   = 1'b1;
        s_any_idx = e[SQ_IDX_W-1:0];
        if (e[SQ_IDX_W-1:0] >= sq_ptr_q) begin
          s_up_found = 1'b1;
          s_up_idx   = e[SQ_IDX_W-1:0];
        end
      end
    end
    s_idx = s_up_found ? s_up_idx : s_any_idx;

    lq_rp_take_o = {LQ_N{1'b0}};
    sq_rp_take_o = {SQ_N{1'b0}};
    if (a_found) begin
      lq_rp_take_o[a_idx] = 1'b1;
    end
    if (s_found) begin
      sq_rp_take_o[s_idx] = 1'b1;
    end else if (b_found) begin
      lq_rp_take_o[b_idx] = 1'b1;
    end
  end

  // Move each pointer past its pick
  localparam [SQ_IDX_W-1:0] SQ_LAST = SQ_N - 1;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_ptr_q <= {LQ_IDX_W{1'b0}};
      sq_ptr_q <= {SQ_IDX_W{1'b0}};
    end else begin
      if (a_found) begin
        lq_ptr_q <= a_idx + {{(LQ_IDX_W - 1) {1'b0}}, 1'b1};
      end
      if (s_found) begin
        sq_ptr_q <= (s_idx == SQ_LAST) ? {SQ_IDX_W{1'b0}} : (s_idx + {{(SQ_IDX_W - 1) {1'b0}}, 1'b1});
      end
    end
  end

  // Drop a pick whose entry leaves in the pick cycle, or it could be reused before EX
  wire a_go = a_found && !lq_kill_i[a_idx];
  wire p1_go = s_found ? !sq_kill_pad[s_idx] : (b_found && !lq_kill_i[b_idx]);

  // A replay picked in cycle c asks jc_iq in c+1 to leave the pipe's EX free in c+3
  reg [P-1:0] s1_v_q;
  reg [P-1:0] s1_sta_q;
  reg [P*LQ_IDX_W-1:0] s1_lq_q;
  reg [SQ_IDX_W-1:0] s1_sq_q;
  reg [P-1:0] s2_v_q;
  reg [P-1:0] s2_sta_q;
  reg [P*LQ_IDX_W-1:0] s2_lq_q;
  reg [SQ_IDX_W-1:0] s2_sq_q;
  reg [P-1:0] s3_v_q;
  reg [P-1:0] s3_sta_q;
  reg [P*LQ_IDX_W-1:0] s3_lq_q;
  reg [SQ_IDX_W-1:0] s3_sq_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_v_q <= {P{1'b0}};
      s2_v_q <= {P{1'b0}};
      s3_v_q <= {P{1'b0}};
      slot_req_o <= {P{1'b0}};
    end else begin
      s1_v_q <= {p1_go, a_go};
      s2_v_q <= s1_v_q;
      s3_v_q <= s2_v_q;
      slot_req_o <= {p1_go, a_go};
    end
  end

  always @(posedge clk_i) begin
    s1_sta_q <= {s_found, 1'b0};
    s1_lq_q  <= {b_idx, a_idx};
    s1_sq_q  <= s_idx;
    s2_sta_q <= s1_sta_q;
    s2_lq_q  <= s1_lq_q;
    s2_sq_q  <= s1_sq_q;
    s3_sta_q <= s2_sta_q;
    s3_lq_q  <= s2_lq_q;
    s3_sq_q  <= s2_sq_q;
  end

  assign in_lq_o = s3_lq_q;
  assign in_sq_o = s3_sq_q;

  // Injected operation of each pipe in EX, if its entry is still there
  reg [LQ_IDX_W-1:0] il;
  integer p;
  always @* begin
    for (p = 0; p < P; p = p + 1) begin
      il = s3_lq_q[p*LQ_IDX_W+:LQ_IDX_W];
      if (s3_sta_q[p]) begin
        in_valid_o[p] = s3_v_q[p] && sq_v_pad[s3_sq_q];
        in_kind_o[p*LSU_KIND_W+:LSU_KIND_W] = LK_STA;
        in_hart_o[p*HART_W+:HART_W] = sq_hart_pad[s3_sq_q*HART_W+:HART_W];
        in_rob_o[p*ROB_ID_W+:ROB_ID_W] = sq_rob_pad[s3_sq_q*ROB_ID_W+:ROB_ID_W];
        in_mask_o[p*BR_MASK_W+:BR_MASK_W] = sq_mask_pad[s3_sq_q*BR_MASK_W+:BR_MASK_W];
        in_va_o[p*XLEN+:XLEN] = sq_va_pad[s3_sq_q*XLEN+:XLEN];
      end else begin
        in_valid_o[p] = s3_v_q[p] && lq_v_i[il];
        in_kind_o[p*LSU_KIND_W+:LSU_KIND_W] = LK_LOAD;
        in_hart_o[p*HART_W+:HART_W] = lq_hart_i[il*HART_W+:HART_W];
        in_rob_o[p*ROB_ID_W+:ROB_ID_W] = lq_rob_i[il*ROB_ID_W+:ROB_ID_W];
        in_mask_o[p*BR_MASK_W+:BR_MASK_W] = lq_mask_i[il*BR_MASK_W+:BR_MASK_W];
        in_va_o[p*XLEN+:XLEN] = lq_va_i[il*XLEN+:XLEN];
      end
    end
  end

endmodule
