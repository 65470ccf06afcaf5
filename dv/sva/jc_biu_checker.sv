// Bus interface unit checker

module jc_biu_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic axi_awvalid_o,
    input logic axi_awready_i,
    input logic [3:0] axi_awid_o,
    input logic [39:0] axi_awaddr_o,
    input logic axi_wvalid_o,
    input logic axi_wready_i,
    input logic axi_wlast_o,
    input logic axi_arvalid_o,
    input logic axi_arready_i,
    input logic [39:0] axi_araddr_o,
    input logic axi_rvalid_i,
    input logic axi_rready_o,
    input logic axi_rlast_i,
    input logic bi_req_valid_i,
    input logic bi_req_ready_o,
    input logic bi_rsp_valid_o,
    input logic bi_rsp_ready_i,
    input logic [33:0] bi_rsp_addr_o,
    input logic dc_rd_req_valid_i,
    input logic dc_rd_req_ready_o,
    input logic [3:0] dc_rd_req_mshr_i,
    input logic [33:0] dc_rd_req_line_i,
    input logic dc_rd_req_pf_i,
    input logic dc_fill_valid_o,
    input logic dc_fill_ready_i,
    input logic [3:0] dc_fill_mshr_o,
    input logic [1:0] dc_fill_beat_o,
    input logic dc_fill_last_o,
    input logic [127:0] dc_fill_data_o,
    input logic dc_fill_err_o,
    input logic dc_wb_req_valid_i,
    input logic dc_wb_req_ready_o,
    input logic [2:0] dc_wb_req_idx_i,
    input logic [33:0] dc_wb_req_line_i,
    input logic [511:0] dc_wb_req_data_i,
    input logic dc_wb_done_valid_o,
    input logic dc_wb_done_ready_i,
    input logic [2:0] dc_wb_done_idx_o,
    input logic dc_wb_done_err_o,
    input logic dc_io_rd_req_valid_i,
    input logic dc_io_rd_req_ready_o,
    input logic dc_io_rd_req_hart_i,
    input logic [39:0] dc_io_rd_req_addr_i,
    input logic [1:0] dc_io_rd_req_size_i,
    input logic dc_io_rd_rsp_valid_o,
    input logic dc_io_rd_rsp_ready_i,
    input logic dc_io_rd_rsp_hart_o,
    input logic [63:0] dc_io_rd_rsp_data_o,
    input logic dc_io_rd_rsp_err_o,
    input logic dc_io_wr_req_valid_i,
    input logic dc_io_wr_req_ready_o,
    input logic dc_io_wr_req_hart_i,
    input logic [39:0] dc_io_wr_req_addr_i,
    input logic [1:0] dc_io_wr_req_size_i,
    input logic [63:0] dc_io_wr_req_data_i,
    input logic [7:0] dc_io_wr_req_strb_i,
    input logic dc_io_wr_rsp_valid_o,
    input logic dc_io_wr_rsp_ready_i,
    input logic dc_io_wr_rsp_hart_o,
    input logic dc_io_wr_rsp_err_o,
    input logic fe_rd_req_valid_i,
    input logic fe_rd_req_ready_o,
    input logic fe_rd_req_hart_i,
    input logic [33:0] fe_rd_req_line_i,
    input logic fe_fill_valid_o,
    input logic fe_fill_ready_i,
    input logic fe_fill_hart_o,
    input logic [1:0] fe_fill_beat_o,
    input logic fe_fill_last_o,
    input logic [127:0] fe_fill_data_o,
    input logic fe_fill_err_o,
    input logic bi_inv_valid_o,
    input logic [1:0] bi_inv_slot_o,
    input logic [33:0] bi_inv_line_o,
    input logic bi_dc_done_valid_i,
    input logic [1:0] bi_dc_done_slot_i,
    input logic bi_fe_done_valid_i,
    input logic [1:0] bi_fe_done_slot_i
);

  // Requests held until taken
  property p_hold(logic valid, logic ready, logic [599:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  `define JC_BIU_ASSERT(NAME, PROP, MSG) \
    NAME: assert property (PROP) else begin \
      jc_sva_pkg::failures++; \
      $error("jc_biu_checker: %s", MSG); \
    end

  `JC_BIU_ASSERT(a_dc_rd_hold, p_hold(dc_rd_req_valid_i, dc_rd_req_ready_o, 600'({
                                      dc_rd_req_mshr_i, dc_rd_req_line_i, dc_rd_req_pf_i})),
                 "MSHR read request changed before ready")
  `JC_BIU_ASSERT(a_fe_rd_hold, p_hold(fe_rd_req_valid_i, fe_rd_req_ready_o, 600'({
                                      fe_rd_req_hart_i, fe_rd_req_line_i})),
                 "L1I read request changed before ready")
  `JC_BIU_ASSERT(a_io_rd_hold, p_hold(dc_io_rd_req_valid_i, dc_io_rd_req_ready_o, 600'({
                                      dc_io_rd_req_hart_i, dc_io_rd_req_addr_i, dc_io_rd_req_size_i
                                      })), "I/O read request changed before ready")
  `JC_BIU_ASSERT(a_wb_hold, p_hold(dc_wb_req_valid_i, dc_wb_req_ready_o, 600'({
                                   dc_wb_req_idx_i, dc_wb_req_line_i, dc_wb_req_data_i})),
                 "write-back request changed before ready")
  `JC_BIU_ASSERT(a_io_wr_hold, p_hold(dc_io_wr_req_valid_i, dc_io_wr_req_ready_o, 600'({
                                      dc_io_wr_req_hart_i, dc_io_wr_req_addr_i,
                                      dc_io_wr_req_size_i, dc_io_wr_req_data_i, dc_io_wr_req_strb_i
                                      })), "I/O write request changed before ready")

  // Responses held until taken
  `JC_BIU_ASSERT(a_dc_fill_hold, p_hold(dc_fill_valid_o, dc_fill_ready_i, 600'({
                                        dc_fill_mshr_o, dc_fill_beat_o, dc_fill_last_o,
                                        dc_fill_data_o, dc_fill_err_o})),
                 "MSHR fill changed before ready")
  `JC_BIU_ASSERT(a_fe_fill_hold, p_hold(fe_fill_valid_o, fe_fill_ready_i, 600'({
                                        fe_fill_hart_o, fe_fill_beat_o, fe_fill_last_o,
                                        fe_fill_data_o, fe_fill_err_o})),
                 "L1I fill changed before ready")
  `JC_BIU_ASSERT(a_io_rsp_hold, p_hold(dc_io_rd_rsp_valid_o, dc_io_rd_rsp_ready_i, 600'({
                                       dc_io_rd_rsp_hart_o, dc_io_rd_rsp_data_o, dc_io_rd_rsp_err_o
                                       })), "I/O read response changed before ready")
  `JC_BIU_ASSERT(a_wb_done_hold, p_hold(dc_wb_done_valid_o, dc_wb_done_ready_i, 600'({
                                        dc_wb_done_idx_o, dc_wb_done_err_o})),
                 "write-back completion changed before ready")
  `JC_BIU_ASSERT(a_io_wr_rsp_hold, p_hold(dc_io_wr_rsp_valid_o, dc_io_wr_rsp_ready_i, 600'({
                                          dc_io_wr_rsp_hart_o, dc_io_wr_rsp_err_o})),
                 "I/O write response changed before ready")

  // Contract of the requesters: one read per MSHR and per hart, one I/O read, one write-back per entry
  logic [15:0] mshr_busy_q;
  logic [1:0] fe_busy_q;
  logic io_busy_q;
  logic [7:0] wb_busy_q;
  logic [3:0] bi_slot_q;
  logic [3:0] bi_dc_q;
  logic [3:0] bi_fe_q;
  logic [33:0] bi_line_q[4];
  int unsigned reads_q;
  int unsigned bi_out_q;
  int unsigned aw_seen_q;
  int unsigned w_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_busy_q <= '0;
      fe_busy_q <= '0;
      io_busy_q <= 1'b0;
      wb_busy_q <= '0;
      bi_slot_q <= '0;
      bi_dc_q <= '0;
      bi_fe_q <= '0;
      reads_q <= 0;
      bi_out_q <= 0;
      aw_seen_q <= 0;
      w_done_q <= 0;
    end else begin
      automatic logic [15:0] m = mshr_busy_q;
      automatic logic [ 1:0] f = fe_busy_q;
      automatic logic [ 7:0] w = wb_busy_q;
      automatic logic [ 3:0] s = bi_slot_q;
      automatic logic [ 3:0] d = bi_dc_q;
      automatic logic [ 3:0] e = bi_fe_q;
      if (dc_rd_req_valid_i && dc_rd_req_ready_o) m[dc_rd_req_mshr_i] = 1'b1;
      if (dc_fill_valid_o && dc_fill_ready_i && dc_fill_last_o) m[dc_fill_mshr_o] = 1'b0;
      if (fe_rd_req_valid_i && fe_rd_req_ready_o) f[fe_rd_req_hart_i] = 1'b1;
      if (fe_fill_valid_o && fe_fill_ready_i && fe_fill_last_o) f[fe_fill_hart_o] = 1'b0;
      if (dc_wb_req_valid_i && dc_wb_req_ready_o) w[dc_wb_req_idx_i] = 1'b1;
      if (dc_wb_done_valid_o && dc_wb_done_ready_i) w[dc_wb_done_idx_o] = 1'b0;
      if (bi_rsp_valid_o && bi_rsp_ready_i) begin
        for (int k = 0; k < 4; k++) if (s[k] && bi_line_q[k] == bi_rsp_addr_o) s[k] = 1'b0;
      end
      if (bi_inv_valid_o) begin
        s[bi_inv_slot_o] = 1'b1;
        d[bi_inv_slot_o] = 1'b0;
        e[bi_inv_slot_o] = 1'b0;
        bi_line_q[bi_inv_slot_o] <= bi_inv_line_o;
      end
      if (bi_dc_done_valid_i) d[bi_dc_done_slot_i] = 1'b1;
      if (bi_fe_done_valid_i) e[bi_fe_done_slot_i] = 1'b1;
      mshr_busy_q <= m;
      fe_busy_q <= f;
      wb_busy_q <= w;
      bi_slot_q <= s;
      bi_dc_q <= d;
      bi_fe_q <= e;
      if (dc_io_rd_req_valid_i && dc_io_rd_req_ready_o) io_busy_q <= 1'b1;
      else if (dc_io_rd_rsp_valid_o && dc_io_rd_rsp_ready_i) io_busy_q <= 1'b0;
      reads_q <= reads_q + (axi_arvalid_o && axi_arready_i) - (axi_rvalid_i && axi_rready_o && axi_rlast_i);
      bi_out_q <= bi_out_q + (bi_req_valid_i && bi_req_ready_o) - (bi_rsp_valid_o && bi_rsp_ready_i);
      aw_seen_q <= aw_seen_q + (axi_awvalid_o && axi_awready_i);
      w_done_q <= w_done_q + (axi_wvalid_o && axi_wready_i && axi_wlast_o);
    end
  end

  `JC_BIU_ASSERT(
      a_mshr_one,
      @(posedge clk_i) disable iff (!rst_ni) dc_rd_req_valid_i |-> !mshr_busy_q[dc_rd_req_mshr_i],
      "second read of one MSHR")
  `JC_BIU_ASSERT(
      a_fe_one,
      @(posedge clk_i) disable iff (!rst_ni) fe_rd_req_valid_i |-> !fe_busy_q[fe_rd_req_hart_i] && (int'(fe_rd_req_hart_i) < NUM_HARTS),
      "second L1I read of one hart")
  `JC_BIU_ASSERT(
      a_io_one,
      @(posedge clk_i) disable iff (!rst_ni) dc_io_rd_req_valid_i && dc_io_rd_req_ready_o |-> !io_busy_q,
      "second I/O read")
  `JC_BIU_ASSERT(
      a_wb_one,
      @(posedge clk_i) disable iff (!rst_ni) dc_wb_req_valid_i |-> !wb_busy_q[dc_wb_req_idx_i],
      "write-back entry reused before its completion")
  `JC_BIU_ASSERT(
      a_fill_owner,
      @(posedge clk_i) disable iff (!rst_ni) dc_fill_valid_o |-> mshr_busy_q[dc_fill_mshr_o],
      "fill for an MSHR without a read")
  `JC_BIU_ASSERT(
      a_fe_fill_owner,
      @(posedge clk_i) disable iff (!rst_ni) fe_fill_valid_o |-> fe_busy_q[fe_fill_hart_o],
      "L1I fill for a hart without a read")
  `JC_BIU_ASSERT(
      a_wb_done_owner,
      @(posedge clk_i) disable iff (!rst_ni) dc_wb_done_valid_o |-> wb_busy_q[dc_wb_done_idx_o],
      "completion for an idle write-back entry")
  `JC_BIU_ASSERT(
      a_inv_free,
      @(posedge clk_i) disable iff (!rst_ni) bi_inv_valid_o |-> !bi_slot_q[bi_inv_slot_o],
      "back-invalidate slot reused while busy")

  // The slot of the line on the response has both completions
  logic rsp_done;

  always_comb begin
    rsp_done = 1'b0;
    for (int k = 0; k < 4; k++)
    if (bi_slot_q[k] && bi_line_q[k] == bi_rsp_addr_o) rsp_done = bi_dc_q[k] && bi_fe_q[k];
  end

  `JC_BIU_ASSERT(a_rsp_done, @(posedge clk_i) disable iff (!rst_ni) bi_rsp_valid_o |-> rsp_done,
                 "back-invalidate answered before both L1s finished")
  `JC_BIU_ASSERT(
      a_dc_done_slot,
      @(posedge clk_i) disable iff (!rst_ni) bi_dc_done_valid_i |-> bi_slot_q[bi_dc_done_slot_i] && !bi_dc_q[bi_dc_done_slot_i],
      "jc_dc completion for an idle back-invalidate slot")
  `JC_BIU_ASSERT(
      a_fe_done_slot,
      @(posedge clk_i) disable iff (!rst_ni) bi_fe_done_valid_i |-> bi_slot_q[bi_fe_done_slot_i] && !bi_fe_q[bi_fe_done_slot_i],
      "jc_fe completion for an idle back-invalidate slot")

  // Unit invariants
  `JC_BIU_ASSERT(a_reads_max, @(posedge clk_i) disable iff (!rst_ni) reads_q <= 17 + NUM_HARTS,
                 "more reads outstanding than read sources")
  `JC_BIU_ASSERT(a_bi_max, @(posedge clk_i) disable iff (!rst_ni) bi_out_q <= 4,
                 "more than four back-invalidates accepted")
  `JC_BIU_ASSERT(a_bi_ready_full,
                 @(posedge clk_i) disable iff (!rst_ni) bi_out_q == 4 |-> !bi_req_ready_o,
                 "back-invalidate accepted beyond four")
  `JC_BIU_ASSERT(
      a_w_after_aw,
      @(posedge clk_i) disable iff (!rst_ni) axi_wvalid_o |-> w_done_q < aw_seen_q + axi_awvalid_o,
      "W beat ahead of its AW")

  `undef JC_BIU_ASSERT

endmodule

// Read ID order queues, the concurrent form of the read ID proof
module jc_biu_rid_checker #(
    parameter int IDS = 16,
    parameter int READS_MAX = 19
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic [4:0] push_src_i,
    input logic [3:0] push_id_o,
    input logic push_ok_o,
    input logic [3:0] look_id_i,
    input logic [4:0] look_src_o,
    input logic look_valid_o,
    input logic pop_i
);

  // The sources of each ID's outstanding reads, oldest first
  logic [1:0] count_q[IDS];
  logic [4:0] src_q[IDS][2];
  int total_q;
  logic push;
  logic pop;
  assign push = push_i && push_ok_o;
  assign pop  = pop_i && look_valid_o;
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) begin
      total_q <= 0;
      for (int i = 0; i < IDS; i++) count_q[i] <= '0;
    end else begin
      total_q <= total_q + int'(push) - int'(pop);
      for (int i = 0; i < IDS; i++) begin
        logic [1:0] n;
        logic [4:0] s0;
        logic [4:0] s1;
        n  = count_q[i];
        s0 = src_q[i][0];
        s1 = src_q[i][1];
        if (pop && look_id_i == i && n != 0) begin
          s0 = s1;
          n  = n - 2'd1;
        end
        if (push && push_id_o == i) begin
          if (n == 0) s0 = push_src_i;
          else s1 = push_src_i;
          n = n + 2'd1;
        end
        count_q[i]  <= n;
        src_q[i][0] <= s0;
        src_q[i][1] <= s1;
      end
    end

  `define JC_RID_ASSERT(NAME, PROP, MSG) \
    NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) PROP) \
    else begin \
      jc_sva_pkg::failures++; \
      $error("jc_biu_rid_checker: %s", MSG); \
    end

  // An ID carries at most two reads, and a read finds an ID while fewer than the most are out
  `JC_RID_ASSERT(a_two_per_id, push |-> count_q[push_id_o] < 2 || (pop && look_id_i == push_id_o),
                 $sformatf("read given ID %0d, which holds two", push_id_o))
  `JC_RID_ASSERT(a_id_found, push_i && total_q < READS_MAX |-> push_ok_o,
                 $sformatf("no ID for a read with %0d outstanding", total_q))
  // Every response names an outstanding read, and reads of one ID return in order
  `JC_RID_ASSERT(a_valid_is_out, !$isunknown(look_id_i) |-> look_valid_o == (count_q[look_id_i] != 0),
                 $sformatf("ID %0d shows valid %0d with %0d reads", look_id_i, look_valid_o, count_q[look_id_i]))
  `JC_RID_ASSERT(a_pop_out, pop_i |-> look_valid_o, $sformatf("read of ID %0d retired with none outstanding", look_id_i))
  `JC_RID_ASSERT(a_in_order, look_valid_o && !$isunknown(look_id_i) |-> look_src_o == src_q[look_id_i][0],
                 $sformatf("ID %0d names source %0d, its oldest read is of source %0d", look_id_i, look_src_o,
                           src_q[look_id_i][0]))

  `undef JC_RID_ASSERT

endmodule

// Write-back and read order of one line on AXI, the concurrent form of the order proof
module jc_biu_order_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic axi_awvalid_o,
    input logic axi_awready_i,
    input logic [3:0] axi_awid_o,
    input logic [39:0] axi_awaddr_o,
    input logic axi_bvalid_i,
    input logic axi_bready_o,
    input logic [3:0] axi_bid_i,
    input logic axi_arvalid_o,
    input logic [39:0] axi_araddr_o
);

  localparam int WB_IDS = 8;

  // Lines of the write-backs that wait for their B response
  logic [WB_IDS-1:0] wb_q;
  logic [33:0] wb_line_q[WB_IDS];
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) wb_q <= '0;
    else begin
      if (axi_bvalid_i && axi_bready_o && axi_bid_i < WB_IDS) wb_q[axi_bid_i[2:0]] <= 1'b0;
      if (axi_awvalid_o && axi_awready_i && axi_awid_o < WB_IDS) begin
        wb_q[axi_awid_o[2:0]] <= 1'b1;
        wb_line_q[axi_awid_o[2:0]] <= axi_awaddr_o[39:6];
      end
    end

  // A read of the line in the AR register
  logic wb_meets_read;
  always_comb begin
    wb_meets_read = axi_awvalid_o && axi_awid_o < WB_IDS && axi_awaddr_o[39:6] == axi_araddr_o[39:6];
    for (int e = 0; e < WB_IDS; e++) if (wb_q[e] && wb_line_q[e] == axi_araddr_o[39:6]) wb_meets_read = 1'b1;
  end

  a_wb_read_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_arvalid_o |-> !wb_meets_read)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_biu_order_checker: read of line %h beside a write-back of it", axi_araddr_o[39:6]);
  end

endmodule
