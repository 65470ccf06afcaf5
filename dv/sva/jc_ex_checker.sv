// jc_ex handshake and slot checker

module jc_ex_checker (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    p0_valid_i,
    p0_fu_i,
    p0_hart_i,
    p0_br_mask_i,
    p1_valid_i,
    p1_op_i,
    p1_call_i,
    p1_ret_i,
    p1_br_mask_i,
    p1_br_tag_i,
    p2_valid_i,
    p2_fu_i,
    p2_hart_i,
    p2_br_mask_i,
    p3_valid_i,
    p0_wb_valid_o,
    p0_wb_prd_o,
    p0_cmp_valid_o,
    p0_hart_o,
    p1_wb_valid_o,
    p1_cmp_valid_o,
    p1_hart_o,
    p2_wb_valid_o,
    p2_wb_prd_o,
    p2_cmp_valid_o,
    p2_hart_o,
    p3_wb_valid_o,
    p3_cmp_valid_o,
    p3_hart_o,
    res_valid_o,
    res_hart_o,
    res_kind_o,
    mul_wkup_valid_o,
    mul_wkup_prd_o,
    div_busy_o,
    div_wb_req_o,
    div_wkup_valid_o,
    div_wkup_prd_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  // Longest divide from EX to write-back, and the busy part of it
  localparam int DIV_LATENCY_MAX = 35;
  localparam int DIV_BUSY_MAX = DIV_LATENCY_MAX - 4;

  input wire clk_i;
  input wire rst_ni;
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire p0_valid_i;
  input wire [FU_W-1:0] p0_fu_i;
  input wire [HART_W-1:0] p0_hart_i;
  input wire [BR_MASK_W-1:0] p0_br_mask_i;
  input wire p1_valid_i;
  input wire [OP_W-1:0] p1_op_i;
  input wire p1_call_i;
  input wire p1_ret_i;
  input wire [BR_MASK_W-1:0] p1_br_mask_i;
  input wire [BR_TAG_W-1:0] p1_br_tag_i;
  input wire p2_valid_i;
  input wire [FU_W-1:0] p2_fu_i;
  input wire [HART_W-1:0] p2_hart_i;
  input wire [BR_MASK_W-1:0] p2_br_mask_i;
  input wire p3_valid_i;
  input wire p0_wb_valid_o;
  input wire [PREG_W-1:0] p0_wb_prd_o;
  input wire p0_cmp_valid_o;
  input wire [HART_W-1:0] p0_hart_o;
  input wire p1_wb_valid_o;
  input wire p1_cmp_valid_o;
  input wire [HART_W-1:0] p1_hart_o;
  input wire p2_wb_valid_o;
  input wire [PREG_W-1:0] p2_wb_prd_o;
  input wire p2_cmp_valid_o;
  input wire [HART_W-1:0] p2_hart_o;
  input wire p3_wb_valid_o;
  input wire p3_cmp_valid_o;
  input wire [HART_W-1:0] p3_hart_o;
  input wire res_valid_o;
  input wire [HART_W-1:0] res_hart_o;
  input wire [BR_KIND_W-1:0] res_kind_o;
  input wire mul_wkup_valid_o;
  input wire [PREG_W-1:0] mul_wkup_prd_o;
  input wire div_busy_o;
  input wire div_wb_req_o;
  input wire div_wkup_valid_o;
  input wire [PREG_W-1:0] div_wkup_prd_o;

  wire p1_jump_in = (p1_op_i == OP_BR_JAL) || (p1_op_i == OP_BR_JALR);
  wire [BR_KIND_W-1:0] p1_kind_in = !p1_jump_in ? BR_KIND_COND : p1_call_i ? BR_KIND_CALL :
      p1_ret_i ? BR_KIND_RET : BR_KIND_JUMP;
  wire p0_alu_in = p0_valid_i && (p0_fu_i == FU_ALU);
  wire p0_mul_in = p0_valid_i && (p0_fu_i == FU_MUL);
  wire p2_alu_in = p2_valid_i && (p2_fu_i == FU_ALU);
  wire p2_div_in = p2_valid_i && (p2_fu_i == FU_DIV);
  wire any_kill = (brk_valid_i && brk_mispredict_i) || flush_valid_i;
  wire p2_killed_in = (brk_valid_i && brk_mispredict_i && p2_br_mask_i[brk_tag_i]) ||
      (flush_valid_i && (flush_hart_i == p2_hart_i));

  // Issue side: port classes
  a_p0_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_valid_i |-> (p0_alu_in || p0_mul_in))
  else $error("jc_ex_checker: P0 carries FU class %0d", p0_fu_i);
  a_p2_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_valid_i |-> (p2_alu_in || p2_div_in))
  else $error("jc_ex_checker: P2 carries FU class %0d", p2_fu_i);
  a_p1_own_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_valid_i |-> !p1_br_mask_i[p1_br_tag_i])
  else $error("jc_ex_checker: a branch carries its own snapshot bit in its mask");

  // Issue side: write-back slot reservation
  a_mul_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_mul_in |-> ##2 !p0_alu_in)
  else $error("jc_ex_checker: ALU operation issued into a reserved P0 slot");
  a_div_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_wb_req_o |-> ##2 !p2_alu_in)
  else $error("jc_ex_checker: ALU operation issued into a reserved P2 slot");

  // Issue side: divider handshake
  a_div_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_div_in |-> !$past(
      div_busy_o, 2
  ) && !$past(
      p2_div_in, 1
  ) && !$past(
      p2_div_in, 2
  ))
  else $error("jc_ex_checker: divide issued while the divider was busy");

  // Multiplier slot request and wakeup
  a_mul_wkup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_wkup_valid_o ##1 !any_kill ##1 !any_kill |->
      p0_wb_valid_o && (p0_wb_prd_o == $past(
      mul_wkup_prd_o, 2
  )))
  else $error("jc_ex_checker: multiply wakeup not followed by its write-back");

  // Divider busy, request and wakeup
  a_div_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_div_in && !p2_killed_in |=> div_busy_o)
  else $error("jc_ex_checker: divider not busy after accepting a divide");
  a_div_busy_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      div_busy_o
  ) |-> ##[1:DIV_BUSY_MAX] !div_busy_o)
  else $error("jc_ex_checker: divider busy too long");
  a_div_req_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_wb_req_o |-> !div_busy_o ##1 !div_wb_req_o)
  else $error("jc_ex_checker: div_wb_req_o longer than one cycle or during busy");
  a_div_busy_to_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      div_busy_o
  ) && !$past(
      any_kill
  ) |-> div_wb_req_o)
  else $error("jc_ex_checker: busy fell without a write-back request");
  a_div_wkup_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_wkup_valid_o |-> $past(div_wb_req_o))
  else $error("jc_ex_checker: divide wakeup without a request one cycle before");
  a_div_wkup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      div_wkup_valid_o ##1 !any_kill ##1 !any_kill |->
      p2_wb_valid_o && (p2_wb_prd_o == $past(
      div_wkup_prd_o, 2
  )))
  else $error("jc_ex_checker: divide wakeup not followed by its write-back");

  // Every completion has an owner of its slot
  a_p0_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_cmp_valid_o |-> $past(
      p0_alu_in
  ) || $past(
      p0_mul_in, 3
  ))
  else $error("jc_ex_checker: P0 completion without an ALU operation or a reserved slot");
  a_p2_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_cmp_valid_o |-> $past(
      p2_alu_in
  ) || $past(
      div_wb_req_o, 3
  ))
  else $error("jc_ex_checker: P2 completion without an ALU operation or a reserved slot");
  a_p1_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (p1_cmp_valid_o || res_valid_o) |-> $past(
      p1_valid_i
  ))
  else $error("jc_ex_checker: P1 completion without a branch");
  a_p3_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p3_cmp_valid_o |-> $past(p3_valid_i))
  else $error("jc_ex_checker: P3 completion without an operation");

  // Write-back only with completion
  a_wb_cmp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!p0_wb_valid_o || p0_cmp_valid_o) && (!p1_wb_valid_o || p1_cmp_valid_o) &&
      (!p2_wb_valid_o || p2_cmp_valid_o) && (!p3_wb_valid_o || p3_cmp_valid_o))
  else $error("jc_ex_checker: write-back without completion");

  // A flushed hart completes nothing in the flush cycle
  a_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_i |->
      !(p0_cmp_valid_o && (p0_hart_o == flush_hart_i)) &&
      !(p1_cmp_valid_o && (p1_hart_o == flush_hart_i)) &&
      !(p2_cmp_valid_o && (p2_hart_o == flush_hart_i)) &&
      !(p3_cmp_valid_o && (p3_hart_o == flush_hart_i)) &&
      !(res_valid_o && (res_hart_o == flush_hart_i)))
  else $error("jc_ex_checker: completion of a hart flushed in the same cycle");

  // Nothing completes in reset
  a_reset_quiet :
  assert property (@(posedge clk_i)
      !rst_ni |-> !p0_cmp_valid_o && !p1_cmp_valid_o && !p2_cmp_valid_o && !p3_cmp_valid_o &&
      !res_valid_o && !div_busy_o && !div_wb_req_o && !mul_wkup_valid_o && !div_wkup_valid_o)
  else $error("jc_ex_checker: output active in reset");

  c_div_req :
  cover property (@(posedge clk_i) disable iff (!rst_ni) div_wb_req_o);
  c_div_killed_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) div_busy_o && any_kill ##1 !div_busy_o);
  c_mul_wkup :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mul_wkup_valid_o);

  // Branch kind of the resolution
  a_res_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_o |-> res_kind_o == $past(p1_kind_in))
  else $error("jc_ex_checker: res_kind_o %0d does not match the branch", res_kind_o);

endmodule
