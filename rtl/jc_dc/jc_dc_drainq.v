// Committed store queues in front of the main pipe

module jc_dc_drainq #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    st_valid_i,
    st_ready_o,
    st_hart_i,
    st_sq_idx_i,
    st_addr_i,
    st_mask_i,
    st_data_i,
    dr_valid_o,
    dr_idx_o,
    dr_hart_o,
    dr_addr_o,
    dr_mask_o,
    dr_data_o,
    grant_i,
    rpt_valid_i,
    rpt_retry_i,
    rpt_hart_i,
    park_i,
    st_done_valid_o,
    st_done_sq_idx_o
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  localparam CNT_W = DC_DQ_IDX_W + 1;
  localparam [CNT_W-1:0] FULL = DC_DQ_N;
  localparam PAY_W = (PADDR_W - 3) + DC_WORD_BYTES + XLEN;
  localparam ENTRY_W = SQ_IDX_W + PAY_W;

  input wire clk_i;
  input wire rst_ni;

  // Stores from jc_lsu, oldest first per hart
  input wire st_valid_i;
  output wire [NUM_HARTS-1:0] st_ready_o;
  input wire [HART_W-1:0] st_hart_i;
  input wire [SQ_IDX_W-1:0] st_sq_idx_i;
  input wire [PADDR_W-1:3] st_addr_i;
  input wire [DC_WORD_BYTES-1:0] st_mask_i;
  input wire [XLEN-1:0] st_data_i;

  // Main pipe
  output wire dr_valid_o;
  output wire [DC_DQ_IDX_W-1:0] dr_idx_o;
  output wire [HART_W-1:0] dr_hart_o;
  output wire [PADDR_W-1:3] dr_addr_o;
  output wire [DC_WORD_BYTES-1:0] dr_mask_o;
  output wire [XLEN-1:0] dr_data_o;
  input wire grant_i;
  input wire rpt_valid_i;
  input wire rpt_retry_i;
  input wire [HART_W-1:0] rpt_hart_i;
  input wire [NUM_HARTS-1:0] park_i;

  // Completion
  output reg st_done_valid_o;
  output reg [SQ_IDX_W-1:0] st_done_sq_idx_o;

  wire [MAX_HARTS-1:0] ready_all;
  wire [MAX_HARTS-1:0] pend;
  wire [MAX_HARTS*DC_DQ_IDX_W-1:0] issue_idx;
  wire [MAX_HARTS*PAY_W-1:0] issue_pay;
  wire [MAX_HARTS*SQ_IDX_W-1:0] head_sq;

  // Hart that issues next: the one not granted last when both have a store to issue
  reg last_q;
  wire pick = pend[1] && (!pend[0] || !last_q);
  wire [HART_W-1:0] pick_hart = pick;

  assign dr_valid_o = |pend;
  assign dr_hart_o  = pick_hart;
  assign dr_idx_o   = issue_idx[pick*DC_DQ_IDX_W+:DC_DQ_IDX_W];
  assign {dr_addr_o, dr_mask_o, dr_data_o} = issue_pay[pick*PAY_W+:PAY_W];
  assign st_ready_o = ready_all[NUM_HARTS-1:0];

  wire push = st_valid_i && ready_all[st_hart_i];
  wire pop = rpt_valid_i && !rpt_retry_i;

  genvar h;
  generate
    for (h = 0; h < MAX_HARTS; h = h + 1) begin : g_ring
      if (h < NUM_HARTS) begin : g_on
        localparam [HART_W-1:0] HART = h;

        reg [ENTRY_W-1:0] entry_q[0:DC_DQ_N-1];
        reg [DC_DQ_IDX_W-1:0] head_q;
        reg [DC_DQ_IDX_W-1:0] tail_q;
        reg [CNT_W-1:0] count_q;
        reg [CNT_W-1:0] issued_q;

        wire push_here = push && (st_hart_i == HART);
        wire pop_here = pop && (rpt_hart_i == HART);
        wire retry_here = rpt_valid_i && rpt_retry_i && (rpt_hart_i == HART);
        wire grant_here = grant_i && (pick_hart == HART);
        wire [DC_DQ_IDX_W-1:0] idx = head_q + issued_q[DC_DQ_IDX_W-1:0];

        assign ready_all[h] = (count_q != FULL);
        assign pend[h] = (issued_q < count_q) && !park_i[h];
        assign issue_idx[h*DC_DQ_IDX_W+:DC_DQ_IDX_W] = idx;
        assign issue_pay[h*PAY_W+:PAY_W] = entry_q[idx][PAY_W-1:0];
        assign head_sq[h*SQ_IDX_W+:SQ_IDX_W] = entry_q[head_q][ENTRY_W-1-:SQ_IDX_W];

        always @(posedge clk_i) begin
          if (push_here) begin
            entry_q[tail_q] <= {st_sq_idx_i, st_addr_i, st_mask_i, st_data_i};
          end
        end

        // Send the hart's issue point back to its oldest store on a retry
        always @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            head_q   <= {DC_DQ_IDX_W{1'b0}};
            tail_q   <= {DC_DQ_IDX_W{1'b0}};
            count_q  <= {CNT_W{1'b0}};
            issued_q <= {CNT_W{1'b0}};
          end else begin
            if (push_here) begin
              tail_q <= tail_q + {{(DC_DQ_IDX_W - 1) {1'b0}}, 1'b1};
            end
            if (pop_here) begin
              head_q <= head_q + {{(DC_DQ_IDX_W - 1) {1'b0}}, 1'b1};
            end
            count_q <= count_q + {{(CNT_W - 1) {1'b0}}, push_here} - {{(CNT_W - 1) {1'b0}}, pop_here};
            if (retry_here) begin
              issued_q <= {CNT_W{1'b0}};
            end else begin
              issued_q <= issued_q + {{(CNT_W - 1) {1'b0}}, grant_here} - {{(CNT_W - 1) {1'b0}}, pop_here};
            end
          end
        end
      end else begin : g_off
        assign ready_all[h] = 1'b0;
        assign pend[h] = 1'b0;
        assign issue_idx[h*DC_DQ_IDX_W+:DC_DQ_IDX_W] = {DC_DQ_IDX_W{1'b0}};
        assign issue_pay[h*PAY_W+:PAY_W] = {PAY_W{1'b0}};
        assign head_sq[h*SQ_IDX_W+:SQ_IDX_W] = {SQ_IDX_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
    end else if (grant_i) begin
      last_q <= pick;
    end
  end

  // Report completions one cycle after the pop
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_done_valid_o  <= 1'b0;
      st_done_sq_idx_o <= {SQ_IDX_W{1'b0}};
    end else begin
      st_done_valid_o  <= pop;
      st_done_sq_idx_o <= head_sq[rpt_hart_i*SQ_IDX_W+:SQ_IDX_W];
    end
  end

endmodule
