// Body of jc_dc_bench: L2 data, APB master, request drivers and the test script

jc_biu_rng rng = new(SEED);
longint unsigned cyc = 0;
int unsigned checks = 0;
int unsigned errors = 0;
bit done_r = 1'b0;

assign done_o   = done_r;
assign checks_o = checks + sb_checks;
assign errors_o = errors + slave_errors + sb_errors;

function automatic void fail(string msg);
  errors++;
  if (errors <= 30) $display("%s: FAIL at cycle %0d: %s", NAME, cyc, msg);
  $fflush();
endfunction

function automatic void expect_true(bit cond, string msg);
  if (cond) checks++;
  else fail(msg);
endfunction

function automatic bit chance(int pct);
  return rng.chance(pct);
endfunction

always @(posedge clk) cyc++;

// -------------------------------------------------------------------------------------------
// Address pools: four busy sets, lines whose reads fail, and spare lines for directed cases

logic [33:0] pool[$];
logic [33:0] lock_pool[$];
logic [33:0] err_pool[$];
int busy_sets[4] = '{3, 17, 40, 61};

function automatic logic [33:0] make_line(int k, int set);
  return {28'h008_1000 + 28'(k), 6'(set)};
endfunction

function automatic bit line_clean(logic [33:0] l);
  return rd_err_beat(l) < 0 && wb_resp(l) == 2'b00;
endfunction

function automatic void build_pools();
  for (int s = 0; s < 4; s++) begin
    int n = 0;
    for (int k = 1; n < 11; k++)
      if (line_clean(make_line(k, busy_sets[s]))) begin
        if (n < 10) pool.push_back(make_line(k, busy_sets[s]));
        else lock_pool.push_back(make_line(k, busy_sets[s]));
        n++;
      end
  end
  for (int k = 1; err_pool.size() < 3; k++)
    if (rd_err_beat(make_line(k, 9)) >= 0 && wb_resp(make_line(k, 9)) == 2'b00) err_pool.push_back(make_line(k, 9));
endfunction

// Spare line i of set s, never used by the random traffic
function automatic logic [33:0] spare(int i, int s);
  int n = 0;
  for (int k = 200; ; k++)
    if (line_clean(make_line(k, s))) begin
      if (n == i) return make_line(k, s);
      n++;
    end
endfunction

// -------------------------------------------------------------------------------------------
// L2 data behind the AXI slave model: reads return what write-backs stored

logic [7:0] l2mem[longint];
logic [39:0] rd_q[16][$];
int rd_beat[16];
logic [39:0] aw_addr_q[$];
logic [127:0] w_cur[$];
logic [511:0] w_line_q[$];
int w_len_q[$];

function automatic logic [127:0] l2_beat(logic [39:0] a, int beat);
  logic [127:0] d = beat_data({a[39:6], 6'd0}, beat);
  longint base = longint'({a[39:6], 6'd0}) + 16 * beat;
  for (int i = 0; i < 16; i++) if (l2mem.exists(base + i)) d[8*i+:8] = l2mem[base+i];
  return d;
endfunction

// Replace the slave's read data once its outputs have settled
always @(negedge clk) begin
  if (rvalid && rd_q[rid].size() != 0 && rd_q[rid][0] >= 40'h00_8000_0000)
    rdata <= l2_beat(rd_q[rid][0], rd_beat[rid]);
  else rdata <= rdata_raw;
end

always @(posedge clk) begin
  if (!rst_n) begin
    for (int i = 0; i < 16; i++) begin
      rd_q[i].delete();
      rd_beat[i] = 0;
    end
    aw_addr_q.delete();
    w_cur.delete();
    w_line_q.delete();
    w_len_q.delete();
  end else begin
    if (arvalid && arready) rd_q[arid].push_back(araddr);
    if (rvalid && rready) begin
      rd_beat[rid]++;
      if (rlast) last_fill_t[longint'(rd_q[rid][0][39:6])] = cyc;
      if (rlast) begin
        void'(rd_q[rid].pop_front());
        rd_beat[rid] = 0;
      end
    end
    if (awvalid && awready) aw_addr_q.push_back(awaddr);
    if (wvalid && wready) begin
      w_cur.push_back(wdata);
      if (wlast) begin
        logic [511:0] line;
        line = '0;
        for (int b = 0; b < w_cur.size() && b < 4; b++) line[128*b+:128] = w_cur[b];
        w_line_q.push_back(line);
        w_len_q.push_back(w_cur.size());
        w_cur.delete();
      end
    end
    while (aw_addr_q.size() != 0 && w_line_q.size() != 0) begin
      logic [39:0] a;
      logic [511:0] line;
      int len;
      a = aw_addr_q.pop_front();
      line = w_line_q.pop_front();
      len = w_len_q.pop_front();
      if (len == 4 && wb_resp(a[39:6]) == 2'b00)
        for (int i = 0; i < 64; i++) l2mem[longint'({a[39:6], 6'd0})+i] = line[8*i+:8];
    end
  end
end

// -------------------------------------------------------------------------------------------
// APB master, used by the script only

task automatic apb_write(logic [11:0] a, logic [31:0] d);
  @(posedge clk);
  psel <= 1'b1;
  pwrite <= 1'b1;
  paddr <= a;
  pwdata <= d;
  @(posedge clk);
  penable <= 1'b1;
  do @(posedge clk); while (!pready);
  psel <= 1'b0;
  penable <= 1'b0;
  pwrite <= 1'b0;
endtask

// -------------------------------------------------------------------------------------------
// Traffic settings, changed by the script

bit rand_on = 1'b0;
int p_load = 45;
int p_store = 30;
int p_lock = 4;
int p_walk = 4;
int p_bi = 1;
int p_kill = 6;
int p_flush = 1;
int p_ra = 1;
int p_clean = 0;
int p_fwd = 12;
int p_stall = 5;
bit use_err_lines = 1'b1;

// -------------------------------------------------------------------------------------------
// Requests of the script, served ahead of random traffic

typedef struct {
  bit hart;
  logic [39:0] addr;
  logic [1:0] size;
  int id;
} ld_req_t;
typedef struct {
  bit hart;
  logic [39:0] addr;
  logic [7:0] mask;
  logic [63:0] data;
} st_req_t;
typedef struct {
  bit hart;
  logic [1:0] kind;
  logic [39:0] addr;
  logic [1:0] size;
  int op;
  logic [63:0] src;
  bit killed;
} lk_req_t;

ld_req_t dir_ld_q[$];
st_req_t dir_st_q[$];
lk_req_t dir_lk_q[$];
logic [33:0] dir_bi_q[$];
bit fl_hold = 1'b0;
longint unsigned last_fill_t[longint];

// An L2 that takes one line back after each read of it that it accepts, or after each response
logic [33:0] bi_each_line = '1;
int bi_each_read_n = 0;
int bi_each_rsp_n = 0;
longint unsigned bi_each_due = 0;
logic [39:0] dir_walk_q[$];
bit dir_walk_hart = 1'b0;
int unsigned n_walk_done = 0;
logic [63:0] walk_last_data;
bit walk_last_err;

// Outcome of every load by LQ entry, for the script
logic [2:0] lq_status[32];
logic [63:0] lq_data[32];
bit lq_final[32];
bit lq_served[32];
bit from_cache;
string phase = "reset";
logic [63:0] dv;
logic [2:0] dst;
bit lq_dir[32];

// -------------------------------------------------------------------------------------------
// Driver state

bit lq_busy[32];
longint unsigned lq_free_at[32];
bit open_tag[16];
bit ra_on[2];
longint unsigned ra_until[2];
logic [4:0] sq_next = '0;
int stores_out = 0;
bit lk_out = 1'b0;
lk_req_t lk_cur;
logic [39:0] last_lr[2];
bit walk_out[2];
bit clean_out = 1'b0;
bit clean_hold = 1'b0;
int bi_out = 0;
bit bi_line_busy[longint];
int unsigned n_lk_done = 0;
int unsigned n_clean_done = 0;
logic [63:0] lk_last_data;
bit lk_last_err;
bit lk_last_poison;
bit lk_last_resv;
int ev_count[16];
logic [39:0] ev_addr[16];
int unsigned mshr_peak = 0;
// Fill ends, store completions and the sleeping hart's guard, recorded for the share cases
bit share_rec = 1'b0;
longint unsigned fill_ends[$];
longint unsigned st_dones[$];
bit guard_seen = 1'b0;
int held0_peak = 0;
bit compete = 1'b0;
int compete_next = 0;
int compete_set = 31;
// Sleep as the MSHR share sees it, sleep_i of the cycle before
logic [NUM_HARTS-1:0] share_sleep = '0;
// Edge plan of the share edge cases: from its first edge, the sleep of hart 1 and new-line
// requests of hart 0 at given edges, and the MSHR allocations seen at each edge
bit ep_start = 1'b0;
bit ep_on = 1'b0;
int ep_t0 = 0;
int ep_last = 0;
bit ep_sleep[int];
int ep_lds[int];
bit ep_st[int];
int ep_alloc[int];
int ep_k = 0;
// Scripted runahead entry in the LW cycle of a directed load, and a scripted flush
bit enter_lw = 1'b0;
bit enter_lw_hart = 1'b0;
bit dir_flush = 1'b0;
bit dir_flush_hart = 1'b0;
int unsigned wb_peak = 0;
int wb_out = 0;
int fill_reads[longint];
int wb_of_line[longint];

function automatic int take_lq();
  int start = int'(rng.below(32));
  for (int i = 0; i < 32; i++) begin
    int q = (start + i) % 32;
    if (!lq_busy[q] && lq_free_at[q] <= cyc) begin
      lq_busy[q] = 1'b1;
      lq_final[q] = 1'b0;
      return q;
    end
  end
  return -1;
endfunction

function automatic void free_lq(int q);
  lq_busy[q] = 1'b0;
  lq_free_at[q] = cyc + 3;
endfunction

function automatic logic [15:0] pick_mask();
  logic [15:0] m = '0;
  for (int t = 0; t < 16; t++) if (open_tag[t] && chance(40)) m[t] = 1'b1;
  return m;
endfunction

function automatic logic [39:0] pick_addr(logic [1:0] size);
  logic [33:0] line;
  logic [5:0] off = 6'(rng.below(64));
  if (use_err_lines && chance(2)) line = err_pool[rng.below(err_pool.size())];
  else line = pool[rng.below(pool.size())];
  off = off & ~6'((1 << size) - 1);
  return {line, off};
endfunction

// Loads that are in the pipe, by pipe and stage
typedef struct {
  bit valid;
  int lq;
  bit hart;
  logic [15:0] mask;
  bit dir;
} pipe_t;
pipe_t tg[2];
pipe_t da[2];
pipe_t lw[2];
pipe_t rs[2];
int waiting[int];
bit waiting_hart[int];
logic [15:0] waiting_mask[int];
bit bi_rsp_hold = 1'b0;
logic [33:0] ar_guard_line = '1;
bit ar_guard_on = 1'b0;
int dir_lq[int];
int dir_next = 1;
logic [1:0] last_lr_size[2];
int edge_n = 0;
int first_edge = -1;
int sync_delay = -1;
int rst_rise_edge = -1;
bit first_req_armed = 1'b0;
bit first_seen_q = 1'b0;

function automatic bit kill_hits(bit hart, logic [15:0] mask);
  return (brk_valid && brk_mispredict && mask[brk_tag]) || (flush_valid && flush_hart == hart);
endfunction

// Kills and runahead entry of the cycle that ends at this edge free the loads they remove
function automatic void apply_kills();
  for (int p = 0; p < 2; p++) begin
    if (tg[p].valid && kill_hits(tg[p].hart, tg[p].mask)) begin
      free_lq(tg[p].lq);
      tg[p].valid = 1'b0;
    end
    if (da[p].valid && kill_hits(da[p].hart, da[p].mask)) begin
      free_lq(da[p].lq);
      da[p].valid = 1'b0;
    end
    if (lw[p].valid && kill_hits(lw[p].hart, lw[p].mask)) begin
      free_lq(lw[p].lq);
      lw[p].valid = 1'b0;
    end
  end
  foreach (waiting[q]) begin
    if (kill_hits(waiting_hart[q], waiting_mask[q]) || ra_enter[waiting_hart[q]]) begin
      if (lq_dir[q]) begin
        lq_status[q] = ST_REPLAY;
        lq_final[q] = 1'b1;
      end
      free_lq(q);
      waiting.delete(q);
    end
  end
  for (int p = 0; p < 2; p++)
    if (brk_valid && !brk_mispredict) begin
      tg[p].mask[brk_tag] = 1'b0;
      da[p].mask[brk_tag] = 1'b0;
      lw[p].mask[brk_tag] = 1'b0;
      rs[p].mask[brk_tag] = 1'b0;
    end
  if (brk_valid && !brk_mispredict) foreach (waiting_mask[q]) waiting_mask[q][brk_tag] = 1'b0;
endfunction

// -------------------------------------------------------------------------------------------
// Observation of the unit's outputs

// Observation first, then the drivers, in one block so that their order is fixed
always @(posedge clk) step();

task automatic step();
  edge_n++;
  if (rst_n && rst_rise_edge < 0) rst_rise_edge = edge_n;
  if (!rst_n) rst_rise_edge = -1;
  if (rst_sync_n && sync_delay < 0 && rst_rise_edge >= 0) sync_delay = edge_n - rst_rise_edge;
  if (!rst_sync_n) begin
    for (int q = 0; q < 32; q++) lq_busy[q] = 1'b0;
    for (int p = 0; p < 2; p++) begin
      tg[p].valid = 1'b0;
      da[p].valid = 1'b0;
      lw[p].valid = 1'b0;
      rs[p].valid = 1'b0;
    end
    waiting.delete();
    waiting_hart.delete();
    waiting_mask.delete();
    stores_out = 0;
    lk_out = 1'b0;
    walk_out[0] = 1'b0;
    walk_out[1] = 1'b0;
    clean_out = 1'b0;
    bi_out = 0;
    bi_line_busy.delete();
    wb_out = 0;
    drive_idle();
    // A request in the first cycle out of reset, once the synchronizer's delay is known
    if (first_req_armed && rst_rise_edge >= 0 && sync_delay > 0 && edge_n == rst_rise_edge + sync_delay - 1) begin
      first_req_armed = 1'b0;
      drive();
    end
  end else begin
    // Results of the loads that left LW in the cycle before
    for (int p = 0; p < 2; p++)
      if (rs[p].valid && !res_valid[p]) free_lq(rs[p].lq);
      else if (rs[p].valid && res_valid[p]) begin
        int q = rs[p].lq;
        logic [2:0] st = res_status[3*p+:3];
        if (st == ST_MISS) begin
          waiting[q] = 1;
          waiting_hart[q] = rs[p].hart;
          waiting_mask[q] = rs[p].mask;
        end else begin
          lq_status[q] = st;
          lq_served[q] = 1'b0;
          lq_data[q] = res_data[64*p+:64];
          lq_final[q] = 1'b1;
          free_lq(q);
        end
      end
    if (fl_valid && fl_ready && waiting.exists(int'(fl_lq))) begin
      int q = int'(fl_lq);
      lq_status[q] = fl_err ? ST_FAULT : ST_HIT;
      lq_served[q] = 1'b1;
      lq_data[q] = fl_data;
      lq_final[q] = 1'b1;
      waiting.delete(q);
      free_lq(q);
    end
    apply_kills();
    for (int p = 0; p < 2; p++) begin
      rs[p] = lw[p];
      lw[p] = da[p];
      da[p] = tg[p];
      tg[p].valid = 1'b0;
    end

    if (dr_done_valid) stores_out--;
    if (lk_rsp_valid) begin
      lk_last_data = lk_rsp_data;
      lk_last_err = lk_rsp_err;
      lk_last_poison = lk_rsp_poison;
      lk_last_resv = lk_rsp_resv;
    end
    if (lk_wr_valid || (lk_rsp_valid && lk_cur.kind == LK_LR)) begin
      lk_out = 1'b0;
      n_lk_done++;
    end
    if (ptw_rsp_valid) begin
      walk_out[ptw_rsp_id] = 1'b0;
      walk_last_data = ptw_rsp_data;
      walk_last_err = ptw_rsp_err;
      n_walk_done++;
    end
    if (arvalid && arready && araddr[39:6] == bi_each_line && bi_each_read_n > 0) begin
      dir_bi_q.push_back(bi_each_line);
      bi_each_read_n--;
    end
    // The next one follows the response in the next cycle
    if (bi_rsp_valid && bi_rsp_ready && bi_rsp_addr == bi_each_line && bi_each_rsp_n > 0) begin
      bi_each_due = cyc;
      bi_each_rsp_n--;
    end
    if (bi_each_due != 0 && cyc >= bi_each_due) begin
      dir_bi_q.push_back(bi_each_line);
      bi_each_due = 0;
    end
    if (clean_done) begin
      clean_out = 1'b0;
      n_clean_done++;
    end
    if (bi_rsp_valid && bi_rsp_ready) begin
      bi_out--;
      bi_line_busy.delete(longint'(bi_rsp_addr));
    end
    if (dc_evt_valid) begin
      ev_count[dc_evt_code]++;
      ev_addr[dc_evt_code] = dc_evt_addr;
    end
    if (int'(mshr_busy) > mshr_peak) mshr_peak = mshr_busy;
    if (ep_start) begin
      ep_start = 1'b0;
      ep_on = 1'b1;
      ep_t0 = edge_n;
    end
    if (ep_on) begin
      ep_alloc[edge_n - ep_t0] = $countones(mshr_alloc);
      if (edge_n - ep_t0 >= ep_last) ep_on = 1'b0;
    end
    if (share_rec) begin
      if (dc_fill_valid && dc_fill_ready && dc_fill_last) fill_ends.push_back(cyc);
      if (dr_done_valid) st_dones.push_back(cyc);
      if (NUM_HARTS == 2 && u_dut.u_mshr.guard[1] && share_sleep[NUM_HARTS-1]) guard_seen = 1'b1;
    end
    if (wb_valid && wb_ready && !wb_hold) begin
      wb_out++;
      wb_of_line[longint'(wb_line)] = wb_of_line.exists(longint'(wb_line)) ? wb_of_line[longint'(wb_line)] + 1 : 1;
    end
    if (wb_done_valid && wb_done_ready) wb_out--;
    if (wb_out > wb_peak) wb_peak = wb_out;
    if (ar_guard_on && arvalid && arready && araddr[39:6] == ar_guard_line)
      fail($sformatf("read of line 0x%09h on AXI before the response to its back-invalidate", ar_guard_line));
    if (dc_rd_valid && dc_rd_ready) begin
      longint l = longint'(dc_rd_line);
      fill_reads[l] = fill_reads.exists(l) ? fill_reads[l] + 1 : 1;
    end
    drive();
  end
endtask

always @(posedge clk) share_sleep <= sleep;

// An MSHR that holds a committed store's bytes is never kept from installing, so it never
// reads its line again
always @(posedge clk)
  if (rst_sync_n && (u_dut.u_mshr.refetch_now != '0))
    fail($sformatf("MSHRs %016b read their line again with stores merged", u_dut.u_mshr.refetch_now));

bit first_cycle_ok = 1'b0;

// The first cycle out of reset shows the load in TG and the store on the drain port
always @(posedge clk)
  if (rst_sync_n && !first_seen_q) begin
    first_seen_q <= 1'b1;
    if (ld_valid[0] && dr_valid) first_cycle_ok = 1'b1;
  end else if (!rst_sync_n) first_seen_q <= 1'b0;

// -------------------------------------------------------------------------------------------
// Request drivers, for the cycle after this edge

task automatic drive_idle();
  // Payloads too, so that no unknown value reaches the unit from the bench
  ld_hart <= '0;
  ld_mask <= '0;
  ld_lq <= '0;
  ld_paddr <= '0;
  ld_size <= '0;
  ld_uns <= '0;
  dr_hart <= 1'b0;
  dr_sq <= '0;
  dr_paddr <= '0;
  dr_mask <= '0;
  dr_data <= '0;
  lk_req_hart <= 1'b0;
  lk_req_kind <= '0;
  lk_req_paddr <= '0;
  lk_req_size <= '0;
  lk_wr_data <= '0;
  ptw_id <= 1'b0;
  ptw_hart <= 1'b0;
  ptw_paddr <= '0;
  ptw_nomiss <= 1'b0;
  ptw_ra <= 1'b0;
  bi_req_addr <= '0;
  brk_valid <= 1'b0;
  brk_mispredict <= 1'b0;
  brk_tag <= '0;
  flush_valid <= 1'b0;
  flush_hart <= 1'b0;
  ra_active <= '0;
  ra_enter <= '0;
  ld_valid <= '0;
  ld_fwd_mask <= '0;
  ld_fwd_data <= '0;
  ld_fwd_stall <= '0;
  ld_ra <= '0;
  fl_ready <= 1'b1;
  dr_valid <= 1'b0;
  lk_req_valid <= 1'b0;
  lk_wr_valid <= 1'b0;
  lk_wr_mask <= '0;
  ptw_valid <= 1'b0;
  clean_req <= 1'b0;
  clean_hart <= 1'b0;
  bi_req_valid <= 1'b0;
  bi_rsp_ready <= 1'b1;
  for (int t = 0; t < 16; t++) open_tag[t] = 1'b0;
  ra_on[0] = 1'b0;
  ra_on[1] = 1'b0;
endtask

task automatic drive();
  bit flush_now = 1'b0;
  bit flush_h = 1'b0;
  logic [NUM_HARTS-1:0] enter_now = '0;
  int ep_o = edge_n - ep_t0;
  int ep_n = (ep_on && ep_lds.exists(ep_o)) ? ep_lds[ep_o] : 0;

  // Planned sleep of hart 1
  if (ep_on && ep_sleep.exists(ep_o)) sleep[NUM_HARTS-1] <= ep_sleep[ep_o];

  // Kill bus
  brk_valid <= 1'b0;
  brk_mispredict <= 1'b0;
  if (rand_on && chance(p_kill)) begin
    int t = int'(rng.below(16));
    if (open_tag[t]) begin
      bit mis = chance(30);
      brk_valid <= 1'b1;
      brk_mispredict <= mis;
      brk_tag <= 4'(t);
      open_tag[t] = 1'b0;
    end else open_tag[t] = 1'b1;
  end

  // Runahead periods end with a flush of the hart
  for (int h = 0; h < NUM_HARTS; h++)
    if (ra_on[h] && cyc >= ra_until[h] && !flush_now) begin
      ra_on[h] = 1'b0;
      flush_now = 1'b1;
      flush_h = h;
    end
  if (!flush_now && dir_flush) begin
    flush_now = 1'b1;
    flush_h = dir_flush_hart;
    dir_flush = 1'b0;
  end
  if (enter_lw && !ra_on[enter_lw_hart] && !(flush_now && flush_h == enter_lw_hart))
    for (int p = 0; p < 2; p++)
      if (enter_lw && lw[p].valid && lw[p].dir && lw[p].hart == enter_lw_hart) begin
        ra_on[enter_lw_hart] = 1'b1;
        ra_until[enter_lw_hart] = cyc + 40;
        enter_now[enter_lw_hart] = 1'b1;
        enter_lw = 1'b0;
      end
  if (!flush_now && rand_on && chance(p_flush)) begin
    flush_now = 1'b1;
    flush_h = NUM_HARTS == 2 ? rng.chance(50) : 1'b0;
  end
  flush_valid <= flush_now;
  flush_hart <= flush_h;
  for (int h = 0; h < NUM_HARTS; h++)
    if (rand_on && !ra_on[h] && !(flush_now && flush_h == h) && chance(p_ra) && !(lk_out && lk_cur.hart == h)
        && !(lk_req_valid && lk_req_hart == h)) begin
      ra_on[h] = 1'b1;
      ra_until[h] = cyc + 20 + rng.below(120);
      enter_now[h] = 1'b1;
    end
  ra_enter <= enter_now;
  for (int h = 0; h < NUM_HARTS; h++) ra_active[h] <= ra_on[h] || (flush_now && flush_h == h && ra_active[h]);

  // Loads on both pipes; forwarding in DA for the loads of this cycle's TG
  ld_fwd_mask <= '0;
  ld_fwd_stall <= '0;
  for (int p = 0; p < 2; p++) begin
    if (da[p].valid && !da[p].dir && rand_on) begin
      if (chance(p_stall)) ld_fwd_stall[p] <= 1'b1;
      else if (chance(p_fwd)) begin
        logic [63:0] d = {rng.next()};
        ld_fwd_mask[8*p+:8] <= 8'(rng.next());
        ld_fwd_data[64*p+:64] <= d;
      end
    end
  end
  for (int p = 0; p < 2; p++) begin
    bit go = 1'b0;
    ld_req_t r;
    bit is_dir = 1'b0;
    if (p == 0 && dir_ld_q.size() == 0 && compete) begin
      hart0_loads(compete_next, 1, compete_set);
      compete_next++;
    end
    if (p < ep_n) begin
      r.hart = 0;
      r.size = 2'd3;
      r.addr = {ep_line(), p == 0 ? 6'h00 : 6'h08};
      go = 1'b1;
    end else if (p == 0 && dir_ld_q.size() != 0) begin
      r = dir_ld_q[0];
      go = 1'b1;
      is_dir = 1'b1;
    end else if (rand_on && chance(p_load)) begin
      r.hart = NUM_HARTS == 2 ? rng.chance(50) : 1'b0;
      r.size = 2'(rng.below(4));
      r.addr = pick_addr(r.size);
      go = 1'b1;
    end
    if (go) begin
      int q = take_lq();
      if (q < 0 && p < ep_n) fail($sformatf("edge plan: no LQ entry for the load of pipe %0d at edge %0d", p, ep_o));
      if (q < 0) go = 1'b0;
      else begin
        if (is_dir) begin
          void'(dir_ld_q.pop_front());
          dir_lq[r.id] = q;
        end
        lq_dir[q] = is_dir;
        tg[p].valid = 1'b1;
        tg[p].lq = q;
        tg[p].hart = r.hart;
        tg[p].mask = (is_dir || p < ep_n) ? 16'd0 : pick_mask();
        tg[p].dir = is_dir;
        ld_hart[p] <= r.hart;
        ld_mask[16*p+:16] <= tg[p].mask;
        ld_lq[5*p+:5] <= 5'(q);
        ld_paddr[40*p+:40] <= r.addr;
        ld_size[2*p+:2] <= r.size;
        ld_uns[p] <= rng.chance(50);
        ld_ra[p] <= ra_on[r.hart];
      end
    end
    ld_valid[p] <= go;
  end
  fl_ready <= !fl_hold && (!rand_on || chance(80));

  // Committed stores
  if (ep_on && ep_st.exists(ep_o)) begin
    st_req_t s;
    s.hart = 0;
    s.addr = {ep_line(), 6'h10};
    s.mask = 8'hFF;
    s.data = 64'h5E5E_0000_0000_0000 | 64'(ep_o);
    dir_st_q.push_front(s);
  end
  if (!dr_valid || dr_ready[dr_hart]) begin
    dr_valid <= 1'b0;
    if (dir_st_q.size() != 0 || (rand_on && chance(p_store))) begin
      st_req_t s;
      if (dir_st_q.size() != 0) s = dir_st_q.pop_front();
      else begin
        s.hart = NUM_HARTS == 2 ? rng.chance(50) : 1'b0;
        s.addr = pick_addr(2'd3);
        s.mask = 8'(rng.next());
        if (s.mask == 0) s.mask = 8'hFF;
        s.data = rng.next();
      end
      dr_valid <= 1'b1;
      dr_hart <= s.hart;
      dr_sq <= sq_next;
      dr_paddr <= s.addr;
      dr_mask <= s.mask;
      dr_data <= s.data;
      sq_next = sq_next + 5'd1;
      stores_out++;
    end
  end

  // Locked accesses; the write of an SC or AMO follows the response by one cycle
  lk_wr_valid <= 1'b0;
  lk_wr_mask <= '0;
  if (lk_rsp_valid && lk_cur.kind != LK_LR) begin
    int n = 1 << lk_cur.size;
    int off = int'(lk_cur.addr[2:0]);
    logic [7:0] lanes = 8'(((1 << n) - 1) << off);
    logic [63:0] old_v = lk_rsp_data >> (8 * off);
    logic [63:0] new_v;
    bit word = lk_cur.size == 2'd2;
    lk_wr_valid <= 1'b1;
    lk_wr_data <= '0;
    // An error or a killed access writes with a zero mask
    if (!lk_rsp_err && !lk_cur.killed) begin
      if (lk_cur.kind == LK_SC && lk_rsp_resv) begin
        lk_wr_mask <= lanes;
        lk_wr_data <= lk_cur.src << (8 * off);
      end else if (lk_cur.kind == LK_AMO && !lk_rsp_poison) begin
        new_v = amo_calc(lk_cur.op, word, old_v, lk_cur.src);
        lk_wr_mask <= lanes;
        lk_wr_data <= new_v << (8 * off);
      end
    end
  end
  if (lk_req_valid && lk_req_ready) lk_req_valid <= 1'b0;
  else if (!lk_req_valid && !lk_out && (dir_lk_q.size() != 0 || (rand_on && chance(p_lock)))) begin
    lk_req_t k;
    bit is_dir_lk = dir_lk_q.size() != 0;
    if (is_dir_lk) k = dir_lk_q[0];
    else begin
      int pick = int'(rng.below(100));
      k.hart = NUM_HARTS == 2 ? rng.chance(50) : 1'b0;
      k.size = rng.chance(50) ? 2'd3 : 2'd2;
      k.kind = pick < 35 ? LK_LR : pick < 70 ? LK_SC : LK_AMO;
      k.addr = {lock_pool[rng.below(lock_pool.size())], 6'(rng.below(8) * 8)};
      if (k.size == 2'd2 && rng.chance(50)) k.addr[2] = 1'b1;
      if (k.kind == LK_SC && chance(80) && last_lr[k.hart] != '0) begin
        k.addr = last_lr[k.hart];
        k.size = last_lr_size[k.hart];
      end
      k.op = int'(rng.below(9));
      k.src = rng.next();
      k.killed = 1'b0;
    end
    if (dir_lk_q.size() != 0) void'(dir_lk_q.pop_front());
    if (is_dir_lk || (!ra_on[k.hart] && !(flush_now && flush_h == k.hart) && !enter_now[k.hart])) begin
      if (k.kind == LK_LR) begin
        last_lr[k.hart] = k.addr;
        last_lr_size[k.hart] = k.size;
      end
      lk_cur = k;
      lk_out = 1'b1;
      lk_req_valid <= 1'b1;
      lk_req_hart <= k.hart;
      lk_req_kind <= k.kind;
      lk_req_paddr <= k.addr;
      lk_req_size <= k.size;
    end
  end

  // Page-table reads
  if (ptw_valid && ptw_ready) begin
    ptw_valid <= 1'b0;
  end else if (!ptw_valid && !walk_out[0] && dir_walk_q.size() != 0) begin
    walk_out[0] = 1'b1;
    ptw_valid <= 1'b1;
    ptw_id <= 1'b0;
    ptw_hart <= dir_walk_hart;
    ptw_paddr <= dir_walk_q.pop_front();
    ptw_ra <= 1'b0;
    ptw_nomiss <= 1'b0;
  end else if (!ptw_valid && rand_on && chance(p_walk)) begin
    int w = int'(rng.below(2));
    if (!walk_out[w]) begin
      bit h = NUM_HARTS == 2 ? rng.chance(50) : 1'b0;
      walk_out[w] = 1'b1;
      ptw_valid <= 1'b1;
      ptw_id <= w[0];
      ptw_hart <= h;
      ptw_paddr <= pick_addr(2'd3);
      ptw_ra <= ra_on[h];
      ptw_nomiss <= ra_on[h] && rng.chance(50);
    end
  end

  // FENCE.I clean: level until the done pulse, dropped after it
  if (clean_done) clean_req <= 1'b0;
  else if (!clean_out && (clean_hold || (rand_on && chance(p_clean)))) begin
    clean_out = 1'b1;
    clean_hold = 1'b0;
    clean_req <= 1'b1;
    clean_hart <= NUM_HARTS == 2 ? rng.chance(50) : 1'b0;
  end

  // Back-invalidates from the L2, one per line
  if (!bi_req_valid || bi_req_ready) begin
    bi_req_valid <= 1'b0;
    if (dir_bi_q.size() != 0 && !bi_line_busy.exists(longint'(dir_bi_q[0]))) begin
      logic [33:0] l = dir_bi_q.pop_front();
      bi_line_busy[longint'(l)] = 1'b1;
      bi_out++;
      bi_req_valid <= 1'b1;
      bi_req_addr <= l;
    end else if (rand_on && chance(p_bi)) begin
      logic [33:0] l = chance(20) ? lock_pool[rng.below(lock_pool.size())] : pool[rng.below(pool.size())];
      if (!bi_line_busy.exists(longint'(l))) begin
        bi_line_busy[longint'(l)] = 1'b1;
        bi_out++;
        bi_req_valid <= 1'b1;
        bi_req_addr <= l;
      end
    end
  end
  bi_rsp_ready <= !bi_rsp_hold && (!rand_on || chance(85));
endtask

// The L1I answers each back-invalidate one cycle later
always @(posedge clk) begin
  bi_fe_done_valid <= rst_sync_n && bi_inv_valid;
  bi_fe_done_slot <= bi_inv_slot;
end

// -------------------------------------------------------------------------------------------
// Script helpers

task automatic tick(int n);
  repeat (n) @(posedge clk);
endtask

function automatic bit quiet();
  return waiting.num() == 0 && stores_out == 0 && !lk_out && !lk_req_valid && !walk_out[0] && !walk_out[1] &&
         !clean_out && bi_out == 0 && mshr_busy == 0 && dir_ld_q.size() == 0 && dir_st_q.size() == 0 &&
         dir_lk_q.size() == 0 && dir_bi_q.size() == 0 && !ra_on[0] && !ra_on[1] && !tg[0].valid && !tg[1].valid &&
         !da[0].valid && !da[1].valid && !lw[0].valid && !lw[1].valid && !rs[0].valid && !rs[1].valid;
endfunction

task automatic wait_quiet(string what);
  int n = 0;
  phase = what;
  while (!quiet()) begin
    tick(1);
    n++;
    if (n == 20000) begin
      fail($sformatf("%s: the unit did not go quiet (%0d loads waiting, %0d stores, %0d MSHRs busy)", what,
                     waiting.num(), stores_out, mshr_busy));
      break;
    end
  end
  tick(4);
endtask

// Progress every 20,000 cycles, with what the script waits for
always @(posedge clk)
  if (cyc % 20000 == 0 && cyc != 0) begin
    $display("%s: cycle %0d in %s: %0d loads waiting, %0d stores, locked %0b, walks %0b%0b, clean %0b, %0d back-invalidates, %0d MSHRs busy, %0d directed loads queued",
             NAME, cyc, phase, waiting.num(), stores_out, lk_out, walk_out[0], walk_out[1], clean_out, bi_out, mshr_busy,
             dir_ld_q.size());
    $fflush();
  end

task automatic report(string what);
  $display("%s: %s done at cycle %0d, %0d checks, %0d failed so far", NAME, what, cyc, checks + sb_checks,
           errors + sb_errors);
endtask

// Load through pipe 0 until it ends with a final status other than REPLAY
task automatic do_load(bit hart, logic [39:0] a, logic [1:0] size, output logic [2:0] st, output logic [63:0] d);
  for (int tries = 0; tries < 40; tries++) begin
    ld_req_t r;
    int q;
    r.hart = hart;
    r.addr = a;
    r.size = size;
    r.id = dir_next++;
    dir_ld_q.push_back(r);
    while (!dir_lq.exists(r.id)) tick(1);
    q = dir_lq[r.id];
    dir_lq.delete(r.id);
    while (!lq_final[q]) tick(1);
    st = lq_status[q];
    d = lq_data[q];
    from_cache = !lq_served[q];
    if (st != ST_REPLAY) return;
    tick(2);
  end
endtask

// Store, then wait until the line is installed and hits
task automatic install(logic [39:0] a, logic [63:0] v);
  do_store(0, a, 8'hFF, v);
  wait_quiet("install");
  for (int i = 0; i < 10; i++) begin
    do_load(0, a, 2'd3, dst, dv);
    if (dst == ST_HIT && from_cache) break;
    wait_quiet("install");
  end
endtask

task automatic do_store(bit hart, logic [39:0] a, logic [7:0] mask, logic [63:0] data);
  st_req_t s;
  s.hart = hart;
  s.addr = a;
  s.mask = mask;
  s.data = data;
  dir_st_q.push_back(s);
  while (dir_st_q.size() != 0 || stores_out != 0) tick(1);
endtask

task automatic do_lock(bit hart, logic [1:0] kind, logic [39:0] a, logic [1:0] size, int op, logic [63:0] src);
  lk_req_t k;
  int prior = n_lk_done;
  phase = $sformatf("locked kind %0d at 0x%010h", kind, a);
  k.hart = hart;
  k.kind = kind;
  k.addr = a;
  k.size = size;
  k.op = op;
  k.src = src;
  k.killed = 1'b0;
  dir_lk_q.push_back(k);
  while (n_lk_done == prior) tick(1);
endtask

// Load through pipe 0 once, replay or not
task automatic load_once(bit hart, logic [39:0] a, logic [1:0] size, output logic [2:0] st, output logic [63:0] d);
  ld_req_t r;
  int q;
  r.hart = hart;
  r.addr = a;
  r.size = size;
  r.id = dir_next++;
  dir_ld_q.push_back(r);
  while (!dir_lq.exists(r.id)) tick(1);
  q = dir_lq[r.id];
  dir_lq.delete(r.id);
  while (!lq_final[q]) tick(1);
  st = lq_status[q];
  d = lq_data[q];
endtask

task automatic do_clean();
  int prior = n_clean_done;
  phase = "clean";
  clean_hold = 1'b1;
  while (n_clean_done == prior) tick(1);
endtask

task automatic do_bi(logic [33:0] l);
  phase = $sformatf("back-invalidate of 0x%09h", l);
  dir_bi_q.push_back(l);
  while (dir_bi_q.size() != 0 || bi_out != 0) tick(1);
endtask

// Each access to a line that the L2 takes back after every read it accepts completes after at
// most two reads of the line
task automatic progress_case(string what, int kind, logic [33:0] l, bit each_rsp, int hold);
  int reads0 = reads_of(l);
  int unsigned prior;
  int n_bis;
  logic [39:0] a = {l, 6'h18};
  phase = what;
  $display("%s: %s on line 0x%09h at cycle %0d", NAME, what, l, cyc);
  bi_each_line = l;
  bi_each_read_n = 40;
  bi_each_rsp_n = each_rsp ? 40 : 0;
  case (kind)
    0: begin
      st_req_t s;
      s.hart = 0;
      s.addr = a;
      s.mask = 8'hFF;
      s.data = 64'h5707_E000_0000_0000 | 64'(reads0);
      prior = n_wb_line(l);
      dir_st_q.push_back(s);
      for (int n = 0; n < 5000 && n_wb_line(l) == prior; n++) tick(1);
      expect_true(n_wb_line(l) != prior, $sformatf("%s: the store never left in a write-back", what));
    end
    1, 2: begin
      lk_req_t k;
      k.hart = 0;
      k.kind = (kind == 1) ? LK_AMO : LK_LR;
      k.addr = a;
      k.size = 2'd3;
      k.op = AMO_ADD;
      k.src = 64'd1;
      k.killed = 1'b0;
      prior = n_lk_done;
      dir_lk_q.push_back(k);
      for (int n = 0; n < 5000 && n_lk_done == prior; n++) tick(1);
      expect_true(n_lk_done != prior, $sformatf("%s: the locked access did not complete", what));
      if (kind == 2) begin
        do_lock(0, LK_SC, a, 2'd3, 0, 64'h5C);
        expect_true(lk_last_resv, $sformatf("%s: the SC after the LR failed", what));
      end
    end
    3: begin
      prior = n_walk_done;
      dir_walk_q.push_back(a);
      for (int n = 0; n < 5000 && n_walk_done == prior; n++) tick(1);
      expect_true(n_walk_done != prior, $sformatf("%s: the walk did not complete", what));
      expect_true(!walk_last_err, $sformatf("%s: the walk ended with an error", what));
    end
    default: begin
      // A load's fill is met first, then a store waits for that MSHR and reads again
      ld_req_t r;
      st_req_t s;
      r.hart = 0;
      r.addr = a;
      r.size = 2'd3;
      dir_ld_q.push_back(r);
      // The store comes once the back-invalidate has marked the load's MSHR
      for (int n = 0; n < 200 && bi_out == 0; n++) tick(1);
      tick(4);
      s.hart = 0;
      s.addr = a;
      s.mask = 8'h0F;
      s.data = 64'h1D;
      prior = n_wb_line(l);
      // Hold the first response, so that the store's own read waits in jc_biu for it. Loads
      // of the line keep missing meanwhile, as those of a hart that polls it would.
      bi_rsp_hold_set(1'b1);
      dir_st_q.push_back(s);
      for (int i = 0; i < 40; i++) dir_ld_q.push_back(r);
      tick(80 + hold);
      bi_rsp_hold_set(1'b0);
      for (int n = 0; n < 5000 && n_wb_line(l) == prior; n++) tick(1);
      expect_true(n_wb_line(l) != prior, $sformatf("%s: the store never left in a write-back", what));
    end
  endcase
  // The access completed while the L2 still took the line back after every read or response
  expect_true(bi_each_read_n > 0 && (!each_rsp || bi_each_rsp_n > 0),
              $sformatf("%s: complete only after the L2 stopped taking the line back", what));
  n_bis = 80 - bi_each_read_n - bi_each_rsp_n - (each_rsp ? 0 : 40);
  $display("%s: %s complete after %0d reads and %0d back-invalidates of the line", NAME, what, reads_of(l) - reads0, n_bis);
  expect_true(n_bis <= 3, $sformatf("%s: %0d back-invalidates of the line before the access completed", what, n_bis));
  expect_true(reads_of(l) <= reads0 + 2, $sformatf("%s: %0d reads of the line, at most 2 expected", what,
                                                    reads_of(l) - reads0));
  bi_each_read_n = 0;
  bi_each_rsp_n = 0;
  wait_quiet(what);
endtask

function automatic int n_wb_line(logic [33:0] l);
  return wb_of_line.exists(longint'(l)) ? wb_of_line[longint'(l)] : 0;
endfunction

task automatic progress_cases();
  string names[5] = '{"store_meets_bi_each_read", "amo_meets_bi_each_read", "lrsc_meets_bi_each_read",
                      "walk_meets_bi_each_read", "store_after_marked_load"};
  set_latency(30, 40);
  for (int k = 0; k < 5; k++) begin
    progress_case(names[k], k, spare(k, 62), 1'b0, 0);
    progress_case({names[k], "_and_response"}, k, spare(k + 5, 62), 1'b1, 0);
  end
  // The store's read waits in jc_biu for the held response, which ends in each phase of its
  // select and check stages
  for (int h = 1; h < 4; h++) progress_case($sformatf("store_after_marked_load_and_response_%0d", h), 4, spare(h, 63), 1'b1, h);
  // bi_meets_failed_excepted_fill: a back-invalidate waits for a store's fill that ends in an error
  begin
    int prior = ev_count[EV_BUS_ST_FILL];
    bi_each_line = err_pool[1];
    bi_each_read_n = 1;
    do_store(0, {err_pool[1], 6'h08}, 8'hFF, 64'h2);
    wait_quiet("bi_meets_failed_excepted_fill");
    expect_true(ev_count[EV_BUS_ST_FILL] > prior, "bi_meets_failed_excepted_fill: no BUS_ST_FILL event");
    bi_each_read_n = 0;
  end
  set_latency(4, 40);
endtask

task automatic arm_inj(int target, bit dbl, int b0, int b1);
  apb_write(12'h030, 32'(1 | (dbl << 1) | (target << 4) | (b0 << 8) | (b1 << 16)));
endtask

task automatic set_latency(int lo, int hi);
  lat_min = lo;
  lat_max = hi;
endtask

// -------------------------------------------------------------------------------------------
// Directed cases

task automatic error_cases();
  logic [39:0] a;
  int prior;

  // Single data error in a dirty line: corrected, the load returns the store
  a = {spare(0, 20), 6'h08};
  install(a, 64'h1111_2222_3333_4444);
  arm_inj(3, 0, 5, 0);
  do_store(0, a, 8'h0F, 64'h0000_0000_5555_6666);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT && dv == 64'h1111_2222_5555_6666,
              $sformatf("single data error: load got status %0d 0x%016h", dst, dv));

  // Double data error in a clean line: refetched, the load returns memory
  prior = ev_count[EV_REFETCHED];
  arm_inj(3, 1, 3, 40);
  a = {spare(1, 20), 6'h00};
  do_load(0, a, 2'd3, dst, dv);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT, $sformatf("double error in a clean line: status %0d", dst));
  tick(4);
  expect_true(ev_count[EV_REFETCHED] > prior, "double error in a clean line gave no REFETCHED event");

  // Double data error in a dirty line: POISON, kept by a partial store, cleared by a full one
  a = {spare(2, 20), 6'h10};
  install(a, 64'hAAAA_BBBB_CCCC_DDDD);
  arm_inj(3, 1, 1, 2);
  do_store(0, a, 8'hFF, 64'hAAAA_BBBB_CCCC_EEEE);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_POISON, $sformatf("double error in a dirty line: status %0d", dst));
  do_store(0, a, 8'h01, 64'h0000_0000_0000_0077);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_POISON, $sformatf("partial store into a poisoned word: status %0d", dst));
  do_lock(0, LK_AMO, a, 2'd3, AMO_ADD, 64'd1);
  expect_true(lk_last_poison, "AMO on a poisoned word was not refused");
  do_store(0, a, 8'hFF, 64'h0102_0304_0506_0708);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT && dv == 64'h0102_0304_0506_0708,
              $sformatf("full store over a poisoned word: status %0d 0x%016h", dst, dv));

  // A poisoned dirty line written back raises WB_POISON
  a = {spare(3, 20), 6'h18};
  install(a, 64'h7777_8888_9999_0000);
  arm_inj(3, 1, 7, 9);
  do_store(0, a, 8'hF0, 64'h1234_5678_0000_0000);
  prior = ev_count[EV_WB_POISON];
  do_clean();
  tick(6);
  expect_true(ev_count[EV_WB_POISON] > prior, "poisoned write-back gave no WB_POISON event");
  expect_true(err_irq, "poisoned write-back did not raise err_irq");

  // Single tag error: corrected, a dirty line keeps its data
  arm_inj(2, 0, 4, 0);
  a = {spare(4, 20), 6'h20};
  do_store(0, a, 8'hFF, 64'h5A5A_5A5A_0F0F_0F0F);
  wait_quiet("single tag error");
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT && dv == 64'h5A5A_5A5A_0F0F_0F0F,
              $sformatf("single tag error on a dirty line: status %0d 0x%016h", dst, dv));

  // Double tag error on a clean line: dropped and fetched again, logged at the load's line
  prior = ev_count[EV_REFETCHED];
  arm_inj(2, 1, 2, 30);
  a = {spare(5, 20), 6'h28};
  do_load(0, a, 2'd3, dst, dv);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT, $sformatf("double tag error on a clean line: status %0d", dst));
  tick(4);
  expect_true(ev_count[EV_REFETCHED] > prior && ev_addr[EV_REFETCHED] == {a[39:6], 6'h00},
              $sformatf("double tag error on a clean line: REFETCHED logged at 0x%010h, expected 0x%010h",
                        ev_addr[EV_REFETCHED], {a[39:6], 6'h00}));

  // Double tag error on a dirty line: TAG_LOSS and err_irq
  prior = ev_count[EV_TAG_LOSS];
  arm_inj(2, 1, 6, 33);
  a = {spare(6, 20), 6'h30};
  do_store(0, a, 8'hFF, 64'hDEAD_0000_BEEF_0000);
  wait_quiet("double tag error");
  do_load(0, a, 2'd3, dst, dv);
  wait_quiet("double tag error");
  tick(10);
  expect_true(ev_count[EV_TAG_LOSS] > prior, "double tag error on a dirty line gave no TAG_LOSS event");
  expect_true(ev_addr[EV_TAG_LOSS] == {a[39:6], 6'h00},
              $sformatf("double tag error on a dirty line: TAG_LOSS logged at 0x%010h, expected 0x%010h",
                        ev_addr[EV_TAG_LOSS], {a[39:6], 6'h00}));

  // killed_amo_after_corrected_read: the zero-mask write of a killed AMO leaves the word corrected
  a = {spare(7, 20), 6'h08};
  install(a, 64'h0123_4567_0000_0001);
  arm_inj(3, 0, 9, 0);
  do_store(0, a, 8'hFF, 64'h0123_4567_89AB_CDEF);
  wait_quiet("killed_amo_after_corrected_read");
  prior = ev_count[EV_CORRECTED];
  begin
    lk_req_t k;
    int lk_done0 = n_lk_done;
    k.hart = 0;
    k.kind = LK_AMO;
    k.addr = a;
    k.size = 2'd3;
    k.op = AMO_ADD;
    k.src = 64'd1;
    k.killed = 1'b1;
    dir_lk_q.push_back(k);
    while (n_lk_done == lk_done0) tick(1);
  end
  wait_quiet("killed_amo_after_corrected_read");
  expect_true(ev_count[EV_CORRECTED] == prior + 1,
              $sformatf("killed_amo_after_corrected_read: %0d CORRECTED events for the AMO's read, expected 1",
                        ev_count[EV_CORRECTED] - prior));
  prior = ev_count[EV_CORRECTED];
  load_once(0, a, 2'd3, dst, dv);
  tick(4);
  expect_true(dst == ST_HIT && dv == 64'h0123_4567_89AB_CDEF,
              $sformatf("killed_amo_after_corrected_read: load got status %0d 0x%016h", dst, dv));
  expect_true(ev_count[EV_CORRECTED] == prior,
              "killed_amo_after_corrected_read: the load found the error again");
endtask

// Loads of hart 0 to lines of six sets from `set0` and spare line `base` on, through pipe 0
task automatic hart0_loads(int base, int n, int set0 = 31);
  for (int i = 0; i < n; i++) begin
    ld_req_t r;
    r.hart = 0;
    r.size = 2'd3;
    r.addr = {spare(base + i / 6, set0 + i % 6), 6'h00};
    dir_ld_q.push_back(r);
  end
endtask

// Offer a load of hart 0 to a new line on pipe 0 in every cycle while compete is set, so that
// hart 0 asks for every MSHR that ends
task automatic compete_loads(int base);
  compete_next = base;
  compete = 1'b1;
endtask

// Start recording fill ends and store completions
task automatic share_mark();
  fill_ends.delete();
  st_dones.delete();
  guard_seen = 1'b0;
  held0_peak = 0;
  share_rec = 1'b1;
endtask

// Share of a hart asleep in WFI (hart 1): none while its guard is clear and it has no walk,
// one for its store or walk, two again from its wake. SHARE_SLACK covers the install and the
// free of the ended MSHR and the trip of the waiting access through the main pipe.
localparam int SHARE_SLACK = 40;

task automatic share_sleep_cases();
  longint unsigned t0;

  // Hart 0 takes all 16 MSHRs while hart 1 sleeps with its guard clear
  set_latency(300, 300);
  sleep[NUM_HARTS-1] <= 1'b1;
  tick(2);
  mshr_peak = 0;
  hart0_loads(100, 18);
  tick(60);
  expect_true(mshr_peak == 16, $sformatf("sleep: MSHRs of hart 0 peaked at %0d, expected 16", mshr_peak));

  // A store that hart 1 committed before its WFI misses, sets its guard and takes the first
  // MSHR that ends, although hart 0 asks for every MSHR that ends
  share_mark();
  compete_loads(200);
  t0 = cyc;
  do_store(1, {spare(0, 54), 6'h08}, 8'hFF, 64'h5252_0000_5252_0001);
  compete = 1'b0;
  expect_true(guard_seen, "sleep: the store of the sleeping hart set no guard beside 16 MSHRs of hart 0");
  expect_true(fill_ends.size() >= 1 && st_dones.size() >= 1 && st_dones[0] <= fill_ends[0] + SHARE_SLACK,
              $sformatf("sleep: store of the sleeping hart done at cycle %0d, first fill end at %0d", st_dones.size() ?
                        st_dones[0] : 0, fill_ends.size() ? fill_ends[0] : 0));
  $display("%s: sleep: store of the sleeping hart done %0d cycles after the first fill end", NAME,
           (fill_ends.size() && st_dones.size()) ? longint'(st_dones[0]) - longint'(fill_ends[0]) : -1);
  share_rec = 1'b0;
  wait_quiet("share of a sleeping hart");

  // Hart 1 wakes while hart 0 holds all 16: its two store misses take the first two MSHRs that end
  mshr_peak = 0;
  hart0_loads(400, 18);
  tick(60);
  expect_true(mshr_peak == 16, $sformatf("wake: MSHRs of hart 0 peaked at %0d, expected 16", mshr_peak));
  compete_loads(500);
  sleep[NUM_HARTS-1] <= 1'b0;
  tick(1);
  share_mark();
  begin
    st_req_t st;
    st.hart = 1;
    st.mask = 8'hFF;
    st.addr = {spare(1, 54), 6'h10};
    st.data = 64'h5353_0000_5353_0001;
    dir_st_q.push_back(st);
    st.addr = {spare(2, 54), 6'h18};
    st.data = 64'h5353_0000_5353_0002;
    dir_st_q.push_back(st);
  end
  while (dir_st_q.size() != 0 || stores_out != 0) tick(1);
  compete = 1'b0;
  expect_true(fill_ends.size() >= 2 && st_dones.size() == 2 && st_dones[0] <= fill_ends[0] + SHARE_SLACK &&
              st_dones[1] <= fill_ends[1] + SHARE_SLACK,
              $sformatf("wake: stores of the woken hart done at cycles %0d and %0d, fill ends at %0d and %0d",
                        st_dones.size() > 0 ? st_dones[0] : 0, st_dones.size() > 1 ? st_dones[1] : 0,
                        fill_ends.size() > 0 ? fill_ends[0] : 0, fill_ends.size() > 1 ? fill_ends[1] : 0));
  $display("%s: wake: stores of the woken hart done %0d and %0d cycles after the first and second fill ends", NAME,
           (fill_ends.size() > 1 && st_dones.size() > 1) ? longint'(st_dones[0]) - longint'(fill_ends[0]) : -1,
           (fill_ends.size() > 1 && st_dones.size() > 1) ? longint'(st_dones[1]) - longint'(fill_ends[1]) : -1);
  share_rec = 1'b0;
  wait_quiet("share of a woken hart");

  // A walk of hart 1 that jc_dc holds while hart 1 sleeps keeps one MSHR for its PTE read, so
  // its read takes the first MSHR that ends and hart 0 holds at most 15 until the walk leaves
  sleep[NUM_HARTS-1] <= 1'b1;
  tick(2);
  mshr_peak = 0;
  hart0_loads(700, 18);
  tick(60);
  expect_true(mshr_peak == 16, $sformatf("walk: MSHRs of hart 0 peaked at %0d, expected 16", mshr_peak));
  compete_loads(800);
  share_mark();
  begin
    dir_walk_hart = 1'b1;
    dir_walk_q.push_back({spare(3, 54), 6'h20});
    while (dir_walk_q.size() != 0) tick(1);
    while (u_dut.u_mshr.held[4:0] == 5'd16) tick(1);
    held0_peak = 0;
    while (walk_out[0]) begin
      if (u_dut.u_mshr.walk_i[NUM_HARTS-1] && int'(u_dut.u_mshr.held[4:0]) > held0_peak)
        held0_peak = int'(u_dut.u_mshr.held[4:0]);
      tick(1);
    end
    dir_walk_hart = 1'b0;
  end
  compete = 1'b0;
  expect_true(held0_peak <= 15, $sformatf("walk: hart 0 held %0d MSHRs beside a walk of the sleeping hart",
                                           held0_peak));
  expect_true(fill_ends.size() >= 2 && cyc <= fill_ends[0] + SHARE_SLACK + 300 + 100,
              $sformatf("walk: PTE read of the sleeping hart done at cycle %0d, first fill end at %0d", cyc,
                        fill_ends.size() ? fill_ends[0] : 0));
  share_rec = 1'b0;
  sleep[NUM_HARTS-1] <= 1'b0;
  wait_quiet("walk of a sleeping hart");
endtask

// Next new line of the share edge cases, in sets 22 to 27
function automatic logic [33:0] ep_line();
  logic [33:0] l = spare(ep_k / 6, 22 + ep_k % 6);
  ep_k++;
  return l;
endfunction

// Run the edge plan to edge `last`
task automatic ep_run(int last);
  ep_alloc.delete();
  ep_last = last;
  ep_start = 1'b1;
  tick(1);
  while (ep_start || ep_on) tick(1);
endtask

task automatic ep_clear();
  ep_sleep.delete();
  ep_lds.delete();
  ep_st.delete();
endtask

// Loads of hart 0 to n new lines, one a cycle, each allocating an MSHR
task automatic ep_fill(int n);
  for (int i = 0; i < n; i++) begin
    ld_req_t r;
    r.hart = 0;
    r.size = 2'd3;
    r.addr = {ep_line(), 6'h00};
    dir_ld_q.push_back(r);
  end
  while (dir_ld_q.size() != 0) tick(1);
  tick(20);
endtask

// Allocations that the share leaves to n requests of hart 0 in one cycle, beside a hart 1 that
// holds no MSHR and has no store, locked read or walk waiting
function automatic int share_allows(int free_n, bit asleep1, int n);
  int got = 0;
  for (int r = 0; r < n; r++) if (free_n - got - 1 >= (asleep1 ? 0 : 2)) got++;
  return got;
endfunction

// Sleep of hart 1 in cycle c of the plan
function automatic bit ep_sleep_at(int c, bit start);
  bit v = start;
  for (int o = 0; o <= c; o++) if (ep_sleep.exists(o)) v = ep_sleep[o];
  return v;
endfunction

// Edge plan of the share edge cases: requests of hart 0 that reach the MSHRs in each cycle (a
// load driven at edge o looks them up in its DA cycle o + 1, the store in its MP1 cycle), and
// the allocations the specification gives for them, compared with mshr_alloc_o of the cycle
// after. Hart 1 holds no MSHR and its share takes its sleep of the cycle before.
int ep_st_mp1 = 0;
task automatic ep_check(string what, int free0, bit sleep0, int c_last);
  int free_n = free0;
  for (int c = 1; c <= c_last; c++) begin
    int n = ep_lds.exists(c - 1) ? ep_lds[c - 1] : 0;
    int got;
    int seen;
    foreach (ep_st[o]) if (o + ep_st_mp1 == c) n++;
    got = share_allows(free_n, ep_sleep_at(c - 1, sleep0), n);
    seen = ep_alloc.exists(c + 2) ? ep_alloc[c + 2] : -1;
    expect_true(seen == got, $sformatf("%s: cycle %0d of the plan (sleep_i %0b, before %0b), %0d requests of hart 0 with %0d free: %0d allocated, expected %0d",
                                       what, c, ep_sleep_at(c, sleep0), ep_sleep_at(c - 1, sleep0), n, free_n, seen, got));
    free_n -= got;
  end
endtask

// A store of the woken hart 1 while hart 0 offers a load of a new line in every cycle: it takes
// a free MSHR at once, or the first one that ends
task automatic ep_woken_store(string what);
  longint unsigned t0 = cyc;
  int free_n = 16 - int'(mshr_busy);
  compete_set = 28;
  compete_loads(compete_next);
  share_mark();
  do_store(1, {ep_line(), 6'h18}, 8'hFF, 64'h5F5F_0000_0000_0000 | 64'(ep_k));
  compete = 1'b0;
  if (free_n > 0)
    expect_true(cyc - t0 < 60, $sformatf("%s: store of the woken hart took %0d cycles beside %0d free MSHRs", what,
                                         cyc - t0, free_n));
  else
    expect_true(fill_ends.size() >= 1 && st_dones.size() >= 1 && st_dones[0] <= fill_ends[0] + SHARE_SLACK,
                $sformatf("%s: store of the woken hart done at cycle %0d, first fill end at %0d", what,
                          st_dones.size() ? st_dones[0] : 0, fill_ends.size() ? fill_ends[0] : 0));
  share_rec = 1'b0;
  wait_quiet(what);
endtask

// Edges of the share's one-cycle lag behind sleep_i: a sleep of one cycle, and wakes in the cycle
// in which hart 0 allocates, beside 13, 14 and 15 MSHRs of hart 0
task automatic share_edge_cases();
  int k_st;
  // Wakes: MSHRs of hart 0, requests in the cycle, wake edge against that cycle
  int w_held[7] = '{14, 15, 14, 15, 13, 13, 13};
  int w_req[7] = '{2, 2, 2, 2, 3, 3, 3};
  int w_off[7] = '{0, 0, -1, 1, 0, 1, -1};
  localparam int X = 12;

  compete_next = 0;
  set_latency(60, 60);

  // Calibration: a load driven at edge 2 is allocated in its DA cycle 3 and shows on
  // mshr_alloc_o in cycle 4; a store shows k_st edges after it is driven
  ep_lds[2] = 1;
  ep_run(12);
  for (int o = 0; o <= 12; o++)
    expect_true(ep_alloc[o] == ((o == 5) ? 1 : 0),
                $sformatf("share edges: load driven at edge 2, %0d allocations shown at edge %0d", ep_alloc[o], o));
  wait_quiet("share edges");
  ep_clear();
  ep_st[2] = 1'b1;
  ep_run(20);
  k_st = -1;
  for (int o = 0; o <= 20; o++) if (ep_alloc[o] != 0 && k_st < 0) k_st = o - 2;
  expect_true(k_st > 0, "share edges: the store of the calibration allocated no MSHR");
  ep_st_mp1 = k_st - 2;
  $display("%s: share edges: a drain driven at edge o looks up the MSHRs in cycle o + %0d", NAME, ep_st_mp1);
  wait_quiet("share edges");
  set_latency(300, 300);

  // A sleep of one cycle beside 14 MSHRs of hart 0: hart 0 loads two new lines in every cycle
  // around it, and takes the last two in the cycle after the sleep cycle only
  ep_clear();
  ep_fill(14);
  expect_true(mshr_busy == 14, $sformatf("one-cycle sleep: %0d MSHRs in use before the sleep, expected 14", mshr_busy));
  for (int o = X - 4; o <= X + 2; o++) ep_lds[o] = 2;
  ep_sleep[X] = 1'b1;
  ep_sleep[X + 1] = 1'b0;
  ep_run(X + 8);
  ep_check("one-cycle sleep", 2, 1'b0, X + 4);
  expect_true(mshr_busy == 16, $sformatf("one-cycle sleep: %0d MSHRs in use after the sleep, expected 16", mshr_busy));
  ep_woken_store("one-cycle sleep");

  // Wakes beside hart 0's allocations: the store is driven so that its MP1 cycle is X, with
  // the loads in their DA cycle X
  for (int w = 0; w < 7; w++) begin
    string what = $sformatf("wake beside %0d MSHRs of hart 0, %0d requests, wake edge %0d", w_held[w], w_req[w],
                            w_off[w]);
    sleep[NUM_HARTS-1] <= 1'b1;
    tick(4);
    ep_clear();
    ep_fill(w_held[w]);
    expect_true(mshr_busy == w_held[w], $sformatf("%s: %0d MSHRs in use before the wake", what, mshr_busy));
    ep_lds[X - 1] = 2;
    if (w_req[w] == 3) ep_st[X - ep_st_mp1] = 1'b1;
    ep_sleep[X + w_off[w]] = 1'b0;
    ep_run(X + 8);
    ep_check(what, 16 - w_held[w], 1'b1, X + 4);
    ep_woken_store(what);
  end
  set_latency(4, 40);
endtask

task automatic protocol_cases();
  logic [39:0] a;
  logic [33:0] l;
  int reads;

  // A second miss to a line merges into the first MSHR
  l = spare(0, 30);
  a = {l, 6'h00};
  set_latency(60, 60);
  begin
    ld_req_t r;
    r.hart = 0;
    r.size = 2'd3;
    r.addr = a;
    dir_ld_q.push_back(r);
    r.addr = {l, 6'h38};
    dir_ld_q.push_back(r);
  end
  wait_quiet("merge");
  expect_true(fill_reads.exists(longint'(l)) && fill_reads[longint'(l)] == 1,
              $sformatf("two misses of one line made %0d reads", fill_reads.exists(longint'(l)) ? fill_reads[longint'(l)] : 0));

  // In smt2 one hart alone takes at most 14 MSHRs while the other is awake, and a store of the
  // other hart that misses beside them takes one of the two left and completes without waiting
  // for a fill
  if (NUM_HARTS == 2) begin
    longint unsigned t0;
    set_latency(300, 300);
    mshr_peak = 0;
    for (int i = 0; i < 16; i++) begin
      ld_req_t r;
      r.hart = 0;
      r.size = 2'd3;
      r.addr = {spare(10 + i / 6, 31 + i % 6), 6'h00};
      dir_ld_q.push_back(r);
    end
    tick(60);
    expect_true(mshr_peak == 14, $sformatf("MSHRs of one hart peaked at %0d, expected 14", mshr_peak));
    t0 = cyc;
    do_store(1, {spare(0, 53), 6'h08}, 8'hFF, 64'h5151_0000_5151_0001);
    expect_true(cyc - t0 < 60, $sformatf("store miss of hart 1 took %0d cycles beside 14 reads of hart 0", cyc - t0));
    wait_quiet("MSHR share");
    expect_true(mshr_peak == 15, $sformatf("MSHRs in use peaked at %0d, expected 15", mshr_peak));
    share_sleep_cases();
  end

  // All 16 MSHRs busy, and a load that finds none free replays. In smt2 the last two are
  // loads of hart 1, as hart 0 leaves them for hart 1's share.
  set_latency(300, 300);
  mshr_peak = 0;
  for (int i = 0; i < 18; i++) begin
    ld_req_t r;
    r.hart = (NUM_HARTS == 2 && i >= 14) ? 1'b1 : 1'b0;
    r.size = 2'd3;
    r.addr = {spare(1 + i / 6, 31 + i % 6), 6'h00};
    dir_ld_q.push_back(r);
  end
  wait_quiet("MSHRs full");
  expect_true(mshr_peak == 16, $sformatf("MSHRs in use peaked at %0d, expected 16", mshr_peak));

  // All 8 write-back entries busy: evict dirty lines of one set while B responses are slow
  set_latency(4, 12);
  for (int i = 0; i < 8; i++) do_store(0, {spare(i, 45), 6'h08}, 8'hFF, 64'(i) * 64'h0101_0101);
  set_latency(400, 400);
  wb_peak = 0;
  for (int i = 8; i < 18; i++) begin
    ld_req_t r;
    r.hart = 0;
    r.size = 2'd3;
    r.addr = {spare(i, 45), 6'h00};
    dir_ld_q.push_back(r);
  end
  wait_quiet("write-back buffer full");
  expect_true(wb_peak == 8, $sformatf("write-backs waiting for B peaked at %0d, expected 8", wb_peak));
  set_latency(4, 40);

  // A failed fill of a committed store is dropped with an event
  begin
    int prior = ev_count[EV_BUS_ST_FILL];
    do_store(0, {err_pool[0], 6'h00}, 8'hFF, 64'h1);
    wait_quiet("failed store fill");
    expect_true(ev_count[EV_BUS_ST_FILL] > prior, "failed fill of a store gave no BUS_ST_FILL event");
  end

  // Dirty line back-invalidated: written back prior the response
  a = {spare(0, 46), 6'h10};
  do_store(0, a, 8'hFF, 64'hCAFE_F00D_0000_0001);
  do_bi(a[39:6]);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT && dv == 64'hCAFE_F00D_0000_0001,
              $sformatf("load after a back-invalidate of a dirty line: %0d 0x%016h", dst, dv));

  // LR then SC succeeds; a store of the other hart or a flush in between fails it
  a = {spare(1, 46), 6'h08};
  do_lock(0, LK_LR, a, 2'd3, 0, 0);
  do_lock(0, LK_SC, a, 2'd3, 0, 64'h55);
  expect_true(lk_last_resv, "SC right after LR found no reservation");
  if (NUM_HARTS == 2) begin
    do_lock(0, LK_LR, a, 2'd3, 0, 0);
    do_store(1, a, 8'h01, 64'h9);
    do_lock(0, LK_SC, a, 2'd3, 0, 64'h66);
    expect_true(!lk_last_resv, "SC after a store of the other hart kept its reservation");
  end
  do_lock(0, LK_LR, a, 2'd3, 0, 0);
  do_bi(a[39:6]);
  do_lock(0, LK_SC, a, 2'd3, 0, 64'h77);
  expect_true(!lk_last_resv, "SC after a back-invalidate of its line kept its reservation");

  // bi_response_races_read: a load of a line whose back-invalidate response the L2 holds
  l = spare(2, 46);
  a = {l, 6'h00};
  bi_rsp_hold_set(1'b1);
  dir_bi_q.push_back(l);
  tick(6);
  begin
    ld_req_t r;
    st_req_t s;
    r.hart = 0;
    r.addr = a;
    r.size = 2'd3;
    dir_ld_q.push_back(r);
    s.hart = 0;
    s.addr = a;
    s.mask = 8'hFF;
    s.data = 64'h0BAD_CAFE_0000_0002;
    dir_st_q.push_back(s);
  end
  tick(40);
  bi_rsp_hold_set(1'b0);
  wait_quiet("bi_response_races_read");
  do_bi(l);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT && dv == 64'h0BAD_CAFE_0000_0002,
              $sformatf("bi_response_races_read: %0d 0x%016h", dst, dv));

  // back_to_back_drain_same_word: both harts store different bytes of one word
  a = {spare(3, 46), 6'h20};
  do_load(0, a, 2'd3, dst, dv);
  for (int k = 0; k < 6; k++) begin
    st_req_t s;
    s.hart = 0;
    s.addr = a;
    s.mask = 8'(1 << k);
    s.data = 64'(k + 1) << (8 * k);
    dir_st_q.push_back(s);
    s.hart = NUM_HARTS == 2 ? 1'b1 : 1'b0;
    s.mask = 8'(1 << (k + 1));
    s.data = 64'(k + 16) << (8 * (k + 1));
    dir_st_q.push_back(s);
  end
  wait_quiet("back_to_back_drain_same_word");

  // drain_meets_eviction and load_meets_replacing_fill: a resident line of a set that fills keep replacing
  for (int off = 0; off < 8; off++) begin
    a = {spare(0, 47), 6'h08};
    do_load(0, a, 2'd3, dst, dv);
    set_latency(4 + off, 4 + off);
    for (int i = 1; i < 10; i++) begin
      ld_req_t r;
      r.hart = 0;
      r.size = 2'd3;
      r.addr = {spare(i + 10 * off, 47), 6'h00};
      dir_ld_q.push_back(r);
      r.addr = a;
      dir_ld_q.push_back(r);
    end
    for (int i = 0; i < 4; i++) begin
      st_req_t s;
      s.hart = NUM_HARTS == 2 ? 1'b1 : 1'b0;
      s.addr = a;
      s.mask = 8'(1 << i);
      s.data = {8{8'(off * 16 + i)}};
      dir_st_q.push_back(s);
    end
    wait_quiet("drain_meets_eviction");
  end
  set_latency(4, 40);

  // sc_meets_store_write: LR and SC increments of one hart race a store of the other
  a = {spare(1, 47), 6'h00};
  for (int off = 0; off < 8; off++) begin
    do_lock(0, LK_LR, a, 2'd3, 0, 0);
    if (NUM_HARTS == 2) begin
      st_req_t s;
      s.hart = 1;
      s.addr = a;
      s.mask = 8'h80;
      s.data = 64'(off) << 56;
      tick(off);
      dir_st_q.push_back(s);
    end
    do_lock(0, LK_SC, a, 2'd3, 0, lk_last_data + 1);
    wait_quiet("sc_meets_store_write");
  end

  // load_miss_in_fill_cycle: loads of a line whose back-invalidate is pending while its fill arrives
  for (int off = 0; off < 8; off++) begin
    l = spare(2 + off, 47);
    set_latency(10, 10);
    begin
      ld_req_t r;
      r.hart = 0;
      r.size = 2'd3;
      r.addr = {l, 6'h00};
      dir_ld_q.push_back(r);
      tick(2);
      dir_bi_q.push_back(l);
      tick(off);
      for (int i = 0; i < 4; i++) dir_ld_q.push_back(r);
    end
    wait_quiet("load_miss_in_fill_cycle");
  end
  set_latency(4, 40);

  // bi_meets_miss_during_bi: a load and a store miss on a line whose back-invalidate response is held
  l = spare(0, 50);
  a = {l, 6'h18};
  do_load(0, a, 2'd3, dst, dv);
  bi_rsp_hold_set(1'b1);
  ar_guard_line = l;
  ar_guard_on = 1'b1;
  dir_bi_q.push_back(l);
  tick(8);
  begin
    ld_req_t r;
    st_req_t s;
    r.hart = 0;
    r.addr = {l, 6'h08};
    r.size = 2'd3;
    dir_ld_q.push_back(r);
    s.hart = 0;
    s.addr = a;
    s.mask = 8'hFF;
    s.data = 64'h5EED_0000_0000_0003;
    dir_st_q.push_back(s);
  end
  tick(60);
  expect_true(dir_ld_q.size() == 0 && dir_st_q.size() == 0, "bi_meets_miss_during_bi: requests not taken");
  ar_guard_on = 1'b0;
  bi_rsp_hold_set(1'b0);
  wait_quiet("bi_meets_miss_during_bi");
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT && dv == 64'h5EED_0000_0000_0003,
              $sformatf("bi_meets_miss_during_bi: store not installed, load got %0d 0x%016h", dst, dv));

  // lr_meets_back_invalidate: an LR misses and a back-invalidate arrives while its read is on the
  // bus. The MSHR holds a locked access, so its fill installs, the LR completes after that one
  // read and reserves the line, and an SC right after it succeeds, because the lookup waits for
  // the protection of the line.
  l = spare(1, 50);
  a = {l, 6'h20};
  set_latency(30, 30);
  begin
    lk_req_t k;
    int prior = n_lk_done;
    int reads0 = reads_of(l);
    k.hart = 0;
    k.kind = LK_LR;
    k.addr = a;
    k.size = 2'd3;
    dir_lk_q.push_back(k);
    tick(12);
    dir_bi_q.push_back(l);
    while (n_lk_done == prior) tick(1);
    expect_true(reads_of(l) == reads0 + 1,
                $sformatf("lr_meets_back_invalidate: LR done after %0d reads of its line, expected 1", reads_of(l) - reads0));
    expect_true(bi_out != 0, "lr_meets_back_invalidate: the back-invalidate completed before the LR");
  end
  do_lock(0, LK_SC, a, 2'd3, 0, 64'h4C52);
  expect_true(lk_last_resv, "lr_meets_back_invalidate: SC right after the LR found no reservation");
  wait_quiet("lr_meets_back_invalidate");
  expect_refetch("lr_meets_back_invalidate", a, reads_of(l), 1'b1, 64'h4C52);
  set_latency(4, 40);

  // bi_meets_filled_line: a back-invalidate lands while the fill of its line serves its loads or
  // installs, swept over the cycles after the last beat, with the fill response held or not. The
  // scoreboard wants a line event for every load that took the line's data unmarked.
  for (int off = 0; off < 16; off++) begin
    ld_req_t r;
    l = spare(off, 59);
    set_latency(20, 20);
    fl_hold = off[0];
    for (int i = 0; i < 4; i++) begin
      r.hart = 0;
      r.size = 2'd3;
      r.addr = {l, 6'(8 * i)};
      dir_ld_q.push_back(r);
    end
    while (!last_fill_t.exists(longint'(l))) tick(1);
    tick(off / 2);
    dir_bi_q.push_back(l);
    while (dir_bi_q.size() != 0 || bi_out != 0) tick(1);
    fl_hold = 1'b0;
    wait_quiet("bi_meets_filled_line");
    reads = reads_of(l);
    expect_refetch("bi_meets_filled_line", {l, 6'h00}, reads, 1'b0, 64'h0);
  end
  set_latency(4, 40);

  // bi_meets_retried_install: a back-invalidate lands while the install of its line retries on a
  // tag error in its set. The line is not installed, and its loads get a line event.
  for (int off = 0; off < 8; off++) begin
    ld_req_t r;
    l = spare(off, 60);
    arm_inj(2, 1'b0, 3, 0);
    set_latency(40, 40);
    r.hart = 0;
    r.size = 2'd3;
    r.addr = {l, 6'h10};
    dir_ld_q.push_back(r);
    tick(4);
    // Another line of the set installs with a flipped tag bit before the fill arrives
    set_latency(6, 6);
    r.addr = {spare(20 + off, 60), 6'h00};
    dir_ld_q.push_back(r);
    while (!last_fill_t.exists(longint'(l))) tick(1);
    tick(off / 2);
    dir_bi_q.push_back(l);
    wait_quiet("bi_meets_retried_install");
    reads = reads_of(l);
    expect_refetch("bi_meets_retried_install", {l, 6'h10}, reads, 1'b0, 64'h0);
  end
  set_latency(4, 40);

  // fence_i_waits_wb_handover: FENCE.I waits until jc_biu has taken every write-back, not for B
  for (int i = 0; i < 4; i++) install({spare(i, 51), 6'h00}, 64'(i + 1) * 64'h1111);
  set_latency(300, 300);
  // The hold changes between edges, because it gates a ready that the unit samples
  @(negedge clk) wb_hold = 1'b1;
  begin
    int prior = n_clean_done;
    clean_hold = 1'b1;
    tick(80);
    expect_true(n_clean_done == prior, "fence_i_waits_wb_handover: clean done while write-backs were held");
    @(negedge clk) wb_hold = 1'b0;
    while (n_clean_done == prior) tick(1);
    expect_true(wb_out > 0, "fence_i_waits_wb_handover: clean waited for the B responses");
  end
  wait_quiet("fence_i_waits_wb_handover");
  set_latency(4, 40);

  // bi_meets_dirty_eviction: a back-invalidate and an eviction of one dirty line compete for the last entry
  for (int off = 0; off < 4; off++) begin
    logic [33:0] victim = spare(9, 52 + off);
    int wbs;
    set_latency(4, 12);
    install({victim, 6'h00}, 64'hD1E7 + 64'(off));
    for (int i = 0; i < 7; i++) install({spare(i, 56), 6'h00}, 64'(i));
    set_latency(250, 250);
    // Seven evictions of dirty lines fill the write-back buffer but one entry
    for (int i = 0; i < 7; i++) begin
      ld_req_t r;
      r.hart = 0;
      r.size = 2'd3;
      r.addr = {spare(i + 7, 56), 6'h00};
      dir_ld_q.push_back(r);
      r.addr = {spare(i + 14, 56), 6'h00};
      dir_ld_q.push_back(r);
    end
    tick(20 + 4 * off);
    wbs = wb_of_line.exists(longint'(victim)) ? wb_of_line[longint'(victim)] : 0;
    dir_bi_q.push_back(victim);
    for (int i = 0; i < 8; i++) begin
      ld_req_t r;
      r.hart = 0;
      r.size = 2'd3;
      r.addr = {spare(i + 10, 52 + off), 6'h00};
      dir_ld_q.push_back(r);
    end
    wait_quiet("bi_meets_dirty_eviction");
    expect_true(wb_of_line[longint'(victim)] == wbs + 1,
                $sformatf("bi_meets_dirty_eviction: %0d write-backs of the line, expected 1", wb_of_line[longint'(victim)] - wbs));
  end
  set_latency(4, 40);

  // bi_meets_load_in_da: loads of a line in the pipe while its back-invalidate lands
  for (int off = 0; off < 6; off++) begin
    l = spare(0, 57);
    a = {l, 6'h30};
    do_load(0, a, 2'd3, dst, dv);
    for (int i = 0; i < 12; i++) begin
      ld_req_t r;
      r.hart = 0;
      r.size = 2'd3;
      r.addr = a;
      dir_ld_q.push_back(r);
    end
    tick(off);
    dir_bi_q.push_back(l);
    wait_quiet("bi_meets_load_in_da");
  end

  // A back-invalidate of a line held by an AMO waits for its write
  for (int off = 0; off < 6; off++) begin
    lk_req_t k;
    l = spare(1, 57);
    a = {l, 6'h08};
    do_load(0, a, 2'd3, dst, dv);
    k.hart = 0;
    k.kind = LK_AMO;
    k.addr = a;
    k.size = 2'd3;
    k.op = AMO_ADD;
    k.src = 64'd1;
    dir_lk_q.push_back(k);
    tick(off);
    dir_bi_q.push_back(l);
    wait_quiet("back-invalidate of a locked line");
  end

  // A back-invalidate of a line whose write-back waits for its B response
  set_latency(200, 200);
  l = spare(2, 57);
  install({l, 6'h00}, 64'hB0B0);
  for (int i = 3; i < 12; i++) begin
    ld_req_t r;
    r.hart = 0;
    r.size = 2'd3;
    r.addr = {spare(i, 57), 6'h00};
    dir_ld_q.push_back(r);
  end
  tick(60);
  dir_bi_q.push_back(l);
  wait_quiet("back-invalidate of a line in the write-back buffer");
  set_latency(4, 40);

  // The locked path refuses a hart in runahead
  if (NUM_HARTS == 2) begin
    int prior = n_lk_done;
    force_ra(1'b1, 1'b1);
    begin
      lk_req_t k;
      k.hart = 1;
      k.kind = LK_LR;
      k.addr = {spare(3, 47), 6'h00};
      k.size = 2'd3;
      dir_lk_q.push_back(k);
    end
    tick(40);
    expect_true(n_lk_done == prior, "a locked access of a hart in runahead was accepted");
    force_ra(1'b1, 1'b0);
    while (n_lk_done == prior) tick(1);
  end
  wait_quiet("locked path and runahead");
endtask

// Count of line reads or write-backs of a line so far
function automatic int reads_of(logic [33:0] l);
  return fill_reads.exists(longint'(l)) ? fill_reads[longint'(l)] : 0;
endfunction

function automatic int wbs_of(logic [33:0] l);
  return wb_of_line.exists(longint'(l)) ? wb_of_line[longint'(l)] : 0;
endfunction

// Load a line after its back-invalidate: it must miss and return the value
task automatic expect_refetch(string what, logic [39:0] a, int reads0, bit check_value, logic [63:0] v);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(!from_cache && reads_of(a[39:6]) > reads0,
              $sformatf("%s: the load after the back-invalidate hit the cache (%0d reads of the line)", what,
                        reads_of(a[39:6]) - reads0));
  if (check_value)
    expect_true(dst == ST_HIT && dv == v, $sformatf("%s: load after the back-invalidate got %0d 0x%016h", what, dst, dv));
endtask

// Back-invalidate of one line in each state it can hold
task automatic bi_line_states();
  logic [33:0] l;
  logic [39:0] a;
  int reads0;
  int wbs0;
  set_latency(4, 40);

  // Invalid, with no miss: answered without a read or write-back
  l = spare(0, 58);
  reads0 = reads_of(l);
  wbs0 = wbs_of(l);
  do_bi(l);
  expect_true(reads_of(l) == reads0 && wbs_of(l) == wbs0, "bi_invalid_line: back-invalidate of an absent line made bus traffic");

  // Clean: invalidated without a write-back
  l = spare(1, 58);
  a = {l, 6'h28};
  do_load(0, a, 2'd3, dst, dv);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(from_cache, "bi_clean_line: the line was not installed by its first load");
  wbs0 = wbs_of(l);
  reads0 = reads_of(l);
  do_bi(l);
  expect_true(wbs_of(l) == wbs0, "bi_clean_line: a clean line was written back");
  expect_refetch("bi_clean_line", a, reads0, 1'b0, 64'h0);

  // Dirty: one write-back before the response
  l = spare(2, 58);
  a = {l, 6'h10};
  install(a, 64'hD1D1_0000_0000_0058);
  wbs0 = wbs_of(l);
  reads0 = reads_of(l);
  do_bi(l);
  expect_true(wbs_of(l) == wbs0 + 1, $sformatf("bi_dirty_line: %0d write-backs of the line, expected 1", wbs_of(l) - wbs0));
  expect_refetch("bi_dirty_line", a, reads0, 1'b1, 64'hD1D1_0000_0000_0058);

  // Dirty, then cleaned by FENCE.I: clean again, so no second write-back
  l = spare(3, 58);
  a = {l, 6'h30};
  install(a, 64'hC1EA_0000_0000_0058);
  wbs0 = wbs_of(l);
  do_clean();
  wait_quiet("bi_cleaned_line");
  expect_true(wbs_of(l) == wbs0 + 1, "bi_cleaned_line: the clean did not write the line back");
  wbs0 = wbs_of(l);
  reads0 = reads_of(l);
  do_bi(l);
  expect_true(wbs_of(l) == wbs0, "bi_cleaned_line: a line left clean by FENCE.I was written back again");
  expect_refetch("bi_cleaned_line", a, reads0, 1'b1, 64'hC1EA_0000_0000_0058);

  // Demand miss in flight: the fill serves the load and is not installed
  l = spare(4, 58);
  a = {l, 6'h00};
  set_latency(60, 60);
  reads0 = reads_of(l);
  begin
    ld_req_t r;
    r.hart = 0;
    r.addr = a;
    r.size = 2'd3;
    r.id = 0;
    dir_ld_q.push_back(r);
  end
  tick(12);
  dir_bi_q.push_back(l);
  wait_quiet("bi_demand_miss");
  expect_true(reads_of(l) == reads0 + 1, "bi_demand_miss: the miss made no read before the back-invalidate");
  set_latency(4, 40);
  expect_refetch("bi_demand_miss", a, reads0 + 1, 1'b0, 64'h0);

  // Runahead prefetch in flight: its fill is dropped
  l = spare(5, 58);
  a = {l, 6'h08};
  set_latency(60, 60);
  reads0 = reads_of(l);
  force_ra(1'b0, 1'b1);
  begin
    ld_req_t r;
    r.hart = 0;
    r.addr = a;
    r.size = 2'd3;
    r.id = 0;
    dir_ld_q.push_back(r);
  end
  tick(12);
  dir_bi_q.push_back(l);
  while (dir_bi_q.size() != 0 || bi_out != 0) tick(1);
  force_ra(1'b0, 1'b0);
  wait_quiet("bi_prefetch");
  expect_true(reads_of(l) == reads0 + 1, "bi_prefetch: the runahead miss made no prefetch read");
  set_latency(4, 40);
  expect_refetch("bi_prefetch", a, reads0 + 1, 1'b0, 64'h0);
  wait_quiet("back-invalidate line states");
endtask

task automatic bi_rsp_hold_set(bit v);
  bi_rsp_hold = v;
endtask

// Flush of one hart outside runahead, which ends its error marks
task automatic do_flush(bit hart);
  dir_flush_hart = hart;
  dir_flush = 1'b1;
  while (dir_flush) tick(1);
  tick(2);
endtask

// Error marks of a failed demand fill, with the unit otherwise idle. A load that the entry
// detaches in LW and a load that joins the MSHR in the cycle of the failed last beat end
// without a fill response of their own before the hart's later loads look the line up.
task automatic err_mark_cases();
  bit h = NUM_HARTS == 2 ? 1'b1 : 1'b0;
  logic [39:0] a = {err_pool[2], 6'h18};
  int d;
  int n_late = 0;
  longint unsigned t0;
  set_latency(60, 60);
  do_flush(0);
  do_flush(h);

  // Detached in LW: the load ends INV, and the hart's loads after the exit take ERR
  enter_lw_hart = h;
  enter_lw = 1'b1;
  load_once(h, a, 2'd3, dst, dv);
  expect_true(dst == ST_INV, $sformatf("err_mark detached: load detached in LW ended with status %0d", dst));
  wait_quiet("err_mark detached");
  load_once(h, a, 2'd3, dst, dv);
  expect_true(dst == ST_ERR, $sformatf("err_mark detached: load after the exit ended with status %0d", dst));

  // A flush outside runahead ends the mark, so the next load reads the line again
  do_flush(h);
  load_once(h, a, 2'd3, dst, dv);
  expect_true(dst == ST_FAULT, $sformatf("err_mark flushed: load after the flush ended with status %0d", dst));
  wait_quiet("err_mark flushed");
  do_flush(h);
  wait_quiet("err_mark flushed");

  // Time from a directed load to the last beat of its failed fill
  t0 = cyc;
  load_once(0, a, 2'd3, dst, dv);
  d = int'(last_fill_t[longint'(a[39:6])] - t0);
  wait_quiet("err_mark timing");

  // Joined at the last beat: hart 0 misses, then eight loads of hart h follow from a range of
  // offsets around the last beat; each round starts with a flush of both harts
  for (int o = d - 8; o <= d + 12; o++) begin
    ld_req_t r;
    do_flush(0);
    do_flush(h);
    r.hart = 0;
    r.addr = a;
    r.size = 2'd3;
    r.id = 0;
    dir_ld_q.push_back(r);
    tick(o);
    for (int i = 0; i < 8; i++) begin
      r.hart = h;
      r.addr = {a[39:6], 6'(8 * i)};
      r.id = dir_next++;
      dir_ld_q.push_back(r);
    end
    for (int i = 0; i < 8; i++) begin
      int q;
      while (!dir_lq.exists(dir_next - 8 + i)) tick(1);
      q = dir_lq[dir_next - 8 + i];
      dir_lq.delete(dir_next - 8 + i);
      while (!lq_final[q]) tick(1);
      if (lq_status[q] == ST_ERR) n_late++;
    end
    wait_quiet("err_mark last beat");
  end
  expect_true(n_late > 0, "err_mark last beat: no load of the hart took ERR from the mark of a load that joined late");
  do_flush(0);
  do_flush(h);
  set_latency(4, 40);
  wait_quiet("err_mark");
endtask

// Runahead of one hart driven by the script: entry pulse, then exit with a flush
task automatic force_ra(bit h, bit on);
  if (on) begin
    ra_on[h] = 1'b1;
    ra_until[h] = 64'hFFFF_FFFF_FFFF_FFFF;
  end else ra_until[h] = 0;
endtask

// -------------------------------------------------------------------------------------------
// Script

localparam int RAND_CYCLES = 9000;

initial begin
  logic [39:0] a;
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  lk_req_hart = 1'b0;
  for (int q = 0; q < 32; q++) begin
    lq_free_at[q] = 0;
    lq_final[q] = 1'b0;
  end
  last_lr[0] = '0;
  last_lr[1] = '0;
  build_pools();
  rst_n = 1'b0;
  repeat (6) @(posedge clk);
  rst_n = 1'b1;
  tick(8);
  $display("%s: reset released, %0d pool lines", NAME, pool.size());

  // Store then load one word
  a = {pool[0], 6'h08};
  do_store(0, a, 8'hFF, 64'h0123_4567_89AB_CDEF);
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT && dv == 64'h0123_4567_89AB_CDEF, $sformatf("smoke load got %0d 0x%016h", dst, dv));
  report("smoke");

  // Random traffic
  rand_on = 1'b1;
  tick(RAND_CYCLES);
  rand_on = 1'b0;
  wait_quiet("random traffic");
  report("random traffic");
  do_clean();
  report("clean");

  error_cases();
  wait_quiet("error cases");
  report("error cases");
  protocol_cases();
  report("protocol cases");
  bi_line_states();
  report("back-invalidate line states");
  progress_cases();
  report("progress under back-invalidates");

  // Second random phase: prefetch cap 3, more back-invalidates, kills and cleans, and a reset
  apb_write(12'h010, 32'h0000_0302);
  p_bi = 3;
  p_kill = 10;
  p_clean = 1;
  p_ra = 2;
  rand_on = 1'b1;
  tick(RAND_CYCLES / 2);
  rst_n = 1'b0;
  rand_on = 1'b0;
  tick(3);

  // A load and a store in the first cycle after reset
  a = {pool[1], 6'h20};
  begin
    ld_req_t r;
    st_req_t s;
    r.hart = 0;
    r.addr = a;
    r.size = 2'd3;
    r.id = 0;
    dir_ld_q.push_back(r);
    s.hart = 0;
    s.addr = a;
    s.mask = 8'hFF;
    s.data = 64'hFACE_0000_FACE_0001;
    dir_st_q.push_back(s);
  end
  first_req_armed = 1'b1;
  rst_n = 1'b1;
  while (dir_st_q.size() != 0 || stores_out != 0) tick(1);
  expect_true(first_cycle_ok, "the requests of the first cycle after reset were not presented in that cycle");
  do_load(0, a, 2'd3, dst, dv);
  expect_true(dst == ST_HIT && dv == 64'hFACE_0000_FACE_0001, $sformatf("load after reset got %0d 0x%016h", dst, dv));
  report("reset");
  apb_write(12'h010, 32'h0000_0302);
  rand_on = 1'b1;
  tick(RAND_CYCLES / 2);
  rand_on = 1'b0;
  wait_quiet("second random phase");
  err_mark_cases();
  report("error marks");
  if (NUM_HARTS == 2) begin
    share_edge_cases();
    report("share edges");
  end
  do_clean();
  wait_quiet("end");
  report("end");
  done_r = 1'b1;
end
