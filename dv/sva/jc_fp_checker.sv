// jc_fp handshake and slot checker

module jc_fp_checker (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    p6_valid_i,
    p6_fu_i,
    p6_op_i,
    p6_hart_i,
    p6_br_mask_i,
    p6_fp_cmp_valid_o,
    p6_fp_wb_valid_o,
    p6_fp_wb_prd_o,
    p6_fp_hart_o,
    p6_int_cmp_valid_o,
    p6_int_wb_valid_o,
    p6_int_wb_prd_o,
    p6_int_hart_o,
    pipe_fp_wkup_valid_o,
    pipe_int_wkup_valid_o,
    pipe_wkup_prd_o,
    int_wb_req_o,
    fdiv_busy_o,
    fdiv_wb_req_o,
    fdiv_wkup_valid_o,
    fdiv_wkup_prd_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  // Longest divide from EX to write-back, and the busy part of it
  localparam int FDIV_LATENCY_MAX = 33;
  localparam int FDIV_BUSY_MAX = FDIV_LATENCY_MAX - 4;

  input wire clk_i;
  input wire rst_ni;
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire p6_valid_i;
  input wire [FU_W-1:0] p6_fu_i;
  input wire [OP_W-1:0] p6_op_i;
  input wire [HART_W-1:0] p6_hart_i;
  input wire [BR_MASK_W-1:0] p6_br_mask_i;
  input wire p6_fp_cmp_valid_o;
  input wire p6_fp_wb_valid_o;
  input wire [PREG_W-1:0] p6_fp_wb_prd_o;
  input wire [HART_W-1:0] p6_fp_hart_o;
  input wire p6_int_cmp_valid_o;
  input wire p6_int_wb_valid_o;
  input wire [PREG_W-1:0] p6_int_wb_prd_o;
  input wire [HART_W-1:0] p6_int_hart_o;
  input wire pipe_fp_wkup_valid_o;
  input wire pipe_int_wkup_valid_o;
  input wire [PREG_W-1:0] pipe_wkup_prd_o;
  input wire int_wb_req_o;
  input wire fdiv_busy_o;
  input wire fdiv_wb_req_o;
  input wire fdiv_wkup_valid_o;
  input wire [PREG_W-1:0] fdiv_wkup_prd_o;

  wire any_kill = (brk_valid_i && brk_mispredict_i) || flush_valid_i;
  wire p6_int_op = (p6_op_i == OP_FP_EQ) || (p6_op_i == OP_FP_LT) || (p6_op_i == OP_FP_LE) ||
      (p6_op_i == OP_FP_CLASS) || (p6_op_i == OP_FP_MV_X_F) || (p6_op_i == OP_FP_CVT_I_F);
  wire p6_fpu_in = p6_valid_i && (p6_fu_i == FU_FPU);
  wire p6_fdiv_in = p6_valid_i && (p6_fu_i == FU_FDIV);
  wire p6_fp_dest_in = p6_fpu_in && !p6_int_op;
  wire p6_int_dest_in = p6_fpu_in && p6_int_op;
  wire p6_killed_in = (brk_valid_i && brk_mispredict_i && p6_br_mask_i[brk_tag_i]) ||
      (flush_valid_i && (flush_hart_i == p6_hart_i));

  // Kills seen in the last eight cycles, this one included
  logic [7:0] kill_hist;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_hist <= '0;
    end else begin
      kill_hist <= {kill_hist[6:0], any_kill};
    end
  end

  wire [7:0] kills_upto_now = {kill_hist[6:0], any_kill};

  // Issue side: class and operation codes
  a_p6_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p6_valid_i |-> (p6_fpu_in || p6_fdiv_in))
  else $error("jc_fp_checker: P6 carries FU class %0d", p6_fu_i);
  a_p6_fpu_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p6_fpu_in |-> (p6_op_i <= OP_FP_CVT_F_I))
  else $error("jc_fp_checker: undefined FP operation %0d", p6_op_i);
  a_p6_fdiv_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p6_fdiv_in |-> (p6_op_i <= OP_FDIV_SQRT))
  else $error("jc_fp_checker: undefined divide operation %0d", p6_op_i);

  // Issue side: the FP write slot that the divider reserved
  a_fdiv_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_wb_req_o |-> ##2 !p6_fp_dest_in)
  else $error("jc_fp_checker: FP-result operation issued into the divider's slot");

  // Issue side: divider handshake
  a_fdiv_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p6_fdiv_in |-> !$past(
      fdiv_busy_o, 2
  ) && !$past(
      p6_fdiv_in, 1
  ) && !$past(
      p6_fdiv_in, 2
  ))
  else $error("jc_fp_checker: divide issued while the divider was busy");

  // Divider: busy after an accept, bounded, then one request and one completion
  a_fdiv_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p6_fdiv_in && !p6_killed_in |=> fdiv_busy_o)
  else $error("jc_fp_checker: divider not busy after accepting a divide");
  a_fdiv_busy_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      fdiv_busy_o
  ) |-> ##[1:FDIV_BUSY_MAX] !fdiv_busy_o)
  else $error("jc_fp_checker: divider busy too long");
  a_fdiv_req_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_wb_req_o |=> !fdiv_wb_req_o)
  else $error("jc_fp_checker: fdiv_wb_req_o longer than one cycle");
  a_fdiv_req_in_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_wb_req_o |-> fdiv_busy_o)
  else $error("jc_fp_checker: divider slot request outside its busy time");
  a_fdiv_busy_to_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      fdiv_busy_o
  ) && (kill_hist[3:0] == 4'd0) |-> $past(
      fdiv_wb_req_o, 4
  ))
  else $error("jc_fp_checker: busy fell without a slot request four cycles earlier");
  a_fdiv_req_to_cmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fdiv_wb_req_o |-> ##7 (p6_fp_cmp_valid_o || (kills_upto_now != 8'd0)))
  else $error("jc_fp_checker: divider slot request without a completion seven cycles later");
  a_fdiv_wkup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fdiv_wkup_valid_o ##1 !any_kill ##1 !any_kill |->
      p6_fp_wb_valid_o && (p6_fp_wb_prd_o == $past(
      fdiv_wkup_prd_o, 2
  )))
  else $error("jc_fp_checker: divide wakeup not followed by its write-back");

  // Pipeline: integer slot request and wakeups
  a_int_req_to_cmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int_wb_req_o |-> ##3 (p6_int_cmp_valid_o || (kills_upto_now[3:0] != 4'd0)))
  else $error("jc_fp_checker: integer slot request without a completion three cycles later");
  a_int_req_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int_wb_req_o |-> $past(p6_int_dest_in, 2))
  else $error("jc_fp_checker: integer slot request without an integer-result operation");
  a_pipe_fp_wkup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_fp_wkup_valid_o ##1 !any_kill ##1 !any_kill |->
      p6_fp_wb_valid_o && (p6_fp_wb_prd_o == $past(
      pipe_wkup_prd_o, 2
  )))
  else $error("jc_fp_checker: FP wakeup not followed by its write-back");
  a_pipe_int_wkup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_int_wkup_valid_o ##1 !any_kill ##1 !any_kill |->
      p6_int_wb_valid_o && (p6_int_wb_prd_o == $past(
      pipe_wkup_prd_o, 2
  )))
  else $error("jc_fp_checker: integer wakeup not followed by its write-back");
  a_pipe_wkup_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pipe_fp_wkup_valid_o && pipe_int_wkup_valid_o))
  else $error("jc_fp_checker: two pipeline wakeups in one cycle");

  // Every completion has an owner
  a_int_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p6_int_cmp_valid_o |-> $past(
      int_wb_req_o, 3
  ) && $past(
      p6_int_dest_in, 5
  ))
  else $error("jc_fp_checker: integer completion without an integer-result operation");
  a_fp_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p6_fp_cmp_valid_o |-> $past(
      p6_fp_dest_in, 5
  ) || $past(
      fdiv_wb_req_o, 7
  ))
  else $error("jc_fp_checker: FP completion without an operation or a reserved slot");

  // Write-back only with completion
  a_wb_cmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!p6_fp_wb_valid_o || p6_fp_cmp_valid_o) && (!p6_int_wb_valid_o || p6_int_cmp_valid_o))
  else $error("jc_fp_checker: write-back without completion");

  // A flushed hart completes nothing in the flush cycle
  a_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_i |->
      !(p6_fp_cmp_valid_o && (p6_fp_hart_o == flush_hart_i)) &&
      !(p6_int_cmp_valid_o && (p6_int_hart_o == flush_hart_i)))
  else $error("jc_fp_checker: completion of a hart flushed in the same cycle");

  // Nothing is active in reset
  a_reset_quiet :
  assert property (@(posedge clk_i)
      !rst_ni |-> !p6_fp_cmp_valid_o && !p6_int_cmp_valid_o && !fdiv_busy_o && !fdiv_wb_req_o &&
      !int_wb_req_o && !pipe_fp_wkup_valid_o && !pipe_int_wkup_valid_o && !fdiv_wkup_valid_o)
  else $error("jc_fp_checker: output active in reset");

  c_fdiv_req :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fdiv_wb_req_o);
  c_fdiv_killed_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fdiv_busy_o && any_kill ##1 !fdiv_busy_o);
  c_int_req :
  cover property (@(posedge clk_i) disable iff (!rst_ni) int_wb_req_o);
  c_both_ports :
  cover property (@(posedge clk_i) disable iff (!rst_ni) p6_fp_cmp_valid_o && p6_int_cmp_valid_o);

endmodule
