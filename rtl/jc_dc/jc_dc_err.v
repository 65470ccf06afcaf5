// Error events toward jc_biu

module jc_dc_err (
    clk_i,
    rst_ni,
    e0_valid_i,
    e0_code_i,
    e0_array_i,
    e0_line_i,
    e2_valid_i,
    e2_code_i,
    e2_line_i,
    ef_valid_i,
    ef_code_i,
    ef_hart_i,
    ef_line_i,
    err_evt_valid_o,
    err_evt_code_o,
    err_evt_array_o,
    err_evt_hart_o,
    err_evt_addr_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"

  // Sources: MP0 tag and invalidate events, MP2 data events, failed fills
  localparam SRC_N = 3;

  input wire clk_i;
  input wire rst_ni;

  input wire e0_valid_i;
  input wire [APB_ERR_EVT_W-1:0] e0_code_i;
  input wire [APB_ARRAY_W-1:0] e0_array_i;
  input wire [LINE_ADDR_W-1:0] e0_line_i;
  input wire e2_valid_i;
  input wire [APB_ERR_EVT_W-1:0] e2_code_i;
  input wire [LINE_ADDR_W-1:0] e2_line_i;
  input wire ef_valid_i;
  input wire [APB_ERR_EVT_W-1:0] ef_code_i;
  input wire [HART_W-1:0] ef_hart_i;
  input wire [LINE_ADDR_W-1:0] ef_line_i;

  output reg err_evt_valid_o;
  output reg [APB_ERR_EVT_W-1:0] err_evt_code_o;
  output reg [APB_ARRAY_W-1:0] err_evt_array_o;
  output reg [HART_W-1:0] err_evt_hart_o;
  output reg [PADDR_W-1:0] err_evt_addr_o;

  // One holding register per source
  reg [SRC_N-1:0] full_q;
  reg [APB_ERR_EVT_W-1:0] code_q[0:SRC_N-1];
  reg [APB_ARRAY_W-1:0] array_q[0:SRC_N-1];
  reg [HART_W-1:0] hart_q[0:SRC_N-1];
  reg [LINE_ADDR_W-1:0] line_q[0:SRC_N-1];

  wire [SRC_N-1:0] in_valid = {ef_valid_i, e2_valid_i, e0_valid_i};
  wire [SRC_N-1:0] send = full_q & (~full_q + {{(SRC_N - 1) {1'b0}}, 1'b1});
  wire [SRC_N-1:0] space = ~full_q | send;

  // An event that finds its register still full is dropped
  integer src;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= {SRC_N{1'b0}};
      for (src = 0; src < SRC_N; src = src + 1) begin
        code_q[src]  <= APB_ERR_EVT_NONE;
        array_q[src] <= APB_ARRAY_NONE;
        hart_q[src]  <= {HART_W{1'b0}};
        line_q[src]  <= {LINE_ADDR_W{1'b0}};
      end
      err_evt_valid_o <= 1'b0;
      err_evt_code_o  <= APB_ERR_EVT_NONE;
      err_evt_array_o <= APB_ARRAY_NONE;
      err_evt_hart_o  <= {HART_W{1'b0}};
      err_evt_addr_o  <= {PADDR_W{1'b0}};
    end else begin
      full_q <= (full_q & ~send) | (in_valid & space);
      if (e0_valid_i && space[0]) begin
        code_q[0]  <= e0_code_i;
        array_q[0] <= e0_array_i;
        hart_q[0]  <= {HART_W{1'b0}};
        line_q[0]  <= e0_line_i;
      end
      if (e2_valid_i && space[1]) begin
        code_q[1]  <= e2_code_i;
        array_q[1] <= APB_ARRAY_L1D_DATA;
        hart_q[1]  <= {HART_W{1'b0}};
        line_q[1]  <= e2_line_i;
      end
      if (ef_valid_i && space[2]) begin
        code_q[2]  <= ef_code_i;
        array_q[2] <= APB_ARRAY_NONE;
        hart_q[2]  <= ef_hart_i;
        line_q[2]  <= ef_line_i;
      end
      err_evt_valid_o <= |full_q;
      for (src = SRC_N - 1; src >= 0; src = src - 1) begin
        if (send[src]) begin
          err_evt_code_o  <= code_q[src];
          err_evt_array_o <= array_q[src];
          err_evt_hart_o  <= hart_q[src];
          err_evt_addr_o  <= {line_q[src], {LINE_OFF_W{1'b0}}};
        end
      end
    end
  end

endmodule
