// Data cache checker

module jc_dc_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic [4:0] pf_cap_i,
    input logic [1:0] ld_res_valid_o,
    input logic [5:0] ld_res_status_o,
    input logic fl_valid_o,
    input logic dr_valid_i,
    input logic [NUM_HARTS-1:0] dr_ready_o,
    input logic dr_hart_i,
    input logic [4:0] dr_sq_idx_i,
    input logic [39:3] dr_paddr_i,
    input logic dr_done_valid_o,
    input logic [4:0] dr_done_sq_idx_o,
    input logic [NUM_HARTS-1:0] dr_fill_wait_o,
    input logic lk_req_valid_i,
    input logic lk_req_ready_o,
    input logic lk_req_hart_i,
    input logic lk_rsp_valid_o,
    input logic ptw_rsp_valid_o,
    input logic dc_rd_req_valid_o,
    input logic dc_rd_req_ready_i,
    input logic [3:0] dc_rd_req_mshr_o,
    input logic [33:0] dc_rd_req_line_o,
    input logic dc_rd_req_pf_o,
    input logic dc_fill_valid_i,
    input logic dc_fill_ready_o,
    input logic [3:0] dc_fill_mshr_i,
    input logic dc_fill_last_i,
    input logic dc_wb_req_valid_o,
    input logic dc_wb_req_ready_i,
    input logic [2:0] dc_wb_req_idx_o,
    input logic [33:0] dc_wb_req_line_o,
    input logic dc_wb_done_valid_i,
    input logic dc_wb_done_ready_o,
    input logic [2:0] dc_wb_done_idx_i,
    input logic bi_dc_done_valid_o,
    input logic err_evt_valid_o,
    input logic [3:0] err_evt_code_o,
    input logic [4:0] mshr_busy_o,
    input logic [NUM_HARTS-1:0] mshr_kept_o,
    input logic [4:0] pf_busy_o,
    input logic [15:0] mshr_alloc_o,
    input logic fill_valid_o,
    input logic [3:0] fill_mshr_o,
    input logic [1:0] ld_res_miss_o,
    input logic [1:0] lev_valid_o,
    input logic [1:0] lev_kind_o,
    // Inside the unit
    input logic [15:0] pf_alloc,
    input logic [4:0] pf_count,
    input logic [7:0] wbb_busy,
    input logic [271:0] wbb_lines,
    input logic [7:0] mp_rd_banks,
    input logic [7:0] mp_wr_banks,
    input logic [1:0] ld_re,
    input logic [5:0] ld_bank,
    input logic [17:0] ld_row,
    input logic lock_valid,
    input logic [5:0] lock_set,
    input logic [2:0] lock_way,
    input logic mp2_drain_write,
    input logic [5:0] mp2_set,
    input logic [2:0] mp2_way,
    input logic mm_valid,
    input logic [1:0] mm_kind,
    input logic mm_hart,
    input logic mm_lock,
    input logic [1:0] mreq_valid,
    input logic [3:0] mreq_kind,
    input logic [1:0] mreq_hart,
    input logic [5:0] m_outcome,
    input logic [4:0] mshr_free,
    input logic [9:0] mshr_held,
    input logic [1:0] mshr_guard,
    input logic [1:0] mshr_asleep,
    input logic [1:0] mshr_keep,
    input logic [2:0] mshr_alloc_req,
    input logic rpt_drain_done,
    input logic mp_cross_pair
);

  `define JC_DC_ASSERT(NAME, PROP, MSG) \
    NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) PROP) else begin \
      jc_sva_pkg::failures++; \
      $error("jc_dc_checker: %s", MSG); \
    end

  // Requests to jc_biu held until taken
  `JC_DC_ASSERT(a_rd_hold, dc_rd_req_valid_o && !dc_rd_req_ready_i |=> dc_rd_req_valid_o && $stable
                           ({dc_rd_req_mshr_o, dc_rd_req_line_o, dc_rd_req_pf_o}),
                "line read changed before ready")
  `JC_DC_ASSERT(a_wb_hold, dc_wb_req_valid_o && !dc_wb_req_ready_i |=> dc_wb_req_valid_o && $stable
                           ({dc_wb_req_idx_o, dc_wb_req_line_o}), "write-back changed before ready")
  `JC_DC_ASSERT(a_fill_ready, dc_fill_ready_o && dc_wb_done_ready_o,
                "fill or write-back completion not taken at once")

  // Lines with a read or a write-back in flight
  logic [15:0] rd_fly_q;
  logic [33:0] rd_line_q[16];
  logic [7:0] wb_fly_q;
  logic [33:0] wb_line_q[8];
  logic amo_fly_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_fly_q  <= '0;
      wb_fly_q  <= '0;
      amo_fly_q <= 1'b0;
    end else begin
      if (dc_rd_req_valid_o && dc_rd_req_ready_i) begin
        rd_fly_q[dc_rd_req_mshr_o]  <= 1'b1;
        rd_line_q[dc_rd_req_mshr_o] <= dc_rd_req_line_o;
      end
      if (dc_fill_valid_i && dc_fill_ready_o && dc_fill_last_i) rd_fly_q[dc_fill_mshr_i] <= 1'b0;
      if (dc_wb_req_valid_o && dc_wb_req_ready_i) begin
        wb_fly_q[dc_wb_req_idx_o]  <= 1'b1;
        wb_line_q[dc_wb_req_idx_o] <= dc_wb_req_line_o;
      end
      if (dc_wb_done_valid_i && dc_wb_done_ready_o) wb_fly_q[dc_wb_done_idx_i] <= 1'b0;
      if (lk_req_valid_i && lk_req_ready_o) amo_fly_q <= 1'b1;
      else if (lk_rsp_valid_o) amo_fly_q <= 1'b0;
    end
  end

  logic rd_dup;
  logic rd_vs_wb;
  logic rd_vs_wbb;
  logic wb_dup;

  always_comb begin
    rd_dup = 1'b0;
    rd_vs_wb = 1'b0;
    rd_vs_wbb = 1'b0;
    wb_dup = 1'b0;
    for (int m = 0; m < 16; m++) if (rd_fly_q[m] && rd_line_q[m] == dc_rd_req_line_o) rd_dup = 1'b1;
    for (int w = 0; w < 8; w++) begin
      if (wb_fly_q[w] && wb_line_q[w] == dc_rd_req_line_o) rd_vs_wb = 1'b1;
      if (wbb_busy[w] && wbb_lines[34*w+:34] == dc_rd_req_line_o) rd_vs_wbb = 1'b1;
      if (wb_fly_q[w] && wb_line_q[w] == dc_wb_req_line_o) wb_dup = 1'b1;
    end
  end

  `JC_DC_ASSERT(a_rd_one, dc_rd_req_valid_o |-> !rd_dup, "second read of a line in flight")
  `JC_DC_ASSERT(a_rd_wb, dc_rd_req_valid_o |-> !rd_vs_wb && !rd_vs_wbb,
                "read of a line whose write-back is not complete")
  `JC_DC_ASSERT(a_wb_one, dc_wb_req_valid_o |-> !wb_dup,
                "second write-back of a line before the first B response")

  // Locked path: one at a time and never for a hart in runahead
  `JC_DC_ASSERT(a_amo_ra, lk_req_valid_i && lk_req_ready_o |-> !ra_active_i[lk_req_hart_i],
                "locked path accepted a hart in runahead")
  `JC_DC_ASSERT(a_amo_one, lk_req_valid_i && lk_req_ready_o |-> !amo_fly_q,
                "second locked access accepted")
  `JC_DC_ASSERT(a_amo_rsp, lk_rsp_valid_o |-> amo_fly_q, "locked response without a request")
  `JC_DC_ASSERT(a_lock_drain,
                mp2_drain_write |-> !(lock_valid && lock_set == mp2_set && lock_way == mp2_way),
                "store drained into a locked line")

  // Prefetches stay under the cap, MSHRs under sixteen
  `JC_DC_ASSERT(a_pf_cap, (|pf_alloc) |-> pf_count < pf_cap_i, "prefetch allocated at the cap")
  `JC_DC_ASSERT(a_mshr_max, mshr_busy_o <= 5'd16, "more than sixteen MSHRs")

  // jc_ra's view of MSHRs: an allocation pulse, then one fill pulse, then free for the next
  logic [15:0] live_q;
  logic [15:0] fill_vec;
  logic [ 4:0] live_count;
  always_comb begin
    fill_vec = '0;
    if (fill_valid_o) fill_vec[fill_mshr_o] = 1'b1;
    live_count = '0;
    for (int m = 0; m < 16; m++) live_count += 5'(live_q[m] && !fill_vec[m]);
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= '0;
    else live_q <= (live_q & ~fill_vec) | mshr_alloc_o;
  end

  `JC_DC_ASSERT(a_alloc_live, (mshr_alloc_o & live_q & ~fill_vec) == 16'h0000,
                "MSHR allocated again before its fill pulse")
  `JC_DC_ASSERT(a_fill_live, fill_valid_o |-> live_q[fill_mshr_o],
                "fill pulse for an MSHR that was not allocated")
  `JC_DC_ASSERT(a_live_busy, live_count <= mshr_busy_o, "MSHR count below the outstanding MSHRs")
  `JC_DC_ASSERT(a_pf_busy, pf_busy_o <= mshr_busy_o && pf_busy_o == pf_count,
                "prefetch MSHR count wrong")
  `JC_DC_ASSERT(a_miss0, ld_res_miss_o[0] == (ld_res_valid_o[0] && ld_res_status_o[2:0] == 3'd1),
                "miss flag differs from the status")
  `JC_DC_ASSERT(a_miss1, ld_res_miss_o[1] == (ld_res_valid_o[1] && ld_res_status_o[5:3] == 3'd1),
                "miss flag differs from the status")

  // Stores complete once each, in the order of acceptance of their hart
  logic [4:0] dq_idx_q[2][$];
  logic [33:0] dq_line_q[2][$];
  logic dq_found;
  logic st_hart;
  logic [33:0] st_line;

  always_comb begin
    dq_found = 1'b0;
    st_hart = 1'b0;
    st_line = '0;
    for (int h = 0; h < NUM_HARTS; h++)
    if (!dq_found && dq_idx_q[h].size() != 0 && dq_idx_q[h][0] == dr_done_sq_idx_o) begin
      dq_found = 1'b1;
      st_hart = h[0];
      st_line = dq_line_q[h][0];
    end
  end

  `JC_DC_ASSERT(a_dr_done_order, dr_done_valid_o |-> dq_found,
                "store completed that is not the oldest of its hart")
  // Every completion pulse follows a drain's MP2 report by one cycle, so at most one a cycle
  `JC_DC_ASSERT(a_dr_done_time, dr_done_valid_o == $past(rpt_drain_done),
                "store completion not one cycle after its drain's MP2 report")
  c_cross_pair : cover property (@(posedge clk_i) disable iff (!rst_ni) mp_cross_pair ##1 dr_done_valid_o);
  // Four stores of the hart in its queue and one whose completion pulse is still to come
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_dr_room
    `JC_DC_ASSERT(a_dr_room, dr_valid_i && dr_hart_i == h && dr_ready_o[h] |-> dq_idx_q[h].size() < 5,
                  "drain queue of a hart took a store beyond its four entries")
  end

  // A store completed while a read of its line is in flight sits in that read's MSHR, so its
  // hart's fences wait until the last beat of that read
  logic [15:0] st_wait_q[NUM_HARTS];
  logic [15:0] st_match;
  logic [15:0] st_last;
  logic [NUM_HARTS-1:0] st_wait_any;
  int st_wait_seen;

  always_comb begin
    st_match = '0;
    st_last = '0;
    if (dc_fill_valid_i && dc_fill_last_i) st_last[dc_fill_mshr_i] = 1'b1;
    for (int m = 0; m < 16; m++) if (dq_found && rd_fly_q[m] && rd_line_q[m] == st_line) st_match[m] = 1'b1;
    for (int h = 0; h < NUM_HARTS; h++) st_wait_any[h] = |st_wait_q[h];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < 2; h++) begin
        dq_idx_q[h].delete();
        dq_line_q[h].delete();
      end
      for (int h = 0; h < NUM_HARTS; h++) st_wait_q[h] <= '0;
      st_wait_seen <= 0;
    end else begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (dr_done_valid_o && dq_found && st_hart == h[0]) begin
          st_wait_q[h] <= (st_wait_q[h] | st_match) & ~st_last;
        end else begin
          st_wait_q[h] <= st_wait_q[h] & ~st_last;
        end
      end
      if (dr_done_valid_o && dq_found) begin
        if (|st_match) begin
          st_wait_seen <= st_wait_seen + 1;
        end
        void'(dq_idx_q[st_hart].pop_front());
        void'(dq_line_q[st_hart].pop_front());
      end
      if (dr_valid_i && dr_ready_o[dr_hart_i]) begin
        dq_idx_q[dr_hart_i].push_back(dr_sq_idx_i);
        dq_line_q[dr_hart_i].push_back(dr_paddr_i[39:6]);
      end
    end
  end

  `JC_DC_ASSERT(a_fill_wait_done,
                dr_done_valid_o && (|st_match) |-> dr_fill_wait_o[int'(st_hart)],
                "store completed into a waiting MSHR without its hart's fill wait")
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_fill_wait
    `JC_DC_ASSERT(a_fill_wait_hold, st_wait_any[h] |-> dr_fill_wait_o[h],
                  "fill wait dropped before the last beat of a store's line")
  end

  final $display("jc_dc_checker: %0d stores completed while the read of their line was in flight",
                 st_wait_seen);

  // MSHR share of smt2: a hart that allocates leaves the other hart its share (two less what
  // an awake hart holds, one for a hart asleep in WFI whose store, locked read or walk waits,
  // else none), a store or locked read of a hart that holds fewer than two is refused only
  // while at most one MSHR is free or the other hart sleeps, and nothing is kept while none
  // is free. The room check relies on no load of a hart being in the load pipes while jc_dc
  // counts the hart as asleep, from the cycle after its sleep_i is high.
  function automatic logic [4:0] need_of(input logic asleep, input logic keep, input logic [4:0] held);
    if (asleep) return keep ? 5'd1 : 5'd0;
    return (held >= 5'd2) ? 5'd0 : 5'd2 - held;
  endfunction

  logic mm_writer;
  logic [4:0] held_self;
  logic [4:0] allocs[2];
  logic [4:0] free_after;
  logic [4:0] held_after[2];
  logic [1:0] room_ok;
  always_comb begin
    mm_writer = mm_valid && (mm_kind == 2'd3 || (mm_kind == 2'd2 && mm_lock));
    held_self = mshr_held[5*int'(mm_hart)+:5];
    allocs[0] = '0;
    allocs[1] = '0;
    for (int r = 0; r < 3; r++) begin
      if (mshr_alloc_req[r]) begin
        if (r == 0) allocs[int'(mm_hart)] = allocs[int'(mm_hart)] + 5'd1;
        else allocs[int'(mreq_hart[r-1])] = allocs[int'(mreq_hart[r-1])] + 5'd1;
      end
    end
    free_after = mshr_free - allocs[0] - allocs[1];
    for (int h = 0; h < 2; h++) held_after[h] = mshr_held[5*h+:5] + allocs[h];
    for (int h = 0; h < 2; h++) begin
      room_ok[h] = allocs[h] == 5'd0 ||
          free_after >= need_of(mshr_asleep[1-h], mshr_keep[1-h], held_after[1-h]);
    end
  end

  if (NUM_HARTS == 2) begin : g_share
    for (genvar h = 0; h < 2; h++) begin : g_room
      `JC_DC_ASSERT(a_share_room, room_ok[h], $sformatf("hart %0d took the other hart's share", h))
    end
    `JC_DC_ASSERT(a_share_writer, mm_writer && held_self < 5'd2 && mshr_free >= 5'd2 |-> m_outcome[1:0] != 2'd2,
                  "store or locked read refused an MSHR while its hart holds fewer than two and two are free")
    `JC_DC_ASSERT(a_share_writer_awake,
                  mm_writer && held_self < 5'd2 && mshr_free != 5'd0 && !mshr_asleep[1-int'(mm_hart)] |->
                  m_outcome[1:0] != 2'd2,
                  "store or locked read refused a free MSHR while its hart holds fewer than two beside an awake hart")
    `JC_DC_ASSERT(a_share_held, mshr_held[4:0] + mshr_held[9:5] == mshr_busy_o,
                  "MSHRs held by the harts differ from the busy count")
    `JC_DC_ASSERT(a_kept_free, (|mshr_kept_o) |-> mshr_free != 5'd0, "MSHRs kept while none is free")
    `JC_DC_ASSERT(a_kept_one, !(|mshr_guard) && !(|(mshr_asleep & mshr_keep)) |-> !(&mshr_kept_o),
                  "free MSHRs kept from both harts with no store, locked read or walk of a sleeping hart waiting")
    for (genvar h = 0; h < 2; h++) begin : g_kept
      c_kept_ra : cover property (@(posedge clk_i) disable iff (!rst_ni) mshr_kept_o[h] && ra_active_i[h]);
    end
    c_share_refused :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    mreq_valid[0] && mreq_kind[1:0] == 2'd0 && m_outcome[3:2] == 2'd2 && mshr_free != 5'd0 &&
                    !mshr_guard[mreq_hart[0]]);
    c_guard_held :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    mreq_valid[0] && m_outcome[3:2] == 2'd2 && mshr_guard[mreq_hart[0]]);
    c_share_asleep_all :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
                    (mshr_held[4:0] == 5'd16 && mshr_asleep[1]) || (mshr_held[9:5] == 5'd16 && mshr_asleep[0]));
  end

  // Line event slots keep their kinds
  `JC_DC_ASSERT(a_lev_kind, lev_kind_o == 2'b10, "line event slot with the wrong kind")

  // One user per bank and cycle
  logic [7:0] ld_banks;
  always_comb begin
    ld_banks = '0;
    for (int p = 0; p < 2; p++) if (ld_re[p]) ld_banks[ld_bank[3*p+:3]] = 1'b1;
  end

  `JC_DC_ASSERT(a_bank_mp, (mp_rd_banks & mp_wr_banks) == 8'h00,
                "main pipe reads and writes one bank")
  `JC_DC_ASSERT(a_bank_ld, (ld_banks & (mp_rd_banks | mp_wr_banks)) == 8'h00,
                "a load reads a bank that the main pipe uses")
  `JC_DC_ASSERT(a_bank_p45,
                ld_re == 2'b11 && ld_bank[2:0] == ld_bank[5:3] |-> ld_row[8:0] == ld_row[17:9],
                "two loads read different rows of one bank")

  // Results carry a defined status
  `JC_DC_ASSERT(a_status0, ld_res_valid_o[0] |-> ld_res_status_o[2:0] <= 3'd5,
                "undefined load status")
  `JC_DC_ASSERT(a_status1, ld_res_valid_o[1] |-> ld_res_status_o[5:3] <= 3'd5,
                "undefined load status")
  `JC_DC_ASSERT(
      a_evt_code,
      err_evt_valid_o |-> err_evt_code_o inside {4'd1, 4'd2, 4'd4, 4'd5, 4'd8, 4'd9, 4'd10},
      "error event with a code jc_dc never raises")

  // Nothing leaves the unit in reset
  a_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !dc_rd_req_valid_o && !dc_wb_req_valid_o &&
                   ld_res_valid_o == 2'b00 && !fl_valid_o && !lk_rsp_valid_o && !ptw_rsp_valid_o &&
                   !bi_dc_done_valid_o && !err_evt_valid_o && lev_valid_o == 2'b00 &&
                   !dr_done_valid_o)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_dc_checker: output active in reset");
  end

  `undef JC_DC_ASSERT

endmodule

// MSHR ownership rules, the concurrent form of the MSHR proof
module jc_dc_mshr_checker #(
    parameter int MSHR_N = 16,
    parameter int LINE_W = 34
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [2:0] req_valid_i,
    input logic [5:0] req_kind_i,
    input logic [3*LINE_W-1:0] req_line_i,
    input logic [5:0] rsp_outcome_o,
    input logic [11:0] rsp_idx_o,
    input logic [MSHR_N-1:0] has_waiter_i,
    input logic inst_end_valid_i,
    input logic [3:0] inst_end_idx_i,
    input logic inst_end_done_i,
    input logic dc_rd_req_valid_o,
    input logic dc_rd_req_ready_i,
    input logic [3:0] dc_rd_req_mshr_o,
    input logic [LINE_W-1:0] dc_rd_req_line_o,
    input logic dc_fill_valid_i,
    input logic [3:0] dc_fill_mshr_i,
    input logic dc_fill_last_i,
    input logic dc_fill_err_i,
    input logic fill_valid_o,
    input logic [3:0] fill_mshr_o,
    input logic [MSHR_N-1:0] done_vec_o,
    input logic [MSHR_N-1:0] alloc_vec_o,
    input logic [MSHR_N-1:0] has_store_o,
    // Inside the unit
    input logic [2:0] state_q[MSHR_N],
    input logic [LINE_W-1:0] line_q[MSHR_N],
    input logic st_merge,
    input logic [3:0] st_idx
);

  localparam logic [2:0] S_FREE = 3'd0;
  localparam logic [2:0] S_REQ = 3'd1;
  localparam logic [2:0] S_OUT = 3'd2;
  localparam logic [2:0] S_FILLED = 3'd3;
  localparam logic [2:0] S_INST = 3'd4;
  localparam logic [2:0] S_DONE = 3'd5;

  logic [MSHR_N-1:0] active;
  always_comb
    for (int m = 0; m < MSHR_N; m++)
    active[m] = state_q[m] inside {S_REQ, S_OUT, S_FILLED, S_INST};

  // Reads in flight, reads reported to jc_ra, and miss ends reported since the allocation
  logic [MSHR_N-1:0] out_q;
  logic [MSHR_N-1:0] rpt_q;
  logic [MSHR_N-1:0] end_q;
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) begin
      out_q <= '0;
      rpt_q <= '0;
      end_q <= '0;
    end else begin
      for (int m = 0; m < MSHR_N; m++) begin
        if (dc_rd_req_valid_o && dc_rd_req_ready_i && dc_rd_req_mshr_o == m) out_q[m] <= 1'b1;
        if (dc_fill_valid_i && dc_fill_last_i && dc_fill_mshr_i == m) out_q[m] <= 1'b0;
        if (fill_valid_o && fill_mshr_o == m) rpt_q[m] <= 1'b0;
        if (alloc_vec_o[m]) rpt_q[m] <= 1'b1;
        if (state_q[m] == S_FREE) end_q[m] <= 1'b0;
        if (done_vec_o[m]) end_q[m] <= 1'b1;
      end
    end

  `define JC_MSHR_ASSERT(NAME, PROP, MSG) \
    NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) PROP) \
    else begin \
      jc_sva_pkg::failures++; \
      $error("jc_dc_mshr_checker: %s", MSG); \
    end

  for (genvar i = 0; i < MSHR_N; i++) begin : g_mshr
    for (genvar j = i + 1; j < MSHR_N; j++) begin : g_pair
      `JC_MSHR_ASSERT(a_line_once, !(active[i] && active[j] && line_q[i] == line_q[j]),
                      $sformatf("MSHRs %0d and %0d both hold line %h", i, j, line_q[i]))
    end
    `JC_MSHR_ASSERT(a_one_read, dc_rd_req_valid_o && dc_rd_req_ready_i && dc_rd_req_mshr_o == i |-> !out_q[i],
                    $sformatf("MSHR %0d read again while its read is in flight", i))
    `JC_MSHR_ASSERT(a_out_state, out_q[i] == (state_q[i] == S_OUT),
                    $sformatf("MSHR %0d state %0d with read in flight %0d", i, state_q[i], out_q[i]))
    `JC_MSHR_ASSERT(a_fill_reported, fill_valid_o && fill_mshr_o == i |-> rpt_q[i],
                    $sformatf("MSHR %0d fill pulse without an allocation report", i))
    `JC_MSHR_ASSERT(a_alloc_once, alloc_vec_o[i] |-> !rpt_q[i] || (fill_valid_o && fill_mshr_o == i),
                    $sformatf("MSHR %0d reported allocated again before its fill pulse", i))
    `JC_MSHR_ASSERT(a_end_once, done_vec_o[i] |-> !end_q[i],
                    $sformatf("MSHR %0d ended twice in one allocation", i))
    `JC_MSHR_ASSERT(a_waiter_kept, state_q[i] == S_DONE && has_waiter_i[i] |=> state_q[i] != S_FREE,
                    $sformatf("MSHR %0d freed with a waiting load", i))
    `JC_MSHR_ASSERT(a_store_kept,
                    state_q[i] != S_DONE && (has_store_o[i] || (st_merge && st_idx == i)) |=>
                    state_q[i] != S_DONE ||
                    $past(inst_end_valid_i && inst_end_done_i && inst_end_idx_i == i) ||
                    $past(dc_fill_valid_i && dc_fill_last_i && dc_fill_err_i && dc_fill_mshr_i == i),
                    $sformatf("MSHR %0d ended with merged stores and no install", i))
  end

  `JC_MSHR_ASSERT(a_read_waits, dc_rd_req_valid_o |->
                  state_q[dc_rd_req_mshr_o] == S_REQ && dc_rd_req_line_o == line_q[dc_rd_req_mshr_o],
                  $sformatf("read request names MSHR %0d in state %0d", dc_rd_req_mshr_o,
                            state_q[dc_rd_req_mshr_o]))
  `JC_MSHR_ASSERT(a_fill_busy, dc_fill_valid_i |-> state_q[dc_fill_mshr_i] == S_OUT,
                  $sformatf("fill beat for MSHR %0d in state %0d", dc_fill_mshr_i, state_q[dc_fill_mshr_i]))
  for (genvar r = 0; r < 3; r++) begin : g_req
    `JC_MSHR_ASSERT(a_ok_held,
                    req_valid_i[r] && rsp_outcome_o[r*2+:2] == 2'd0 |=>
                    state_q[$past(rsp_idx_o[r*4+:4])] != S_FREE &&
                    line_q[$past(rsp_idx_o[r*4+:4])] == $past(req_line_i[r*LINE_W+:LINE_W]),
                    $sformatf("request %0d answered OK is not held by the MSHR it named", r))
  end

  `undef JC_MSHR_ASSERT

endmodule
