// Fetch checker

module jc_fe_checker #(
    parameter int NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    fe_rd_req_valid_o,
    fe_rd_req_ready_i,
    fe_rd_req_hart_o,
    fe_rd_req_line_o,
    fe_fill_valid_i,
    fe_fill_hart_i,
    fe_fill_last_i,
    bi_inv_valid_i,
    bi_inv_slot_i,
    bi_inv_line_i,
    bi_fe_done_valid_o,
    bi_fe_done_slot_o,
    fencei_req_i,
    fencei_done_o,
    itw_req_valid_o,
    itw_req_ready_i,
    itw_req_hart_o,
    itw_req_vpn_o,
    ra_fetch_stop_i,
    wfi_stop_i,
    bp_f1_valid_o,
    bp_f1_hart_o,
    bp_f3_valid_o,
    f3_valid_q,
    f3_pc_q,
    strad_in,
    de_valid,
    miss_busy,
    miss_start,
    f2_hart_q,
    f2_live,
    f2_hit,
    f2_srv_hit,
    srv_valid,
    srv_take,
    way_hit,
    l1i_rd_en,
    l1i_wr_en,
    l1i_valid_q,
    ins_valid,
    ins_go,
    fill_noins,
    fill_v_q,
    fill_hart_q,
    f0_elig,
    f0_go,
    f0_pick,
    f0_yield_now,
    f2_next,
    bp_f2_taken_i,
    f2_pc_q,
    bp_f1_pc_o,
    ra_active_i,
    iq_count_o,
    be_icount_i,
    miss_line,
    miss_way,
    de_ready,
    de_hart,
    kill
);

  `include "jc_params.vh"

  localparam int LINE_W = 34;
  localparam int VALID_N = 512;

  input logic clk_i;
  input logic rst_ni;
  input logic fe_rd_req_valid_o;
  input logic fe_rd_req_ready_i;
  input logic [HART_W-1:0] fe_rd_req_hart_o;
  input logic [LINE_W-1:0] fe_rd_req_line_o;
  input logic fe_fill_valid_i;
  input logic [HART_W-1:0] fe_fill_hart_i;
  input logic fe_fill_last_i;
  input logic bi_inv_valid_i;
  input logic [1:0] bi_inv_slot_i;
  input logic [LINE_W-1:0] bi_inv_line_i;
  input logic bi_fe_done_valid_o;
  input logic [1:0] bi_fe_done_slot_o;
  input logic fencei_req_i;
  input logic fencei_done_o;
  input logic itw_req_valid_o;
  input logic itw_req_ready_i;
  input logic [HART_W-1:0] itw_req_hart_o;
  input logic [26:0] itw_req_vpn_o;
  input logic [NUM_HARTS-1:0] ra_fetch_stop_i;
  input logic [NUM_HARTS-1:0] wfi_stop_i;
  input logic bp_f1_valid_o;
  input logic [HART_W-1:0] bp_f1_hart_o;
  input logic bp_f3_valid_o;
  input logic f3_valid_q;
  input logic [PC_W-1:0] f3_pc_q;
  input logic strad_in;
  input logic [DECODE_W-1:0] de_valid;
  input logic [NUM_HARTS-1:0] miss_busy;
  input logic miss_start;
  input logic [HART_W-1:0] f2_hart_q;
  input logic f2_live;
  input logic f2_hit;
  input logic f2_srv_hit;
  input logic [NUM_HARTS-1:0] srv_valid;
  input logic [NUM_HARTS-1:0] srv_take;
  input logic [3:0] way_hit;
  input logic l1i_rd_en;
  input logic l1i_wr_en;
  input logic [VALID_N-1:0] l1i_valid_q;
  input logic ins_valid;
  input logic ins_go;
  input logic fill_noins;
  input logic fill_v_q;
  input logic [HART_W-1:0] fill_hart_q;
  input logic [NUM_HARTS-1:0] f0_elig;
  input logic f0_go;
  input logic [HART_W-1:0] f0_pick;
  input logic f0_yield_now;
  input logic f2_next;
  input logic bp_f2_taken_i;
  input logic [PC_W-1:0] f2_pc_q;
  input logic [PC_W-2:0] bp_f1_pc_o;
  input logic [NUM_HARTS-1:0] ra_active_i;
  input logic [NUM_HARTS*6-1:0] iq_count_o;
  input logic [NUM_HARTS*7-1:0] be_icount_i;
  input logic [NUM_HARTS*LINE_W-1:0] miss_line;
  input logic [NUM_HARTS*2-1:0] miss_way;
  input logic [NUM_HARTS-1:0] de_ready;
  input logic [HART_W-1:0] de_hart;
  input logic [NUM_HARTS-1:0] kill;

  // Requests hold until taken
  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fe_rd_req_valid_o && !fe_rd_req_ready_i |=>
      fe_rd_req_valid_o && $stable(
      fe_rd_req_hart_o
  ) && $stable(
      fe_rd_req_line_o
  ))
  else $error("jc_fe_checker: L1I read request changed before it was taken");

  a_itw_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      itw_req_valid_o && !itw_req_ready_i |=>
      itw_req_valid_o && $stable(
      itw_req_hart_o
  ) && $stable(
      itw_req_vpn_o
  ))
  else $error("jc_fe_checker: ITLB miss request changed before it was taken");

  // Completions of the back-invalidate and FENCE.I
  a_bi_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bi_inv_valid_i |=> bi_fe_done_valid_o && bi_fe_done_slot_o == $past(
      bi_inv_slot_i
  ))
  else $error("jc_fe_checker: back-invalidate not completed in the next cycle");

  a_bi_done_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bi_fe_done_valid_o |-> $past(
      bi_inv_valid_i
  ))
  else $error("jc_fe_checker: back-invalidate completion without a request");

  a_fencei_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fencei_done_o == $past(fencei_req_i))
  else $error("jc_fe_checker: FENCE.I completion not one cycle after its request");

  a_fencei_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fencei_req_i |=> l1i_valid_q == '0)
  else $error("jc_fe_checker: L1I holds a valid line after FENCE.I");

  // The array port is never read and written in one cycle
  a_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(l1i_rd_en && l1i_wr_en))
  else $error("jc_fe_checker: L1I read and fill write in one cycle");

  // A fill met by a back-invalidate of its line or a FENCE.I is never installed
  logic [NUM_HARTS-1:0] drop_q;
  logic [NUM_HARTS-1:0] drop_now;

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_drop
    assign drop_now[h] = miss_busy[h] && (fencei_req_i ||
        (bi_inv_valid_i && bi_inv_line_i == miss_line[h*LINE_W+:LINE_W]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) drop_q[h] <= 1'b0;
      else if (miss_start && f2_hart_q == HART_W'(h)) drop_q[h] <= 1'b0;
      else if (drop_now[h]) drop_q[h] <= 1'b1;
    end
  end

  a_noinstall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ins_valid |-> !drop_q[fill_hart_q] && !drop_now[fill_hart_q])
  else $error("jc_fe_checker: install of a fill that must be dropped");

  a_noinstall_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_valid |-> !fill_noins)
  else $error("jc_fe_checker: install of a fill marked not to install");

  c_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_v_q && drop_q[fill_hart_q]);

  // At most one way hits, and none where a kept block stands in
  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_hit && !f2_srv_hit |-> $onehot(way_hit))
  else $error("jc_fe_checker: several L1I ways hit, %b", way_hit);

  a_srv_no_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_srv_hit |-> f2_hit && way_hit == '0)
  else $error("jc_fe_checker: kept block used while a way hits, %b", way_hit);

  // A kept block comes only from a dropped fill of a miss with no kill of its hart since it
  // started, and is delivered at most once
  logic [NUM_HARTS-1:0] killed_q;
  logic [NUM_HARTS-1:0] taken_q;
  logic [NUM_HARTS-1:0] srv_prev_q;

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_srv
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        killed_q[h] <= 1'b0;
        taken_q[h] <= 1'b0;
        srv_prev_q[h] <= 1'b0;
      end else begin
        srv_prev_q[h] <= srv_valid[h];
        if (miss_start && f2_hart_q == HART_W'(h)) begin
          killed_q[h] <= 1'b0;
          taken_q[h] <= 1'b0;
        end else begin
          if (kill[h]) killed_q[h] <= 1'b1;
          if (srv_take[h]) taken_q[h] <= 1'b1;
        end
      end
    end

    a_srv_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        srv_valid[h] && !srv_prev_q[h] |-> $past(drop_q[h] || drop_now[h]) && !killed_q[h])
    else $error("jc_fe_checker: block kept for hart %0d from a fill that was not dropped", h);

    a_srv_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) srv_take[h] |-> !taken_q[h] && srv_valid[h])
    else $error("jc_fe_checker: kept block of hart %0d delivered twice", h);

    a_srv_kill :
    assert property (@(posedge clk_i) disable iff (!rst_ni) kill[h] |=> !srv_valid[h])
    else $error("jc_fe_checker: block kept for hart %0d over a kill", h);

    c_srv_take :
    cover property (@(posedge clk_i) disable iff (!rst_ni) srv_take[h]);
  end

  // Decode groups fill from slot 0
  a_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((de_valid + 1'b1) & de_valid) == '0)
  else $error("jc_fe_checker: decode group %b has a gap", de_valid);

  // Every group in DE transfers unless its hart is killed
  a_de_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      de_valid[0] |-> de_ready[de_hart] || kill[de_hart])
  else $error("jc_fe_checker: group of hart %0d in DE does not fit its queue", de_hart);

  // A block that completes a straddling instruction starts at its first halfword
  a_strad_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f3_valid_q && strad_in |-> f3_pc_q[3:1] == 3'd0)
  else $error("jc_fe_checker: straddle carried into a block at offset %0d", f3_pc_q[3:1]);

  // Miss per hart: one at a time, fills only for a busy hart
  a_miss_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) miss_start |-> !miss_busy[f2_hart_q] && f2_live)
  else $error("jc_fe_checker: second miss of hart %0d", f2_hart_q);

  a_fill_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_v_q |-> miss_busy[fill_hart_q])
  else $error("jc_fe_checker: fill beat for hart %0d without a miss", fill_hart_q);

  // Two outstanding misses never share a victim way
  if (NUM_HARTS == 2) begin : g_victims
    a_victims :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(miss_busy == 2'b11 && miss_line[6:0] == miss_line[LINE_W+6:LINE_W] &&
          miss_way[1:0] == miss_way[3:2]))
    else
      $error("jc_fe_checker: both misses fill way %0d of set %0d", miss_way[1:0], miss_line[6:0]);
  end

  // Outstanding reads per hart
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    logic [1:0] reads_q;
    wire req_go = fe_rd_req_valid_o && fe_rd_req_ready_i && fe_rd_req_hart_o == HART_W'(h);
    wire fill_end = fe_fill_valid_i && fe_fill_last_i && fe_fill_hart_i == HART_W'(h);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) reads_q <= '0;
      else reads_q <= reads_q + 2'(req_go) - 2'(fill_end);
    end

    a_one_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q <= 2'd1)
    else $error("jc_fe_checker: hart %0d has %0d L1I reads outstanding", h, reads_q);

    // A hart stopped at the prefetch cap is not fetched
    a_fetch_stop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bp_f1_valid_o && bp_f1_hart_o == HART_W'(h) |-> !$past(
        ra_fetch_stop_i[h]
    ))
    else $error("jc_fe_checker: hart %0d fetched at the prefetch cap", h);

    // A hart stopped for WFI is not fetched
    a_wfi_stop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bp_f1_valid_o && bp_f1_hart_o == HART_W'(h) |-> !$past(
        wfi_stop_i[h]
    ))
    else $error("jc_fe_checker: hart %0d fetched in WFI", h);

    c_miss :
    cover property (@(posedge clk_i) disable iff (!rst_ni) miss_busy[h]);
  end

  // Taken block of each hart, kept from the F2 outcomes as the jc_fe document gives it
  logic [NUM_HARTS-1:0] tb_valid;
  logic [PC_W-5:0] tb_block[NUM_HARTS];
  logic [NUM_HARTS-1:0] f1_taken;

  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) tb_valid <= '0;
    else
      for (int h = 0; h < NUM_HARTS; h++)
      if (f2_next && int'(f2_hart_q) == h) begin
        if (bp_f2_taken_i) begin
          tb_valid[h] <= 1'b1;
          tb_block[h] <= f2_pc_q[PC_W-1:4];
        end else if (f2_pc_q[PC_W-1:4] == tb_block[h]) tb_valid[h] <= 1'b0;
      end

  always_comb
    for (int h = 0; h < NUM_HARTS; h++)
      f1_taken[h] = bp_f1_valid_o && int'(bp_f1_hart_o) == h && tb_valid[h] &&
          bp_f1_pc_o[PC_W-2:3] == tb_block[h];

  // ICOUNT choice when both harts can fetch and no taken block or yield applies
  if (NUM_HARTS == 2) begin : g_icount
    wire yield_any = f0_yield_now && (ra_active_i[0] != ra_active_i[1]);

    a_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        f0_elig == 2'b11 && f1_taken != 2'b00 |-> f0_pick == HART_W'(f1_taken[0]))
    else $error("jc_fe_checker: hart %0d fetched behind its own taken block", f0_pick);

    c_taken :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        f0_elig == 2'b11 && f1_taken != 2'b00);

    wire [7:0] f0_count0 = 8'(iq_count_o[5:0]) + 8'(be_icount_i[6:0]);
    wire [7:0] f0_count1 = 8'(iq_count_o[11:6]) + 8'(be_icount_i[13:7]);

    a_icount :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        f0_elig == 2'b11 && f1_taken == 2'b00 && !yield_any && f0_count0 != f0_count1 |->
        f0_pick == HART_W'(f0_count1 < f0_count0))
    else
      $error(
          "jc_fe_checker: ICOUNT chose hart %0d with counts %0d and %0d",
          f0_pick,
          f0_count0,
          f0_count1
      );

    a_yield :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        f0_elig == 2'b11 && f1_taken == 2'b00 && f0_yield_now && ra_active_i == 2'b01 |-> f0_pick == 1'b1)
    else $error("jc_fe_checker: hart 0 in runahead did not yield");

    c_yield :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        f0_elig == 2'b11 && f0_yield_now && ra_active_i != 2'b00 && ra_active_i != 2'b11);
  end

  c_straddle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) f3_valid_q && strad_in);

endmodule
