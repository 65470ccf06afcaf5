// jc_iq invariant checkers: age matrices, grants, room, write ports and slot rules

// One queue: age matrix, allocation and room
module jc_iq_queue_checker #(
    parameter int NUM_HARTS = 2,
    parameter int N = 20,
    parameter int NW = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [N-1:0] valid_q,
    input logic [N-1:0] issued_q,
    input logic [N*N-1:0] older,
    input logic [NW-1:0] wr_go,
    input logic [N-1:0] alloc,
    input logic [N-1:0] gnt0,
    input logic [N-1:0] gnt1,
    input logic [N-1:0] rdy,
    input logic [5:0] free_o,
    input logic [NUM_HARTS*6-1:0] used_o
);

  // Age order of the valid entries is a strict total order
  logic age_antisym;
  logic age_trans;

  // Compare whole rows for transitivity: every valid entry younger than j is younger than i
  always_comb begin
    age_antisym = 1'b1;
    age_trans = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (valid_q[i] && older[N*i+i]) age_antisym = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (valid_q[i] && valid_q[j] && (i != j) && (older[N*i+j] == older[N*j+i])) begin
          age_antisym = 1'b0;
        end
        if (valid_q[i] && valid_q[j] && older[N*i+j] &&
            ((older[N*j+:N] & valid_q & ~older[N*i+:N]) != '0)) begin
          age_trans = 1'b0;
        end
      end
    end
  end

  int used_sum;

  always_comb begin
    used_sum = 0;
    for (int h = 0; h < NUM_HARTS; h++) used_sum += int'(used_o[h*6+:6]);
  end

  a_age_antisym :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_antisym)
  else $error("jc_iq_queue_checker: age matrix not antisymmetric");
  a_age_trans :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_trans)
  else $error("jc_iq_queue_checker: age matrix not transitive");
  a_gnt0_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt0))
  else $error("jc_iq_queue_checker: first grant not one-hot");
  a_gnt1_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt1))
  else $error("jc_iq_queue_checker: second grant not one-hot");
  a_gnt_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt0 & gnt1) == '0)
  else $error("jc_iq_queue_checker: both grants on one entry");
  a_gnt_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((gnt0 | gnt1) & ~rdy) == '0)
  else $error("jc_iq_queue_checker: grant of an entry that does not request");
  a_gnt_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((gnt0 | gnt1) & (~valid_q | issued_q)) == '0)
  else $error("jc_iq_queue_checker: grant of a free or issued entry");
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc & valid_q) == '0)
  else $error("jc_iq_queue_checker: allocation into a valid entry");
  a_alloc_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(alloc) == $countones(wr_go))
  else $error("jc_iq_queue_checker: a dispatched micro-op found no entry");
  a_conserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free_o) + used_sum == N)
  else $error("jc_iq_queue_checker: free %0d and used %0d do not add up to %0d", free_o, used_sum, N);
  a_free_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free_o) <= $countones(~valid_q))
  else $error("jc_iq_queue_checker: more entries reported free than are free");

endmodule

// Select: each grant is the oldest entry eligible for it
module jc_iq_pick_checker #(
    parameter int N = 20
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [N*N-1:0] older_i,
    input logic [N-1:0] first_i,
    input logic [N-1:0] second_i,
    input logic [N-1:0] gnt_first_o,
    input logic [N-1:0] gnt_second_o
);

  logic first_ok;
  logic second_ok;

  always_comb begin
    first_ok = ((first_i != '0) == (gnt_first_o != '0)) && ((gnt_first_o & ~first_i) == '0);
    second_ok = (gnt_second_o & ~second_i) == '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (gnt_first_o[i] && first_i[j] && older_i[N*i+j]) first_ok = 1'b0;
        if (gnt_second_o[i] && second_i[j] && !gnt_first_o[j] && older_i[N*i+j]) second_ok = 1'b0;
      end
    end
    if (((second_i & ~gnt_first_o) != '0) && (gnt_second_o == '0)) second_ok = 1'b0;
  end

  a_first_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_ok)
  else $error("jc_iq_pick_checker: first grant is not the oldest eligible entry");
  a_second_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_ok)
  else $error("jc_iq_pick_checker: second grant is not the oldest remaining eligible entry");

endmodule

// Unit: write ports, slot rules, INV completions
module jc_iq_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic p1_wb_valid_i,
    input logic iv1_we,
    input logic p3_wb_valid_i,
    input logic hx_wb_valid_i,
    input logic iv3_we,
    input logic p6_int_wb_valid_i,
    input logic fv_int_we,
    input logic p6_fp_wb_valid_i,
    input logic fv_fp_we,
    input logic [6:0] wb_int_valid_o,
    input logic [55:0] wb_int_preg_o,
    input logic [2:0] wb_fp_valid_o,
    input logic [23:0] wb_fp_preg_o,
    input logic mul_ex,
    input logic div_busy_i,
    input logic div_wb_req_i,
    input logic fdiv_busy_i,
    input logic fdiv_wb_req_i,
    input logic p0_gnt,
    input logic [1:0] p0_g_kind,
    input logic p2_gnt,
    input logic [1:0] p2_g_kind,
    input logic p6_gnt,
    input logic [1:0] p6_g_kind,
    input logic p6_g_inv,
    input logic [1:0] lsu_slot_req_i,
    input logic p4_gnt,
    input logic p5_gnt
);

  // Kind codes of the queues
  localparam logic [1:0] KA_ALU = 2'd0;
  localparam logic [1:0] KB_ALU = 2'd0;
  localparam logic [1:0] KB_DIV = 2'd1;
  localparam logic [1:0] KF_FDIV = 2'd1;

  // No register is written by two ports in one cycle
  logic int_collide;
  logic fp_collide;

  always_comb begin
    int_collide = 1'b0;
    fp_collide = 1'b0;
    for (int a = 0; a < 7; a++) begin
      for (int b = a + 1; b < 7; b++) begin
        if (wb_int_valid_o[a] && wb_int_valid_o[b] && (wb_int_preg_o[a*8+:8] == wb_int_preg_o[b*8+:8]))
          int_collide = 1'b1;
      end
    end
    for (int a = 0; a < 3; a++) begin
      for (int b = a + 1; b < 3; b++) begin
        if (wb_fp_valid_o[a] && wb_fp_valid_o[b] && (wb_fp_preg_o[a*8+:8] == wb_fp_preg_o[b*8+:8]))
          fp_collide = 1'b1;
      end
    end
  end

  a_w1_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p1_wb_valid_i && iv1_we))
  else $error("jc_iq_checker: link and INV completion meet on write port 1");
  a_w3_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({p3_wb_valid_i, hx_wb_valid_i, iv3_we}))
  else $error("jc_iq_checker: two writers meet on write port 3");
  a_w6_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p6_int_wb_valid_i && fv_int_we))
  else $error("jc_iq_checker: FP integer result and INV completion meet on write port 6");
  a_f0_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p6_fp_wb_valid_i && fv_fp_we))
  else $error("jc_iq_checker: FP result and INV completion meet on FP write port 0");
  a_int_reg_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !int_collide)
  else $error("jc_iq_checker: two integer write ports write one register");
  a_fp_reg_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fp_collide)
  else $error("jc_iq_checker: two FP write ports write one register");

  // Slot rules of jc_ex and jc_fp
  wire div_gnt = p2_gnt && (p2_g_kind == KB_DIV);
  wire fdiv_gnt = p6_gnt && (p6_g_kind == KF_FDIV) && !p6_g_inv;

  a_mul_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_ex |-> !(p0_gnt && (p0_g_kind == KA_ALU)))
  else $error("jc_iq_checker: single-cycle grant on P0 in the multiplier's slot");
  a_div_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_wb_req_i |-> !(p2_gnt && (p2_g_kind == KB_ALU)))
  else $error("jc_iq_checker: single-cycle grant on P2 in the divider's slot");
  a_div_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_gnt |-> !div_busy_i && !$past(
      div_gnt, 1
  ) && !$past(
      div_gnt, 2
  ))
  else $error("jc_iq_checker: divide granted against the divider rule");
  a_fdiv_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_wb_req_i |-> !p6_gnt)
  else $error("jc_iq_checker: P6 grant in the FP divider's slot");
  a_fdiv_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_gnt |-> !fdiv_busy_i && !$past(
      fdiv_gnt, 1
  ) && !$past(
      fdiv_gnt, 2
  ))
  else $error("jc_iq_checker: FP divide granted against the divider rule");
  a_p4_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_slot_req_i[0] |-> !p4_gnt)
  else $error("jc_iq_checker: P4 grant while the LSU holds the slot");
  a_p5_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_slot_req_i[1] |-> !p5_gnt)
  else $error("jc_iq_checker: P5 grant while the LSU holds the slot");

endmodule

// Ports: issue rules that the units behind jc_iq rely on, seen at the unit boundary
module jc_iq_port_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic p0_valid_o,
    input logic [3:0] p0_fu_o,
    input logic p1_valid_o,
    input logic [15:0] p1_br_mask_o,
    input logic [3:0] p1_br_tag_o,
    input logic p2_valid_o,
    input logic [3:0] p2_fu_o,
    input logic p3_valid_o,
    input logic hx_valid_o,
    input logic p4_valid_o,
    input logic p5_valid_o,
    input logic p6_valid_o,
    input logic [3:0] p6_fu_o,
    input logic div_busy_i,
    input logic div_wb_req_i,
    input logic fdiv_busy_i,
    input logic fdiv_wb_req_i,
    input logic [1:0] lsu_slot_req_i,
    input logic [5:0] iqa_free_o,
    input logic [5:0] iqb_free_o,
    input logic [5:0] iqm_free_o,
    input logic [5:0] iqf_free_o
);

  // FU classes of jc_uop.vh
  localparam logic [3:0] FU_ALU = 4'd0;
  localparam logic [3:0] FU_MUL = 4'd2;
  localparam logic [3:0] FU_DIV = 4'd3;
  localparam logic [3:0] FU_FPU = 4'd7;
  localparam logic [3:0] FU_FDIV = 4'd8;

  wire p0_alu = p0_valid_o && (p0_fu_o == FU_ALU);
  wire p0_mul = p0_valid_o && (p0_fu_o == FU_MUL);
  wire p2_alu = p2_valid_o && (p2_fu_o == FU_ALU);
  wire p2_div = p2_valid_o && (p2_fu_o == FU_DIV);
  wire p6_fdiv = p6_valid_o && (p6_fu_o == FU_FDIV);

  a_p0_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_valid_o |-> (p0_alu || p0_mul))
  else $error("jc_iq_port_checker: P0 carries FU class %0d", p0_fu_o);
  a_p2_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_valid_o |-> (p2_alu || p2_div))
  else $error("jc_iq_port_checker: P2 carries FU class %0d", p2_fu_o);
  a_p6_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p6_valid_o |-> ((p6_fu_o == FU_FPU) || p6_fdiv))
  else $error("jc_iq_port_checker: P6 carries FU class %0d", p6_fu_o);
  a_p1_own_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p1_valid_o |-> !p1_br_mask_o[p1_br_tag_o])
  else $error("jc_iq_port_checker: a branch carries its own snapshot bit");
  a_p3_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(p3_valid_o && hx_valid_o))
  else $error("jc_iq_port_checker: P3 and the head port in one cycle");

  // Write slots of the multiplier, the divider and the FP divider
  a_mul_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_mul |-> ##2 !p0_alu)
  else $error("jc_iq_port_checker: ALU micro-op in the multiplier's P0 slot");
  a_div_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_wb_req_i |-> ##2 !p2_alu)
  else $error("jc_iq_port_checker: ALU micro-op in the divider's P2 slot");
  a_div_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p2_div |-> !$past(div_busy_i, 2) && !$past(p2_div, 1) && !$past(p2_div, 2))
  else $error("jc_iq_port_checker: divide issued against the divider rule");
  a_fdiv_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fdiv_wb_req_i |-> ##2 !p6_valid_o)
  else $error("jc_iq_port_checker: P6 micro-op in the FP divider's slot");
  a_fdiv_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p6_fdiv |-> !$past(fdiv_busy_i, 2) && !$past(p6_fdiv, 1) && !$past(p6_fdiv, 2))
  else $error("jc_iq_port_checker: FP divide issued against the divider rule");

  // LSU slot requests
  a_p4_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_slot_req_i[0] |-> ##2 !p4_valid_o)
  else $error("jc_iq_port_checker: P4 micro-op in a slot the LSU requested");
  a_p5_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_slot_req_i[1] |-> ##2 !p5_valid_o)
  else $error("jc_iq_port_checker: P5 micro-op in a slot the LSU requested");

  // Room never above the queue sizes
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (iqa_free_o <= 6'd20) && (iqb_free_o <= 6'd20) && (iqm_free_o <= 6'd24) && (iqf_free_o <= 6'd20))
  else $error("jc_iq_port_checker: a free count above its queue size");

endmodule
