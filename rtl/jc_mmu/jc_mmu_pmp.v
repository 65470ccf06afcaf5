// PMP registers of every hart

module jc_mmu_pmp #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    wr_valid_i,
    wr_hart_i,
    wr_addr_i,
    wr_data_i,
    rd_hart_i,
    rd_addr_i,
    rd_data_o,
    state_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_mmu_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // CSR write from jc_rob
  input wire wr_valid_i;
  input wire [HART_W-1:0] wr_hart_i;
  input wire [CSR_W-1:0] wr_addr_i;
  input wire [XLEN-1:0] wr_data_i;

  // CSR read
  input wire [HART_W-1:0] rd_hart_i;
  input wire [CSR_W-1:0] rd_addr_i;
  output reg [XLEN-1:0] rd_data_o;

  // Configuration, address and NAPOT mask of every entry
  output wire [NUM_HARTS*PMP_HART_W-1:0] state_o;

  localparam CFG_GROUP = 8;
  localparam ENTRY_N = NUM_HARTS * PMP_N;

  reg [ ENTRY_N*PMP_CFG_W-1:0] cfg_q;
  reg [ENTRY_N*PMP_ADDR_W-1:0] addr_q;
  reg [ENTRY_N*PMP_ADDR_W-1:0] mask_q;

  // Mark the address bits that a NAPOT region ignores
  function [PMP_ADDR_W-1:0] napot_mask;
    input [PMP_ADDR_W-1:0] addr;
    integer j;
    begin
      napot_mask[0] = 1'b1;
      for (j = 1; j < PMP_ADDR_W; j = j + 1) begin
        napot_mask[j] = napot_mask[j-1] && addr[j-1];
      end
    end
  endfunction

  // Drop the reserved bits and the reserved W-without-R encoding
  function [PMP_CFG_W-1:0] cfg_legal;
    input [PMP_CFG_W-1:0] value;
    begin
      cfg_legal = value & 8'b1001_1111;
      if (!value[PMP_CFG_R]) cfg_legal[PMP_CFG_WR] = 1'b0;
    end
  endfunction

  // Write enables, held off by locked entries
  reg [ENTRY_N-1:0] cfg_we;
  reg [ENTRY_N-1:0] addr_we;
  reg hart_hit;
  reg locked;
  reg next_tor_locked;
  integer h;
  integer i;
  integer n;

  always @(*) begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      for (i = 0; i < PMP_N; i = i + 1) begin
        n = h * PMP_N + i;
        hart_hit = wr_valid_i && (NUM_HARTS == 1 || wr_hart_i == h[HART_W-1:0]);
        locked = cfg_q[n*PMP_CFG_W+PMP_CFG_L];
        if (i < PMP_N - 1) begin
          next_tor_locked = cfg_q[(n+1)*PMP_CFG_W+PMP_CFG_L] &&
              (cfg_q[(n+1)*PMP_CFG_W+PMP_CFG_A_LSB+:2] == PMP_A_TOR);
        end else begin
          next_tor_locked = 1'b0;
        end
        cfg_we[n] = hart_hit && !locked &&
            (wr_addr_i == ((i < CFG_GROUP) ? CSR_PMPCFG0 : CSR_PMPCFG2));
        addr_we[n] = hart_hit && !locked && !next_tor_locked &&
            (wr_addr_i == CSR_PMPADDR0 + i[CSR_W-1:0]);
      end
    end
  end

  wire [PMP_ADDR_W-1:0] wr_mask = napot_mask(wr_data_i[PMP_ADDR_W-1:0]);

  // Registers
  integer w;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q  <= {ENTRY_N * PMP_CFG_W{1'b0}};
      addr_q <= {ENTRY_N * PMP_ADDR_W{1'b0}};
      mask_q <= {ENTRY_N{{(PMP_ADDR_W - 1) {1'b0}}, 1'b1}};
    end else begin
      for (w = 0; w < ENTRY_N; w = w + 1) begin
        if (cfg_we[w]) begin
          cfg_q[w*PMP_CFG_W+:PMP_CFG_W] <=
              cfg_legal(wr_data_i[(w&(CFG_GROUP-1))*PMP_CFG_W+:PMP_CFG_W]);
        end
        if (addr_we[w]) begin
          addr_q[w*PMP_ADDR_W+:PMP_ADDR_W] <= wr_data_i[PMP_ADDR_W-1:0];
          mask_q[w*PMP_ADDR_W+:PMP_ADDR_W] <= wr_mask;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < ENTRY_N; g = g + 1) begin : g_state
      assign state_o[g*PMP_ENTRY_W+:PMP_ENTRY_W] = {
        mask_q[g*PMP_ADDR_W+:PMP_ADDR_W],
        addr_q[g*PMP_ADDR_W+:PMP_ADDR_W],
        cfg_q[g*PMP_CFG_W+:PMP_CFG_W]
      };
    end
  endgenerate

  // Read one CSR
  wire [MAX_HARTS*PMP_N*PMP_CFG_W-1:0] cfg_all = {
    {(MAX_HARTS - NUM_HARTS) * PMP_N * PMP_CFG_W{1'b0}}, cfg_q
  };
  wire [MAX_HARTS*PMP_N*PMP_ADDR_W-1:0] addr_all = {
    {(MAX_HARTS - NUM_HARTS) * PMP_N * PMP_ADDR_W{1'b0}}, addr_q
  };
  wire [PMP_N*PMP_CFG_W-1:0] rd_cfg = rd_hart_i[0] ? cfg_all[PMP_N*PMP_CFG_W+:PMP_N*PMP_CFG_W] :
      cfg_all[0+:PMP_N*PMP_CFG_W];
  wire [PMP_N*PMP_ADDR_W-1:0] rd_addr = rd_hart_i[0] ? addr_all[PMP_N*PMP_ADDR_W+:PMP_N*PMP_ADDR_W] :
      addr_all[0+:PMP_N*PMP_ADDR_W];
  integer r;

  always @(*) begin
    rd_data_o = {XLEN{1'b0}};
    for (r = 0; r < PMP_N; r = r + 1) begin
      if (rd_addr_i == ((r < CFG_GROUP) ? CSR_PMPCFG0 : CSR_PMPCFG2)) begin
        rd_data_o[(r&(CFG_GROUP-1))*PMP_CFG_W+:PMP_CFG_W] = rd_cfg[r*PMP_CFG_W+:PMP_CFG_W];
      end
      if (rd_addr_i == CSR_PMPADDR0 + r[CSR_W-1:0]) begin
        rd_data_o[PMP_ADDR_W-1:0] = rd_addr[r*PMP_ADDR_W+:PMP_ADDR_W];
      end
    end
  end

endmodule
