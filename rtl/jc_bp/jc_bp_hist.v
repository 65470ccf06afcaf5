// Global history of one hart

module jc_bp_hist (
    clk_i,
    rst_ni,
    spec_o,
    lag_i,
    lookup_o,
    f3_en_i,
    f3_shift_i,
    f3_bit_i,
    rep_en_i,
    rep_hist_i,
    rep_shift_i,
    rep_bit_i,
    flush_i,
    cm_en_i,
    cm_bit_i,
    ckpt_i,
    restore_i
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  input wire clk_i;
  input wire rst_ni;
  output wire [BP_HIST_W-1:0] spec_o;

  // Lookup history, by live blocks ahead
  input wire [1:0] lag_i;
  output wire [BP_HIST_W-1:0] lookup_o;

  // Block delivered in F3
  input wire f3_en_i;
  input wire [BP_CNT_W-1:0] f3_shift_i;
  input wire f3_bit_i;

  // Mispredict repair from the block's saved history
  input wire rep_en_i;
  input wire [BP_HIST_W-1:0] rep_hist_i;
  input wire [BP_CNT_W-1:0] rep_shift_i;
  input wire rep_bit_i;

  // Hart flush, commit and runahead
  input wire flush_i;
  input wire cm_en_i;
  input wire cm_bit_i;
  input wire ckpt_i;
  input wire restore_i;

  reg [BP_HIST_W-1:0] hi_spec_q;
  reg [BP_HIST_W-1:0] hi_prev1_q;
  reg [BP_HIST_W-1:0] hi_prev2_q;
  reg [BP_HIST_W-1:0] hi_comm_q;
  reg [BP_HIST_W-1:0] hi_ckpt_q;

  wire [BP_HIST_W-1:0] hi_comm_next = cm_en_i ? {hi_comm_q[BP_HIST_W-2:0], cm_bit_i} : hi_comm_q;
  wire [BP_HIST_W-1:0] hi_f3_next = (hi_spec_q << f3_shift_i) | {{(BP_HIST_W - 1) {1'b0}}, f3_bit_i};
  wire [BP_HIST_W-1:0] hi_rep_next = (rep_hist_i << rep_shift_i) | {{(BP_HIST_W - 1) {1'b0}}, rep_bit_i};

  // Restore, flush, repair, then delivery
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_spec_q  <= {BP_HIST_W{1'b0}};
      hi_prev1_q <= {BP_HIST_W{1'b0}};
      hi_prev2_q <= {BP_HIST_W{1'b0}};
      hi_comm_q  <= {BP_HIST_W{1'b0}};
      hi_ckpt_q  <= {BP_HIST_W{1'b0}};
    end else begin
      if (restore_i) begin
        hi_spec_q  <= hi_ckpt_q;
        hi_prev1_q <= hi_ckpt_q;
        hi_prev2_q <= hi_ckpt_q;
      end else if (flush_i) begin
        hi_spec_q  <= hi_comm_next;
        hi_prev1_q <= hi_comm_next;
        hi_prev2_q <= hi_comm_next;
      end else if (rep_en_i) begin
        hi_spec_q  <= hi_rep_next;
        hi_prev1_q <= hi_rep_next;
        hi_prev2_q <= hi_rep_next;
      end else if (f3_en_i) begin
        hi_spec_q  <= hi_f3_next;
        hi_prev1_q <= hi_spec_q;
        hi_prev2_q <= hi_prev1_q;
      end

      if (restore_i) begin
        hi_comm_q <= hi_ckpt_q;
      end else begin
        hi_comm_q <= hi_comm_next;
      end

      if (ckpt_i) begin
        hi_ckpt_q <= hi_comm_q;
      end
    end
  end

  assign lookup_o = (lag_i == 2'd2) ? hi_spec_q : ((lag_i == 2'd1) ? hi_prev1_q : hi_prev2_q);
  assign spec_o   = hi_spec_q;

endmodule
