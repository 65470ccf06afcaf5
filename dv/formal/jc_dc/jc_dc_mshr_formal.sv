// MSHR ownership proof harness

module jc_dc_mshr_formal (
    input logic clk_i,
    input logic [2:0] req_valid_i,
    input logic [5:0] req_kind_i,
    input logic [3*34-1:0] req_line_i,
    input logic [2:0] req_hart_i,
    input logic req_ra_i,
    input logic req_lock_i,
    input logic [1:0] dr_prog_i,
    input logic lk_prog_i,
    input logic [2:0] st_word_i,
    input logic [7:0] st_mask_i,
    input logic [63:0] st_data_i,
    input logic [4:0] pf_cap_i,
    input logic [1:0] sleep_i,
    input logic [1:0] walk_i,
    input logic [7:0] wbb_busy_i,
    input logic [8*34-1:0] wbb_lines_i,
    input logic [7:0] wbb_free_i,
    input logic bi_valid_i,
    input logic [33:0] bi_line_i,
    input logic [15:0] bi_fly_i,
    input logic [15:0] has_waiter_i,
    input logic [15:0] wk_hold_i,
    input logic [31:0] det_i,
    input logic [31:0] wait_i,
    input logic [1:0] det_clear_i,
    input logic [2*34-1:0] em_lk_line_i,
    input logic [1:0] em_lk_hart_i,
    input logic [3:0] wk_rd_idx_i,
    input logic [2:0] wk_rd_word_i,
    input logic inst_grant_i,
    input logic inst_end_valid_i,
    input logic [3:0] inst_end_idx_i,
    input logic inst_end_done_i,
    input logic [3:0] inst_rd_idx_i,
    input logic [3:0] srv_idx_i,
    input logic [1:0] srv_beat_i,
    input logic dc_rd_req_ready_i,
    input logic dc_fill_valid_i,
    input logic [3:0] dc_fill_mshr_i,
    input logic [1:0] dc_fill_beat_i,
    input logic dc_fill_last_i,
    input logic [127:0] dc_fill_data_i,
    input logic dc_fill_err_i
);

  localparam int N = 16;
  localparam int LW = 34;
  localparam logic [2:0] S_FREE = 3'd0;
  localparam logic [2:0] S_REQ = 3'd1;
  localparam logic [2:0] S_OUT = 3'd2;
  localparam logic [2:0] S_FILLED = 3'd3;
  localparam logic [2:0] S_INST = 3'd4;
  localparam logic [2:0] S_DONE = 3'd5;
  localparam logic [1:0] O_OK = 2'd0;
  localparam logic [1:0] K_STORE = 2'd3;

  // Reset for the first cycle only
  logic rst_ni = 1'b0;
  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  logic [5:0] rsp_outcome;
  logic [11:0] rsp_idx;
  logic inst_req_valid;
  logic [3:0] inst_req_idx;
  logic [33:0] inst_req_line;
  logic [511:0] inst_rd_data;
  logic [127:0] srv_data;
  logic [15:0] serveable;
  logic bi_served;
  logic em_wr_valid;
  logic [33:0] em_wr_line;
  logic [1:0] em_wr_harts;
  logic [1:0] em_lk_hit;
  logic [15:0] bi_except;
  logic [63:0] wk_rd_data;
  logic [15:0] mark;
  logic [15:0] err;
  logic rd_valid;
  logic [3:0] rd_mshr;
  logic [33:0] rd_line;
  logic rd_pf;
  logic fill_ready;
  logic fill_valid;
  logic [3:0] fill_mshr;
  logic [15:0] done_vec;
  logic [15:0] done_err_vec;
  logic [4:0] busy_count;
  logic [1:0] kept;
  logic [4:0] pf_busy;
  logic [15:0] alloc_vec;
  logic [31:0] alloc_pf;
  logic [15:0] store_pend;
  logic [15:0] has_store;
  logic [3:0] pf_issued;
  logic [3:0] pf_dropped;
  logic fevt_valid;
  logic [3:0] fevt_code;
  logic fevt_hart;
  logic [33:0] fevt_line;

  jc_dc_mshr #(
      .NUM_HARTS(2)
  ) u_mshr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_kind_i(req_kind_i),
      .req_line_i(req_line_i),
      .req_hart_i(req_hart_i),
      .req_ra_i(req_ra_i),
      .req_lock_i(req_lock_i),
      .dr_prog_i(dr_prog_i),
      .lk_prog_i(lk_prog_i),
      .st_word_i(st_word_i),
      .st_mask_i(st_mask_i),
      .st_data_i(st_data_i),
      .rsp_outcome_o(rsp_outcome),
      .rsp_idx_o(rsp_idx),
      .pf_cap_i(pf_cap_i),
      .sleep_i(sleep_i),
      .walk_i(walk_i),
      .wbb_busy_i(wbb_busy_i),
      .wbb_lines_i(wbb_lines_i),
      .wbb_free_i(wbb_free_i),
      .bi_valid_i(bi_valid_i),
      .bi_line_i(bi_line_i),
      .bi_fly_i(bi_fly_i),
      .bi_served_o(bi_served),
      .bi_except_o(bi_except),
      .has_waiter_i(has_waiter_i),
      .wk_hold_i(wk_hold_i),
      .det_i(det_i),
      .wait_i(wait_i),
      .det_clear_i(det_clear_i),
      .em_wr_valid_o(em_wr_valid),
      .em_wr_line_o(em_wr_line),
      .em_wr_harts_o(em_wr_harts),
      .em_lk_line_i(em_lk_line_i),
      .em_lk_hart_i(em_lk_hart_i),
      .em_lk_hit_o(em_lk_hit),
      .inst_req_valid_o(inst_req_valid),
      .inst_req_idx_o(inst_req_idx),
      .inst_req_line_o(inst_req_line),
      .inst_grant_i(inst_grant_i),
      .inst_end_valid_i(inst_end_valid_i),
      .inst_end_idx_i(inst_end_idx_i),
      .inst_end_done_i(inst_end_done_i),
      .inst_rd_idx_i(inst_rd_idx_i),
      .inst_rd_data_o(inst_rd_data),
      .srv_idx_i(srv_idx_i),
      .srv_beat_i(srv_beat_i),
      .srv_data_o(srv_data),
      .serveable_o(serveable),
      .wk_rd_idx_i(wk_rd_idx_i),
      .wk_rd_word_i(wk_rd_word_i),
      .wk_rd_data_o(wk_rd_data),
      .mark_o(mark),
      .err_o(err),
      .dc_rd_req_valid_o(rd_valid),
      .dc_rd_req_ready_i(dc_rd_req_ready_i),
      .dc_rd_req_mshr_o(rd_mshr),
      .dc_rd_req_line_o(rd_line),
      .dc_rd_req_pf_o(rd_pf),
      .dc_fill_valid_i(dc_fill_valid_i),
      .dc_fill_ready_o(fill_ready),
      .dc_fill_mshr_i(dc_fill_mshr_i),
      .dc_fill_beat_i(dc_fill_beat_i),
      .dc_fill_last_i(dc_fill_last_i),
      .dc_fill_data_i(dc_fill_data_i),
      .dc_fill_err_i(dc_fill_err_i),
      .fill_valid_o(fill_valid),
      .fill_mshr_o(fill_mshr),
      .done_vec_o(done_vec),
      .done_err_vec_o(done_err_vec),
      .busy_count_o(busy_count),
      .kept_o(kept),
      .pf_busy_o(pf_busy),
      .alloc_vec_o(alloc_vec),
      .alloc_pf_o(alloc_pf),
      .store_pend_o(store_pend),
      .has_store_o(has_store),
      .pf_issued_o(pf_issued),
      .pf_dropped_o(pf_dropped),
      .fevt_valid_o(fevt_valid),
      .fevt_code_o(fevt_code),
      .fevt_hart_o(fevt_hart),
      .fevt_line_o(fevt_line)
  );

  // MSHRs free and held by each hart, and the share of each hart: two less what it holds while
  // awake, and while asleep one if a store, locked read or walk of it waits, else none
  localparam logic [1:0] O_FULL = 2'd2;
  function automatic logic [4:0] need(input logic asleep, input logic keep, input logic [4:0] held);
    if (asleep) return keep ? 5'd1 : 5'd0;
    return (held >= 5'd2) ? 5'd0 : 5'd2 - held;
  endfunction
  // jc_dc registers sleep_i, the sleep state of the next cycle, so the share of a cycle follows
  // sleep_i of the cycle before
  logic [1:0] asleep_q;
  always_ff @(posedge clk_i) asleep_q <= rst_ni ? sleep_i : 2'b00;

  logic [4:0] free_n;
  logic [4:0] held_n[2];
  logic req_writer;
  logic [4:0] allocs[2];
  logic [4:0] free_after;
  always_comb begin
    free_n = '0;
    held_n[0] = '0;
    held_n[1] = '0;
    for (int m = 0; m < N; m++) begin
      if (u_mshr.state_q[m] == S_FREE) free_n = free_n + 5'd1;
      else held_n[u_mshr.hart_q[m]] = held_n[u_mshr.hart_q[m]] + 5'd1;
    end
    req_writer = req_kind_i[1:0] == K_STORE || (req_kind_i[1:0] == 2'd2 && req_lock_i);
    allocs[0] = '0;
    allocs[1] = '0;
    for (int r = 0; r < 3; r++) begin
      if (u_mshr.req_alloc[r]) allocs[req_hart_i[r]] = allocs[req_hart_i[r]] + 5'd1;
    end
    free_after = free_n - allocs[0] - allocs[1];
  end

  // Entry states read from the unit
  logic [2:0] st[N];
  logic [LW-1:0] ln[N];
  logic [N-1:0] active;
  always_comb begin
    for (int m = 0; m < N; m++) begin
      st[m] = u_mshr.state_q[m];
      ln[m] = u_mshr.line_q[m];
      active[m] = st[m] == S_REQ || st[m] == S_OUT || st[m] == S_FILLED || st[m] == S_INST;
    end
  end

  // Environment: jc_biu answers only reads it accepted, one answer per read (jc_dc document,
  // Misses). The main pipe grants an install only when one is requested and reports the end of
  // each granted install once.
  logic [N-1:0] out_q;
  logic [N-1:0] inst_q;
  logic rd_take;
  logic fill_end;
  assign rd_take  = rd_valid && dc_rd_req_ready_i;
  assign fill_end = dc_fill_valid_i && dc_fill_last_i;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_q  <= '0;
      inst_q <= '0;
    end else begin
      for (int m = 0; m < N; m++) begin
        if (rd_take && rd_mshr == m[3:0]) out_q[m] <= 1'b1;
        if (fill_end && dc_fill_mshr_i == m[3:0]) out_q[m] <= 1'b0;
        if (inst_grant_i && inst_req_idx == m[3:0]) inst_q[m] <= 1'b1;
        if (inst_end_valid_i && inst_end_idx_i == m[3:0]) inst_q[m] <= 1'b0;
      end
    end
  end
  always_comb begin
    assume (!dc_fill_valid_i || out_q[dc_fill_mshr_i]);
    assume (!inst_grant_i || inst_req_valid);
    assume (!inst_end_valid_i || inst_q[inst_end_idx_i]);
    assume (!(inst_grant_i && inst_end_valid_i && inst_end_idx_i == inst_req_idx));
    // A waiting hart is a waiter of the MSHR
    for (int m = 0; m < N; m++) assume (!(wait_i[m] || wait_i[N+m]) || has_waiter_i[m]);
    // A hart asleep in WFI holds no LQ entry, so it has no request in the load pipes while
    // jc_dc counts it as asleep
    for (int r = 1; r < 3; r++) assume (!(req_valid_i[r] && asleep_q[req_hart_i[r]]));
  end

  // Reads reported to jc_ra: one allocation bit before each read, one fill pulse after it
  logic [N-1:0] rpt_q;
  // Miss ends reported, at most one for each allocation
  logic [N-1:0] end_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rpt_q <= '0;
      end_q <= '0;
    end else begin
      for (int m = 0; m < N; m++) begin
        if (fill_valid && fill_mshr == m[3:0]) rpt_q[m] <= 1'b0;
        if (alloc_vec[m]) rpt_q[m] <= 1'b1;
        if (st[m] == S_FREE) end_q[m] <= 1'b0;
        if (done_vec[m]) end_q[m] <= 1'b1;
      end
    end
  end

  // Requests answered OK in the cycle before, and what they named
  logic [2:0] ok_q;
  logic [3:0] ok_idx_q[3];
  logic [LW-1:0] ok_line_q[3];
  logic [N-1:0] stored_q;
  logic [N-1:0] to_done_q;
  logic [N-1:0] legal_end_q;
  logic past_valid = 1'b0;
  always_ff @(posedge clk_i) begin
    past_valid <= rst_ni;
    for (int r = 0; r < 3; r++) begin
      ok_q[r] <= rst_ni && req_valid_i[r] && rsp_outcome[r*2+:2] == O_OK;
      ok_idx_q[r] <= rsp_idx[r*4+:4];
      ok_line_q[r] <= req_line_i[r*LW+:LW];
    end
    for (int m = 0; m < N; m++) begin
      stored_q[m] <= has_store[m] || (u_mshr.st_merge && u_mshr.st_idx == m[3:0]);
      to_done_q[m] <= st[m] != S_DONE;
      legal_end_q[m] <= (inst_end_valid_i && inst_end_done_i && inst_end_idx_i == m[3:0]) ||
          (fill_end && dc_fill_err_i && dc_fill_mshr_i == m[3:0]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < N; i++) begin
        // Legal states only
        assert (st[i] <= S_DONE);
        // A line is in at most one MSHR
        for (int j = i + 1; j < N; j++) begin
          assert (!(active[i] && active[j] && ln[i] == ln[j]));
        end
        // One read in flight per MSHR, so each fill answers one busy MSHR
        assert (out_q[i] == (st[i] == S_OUT));
        assert (inst_q[i] == (st[i] == S_INST));
        // Each read is reported once before its fill pulse
        assert (!(fill_valid && fill_mshr == i[3:0]) || rpt_q[i]);
        assert (!alloc_vec[i] || !rpt_q[i] || (fill_valid && fill_mshr == i[3:0]));
        assert (!done_vec[i] || !end_q[i]);
        // Link the reports to the states, so that induction holds
        assert (!done_vec[i] || st[i] == S_DONE);
        assert (!end_q[i] || st[i] == S_DONE || st[i] == S_FREE);
        assert (!(alloc_vec[i] || rpt_q[i]) || (fill_valid && fill_mshr == i[3:0]) ||
                st[i] == S_REQ || st[i] == S_OUT);
        assert (!(st[i] == S_REQ || st[i] == S_OUT) || alloc_vec[i] || rpt_q[i]);
        // An MSHR with a waiter is not freed, so no merged load is lost
        assert (!(st[i] == S_FREE && has_store[i]));
        // A fill that is not to be installed never holds a committed store's bytes
        assert (!(u_mshr.noinst_q[i] && has_store[i]));
        assert (!(st[i] == S_FREE && (rpt_q[i] || out_q[i])));
      end
      // A hart that allocates leaves the other hart's share free, and a store or locked read of
      // a hart that holds fewer than two is refused only while at most one MSHR is free, or
      // none beside a hart that is awake
      for (int h = 0; h < 2; h++) begin
        assert (allocs[h] == 5'd0 ||
                free_after >= need(asleep_q[1-h], u_mshr.keep_one[1-h], held_n[1-h] + allocs[1-h]));
      end
      assert (!(req_valid_i[0] && req_writer && held_n[req_hart_i[0]] < 5'd2 && free_n >= 5'd2 &&
                rsp_outcome[1:0] == O_FULL));
      assert (!(req_valid_i[0] && req_writer && held_n[req_hart_i[0]] < 5'd2 && free_n != 5'd0 &&
                !asleep_q[~req_hart_i[0]] && rsp_outcome[1:0] == O_FULL));
      assert (!(kept[0] && kept[1]) || u_mshr.guard != 2'b00 || (asleep_q & u_mshr.keep_one) != 2'b00);
      // The share reads the sleep state registered from sleep_i
      assert (u_mshr.asleep[1:0] == asleep_q);
      // A pending read names an MSHR that waits for it, with its line
      assert (!rd_valid || (st[rd_mshr] == S_REQ && rd_line == ln[rd_mshr]));
      assert (!dc_fill_valid_i || st[dc_fill_mshr_i] == S_OUT);
      assert (!inst_req_valid || st[inst_req_idx] == S_FILLED);
    end
    if (past_valid) begin
      // A request answered OK is held by the MSHR it names, joined or allocated
      for (int r = 0; r < 3; r++) begin
        assert (!ok_q[r] || (st[ok_idx_q[r]] != S_FREE && ln[ok_idx_q[r]] == ok_line_q[r]));
      end
      // Merged store bytes end only with an install or a failed fill
      for (int m = 0; m < N; m++) begin
        assert (!(stored_q[m] && to_done_q[m] && st[m] == S_DONE) || legal_end_q[m]);
      end
    end
  end

  // Reachable: a load merged into a read in flight, a miss that ended, and a back-invalidate
  // that meets a read on the bus which holds merged stores
  always_comb begin
    if (past_valid) begin
      cover (ok_q[1] && st[ok_idx_q[1]] == S_OUT && !alloc_vec[ok_idx_q[1]]);
      cover (done_vec != '0);
      cover (bi_except != '0);
      // A load refused by the other hart's share while MSHRs are free
      cover (req_valid_i[1] && req_kind_i[3:2] == 2'd0 && rsp_outcome[3:2] == O_FULL && free_n != 5'd0 &&
             u_mshr.guard == 2'b00);
    end
  end

  // An MSHR with waiters stays until they are served
  logic [N-1:0] wait_done_q;
  always_ff @(posedge clk_i) begin
    for (int m = 0; m < N; m++) wait_done_q[m] <= rst_ni && st[m] == S_DONE && has_waiter_i[m];
  end
  always_comb begin
    if (past_valid) begin
      for (int m = 0; m < N; m++) assert (!wait_done_q[m] || st[m] != S_FREE);
    end
  end

endmodule
