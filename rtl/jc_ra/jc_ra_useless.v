// Useless-period table of one hart

module jc_ra_useless (
    clk_i,
    rst_ni,
    rd_idx_i,
    rd_ctr_o,
    rd_blk_o,
    blk_we_i,
    blk_idx_i,
    blk_i,
    train_i,
    train_idx_i,
    train_up_i,
    train_down_i
);

  `include "jc_params.vh"
  `include "jc_ra_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Lookup at the entry decision
  input wire [RA_USE_IDX_W-1:0] rd_idx_i;
  output wire [RA_USE_CTR_W-1:0] rd_ctr_o;
  output wire [RA_USE_BLK_W-1:0] rd_blk_o;

  // Blocked count written by a decision
  input wire blk_we_i;
  input wire [RA_USE_IDX_W-1:0] blk_idx_i;
  input wire [RA_USE_BLK_W-1:0] blk_i;

  // Training at the end of a period
  input wire train_i;
  input wire [RA_USE_IDX_W-1:0] train_idx_i;
  input wire train_up_i;
  input wire train_down_i;


  reg [RA_USE_CTR_W-1:0] ctr_q[0:RA_USELESS_N-1];
  reg [RA_USE_BLK_W-1:0] blk_q[0:RA_USELESS_N-1];

  genvar entry;
  generate
    for (entry = 0; entry < RA_USELESS_N; entry = entry + 1) begin : g_entry
      localparam [RA_USE_IDX_W-1:0] IDX = entry;

      // Saturating confidence
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ctr_q[entry] <= RA_USE_CTR_RST;
        end else if (train_i && (train_idx_i == IDX)) begin
          if (train_up_i) begin
            if (ctr_q[entry] != RA_USE_CTR_MAX) begin
              ctr_q[entry] <= ctr_q[entry] + {{(RA_USE_CTR_W - 1) {1'b0}}, 1'b1};
            end
          end else if (train_down_i && (ctr_q[entry] != {RA_USE_CTR_W{1'b0}})) begin
            ctr_q[entry] <= ctr_q[entry] - {{(RA_USE_CTR_W - 1) {1'b0}}, 1'b1};
          end
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          blk_q[entry] <= {RA_USE_BLK_W{1'b0}};
        end else if (blk_we_i && (blk_idx_i == IDX)) begin
          blk_q[entry] <= blk_i;
        end
      end
    end
  endgenerate

  assign rd_ctr_o = ctr_q[rd_idx_i];
  assign rd_blk_o = blk_q[rd_idx_i];

endmodule
