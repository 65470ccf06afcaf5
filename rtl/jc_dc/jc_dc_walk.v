// Page-table walker reads

module jc_dc_walk #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    ptw_req_valid_i,
    ptw_req_ready_o,
    ptw_req_id_i,
    ptw_req_hart_i,
    ptw_req_paddr_i,
    ptw_req_nomiss_i,
    ptw_req_ra_i,
    ptw_rsp_valid_o,
    ptw_rsp_id_o,
    ptw_rsp_data_o,
    ptw_rsp_err_o,
    ptw_rsp_miss_o,
    ptw_rsp_poison_o,
    wk_valid_o,
    wk_id_o,
    wk_hart_o,
    wk_paddr_o,
    wk_nomiss_o,
    wk_ra_o,
    wk_starved_o,
    grant_i,
    rpt_valid_i,
    rpt_id_i,
    rpt_outcome_i,
    rpt_data_i,
    rpt_mshr_i,
    rpt_aborted_i,
    done_vec_i,
    done_err_vec_i,
    done_bi_vec_i,
    wk_hold_o,
    wk_harts_o,
    wk_rd_idx_o,
    wk_rd_word_o,
    wk_rd_data_i
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  localparam ST_W = 3;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PEND = 3'd1;
  localparam [2:0] ST_FLIGHT = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_FILL = 3'd4;

  input wire clk_i;
  input wire rst_ni;

  // Requests from jc_mmu, one per walker
  input wire ptw_req_valid_i;
  output wire ptw_req_ready_o;
  input wire [0:0] ptw_req_id_i;
  input wire [HART_W-1:0] ptw_req_hart_i;
  input wire [PADDR_W-1:3] ptw_req_paddr_i;
  input wire ptw_req_nomiss_i;
  input wire ptw_req_ra_i;
  output reg ptw_rsp_valid_o;
  output reg [0:0] ptw_rsp_id_o;
  output reg [XLEN-1:0] ptw_rsp_data_o;
  output reg ptw_rsp_err_o;
  output reg ptw_rsp_miss_o;
  output reg ptw_rsp_poison_o;

  // Main pipe
  output wire wk_valid_o;
  output reg [0:0] wk_id_o;
  output wire [HART_W-1:0] wk_hart_o;
  output wire [PADDR_W-1:3] wk_paddr_o;
  output wire wk_nomiss_o;
  output wire wk_ra_o;
  output wire wk_starved_o;
  input wire grant_i;
  input wire rpt_valid_i;
  input wire [0:0] rpt_id_i;
  input wire [DC_OC_W-1:0] rpt_outcome_i;
  input wire [XLEN-1:0] rpt_data_i;
  input wire [MSHR_IDX_W-1:0] rpt_mshr_i;
  input wire rpt_aborted_i;

  // MSHR completions
  input wire [MSHR_N-1:0] done_vec_i;
  input wire [MSHR_N-1:0] done_err_vec_i;
  input wire [MSHR_N-1:0] done_bi_vec_i;

  // A walk whose fill is not installed takes its PTE from the MSHR's line buffer
  output reg [MSHR_N-1:0] wk_hold_o;
  output wire [MSHR_IDX_W-1:0] wk_rd_idx_o;
  output wire [L1D_BANK_W-1:0] wk_rd_word_o;
  input wire [XLEN-1:0] wk_rd_data_i;

  // Harts with a walk here, for the MSHR share
  output reg [NUM_HARTS-1:0] wk_harts_o;

  reg [ST_W-1:0] state_q[0:WALKERS-1];
  reg [PADDR_W-1:3] paddr_q[0:WALKERS-1];
  reg [HART_W-1:0] hart_q[0:WALKERS-1];
  reg [WALKERS-1:0] nomiss_q;
  reg [WALKERS-1:0] ra_q;
  reg [MSHR_IDX_W-1:0] mshr_q[0:WALKERS-1];
  reg [DC_WALK_CNT_W-1:0] lost_q[0:WALKERS-1];

  // Responses wait here until the output register takes them
  reg [WALKERS-1:0] rsp_q;
  reg [WALKERS-1:0] rsp_err_q;
  reg [WALKERS-1:0] rsp_miss_q;
  reg [WALKERS-1:0] rsp_poison_q;
  reg [XLEN-1:0] rsp_data_q[0:WALKERS-1];

  // One response a cycle
  wire [0:0] rsp_pick = rsp_q[0] ? 1'b0 : 1'b1;

  assign ptw_req_ready_o = (state_q[ptw_req_id_i] == ST_IDLE) && !rsp_q[ptw_req_id_i];

  wire [WALKERS-1:0] pend;
  genvar idx;
  generate
    for (idx = 0; idx < WALKERS; idx = idx + 1) begin : g_view
      assign pend[idx] = (state_q[idx] == ST_PEND);
    end
  endgenerate

  always @(*) begin
    wk_id_o = pend[0] ? 1'b0 : 1'b1;
  end

  assign wk_valid_o = |pend;

  // One walk a cycle reads its word from a fill that is not installed; the MSHR stays until then
  wire [0:0] fill_pick = (state_q[0] == ST_FILL) ? 1'b0 : 1'b1;
  assign wk_rd_idx_o  = mshr_q[fill_pick];
  assign wk_rd_word_o = paddr_q[fill_pick][LINE_OFF_W-1:3];
  integer hold;
  integer hold_h;

  always @(*) begin
    wk_hold_o  = {MSHR_N{1'b0}};
    wk_harts_o = {NUM_HARTS{1'b0}};
    for (hold = 0; hold < WALKERS; hold = hold + 1) begin
      if ((state_q[hold] == ST_WAIT) || (state_q[hold] == ST_FILL)) begin
        wk_hold_o[mshr_q[hold]] = 1'b1;
      end
      for (hold_h = 0; hold_h < NUM_HARTS; hold_h = hold_h + 1) begin
        if ((state_q[hold] != ST_IDLE) && (hart_q[hold] == hold_h[HART_W-1:0])) begin
          wk_harts_o[hold_h] = 1'b1;
        end
      end
    end
  end
  assign wk_paddr_o = paddr_q[wk_id_o];
  assign wk_hart_o = hart_q[wk_id_o];
  assign wk_nomiss_o = nomiss_q[wk_id_o];
  assign wk_ra_o = ra_q[wk_id_o];
  assign wk_starved_o = (lost_q[wk_id_o] >= DC_WALK_STARVE);

  generate
    for (idx = 0; idx < WALKERS; idx = idx + 1) begin : g_slot
      localparam [0:0] ID = idx;
      wire rpt_here = rpt_valid_i && (rpt_id_i == ID);
      wire done_here = (state_q[idx] == ST_WAIT) && done_vec_i[mshr_q[idx]];

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[idx] <= ST_IDLE;
          paddr_q[idx] <= {(PADDR_W - 3) {1'b0}};
          hart_q[idx] <= {HART_W{1'b0}};
          nomiss_q[idx] <= 1'b0;
          ra_q[idx] <= 1'b0;
          mshr_q[idx] <= {MSHR_IDX_W{1'b0}};
          lost_q[idx] <= {DC_WALK_CNT_W{1'b0}};
          rsp_q[idx] <= 1'b0;
          rsp_err_q[idx] <= 1'b0;
          rsp_miss_q[idx] <= 1'b0;
          rsp_poison_q[idx] <= 1'b0;
          rsp_data_q[idx] <= {XLEN{1'b0}};
        end else begin
          if (ptw_req_valid_i && ptw_req_ready_o && (ptw_req_id_i == ID)) begin
            state_q[idx] <= ST_PEND;
            paddr_q[idx] <= ptw_req_paddr_i;
            hart_q[idx] <= ptw_req_hart_i;
            nomiss_q[idx] <= ptw_req_nomiss_i;
            ra_q[idx] <= ptw_req_ra_i;
            lost_q[idx] <= {DC_WALK_CNT_W{1'b0}};
          end
          if (grant_i && (wk_id_o == ID)) begin
            state_q[idx] <= ST_FLIGHT;
          end
          if (rpt_here) begin
            case (rpt_outcome_i)
              DC_OC_DATA, DC_OC_POISON, DC_OC_MISS: begin
                state_q[idx] <= ST_IDLE;
                rsp_q[idx] <= 1'b1;
                rsp_data_q[idx] <= (rpt_outcome_i == DC_OC_DATA) ? rpt_data_i : {XLEN{1'b0}};
                // A poisoned PTE is never consumed, and jc_mmu ends the walk with cause 24
                rsp_err_q[idx] <= 1'b0;
                rsp_miss_q[idx] <= (rpt_outcome_i == DC_OC_MISS);
                rsp_poison_q[idx] <= (rpt_outcome_i == DC_OC_POISON);
              end
              DC_OC_WAIT: begin
                state_q[idx] <= ST_WAIT;
                mshr_q[idx]  <= rpt_mshr_i;
              end
              default: begin
                state_q[idx] <= ST_PEND;
                if (rpt_aborted_i && (lost_q[idx] < DC_WALK_STARVE)) begin
                  lost_q[idx] <= lost_q[idx] + {{(DC_WALK_CNT_W - 1) {1'b0}}, 1'b1};
                end
              end
            endcase
          end
          if (done_here) begin
            if (done_err_vec_i[mshr_q[idx]]) begin
              state_q[idx] <= ST_IDLE;
              rsp_q[idx] <= 1'b1;
              rsp_data_q[idx] <= {XLEN{1'b0}};
              rsp_err_q[idx] <= 1'b1;
              rsp_miss_q[idx] <= 1'b0;
              rsp_poison_q[idx] <= 1'b0;
            end else if (done_bi_vec_i[mshr_q[idx]]) begin
              state_q[idx] <= ST_FILL;
            end else begin
              state_q[idx] <= ST_PEND;
            end
          end
          if ((state_q[idx] == ST_FILL) && (fill_pick == ID)) begin
            state_q[idx] <= ST_IDLE;
            rsp_q[idx] <= 1'b1;
            rsp_data_q[idx] <= wk_rd_data_i;
            rsp_err_q[idx] <= 1'b0;
            rsp_miss_q[idx] <= 1'b0;
            rsp_poison_q[idx] <= 1'b0;
          end
          if (rsp_q[idx] && (rsp_pick == ID)) begin
            rsp_q[idx] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptw_rsp_valid_o <= 1'b0;
      ptw_rsp_id_o <= 1'b0;
      ptw_rsp_data_o <= {XLEN{1'b0}};
      ptw_rsp_err_o <= 1'b0;
      ptw_rsp_miss_o <= 1'b0;
      ptw_rsp_poison_o <= 1'b0;
    end else begin
      ptw_rsp_valid_o <= |rsp_q;
      ptw_rsp_id_o <= rsp_pick;
      ptw_rsp_data_o <= rsp_data_q[rsp_pick];
      ptw_rsp_err_o <= rsp_err_q[rsp_pick];
      ptw_rsp_miss_o <= rsp_miss_q[rsp_pick];
      ptw_rsp_poison_o <= rsp_poison_q[rsp_pick];
    end
  end

endmodule
