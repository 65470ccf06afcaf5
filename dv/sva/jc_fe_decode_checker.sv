// Instruction queue checker

module jc_fe_decode_checker #(
    parameter int NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    de_valid_i,
    de_hart_i,
    de_ready_o,
    redirect_valid_i,
    redirect_hart_i,
    flush_valid_i,
    flush_hart_i,
    iq_count_o,
    iq_full_o,
    iq_valid_o,
    ren_pop_hart_i,
    ren_pop_count_i
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam int COUNT_W = $clog2(INSTQ_N + 1);
  localparam int POP_W = $clog2(DECODE_W + 1);

  input logic clk_i;
  input logic rst_ni;
  input logic [DECODE_W-1:0] de_valid_i;
  input logic [HART_W-1:0] de_hart_i;
  input logic [NUM_HARTS-1:0] de_ready_o;
  input logic redirect_valid_i;
  input logic [HART_W-1:0] redirect_hart_i;
  input logic flush_valid_i;
  input logic [HART_W-1:0] flush_hart_i;
  input logic [NUM_HARTS*COUNT_W-1:0] iq_count_o;
  input logic [NUM_HARTS-1:0] iq_full_o;
  input logic [NUM_HARTS*DECODE_W-1:0] iq_valid_o;
  input logic [HART_W-1:0] ren_pop_hart_i;
  input logic [POP_W-1:0] ren_pop_count_i;

  // Fetch fills a group from slot 0
  a_group_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((de_valid_i + 1'b1) & de_valid_i) == '0)
  else $error("jc_fe_decode_checker: fetch group valid %b has a gap", de_valid_i);

  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_hart
    wire [COUNT_W-1:0] count = iq_count_o[hart*COUNT_W+:COUNT_W];
    wire kill = (flush_valid_i && flush_hart_i == HART_W'(hart)) ||
        (redirect_valid_i && redirect_hart_i == HART_W'(hart));
    wire [COUNT_W-1:0] push = (de_valid_i[0] && de_hart_i == HART_W'(hart) && de_ready_o[hart]) ?
        COUNT_W'($countones(
        de_valid_i
    )) : '0;
    wire [COUNT_W-1:0] pop = (ren_pop_hart_i == HART_W'(hart)) ? COUNT_W'(ren_pop_count_i) : '0;
    wire [COUNT_W-1:0] window = (count < DECODE_W) ? count : COUNT_W'(DECODE_W);
    wire [COUNT_W-1:0] next_count = kill ? '0 : count + push - pop;

    // Count and readiness one cycle on
    logic expect_valid_q;
    logic [COUNT_W-1:0] expect_count_q;
    logic kill_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        expect_valid_q <= 1'b0;
        expect_count_q <= '0;
        kill_q <= 1'b0;
      end else begin
        expect_valid_q <= 1'b1;
        expect_count_q <= next_count;
        kill_q <= kill;
      end
    end

    // Rename pops only what the window shows
    a_pop_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop <= window)
    else $error("jc_fe_decode_checker: hart %0d pops %0d of %0d", hart, pop, window);

    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count <= INSTQ_N)
    else $error("jc_fe_decode_checker: hart %0d holds %0d", hart, count);

    a_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni) iq_full_o[hart] == (count == INSTQ_N))
    else $error("jc_fe_decode_checker: hart %0d full flag with %0d", hart, count);

    a_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        de_ready_o[hart] == (expect_valid_q && count <= INSTQ_N - DECODE_W))
    else $error("jc_fe_decode_checker: hart %0d ready with %0d", hart, count);

    a_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        iq_valid_o[hart*DECODE_W+:DECODE_W] == DECODE_W'((1 << window) - 1))
    else
      $error(
          "jc_fe_decode_checker: hart %0d window %b with %0d",
          hart,
          iq_valid_o[hart*DECODE_W+:DECODE_W],
          count
      );

    // Nothing is lost or made up between cycles
    a_count_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni) expect_valid_q |-> count == expect_count_q)
    else
      $error("jc_fe_decode_checker: hart %0d count %0d, expected %0d", hart, count, expect_count_q);

    a_kill_empties :
    assert property (@(posedge clk_i) disable iff (!rst_ni) kill_q |-> count == '0)
    else $error("jc_fe_decode_checker: hart %0d holds %0d after a kill", hart, count);

    c_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) iq_full_o[hart]);

    c_stall :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        de_valid_i[0] && de_hart_i == HART_W'(hart) && !de_ready_o[hart]);
  end

endmodule
