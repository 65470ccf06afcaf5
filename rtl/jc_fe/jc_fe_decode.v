// Decode stage and instruction queues

module jc_fe_decode #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    de_valid_i,
    de_hart_i,
    de_insn_i,
    de_rvc_i,
    de_cinsn_i,
    de_pc_i,
    de_exc_i,
    de_cause_i,
    de_pred_taken_i,
    de_pred_target_i,
    de_bpq_i,
    de_ready_o,
    redirect_valid_i,
    redirect_hart_i,
    flush_valid_i,
    flush_hart_i,
    iq_count_o,
    iq_full_o,
    iq_valid_o,
    iq_uop_o,
    ren_pop_hart_i,
    ren_pop_count_i
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam CINSN_W = 16;
  localparam IQ_PTR_W = $clog2(INSTQ_N);
  localparam IQ_COUNT_W = $clog2(INSTQ_N + 1);
  localparam BANK_W = $clog2(DECODE_W);
  localparam ROW_N = INSTQ_N / DECODE_W;
  localparam ROW_W = IQ_PTR_W - BANK_W;
  localparam POP_W = $clog2(DECODE_W + 1);
  localparam [IQ_COUNT_W-1:0] FULL_COUNT = INSTQ_N;
  localparam [IQ_COUNT_W-1:0] ACCEPT_LIMIT = INSTQ_N - DECODE_W;

  input wire clk_i;
  input wire rst_ni;

  // Fetch group from F3
  input wire [DECODE_W-1:0] de_valid_i;
  input wire [HART_W-1:0] de_hart_i;
  input wire [DECODE_W*INSN_W-1:0] de_insn_i;
  input wire [DECODE_W-1:0] de_rvc_i;
  input wire [DECODE_W*CINSN_W-1:0] de_cinsn_i;
  input wire [DECODE_W*PC_W-1:0] de_pc_i;
  input wire [DECODE_W-1:0] de_exc_i;
  input wire [DECODE_W*CAUSE_W-1:0] de_cause_i;
  input wire [DECODE_W-1:0] de_pred_taken_i;
  input wire [DECODE_W*PC_W-1:0] de_pred_target_i;
  input wire [DECODE_W*BPQ_IDX_W-1:0] de_bpq_i;
  output wire [NUM_HARTS-1:0] de_ready_o;

  // Kills
  input wire redirect_valid_i;
  input wire [HART_W-1:0] redirect_hart_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Queue heads to rename
  output wire [NUM_HARTS*IQ_COUNT_W-1:0] iq_count_o;
  output wire [NUM_HARTS-1:0] iq_full_o;
  output wire [NUM_HARTS*DECODE_W-1:0] iq_valid_o;
  output wire [NUM_HARTS*DECODE_W*DU_W-1:0] iq_uop_o;
  input wire [HART_W-1:0] ren_pop_hart_i;
  input wire [POP_W-1:0] ren_pop_count_i;

  // Count the group, whose valid bits fill from slot 0
  function [IQ_COUNT_W-1:0] group_size;
    input [DECODE_W-1:0] valid;
    integer index;
    begin
      group_size = {IQ_COUNT_W{1'b0}};
      for (index = 0; index < DECODE_W; index = index + 1) begin
        group_size = group_size + {{(IQ_COUNT_W - 1) {1'b0}}, valid[index]};
      end
    end
  endfunction

  wire [IQ_COUNT_W-1:0] de_size = group_size(de_valid_i);
  wire [DECODE_W*DU_W-1:0] de_uop;

  genvar slot;
  genvar hart;
  genvar bank;

  // Hold ready low in reset and in the cycle it ends
  reg de_live_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      de_live_q <= 1'b0;
    end else begin
      de_live_q <= 1'b1;
    end
  end

  // Decoders
  generate
    for (slot = 0; slot < DECODE_W; slot = slot + 1) begin : g_dec
      jc_fe_dec u_dec (
          .insn_i       (de_insn_i[slot*INSN_W+:INSN_W]),
          .rvc_i        (de_rvc_i[slot]),
          .cinsn_i      (de_cinsn_i[slot*CINSN_W+:CINSN_W]),
          .pc_i         (de_pc_i[slot*PC_W+:PC_W]),
          .exc_i        (de_exc_i[slot]),
          .cause_i      (de_cause_i[slot*CAUSE_W+:CAUSE_W]),
          .pred_taken_i (de_pred_taken_i[slot]),
          .pred_target_i(de_pred_target_i[slot*PC_W+:PC_W]),
          .bpq_i        (de_bpq_i[slot*BPQ_IDX_W+:BPQ_IDX_W]),
          .uop_o        (de_uop[slot*DU_W+:DU_W])
      );
    end
  endgenerate

  // Per-hart queues of four banks, one write and one read port each
  generate
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_hart
      localparam [HART_W-1:0] HART_ID = hart;

      reg [IQ_PTR_W-1:0] iq_head_q;
      reg [IQ_PTR_W-1:0] iq_tail_q;
      reg [IQ_COUNT_W-1:0] iq_count_q;
      wire [DECODE_W*DU_W-1:0] iq_bank_data;

      // Banks below a pointer's bank take the next row
      wire [DECODE_W-1:0] iq_tail_wrap = ~({DECODE_W{1'b1}} << iq_tail_q[BANK_W-1:0]);
      wire [DECODE_W-1:0] iq_head_wrap = ~({DECODE_W{1'b1}} << iq_head_q[BANK_W-1:0]);

      wire iq_kill = (flush_valid_i && (flush_hart_i == HART_ID)) ||
          (redirect_valid_i && (redirect_hart_i == HART_ID));
      wire iq_ready = de_live_q && (iq_count_q <= ACCEPT_LIMIT);
      wire iq_push = de_valid_i[0] && (de_hart_i == HART_ID) && iq_ready && !iq_kill;
      wire [IQ_COUNT_W-1:0] iq_push_size = iq_push ? de_size : {IQ_COUNT_W{1'b0}};
      wire [IQ_COUNT_W-1:0] iq_pop_size = (ren_pop_hart_i == HART_ID) ?
          {{(IQ_COUNT_W - POP_W) {1'b0}}, ren_pop_count_i} : {IQ_COUNT_W{1'b0}};

      // Advance pointers, or empty the queue on a kill
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          iq_head_q  <= {IQ_PTR_W{1'b0}};
          iq_tail_q  <= {IQ_PTR_W{1'b0}};
          iq_count_q <= {IQ_COUNT_W{1'b0}};
        end else if (iq_kill) begin
          iq_head_q  <= {IQ_PTR_W{1'b0}};
          iq_tail_q  <= {IQ_PTR_W{1'b0}};
          iq_count_q <= {IQ_COUNT_W{1'b0}};
        end else begin
          iq_head_q  <= iq_head_q + iq_pop_size[IQ_PTR_W-1:0];
          iq_tail_q  <= iq_tail_q + iq_push_size[IQ_PTR_W-1:0];
          iq_count_q <= iq_count_q + iq_push_size - iq_pop_size;
        end
      end

      for (bank = 0; bank < DECODE_W; bank = bank + 1) begin : g_bank
        localparam [BANK_W-1:0] BANK_ID = bank;

        reg [DU_W-1:0] iq_mem_q[0:ROW_N-1];

        // Group slot and rows for this bank
        wire [BANK_W-1:0] write_slot = BANK_ID - iq_tail_q[BANK_W-1:0];
        wire [ROW_W-1:0] write_row = iq_tail_q[IQ_PTR_W-1:BANK_W] +
            {{(ROW_W - 1) {1'b0}}, iq_tail_wrap[bank]};
        wire write_en = iq_push && de_valid_i[write_slot];
        wire [ROW_W-1:0] read_row = iq_head_q[IQ_PTR_W-1:BANK_W] +
            {{(ROW_W - 1) {1'b0}}, iq_head_wrap[bank]};

        always @(posedge clk_i) begin
          if (write_en) begin
            iq_mem_q[write_row] <= de_uop[write_slot*DU_W+:DU_W];
          end
        end

        assign iq_bank_data[bank*DU_W+:DU_W] = iq_mem_q[read_row];
      end

      // Rotate the banks into head order
      for (slot = 0; slot < DECODE_W; slot = slot + 1) begin : g_window
        localparam [BANK_W-1:0] SLOT_ID = slot;
        localparam [IQ_COUNT_W-1:0] SLOT_COUNT = slot;

        wire [BANK_W-1:0] window_bank = iq_head_q[BANK_W-1:0] + SLOT_ID;

        assign iq_uop_o[(hart*DECODE_W+slot)*DU_W+:DU_W] = iq_bank_data[window_bank*DU_W+:DU_W];
        assign iq_valid_o[hart*DECODE_W+slot] = (iq_count_q > SLOT_COUNT);
      end

      assign iq_count_o[hart*IQ_COUNT_W+:IQ_COUNT_W] = iq_count_q;
      assign iq_full_o[hart] = (iq_count_q == FULL_COUNT);
      assign de_ready_o[hart] = iq_ready;
    end
  endgenerate

endmodule
