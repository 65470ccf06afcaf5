// Data cache port scoreboard

module jc_dc_scoreboard #(
    parameter int NUM_HARTS = 2,
    parameter string NAME = "smt2"
) (
    input logic clk,
    input logic rst_ni,
    input logic done_i,

    // Kills and hart state
    input logic brk_valid_i,
    input logic brk_mispredict_i,
    input logic [3:0] brk_tag_i,
    input logic flush_valid_i,
    input logic flush_hart_i,
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic [NUM_HARTS-1:0] ra_enter_i,

    // Loads
    input logic [1:0] ld_valid_i,
    input logic [1:0] ld_hart_i,
    input logic [31:0] ld_br_mask_i,
    input logic [9:0] ld_lq_idx_i,
    input logic [79:0] ld_paddr_i,
    input logic [3:0] ld_size_i,
    input logic [1:0] ld_unsigned_i,
    input logic [1:0] ld_ra_i,
    input logic [15:0] ld_fwd_mask_i,
    input logic [127:0] ld_fwd_data_i,
    input logic [1:0] ld_fwd_stall_i,
    input logic [1:0] lw_ok_i,
    input logic [1:0] lw_hit_i,
    input logic [1:0] res_valid_i,
    input logic [1:0] res_hart_i,
    input logic [9:0] res_lq_idx_i,
    input logic [5:0] res_status_i,
    input logic [127:0] res_data_i,
    input logic [1:0] res_miss_i,
    input logic [7:0] res_mshr_i,
    input logic fl_valid_i,
    input logic fl_ready_i,
    input logic [4:0] fl_lq_idx_i,
    input logic [63:0] fl_data_i,
    input logic fl_err_i,
    input logic fl_poison_i,
    input logic fl_noinst_i,
    input logic fill_valid_i,
    input logic [3:0] fill_mshr_i,

    // Stores and line events
    input logic dr_valid_i,
    input logic [NUM_HARTS-1:0] dr_ready_i,
    input logic dr_hart_i,
    input logic [4:0] dr_sq_idx_i,
    input logic [39:0] dr_paddr_i,
    input logic [7:0] dr_mask_i,
    input logic [63:0] dr_data_i,
    input logic dr_done_valid_i,
    input logic [4:0] dr_done_sq_idx_i,
    input logic [1:0] lev_valid_i,
    input logic [1:0] lev_kind_i,
    input logic [1:0] lev_hart_i,
    input logic [67:0] lev_line_i,

    // Locked accesses, walks and cleans
    input logic lk_req_valid_i,
    input logic lk_req_ready_i,
    input logic lk_req_hart_i,
    input logic [1:0] lk_req_kind_i,
    input logic [39:0] lk_req_paddr_i,
    input logic [1:0] lk_req_size_i,
    input logic lk_rsp_valid_i,
    input logic [63:0] lk_rsp_data_i,
    input logic lk_rsp_err_i,
    input logic lk_rsp_poison_i,
    input logic lk_rsp_resv_i,
    input logic lk_wr_valid_i,
    input logic [63:0] lk_wr_data_i,
    input logic [7:0] lk_wr_mask_i,
    input logic ptw_valid_i,
    input logic ptw_ready_i,
    input logic ptw_id_i,
    input logic [39:0] ptw_paddr_i,
    input logic ptw_nomiss_i,
    input logic ptw_ra_i,
    input logic ptw_rsp_valid_i,
    input logic ptw_rsp_id_i,
    input logic [63:0] ptw_rsp_data_i,
    input logic ptw_rsp_err_i,
    input logic ptw_rsp_miss_i,
    input logic clean_req_i,
    input logic clean_hart_i,
    input logic clean_done_i,

    // Bus side
    input logic rd_valid_i,
    input logic rd_ready_i,
    input logic [3:0] rd_mshr_i,
    input logic [33:0] rd_line_i,
    input logic rd_pf_i,
    input logic ar_valid_i,
    input logic ar_ready_i,
    input logic [33:0] ar_line_i,
    input logic fill_beat_valid_i,
    input logic fill_beat_ready_i,
    input logic [3:0] fill_beat_mshr_i,
    input logic [1:0] fill_beat_i,
    input logic fill_beat_last_i,
    input logic [127:0] fill_beat_data_i,
    input logic fill_beat_err_i,
    input logic wb_valid_i,
    input logic wb_ready_i,
    input logic [2:0] wb_idx_i,
    input logic [33:0] wb_line_i,
    input logic [511:0] wb_data_i,
    input logic wb_done_valid_i,
    input logic wb_done_ready_i,
    input logic [2:0] wb_done_idx_i,
    input logic wb_done_err_i,
    input logic bi_inv_valid_i,
    input logic [1:0] bi_inv_slot_i,
    input logic [33:0] bi_inv_line_i,
    input logic bi_done_valid_i,
    input logic [1:0] bi_done_slot_i,
    input logic bi_rsp_valid_i,
    input logic bi_rsp_ready_i,
    input logic [33:0] bi_rsp_line_i,
    input logic evt_valid_i,
    input logic [3:0] evt_code_i,
    input logic [39:0] evt_addr_i,
    input logic inj_done_i,
    input logic inj_double_i,
    input logic [2:0] inj_target_i,
    input logic [4:0] mshr_busy_i,
    input logic [15:0] mshr_alloc_i,
    input logic [NUM_HARTS-1:0] mshr_kept_i,
    input logic [4:0] pf_busy_i,
    input logic [4:0] pf_cap_i,

    output int unsigned checks_o,
    output int unsigned errors_o
);

  // Codes of the unit document
  localparam logic [2:0] S_HIT = 3'd0;
  localparam logic [2:0] S_MISS = 3'd1;
  localparam logic [2:0] S_REPLAY = 3'd2;
  localparam logic [2:0] S_INV = 3'd3;
  localparam logic [2:0] S_POISON = 3'd4;
  localparam logic [2:0] S_ERR = 3'd5;
  localparam logic [1:0] LK_LR = 2'd0;
  localparam logic [1:0] LK_SC = 2'd1;
  localparam logic [1:0] LK_AMO = 2'd2;
  localparam logic [3:0] E_WB_POISON = 4'd4;
  localparam logic [3:0] E_TAG_LOSS = 4'd5;
  localparam logic [3:0] E_BUS_ST_FILL = 4'd8;
  localparam longint unsigned FAR = 64'hFFFF_FFFF_FFFF_FFFF;

  // -------------------------------------------------------------------------------------------
  // Memory model: per byte, a base value and the writes in the order the cache performs them

  typedef struct {
    logic [7:0] value;
    longint unsigned t_may;   // first cycle in which a reader can see it
    longint unsigned t_must;  // a reader that starts in this cycle or later sees it or a newer one
    int store_hart;           // hart of a committed store, -1 for any other write
  } write_t;

  write_t hist[longint][$];
  logic [7:0] base[longint];
  logic [7:0] image[longint];

  longint unsigned cyc = 0;
  longint trace_line = -1;
  initial if (!$value$plusargs("trace_line=%h", trace_line)) trace_line = -1;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned unchecked = 0;
  assign checks_o = checks;
  assign errors_o = errors;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("%s scoreboard: FAIL at cycle %0d: %s", NAME, cyc, msg);
    $fflush();
  endfunction

  function automatic void pass();
    checks++;
  endfunction

  // 1: allowed, 0: not allowed, 2: cannot be decided (base not known yet)
  function automatic int allowed(longint a, logic [7:0] v, longint unsigned t0, longint unsigned t1);
    int k0 = -1;
    if (hist.exists(a)) begin
      for (int k = 0; k < hist[a].size(); k++) if (hist[a][k].t_must <= t0) k0 = k;
      for (int k = (k0 < 0 ? 0 : k0); k < hist[a].size(); k++)
        if (hist[a][k].t_may <= t1 && hist[a][k].value == v) return 1;
    end
    if (k0 < 0) begin
      if (!base.exists(a)) return 2;
      if (base[a] == v) return 1;
    end
    return 0;
  endfunction

  function automatic string expect_text(longint a, longint unsigned t0, longint unsigned t1);
    string s = base.exists(a) ? $sformatf("base %02h", base[a]) : "base unknown";
    if (hist.exists(a))
      for (int k = 0; k < hist[a].size(); k++)
        s = {s, $sformatf(", %02h [%0d,%0d]", hist[a][k].value, hist[a][k].t_may, hist[a][k].t_must)};
    return {s, $sformatf(" for window [%0d,%0d]", t0, t1)};
  endfunction

  function automatic logic [7:0] latest(longint a, output bit known);
    known = 1'b1;
    if (hist.exists(a) && hist[a].size() != 0) return hist[a][hist[a].size()-1].value;
    if (base.exists(a)) return base[a];
    known = 1'b0;
    return 8'h00;
  endfunction

  function automatic void add_write(longint a, logic [7:0] v, longint unsigned t_may,
                                    longint unsigned t_must, int store_hart = -1);
    write_t w;
    w.value = v;
    w.t_may = t_may;
    w.t_must = t_must;
    w.store_hart = store_hart;
    hist[a].push_back(w);
    // Fold writes that no reader in flight can still see into the base
    while (hist[a].size() > 48 && hist[a][1].t_must + 4000 < cyc) begin
      base[a] = hist[a][0].value;
      void'(hist[a].pop_front());
    end
  endfunction

  // Forget a line, keeping the writes from t_keep on; the next fill gives its base again
  function automatic void forget_line(logic [33:0] line, longint unsigned t_keep);
    if (longint'(line) == trace_line) $display("%s trace %0d: line forgotten, writes from %0d kept", NAME, cyc, t_keep);
    for (int i = 0; i < 64; i++) begin
      longint a = longint'({line, 6'd0}) + i;
      base.delete(a);
      image.delete(a);
      if (hist.exists(a)) begin
        write_t keep[$];
        for (int k = 0; k < hist[a].size(); k++) if (hist[a][k].t_must >= t_keep) keep.push_back(hist[a][k]);
        hist[a] = keep;
      end
    end
  endfunction

  // A lost tag names no reliable line, only its set: forget every line of the set
  function automatic void forget_set(logic [5:0] set);
    logic [33:0] lines[$];
    foreach (hist[a]) if (a[11:6] == set) lines.push_back(34'(a >> 6));
    foreach (base[a]) if (a[11:6] == set) lines.push_back(34'(a >> 6));
    foreach (lines[i]) forget_line(lines[i], FAR);
  endfunction

  // Check n bytes read at a; returns 0 on a failure
  function automatic bit check_bytes(string what, longint a, logic [63:0] v, int n,
                                     longint unsigned t0, longint unsigned t1);
    for (int i = 0; i < n; i++) begin
      int r = allowed(a + i, v[8*i+:8], t0, t1);
      if (r == 0) begin
        fail($sformatf("%s: byte 0x%010h read %02h, allowed %s", what, a + i, v[8*i+:8],
                       expect_text(a + i, t0, t1)));
        return 0;
      end
      if (r == 2) unchecked++;
    end
    pass();
    return 1;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Error and bus history

  bit dbl_seen = 1'b0;
  bit inj_seen = 1'b0;
  longint unsigned tag_inj_t = 0;
  bit tag_inj_any = 1'b0;
  longint unsigned fill_err_t[longint];

  // Lines of each hart's loads detached at runahead entry or waiting at a failed fill's last
  // beat or later, since the hart's last flush outside runahead. Only these lines may end a
  // load ERR.
  bit det_lines[NUM_HARTS][longint];

  // Loads that the entry detached in LW after a demand miss in DA, which end INV. Each joined
  // or allocated the MSHR of its line that was allocated by its DA cycle and had not ended
  // before it, so a failed fill of such an MSHR marks the line for the load's hart.
  typedef struct {
    bit hart;
    longint line;
    longint unsigned da;
  } det_cand_t;
  det_cand_t det_cand[$];
  longint unsigned alloc_t[16];
  longint unsigned fill_err_alloc_t[longint];
  int fill_err_mshr[longint];
  longint unsigned bi_arrive_t[longint];
  longint unsigned bi_done_t[longint];
  longint unsigned bi_done_arrive[longint];
  longint unsigned bi_slot_t[4];
  longint unsigned good_read_t[longint];
  longint unsigned good_fill_t[longint];
  longint unsigned ra_touch_t[longint];
  logic [33:0] rd_line[16];
  bit rd_busy[16];
  longint unsigned rd_issue_t[16];
  bit rd_err[16];
  int rd_next_beat[16];
  logic [33:0] wb_sent_line[8];
  bit wb_sent[8];
  bit poison_line[longint];
  bit poison_ever[longint];
  bit fill_pulse_due = 1'b0;
  logic [3:0] fill_pulse_mshr;

  // Demand join of each MSHR before its read: DA cycle of the last demand load that waits on it,
  // the first cycle of its read request, and whether its line has arrived
  longint demand_t[16];
  longint rd_first_t[16];
  bit fill_done[16];
  bit rd_valid_q;
  logic [3:0] rd_mshr_q;
  int unsigned n_demand_reads = 0;
  logic [4:0] pf_busy_q = '0;
  logic [4:0] pf_cap_q = '0;
  int bi_pending[4];
  logic [33:0] bi_line[4];

  // Loads that took a line's data with no mark of their own, by line: the TG cycle of each.
  // Rule 3 of memory ordering needs a line event of the line from that cycle on and before the
  // completion of any back-invalidate of the line.
  longint unsigned unmarked_t0[longint][$];
  longint unsigned lev0_t[longint];
  int unsigned n_unmarked_cover = 0;

  // Deferred write-back checks, so that a poison event of the same line can come first
  typedef struct {
    logic [33:0] line;
    logic [511:0] data;
    longint unsigned t;
  } wb_check_t;
  wb_check_t wb_checks[$];


  // -------------------------------------------------------------------------------------------
  // Loads

  typedef struct {
    bit valid;
    bit hart;
    logic [15:0] mask;
    logic [4:0] lq;
    logic [39:0] addr;
    logic [1:0] size;
    bit uns;
    bit ra;
    bit ra_hart;
    bit ra_da;
    logic [7:0] fwd_mask;
    logic [63:0] fwd_data;
    bit fwd_stall;
    bit killed;
    bit lw_ok;
    bit lw_hit;
    longint unsigned t0;
  } ld_t;

  ld_t stage[2][3];  // TG, DA, LW

  typedef struct {
    bit hart;
    logic [39:0] addr;
    logic [1:0] size;
    bit uns;
    logic [15:0] mask;
    longint unsigned t0;
    longint unsigned t_gone;  // kill or detach cycle, FAR while alive
  } waiter_t;

  waiter_t waiters[int];
  int unsigned n_hit = 0;
  int unsigned n_lw_hit = 0;
  int unsigned n_served = 0;
  int unsigned n_miss = 0;
  int unsigned n_replay = 0;
  int unsigned n_inv = 0;
  int unsigned n_poison = 0;
  int unsigned n_err = 0;
  int unsigned n_stores = 0;
  int unsigned n_locked = 0;
  int unsigned n_sc_ok = 0;
  int unsigned n_walks = 0;
  int unsigned n_wb = 0;
  int unsigned n_fills = 0;
  int unsigned n_cleans = 0;
  int unsigned n_bi = 0;
  int unsigned n_fault = 0;

  function automatic bit killed_by(bit hart, logic [15:0] mask);
    if (brk_valid_i && brk_mispredict_i && mask[brk_tag_i]) return 1'b1;
    if (flush_valid_i && flush_hart_i == hart) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [15:0] resolve(logic [15:0] mask);
    if (brk_valid_i && !brk_mispredict_i) mask[brk_tag_i] = 1'b0;
    return mask;
  endfunction

  function automatic logic [63:0] extend(logic [63:0] raw, logic [1:0] size, bit uns);
    case (size)
      2'd0: return uns ? {56'd0, raw[7:0]} : {{56{raw[7]}}, raw[7:0]};
      2'd1: return uns ? {48'd0, raw[15:0]} : {{48{raw[15]}}, raw[15:0]};
      2'd2: return uns ? {32'd0, raw[31:0]} : {{32{raw[31]}}, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  // Value of a load: forwarded bytes are exact, the others come from the model
  function automatic void check_load(string what, ld_t r, logic [63:0] value, longint unsigned t1);
    int n = 1 << r.size;
    int off = int'(r.addr[2:0]);
    bit ok = 1'b1;
    if (value != extend(value, r.size, r.uns)) begin
      fail($sformatf("%s: 0x%016h of a %0d-byte load at 0x%010h is not extended right", what, value, n,
                     r.addr));
      return;
    end
    for (int i = 0; i < n; i++) begin
      longint a = longint'(r.addr) + i;
      logic [7:0] b = value[8*i+:8];
      if (r.fwd_mask[off+i]) begin
        if (b != r.fwd_data[8*(off+i)+:8]) begin
          fail($sformatf("%s: byte 0x%010h read %02h, forwarded %02h", what, a, b, r.fwd_data[8*(off+i)+:8]));
          ok = 1'b0;
          break;
        end
      end else begin
        int v = allowed(a, b, r.t0, t1);
        if (v == 0) begin
          fail($sformatf("%s: byte 0x%010h read %02h, allowed %s", what, a, b, expect_text(a, r.t0, t1)));
          ok = 1'b0;
          break;
        end
        if (v == 2) unchecked++;
      end
    end
    if (ok) pass();
  endfunction

  // A hit after a back-invalidate needs a read of the line issued after it completed
  function automatic void check_hit_source(ld_t r);
    longint l = longint'(r.addr[39:6]);
    if (r.fwd_mask != 0) return;
    if (!bi_done_t.exists(l) || bi_done_t[l] >= r.t0) return;
    // A read issued after the back-invalidate arrived may install its line (an MSHR read again for its stores)
    if (good_fill_t.exists(l) && good_read_t[l] > bi_done_arrive[l] && good_fill_t[l] > bi_done_t[l] &&
        good_fill_t[l] <= r.t0) begin
      pass();
      return;
    end
    fail($sformatf("load of 0x%010h hit after the back-invalidate done at %0d without a new fill", r.addr,
                   bi_done_t[l]));
  endfunction

  // Record a load that took data of its line unmarked, unless a line event since its TG covers it
  function automatic void took_data(logic [39:0] addr, longint unsigned t0);
    longint l = longint'(addr[39:6]);
    if (lev0_t.exists(l) && lev0_t[l] >= t0) return;
    unmarked_t0[l].push_back(t0);
  endfunction

  // A line event of kind 0 marks every load of the line that has passed TG
  function automatic void line_left(logic [33:0] line);
    longint l = longint'(line);
    lev0_t[l] = cyc;
    if (unmarked_t0.exists(l)) begin
      n_unmarked_cover += unmarked_t0[l].size();
      unmarked_t0.delete(l);
    end
  endfunction

  // A back-invalidate completes only after every unmarked load of its line was marked
  function automatic void bi_marks_done(logic [33:0] line);
    longint l = longint'(line);
    if (unmarked_t0.exists(l) && unmarked_t0[l].size() != 0) begin
      fail($sformatf("back-invalidate of line 0x%09h completed, but %0d loads that took its data since cycle %0d got no line event",
                     line, unmarked_t0[l].size(), unmarked_t0[l][0]));
      unmarked_t0.delete(l);
    end else pass();
  endfunction

  // -------------------------------------------------------------------------------------------
  // Stores, locked accesses, walks and cleans

  typedef struct {
    bit hart;
    logic [4:0] sq;
    logic [39:0] addr;
    logic [7:0] mask;
    logic [63:0] data;
    longint unsigned t0;
  } st_t;
  st_t stq[2][$];
  int n_passed = 0;
  int n_kept = 0;

  bit lk_busy = 1'b0;
  bit lk_wr_due = 1'b0;
  bit lk_hart;
  logic [1:0] lk_kind;
  logic [39:0] lk_addr;
  logic [1:0] lk_size;
  longint unsigned lk_t;
  bit lk_bi_met;

  typedef struct {
    bit valid;
    logic [39:0] addr;
    longint unsigned t;
    bit disturbed;
    longint unsigned t_disturb;
    bit loose;
  } resv_t;
  resv_t resv[2];

  bit walk_busy[2];
  logic [39:0] walk_addr[2];
  bit walk_nomiss[2];
  longint unsigned walk_t[2];

  bit clean_on = 1'b0;
  longint unsigned clean_t;
  int clean_hart;
  // Lines whose last beat had arrived, with its cycle, and lines read, at the clean's start
  // and while it runs
  longint unsigned clean_fill_t[longint];
  bit clean_open[longint];
  bit clean_read[longint];

  function automatic void disturb(int h, logic [33:0] line);
    if (resv[h].valid && resv[h].addr[39:6] == line && !resv[h].disturbed) begin
      resv[h].disturbed = 1'b1;
      resv[h].t_disturb = cyc;
    end
  endfunction

  function automatic void disturb_all(int h);
    if (resv[h].valid && !resv[h].disturbed) begin
      resv[h].disturbed = 1'b1;
      resv[h].t_disturb = cyc;
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Reset forgets everything the cache held

  function automatic void forget_all();
    hist.delete();
    base.delete();
    image.delete();
    waiters.delete();
    stq[0].delete();
    stq[1].delete();
    fill_err_t.delete();
    fill_err_alloc_t.delete();
    fill_err_mshr.delete();
    det_cand.delete();
    bi_arrive_t.delete();
    bi_done_t.delete();
    bi_done_arrive.delete();
    good_read_t.delete();
    good_fill_t.delete();
    ra_touch_t.delete();
    poison_line.delete();
    poison_ever.delete();
    wb_checks.delete();
    unmarked_t0.delete();
    lev0_t.delete();
    dbl_seen = 1'b0;
    lk_busy = 1'b0;
    lk_bi_met = 1'b0;
    lk_wr_due = 1'b0;
    clean_on = 1'b0;
    fill_pulse_due = 1'b0;
    pf_busy_q = '0;
    for (int m = 0; m < 16; m++) begin
      rd_busy[m] = 1'b0;
      rd_next_beat[m] = 0;
      demand_t[m] = -1;
      rd_first_t[m] = -1;
      fill_done[m] = 1'b0;
      alloc_t[m] = 0;
    end
    rd_valid_q = 1'b0;
    for (int e = 0; e < 8; e++) wb_sent[e] = 1'b0;
    for (int s = 0; s < 4; s++) bi_pending[s] = 0;
    for (int h = 0; h < 2; h++) begin
      resv[h].valid = 1'b0;
      walk_busy[h] = 1'b0;
      for (int p = 0; p < 3; p++) stage[h][p].valid = 1'b0;
    end
  endfunction

  initial forget_all();

  // -------------------------------------------------------------------------------------------
  // Per-cycle checks, on the values of the cycle that ends at this edge

  bit end_checked = 1'b0;

  always @(posedge clk) begin
    cyc++;
    if (!rst_ni) forget_all();
    else observe();
  end

  task automatic observe();
    // Runahead entry detaches waiting loads of the hart
    for (int h = 0; h < NUM_HARTS; h++)
      if (ra_enter_i[h])
        foreach (waiters[key])
          if (waiters[key].hart == h && waiters[key].t_gone == FAR) begin
            waiters[key].t_gone = cyc;
            det_lines[h][longint'(waiters[key].addr[39:6])] = 1'b1;
          end

    // Writes of this cycle first, so that a read in the same cycle may see them
    observe_stores();
    observe_locked();
    observe_bus();
    observe_loads();
    observe_fills();
    observe_walks();
    observe_clean();
    observe_events();

    // End the hart's marks after this cycle's lookups, the marks set in this cycle included
    if (flush_valid_i && !ra_active_i[flush_hart_i]) begin
      det_lines[flush_hart_i].delete();
      for (int i = det_cand.size() - 1; i >= 0; i--) if (det_cand[i].hart == flush_hart_i) det_cand.delete(i);
    end
    while (det_cand.size() != 0 && det_cand[0].da + 4000 < cyc) void'(det_cand.pop_front());
    if (done_i && !end_checked) end_check();
  endtask

  // Reads, fills, write-backs and back-invalidates between jc_dc and jc_biu
  task automatic observe_bus();
    // The allocation bits name the MSHRs allocated in the cycle before
    for (int m = 0; m < 16; m++) if (mshr_alloc_i[m]) alloc_t[m] = cyc - 1;

    // Note the first cycle of each read request
    if (rd_valid_i && !(rd_valid_q && rd_mshr_q == rd_mshr_i)) begin
      rd_first_t[rd_mshr_i] = cyc;
      fill_done[rd_mshr_i] = 1'b0;
    end
    rd_valid_q = rd_valid_i && !rd_ready_i;
    rd_mshr_q = rd_mshr_i;

    // A read requested after a demand load joined its MSHR is a demand read
    if (rd_valid_i && rd_ready_i && demand_t[rd_mshr_i] >= 0 && demand_t[rd_mshr_i] + 2 < rd_first_t[rd_mshr_i]) begin
      n_demand_reads++;
      if (rd_pf_i)
        fail($sformatf("read of MSHR %0d (line 0x%09h) marked as a prefetch, although a demand load joined it at %0d before the read was requested at %0d",
                       rd_mshr_i, rd_line_i, demand_t[rd_mshr_i], rd_first_t[rd_mshr_i]));
      else pass();
    end
    if (rd_valid_i && rd_ready_i) demand_t[rd_mshr_i] = -1;

    if (rd_valid_i && rd_ready_i) begin
      if (rd_busy[rd_mshr_i]) fail($sformatf("MSHR %0d reads a line while its last read is open", rd_mshr_i));
      for (int m = 0; m < 16; m++)
        if (rd_busy[m] && rd_line[m] == rd_line_i)
          fail($sformatf("two reads of line 0x%09h at once (MSHRs %0d and %0d)", rd_line_i, m, rd_mshr_i));
      for (int e = 0; e < 8; e++)
        if (wb_sent[e] && wb_sent_line[e] == rd_line_i)
          fail($sformatf("read of line 0x%09h while its write-back %0d waits for B", rd_line_i, e));
      if (longint'(rd_line_i) == trace_line) $display("%s trace %0d: read by MSHR %0d", NAME, cyc, rd_mshr_i);
      // A prefetch read needs a runahead load or walk of its line before it
      if (rd_pf_i) begin
        if (ra_touch_t.exists(longint'(rd_line_i)) && ra_touch_t[longint'(rd_line_i)] + 400 >= cyc) pass();
        else fail($sformatf("read of line 0x%09h marked as a prefetch with no runahead access of the line", rd_line_i));
      end
      rd_busy[rd_mshr_i] = 1'b1;
      rd_line[rd_mshr_i] = rd_line_i;
      if (clean_on) clean_read[longint'(rd_line_i)] = 1'b1;
      rd_issue_t[rd_mshr_i] = FAR;
      rd_err[rd_mshr_i] = 1'b0;
      rd_next_beat[rd_mshr_i] = 0;
      pass();
    end

    // A line read is issued when jc_biu presents it on AR, which may be long after the request
    if (ar_valid_i && ar_ready_i)
      for (int m = 0; m < 16; m++) if (rd_busy[m] && rd_line[m] == ar_line_i && rd_issue_t[m] == FAR) rd_issue_t[m] = cyc;

    // jc_ra's fill pulse follows the last beat by one cycle
    if (fill_pulse_due != fill_valid_i || (fill_valid_i && fill_mshr_i != fill_pulse_mshr))
      fail($sformatf("fill pulse %0b for MSHR %0d, expected %0b for MSHR %0d", fill_valid_i, fill_mshr_i,
                     fill_pulse_due, fill_pulse_mshr));
    if (fill_valid_i) begin
      demand_t[fill_mshr_i] = -1;
      fill_done[fill_mshr_i] = 1'b1;
    end
    fill_pulse_due = fill_beat_valid_i && fill_beat_ready_i && fill_beat_last_i;
    fill_pulse_mshr = fill_beat_mshr_i;

    if (fill_beat_valid_i && fill_beat_ready_i) begin
      int m = int'(fill_beat_mshr_i);
      if (!rd_busy[m]) begin
        fail($sformatf("fill beat for MSHR %0d that has no read open", m));
      end else begin
        logic [33:0] line = rd_line[m];
        if (int'(fill_beat_i) != rd_next_beat[m] || fill_beat_last_i != (fill_beat_i == 2'd3))
          fail($sformatf("fill of MSHR %0d: beat %0d (last %0b) where beat %0d was due", m, fill_beat_i,
                         fill_beat_last_i, rd_next_beat[m]));
        rd_next_beat[m]++;
        if (fill_beat_err_i) rd_err[m] = 1'b1;
        else begin
          // The L2 must return what the cache last wrote back
          for (int i = 0; i < 16; i++) begin
            longint a = longint'({line, 6'd0}) + 16 * int'(fill_beat_i) + i;
            logic [7:0] b = fill_beat_data_i[8*i+:8];
            if (image.exists(a)) begin
              if (image[a] != b) begin
                fail($sformatf("fill of 0x%010h gives %02h, last written back %02h (stale read)", a, b, image[a]));
                image[a] = b;
              end
            end else image[a] = b;
            if (!base.exists(a)) base[a] = b;
          end
          pass();
        end
        if (longint'(line) == trace_line)
          $display("%s trace %0d: fill beat %0d err %0b data %032h", NAME, cyc, fill_beat_i, fill_beat_err_i, fill_beat_data_i);
        if (fill_beat_last_i) begin
          longint l = longint'(line);
          rd_busy[m] = 1'b0;
          n_fills++;
          if (rd_err[m]) begin
            // Stores merged into a failed fill are discarded
            fill_err_t[l] = cyc;
            fill_err_alloc_t[l] = alloc_t[m];
            fill_err_mshr[l] = m;
            forget_line(line, FAR);
            foreach (det_cand[i])
              if (det_cand[i].line == l && alloc_t[m] <= det_cand[i].da && det_cand[i].da <= cyc)
                det_lines[det_cand[i].hart][l] = 1'b1;
            // Mark the line for the harts of its waiters, a load killed in this cycle included
            foreach (waiters[key])
              if (longint'(waiters[key].addr[39:6]) == l && (waiters[key].t_gone == FAR || waiters[key].t_gone + 1 >= cyc))
                det_lines[waiters[key].hart][l] = 1'b1;
          end else begin
            good_read_t[l] = rd_issue_t[m];
            good_fill_t[l] = cyc;
          end
        end
      end
    end

    if (wb_valid_i && wb_ready_i) begin
      for (int e = 0; e < 8; e++)
        if (wb_sent[e] && wb_sent_line[e] == wb_line_i)
          fail($sformatf("second write-back of line 0x%09h while entry %0d waits for B", wb_line_i, e));
      if (wb_sent[wb_idx_i]) fail($sformatf("write-back entry %0d sent twice before its B", wb_idx_i));
      if (longint'(wb_line_i) == trace_line) $display("%s trace %0d: write-back %0d data %0128h", NAME, cyc, wb_idx_i, wb_data_i);
      wb_sent[wb_idx_i] = 1'b1;
      wb_sent_line[wb_idx_i] = wb_line_i;
      begin
        wb_check_t c;
        c.line = wb_line_i;
        c.data = wb_data_i;
        c.t = cyc;
        wb_checks.push_back(c);
      end
      for (int i = 0; i < 64; i++) image[longint'({wb_line_i, 6'd0}) + i] = wb_data_i[8*i+:8];
      n_wb++;
      pass();
    end
    if (wb_done_valid_i && wb_done_ready_i) begin
      if (!wb_sent[wb_done_idx_i])
        fail($sformatf("B response for write-back entry %0d that was not sent", wb_done_idx_i));
      // A write-back that the L2 refused leaves the line's data unknown
      if (wb_done_err_i) forget_line(wb_sent_line[wb_done_idx_i], FAR);
      wb_sent[wb_done_idx_i] = 1'b0;
    end

    // Write-back data against the model, a few cycles later so that a poison event comes first
    while (wb_checks.size() != 0 && wb_checks[0].t + 6 <= cyc) begin
      wb_check_t c = wb_checks.pop_front();
      longint l = longint'(c.line);
      if (poison_line.exists(l)) begin
        // A poisoned word leaves as read, so the line restarts from what was written back
        for (int i = 0; i < 64; i++) begin
          longint a = longint'({c.line, 6'd0}) + i;
          hist.delete(a);
          base[a] = c.data[8*i+:8];
        end
        poison_line.delete(l);
      end else begin
        for (int w = 0; w < 8; w++)
          void'(check_bytes($sformatf("write-back of line 0x%09h", c.line), longint'({c.line, 6'd0}) + 8 * w,
                            c.data[64*w+:64], 8, 0, c.t));
      end
    end

    // Back-invalidates
    if (bi_inv_valid_i) begin
      longint l = longint'(bi_inv_line_i);
      if (bi_pending[bi_inv_slot_i] != 0)
        fail($sformatf("back-invalidate slot %0d reused before its completion", bi_inv_slot_i));
      bi_pending[bi_inv_slot_i] = 1;
      bi_line[bi_inv_slot_i] = bi_inv_line_i;
      bi_slot_t[bi_inv_slot_i] = cyc;
      bi_arrive_t[l] = cyc;
      if (l == trace_line) $display("%s trace %0d: back-invalidate arrives", NAME, cyc);
      // The lookup clears the reservations of the line with its line event. An LR that the
      // back-invalidate meets may keep its reservation until then, within the protection.
      if (lk_busy && lk_kind == LK_LR && lk_addr[39:6] == bi_inv_line_i) lk_bi_met = 1'b1;
    end
    if (bi_done_valid_i) begin
      if (bi_pending[bi_done_slot_i] == 0) fail($sformatf("completion of idle back-invalidate slot %0d", bi_done_slot_i));
      else begin
        bi_marks_done(bi_line[bi_done_slot_i]);
        bi_done_t[longint'(bi_line[bi_done_slot_i])] = cyc;
        bi_done_arrive[longint'(bi_line[bi_done_slot_i])] = bi_slot_t[bi_done_slot_i];
        n_bi++;
        pass();
      end
      bi_pending[bi_done_slot_i] = 0;
    end
    if (mshr_busy_i > 5'd16 || pf_busy_i > mshr_busy_i)
      fail($sformatf("MSHR counts %0d busy, %0d prefetch", mshr_busy_i, pf_busy_i));
    // MSHRs are kept from a hart only while some are free
    if ((|mshr_kept_i) && mshr_busy_i == 5'd16) fail("MSHRs kept from a hart while none is free");
    if (|mshr_kept_i) n_kept++;
    // A new prefetch MSHR only while fewer than the cap are in use
    if (pf_busy_i > pf_busy_q && pf_busy_i > pf_cap_q)
      fail($sformatf("prefetch MSHRs rose to %0d over the cap of %0d", pf_busy_i, pf_cap_q));
    pf_busy_q = pf_busy_i;
    pf_cap_q = pf_cap_i;
  endtask

  // Load pipes: TG, DA and LW, the result in the cycle after LW
  task automatic observe_loads();
    for (int p = 0; p < 2; p++) begin
      ld_t r = stage[p][2];
      bit res = res_valid_i[p];
      logic [2:0] status = res_status_i[3*p+:3];
      logic [63:0] data = res_data_i[64*p+:64];

      if (r.valid && !r.killed) begin
        if (!res) fail($sformatf("pipe %0d: load of 0x%010h (hart %0d, LQ %0d) gave no result", p, r.addr, r.hart, r.lq));
        else if (res_hart_i[p] != r.hart || res_lq_idx_i[5*p+:5] != r.lq)
          fail($sformatf("pipe %0d: result names hart %0d LQ %0d, expected %0d %0d", p, res_hart_i[p],
                         res_lq_idx_i[5*p+:5], r.hart, r.lq));
        else begin
          bit ra_like = r.ra || r.ra_hart || ra_active_i[r.hart] || ra_enter_i[r.hart];
          bit full_fwd = 1'b1;
          for (int i = 0; i < (1 << r.size); i++) full_fwd &= r.fwd_mask[int'(r.addr[2:0])+i];
          pass();
          if (status != S_HIT && data != 0) fail($sformatf("pipe %0d: status %0d with data 0x%016h", p, status, data));
          if (res_miss_i[p] != (status == S_MISS))
            fail($sformatf("pipe %0d: miss flag %0b with status %0d", p, res_miss_i[p], status));
          if (r.fwd_stall && status != S_REPLAY)
            fail($sformatf("pipe %0d: load with a forwarding stall ended with status %0d", p, status));
          else if (!r.fwd_stall && full_fwd && status != S_HIT && status != S_REPLAY)
            fail($sformatf("pipe %0d: fully forwarded load ended with status %0d", p, status));
          // A load shown ok in LW ends HIT or INV unless LW found a data error
          if (r.lw_ok && status != S_HIT && status != S_INV && !inj_seen)
            fail($sformatf("pipe %0d: load of 0x%010h shown ok in LW ended with status %0d", p, r.addr, status));
          // A load shown as a hit in LW is also shown ok, and it ends HIT unless LW found a data
          // error; one shown ok without the hit ends INV
          if (r.lw_hit && !r.lw_ok)
            fail($sformatf("pipe %0d: load of 0x%010h shown as a hit in LW but not ok", p, r.addr));
          if (r.lw_hit && status != S_HIT && !inj_seen)
            fail($sformatf("pipe %0d: load of 0x%010h shown as a hit in LW ended with status %0d", p, r.addr, status));
          if (r.lw_ok && !r.lw_hit && status == S_HIT)
            fail($sformatf("pipe %0d: hit of 0x%010h shown ok in LW without the hit", p, r.addr));
          if (r.lw_hit) n_lw_hit++;
          case (status)
            S_HIT: begin
              n_hit++;
              check_load($sformatf("pipe %0d hit of hart %0d", p, r.hart), r, data, cyc);
              check_hit_source(r);
              if (!full_fwd) took_data(r.addr, r.t0);
            end
            S_MISS: begin
              int key = int'(r.lq);
              n_miss++;
              if (r.ra) fail($sformatf("pipe %0d: runahead load of 0x%010h waits on an MSHR", p, r.addr));
              if (!r.ra && !r.ra_hart && !fill_done[res_mshr_i[4*p+:4]])
                demand_t[res_mshr_i[4*p+:4]] = longint'(r.t0) + 1;
              if (waiters.exists(key) && waiters[key].t_gone == FAR)
                fail($sformatf("pipe %0d: second waiting load in LQ %0d", p, r.lq));
              begin
                waiter_t w;
                w.hart = r.hart;
                w.addr = r.addr;
                w.size = r.size;
                w.uns = r.uns;
                w.mask = r.mask;
                w.t0 = r.t0;
                w.t_gone = (ra_enter_i[r.hart] || ra_active_i[r.hart]) ? cyc : FAR;
                waiters[key] = w;
                // A MISS result after the entry belongs to a load that the entry detached
                if (w.t_gone != FAR) det_lines[r.hart][longint'(r.addr[39:6])] = 1'b1;
                // A load that joined in DA at or before the failed last beat of its MSHR was
                // waiting at that beat, although its MISS result comes later
                begin
                  longint l = longint'(r.addr[39:6]);
                  if (fill_err_t.exists(l) && fill_err_t[l] >= r.t0 + 1 && fill_err_mshr[l] == int'(res_mshr_i[4*p+:4]))
                    det_lines[r.hart][l] = 1'b1;
                end
              end
            end
            S_REPLAY: n_replay++;
            S_INV: begin
              n_inv++;
              if (!ra_like) fail($sformatf("pipe %0d: INV for load of 0x%010h of a hart not in runahead", p, r.addr));
            end
            S_ERR: begin
              longint l = longint'(r.addr[39:6]);
              n_err++;
              if (r.ra || r.ra_da) fail($sformatf("pipe %0d: ERR for runahead load of 0x%010h", p, r.addr));
              else if (!det_lines[r.hart].exists(l) || !fill_err_t.exists(l))
                fail($sformatf("pipe %0d: ERR for 0x%010h of hart %0d with no failed fill that a load of the hart waited on",
                               p, r.addr, r.hart));
              else pass();
            end
            S_POISON: begin
              n_poison++;
              if (!dbl_seen) fail($sformatf("pipe %0d: POISON for 0x%010h with no double error injected", p, r.addr));
            end
            default: fail($sformatf("pipe %0d: status %0d", p, status));
          endcase
        end
      end else if (res && !r.valid) fail($sformatf("pipe %0d: result with no load", p));
      else if (res && r.killed) fail($sformatf("pipe %0d: result of a killed load (LQ %0d)", p, r.lq));

      // Advance: kills of this cycle apply to TG, DA and LW
      stage[p][2] = stage[p][1];
      stage[p][1] = stage[p][0];
      stage[p][0].valid = 1'b0;
      if (ld_valid_i[p]) begin
        ld_t n;
        n.valid = 1'b1;
        n.hart = ld_hart_i[p];
        n.mask = ld_br_mask_i[16*p+:16];
        n.lq = ld_lq_idx_i[5*p+:5];
        n.addr = ld_paddr_i[40*p+:40];
        n.size = ld_size_i[2*p+:2];
        n.uns = ld_unsigned_i[p];
        n.ra = ld_ra_i[p];
        if (ld_ra_i[p] || ra_active_i[ld_hart_i[p]] || ra_enter_i[ld_hart_i[p]])
          ra_touch_t[longint'(ld_paddr_i[40*p+6+:34])] = cyc;
        if (longint'(ld_paddr_i[40*p+6+:34]) == trace_line)
          $display("%s trace %0d: load TG pipe %0d hart %0d ra %0b active %0b", NAME, cyc, p, ld_hart_i[p], ld_ra_i[p],
                   ra_active_i[ld_hart_i[p]]);
        n.ra_hart = 1'b0;
        n.ra_da = 1'b0;
        n.fwd_mask = '0;
        n.fwd_data = '0;
        n.fwd_stall = 1'b0;
        n.killed = 1'b0;
        n.lw_ok = 1'b0;
        n.lw_hit = 1'b0;
        n.t0 = cyc;
        stage[p][0] = n;
      end
      if (stage[p][2].valid) stage[p][2].lw_ok = lw_ok_i[p];
      if (stage[p][2].valid) stage[p][2].lw_hit = lw_hit_i[p];
      if (stage[p][1].valid) begin
        stage[p][1].fwd_mask = ld_fwd_mask_i[8*p+:8];
        stage[p][1].fwd_data = ld_fwd_data_i[64*p+:64];
        stage[p][1].fwd_stall = ld_fwd_stall_i[p];
      end
      for (int s = 0; s < 3; s++)
        if (stage[p][s].valid) begin
          if (killed_by(stage[p][s].hart, stage[p][s].mask)) stage[p][s].killed = 1'b1;
          if (ra_active_i[stage[p][s].hart] || ra_enter_i[stage[p][s].hart]) stage[p][s].ra_hart = 1'b1;
          // A load whose hart is in runahead or enters it in DA, where a miss allocates, is a runahead load
          if (s == 1 && stage[p][s].ra_hart) ra_touch_t[longint'(stage[p][s].addr[39:6])] = cyc;
          // Only the DA cycle decides whether an error mark ends the load ERR
          if (s == 1 && (ra_active_i[stage[p][s].hart] || ra_enter_i[stage[p][s].hart])) stage[p][s].ra_da = 1'b1;
          // An entry in LW detaches a load that missed in DA as a demand load
          if (s == 2 && ra_enter_i[stage[p][s].hart] && !stage[p][s].killed && !stage[p][s].ra && !stage[p][s].ra_da &&
              !stage[p][s].fwd_stall && !stage[p][s].lw_ok) begin
            det_cand_t c;
            c.hart = stage[p][s].hart;
            c.line = longint'(stage[p][s].addr[39:6]);
            c.da = stage[p][s].t0 + 1;
            if (fill_err_t.exists(c.line) && fill_err_t[c.line] >= c.da && fill_err_alloc_t[c.line] <= c.da)
              det_lines[c.hart][c.line] = 1'b1;
            else det_cand.push_back(c);
          end
          stage[p][s].mask = resolve(stage[p][s].mask);
        end
    end
  endtask

  // Fill responses of waiting loads
  task automatic observe_fills();
    if (fl_valid_i && fl_poison_i) fail("fill response with poison set");
    if (fl_valid_i && fl_ready_i) begin
      int key = int'(fl_lq_idx_i);
      if (!waiters.exists(key)) begin
        fail($sformatf("fill response for LQ %0d that waits on nothing", fl_lq_idx_i));
      end else begin
        waiter_t w = waiters[key];
        if (w.t_gone != FAR && w.t_gone < cyc)
          fail($sformatf("fill response for LQ %0d, killed or detached at %0d", fl_lq_idx_i, w.t_gone));
        else if (fl_err_i) begin
          longint l = longint'(w.addr[39:6]);
          n_fault++;
          det_lines[w.hart][l] = 1'b1;
          if (fill_err_t.exists(l) && fill_err_t[l] >= w.t0) pass();
          else fail($sformatf("access fault for 0x%010h with no failed fill of its line", w.addr));
        end else begin
          ld_t r;
          r.addr = w.addr;
          r.size = w.size;
          r.uns = w.uns;
          r.fwd_mask = '0;
          r.fwd_data = '0;
          r.t0 = w.t0;
          n_served++;
          check_load($sformatf("fill response of LQ %0d", fl_lq_idx_i), r, fl_data_i, cyc);
          if (!fl_noinst_i) took_data(w.addr, w.t0);
        end
        waiters.delete(key);
      end
    end
    // Kills remove waiting loads; a response in the kill cycle still names them
    foreach (waiters[key])
      if (waiters[key].t_gone == FAR) begin
        if (killed_by(waiters[key].hart, waiters[key].mask)) waiters[key].t_gone = cyc;
        waiters[key].mask = resolve(waiters[key].mask);
      end else if (waiters[key].t_gone + 2 < cyc) waiters.delete(key);
  endtask

  // Committed stores: performed in order per hart, visible from the cycle after their write
  task automatic observe_stores();
    if (dr_done_valid_i) begin
      int h = -1;
      for (int k = 0; k < NUM_HARTS; k++)
        if (h < 0 && stq[k].size() != 0 && stq[k][0].sq == dr_done_sq_idx_i) h = k;
      if (stq[0].size() == 0 && stq[1].size() == 0) fail("store done with no store handed over");
      else if (h < 0)
        fail($sformatf("store done for SQ %0d, which is the oldest store of neither hart", dr_done_sq_idx_i));
      else begin
        st_t s = stq[h].pop_front();
        // Count stores that passed an older store of the other hart
        if (NUM_HARTS == 2 && stq[1-h].size() != 0 && stq[1-h][0].t0 < s.t0) n_passed++;
        if (longint'(s.addr[39:6]) == trace_line)
          $display("%s trace %0d: store of hart %0d at %010h mask %02h data %016h done", NAME, cyc, s.hart, s.addr, s.mask, s.data);
        for (int i = 0; i < 8; i++)
          if (s.mask[i]) add_write(longint'({s.addr[39:3], 3'd0}) + i, s.data[8*i+:8], cyc - 1, cyc, int'(s.hart));
        for (int h = 0; h < NUM_HARTS; h++) if (h != s.hart) disturb(h, s.addr[39:6]);
        n_stores++;
        pass();
      end
    end
    if (dr_valid_i && dr_ready_i[dr_hart_i]) begin
      st_t s;
      s.t0 = cyc;
      s.hart = dr_hart_i;
      s.sq = dr_sq_idx_i;
      s.addr = dr_paddr_i;
      s.mask = dr_mask_i;
      s.data = dr_data_i;
      stq[dr_hart_i].push_back(s);
    end
  endtask

  // LR, SC and AMOs: the old word comes back, the write follows one cycle later
  task automatic observe_locked();
    if (lk_wr_valid_i && !lk_wr_due) fail("locked write with no SC or AMO response the cycle before");
    if (lk_wr_due) begin
      if (!lk_wr_valid_i) fail("no locked write the cycle after the response");
      else begin
        longint a = longint'({lk_addr[39:3], 3'd0});
        if (lk_kind == LK_LR && lk_wr_mask_i != 0) fail("LR followed by a write");
        if (lk_wr_mask_i != 0) begin
          if (longint'(lk_addr[39:6]) == trace_line)
            $display("%s trace %0d: locked write at %010h mask %02h data %016h", NAME, cyc, lk_addr, lk_wr_mask_i, lk_wr_data_i);
          for (int i = 0; i < 8; i++)
            if (lk_wr_mask_i[i]) add_write(a + i, lk_wr_data_i[8*i+:8], cyc, cyc + 4);
          for (int h = 0; h < NUM_HARTS; h++) if (h != lk_hart) disturb(h, lk_addr[39:6]);
          if (lk_kind == LK_SC) n_sc_ok++;
        end
      end
      lk_wr_due = 1'b0;
      lk_busy = 1'b0;
    end

    if (lk_rsp_valid_i) begin
      if (!lk_busy) fail("locked response with no request");
      else begin
        longint a = longint'({lk_addr[39:3], 3'd0});
        n_locked++;
        lk_wr_due = lk_kind != LK_LR;
        if (lk_kind == LK_LR) lk_busy = 1'b0;
        if (lk_rsp_err_i) begin
          longint l = longint'(lk_addr[39:6]);
          if (lk_rsp_data_i != 0) fail("locked response with an error carries data");
          if (fill_err_t.exists(l) && fill_err_t[l] >= lk_t) pass();
          else fail($sformatf("locked access at 0x%010h: error with no failed fill", lk_addr));
        end else if (lk_rsp_poison_i) begin
          if (dbl_seen) pass();
          else fail($sformatf("locked access at 0x%010h: poison with no double error injected", lk_addr));
        end else if (lk_kind == LK_SC) begin
          bit holds = resv[lk_hart].valid && resv[lk_hart].addr == lk_addr;
          bit clear_before = holds && resv[lk_hart].disturbed && resv[lk_hart].t_disturb < lk_t;
          bit untouched = holds && !resv[lk_hart].disturbed && !resv[lk_hart].loose &&
              !(tag_inj_any && tag_inj_t >= resv[lk_hart].t);
          if (lk_rsp_resv_i && (!holds || clear_before))
            fail($sformatf("SC at 0x%010h given a reservation %s", lk_addr,
                           holds ? "that was cleared before it" : "that the hart does not hold"));
          else if (!lk_rsp_resv_i && untouched)
            fail($sformatf("SC at 0x%010h refused a reservation that nothing cleared (LR at %0d)", lk_addr,
                           resv[lk_hart].t));
          else pass();
          // The old word comes back when the SC read it; a failed SC may return zero
          if (lk_rsp_resv_i || lk_rsp_data_i != 0)
            void'(check_bytes($sformatf("SC word of hart %0d", lk_hart), a, lk_rsp_data_i, 8, lk_t, cyc));
          resv[lk_hart].valid = 1'b0;
        end else begin
          if (check_bytes($sformatf("locked kind %0d of hart %0d", lk_kind, lk_hart), a, lk_rsp_data_i, 8, lk_t, cyc)
              && lk_kind == LK_LR) begin
            resv[lk_hart].valid = 1'b1;
            resv[lk_hart].addr = lk_addr;
            resv[lk_hart].t = cyc;
            resv[lk_hart].disturbed = 1'b0;
            // A back-invalidate of the line during the LR may have met its miss
            resv[lk_hart].loose = lk_bi_met;
          end
        end
      end
    end

    if (lk_req_valid_i && lk_req_ready_i) begin
      if (lk_busy) fail("second locked access accepted before the first finished");
      if (ra_active_i[lk_req_hart_i]) fail($sformatf("locked access of hart %0d accepted in runahead", lk_req_hart_i));
      lk_busy = 1'b1;
      lk_hart = lk_req_hart_i;
      lk_kind = lk_req_kind_i;
      lk_addr = lk_req_paddr_i;
      lk_size = lk_req_size_i;
      lk_t = cyc;
      lk_bi_met = 1'b0;
      pass();
    end

    // Clearing events of reservations
    if (flush_valid_i && !ra_active_i[flush_hart_i]) disturb_all(flush_hart_i);
    if (lev_valid_i[0]) for (int h = 0; h < NUM_HARTS; h++) disturb(h, lev_line_i[33:0]);
    if (lev_valid_i[0]) line_left(lev_line_i[33:0]);
    if (lev_valid_i[1]) for (int h = 0; h < NUM_HARTS; h++) if (lev_hart_i[1] != h) disturb(h, lev_line_i[67:34]);
    if ((lev_valid_i[0] && lev_kind_i[0] != 1'b0) || (lev_valid_i[1] && lev_kind_i[1] != 1'b1))
      fail("line event in the wrong slot");
  endtask

  // Page-table reads
  task automatic observe_walks();
    if (ptw_rsp_valid_i) begin
      int w = int'(ptw_rsp_id_i);
      if (!walk_busy[w]) fail($sformatf("walk response for idle walker %0d", w));
      else begin
        longint l = longint'(walk_addr[w][39:6]);
        n_walks++;
        if (ptw_rsp_miss_i) begin
          if (walk_nomiss[w]) pass();
          else fail("walk answered miss although it may miss");
        end else if (ptw_rsp_err_i) begin
          if ((fill_err_t.exists(l) && fill_err_t[l] >= walk_t[w]) || dbl_seen) pass();
          else fail($sformatf("walk of 0x%010h: error with no failed fill or poison", walk_addr[w]));
        end else void'(check_bytes($sformatf("walk of walker %0d", w), longint'({walk_addr[w][39:3], 3'd0}),
                                   ptw_rsp_data_i, 8, walk_t[w], cyc));
      end
      walk_busy[w] = 1'b0;
    end
    if (ptw_valid_i && ptw_ready_i) begin
      int w = int'(ptw_id_i);
      if (walk_busy[w]) fail($sformatf("walker %0d given a second read", w));
      walk_busy[w] = 1'b1;
      walk_addr[w] = ptw_paddr_i;
      walk_nomiss[w] = ptw_nomiss_i;
      if (ptw_ra_i) ra_touch_t[longint'(ptw_paddr_i[39:6])] = cyc;
      walk_t[w] = cyc;
    end
  endtask

  // FENCE.I clean: every write performed before the request is in the L2 at the done pulse,
  // except a store of the other hart whose line had not arrived since the store when the
  // clean started: its read was on the bus then or was issued later, so no load saw it
  function automatic bit clean_may_skip(longint a, int k);
    longint l = a >> 6;
    if (hist[a][k].store_hart < 0 || hist[a][k].store_hart == clean_hart) return 1'b0;
    if (!clean_open.exists(l) && !clean_read.exists(l)) return 1'b0;
    return !(clean_fill_t.exists(l) && clean_fill_t[l] >= hist[a][k].t_may);
  endfunction

  task automatic observe_clean();
    if (clean_done_i) begin
      if (!clean_on) fail("clean done with no request");
      else begin
        int bad = 0;
        foreach (hist[a]) begin
          int k0 = -1;
          for (int k = 0; k < hist[a].size(); k++) if (hist[a][k].t_must <= clean_t) k0 = k;
          // A poisoned word leaves as read, so its line is not compared
          if (k0 < 0 || !image.exists(a) || poison_ever.exists(a >> 6)) continue;
          while (k0 >= 0 && clean_may_skip(a, k0)) k0--;
          if (k0 < 0 && (!base.exists(a) || base[a] == image[a])) continue;
          if (k0 < 0) k0 = 0;
          begin
            bit found = 1'b0;
            for (int k = k0; k < hist[a].size(); k++) if (hist[a][k].value == image[a]) found = 1'b1;
            if (!found) begin
              bad++;
              if (bad <= 3) fail($sformatf("after the clean the L2 holds %02h at 0x%010h, expected %s", image[a], a,
                                          expect_text(a, clean_t, cyc)));
            end
          end
        end
        if (bad == 0) pass();
        n_cleans++;
      end
      clean_on = 1'b0;
    end else if (clean_req_i && !clean_on) begin
      clean_on = 1'b1;
      clean_t = cyc;
      clean_hart = int'(clean_hart_i);
      clean_fill_t = good_fill_t;
      clean_open.delete();
      clean_read.delete();
      for (int m = 0; m < 16; m++) if (rd_busy[m]) clean_open[longint'(rd_line[m])] = 1'b1;
    end
  endtask

  // Error events and injections
  task automatic observe_events();
    if (trace_line >= 0 && inj_done_i) $display("%s trace %0d: injection done, target %0d double %0b", NAME, cyc, inj_target_i, inj_double_i);
    if (trace_line >= 0 && evt_valid_i) $display("%s trace %0d: error event %0d at %010h", NAME, cyc, evt_code_i, evt_addr_i);
    if (inj_done_i) begin
      inj_seen = 1'b1;
      if (inj_double_i) dbl_seen = 1'b1;
      if (inj_target_i == 3'd2) begin
        tag_inj_any = 1'b1;
        tag_inj_t = cyc;
      end
    end
    if (evt_valid_i) begin
      logic [33:0] line = evt_addr_i[39:6];
      case (evt_code_i)
        E_WB_POISON: begin
          poison_line[longint'(line)] = 1'b1;
          poison_ever[longint'(line)] = 1'b1;
        end
        E_TAG_LOSS: forget_set(evt_addr_i[11:6]);
        E_BUS_ST_FILL: forget_line(line, FAR);
        default: ;
      endcase
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // At the end every load has its answer and the L2 holds every performed write

  task automatic end_check();
    int lost = 0;
    int differ = 0;
    end_checked = 1'b1;
    foreach (waiters[key]) if (waiters[key].t_gone == FAR) lost++;
    if (lost != 0) fail($sformatf("%0d waiting loads never served", lost));
    else pass();
    if (stq[0].size() + stq[1].size() != 0)
      fail($sformatf("%0d stores never performed", stq[0].size() + stq[1].size()));
    if (walk_busy[0] || walk_busy[1]) fail("a walk never answered");
    foreach (hist[a]) begin
      bit known;
      logic [7:0] v = latest(a, known);
      if (hist[a].size() == 0) continue;
      if (!image.exists(a)) unchecked++;
      else if (image[a] != v) begin
        differ++;
        if (differ <= 5) fail($sformatf("byte 0x%010h: L2 holds %02h, last write %02h", a, image[a], v));
      end
    end
    if (differ == 0) pass();
    $display("%s scoreboard: %0d hits, %0d misses, %0d served, %0d replays, %0d INV, %0d POISON, %0d faults, %0d ERR",
             NAME, n_hit, n_miss, n_served, n_replay, n_inv, n_poison, n_fault, n_err);
    $display("%s scoreboard: %0d stores, %0d locked (%0d SC written), %0d walks, %0d fills, %0d write-backs, %0d back-invalidates, %0d cleans",
             NAME, n_stores, n_locked, n_sc_ok, n_walks, n_fills, n_wb, n_bi, n_cleans);
    $display("%s scoreboard: %0d reads requested after a demand load joined their MSHR", NAME, n_demand_reads);
    $display("%s scoreboard: %0d loads shown as a hit in LW", NAME, n_lw_hit);
    $display("%s scoreboard: %0d stores performed before an older store of the other hart, %0d cycles with free MSHRs kept from a hart",
             NAME, n_passed, n_kept);
    $display("%s scoreboard: %0d unmarked loads marked by a later line event", NAME, n_unmarked_cover);
    if (n_lw_hit == 0) fail("no load was shown as a hit in LW");
    $display("%s scoreboard: %0d bytes undecided, %0d bytes differ at the end, %0d checks, %0d failed",
             NAME, unchecked, differ, checks, errors);
  endtask

endmodule
