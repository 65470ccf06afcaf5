// Oldest memory exception of each hart

module jc_rob_exc #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    row_valid_i,
    row_hart_i,
    row_seq_i,
    head_seq_i,
    mem_valid_i,
    mem_hart_i,
    mem_rob_id_i,
    mem_exc_i,
    mem_tval_i,
    mem_line_i,
    trunc_i,
    trunc_hart_i,
    trunc_rob_id_i,
    flush_i,
    rec_tval_o,
    rec_line_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  localparam MEM_N = 2;
  localparam AGE_W = ROB_SEQ_W + ROB_SLOT_W;

  input wire clk_i;
  input wire rst_ni;
  input wire [ROB_ROWS-1:0] row_valid_i;
  input wire [ROB_ROWS*HART_W-1:0] row_hart_i;
  input wire [ROB_ROWS*ROB_SEQ_W-1:0] row_seq_i;
  input wire [NUM_HARTS*ROB_SEQ_W-1:0] head_seq_i;
  input wire [MEM_N-1:0] mem_valid_i;
  input wire [MEM_N*HART_W-1:0] mem_hart_i;
  input wire [MEM_N*ROB_ID_W-1:0] mem_rob_id_i;
  input wire [MEM_N-1:0] mem_exc_i;
  input wire [MEM_N*XLEN-1:0] mem_tval_i;
  input wire [MEM_N*LINE_ADDR_W-1:0] mem_line_i;
  input wire trunc_i;
  input wire [HART_W-1:0] trunc_hart_i;
  input wire [ROB_ID_W-1:0] trunc_rob_id_i;
  input wire [NUM_HARTS-1:0] flush_i;
  output wire [NUM_HARTS*XLEN-1:0] rec_tval_o;
  output wire [NUM_HARTS*LINE_ADDR_W-1:0] rec_line_o;

  // Age of a slot within its hart's list
  function [AGE_W-1:0] age;
    input [ROB_ROWS*ROB_SEQ_W-1:0] seq;
    input [ROB_SEQ_W-1:0] head;
    input [ROB_ID_W-1:0] rob_id;
    reg [ROB_ROW_W-1:0] row;
    begin
      row = rob_id[ROB_ID_W-1:ROB_SLOT_W];
      age = {seq[row*ROB_SEQ_W+:ROB_SEQ_W] - head, rob_id[ROB_SLOT_W-1:0]};
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_hart
      localparam [HART_W-1:0] ME = g;
      wire [ROB_SEQ_W-1:0] head = head_seq_i[g*ROB_SEQ_W+:ROB_SEQ_W];
      reg valid_q;
      reg [ROB_ID_W-1:0] id_q;
      reg [XLEN-1:0] tval_q;
      reg [LINE_ADDR_W-1:0] line_q;
      reg valid_d;
      reg [ROB_ID_W-1:0] id_d;
      reg [XLEN-1:0] tval_d;
      reg [LINE_ADDR_W-1:0] line_d;
      reg [ROB_ROW_W-1:0] row;
      integer p;

      // Keep the oldest, then drop it if a kill reaches it
      always @* begin
        valid_d = valid_q;
        id_d = id_q;
        tval_d = tval_q;
        line_d = line_q;
        for (p = 0; p < MEM_N; p = p + 1) begin
          row = mem_rob_id_i[p*ROB_ID_W+ROB_SLOT_W+:ROB_ROW_W];
          if (mem_valid_i[p] && mem_exc_i[p] && (mem_hart_i[p*HART_W+:HART_W] == ME) &&
              row_valid_i[row] && (row_hart_i[row*HART_W+:HART_W] == ME) &&
              (!valid_d || (age(
                  row_seq_i, head, mem_rob_id_i[p*ROB_ID_W+:ROB_ID_W]
              ) <= age(
                  row_seq_i, head, id_d
              )))) begin
            valid_d = 1'b1;
            id_d = mem_rob_id_i[p*ROB_ID_W+:ROB_ID_W];
            tval_d = mem_tval_i[p*XLEN+:XLEN];
            line_d = mem_line_i[p*LINE_ADDR_W+:LINE_ADDR_W];
          end
        end
        if (flush_i[g] || (trunc_i && (trunc_hart_i == ME) && (age(
                row_seq_i, head, id_d
            ) > age(
                row_seq_i, head, trunc_rob_id_i
            )))) begin
          valid_d = 1'b0;
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= valid_d;
        end
      end

      always @(posedge clk_i) begin
        id_q   <= id_d;
        tval_q <= tval_d;
        line_q <= line_d;
      end

      assign rec_tval_o[g*XLEN+:XLEN] = tval_q;
      assign rec_line_o[g*LINE_ADDR_W+:LINE_ADDR_W] = line_q;
    end
  endgenerate

endmodule
