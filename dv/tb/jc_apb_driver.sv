// APB3 driver

module jc_apb_driver
  import jc_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output logic apb_psel_o,
    output logic apb_penable_o,
    output logic apb_pwrite_o,
    output logic [APB_ADDR_W-1:0] apb_paddr_o,
    output logic [APB_DATA_W-1:0] apb_pwdata_o,
    input logic [APB_DATA_W-1:0] apb_prdata_i,
    input logic apb_pready_i,
    input logic apb_pslverr_i
);

  longint unsigned timeout;
  bit busy;

  // Edges seen, and the edge that began the last transfer's setup phase
  longint unsigned edges = 0;
  longint unsigned setup_edge = 0;
  always @(posedge clk_i) edges++;

  // Statistics, read by tests
  longint unsigned stat_transfers = 0;
  longint unsigned stat_wait_states = 0;
  longint unsigned stat_aborted = 0;
  longint unsigned stat_through_reset = 0;

  // Triggered as each access phase begins
  event access_phase;

  initial begin
    timeout = plus_dec("apb_timeout", 2000);
    busy = 1'b0;
    apb_psel_o = 1'b0;
    apb_penable_o = 1'b0;
    apb_pwrite_o = 1'b0;
    apb_paddr_o = '0;
    apb_pwdata_o = '0;
  end

  // One transfer: setup phase, then access phase until PREADY. A transfer stays open through a reset.
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          output bit slverr, output bit done);
    longint unsigned waits;
    bit in_reset;
    while (busy) @(posedge clk_i);
    busy   = 1'b1;
    rdata  = '0;
    slverr = 1'b0;
    done   = 1'b0;
    @(posedge clk_i);
    setup_edge = edges;
    apb_psel_o <= 1'b1;
    apb_penable_o <= 1'b0;
    apb_pwrite_o <= write;
    apb_paddr_o <= addr;
    apb_pwdata_o <= write ? wdata : '0;
    @(posedge clk_i);
    apb_penable_o <= 1'b1;
    -> access_phase;
    waits = 0;
    in_reset = 1'b0;
    while (!done && waits < timeout) begin
      @(posedge clk_i);
      if (!rst_ni) in_reset = 1'b1;
      if (rst_ni && apb_pready_i) begin
        rdata  = apb_prdata_i;
        slverr = apb_pslverr_i;
        done   = 1'b1;
      end else begin
        waits++;
      end
    end
    if (!done)
      $error(
          "jc_apb_driver: no PREADY for %s %h after %0d cycles",
          write ? "write" : "read",
          addr,
          timeout
      );
    apb_psel_o <= 1'b0;
    apb_penable_o <= 1'b0;
    stat_wait_states += waits;
    if (done && in_reset) stat_through_reset++;
    if (done) stat_transfers++;
    else stat_aborted++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output bit slverr, output bit done);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, unused, slverr, done);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output bit slverr, output bit done);
    transfer(1'b0, addr, '0, data, slverr, done);
  endtask

endmodule
