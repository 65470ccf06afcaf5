// Loads waiting on MSHRs and their fill responses

module jc_dc_waiters #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ra_enter_i,
    ins_valid_i,
    ins_lq_idx_i,
    ins_mshr_i,
    ins_hart_i,
    ins_br_mask_i,
    ins_offset_i,
    ins_size_i,
    ins_unsigned_i,
    has_waiter_o,
    det_o,
    wait_o,
    serveable_i,
    mark_i,
    err_i,
    srv_idx_o,
    srv_beat_o,
    srv_data_i,
    fl_valid_o,
    fl_ready_i,
    fl_lq_idx_o,
    fl_data_o,
    fl_err_o,
    fl_noinst_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_dc_defs.vh"

  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_NEW = 2'd2;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus and runahead entry
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire [MAX_HARTS-1:0] ra_enter_i;

  // Inserts from the two load pipes in DA
  input wire [1:0] ins_valid_i;
  input wire [2*LQ_IDX_W-1:0] ins_lq_idx_i;
  input wire [2*MSHR_IDX_W-1:0] ins_mshr_i;
  input wire [2*HART_W-1:0] ins_hart_i;
  input wire [2*BR_MASK_W-1:0] ins_br_mask_i;
  input wire [2*LINE_OFF_W-1:0] ins_offset_i;
  input wire [2*DC_SIZE_W-1:0] ins_size_i;
  input wire [1:0] ins_unsigned_i;

  // MSHR side
  output reg [MSHR_N-1:0] has_waiter_o;
  output reg [NUM_HARTS*MSHR_N-1:0] det_o;
  output reg [NUM_HARTS*MSHR_N-1:0] wait_o;
  input wire [MSHR_N-1:0] serveable_i;
  input wire [MSHR_N-1:0] mark_i;
  input wire [MSHR_N-1:0] err_i;
  output wire [MSHR_IDX_W-1:0] srv_idx_o;
  output wire [DC_BEAT_W-1:0] srv_beat_o;
  input wire [DC_BEAT_DATA_W-1:0] srv_data_i;

  // Fill responses to jc_lsu
  output reg fl_valid_o;
  input wire fl_ready_i;
  output reg [LQ_IDX_W-1:0] fl_lq_idx_o;
  output reg [XLEN-1:0] fl_data_o;
  output reg fl_err_o;
  output reg fl_noinst_o;

  reg [HART_W-1:0] fl_hart_q;
  reg [BR_MASK_W-1:0] fl_mask_q;
  reg [MSHR_IDX_W-1:0] fl_mshr_q;

  reg [LQ_N-1:0] valid_q;
  reg [MSHR_IDX_W-1:0] mshr_q[0:LQ_N-1];
  reg [HART_W-1:0] hart_q[0:LQ_N-1];
  reg [BR_MASK_W-1:0] mask_q[0:LQ_N-1];
  reg [LINE_OFF_W-1:0] off_q[0:LQ_N-1];
  reg [DC_SIZE_W-1:0] size_q[0:LQ_N-1];
  reg [LQ_N-1:0] uns_q;
  reg [AGE_W-1:0] age_q[0:LQ_N-1];

  wire [LQ_N-1:0] live;
  wire [LQ_N-1:0] alive;
  wire [LQ_N-1:0] ready;
  wire [LQ_N*BR_MASK_W-1:0] mask_next;

  // Kill, detach and age every entry
  genvar entry;
  generate
    for (entry = 0; entry < LQ_N; entry = entry + 1) begin : g_kill
      jc_dc_kill u_kill (
          .valid_i         (valid_q[entry]),
          .mask_i          (mask_q[entry]),
          .hart_i          (hart_q[entry]),
          .brk_valid_i     (brk_valid_i),
          .brk_mispredict_i(brk_mispredict_i),
          .brk_tag_i       (brk_tag_i),
          .flush_valid_i   (flush_valid_i),
          .flush_hart_i    (flush_hart_i),
          .alive_o         (live[entry]),
          .mask_o          (mask_next[entry*BR_MASK_W+:BR_MASK_W])
      );

      assign alive[entry] = live[entry] && !ra_enter_i[hart_q[entry]];
      assign ready[entry] = alive[entry] && (age_q[entry] == {AGE_W{1'b0}}) &&
          serveable_i[mshr_q[entry]];
    end
  endgenerate

  integer index;

  // An error response still held keeps its MSHR, so that a detach can name the line
  always @(*) begin
    has_waiter_o = {MSHR_N{1'b0}};
    for (index = 0; index < LQ_N; index = index + 1) begin
      if (valid_q[index]) begin
        has_waiter_o[mshr_q[index]] = 1'b1;
      end
    end
    if (fl_valid_o && fl_err_o) begin
      has_waiter_o[fl_mshr_q] = 1'b1;
    end
  end

  // Waiters by hart and MSHR, with a held error response, and those that a runahead entry
  // of their hart detaches in this cycle
  wire fr_alive;
  integer det_hart;

  always @(*) begin
    wait_o = {(NUM_HARTS * MSHR_N) {1'b0}};
    for (index = 0; index < LQ_N; index = index + 1) begin
      if (valid_q[index] && live[index]) begin
        wait_o[hart_q[index]*MSHR_N+mshr_q[index]] = 1'b1;
      end
    end
    if (fr_alive && fl_err_o) begin
      wait_o[fl_hart_q*MSHR_N+fl_mshr_q] = 1'b1;
    end
    for (det_hart = 0; det_hart < NUM_HARTS; det_hart = det_hart + 1) begin
      det_o[det_hart*MSHR_N+:MSHR_N] =
          ra_enter_i[det_hart] ? wait_o[det_hart*MSHR_N+:MSHR_N] : {MSHR_N{1'b0}};
    end
  end

  // Serve the lowest ready waiter when the response register frees
  wire fr_free = !fl_valid_o || fl_ready_i;
  wire [LQ_N-1:0] pick = ready & (~ready + {{(LQ_N - 1) {1'b0}}, 1'b1});
  wire serve = fr_free && (|ready);
  reg [LQ_IDX_W-1:0] pick_idx;

  always @(*) begin
    pick_idx = {LQ_IDX_W{1'b0}};
    for (index = 0; index < LQ_N; index = index + 1) begin
      if (pick[index]) begin
        pick_idx = index[LQ_IDX_W-1:0];
      end
    end
  end

  wire [LINE_OFF_W-1:0] pick_off = off_q[pick_idx];
  wire [MSHR_IDX_W-1:0] pick_mshr = mshr_q[pick_idx];
  wire [HART_W-1:0] pick_hart = hart_q[pick_idx];

  assign srv_idx_o  = pick_mshr;
  assign srv_beat_o = pick_off[5:4];

  // Align and extend the served word
  wire [XLEN-1:0] srv_word = pick_off[3] ? srv_data_i[XLEN+:XLEN] : srv_data_i[0+:XLEN];
  wire [XLEN-1:0] srv_shifted = srv_word >> {pick_off[2:0], 3'b000};
  reg  [XLEN-1:0] srv_value;

  always @(*) begin
    case (size_q[pick_idx])
      MEM_SIZE_B: srv_value = {{(XLEN - 8) {!uns_q[pick_idx] && srv_shifted[7]}}, srv_shifted[7:0]};
      MEM_SIZE_H:
      srv_value = {{(XLEN - 16) {!uns_q[pick_idx] && srv_shifted[15]}}, srv_shifted[15:0]};
      MEM_SIZE_W:
      srv_value = {{(XLEN - 32) {!uns_q[pick_idx] && srv_shifted[31]}}, srv_shifted[31:0]};
      default: srv_value = srv_shifted;
    endcase
  end

  // Entries
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {LQ_N{1'b0}};
    end else begin
      valid_q <= alive & ~(serve ? pick : {LQ_N{1'b0}});
      if (ins_valid_i[0]) begin
        valid_q[ins_lq_idx_i[0+:LQ_IDX_W]] <= 1'b1;
      end
      if (ins_valid_i[1]) begin
        valid_q[ins_lq_idx_i[LQ_IDX_W+:LQ_IDX_W]] <= 1'b1;
      end
    end
  end

  generate
    for (entry = 0; entry < LQ_N; entry = entry + 1) begin : g_entry
      localparam [LQ_IDX_W-1:0] IDX = entry;
      wire ins0 = ins_valid_i[0] && (ins_lq_idx_i[0+:LQ_IDX_W] == IDX);
      wire ins1 = ins_valid_i[1] && (ins_lq_idx_i[LQ_IDX_W+:LQ_IDX_W] == IDX);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          age_q[entry] <= {AGE_W{1'b0}};
        end else if (ins0 || ins1) begin
          age_q[entry] <= AGE_NEW;
        end else if (age_q[entry] != {AGE_W{1'b0}}) begin
          age_q[entry] <= age_q[entry] - {{(AGE_W - 1) {1'b0}}, 1'b1};
        end
      end

      always @(posedge clk_i) begin
        if (ins0 || ins1) begin
          mshr_q[entry] <= ins0 ? ins_mshr_i[0+:MSHR_IDX_W] : ins_mshr_i[MSHR_IDX_W+:MSHR_IDX_W];
          hart_q[entry] <= ins0 ? ins_hart_i[0+:HART_W] : ins_hart_i[HART_W+:HART_W];
          mask_q[entry] <= ins0 ? ins_br_mask_i[0+:BR_MASK_W] : ins_br_mask_i[BR_MASK_W+:BR_MASK_W];
          off_q[entry] <= ins0 ? ins_offset_i[0+:LINE_OFF_W] : ins_offset_i[LINE_OFF_W+:LINE_OFF_W];
          size_q[entry] <= ins0 ? ins_size_i[0+:DC_SIZE_W] : ins_size_i[DC_SIZE_W+:DC_SIZE_W];
          uns_q[entry] <= ins0 ? ins_unsigned_i[0] : ins_unsigned_i[1];
        end else begin
          mask_q[entry] <= mask_next[entry*BR_MASK_W+:BR_MASK_W];
        end
      end
    end
  endgenerate

  // Response register, killed and detached in place
  wire [BR_MASK_W-1:0] fr_mask_next;

  jc_dc_kill u_fl_kill (
      .valid_i         (fl_valid_o),
      .mask_i          (fl_mask_q),
      .hart_i          (fl_hart_q),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (fr_alive),
      .mask_o          (fr_mask_next)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_valid_o <= 1'b0;
      fl_hart_q <= {HART_W{1'b0}};
      fl_mask_q <= {BR_MASK_W{1'b0}};
      fl_mshr_q <= {MSHR_IDX_W{1'b0}};
      fl_lq_idx_o <= {LQ_IDX_W{1'b0}};
      fl_data_o <= {XLEN{1'b0}};
      fl_err_o <= 1'b0;
      fl_noinst_o <= 1'b0;
    end else if (serve) begin
      fl_valid_o <= 1'b1;
      fl_hart_q <= pick_hart;
      fl_mask_q <= mask_next[pick_idx*BR_MASK_W+:BR_MASK_W];
      fl_lq_idx_o <= pick_idx;
      fl_mshr_q <= pick_mshr;
      fl_data_o <= err_i[pick_mshr] ? {XLEN{1'b0}} : srv_value;
      fl_err_o <= err_i[pick_mshr];
      fl_noinst_o <= mark_i[pick_mshr];
    end else begin
      fl_valid_o <= fr_alive && !fl_ready_i && !ra_enter_i[fl_hart_q];
      fl_mask_q  <= fr_mask_next;
    end
  end

endmodule
