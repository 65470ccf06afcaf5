// Miss status holding registers

module jc_dc_mshr #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    req_valid_i,
    req_kind_i,
    req_line_i,
    req_hart_i,
    req_ra_i,
    req_lock_i,
    dr_prog_i,
    lk_prog_i,
    st_word_i,
    st_mask_i,
    st_data_i,
    rsp_outcome_o,
    rsp_idx_o,
    pf_cap_i,
    sleep_i,
    walk_i,
    wbb_busy_i,
    wbb_lines_i,
    wbb_free_i,
    bi_valid_i,
    bi_line_i,
    bi_fly_i,
    bi_served_o,
    bi_except_o,
    has_waiter_i,
    wk_hold_i,
    det_i,
    wait_i,
    det_clear_i,
    em_wr_valid_o,
    em_wr_line_o,
    em_wr_harts_o,
    em_lk_line_i,
    em_lk_hart_i,
    em_lk_hit_o,
    inst_req_valid_o,
    inst_req_idx_o,
    inst_req_line_o,
    inst_grant_i,
    inst_end_valid_i,
    inst_end_idx_i,
    inst_end_done_i,
    inst_rd_idx_i,
    inst_rd_data_o,
    srv_idx_i,
    srv_beat_i,
    srv_data_o,
    serveable_o,
    wk_rd_idx_i,
    wk_rd_word_i,
    wk_rd_data_o,
    mark_o,
    err_o,
    dc_rd_req_valid_o,
    dc_rd_req_ready_i,
    dc_rd_req_mshr_o,
    dc_rd_req_line_o,
    dc_rd_req_pf_o,
    dc_fill_valid_i,
    dc_fill_ready_o,
    dc_fill_mshr_i,
    dc_fill_beat_i,
    dc_fill_last_i,
    dc_fill_data_i,
    dc_fill_err_i,
    fill_valid_o,
    fill_mshr_o,
    done_vec_o,
    done_err_vec_o,
    done_bi_vec_o,
    busy_count_o,
    kept_o,
    park_o,
    pf_busy_o,
    alloc_vec_o,
    alloc_pf_o,
    store_pend_o,
    store_hart_o,
    store_seen_o,
    has_store_o,
    fill_wait_o,
    pf_issued_o,
    pf_dropped_o,
    fevt_valid_o,
    fevt_code_o,
    fevt_hart_o,
    fevt_line_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_dc_defs.vh"

  // Requester 0 is the main pipe, 1 and 2 are the load pipes
  localparam REQ_N = 3;
  localparam CNT_W = 5;

  input wire clk_i;
  input wire rst_ni;

  // Requests
  input wire [REQ_N-1:0] req_valid_i;
  input wire [REQ_N*DC_MK_W-1:0] req_kind_i;
  input wire [REQ_N*LINE_ADDR_W-1:0] req_line_i;
  input wire [REQ_N*HART_W-1:0] req_hart_i;
  input wire req_ra_i;
  input wire req_lock_i;
  input wire [NUM_HARTS-1:0] dr_prog_i;
  input wire lk_prog_i;
  input wire [L1D_BANK_W-1:0] st_word_i;
  input wire [DC_WORD_BYTES-1:0] st_mask_i;
  input wire [XLEN-1:0] st_data_i;
  output reg [REQ_N*DC_MO_W-1:0] rsp_outcome_o;
  output reg [REQ_N*MSHR_IDX_W-1:0] rsp_idx_o;
  input wire [CNT_W-1:0] pf_cap_i;

  // Harts asleep in WFI in the next cycle, and harts with a walk in jc_dc
  input wire [NUM_HARTS-1:0] sleep_i;
  input wire [NUM_HARTS-1:0] walk_i;

  // Write-back buffer lines that hold a read back
  input wire [WBB_N-1:0] wbb_busy_i;
  input wire [WBB_N*LINE_ADDR_W-1:0] wbb_lines_i;
  input wire [WBB_N-1:0] wbb_free_i;

  // Back-invalidate arrival
  input wire bi_valid_i;
  input wire [LINE_ADDR_W-1:0] bi_line_i;
  input wire [MSHR_N-1:0] bi_fly_i;
  output wire bi_served_o;
  output wire [MSHR_N-1:0] bi_except_o;

  // Waiters per MSHR, and MSHRs whose line buffer a walk still reads
  input wire [MSHR_N-1:0] has_waiter_i;
  input wire [MSHR_N-1:0] wk_hold_i;

  // Waiters detached at runahead entry and waiters that stay, by hart, and harts whose marks end
  input wire [NUM_HARTS*MSHR_N-1:0] det_i;
  input wire [NUM_HARTS*MSHR_N-1:0] wait_i;
  input wire [NUM_HARTS-1:0] det_clear_i;

  // Error mark of a failed fill, and the DA lookups of the load pipes
  output wire em_wr_valid_o;
  output wire [LINE_ADDR_W-1:0] em_wr_line_o;
  output wire [NUM_HARTS-1:0] em_wr_harts_o;
  input wire [2*LINE_ADDR_W-1:0] em_lk_line_i;
  input wire [2*HART_W-1:0] em_lk_hart_i;
  output reg [1:0] em_lk_hit_o;

  // Install
  output wire inst_req_valid_o;
  output wire [MSHR_IDX_W-1:0] inst_req_idx_o;
  output wire [LINE_ADDR_W-1:0] inst_req_line_o;
  input wire inst_grant_i;
  input wire inst_end_valid_i;
  input wire [MSHR_IDX_W-1:0] inst_end_idx_i;
  input wire inst_end_done_i;
  input wire [MSHR_IDX_W-1:0] inst_rd_idx_i;
  output wire [DC_LINE_DATA_W-1:0] inst_rd_data_o;

  // Serving waiters
  input wire [MSHR_IDX_W-1:0] srv_idx_i;
  input wire [DC_BEAT_W-1:0] srv_beat_i;
  output wire [DC_BEAT_DATA_W-1:0] srv_data_o;
  output wire [MSHR_N-1:0] serveable_o;
  input wire [MSHR_IDX_W-1:0] wk_rd_idx_i;
  input wire [L1D_BANK_W-1:0] wk_rd_word_i;
  output wire [XLEN-1:0] wk_rd_data_o;
  output wire [MSHR_N-1:0] mark_o;
  output wire [MSHR_N-1:0] err_o;

  // Line reads to jc_biu
  output reg dc_rd_req_valid_o;
  input wire dc_rd_req_ready_i;
  output reg [MSHR_IDX_W-1:0] dc_rd_req_mshr_o;
  output reg [LINE_ADDR_W-1:0] dc_rd_req_line_o;
  output reg dc_rd_req_pf_o;

  // Fill beats from jc_biu
  input wire dc_fill_valid_i;
  output wire dc_fill_ready_o;
  input wire [MSHR_IDX_W-1:0] dc_fill_mshr_i;
  input wire [DC_BEAT_W-1:0] dc_fill_beat_i;
  input wire dc_fill_last_i;
  input wire [DC_BEAT_DATA_W-1:0] dc_fill_data_i;
  input wire dc_fill_err_i;

  // Fill arrival, registered, and the internal end of an MSHR's miss
  output reg fill_valid_o;
  output reg [MSHR_IDX_W-1:0] fill_mshr_o;
  output reg [MSHR_N-1:0] done_vec_o;
  output reg [MSHR_N-1:0] done_err_vec_o;
  output reg [MSHR_N-1:0] done_bi_vec_o;

  // Counters and events
  output wire [CNT_W-1:0] busy_count_o;
  output reg [NUM_HARTS-1:0] kept_o;
  output reg [NUM_HARTS-1:0] park_o;
  output wire [CNT_W-1:0] pf_busy_o;
  output reg [MSHR_N-1:0] alloc_vec_o;
  output reg [NUM_HARTS*MSHR_N-1:0] alloc_pf_o;
  output wire [MSHR_N-1:0] store_pend_o;
  output wire [NUM_HARTS*MSHR_N-1:0] store_hart_o;
  output wire [MSHR_N-1:0] store_seen_o;
  output wire [MSHR_N-1:0] has_store_o;
  output reg [NUM_HARTS-1:0] fill_wait_o;
  output reg [NUM_HARTS*2-1:0] pf_issued_o;
  output reg [NUM_HARTS*2-1:0] pf_dropped_o;
  output reg fevt_valid_o;
  output reg [APB_ERR_EVT_W-1:0] fevt_code_o;
  output reg [HART_W-1:0] fevt_hart_o;
  output reg [LINE_ADDR_W-1:0] fevt_line_o;

  reg [DC_MS_W-1:0] state_q[0:MSHR_N-1];
  reg [LINE_ADDR_W-1:0] line_q[0:MSHR_N-1];
  reg [HART_W-1:0] hart_q[0:MSHR_N-1];
  reg [MSHR_N-1:0] pf_q;
  reg [MSHR_N-1:0] ra_walk_q;
  reg [MSHR_N-1:0] noinst_q;
  reg [MSHR_N-1:0] lk_q;
  reg [MSHR_N-1:0] mark_q;
  reg [MSHR_N-1:0] err_q;
  reg [WBB_N-1:0] blk_q[0:MSHR_N-1];
  reg [LINE_BYTES-1:0] smask_q[0:MSHR_N-1];
  reg [NUM_HARTS-1:0] st_hart_q[0:MSHR_N-1];
  reg [MSHR_N-1:0] seen_q;
  reg [NUM_HARTS-1:0] det_q[0:MSHR_N-1];

  // Fill beat of this cycle
  wire fill_take = dc_fill_valid_i;
  wire fill_end = fill_take && dc_fill_last_i;
  wire [MSHR_IDX_W-1:0] fill_idx = dc_fill_mshr_i;

  // ---------------------------------------------------------------- entry view
  wire [MSHR_N-1:0] free;
  wire [MSHR_N-1:0] active;
  wire [MSHR_N-1:0] has_store;
  wire [MSHR_N-1:0] bi_hit;
  wire [MSHR_N-1:0] bi_mark;
  wire [MSHR_N-1:0] bi_served;
  wire [MSHR_N-1:0] filled;
  wire [MSHR_N-1:0] ending;
  wire [MSHR_N-1:0] rd_ok;

  genvar entry;
  genvar st_g;
  generate
    for (entry = 0; entry < MSHR_N; entry = entry + 1) begin : g_view
      wire [DC_MS_W-1:0] st = state_q[entry];
      assign free[entry] = (st == DC_MS_FREE);
      assign active[entry] = (st == DC_MS_REQ) || (st == DC_MS_OUT) || (st == DC_MS_FILLED) ||
          (st == DC_MS_INST);
      assign has_store[entry] = |smask_q[entry];
      // A back-invalidate meets only reads on the bus; jc_biu issues a held read after the response
      assign bi_hit[entry] = bi_valid_i && (line_q[entry] == bi_line_i) &&
          (((st == DC_MS_OUT) && bi_fly_i[entry]) || (st == DC_MS_FILLED) || (st == DC_MS_INST));
      // An MSHR that holds a committed store or a locked access installs its fill anyway
      assign bi_mark[entry] = bi_hit[entry] && !has_store[entry] && !lk_q[entry];
      assign bi_except_o[entry] = bi_hit[entry] && (has_store[entry] || lk_q[entry]);
      assign bi_served[entry] = bi_mark[entry] && ((st == DC_MS_FILLED) || (st == DC_MS_INST));
      assign filled[entry] = (st == DC_MS_FILLED) || (st == DC_MS_INST);
      assign ending[entry] = (st == DC_MS_INST) ||
          (fill_end && (fill_idx == entry) && (st == DC_MS_OUT)) || (bi_mark[entry] && (st == DC_MS_FILLED));
      assign rd_ok[entry] = (st == DC_MS_REQ) && (blk_q[entry] == {WBB_N{1'b0}});
      assign serveable_o[entry] = (st == DC_MS_FILLED) || (st == DC_MS_DONE);
      assign mark_o[entry] = mark_q[entry];
      assign err_o[entry] = err_q[entry];
      assign store_pend_o[entry] = active[entry] && has_store[entry];
      for (st_g = 0; st_g < NUM_HARTS; st_g = st_g + 1) begin : g_store_hart
        assign store_hart_o[st_g*MSHR_N+entry] = st_hart_q[entry][st_g];
      end
      // Stores that a load may have read: the line has arrived since the allocation
      assign store_seen_o[entry] = active[entry] && has_store[entry] && (seen_q[entry] || filled[entry]);
      assign has_store_o[entry] = has_store[entry];
    end
  endgenerate

  // ---------------------------------------------------------------- counts
  function [CNT_W-1:0] popcount;
    input [MSHR_N-1:0] bits;
    integer index;
    begin
      popcount = {CNT_W{1'b0}};
      for (index = 0; index < MSHR_N; index = index + 1) begin
        popcount = popcount + {{(CNT_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  // The line buffer may have served loads although the line is not in the tags
  assign bi_served_o = |bi_served;

  wire [CNT_W-1:0] pf_count = popcount(pf_q & ~free);
  wire [CNT_W-1:0] free_count = popcount(free);
  assign busy_count_o = popcount(~free);
  assign pf_busy_o = pf_count;

  // MSHRs held by each hart, counted by the hart that allocated them
  reg [MAX_HARTS*CNT_W-1:0] held;
  reg [MSHR_N-1:0] held_vec;
  integer held_h;
  integer held_m;

  always @(*) begin
    held = {(MAX_HARTS * CNT_W) {1'b0}};
    held_vec = {MSHR_N{1'b0}};
    for (held_h = 0; held_h < NUM_HARTS; held_h = held_h + 1) begin
      for (held_m = 0; held_m < MSHR_N; held_m = held_m + 1) begin
        held_vec[held_m] = !free[held_m] && (hart_q[held_m] == held_h[HART_W-1:0]);
      end
      held[held_h*CNT_W+:CNT_W] = popcount(held_vec);
    end
  end

  // Free MSHRs that a hart must leave for the other hart's share. A hart asleep in WFI keeps
  // one only while a store, locked access or walk of it waits for one, whatever it holds.
  function automatic [CNT_W-1:0] need_of;
    input asleep;
    input keep_one;
    input [CNT_W-1:0] held_count;
    begin
      if (asleep) begin
        need_of = keep_one ? {{(CNT_W - 1) {1'b0}}, 1'b1} : {CNT_W{1'b0}};
      end else begin
        need_of = (held_count >= DC_MSHR_RSV) ? {CNT_W{1'b0}} : (DC_MSHR_RSV - held_count);
      end
    end
  endfunction

  // Lowest set bit
  function [MSHR_N-1:0] lowest;
    input [MSHR_N-1:0] bits;
    begin
      lowest = bits & (~bits + {{(MSHR_N - 1) {1'b0}}, 1'b1});
    end
  endfunction

  function [MSHR_IDX_W-1:0] encode;
    input [MSHR_N-1:0] onehot;
    integer index;
    begin
      encode = {MSHR_IDX_W{1'b0}};
      for (index = 0; index < MSHR_N; index = index + 1) begin
        if (onehot[index]) begin
          encode = index[MSHR_IDX_W-1:0];
        end
      end
    end
  endfunction

  // Three free entries for three allocations in one cycle
  wire [MSHR_N-1:0] free0 = lowest(free);
  wire [MSHR_N-1:0] free1 = lowest(free & ~free0);
  wire [MSHR_N-1:0] free2 = lowest(free & ~free0 & ~free1);

  // ---------------------------------------------------------------- requests
  // Line of a committed store of each hart and of a locked access that wait for a marked MSHR
  // to be freed. No load or walk allocates an MSHR of that line meanwhile, so the waiting access
  // takes the next MSHR of the line, or joins one that a store or locked access allocated, and
  // no back-invalidate can mark it.
  reg [MAX_HARTS-1:0] wt_st_q;
  reg [MAX_HARTS*LINE_ADDR_W-1:0] wt_st_line_q;
  reg wt_lk_q;
  reg [LINE_ADDR_W-1:0] wt_lk_line_q;

  // Harts whose committed store or locked access found no MSHR that it may take. Until it is
  // performed, no other request of the hart allocates one, so it takes the next one of the share.
  reg [MAX_HARTS-1:0] st_wait_q;
  reg [MAX_HARTS*LINE_ADDR_W-1:0] st_wait_line_q;
  reg lk_wait_q;
  reg [HART_W-1:0] lk_wait_hart_q;
  reg [MAX_HARTS-1:0] guard;
  integer guard_h;

  always @(*) begin
    guard = {MAX_HARTS{1'b0}};
    for (guard_h = 0; guard_h < NUM_HARTS; guard_h = guard_h + 1) begin
      guard[guard_h] = (NUM_HARTS > 1) &&
          (st_wait_q[guard_h] || (lk_wait_q && (lk_wait_hart_q == guard_h[HART_W-1:0])));
    end
  end

  // Register the harts asleep in WFI. Read from the port, sleep_i reached mshr_kept_o and the
  // allocation within one cycle and failed timing at the unit's layout, so jc_rob gives it one
  // cycle early and this flop equals its sleep state.
  reg [NUM_HARTS-1:0] sleep_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_q <= {NUM_HARTS{1'b0}};
    end else begin
      sleep_q <= sleep_i;
    end
  end

  // Find the harts asleep in WFI, and those of them that keep one MSHR
  reg [MAX_HARTS-1:0] asleep;
  reg [MAX_HARTS-1:0] keep_one;
  integer sleep_h;

  always @(*) begin
    asleep   = {MAX_HARTS{1'b0}};
    keep_one = {MAX_HARTS{1'b0}};
    for (sleep_h = 0; sleep_h < NUM_HARTS; sleep_h = sleep_h + 1) begin
      asleep[sleep_h]   = sleep_q[sleep_h];
      keep_one[sleep_h] = guard[sleep_h] || walk_i[sleep_h];
    end
  end

  // Gather the lines that a store of each hart or a locked access waits on
  localparam WAIT_N = NUM_HARTS + 1;
  wire [WAIT_N-1:0] wt_valid = {wt_lk_q, wt_st_q[NUM_HARTS-1:0]};
  wire [WAIT_N*LINE_ADDR_W-1:0] wt_lines = {wt_lk_line_q, wt_st_line_q[NUM_HARTS*LINE_ADDR_W-1:0]};

  // Test a line against the waited lines
  function automatic waited_on;
    input [LINE_ADDR_W-1:0] line;
    input [WAIT_N-1:0] valid;
    input [WAIT_N*LINE_ADDR_W-1:0] lines;
    integer wait_index;
    begin
      waited_on = 1'b0;
      for (wait_index = 0; wait_index < WAIT_N; wait_index = wait_index + 1) begin
        if (valid[wait_index] && (lines[wait_index*LINE_ADDR_W+:LINE_ADDR_W] == line)) begin
          waited_on = 1'b1;
        end
      end
    end
  endfunction

  reg [REQ_N-1:0] req_alloc;
  reg [REQ_N*MSHR_N-1:0] req_alloc_vec;
  reg [REQ_N-1:0] req_ok;
  reg [REQ_N-1:0] req_pf_drop;
  reg [REQ_N*DC_MO_W-1:0] raw_outcome;
  reg [MSHR_N-1:0] demand_join;
  reg [MSHR_N-1:0] pf_alloc;

  integer req;
  integer prev;
  integer index;

  always @(*) begin : p_req
    reg [MSHR_N-1:0] match;
    reg [LINE_ADDR_W-1:0] line;
    reg [DC_MK_W-1:0] kind;
    reg [1:0] allocs;
    reg [CNT_W-1:0] pfs;
    reg [MSHR_N-1:0] pick;
    reg followed;
    reg [DC_MO_W-1:0] outcome;
    reg [MSHR_IDX_W-1:0] idx;
    reg writer;
    reg waited;
    reg [HART_W-1:0] owner;
    reg [HART_W-1:0] other;
    reg [CNT_W-1:0] frees;
    reg [MAX_HARTS*CNT_W-1:0] holds;
    reg share_ok;
    reg guard_ok;

    req_alloc = {REQ_N{1'b0}};
    req_alloc_vec = {(REQ_N * MSHR_N) {1'b0}};
    req_ok = {REQ_N{1'b0}};
    req_pf_drop = {REQ_N{1'b0}};
    raw_outcome = {(REQ_N * DC_MO_W) {1'b0}};
    rsp_outcome_o = {(REQ_N * DC_MO_W) {1'b0}};
    rsp_idx_o = {(REQ_N * MSHR_IDX_W) {1'b0}};
    demand_join = {MSHR_N{1'b0}};
    pf_alloc = {MSHR_N{1'b0}};
    allocs = 2'd0;
    pfs = pf_count;
    frees = free_count;
    holds = held;

    for (req = 0; req < REQ_N; req = req + 1) begin
      line = req_line_i[req*LINE_ADDR_W+:LINE_ADDR_W];
      kind = req_kind_i[req*DC_MK_W+:DC_MK_W];
      for (index = 0; index < MSHR_N; index = index + 1) begin
        match[index] = active[index] && (line_q[index] == line);
      end
      outcome = DC_MO_FULL;
      idx = {MSHR_IDX_W{1'b0}};
      followed = 1'b0;

      // Follow an earlier request for the same line in this cycle
      for (prev = 0; prev < req; prev = prev + 1) begin
        if (!followed && req_valid_i[prev] && !req_pf_drop[prev] &&
            (req_line_i[prev*LINE_ADDR_W+:LINE_ADDR_W] == line)) begin
          followed = 1'b1;
          outcome = raw_outcome[prev*DC_MO_W+:DC_MO_W];
          idx = rsp_idx_o[prev*MSHR_IDX_W+:MSHR_IDX_W];
        end
      end

      // A store or locked access retries in the cycle in which a back-invalidate of its line arrives
      writer = (kind == DC_MK_STORE) || ((req == 0) && (kind == DC_MK_TOUCH) && req_lock_i);

      waited = waited_on(line, wt_valid, wt_lines);

      // Leave the other hart free MSHRs for its share, and let a waiting store or locked access
      // of the hart go first
      owner = req_hart_i[req*HART_W+:HART_W];
      other = ~owner;
      share_ok = (NUM_HARTS == 1) ||
          (frees > need_of(asleep[other], keep_one[other], holds[other*CNT_W+:CNT_W]));
      guard_ok = !guard[owner] || ((req == 0) && writer);

      if (!followed && writer && bi_valid_i && (bi_line_i == line)) begin
        outcome = DC_MO_BUSY;
        idx = encode(match);
      end else if (!followed) begin
        if (|match) begin
          idx = encode(match);
          // A load joins only until the last beat, so the waiters to serve are known then. A
          // miss that ends in this cycle takes no store, locked access or walk, and a store or
          // locked access never joins a fill that is not to be installed.
          if ((kind == DC_MK_LOAD) || (kind == DC_MK_PF)) begin
            outcome = (|(match & filled)) ? DC_MO_BUSY : DC_MO_OK;
          end else begin
            outcome = ((|(match & ending)) || (writer && (|(match & noinst_q)))) ? DC_MO_BUSY : DC_MO_OK;
          end
        end else if (waited && !writer) begin
          outcome = DC_MO_BUSY;
        end else begin
          case (allocs)
            2'd0: pick = free0;
            2'd1: pick = free1;
            default: pick = free2;
          endcase
          if ((|pick) && ((kind != DC_MK_PF) || (pfs < pf_cap_i)) && share_ok && guard_ok) begin
            outcome = DC_MO_OK;
            idx = encode(pick);
            if (req_valid_i[req]) begin
              req_alloc[req] = 1'b1;
              req_alloc_vec[req*MSHR_N+:MSHR_N] = pick;
              allocs = allocs + 2'd1;
              frees = frees - {{(CNT_W - 1) {1'b0}}, 1'b1};
              holds[owner*CNT_W+:CNT_W] = holds[owner*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, 1'b1};
              if (kind == DC_MK_PF) begin
                pfs = pfs + {{(CNT_W - 1) {1'b0}}, 1'b1};
                pf_alloc = pf_alloc | pick;
              end
            end
          end
        end
      end

      raw_outcome[req*DC_MO_W+:DC_MO_W] = outcome;

      // A prefetch for a line that an MSHR holds is dropped uncounted
      if (kind == DC_MK_PF) begin
        if ((outcome == DC_MO_OK) && !req_alloc[req]) begin
          outcome = DC_MO_DUP;
        end else if (outcome == DC_MO_BUSY) begin
          outcome = DC_MO_DUP;
        end else if (outcome == DC_MO_FULL) begin
          req_pf_drop[req] = req_valid_i[req];
        end
      end

      req_ok[req] = req_valid_i[req] && (outcome == DC_MO_OK);
      // A PTE read made only for runahead counts as a prefetch
      if (req_ok[req] && (kind != DC_MK_PF) && !((req == 0) && req_ra_i)) begin
        demand_join[idx] = 1'b1;
      end
      rsp_outcome_o[req*DC_MO_W+:DC_MO_W]   = outcome;
      rsp_idx_o[req*MSHR_IDX_W+:MSHR_IDX_W] = idx;
    end
  end

  // A store or locked access that met a marked MSHR waits for the line
  wire [LINE_ADDR_W-1:0] req0_line = req_line_i[0+:LINE_ADDR_W];
  wire req0_store = req_valid_i[0] && (req_kind_i[0+:DC_MK_W] == DC_MK_STORE);
  wire req0_lock = req_valid_i[0] && (req_kind_i[0+:DC_MK_W] == DC_MK_TOUCH) && req_lock_i;
  reg [MSHR_N-1:0] line_match0;

  always @(*) begin
    for (index = 0; index < MSHR_N; index = index + 1) begin
      line_match0[index] = (line_q[index] == req0_line);
    end
  end

  wire req0_marked = (rsp_outcome_o[0+:DC_MO_W] == DC_MO_BUSY) && (|(active & noinst_q & line_match0));
  wire req0_full = (rsp_outcome_o[0+:DC_MO_W] == DC_MO_FULL);
  wire [HART_W-1:0] req0_hart = req_hart_i[0+:HART_W];

  // Each hart's drains are performed in order and one locked access runs at a time, so the
  // next one of the hart performed or answered is the one that waited
  integer wt_h;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_st_q <= {MAX_HARTS{1'b0}};
      wt_st_line_q <= {(MAX_HARTS * LINE_ADDR_W) {1'b0}};
      st_wait_q <= {MAX_HARTS{1'b0}};
      st_wait_line_q <= {(MAX_HARTS * LINE_ADDR_W) {1'b0}};
      wt_lk_q <= 1'b0;
      wt_lk_line_q <= {LINE_ADDR_W{1'b0}};
      lk_wait_q <= 1'b0;
      lk_wait_hart_q <= {HART_W{1'b0}};
    end else begin
      for (wt_h = 0; wt_h < NUM_HARTS; wt_h = wt_h + 1) begin
        if (req0_store && (req0_hart == wt_h[HART_W-1:0]) && req0_marked) begin
          wt_st_q[wt_h] <= 1'b1;
          wt_st_line_q[wt_h*LINE_ADDR_W+:LINE_ADDR_W] <= req0_line;
        end else if (dr_prog_i[wt_h]) begin
          wt_st_q[wt_h] <= 1'b0;
        end
        if (req0_store && (req0_hart == wt_h[HART_W-1:0]) && req0_full) begin
          st_wait_q[wt_h] <= 1'b1;
          st_wait_line_q[wt_h*LINE_ADDR_W+:LINE_ADDR_W] <= req0_line;
        end else if (dr_prog_i[wt_h]) begin
          st_wait_q[wt_h] <= 1'b0;
        end
      end
      if (req0_lock && req0_marked) begin
        wt_lk_q <= 1'b1;
        wt_lk_line_q <= req0_line;
      end else if (lk_prog_i) begin
        wt_lk_q <= 1'b0;
      end
      if (req0_lock && req0_full) begin
        lk_wait_q <= 1'b1;
        lk_wait_hart_q <= req0_hart;
      end else if (lk_prog_i) begin
        lk_wait_q <= 1'b0;
      end
    end
  end

  // Find the harts that the other hart's share leaves no free MSHR
  reg [NUM_HARTS-1:0] share_none;
  integer share_h;

  always @(*) begin
    for (share_h = 0; share_h < NUM_HARTS; share_h = share_h + 1) begin
      share_none[share_h] = free_count <=
          need_of(asleep[share_h^1], keep_one[share_h^1], held[(share_h^1)*CNT_W+:CNT_W]);
    end
  end

  // Drains that wait need not ask the main pipe again until an MSHR of their line is in use,
  // the marked one has ended, or the share lets the hart take a free one
  reg [MSHR_N-1:0] park_match;
  integer park_h;
  integer park_m;

  always @(*) begin
    park_match = {MSHR_N{1'b0}};
    for (park_h = 0; park_h < NUM_HARTS; park_h = park_h + 1) begin
      for (park_m = 0; park_m < MSHR_N; park_m = park_m + 1) begin
        park_match[park_m] = active[park_m] &&
            (line_q[park_m] == (st_wait_q[park_h] ? st_wait_line_q[park_h*LINE_ADDR_W+:LINE_ADDR_W] :
                                wt_st_line_q[park_h*LINE_ADDR_W+:LINE_ADDR_W]));
      end
      park_o[park_h] = (NUM_HARTS > 1) &&
          ((st_wait_q[park_h] && !(|park_match) && share_none[park_h]) ||
           (wt_st_q[park_h] && (|(park_match & noinst_q))));
    end
  end

  // Harts that may take no free MSHR for a prefetch, for jc_ra
  integer kept_h;

  always @(*) begin
    for (kept_h = 0; kept_h < NUM_HARTS; kept_h = kept_h + 1) begin
      kept_o[kept_h] = (NUM_HARTS > 1) && (free_count != {CNT_W{1'b0}}) &&
          (share_none[kept_h] || guard[kept_h]);
    end
  end

  // Store bytes merged by the main pipe, and a locked access that waits on an MSHR
  wire st_merge = req_ok[0] && (req_kind_i[0+:DC_MK_W] == DC_MK_STORE);
  wire lk_join = req_ok[0] && (req_kind_i[0+:DC_MK_W] == DC_MK_TOUCH) && req_lock_i;
  wire [MSHR_IDX_W-1:0] st_idx = rsp_idx_o[0+:MSHR_IDX_W];
  reg [NUM_HARTS-1:0] st_hart;
  integer st_h;

  always @(*) begin
    for (st_h = 0; st_h < NUM_HARTS; st_h = st_h + 1) begin
      st_hart[st_h] = (req_hart_i[0+:HART_W] == st_h[HART_W-1:0]);
    end
  end
  wire [LINE_BYTES-1:0] st_line_mask = {{(LINE_BYTES - DC_WORD_BYTES) {1'b0}}, st_mask_i} <<
      {st_word_i, 3'b000};
  wire [DC_LINE_DATA_W-1:0] st_line_data = {{(DC_LINE_DATA_W - XLEN) {1'b0}}, st_data_i} <<
      {st_word_i, 6'b000000};

  // Write-back entries that hold back a new read of each request's line
  reg [REQ_N*WBB_N-1:0] req_blk;

  always @(*) begin
    for (req = 0; req < REQ_N; req = req + 1) begin
      for (index = 0; index < WBB_N; index = index + 1) begin
        req_blk[req*WBB_N+index] = wbb_busy_i[index] && (wbb_lines_i[index*LINE_ADDR_W+:LINE_ADDR_W] ==
            req_line_i[req*LINE_ADDR_W+:LINE_ADDR_W]) && !wbb_free_i[index];
      end
    end
  end

  // ---------------------------------------------------------------- read requests
  reg [MSHR_N-1:0] rd_above_q;
  wire [MSHR_N-1:0] rd_cand = rd_ok & ~((dc_rd_req_valid_o ? {{(MSHR_N - 1) {1'b0}}, 1'b1} :
      {MSHR_N{1'b0}}) << dc_rd_req_mshr_o);
  wire [MSHR_N-1:0] rd_pick = (|(rd_cand & rd_above_q)) ? lowest(
      rd_cand & rd_above_q
  ) : lowest(
      rd_cand
  );
  wire rd_take = dc_rd_req_valid_o && dc_rd_req_ready_i;
  wire rd_load = (!dc_rd_req_valid_o || dc_rd_req_ready_i) && (|rd_cand);
  wire [MSHR_IDX_W-1:0] rd_pick_idx = encode(rd_pick);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_rd_req_valid_o <= 1'b0;
      dc_rd_req_mshr_o <= {MSHR_IDX_W{1'b0}};
      dc_rd_req_line_o <= {LINE_ADDR_W{1'b0}};
      dc_rd_req_pf_o <= 1'b0;
      rd_above_q <= {MSHR_N{1'b1}};
    end else begin
      if (rd_load) begin
        dc_rd_req_valid_o <= 1'b1;
        dc_rd_req_mshr_o <= rd_pick_idx;
        dc_rd_req_line_o <= line_q[rd_pick_idx];
        dc_rd_req_pf_o <= pf_q[rd_pick_idx];
        rd_above_q <= ~((rd_pick << 1) -{{(MSHR_N - 1) {1'b0}}, 1'b1});
      end else if (rd_take) begin
        dc_rd_req_valid_o <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- install candidate
  // An MSHR of a line that a store or locked access waits on is installed only once that
  // access has joined it. A writer of the other hart may have allocated it, and a
  // back-invalidate after the install would make the waiting access read the line a third time.
  reg [MSHR_N-1:0] inst_cand;
  reg [MSHR_N-1:0] inst_hold;

  always @(*) begin
    for (index = 0; index < MSHR_N; index = index + 1) begin
      inst_hold[index] = waited_on(line_q[index], wt_valid, wt_lines);
      inst_cand[index] = (state_q[index] == DC_MS_FILLED) && !has_waiter_i[index] && !bi_hit[index] &&
          !inst_hold[index];
    end
  end

  wire [MSHR_N-1:0] inst_pick = lowest(inst_cand);
  assign inst_req_valid_o = |inst_cand;
  assign inst_req_idx_o   = encode(inst_pick);
  assign inst_req_line_o  = line_q[inst_req_idx_o];

  // ---------------------------------------------------------------- fill
  assign dc_fill_ready_o  = 1'b1;


  // Line data, one flop array per beat
  genvar beat;
  generate
    for (beat = 0; beat < DC_BEATS; beat = beat + 1) begin : g_beat
      reg [DC_BEAT_DATA_W-1:0] data_q[0:MSHR_N-1];
      integer byte_index;

      for (entry = 0; entry < MSHR_N; entry = entry + 1) begin : g_entry
        wire fill_here = fill_take && (fill_idx == entry) && (dc_fill_beat_i == beat);
        wire st_here = st_merge && (st_idx == entry);
        wire [DC_BEAT_BYTES-1:0] st_bytes = st_line_mask[beat*DC_BEAT_BYTES+:DC_BEAT_BYTES];
        wire [DC_BEAT_BYTES-1:0] kept = smask_q[entry][beat*DC_BEAT_BYTES+:DC_BEAT_BYTES];

        // Store bytes win over fill bytes, old or new
        always @(posedge clk_i) begin
          for (byte_index = 0; byte_index < DC_BEAT_BYTES; byte_index = byte_index + 1) begin
            if (st_here && st_bytes[byte_index]) begin
              data_q[entry][byte_index*8+:8] <= st_line_data[(beat*DC_BEAT_BYTES+byte_index)*8+:8];
            end else if (fill_here && !kept[byte_index]) begin
              data_q[entry][byte_index*8+:8] <= dc_fill_data_i[byte_index*8+:8];
            end
          end
        end
      end

      assign inst_rd_data_o[beat*DC_BEAT_DATA_W+:DC_BEAT_DATA_W] = data_q[inst_rd_idx_i];
    end
  endgenerate

  // PTE word of a walk that waited on a fill that is not installed
  wire [DC_BEAT_DATA_W-1:0] wk_beat = (wk_rd_word_i[2:1] == 2'd0) ? g_beat[0].data_q[wk_rd_idx_i] :
                                      (wk_rd_word_i[2:1] == 2'd1) ? g_beat[1].data_q[wk_rd_idx_i] :
                                      (wk_rd_word_i[2:1] == 2'd2) ? g_beat[2].data_q[wk_rd_idx_i] :
                                      g_beat[3].data_q[wk_rd_idx_i];
  assign wk_rd_data_o = wk_rd_word_i[0] ? wk_beat[XLEN+:XLEN] : wk_beat[0+:XLEN];

  assign srv_data_o = (srv_beat_i == 2'd0) ? g_beat[0].data_q[srv_idx_i] :
                      (srv_beat_i == 2'd1) ? g_beat[1].data_q[srv_idx_i] :
                      (srv_beat_i == 2'd2) ? g_beat[2].data_q[srv_idx_i] :
                      g_beat[3].data_q[srv_idx_i];

  // ---------------------------------------------------------------- error marks
  // A failed fill hands its line to the mark table before the MSHR is freed, with the harts
  // whose loads waited at the last beat or later, or were detached by a runahead entry. Until
  // then the MSHR answers the DA lookups itself.
  reg [NUM_HARTS-1:0] det_now[0:MSHR_N-1];
  reg [NUM_HARTS-1:0] wait_now[0:MSHR_N-1];
  reg [MSHR_N-1:0] em_pend;
  reg [MSHR_N-1:0] em_take;
  reg [MAX_HARTS-1:0] det_all;
  integer port;
  integer em_hart;

  always @(*) begin
    for (index = 0; index < MSHR_N; index = index + 1) begin
      for (em_hart = 0; em_hart < NUM_HARTS; em_hart = em_hart + 1) begin
        det_now[index][em_hart] = det_i[em_hart*MSHR_N+index];
        wait_now[index][em_hart] = wait_i[em_hart*MSHR_N+index];
      end
      em_pend[index] = (state_q[index] == DC_MS_DONE) && err_q[index] && (det_q[index] != {NUM_HARTS{1'b0}});
    end
    em_take = lowest(em_pend);
    for (port = 0; port < 2; port = port + 1) begin
      em_lk_hit_o[port] = 1'b0;
      for (index = 0; index < MSHR_N; index = index + 1) begin
        det_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, det_q[index]};
        if (em_pend[index] && (line_q[index] == em_lk_line_i[port*LINE_ADDR_W+:LINE_ADDR_W]) &&
            det_all[em_lk_hart_i[port*HART_W+:HART_W]]) begin
          em_lk_hit_o[port] = 1'b1;
        end
      end
    end
  end

  assign em_wr_valid_o = |em_pend;
  assign em_wr_line_o  = line_q[encode(em_take)];
  assign em_wr_harts_o = det_q[encode(em_take)];

  // ---------------------------------------------------------------- entry state
  reg [MSHR_N-1:0] done_now;
  reg [MSHR_N-1:0] done_err_now;
  reg [MSHR_N-1:0] done_bi_now;
  reg [MSHR_N-1:0] refetch_now;

  generate
    for (entry = 0; entry < MSHR_N; entry = entry + 1) begin : g_entry
      localparam [MSHR_IDX_W-1:0] IDX = entry;
      reg alloc;
      reg [REQ_N-1:0] alloc_by;
      reg fill_last;
      reg noinst;
      reg to_done;
      reg to_done_err;
      reg stored;
      reg inst_drop;

      always @(*) begin
        for (req = 0; req < REQ_N; req = req + 1) begin
          alloc_by[req] = req_alloc_vec[req*MSHR_N+entry];
        end
        alloc = |alloc_by;
        fill_last = fill_end && (fill_idx == IDX) && (state_q[entry] == DC_MS_OUT);
        noinst = noinst_q[entry] || bi_mark[entry];
        stored = has_store[entry] || (st_merge && (st_idx == IDX));
        // A retried install whose line a back-invalidate named meanwhile is not tried again
        inst_drop = inst_end_valid_i && !inst_end_done_i && (inst_end_idx_i == IDX) && noinst;
        to_done = (fill_last && (dc_fill_err_i || (noinst && !stored))) ||
            (bi_mark[entry] && (state_q[entry] == DC_MS_FILLED) && !stored) || (inst_drop && !stored) ||
            (inst_end_valid_i && inst_end_done_i && (inst_end_idx_i == IDX));
        to_done_err = fill_last && dc_fill_err_i;
        done_now[entry] = to_done;
        done_err_now[entry] = to_done_err;
        // Ended by a back-invalidate, with the line not installed
        done_bi_now[entry] = (fill_last && !dc_fill_err_i && noinst && !stored) ||
            (bi_mark[entry] && (state_q[entry] == DC_MS_FILLED) && !stored) || (inst_drop && !stored);
        // A store's line that a back-invalidate kept from installing would be read again, which
        // the marking rule never lets happen; jc_ra would see the read as a new allocation
        refetch_now[entry] = stored && ((fill_last && !dc_fill_err_i && noinst) ||
            (bi_mark[entry] && (state_q[entry] == DC_MS_FILLED)) || inst_drop);
      end

      // Harts whose waiters were detached, or were served the error, until the mark is taken
      // or the hart is flushed. A flush of the hart in the cycle of a take clears its bit
      // here and in the table.
      reg [NUM_HARTS-1:0] err_wait;

      always @(*) begin
        err_wait = (done_err_now[entry] || ((state_q[entry] == DC_MS_DONE) && err_q[entry])) ?
            wait_now[entry] : {NUM_HARTS{1'b0}};
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          det_q[entry] <= {NUM_HARTS{1'b0}};
        end else if (alloc) begin
          det_q[entry] <= {NUM_HARTS{1'b0}};
        end else if (em_take[entry]) begin
          det_q[entry] <= (det_now[entry] | err_wait) & ~det_clear_i;
        end else begin
          det_q[entry] <= (det_q[entry] | det_now[entry] | err_wait) & ~det_clear_i;
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[entry] <= DC_MS_FREE;
          pf_q[entry] <= 1'b0;
          ra_walk_q[entry] <= 1'b0;
          noinst_q[entry] <= 1'b0;
          lk_q[entry] <= 1'b0;
          mark_q[entry] <= 1'b0;
          err_q[entry] <= 1'b0;
          blk_q[entry] <= {WBB_N{1'b0}};
          smask_q[entry] <= {LINE_BYTES{1'b0}};
          st_hart_q[entry] <= {NUM_HARTS{1'b0}};
          seen_q[entry] <= 1'b0;
          line_q[entry] <= {LINE_ADDR_W{1'b0}};
          hart_q[entry] <= {HART_W{1'b0}};
        end else begin
          blk_q[entry] <= blk_q[entry] & ~wbb_free_i;
          // Mark the line's arrival, and keep the mark through a read again after a back-invalidate
          seen_q[entry] <= !alloc && (seen_q[entry] || filled[entry] || (fill_last && !dc_fill_err_i));
          if (alloc) begin
            state_q[entry] <= DC_MS_REQ;
            noinst_q[entry] <= 1'b0;
            lk_q[entry] <= 1'b0;
            mark_q[entry] <= 1'b0;
            err_q[entry] <= 1'b0;
            smask_q[entry] <= {LINE_BYTES{1'b0}};
            st_hart_q[entry] <= {NUM_HARTS{1'b0}};
            for (req = REQ_N - 1; req >= 0; req = req - 1) begin
              if (alloc_by[req]) begin
                line_q[entry] <= req_line_i[req*LINE_ADDR_W+:LINE_ADDR_W];
                hart_q[entry] <= req_hart_i[req*HART_W+:HART_W];
                blk_q[entry] <= req_blk[req*WBB_N+:WBB_N];
              end
            end
          end
          if (alloc || demand_join[entry]) begin
            pf_q[entry] <= pf_alloc[entry] && !demand_join[entry];
            ra_walk_q[entry] <= alloc_by[0] && req_ra_i && !demand_join[entry];
          end
          if (st_merge && (st_idx == IDX)) begin
            smask_q[entry] <= (alloc ? {LINE_BYTES{1'b0}} : smask_q[entry]) | st_line_mask;
            st_hart_q[entry] <= (alloc ? {NUM_HARTS{1'b0}} : st_hart_q[entry]) | st_hart;
          end
          if (lk_join && (st_idx == IDX)) begin
            lk_q[entry] <= 1'b1;
          end

          // Read issued
          if (rd_take && (dc_rd_req_mshr_o == IDX)) begin
            state_q[entry] <= DC_MS_OUT;
          end

          // Back-invalidate: the fill in flight is not installed
          if (bi_mark[entry]) begin
            noinst_q[entry] <= 1'b1;
            if (state_q[entry] == DC_MS_FILLED) begin
              if (stored) begin
                state_q[entry]  <= DC_MS_REQ;
                noinst_q[entry] <= 1'b0;
              end else begin
                state_q[entry] <= DC_MS_DONE;
                mark_q[entry]  <= 1'b1;
              end
            end
          end

          // Last beat
          if (fill_last) begin
            if (dc_fill_err_i) begin
              state_q[entry] <= DC_MS_DONE;
              err_q[entry]   <= 1'b1;
              smask_q[entry] <= {LINE_BYTES{1'b0}};
              st_hart_q[entry] <= {NUM_HARTS{1'b0}};
            end else if (noinst && stored) begin
              state_q[entry]  <= DC_MS_REQ;
              noinst_q[entry] <= 1'b0;
            end else if (noinst) begin
              state_q[entry] <= DC_MS_DONE;
              mark_q[entry]  <= 1'b1;
            end else begin
              state_q[entry] <= DC_MS_FILLED;
            end
          end

          // Install granted, retried or done
          if (inst_grant_i && (inst_req_idx_o == IDX)) begin
            state_q[entry] <= DC_MS_INST;
          end
          if (inst_end_valid_i && (inst_end_idx_i == IDX)) begin
            if (inst_end_done_i) begin
              state_q[entry] <= DC_MS_DONE;
              mark_q[entry]  <= 1'b1;
            end else if (inst_drop && stored) begin
              state_q[entry]  <= DC_MS_REQ;
              noinst_q[entry] <= 1'b0;
            end else if (inst_drop) begin
              state_q[entry] <= DC_MS_DONE;
              mark_q[entry]  <= 1'b1;
            end else begin
              state_q[entry] <= DC_MS_FILLED;
            end
          end

          // Free once every waiter is served, every walk has read its word and the error mark
          // is taken
          if ((state_q[entry] == DC_MS_DONE) && !has_waiter_i[entry] && !wk_hold_i[entry] &&
              !em_pend[entry]) begin
            state_q[entry] <= DC_MS_FREE;
            pf_q[entry] <= 1'b0;
            ra_walk_q[entry] <= 1'b0;
            lk_q[entry] <= 1'b0;
            smask_q[entry] <= {LINE_BYTES{1'b0}};
            st_hart_q[entry] <= {NUM_HARTS{1'b0}};
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- store fill wait
  // A hart's committed stores count as drained for a fence only once no MSHR that holds one
  // of them still waits for its line. The store leaves the SQ at least two cycles after its
  // merge, so the registered flag is set before the SQ stops holding the hart back.
  reg [NUM_HARTS-1:0] fill_wait;

  always @(*) begin
    fill_wait = {NUM_HARTS{1'b0}};
    for (index = 0; index < MSHR_N; index = index + 1) begin
      if ((state_q[index] == DC_MS_REQ) || (state_q[index] == DC_MS_OUT)) begin
        fill_wait = fill_wait | st_hart_q[index];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wait_o <= {NUM_HARTS{1'b0}};
    end else begin
      fill_wait_o <= fill_wait;
    end
  end

  // ---------------------------------------------------------------- pulses and events
  // Count prefetches issued and dropped per hart
  reg [NUM_HARTS*2-1:0] pf_issued;
  reg [NUM_HARTS*2-1:0] pf_dropped;
  reg [NUM_HARTS*MSHR_N-1:0] alloc_pf;
  integer hart;

  always @(*) begin
    pf_issued  = {(NUM_HARTS * 2) {1'b0}};
    pf_dropped = {(NUM_HARTS * 2) {1'b0}};
    alloc_pf   = {(NUM_HARTS * MSHR_N) {1'b0}};
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin
      for (req = 1; req < REQ_N; req = req + 1) begin
        if (req_valid_i[req] && (req_hart_i[req*HART_W+:HART_W] == hart[HART_W-1:0]) &&
            (req_kind_i[req*DC_MK_W+:DC_MK_W] == DC_MK_PF)) begin
          if (req_alloc[req]) begin
            pf_issued[hart*2+:2] = pf_issued[hart*2+:2] + 2'd1;
            alloc_pf[hart*MSHR_N+:MSHR_N] = alloc_pf[hart*MSHR_N+:MSHR_N] |
                req_alloc_vec[req*MSHR_N+:MSHR_N];
          end
          if (req_pf_drop[req]) begin
            pf_dropped[hart*2+:2] = pf_dropped[hart*2+:2] + 2'd1;
          end
        end
      end
      if (fill_end && dc_fill_err_i && (pf_q[fill_idx] || ra_walk_q[fill_idx]) && !has_store[fill_idx] &&
          !demand_join[fill_idx] &&
          (hart_q[fill_idx] == hart[HART_W-1:0])) begin
        pf_dropped[hart*2+:2] = pf_dropped[hart*2+:2] + 2'd1;
      end
    end
  end

  // MSHRs allocated or read again in this cycle, for jc_ra (reported one cycle later)
  reg [MSHR_N-1:0] alloc_any;
  always @(*) begin
    alloc_any = {MSHR_N{1'b0}};
    for (req = 0; req < REQ_N; req = req + 1) begin
      alloc_any = alloc_any | req_alloc_vec[req*MSHR_N+:MSHR_N];
    end
    alloc_any = alloc_any | refetch_now;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_o <= 1'b0;
      fill_mshr_o <= {MSHR_IDX_W{1'b0}};
      alloc_vec_o <= {MSHR_N{1'b0}};
      alloc_pf_o <= {(NUM_HARTS * MSHR_N) {1'b0}};
      done_vec_o <= {MSHR_N{1'b0}};
      done_err_vec_o <= {MSHR_N{1'b0}};
      done_bi_vec_o <= {MSHR_N{1'b0}};
      pf_issued_o <= {(NUM_HARTS * 2) {1'b0}};
      pf_dropped_o <= {(NUM_HARTS * 2) {1'b0}};
      fevt_valid_o <= 1'b0;
      fevt_code_o <= APB_ERR_EVT_NONE;
      fevt_hart_o <= {HART_W{1'b0}};
      fevt_line_o <= {LINE_ADDR_W{1'b0}};
    end else begin
      fill_valid_o <= fill_end;
      fill_mshr_o <= fill_idx;
      alloc_vec_o <= alloc_any;
      alloc_pf_o <= alloc_pf;
      done_vec_o <= done_now;
      done_err_vec_o <= done_err_now;
      done_bi_vec_o <= done_bi_now;
      pf_issued_o <= pf_issued;
      pf_dropped_o <= pf_dropped;
      fevt_valid_o <= fill_end && dc_fill_err_i && (state_q[fill_idx] == DC_MS_OUT);
      fevt_line_o <= line_q[fill_idx];
      if (has_store[fill_idx] || (st_merge && (st_idx == fill_idx))) begin
        fevt_code_o <= APB_ERR_EVT_BUS_ST_FILL;
        fevt_hart_o <= {HART_W{1'b0}};
      end else if (pf_q[fill_idx] || ra_walk_q[fill_idx]) begin
        fevt_code_o <= APB_ERR_EVT_BUS_PF;
        fevt_hart_o <= hart_q[fill_idx];
      end else begin
        fevt_code_o <= APB_ERR_EVT_BUS_FAULT;
        fevt_hart_o <= hart_q[fill_idx];
      end
    end
  end

endmodule
