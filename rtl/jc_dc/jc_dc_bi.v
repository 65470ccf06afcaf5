// Back-invalidate slots

module jc_dc_bi (
    clk_i,
    rst_ni,
    bi_inv_valid_i,
    bi_inv_slot_i,
    bi_inv_line_i,
    bi_inv_served_i,
    bi_inv_except_i,
    done_vec_i,
    prot_valid_i,
    prot_lines_i,
    prot_pause_i,
    bq_valid_o,
    bq_slot_o,
    bq_line_o,
    bq_served_o,
    grant_i,
    rpt_valid_i,
    rpt_slot_i,
    rpt_retry_i,
    wbb_unsent_i,
    wbb_lines_i,
    bi_dc_done_valid_o,
    bi_dc_done_slot_o,
    pend_o,
    pend_lines_o
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  localparam ST_W = 2;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PEND = 2'd1;
  localparam [1:0] ST_FLIGHT = 2'd2;
  localparam [1:0] ST_WAITWB = 2'd3;
  localparam PROT_N = 2 * MAX_HARTS;

  input wire clk_i;
  input wire rst_ni;

  // Requests from jc_biu
  input wire bi_inv_valid_i;
  input wire [DC_BI_IDX_W-1:0] bi_inv_slot_i;
  input wire [LINE_ADDR_W-1:0] bi_inv_line_i;
  input wire bi_inv_served_i;

  // MSHRs that install although the back-invalidate met them, and their completions
  input wire [MSHR_N-1:0] bi_inv_except_i;
  input wire [MSHR_N-1:0] done_vec_i;

  // Protected lines: reservations of the harts and the lines installed for their locked accesses
  input wire [PROT_N-1:0] prot_valid_i;
  input wire [PROT_N*LINE_ADDR_W-1:0] prot_lines_i;
  input wire [PROT_N-1:0] prot_pause_i;

  // Main pipe
  output wire bq_valid_o;
  output reg [DC_BI_IDX_W-1:0] bq_slot_o;
  output wire [LINE_ADDR_W-1:0] bq_line_o;
  output wire bq_served_o;
  input wire grant_i;
  input wire rpt_valid_i;
  input wire [DC_BI_IDX_W-1:0] rpt_slot_i;
  input wire rpt_retry_i;

  // Write-backs not yet taken by jc_biu
  input wire [WBB_N-1:0] wbb_unsent_i;
  input wire [WBB_N*LINE_ADDR_W-1:0] wbb_lines_i;

  // Completion
  output reg bi_dc_done_valid_o;
  output reg [DC_BI_IDX_W-1:0] bi_dc_done_slot_o;

  // Lines with a back-invalidate in progress
  output wire [DC_BI_N-1:0] pend_o;
  output wire [DC_BI_N*LINE_ADDR_W-1:0] pend_lines_o;

  reg [ST_W-1:0] state_q[0:DC_BI_N-1];
  reg [LINE_ADDR_W-1:0] line_q[0:DC_BI_N-1];
  reg [DC_BI_N-1:0] served_q;
  reg [MSHR_N-1:0] exc_q[0:DC_BI_N-1];
  reg [DC_RESV_CNT_W-1:0] budget_q[0:DC_BI_N-1];

  reg [DC_BI_N-1:0] pend;
  reg [DC_BI_N-1:0] finished;
  reg [DC_BI_IDX_W-1:0] done_slot;
  integer slot;
  integer entry;

  // A lookup waits for the installs that it excepted, then for a protection of its line while
  // its budget lasts; the budget restarts at the last of those installs and pauses with the
  // protection
  reg [DC_BI_N-1:0] guarded;
  reg [DC_BI_N-1:0] paused;
  integer prot;
  integer gslot;

  always @(*) begin
    for (gslot = 0; gslot < DC_BI_N; gslot = gslot + 1) begin
      guarded[gslot] = (exc_q[gslot] != {MSHR_N{1'b0}});
      paused[gslot] = 1'b0;
      for (prot = 0; prot < PROT_N; prot = prot + 1) begin
        if (prot_valid_i[prot] && (prot_lines_i[prot*LINE_ADDR_W+:LINE_ADDR_W] == line_q[gslot]) &&
            (budget_q[gslot] != {DC_RESV_CNT_W{1'b0}})) begin
          guarded[gslot] = 1'b1;
          paused[gslot]  = paused[gslot] || prot_pause_i[prot];
        end
      end
    end
  end

  // The line's write-backs must all be taken before the completion
  always @(*) begin : p_view
    reg held;
    pend = {DC_BI_N{1'b0}};
    finished = {DC_BI_N{1'b0}};
    bq_slot_o = {DC_BI_IDX_W{1'b0}};
    done_slot = {DC_BI_IDX_W{1'b0}};
    for (slot = DC_BI_N - 1; slot >= 0; slot = slot - 1) begin
      held = 1'b0;
      for (entry = 0; entry < WBB_N; entry = entry + 1) begin
        if (wbb_unsent_i[entry] && (wbb_lines_i[entry*LINE_ADDR_W+:LINE_ADDR_W] == line_q[slot])) begin
          held = 1'b1;
        end
      end
      pend[slot] = (state_q[slot] == ST_PEND) && !guarded[slot];
      finished[slot] = (state_q[slot] == ST_WAITWB) && !held;
      if (pend[slot]) begin
        bq_slot_o = slot[DC_BI_IDX_W-1:0];
      end
      if (finished[slot]) begin
        done_slot = slot[DC_BI_IDX_W-1:0];
      end
    end
  end

  assign bq_valid_o = |pend;
  assign bq_line_o  = line_q[bq_slot_o];
  assign bq_served_o = served_q[bq_slot_o];

  genvar idx;
  generate
    for (idx = 0; idx < DC_BI_N; idx = idx + 1) begin : g_slot
      localparam [DC_BI_IDX_W-1:0] SLOT = idx;

      assign pend_o[idx] = (state_q[idx] != ST_IDLE);
      assign pend_lines_o[idx*LINE_ADDR_W+:LINE_ADDR_W] = line_q[idx];

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[idx]  <= ST_IDLE;
          line_q[idx]   <= {LINE_ADDR_W{1'b0}};
          served_q[idx] <= 1'b0;
          exc_q[idx]    <= {MSHR_N{1'b0}};
          budget_q[idx] <= {DC_RESV_CNT_W{1'b0}};
        end else begin
          exc_q[idx] <= exc_q[idx] & ~done_vec_i;
          if ((exc_q[idx] & done_vec_i) != {MSHR_N{1'b0}}) begin
            budget_q[idx] <= DC_RESV_CYCLES;
          end else if ((budget_q[idx] != {DC_RESV_CNT_W{1'b0}}) && !paused[idx]) begin
            budget_q[idx] <= budget_q[idx] - {{(DC_RESV_CNT_W - 1) {1'b0}}, 1'b1};
          end
          if (bi_inv_valid_i && (bi_inv_slot_i == SLOT)) begin
            state_q[idx]  <= ST_PEND;
            line_q[idx]   <= bi_inv_line_i;
            served_q[idx] <= bi_inv_served_i;
            exc_q[idx]    <= bi_inv_except_i;
            budget_q[idx] <= DC_RESV_CYCLES;
          end
          if (grant_i && (bq_slot_o == SLOT)) begin
            state_q[idx] <= ST_FLIGHT;
          end
          if (rpt_valid_i && (rpt_slot_i == SLOT)) begin
            state_q[idx] <= rpt_retry_i ? ST_PEND : ST_WAITWB;
          end
          if (finished[idx] && (done_slot == SLOT)) begin
            state_q[idx] <= ST_IDLE;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_dc_done_valid_o <= 1'b0;
      bi_dc_done_slot_o  <= {DC_BI_IDX_W{1'b0}};
    end else begin
      bi_dc_done_valid_o <= |finished;
      bi_dc_done_slot_o  <= done_slot;
    end
  end

endmodule
