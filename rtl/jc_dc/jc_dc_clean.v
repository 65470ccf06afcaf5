// FENCE.I clean of every dirty line

module jc_dc_clean (
    clk_i,
    rst_ni,
    clean_req_i,
    clean_done_o,
    store_pend_i,
    dirty_sets_i,
    wbb_unsent_i,
    cl_valid_o,
    cl_set_o,
    grant_i,
    rpt_valid_i,
    rpt_outcome_i
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  localparam ST_W = 3;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_MSHR = 3'd1;
  localparam [2:0] ST_WALK = 3'd2;
  localparam [2:0] ST_FLIGHT = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam CUR_W = L1D_SET_W + 1;

  input wire clk_i;
  input wire rst_ni;

  input wire clean_req_i;
  output reg clean_done_o;

  // Store MSHRs, dirty sets and write-backs still in the buffer
  input wire [MSHR_N-1:0] store_pend_i;
  input wire [L1D_SETS-1:0] dirty_sets_i;
  input wire [WBB_N-1:0] wbb_unsent_i;

  // Main pipe
  output wire cl_valid_o;
  output reg [L1D_SET_W-1:0] cl_set_o;
  input wire grant_i;
  input wire rpt_valid_i;
  input wire [DC_OC_W-1:0] rpt_outcome_i;

  reg [ST_W-1:0] state_q;
  reg [MSHR_N-1:0] snap_q;
  reg [CUR_W-1:0] cur_q;

  // Dirty sets at or above the walk point
  wire [L1D_SETS-1:0] ahead = ~(({{(L1D_SETS - 1) {1'b0}}, 1'b1} << cur_q[L1D_SET_W-1:0]) -
      {{(L1D_SETS - 1) {1'b0}}, 1'b1});
  wire [L1D_SETS-1:0] todo = cur_q[L1D_SET_W] ? {L1D_SETS{1'b0}} : (dirty_sets_i & ahead);
  integer index;

  always @(*) begin
    cl_set_o = {L1D_SET_W{1'b0}};
    for (index = L1D_SETS - 1; index >= 0; index = index - 1) begin
      if (todo[index]) begin
        cl_set_o = index[L1D_SET_W-1:0];
      end
    end
  end

  assign cl_valid_o = (state_q == ST_WALK) && (|todo);

  // The request stays high in the cycle of the done pulse and starts nothing then
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      snap_q <= {MSHR_N{1'b0}};
      cur_q <= {CUR_W{1'b0}};
      clean_done_o <= 1'b0;
    end else begin
      clean_done_o <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (clean_req_i && !clean_done_o) begin
            state_q <= ST_MSHR;
            snap_q  <= store_pend_i;
          end
        end
        ST_MSHR: begin
          snap_q <= snap_q & store_pend_i;
          if (!(|(snap_q & store_pend_i))) begin
            state_q <= ST_WALK;
            cur_q   <= {CUR_W{1'b0}};
          end
        end
        ST_WALK: begin
          if (grant_i) begin
            state_q <= ST_FLIGHT;
            cur_q   <= {1'b0, cl_set_o};
          end else if (!(|todo)) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_FLIGHT: begin
          if (rpt_valid_i) begin
            state_q <= ST_WALK;
            if (rpt_outcome_i == DC_OC_EMPTY) begin
              cur_q <= cur_q + {{(CUR_W - 1) {1'b0}}, 1'b1};
            end
          end
        end
        default: begin
          if (!(|wbb_unsent_i)) begin
            state_q <= ST_IDLE;
            clean_done_o <= 1'b1;
          end
        end
      endcase
    end
  end

endmodule
