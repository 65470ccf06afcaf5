// APB3 register file with random wait states, standing in for the core

module jc_selftest_apb_slave
  import jc_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_paddr_i,
    input logic [APB_DATA_W-1:0] apb_pwdata_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic apb_pready_o,
    output logic apb_pslverr_o
);

  localparam int REGS = 64;
  localparam int MAX_WAIT = 3;

  logic [APB_DATA_W-1:0] regs[REGS];
  int wait_left;
  int released;
  jc_rng rng;

  initial rng = new(plus_seed(), 64'hA9B);

  function automatic bit mapped(logic [APB_ADDR_W-1:0] addr);
    return addr < APB_ADDR_W'(4 * REGS) && addr[1:0] == 2'b00;
  endfunction

  // Answers the access phase, after a random number of wait states
  function automatic void answer();
    apb_pready_o  <= 1'b1;
    apb_pslverr_o <= !mapped(apb_paddr_i);
    apb_prdata_o  <= (!apb_pwrite_i && mapped(apb_paddr_i)) ? regs[apb_paddr_i[7:2]] : '0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < REGS; i++) regs[i] <= '0;
      wait_left = 0;
      released  = 0;
      apb_pready_o  <= 1'b0;
      apb_pslverr_o <= 1'b0;
      apb_prdata_o  <= '0;
    end else if (released < 2) begin

      // Outputs keep their reset values until the third edge that samples reset released
      released++;
    end else begin
      apb_pready_o  <= 1'b0;
      apb_pslverr_o <= 1'b0;
      if (apb_psel_i && apb_penable_i && apb_pready_o) begin
        if (apb_pwrite_i && mapped(apb_paddr_i)) regs[apb_paddr_i[7:2]] <= apb_pwdata_i;
      end else if (apb_psel_i && !apb_penable_i) begin
        wait_left = rng.below(MAX_WAIT + 1);
        if (wait_left == 0) answer();
      end else if (apb_psel_i && apb_penable_i) begin

        // A transfer kept open through reset is answered here
        wait_left--;
        if (wait_left <= 0) answer();
      end
    end
  end

endmodule
