// Committed store queue in front of the main pipe

module jc_dc_drainq (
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
    st_done_valid_o,
    st_done_sq_idx_o
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  localparam CNT_W = DC_DQ_IDX_W + 1;
  localparam [CNT_W-1:0] FULL = DC_DQ_N;

  input wire clk_i;
  input wire rst_ni;

  // Stores from jc_lsu, oldest first per hart
  input wire st_valid_i;
  output wire st_ready_o;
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

  // Completion
  output reg st_done_valid_o;
  output reg [SQ_IDX_W-1:0] st_done_sq_idx_o;

  reg [HART_W-1:0] hart_q[0:DC_DQ_N-1];
  reg [SQ_IDX_W-1:0] sq_q[0:DC_DQ_N-1];
  reg [PADDR_W-1:3] addr_q[0:DC_DQ_N-1];
  reg [DC_WORD_BYTES-1:0] mask_q[0:DC_DQ_N-1];
  reg [XLEN-1:0] data_q[0:DC_DQ_N-1];
  reg [DC_DQ_IDX_W-1:0] head_q;
  reg [DC_DQ_IDX_W-1:0] tail_q;
  reg [CNT_W-1:0] count_q;
  reg [CNT_W-1:0] issued_q;

  wire push = st_valid_i && st_ready_o;
  wire pop = rpt_valid_i && !rpt_retry_i;

  assign st_ready_o = (count_q != FULL);

  // Issue in order; completion comes back in order
  assign dr_valid_o = (issued_q < count_q);
  assign dr_idx_o   = head_q + issued_q[DC_DQ_IDX_W-1:0];
  assign dr_hart_o  = hart_q[dr_idx_o];
  assign dr_addr_o  = addr_q[dr_idx_o];
  assign dr_mask_o  = mask_q[dr_idx_o];
  assign dr_data_o  = data_q[dr_idx_o];

  always @(posedge clk_i) begin
    if (push) begin
      hart_q[tail_q] <= st_hart_i;
      sq_q[tail_q]   <= st_sq_idx_i;
      addr_q[tail_q] <= st_addr_i;
      mask_q[tail_q] <= st_mask_i;
      data_q[tail_q] <= st_data_i;
    end
  end

  // A retry sends the issue point back to the oldest store
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= {DC_DQ_IDX_W{1'b0}};
      tail_q   <= {DC_DQ_IDX_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
      issued_q <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        tail_q <= tail_q + {{(DC_DQ_IDX_W - 1) {1'b0}}, 1'b1};
      end
      if (pop) begin
        head_q <= head_q + {{(DC_DQ_IDX_W - 1) {1'b0}}, 1'b1};
      end
      count_q <= count_q + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
      if (rpt_valid_i && rpt_retry_i) begin
        issued_q <= {CNT_W{1'b0}};
      end else begin
        issued_q <= issued_q + {{(CNT_W - 1) {1'b0}}, grant_i} - {{(CNT_W - 1) {1'b0}}, pop};
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_done_valid_o  <= 1'b0;
      st_done_sq_idx_o <= {SQ_IDX_W{1'b0}};
    end else begin
      st_done_valid_o  <= pop;
      st_done_sq_idx_o <= sq_q[head_q];
    end
  end

endmodule
