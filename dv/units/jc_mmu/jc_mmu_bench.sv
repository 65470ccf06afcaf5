// Translation unit bench: the unit, an ITLB, the PTE port and the reference model

module jc_mmu_bench #(
    parameter int NUM_HARTS = 2,
    parameter longint unsigned SEED = 1,
    parameter string NAME = "tb_jc_mmu",
    parameter int EPOCHS = 36
) (
    input logic clk,
    output logic done_o,
    output int unsigned checks_o,
    output int unsigned errors_o
);
  import jc_mmu_tb_pkg::*;

  localparam int NH = NUM_HARTS;
  localparam int DST_OK = 0;
  localparam int DST_FAULT = 1;
  localparam int DST_WAIT = 2;
  localparam int DST_REPLAY = 3;
  localparam int ANS_RETRY = 0;
  localparam int ANS_FAULT = 1;
  localparam int ANS_INV = 2;
  localparam int ARRAY_ITLB = 4;
  localparam int ARRAY_DTLB = 5;
  localparam int ARRAY_L2TLB = 6;

  // Ports of the unit
  logic rst_n;
  logic brk_valid;
  logic brk_mispredict;
  logic [3:0] brk_tag;
  logic flush_valid;
  logic flush_hart;
  logic [NH*2-1:0] csr_priv;
  logic [NH-1:0] csr_mprv;
  logic [NH*2-1:0] csr_mpp;
  logic [NH-1:0] csr_sum;
  logic [NH-1:0] csr_mxr;
  logic [NH-1:0] csr_sv39;
  logic [NH*16-1:0] csr_asid;
  logic [NH*44-1:0] csr_ppn;
  logic [NH-1:0] ra_active;
  logic sf_valid;
  logic sf_hart;
  logic sf_addr_valid;
  logic [26:0] sf_vpn;
  logic sf_asid_valid;
  logic [15:0] sf_asid;
  logic pmp_wr_valid;
  logic pmp_wr_hart;
  logic [11:0] pmp_wr_addr;
  logic [63:0] pmp_wr_data;
  logic pmp_rd_hart;
  logic [11:0] pmp_rd_addr;
  logic [63:0] pmp_rd_data;
  logic [1:0] d_valid;
  logic [1:0] d_hart;
  logic [57:0] d_vpage;
  logic [81:0] d_addr;
  logic [3:0] d_size;
  logic [1:0] d_store;
  logic [13:0] d_rob;
  logic [31:0] d_mask;
  logic [3:0] d_status;
  logic [11:0] d_cause;
  logic [79:0] d_paddr;
  logic [1:0] d_io;
  logic [1:0] d_cross;
  logic dans_valid;
  logic dans_hart;
  logic [6:0] dans_rob;
  logic [1:0] dans_kind;
  logic [5:0] dans_cause;
  logic [33:0] dans_line;
  logic itw_req_valid;
  logic itw_req_ready;
  logic itw_req_hart;
  logic [26:0] itw_req_vpn;
  logic [NH-1:0] itw_cancel;
  logic itw_rsp_valid;
  logic itw_rsp_hart;
  logic itw_rsp_fault;
  logic [5:0] itw_rsp_cause;
  logic [33:0] itw_rsp_line;
  logic itlb_fill_valid;
  logic [81:0] itlb_fill_entry;
  logic fe_pmp_hart;
  logic [35:0] fe_pmp_block;
  logic [3:0] fe_pmp_ok;
  logic ptw_req_valid;
  logic ptw_req_ready;
  logic ptw_req_id;
  logic ptw_req_hart;
  logic [39:0] ptw_req_paddr;
  logic ptw_req_nomiss;
  logic ptw_req_ra;
  logic ptw_rsp_valid;
  logic ptw_rsp_id;
  logic [63:0] ptw_rsp_data;
  logic ptw_rsp_err;
  logic ptw_rsp_miss;
  logic ptw_rsp_poison;
  logic err_valid;
  logic [3:0] err_code;
  logic [2:0] err_array;
  logic err_hart;
  logic [39:0] err_addr;
  logic inj_arm;
  logic inj_double;
  logic [2:0] inj_target;
  logic [7:0] inj_bit0;
  logic [7:0] inj_bit1;
  logic inj_done;

  // ITLB of the front end, the same module with one port
  logic it_lk_valid;
  logic it_lk_hart;
  logic [28:0] it_lk_vpage;
  logic it_rs_valid;
  logic it_rs_hit;
  logic it_rs_miss;
  logic it_rs_pfault;
  logic it_rs_afault;
  logic [27:0] it_rs_ppn;
  logic it_rs_perr;
  logic it_inj_done;
  logic [4:0] it_fill_idx;

  jc_mmu #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .brk_valid_i        (brk_valid),
      .brk_mispredict_i   (brk_mispredict),
      .brk_tag_i          (brk_tag),
      .flush_valid_i      (flush_valid),
      .flush_hart_i       (flush_hart),
      .csr_priv_i         (csr_priv),
      .csr_mprv_i         (csr_mprv),
      .csr_mpp_i          (csr_mpp),
      .csr_sum_i          (csr_sum),
      .csr_mxr_i          (csr_mxr),
      .csr_satp_sv39_i    (csr_sv39),
      .csr_satp_asid_i    (csr_asid),
      .csr_satp_ppn_i     (csr_ppn),
      .ra_active_i        (ra_active),
      .sfence_valid_i     (sf_valid),
      .sfence_hart_i      (sf_hart),
      .sfence_addr_valid_i(sf_addr_valid),
      .sfence_vpn_i       (sf_vpn),
      .sfence_asid_valid_i(sf_asid_valid),
      .sfence_asid_i      (sf_asid),
      .pmp_wr_valid_i     (pmp_wr_valid),
      .pmp_wr_hart_i      (pmp_wr_hart),
      .pmp_wr_addr_i      (pmp_wr_addr),
      .pmp_wr_data_i      (pmp_wr_data),
      .pmp_rd_hart_i      (pmp_rd_hart),
      .pmp_rd_addr_i      (pmp_rd_addr),
      .pmp_rd_data_o      (pmp_rd_data),
      .dtlb_valid_i       (d_valid),
      .dtlb_hart_i        (d_hart),
      .dtlb_vpage_i       (d_vpage),
      .dtlb_addr_i        (d_addr),
      .dtlb_size_i        (d_size),
      .dtlb_store_i       (d_store),
      .dtlb_rob_id_i      (d_rob),
      .dtlb_br_mask_i     (d_mask),
      .dtlb_status_o      (d_status),
      .dtlb_cause_o       (d_cause),
      .dtlb_paddr_o       (d_paddr),
      .dtlb_io_o          (d_io),
      .dtlb_cross_o       (d_cross),
      .dans_valid_o       (dans_valid),
      .dans_hart_o        (dans_hart),
      .dans_rob_id_o      (dans_rob),
      .dans_kind_o        (dans_kind),
      .dans_cause_o       (dans_cause),
      .dans_line_o        (dans_line),
      .itw_req_valid_i    (itw_req_valid),
      .itw_req_ready_o    (itw_req_ready),
      .itw_req_hart_i     (itw_req_hart),
      .itw_req_vpn_i      (itw_req_vpn),
      .itw_cancel_i       (itw_cancel),
      .itw_rsp_valid_o    (itw_rsp_valid),
      .itw_rsp_hart_o     (itw_rsp_hart),
      .itw_rsp_fault_o    (itw_rsp_fault),
      .itw_rsp_cause_o    (itw_rsp_cause),
      .itw_rsp_line_o     (itw_rsp_line),
      .itlb_fill_valid_o  (itlb_fill_valid),
      .itlb_fill_entry_o  (itlb_fill_entry),
      .fe_pmp_hart_i      (fe_pmp_hart),
      .fe_pmp_block_i     (fe_pmp_block),
      .fe_pmp_ok_o        (fe_pmp_ok),
      .ptw_req_valid_o    (ptw_req_valid),
      .ptw_req_ready_i    (ptw_req_ready),
      .ptw_req_id_o       (ptw_req_id),
      .ptw_req_hart_o     (ptw_req_hart),
      .ptw_req_paddr_o    (ptw_req_paddr),
      .ptw_req_nomiss_o   (ptw_req_nomiss),
      .ptw_req_ra_o       (ptw_req_ra),
      .ptw_rsp_valid_i    (ptw_rsp_valid),
      .ptw_rsp_id_i       (ptw_rsp_id),
      .ptw_rsp_data_i     (ptw_rsp_data),
      .ptw_rsp_err_i      (ptw_rsp_err),
      .ptw_rsp_miss_i     (ptw_rsp_miss),
      .ptw_rsp_poison_i   (ptw_rsp_poison),
      .err_evt_valid_o    (err_valid),
      .err_evt_code_o     (err_code),
      .err_evt_array_o    (err_array),
      .err_evt_hart_o     (err_hart),
      .err_evt_addr_o     (err_addr),
      .inj_arm_i          (inj_arm),
      .inj_double_i       (inj_double),
      .inj_target_i       (inj_target),
      .inj_bit0_i         (inj_bit0),
      .inj_bit1_i         (inj_bit1),
      .inj_done_o         (inj_done)
  );

  jc_mmu_tlb #(
      .NUM_HARTS(NUM_HARTS),
      .PORTS    (1),
      .ENTRIES  (32)
  ) u_itlb (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .csr_priv_i     (csr_priv),
      .csr_sum_i      (csr_sum),
      .csr_mxr_i      (csr_mxr),
      .csr_sv39_i     (csr_sv39),
      .csr_asid_i     (csr_asid),
      .lk_valid_i     (it_lk_valid),
      .lk_hart_i      (it_lk_hart),
      .lk_vpage_i     (it_lk_vpage),
      .lk_acc_i       (2'd0),
      .rs_valid_o     (it_rs_valid),
      .rs_hit_o       (it_rs_hit),
      .rs_miss_o      (it_rs_miss),
      .rs_pfault_o    (it_rs_pfault),
      .rs_afault_o    (it_rs_afault),
      .rs_ppn_o       (it_rs_ppn),
      .rs_perr_o      (it_rs_perr),
      .perr_hold_i    (1'b0),
      .fill_valid_i   (itlb_fill_valid),
      .fill_entry_i   (itlb_fill_entry),
      .fill_idx_o     (it_fill_idx),
      .pin_i          (32'd0),
      .sf_valid_i     (sf_valid),
      .sf_hart_i      (sf_hart),
      .sf_addr_valid_i(sf_addr_valid),
      .sf_vpn_i       (sf_vpn),
      .sf_asid_valid_i(sf_asid_valid),
      .sf_asid_i      (sf_asid),
      .inj_arm_i      (inj_arm && inj_target == ARRAY_ITLB),
      .inj_double_i   (inj_double),
      .inj_bit0_i     (inj_bit0),
      .inj_bit1_i     (inj_bit1),
      .inj_done_o     (it_inj_done)
  );

  // Models and bench state
  rng_t rng;
  mem_model mem;
  pmp_model pmp;
  pt_builder pt;
  ctx_t ctx[2];
  int cur_as[2];
  bit [33:0] data_fault_line[2];
  bit [33:0] fetch_fault_line[2];
  bit [15:0] asids[4];
  int gvpn2[2];
  bit ra[2];
  bit frozen[2];
  int unsigned checks;
  int unsigned errors;
  longint unsigned cyc;

  // Knobs of the random traffic
  bit gen_on;
  bit fetch_on;
  bit kills_on;
  int max_ops;
  int replay_max;
  int p_flush;
  int p_brk;
  int p_cross;
  int p_ready;

  function automatic void fail(string msg);
    errors++;
    $display("%s: ERROR at cycle %0d: %s", NAME, cyc, msg);
  endfunction

  function automatic void pass(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Data requests as the load/store unit would hold them
  localparam int S_READY = 0;
  localparam int S_EX = 1;
  localparam int S_WAIT = 2;

  typedef struct {
    int id;
    int hart;
    bit [6:0] rob;
    bit [15:0] mask;
    bit [40:0] va;
    bit [28:0] base;
    int size;
    bit store;
    int st;
    longint unsigned since;
    int retries;
    int delay;
    bit directed;
    int flips_born;
  } dop_t;

  typedef struct {
    int first;
    int last;
    int ans;
    int cause;
    longint unsigned pa;
    longint unsigned first_cyc;
    longint unsigned born;
    longint unsigned ended;
    int retries;
  } dres_t;

  dop_t dops[$];
  dres_t dres[int];
  int next_id;
  bit rob_busy[128];
  bit [15:0] tags;
  int ex_id[2];
  int tg_id[2];
  bit corrupt_page[bit [27:0]];

  // Fetch requests, one per hart as the front end holds them
  localparam int F_IDLE = 0;
  localparam int F_LOOK = 1;
  localparam int F_RES = 2;
  localparam int F_REQ = 3;
  localparam int F_WAIT = 4;
  localparam int F_PMP = 5;

  typedef struct {
    int st;
    bit [40:0] va;
    int retries;
    longint unsigned since;
    bit directed;
    int result;
    bit perr_seen;
    int flips_born;
    int cause;
    int delay;
  } fop_t;

  fop_t fops[2];
  bit fetch_hold[2];
  int it_res_hart;
  int it_ex_hart;
  int pmp_hart_now;
  int itw_owner;

  // PTE port model
  typedef struct {
    bit busy;
    longint unsigned due;
    bit [63:0] data;
    bit err;
    bit miss;
    bit poison;
    bit nomiss;
    bit [39:0] addr;
    int hart;
  } ptw_t;

  ptw_t ptw_out[2];
  int unsigned ptw_reads;
  int unsigned ptw_reads_nomiss;
  int unsigned ptw_miss_answers;
  int unsigned ptw_since_last;
  bit ptw_held;
  longint unsigned ptw_last[2];

  // Error events and injections seen
  typedef struct {
    int array;
    int hart;
    bit [39:0] addr;
  } evt_t;

  evt_t evts[$];
  int unsigned inj_dones;
  bit inj_clear;
  int unsigned ans_inv;
  int unsigned ans_fault;
  int unsigned ans_retry;
  int unsigned tg_ok;
  int unsigned tg_fault;
  int unsigned tg_wait;
  int unsigned kills_waiting;
  int worst_retries;
  int unsigned fetch_retry_n;

  // Pending actions for the next cycle
  int act_flush;
  bit act_sf;
  bit act_sf_addr;
  bit act_sf_asid_v;
  bit [26:0] act_sf_vpn;
  bit [15:0] act_sf_asid;
  int act_sf_hart;
  bit act_pmp;
  int act_pmp_hart;
  int act_pmp_csr;
  bit [63:0] act_pmp_data;
  int act_brk_tag;
  int act_rd_hart;
  int act_rd_csr;
  int rd_csr_now;
  int rd_hart_now;
  bit act_brk_mis;

  function automatic int find_op(int id);
    foreach (dops[i]) if (dops[i].id == id) return i;
    return -1;
  endfunction

  function automatic void retire_op(int i, int last, int ans, int cause, longint unsigned pa);
    if (dops[i].directed) begin
      dres[dops[i].id].ended = cyc;
      dres[dops[i].id].retries = dops[i].retries;
      dres[dops[i].id].last = last;
      dres[dops[i].id].ans = ans;
      dres[dops[i].id].cause = cause;
      dres[dops[i].id].pa = pa;
    end
    rob_busy[dops[i].rob] = 1'b0;
    dops.delete(i);
  endfunction

  // Kill every request of a hart, as a hart flush does
  function automatic void kill_hart(int h);
    for (int i = dops.size() - 1; i >= 0; i--) begin
      if (dops[i].hart == h) begin
        if (dops[i].st == S_WAIT) kills_waiting++;
        retire_op(i, -2, -2, 0, 0);
      end
    end
    if (fops[h].st != F_IDLE) begin
      if (fops[h].directed) fops[h].result = -2;
      fops[h].st = F_IDLE;
    end
    if (itw_owner == h) itw_owner = -1;
  endfunction

  function automatic void apply_brk(int t, bit mis);
    for (int i = dops.size() - 1; i >= 0; i--) begin
      if (dops[i].mask[t]) begin
        if (mis) begin
          if (dops[i].st == S_WAIT) kills_waiting++;
          retire_op(i, -2, -2, 0, 0);
        end else begin
          dops[i].mask[t] = 1'b0;
        end
      end
    end
    tags[t] = 1'b0;
  endfunction

  // Privilege that data accesses use
  function automatic int dpriv(int h);
    return (ctx[h].priv == PRV_M && ctx[h].mprv) ? ctx[h].mpp : ctx[h].priv;
  endfunction

  function automatic bit translating(int h, bit fetch);
    int p = fetch ? ctx[h].priv : dpriv(h);
    return ctx[h].sv39 && p != PRV_M;
  endfunction

  // An address worth looking up for the hart's current mode
  function automatic bit [40:0] pick_va(int h, bit fetch);
    bit [40:0] va;
    int a = cur_as[h];
    if (translating(h, fetch) && rng.pct(92)) begin
      // Half of the lookups go to a small hot set, so that the TLBs also hit
      int n = pt.vas[h][a].size();
      int idx = rng.pct(50) ? rng.range(0, (n < 12) ? n - 1 : 11) : rng.range(0, n - 1);
      va = pt.vas[h][a][idx];
      va[11:0] = rng.next();
      return va;
    end
    va = rng.next();
    case (rng.range(
        0, 5
    ))
      0: va = {1'b0, pt.table_pages[rng.range(0, pt.table_pages.size()-1)][39:12], va[11:0]};
      1: va[40:31] = 10'd0;
      2: va[40] = 1'b1;
      3: va = pt.vas[h][a][rng.range(0, pt.vas[h][a].size()-1)];
      default: va[40] = 1'b0;
    endcase
    return va;
  endfunction

  function automatic int new_rob();
    int r = rng.range(0, 127);
    for (int k = 0; k < 128; k++) begin
      if (!rob_busy[(r+k)%128]) begin
        rob_busy[(r+k)%128] = 1'b1;
        return (r + k) % 128;
      end
    end
    return -1;
  endfunction

  function automatic int add_op(int h, bit [40:0] va, bit store, int size, bit directed,
                                bit [15:0] mask);
    dop_t o;
    int   r = new_rob();
    if (r < 0) return -1;
    o.id = next_id++;
    o.hart = h;
    o.rob = r;
    o.mask = mask & tags;
    o.size = size;
    o.va = va & ~((41'd1 << size) - 1);
    o.base = o.va[40:12];
    o.store = store;
    o.st = S_READY;
    o.since = cyc;
    o.retries = 0;
    o.delay = 0;
    o.directed = directed;
    o.flips_born = evts.size() + inj_dones;
    if (directed) begin
      dres[o.id].first = -1;
      dres[o.id].last  = -1;
      dres[o.id].ans   = -1;
      dres[o.id].born  = cyc;
      dres[o.id].ended = 0;
    end
    dops.push_back(o);
    return o.id;
  endfunction

  // New random traffic
  function automatic void gen_ops();
    int h;
    bit [15:0] mask;
    int id;
    if (!gen_on) return;
    if (dops.size() < max_ops && rng.pct(55)) begin
      h = rng.range(0, NH - 1);
      if (frozen[h]) return;
      mask = 16'd0;
      // A snapshot resolved this cycle is not handed out again in the same cycle
      if (rng.pct(30)) begin
        int t = rng.range(0, 15);
        if (!(brk_valid && brk_tag == t)) tags[t] = 1'b1;
      end
      for (int t = 0; t < 16; t++) if (tags[t] && rng.pct(25)) mask[t] = 1'b1;
      // One draw per statement, so that every simulator draws in the same order
      begin
        bit [40:0] va = pick_va(h, 1'b0);
        bit store = rng.pct(35);
        int size = rng.range(0, 3);
        id = add_op(h, va, store, size, 1'b0, mask);
      end
      if (id >= 0 && rng.pct(p_cross)) begin
        int i = find_op(id);
        dops[i].base = dops[i].base ^ 29'd1;
      end
    end
    for (int f = 0; f < NH; f++) begin
      if (fetch_on && !frozen[f] && fops[f].st == F_IDLE && rng.pct(20)) begin
        fops[f].st = F_LOOK;
        fops[f].va = pick_va(f, 1'b1) & ~41'hF;
        fops[f].retries = 0;
        fops[f].delay = 0;
        fops[f].since = cyc;
        fops[f].directed = 1'b0;
        fops[f].perr_seen = 1'b0;
        fops[f].flips_born = evts.size() + inj_dones;
      end
    end
  endfunction

  // Drive the inputs of one cycle
  task automatic drive();
    int flushed;
    brk_valid = 1'b0;
    brk_mispredict = 1'b0;
    brk_tag = 4'd0;
    flush_valid = 1'b0;
    flush_hart = 1'b0;
    sf_valid = 1'b0;
    sf_hart = 1'b0;
    sf_addr_valid = 1'b0;
    sf_vpn = 27'd0;
    sf_asid_valid = 1'b0;
    sf_asid = 16'd0;
    pmp_wr_valid = 1'b0;
    pmp_wr_hart = 1'b0;
    pmp_wr_addr = 12'd0;
    pmp_wr_data = 64'd0;
    d_valid = 2'b00;
    itw_cancel = '0;
    it_lk_valid = 1'b0;
    flushed = -1;
    tg_id = ex_id;
    ex_id[0] = -1;
    ex_id[1] = -1;

    // Actions asked for by the test sequence
    if (act_flush >= 0) begin
      flush_valid = 1'b1;
      flush_hart = act_flush[0];
      flushed = act_flush;
      kill_hart(act_flush);
      act_flush = -1;
    end
    if (act_sf) begin
      sf_valid = 1'b1;
      sf_hart = act_sf_hart[0];
      sf_addr_valid = act_sf_addr;
      sf_vpn = act_sf_vpn;
      sf_asid_valid = act_sf_asid_v;
      sf_asid = act_sf_asid;
      act_sf = 1'b0;
    end
    if (act_pmp) begin
      pmp_wr_valid = 1'b1;
      pmp_wr_hart  = act_pmp_hart[0];
      pmp_wr_addr  = act_pmp_csr;
      pmp_wr_data  = act_pmp_data;
      pmp.write(act_pmp_hart, act_pmp_csr, act_pmp_data);
      act_pmp = 1'b0;
    end
    // ARM clears at the edge that applies the flip
    if (inj_clear) inj_arm = 1'b0;
    inj_clear   = 1'b0;
    rd_csr_now  = act_rd_csr;
    rd_hart_now = act_rd_hart;
    act_rd_csr  = -1;
    if (rd_csr_now >= 0) begin
      pmp_rd_hart = rd_hart_now[0];
      pmp_rd_addr = rd_csr_now;
    end
    if (act_brk_tag >= 0) begin
      brk_valid = 1'b1;
      brk_tag = act_brk_tag;
      brk_mispredict = act_brk_mis;
      apply_brk(act_brk_tag, act_brk_mis);
      act_brk_tag = -1;
    end

    // Random kills
    if (kills_on && flushed < 0 && rng.range(0, 999) < p_flush) begin
      int h = rng.range(0, NH - 1);
      if (!frozen[h]) begin
        flush_valid = 1'b1;
        flush_hart = h[0];
        flushed = h;
        kill_hart(h);
        ra[h] = 1'b0;
      end
    end
    if (kills_on && !brk_valid && tags != 0 && rng.pct(p_brk)) begin
      int t = rng.range(0, 15);
      while (!tags[t]) t = (t + 1) % 16;
      brk_valid = 1'b1;
      brk_tag = t;
      brk_mispredict = rng.pct(40);
      apply_brk(t, brk_mispredict);
    end

    // Runahead enters without a flush and leaves with one
    if (kills_on && flushed < 0 && rng.range(0, 999) < 4) begin
      int h = rng.range(0, NH - 1);
      if (!frozen[h]) begin
        if (ra[h]) begin
          flush_valid = 1'b1;
          flush_hart = h[0];
          flushed = h;
          kill_hart(h);
          ra[h] = 1'b0;
        end else begin
          ra[h] = 1'b1;
        end
      end
    end

    gen_ops();

    // Issue up to two requests
    for (int p = 0; p < 2; p++) begin
      foreach (dops[i]) begin
        if (dops[i].st == S_READY && dops[i].delay == 0 && dops[i].hart != flushed &&
            !frozen[dops[i].hart]) begin
          d_valid[p] = 1'b1;
          d_hart[p] = dops[i].hart[0];
          d_vpage[p*29+:29] = dops[i].base;
          d_addr[p*41+:41] = dops[i].va;
          d_size[p*2+:2] = dops[i].size;
          d_store[p] = dops[i].store;
          d_rob[p*7+:7] = dops[i].rob;
          d_mask[p*16+:16] = dops[i].mask;
          dops[i].st = S_EX;
          ex_id[p] = dops[i].id;
          break;
        end
      end
    end
    foreach (dops[i]) if (dops[i].delay > 0) dops[i].delay--;

    // Front end: one ITLB lookup, one walk request, cancels
    it_res_hart = it_ex_hart;
    it_ex_hart  = -1;
    for (int k = 0; k < NH; k++) begin
      int f = (int'(cyc) + k) % NH;
      if (fops[f].st == F_LOOK && fops[f].delay == 0 && !fetch_hold[f] && f != flushed &&
          !frozen[f] && !it_lk_valid) begin
        it_lk_valid = 1'b1;
        it_lk_hart  = f[0];
        it_lk_vpage = fops[f].va[40:12];
        fops[f].st  = F_RES;
        it_ex_hart  = f;
      end
    end
    for (int f = 0; f < NH; f++) if (fops[f].delay > 0) fops[f].delay--;
    if (itw_owner < 0) begin
      for (int f = 0; f < NH; f++) begin
        if (fops[f].st == F_REQ && f != flushed && itw_owner < 0) itw_owner = f;
      end
    end
    itw_req_valid = (itw_owner >= 0);
    if (itw_owner >= 0) begin
      itw_req_hart = itw_owner[0];
      itw_req_vpn  = fops[itw_owner].va[38:12];
    end
    for (int f = 0; f < NH; f++) begin
      if (kills_on && fops[f].st == F_WAIT && !fops[f].directed && f != flushed && rng.pct(1)) begin
        itw_cancel[f] = 1'b1;
        fops[f].st = F_IDLE;
      end
    end
    pmp_hart_now = -1;
    for (int f = 0; f < NH; f++) begin
      if (fops[f].st == F_PMP && pmp_hart_now < 0) begin
        pmp_hart_now = f;
        fe_pmp_hart  = f[0];
        fe_pmp_block = fops[f].va[39:4];
      end
    end

    // PTE port: readiness and one response
    ptw_req_ready = rng.pct(p_ready);
    ptw_rsp_valid = 1'b0;
    ptw_rsp_id = 1'b0;
    ptw_rsp_data = 64'd0;
    ptw_rsp_err = 1'b0;
    ptw_rsp_miss = 1'b0;
    ptw_rsp_poison = 1'b0;
    for (int w = 0; w < 2; w++) begin
      if (ptw_out[w].busy && ptw_out[w].due <= cyc && !ptw_rsp_valid) begin
        ptw_rsp_valid = 1'b1;
        ptw_rsp_id = w[0];
        ptw_rsp_data = ptw_out[w].data;
        ptw_rsp_err = ptw_out[w].err;
        ptw_rsp_miss = ptw_out[w].miss;
        ptw_rsp_poison = ptw_out[w].poison;
        ptw_out[w].busy = 1'b0;
        if (ptw_out[w].miss) ptw_miss_answers++;
      end
    end

    // Translation state of every hart
    for (int h = 0; h < NH; h++) begin
      csr_priv[h*2+:2] = ctx[h].priv;
      csr_mprv[h] = ctx[h].mprv;
      csr_mpp[h*2+:2] = ctx[h].mpp;
      csr_sum[h] = ctx[h].sum;
      csr_mxr[h] = ctx[h].mxr;
      csr_sv39[h] = ctx[h].sv39;
      csr_asid[h*16+:16] = ctx[h].asid;
      csr_ppn[h*44+:44] = ctx[h].root;
      ra_active[h] = ra[h];
    end
  endtask

  // Check a DTLB result in TG
  function automatic void check_tg(int i, int p);
    int status = d_status[p*2+:2];
    int cause;
    longint unsigned pa;
    bit exp_cross = (dops[i].base != dops[i].va[40:12]);
    int h = dops[i].hart;
    bit skip = corrupt_page.exists({h[0], dops[i].va[38:12]});
    pass(d_cross[p] == exp_cross, $sformatf("port %0d page-cross flag %0b", p, d_cross[p]));
    if (dops[i].directed && dres[dops[i].id].first < 0) begin
      dres[dops[i].id].first = status;
      dres[dops[i].id].first_cyc = cyc;
    end
    if (exp_cross) begin
      pass(status != DST_WAIT, "a request that left its base page was taken as a miss");
      dops[i].base = dops[i].va[40:12];
      dops[i].st = S_READY;
      dops[i].delay = 1;
      return;
    end
    cause = data_cause(mem, pmp, h, ctx[h], dops[i].va, dops[i].store, 1 << dops[i].size, pa);
    case (status)
      DST_OK: begin
        tg_ok++;
        if (!skip) begin
          pass(cause == 0, $sformatf(
               "hart %0d va %h: translated to %h, model gives cause %0d",
               h,
               dops[i].va,
               d_paddr[p*40+:40],
               cause
               ));
          pass(d_paddr[p*40+:40] == pa[39:0] || cause != 0, $sformatf(
               "hart %0d va %h: physical address %h, model %h", h, dops[i].va, d_paddr[p*40+:40], pa
               ));
          pass(d_io[p] == (pa < IO_TOP) || cause != 0, "I/O attribute");
        end
        retire_op(i, DST_OK, -1, 0, d_paddr[p*40+:40]);
      end
      DST_FAULT: begin
        tg_fault++;
        if (!skip) begin
          pass(cause != 0 && d_cause[p*6+:6] == cause, $sformatf(
               "hart %0d va %h store %0b: cause %0d, model %0d",
               h,
               dops[i].va,
               dops[i].store,
               d_cause[p*6+:6],
               cause
               ));
        end
        retire_op(i, DST_FAULT, -1, d_cause[p*6+:6], 0);
      end
      DST_WAIT: begin
        tg_wait++;
        dops[i].st = S_WAIT;
        dops[i].since = cyc;
      end
      default: begin
        dops[i].st = S_READY;
        dops[i].delay = rng.range(1, 4);
      end
    endcase
  endfunction

  // Answer to a waiting request
  function automatic void check_answer();
    int i = -1;
    int cause;
    longint unsigned pa;
    foreach (dops[k]) begin
      if (dops[k].st == S_WAIT && dops[k].hart == dans_hart && dops[k].rob == dans_rob) i = k;
    end
    if (i < 0) begin
      fail($sformatf("answer to hart %0d ROB %0d, which waits for nothing", dans_hart, dans_rob));
      return;
    end
    checks++;
    case (dans_kind)
      ANS_RETRY: begin
        // A RETRY promises a translation to the replay. Only an injected flip or a parity
        // event since the issue may cost another one, because a flip in the page or context
        // fields hides the entry without a parity event.
        ans_retry++;
        dops[i].retries++;
        pass(
            dops[i].retries <= 1 + evts.size() + inj_dones - dops[i].flips_born ||
                 corrupt_page.exists(
            {dops[i].hart[0], dops[i].va[38:12]}), $sformatf(
            "hart %0d va %h answered RETRY %0d times with %0d flips and events since its issue",
            dops[i].hart,
            dops[i].va,
            dops[i].retries,
            evts.size() + inj_dones - dops[i].flips_born
            ));
        if (dops[i].retries > worst_retries) worst_retries = dops[i].retries;
        dops[i].st = S_READY;
        dops[i].delay = rng.range(0, replay_max);
      end
      ANS_FAULT: begin
        ans_fault++;
        cause = data_cause(
            mem,
            pmp,
            dops[i].hart,
            ctx[dops[i].hart],
            dops[i].va,
            dops[i].store,
            1 << dops[i].size,
            pa
        );
        if (!corrupt_page.exists({dops[i].hart[0], dops[i].va[38:12]})) begin
          pass(cause != 0 && cause == dans_cause, $sformatf(
               "hart %0d va %h store %0b: walk fault %0d, model %0d",
               dops[i].hart,
               dops[i].va,
               dops[i].store,
               dans_cause,
               cause
               ));
        end
        data_fault_line[dops[i].hart] = dans_line;
        retire_op(i, DST_FAULT, ANS_FAULT, dans_cause, 0);
      end
      ANS_INV: begin
        ans_inv++;
        pass(ra[dops[i].hart], $sformatf("INV answer to hart %0d outside runahead", dops[i].hart));
        retire_op(i, -1, ANS_INV, 0, 0);
      end
      default: fail($sformatf("answer kind %0d", dans_kind));
    endcase
  endfunction

  // Front-end results
  function automatic void check_fetch();
    xlate_t r;
    if (it_res_hart >= 0 && fops[it_res_hart].st == F_RES) begin
      int f = it_res_hart;
      r = translate(mem, pmp, f, ctx[f], fops[f].va, ACC_FETCH);
      if (it_rs_perr) fops[f].perr_seen = 1'b1;
      if (it_rs_miss) begin
        pass(translating(f, 1'b1), "ITLB miss without translation");
        fops[f].st = F_REQ;
      end else if (corrupt_page.exists({f[0], fops[f].va[38:12]})) begin
        fops[f].st = F_IDLE;
        if (fops[f].directed) fops[f].result = 3;
      end else begin
        pass(it_rs_hit, "ITLB result neither hit nor miss");
        pass(it_rs_pfault == (r.kind == X_PAGE) && it_rs_afault == (r.kind == X_ACCESS), $sformatf(
             "hart %0d fetch %h: ITLB page fault %0b access fault %0b, model outcome %0d",
             f,
             fops[f].va,
             it_rs_pfault,
             it_rs_afault,
             r.kind
             ));
        if (r.kind == X_OK) begin
          pass(it_rs_ppn == r.pa[39:12], $sformatf(
               "hart %0d fetch %h: ITLB page %h, model %h", f, fops[f].va, it_rs_ppn, r.pa[39:12]));
          fops[f].st = F_PMP;
          fops[f].va = {1'b0, r.pa[39:0]};
        end else begin
          fops[f].st = F_IDLE;
          fops[f].cause = it_rs_pfault ? 12 : (it_rs_afault ? 1 : 0);
          if (fops[f].directed) fops[f].result = 2;
        end
      end
    end
    if (itw_req_valid && itw_req_ready) begin
      fops[itw_owner].st = F_WAIT;
      fops[itw_owner].since = cyc;
      itw_owner = -1;
    end
    if (itw_rsp_valid) begin
      int f = itw_rsp_hart;
      if (fops[f].st != F_WAIT) begin
        fail($sformatf("ITLB walk answer for hart %0d, which waits for nothing", f));
      end else if (itw_rsp_fault) begin
        r = translate(mem, pmp, f, ctx[f], fops[f].va, ACC_FETCH);
        pass(r.kind != X_OK && itw_rsp_cause == fault_cause(ACC_FETCH, r.kind), $sformatf(
             "hart %0d fetch %h: walk fault %0d, model outcome %0d",
             f,
             fops[f].va,
             itw_rsp_cause,
             r.kind
             ));
        fops[f].st = F_IDLE;
        fops[f].cause = itw_rsp_cause;
        fetch_fault_line[f] = itw_rsp_line;
        if (fops[f].directed) fops[f].result = 2;
      end else begin
        fetch_retry_n++;
        fops[f].retries++;
        pass(
            fops[f].retries <= 1 + evts.size() + inj_dones - fops[f].flips_born + fops[f].perr_seen,
            $sformatf(
            "hart %0d fetch %h answered %0d times without a fault", f, fops[f].va, fops[f].retries
            ));
        if (fops[f].retries > worst_retries) worst_retries = fops[f].retries;
        fops[f].st = F_LOOK;
        fops[f].delay = rng.range(0, replay_max);
      end
    end
    if (pmp_hart_now >= 0) begin
      int f = pmp_hart_now;
      for (int w = 0; w < 4; w++) begin
        longint unsigned pa = {fops[f].va[39:4], 4'd0} + 4 * w;
        pass(fe_pmp_ok[w] == fetch_word_ok(pmp, f, ctx[f], pa), $sformatf(
             "hart %0d fetch word %h: PMP and PMA %0b", f, pa, fe_pmp_ok[w]));
      end
      fops[f].st = F_IDLE;
      if (fops[f].directed) fops[f].result = 1;
    end
  endfunction

  // PTE reads taken this cycle
  function automatic void check_ptw();
    int w = ptw_req_id;
    // The no-miss flag is decided when a read is first presented and then held
    if (ptw_req_valid && !ptw_held) begin
      pass(!ptw_req_nomiss || ra[ptw_req_hart], "no-miss PTE read outside runahead");
    end
    ptw_held = ptw_req_valid && !ptw_req_ready;
    if (!(ptw_req_valid && ptw_req_ready)) begin
      ptw_since_last++;
      return;
    end
    ptw_since_last = 0;
    ptw_reads++;
    if (ptw_req_nomiss) ptw_reads_nomiss++;
    pass(!ptw_out[w].busy, $sformatf("walker %0d sent a second PTE read", w));
    pass(ptw_req_paddr[2:0] == 3'd0 && ptw_req_paddr >= IO_TOP, $sformatf(
         "PTE read at %h", ptw_req_paddr));
    pass(pmp.check(ptw_req_hart, ptw_req_paddr, 8, ACC_LOAD, PRV_S), $sformatf(
         "PTE read at %h that PMP denies", ptw_req_paddr));
    ptw_out[w].busy = 1'b1;
    ptw_out[w].hart = ptw_req_hart;
    ptw_last[ptw_req_hart] = cyc;
    ptw_out[w].addr = ptw_req_paddr;
    ptw_out[w].nomiss = ptw_req_nomiss;
    ptw_out[w].data = mem.rd(ptw_req_paddr);
    ptw_out[w].err = mem.is_err(ptw_req_paddr);
    ptw_out[w].miss = 1'b0;
    ptw_out[w].poison = mem.is_poison(ptw_req_paddr) && !ptw_out[w].err;
    if (mem.is_cold(ptw_req_paddr)) begin
      if (ptw_req_nomiss) begin
        ptw_out[w].miss = 1'b1;
        ptw_out[w].err  = 1'b0;
        ptw_out[w].due  = cyc + rng.range(1, 3);
      end else begin
        ptw_out[w].due = cyc + rng.range(15, 60);
      end
    end else begin
      ptw_out[w].due = cyc + rng.range(1, 5);
    end
  endfunction

  function automatic void check_events();
    if (err_valid) begin
      evt_t e;
      pass(err_code == 4'd2 && (err_array == ARRAY_DTLB || err_array == ARRAY_L2TLB), $sformatf(
           "error event code %0d array %0d", err_code, err_array));
      e.array = err_array;
      e.hart  = err_hart;
      e.addr  = err_addr;
      evts.push_back(e);
    end
    if (inj_done) begin
      pass(inj_arm && (inj_target == ARRAY_DTLB || inj_target == ARRAY_L2TLB),
           "injection done while not armed");
    end
    if (inj_arm && ((inj_target != ARRAY_ITLB && inj_done) ||
                    (inj_target == ARRAY_ITLB && it_inj_done))) begin
      inj_dones++;
      inj_clear = 1'b1;
    end
  endfunction

  // Requests that wait too long
  function automatic void check_ages();
    foreach (dops[i]) begin
      if (dops[i].st == S_WAIT && cyc - dops[i].since > 4000) begin
        fail($sformatf(
             "hart %0d ROB %0d waits since cycle %0d", dops[i].hart, dops[i].rob, dops[i].since));
        dops[i].since = cyc;
      end
    end
    for (int f = 0; f < NH; f++) begin
      if (fops[f].st == F_WAIT && cyc - fops[f].since > 4000) begin
        fail($sformatf("fetch walk of hart %0d waits since cycle %0d", f, fops[f].since));
        fops[f].since = cyc;
      end
    end
  endfunction

  // Bench state that a reset ends
  function automatic void clear_state();
    dops.delete();
    foreach (rob_busy[k]) rob_busy[k] = 1'b0;
    tags = 16'd0;
    ex_id[0] = -1;
    ex_id[1] = -1;
    tg_id[0] = -1;
    tg_id[1] = -1;
    for (int h = 0; h < 2; h++) begin
      fops[h].st = F_IDLE;
      fops[h].delay = 0;
      fops[h].directed = 1'b0;
      fetch_hold[h] = 1'b0;
      ptw_out[h].busy = 1'b0;
      ra[h] = 1'b0;
      frozen[h] = 1'b0;
      ctx[h].priv = PRV_M;
      ctx[h].mprv = 1'b0;
      ctx[h].mpp = PRV_U;
      ctx[h].sum = 1'b0;
      ctx[h].mxr = 1'b0;
      ctx[h].sv39 = 1'b0;
    end
    itw_owner = -1;
    it_ex_hart = -1;
    it_res_hart = -1;
    inj_arm = 1'b0;
    act_flush = -1;
    act_sf = 1'b0;
    act_pmp = 1'b0;
    act_brk_tag = -1;
    pmp.reset();
    d_valid = 2'b00;
    it_lk_valid = 1'b0;
    itw_req_valid = 1'b0;
    ptw_rsp_valid = 1'b0;
    ptw_req_ready = 1'b0;
    ptw_held = 1'b0;
    brk_valid = 1'b0;
    flush_valid = 1'b0;
    sf_valid = 1'b0;
    pmp_wr_valid = 1'b0;
    itw_cancel = '0;
  endfunction

  // Every cycle: drive after the falling edge, sample before the rising edge
  event cyc_done;
  int   act_reset;
  bit   first_after_reset;

  always begin
    @(negedge clk);
    if (act_reset > 0) begin
      if (rst_n === 1'b1) clear_state();
      rst_n = 1'b0;
      act_reset--;
      first_after_reset = 1'b1;
      #1;
    end else begin
      rst_n = 1'b1;
      drive();
      #1;
      if (first_after_reset) begin
        pass(!dans_valid && !itw_rsp_valid && !ptw_req_valid && !err_valid,
             "output valid after reset");
        first_after_reset = 1'b0;
      end
      for (int p = 0; p < 2; p++) begin
        if (tg_id[p] >= 0) begin
          automatic int i = find_op(tg_id[p]);
          if (i >= 0) check_tg(i, p);
        end
      end
      if (dans_valid) check_answer();
      if (rd_csr_now >= 0) begin
        pass(pmp_rd_data == pmp.read(rd_hart_now, rd_csr_now), $sformatf(
             "hart %0d CSR %h reads %h, model %h",
             rd_hart_now,
             rd_csr_now,
             pmp_rd_data,
             pmp.read(
                 rd_hart_now, rd_csr_now
             )
             ));
      end
      check_fetch();
      check_ptw();
      check_events();
      check_ages();
    end
    cyc++;
    ->cyc_done;
  end

  task automatic cycle();
    @(cyc_done);
  endtask

  task automatic cycles(int n);
    repeat (n) cycle();
  endtask

  // Wait until every request has finished and the walkers are idle
  task automatic quiesce();
    bit g = gen_on;
    bit f = fetch_on;
    bit k = kills_on;
    gen_on   = 1'b0;
    fetch_on = 1'b0;
    kills_on = 1'b0;
    for (int n = 0; n < 20000; n++) begin
      bit busy = (dops.size() != 0) || ptw_out[0].busy || ptw_out[1].busy || (ptw_since_last < 80);
      for (int h = 0; h < NH; h++) if (fops[h].st != F_IDLE) busy = 1'b1;
      if (!busy) break;
      cycle();
    end
    gen_on   = g;
    fetch_on = f;
    kills_on = k;
  endtask

  // Let the walks of a flushed hart end before its PMP changes
  task automatic wait_walks(int h);
    for (int n = 0; n < 8000; n++) begin
      bit busy = (cyc - ptw_last[h] < 100);
      for (int w = 0; w < 2; w++) if (ptw_out[w].busy && ptw_out[w].hart == h) busy = 1'b1;
      if (!busy) break;
      cycle();
    end
  endtask

  // SFENCE.VMA of a hart in the next cycle
  function automatic void sfence(int h, bit addr_v, bit [26:0] vpn, bit asid_v, bit [15:0] asid);
    act_sf = 1'b1;
    act_sf_hart = h;
    act_sf_addr = addr_v;
    act_sf_vpn = vpn;
    act_sf_asid_v = asid_v;
    act_sf_asid = asid;
  endfunction

  function automatic void set_as(int h, int a);
    cur_as[h]   = a;
    ctx[h].asid = asids[a];
    ctx[h].root = pt.roots[h][a];
  endfunction

  // Random privilege state
  function automatic void random_ctx(int h);
    int pick = rng.range(0, 99);
    ctx[h].priv = (pick < 55) ? PRV_S : (pick < 85) ? PRV_U : PRV_M;
    ctx[h].mprv = (ctx[h].priv == PRV_M) && rng.pct(60);
    ctx[h].mpp  = rng.pct(60) ? PRV_S : PRV_U;
    ctx[h].sum  = rng.pct(50);
    ctx[h].mxr  = rng.pct(40);
    ctx[h].sv39 = rng.pct(90);
  endfunction

  // PMP: the last entry allows everything, a few entries cut regions out of it
  task automatic pmp_config(int h, bit allow_lock);
    bit [37:0] addr_v[16];
    bit [ 7:0] cfg_v [16];
    bit [63:0] cfg0;
    bit [63:0] cfg2;
    for (int i = 0; i < 16; i++) begin
      longint unsigned pa;
      longint unsigned raw = rng.next();
      int size;
      addr_v[i] = raw[37:0];
      cfg_v[i]  = 8'd0;
      if (i == 15) begin
        addr_v[i] = '1;
        cfg_v[i]  = 8'h1F;
        if (rng.pct(10)) cfg_v[i][rng.range(0, 2)] = 1'b0;
        continue;
      end
      if (rng.pct(55)) continue;
      case (rng.range(
          0, 3
      ))
        0: begin
          pa = pt.table_pages[rng.range(0, pt.table_pages.size()-1)];
          pa = pa + rng.range(0, 4095);
        end
        1: pa = {1'b0, pt.vas[h][cur_as[h]][rng.range(0, pt.vas[h][cur_as[h]].size()-1)][39:0]};
        2: pa = rng.range(0, 'h7FFF_FFFF);
        default: pa = {rng.next()} & 64'hFF_FFFF_FFFF;
      endcase
      cfg_v[i] = {1'b0, 2'b00, 2'd0, rng.range(0, 7)};
      case (rng.range(
          0, 3
      ))
        0: begin
          cfg_v[i][4:3] = 2'd1;
          addr_v[i] = (pa >> 2) + rng.range(0, 2048);
          if (i > 0 && rng.pct(50)) addr_v[i-1] = (pa >> 2) - rng.range(0, 2048);
        end
        1: begin
          cfg_v[i][4:3] = 2'd2;
          addr_v[i] = pa >> 2;
        end
        default: begin
          cfg_v[i][4:3] = 2'd3;
          size = rng.range(0, 26);
          addr_v[i] = ((pa >> 2) & ~((38'd1 << (size + 1)) - 1)) | ((38'd1 << size) - 1);
        end
      endcase
      if (allow_lock && rng.pct(25)) cfg_v[i][7] = 1'b1;
    end
    for (int i = 0; i < 16; i++) begin
      act_pmp = 1'b1;
      act_pmp_hart = h;
      act_pmp_csr = 'h3B0 + i;
      act_pmp_data = {rng.next()};
      act_pmp_data[37:0] = addr_v[i];
      cycle();
    end
    for (int b = 0; b < 8; b++) begin
      cfg0[8*b+:8] = cfg_v[b];
      cfg2[8*b+:8] = cfg_v[8+b];
    end
    act_pmp = 1'b1;
    act_pmp_hart = h;
    act_pmp_csr = 'h3A0;
    act_pmp_data = cfg0;
    cycle();
    act_pmp = 1'b1;
    act_pmp_hart = h;
    act_pmp_csr = 'h3A2;
    act_pmp_data = cfg2;
    cycle();
    // Writes that locked entries must ignore
    for (int k = 0; k < 4; k++) begin
      act_pmp = 1'b1;
      act_pmp_hart = h;
      act_pmp_csr = rng.pct(50) ? 'h3B0 + rng.range(0, 14) : (rng.pct(50) ? 'h3A0 : 'h3A2);
      act_pmp_data = {rng.next()};
      if (!allow_lock && act_pmp_csr >= 'h3A0 && act_pmp_csr <= 'h3A3)
        act_pmp_data &= ~64'h8080_8080_8080_8080;
      if (act_pmp_csr == 'h3A2) act_pmp_data[63:56] = 8'h1F;
      cycle();
    end
    // Read every register back
    for (int c = 'h3A0; c <= 'h3BF; c++) begin
      if (c > 'h3A3 && c < 'h3B0) continue;
      act_rd_hart = h;
      act_rd_csr  = c;
      cycle();
    end
  endtask

  // Change a PTE of the hart and fence it the way the change requires
  task automatic modify_pte(int h);
    int a = rng.pct(70) ? cur_as[h] : rng.range(0, pt.n_as - 1);
    bit [40:0] va = pt.vas[h][a][rng.range(0, pt.vas[h][a].size()-1)];
    longint unsigned path[$];
    bit is_global = (va[38:30] == gvpn2[h]);
    int variant;
    pt.walk_path(h, pt.roots[h][a], va, path);
    if (path.size() == 0) return;
    if (rng.pct(85) || path.size() < 2) begin
      mem.wr(path[path.size()-1], pt.leaf(3 - path.size(), 1'b0));
      variant = is_global ? (rng.pct(50) ? 0 : 2) : rng.range(0, 3);
    end else begin
      int k = rng.range(0, path.size() - 2);
      if (is_global && k == 0) return;
      mem.wr(path[k], rng.pct(50) ? 64'd0 : pt.pointer(
             pt.mid_table(h, a, va[38:30], 1'b0, 1'b0), 1'b0));
      variant = is_global ? 0 : rng.range(0, 1);
    end
    // Fence with any address inside the page that the changed leaf maps
    if (path.size() == 1) va[29:12] = rng.next();
    if (path.size() == 2) va[20:12] = rng.next();
    act_flush = h;
    sfence(h, variant >= 2, va[38:12], variant == 1 || variant == 3, asids[a]);
    cycle();
  endtask

  // Directed: one request run to its end
  task automatic run_op(int h, bit [40:0] va, bit store, output dres_t res);
    int id = add_op(h, va, store, 3, 1'b1, 16'd0);
    for (int n = 0; n < 6000; n++) begin
      if (find_op(id) < 0) break;
      cycle();
    end
    if (find_op(id) >= 0) fail($sformatf("directed request of hart %0d va %h never ended", h, va));
    res = dres[id];
  endtask

  task automatic run_fetch(int h, bit [40:0] va, output int result, output bit perr);
    fops[h].cause = 0;
    fops[h].st = F_LOOK;
    fops[h].va = va & ~41'hF;
    fops[h].retries = 0;
    fops[h].delay = 0;
    fops[h].since = cyc;
    fops[h].directed = 1'b1;
    fops[h].result = 0;
    fops[h].perr_seen = 1'b0;
    fops[h].flips_born = evts.size() + inj_dones;
    for (int n = 0; n < 6000 && fops[h].st != F_IDLE; n++) cycle();
    result = fops[h].result;
    perr = fops[h].perr_seen;
    fops[h].directed = 1'b0;
  endtask

  // A 4 KiB mapping that S mode may load, store and fetch, built into the hart's tables
  function automatic bit good_page(int h, int a, bit want_global, output bit [40:0] va);
    bit [63:0] p;
    longint unsigned mid;
    longint unsigned t0;
    longint unsigned path[$];
    int v2 = gvpn2[h];
    int v1 = rng.range(0, 511);
    int v0 = rng.range(0, 511);
    longint unsigned root = longint'(pt.roots[h][a]) << 12;
    if (!want_global) begin
      // A root slot that maps nothing yet
      for (int k = 0; k < 512; k++) begin
        v2 = rng.range(0, 511);
        if (v2 != gvpn2[h] && mem.rd(root + v2 * 8) == 0) break;
      end
      if (v2 == gvpn2[h] || mem.rd(root + v2 * 8) != 0) return 1'b0;
      mem.wr(root + v2 * 8, pt.pointer(pt.alloc_table(), 1'b0));
    end
    p   = mem.rd(root + v2 * 8);
    mid = longint'(p[53:10]) << 12;
    t0  = pt.alloc_table();
    mem.wr(mid + v1 * 8, pt.pointer(t0, 1'b0));
    p = 64'd0;
    p[53:10] = 44'h0A_0000 + rng.range(0, 'hFFFF);
    p[7:0] = 8'hCF;
    mem.wr(t0 + v0 * 8, p);
    va = pt.va_of(v2, v1, v0);
    pt.walk_path(h, pt.roots[h][a], va, path);
    foreach (path[k]) mem.cold_line.delete(path[k] >> 6);
    return path.size() == 3;
  endfunction

  // A 2 MiB mapping that S mode may load, in a root slot that maps nothing yet
  function automatic bit good_super(int h, int a, output bit [40:0] va);
    bit [63:0] p;
    longint unsigned mid;
    longint unsigned path[$];
    int v2 = 0;
    int v1 = rng.range(0, 511);
    longint unsigned root = longint'(pt.roots[h][a]) << 12;
    for (int k = 0; k < 512; k++) begin
      v2 = rng.range(0, 511);
      if (v2 != gvpn2[h] && mem.rd(root + v2 * 8) == 0) break;
    end
    if (v2 == gvpn2[h] || mem.rd(root + v2 * 8) != 0) return 1'b0;
    mid = pt.alloc_table();
    mem.wr(root + v2 * 8, pt.pointer(mid, 1'b0));
    p = 64'd0;
    p[53:10] = 44'h0B_0000 + (rng.range(0, 'hFF) << 9);
    p[7:0] = 8'hCF;
    mem.wr(mid + v1 * 8, p);
    va = pt.va_of(v2, v1, rng.range(0, 511));
    pt.walk_path(h, pt.roots[h][a], va, path);
    foreach (path[k]) mem.cold_line.delete(path[k] >> 6);
    return path.size() == 2;
  endfunction

  function automatic void make_cold(int h, int a, bit [40:0] va);
    longint unsigned path[$];
    pt.walk_path(h, pt.roots[h][a], va, path);
    foreach (path[k]) mem.cold_line[path[k]>>6] = 1'b1;
  endfunction

  function automatic int evts_of(int array);
    int n = 0;
    foreach (evts[k]) if (evts[k].array == array) n++;
    return n;
  endfunction

  // Directed checks of the behaviour that random traffic reaches only by chance
  task automatic directed(int h);
    dres_t r;
    bit [40:0] gv;
    bit [40:0] pv;
    bit [40:0] pv2;
    int reads;
    int n_evt;
    int result;
    bit perr;
    int a = cur_as[h];
    bit g_on = gen_on;
    bit f_on = fetch_on;
    bit k_on = kills_on;

    quiesce();
    gen_on   = 1'b0;
    fetch_on = 1'b0;
    kills_on = 1'b0;
    pmp_open(h);
    ctx[h].priv = PRV_S;
    ctx[h].mprv = 1'b0;
    ctx[h].sum = 1'b0;
    ctx[h].mxr = 1'b0;
    ctx[h].sv39 = 1'b1;
    ra[h] = 1'b0;
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    if (!good_page(
            h, a, 1'b1, gv
        ) || !good_page(
            h, a, 1'b0, pv
        ) || !good_page(
            h, a, 1'b0, pv2
        ) || pv[38:12] == pv2[38:12]) begin
      fail($sformatf("directed checks of hart %0d found no suitable pages", h));
      gen_on   = g_on;
      fetch_on = f_on;
      kills_on = k_on;
      return;
    end

    // SFENCE.VMA with an ASID keeps global entries, with an address only that page
    run_op(h, gv, 1'b0, r);
    pass(r.last == DST_OK, $sformatf(
         "global page %h did not translate: %0d %0d %0d cause %0d",
         gv,
         r.first,
         r.last,
         r.ans,
         r.cause
         ));
    run_op(h, pv, 1'b0, r);
    run_op(h, pv2, 1'b0, r);
    sfence(h, 1'b0, 0, 1'b1, asids[a]);
    cycle();
    reads = ptw_reads;
    run_op(h, gv, 1'b0, r);
    pass(r.first == DST_OK && ptw_reads == reads,
         "global entry lost to an SFENCE.VMA with an ASID");
    run_op(h, pv, 1'b0, r);
    pass(r.first == DST_WAIT && r.last == DST_OK,
         "entry of the ASID kept by SFENCE.VMA with that ASID");
    run_op(h, pv2, 1'b0, r);
    sfence(h, 1'b1, pv[38:12], 1'b0, 0);
    cycle();
    run_op(h, pv2, 1'b0, r);
    pass(r.first == DST_OK, "SFENCE.VMA of one address removed another page");
    run_op(h, pv, 1'b0, r);
    pass(r.first == DST_WAIT, "SFENCE.VMA of an address kept that page");
    sfence(h, 1'b1, gv[38:12], 1'b1, asids[a]);
    cycle();
    run_op(h, gv, 1'b0, r);
    pass(r.first == DST_OK, "global entry lost to an SFENCE.VMA with an address and an ASID");

    // A walk in flight when its PTE changes and the hart fences fills nothing
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    make_cold(h, a, pv);
    begin
      longint unsigned path[$];
      bit [63:0] p;
      bit seen = 1'b0;
      pt.walk_path(h, pt.roots[h][a], pv, path);
      void'(add_op(h, pv, 1'b0, 3, 1'b1, 16'd0));
      // Change the leaf once the walk has read it, while the read is still in flight
      for (int n = 0; n < 600 && !seen; n++) begin
        cycle();
        for (int w = 0; w < 2; w++) if (ptw_out[w].busy && ptw_out[w].addr == path[2]) seen = 1'b1;
      end
      pass(seen, "stale-walk check: the leaf read was never seen");
      p = mem.rd(path[2]);
      p[53:10] = p[53:10] + 44'h123;
      mem.wr(path[2], p);
      act_flush = h;
      sfence(h, 1'b1, pv[38:12], rng.pct(50), asids[a]);
      cycle();
      pass(ptw_out[0].busy || ptw_out[1].busy, "no walk in flight at the fence");
    end
    quiesce();
    run_op(h, pv, 1'b0, r);
    pass(r.last == DST_OK, "page changed under a stale walk did not translate");

    // A fence in any cycle between a miss and its walk leaves no stale translation behind
    for (int off = 0; off < 5; off++) begin
      longint unsigned path[$];
      bit [63:0] p;
      act_flush = h;
      sfence(h, 1'b0, 0, 1'b0, 0);
      cycle();
      void'(add_op(h, pv, 1'b0, 3, 1'b1, 16'd0));
      for (int n = 0; n < 50; n++) begin
        cycle();
        if (dops.size() != 0 && dops[0].st == S_WAIT) break;
      end
      cycles(off);
      pt.walk_path(h, pt.roots[h][a], pv, path);
      p = mem.rd(path[2]);
      p[53:10] = p[53:10] + 44'h31;
      mem.wr(path[2], p);
      act_flush = h;
      sfence(h, 1'b1, pv[38:12], 1'b0, 0);
      cycle();
      quiesce();
      run_op(h, pv, 1'b0, r);
      pass(r.last == DST_OK, $sformatf("fence %0d cycles after a miss left a stale translation", off
           ));
    end

    // PMP decides on every byte of an access: a TOR boundary inside an 8-byte word
    begin
      longint unsigned pa = r.pa & ~64'h7;
      wait_walks(h);
      act_pmp = 1'b1;
      act_pmp_hart = h;
      act_pmp_csr = 'h3B0;
      act_pmp_data = (pa + 4) >> 2;
      cycle();
      act_pmp = 1'b1;
      act_pmp_hart = h;
      act_pmp_csr = 'h3A0;
      act_pmp_data = 64'h0F;
      cycle();
      act_flush = h;
      sfence(h, 1'b0, 0, 1'b0, 0);
      cycle();
      run_op(h, {pv[40:3], 3'b000}, 1'b0, r);
      pass(r.last == DST_FAULT && r.cause == 5, "8-byte load across a PMP boundary was allowed");
      begin
        int id = add_op(h, {pv[40:3], 3'b000}, 1'b0, 2, 1'b1, 16'd0);
        for (int n = 0; n < 6000 && find_op(id) >= 0; n++) cycle();
        pass(dres[id].last == DST_OK, "4-byte load below a PMP boundary was denied");
        id = add_op(h, {pv[40:3], 3'b100}, 1'b0, 2, 1'b1, 16'd0);
        for (int n = 0; n < 6000 && find_op(id) >= 0; n++) cycle();
        pass(dres[id].last == DST_OK,
             "4-byte load above a TOR entry's top not left to the next entry");
      end
      pmp_open(h);
    end

    // A killed requester gets no answer, and its walk still fills the TLBs
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    make_cold(h, a, pv2);
    tags[3] = 1'b1;
    reads   = ptw_reads;
    void'(add_op(h, pv2, 1'b0, 3, 1'b1, 16'h0008));
    // Kill the requester once its walk reads PTEs
    for (int n = 0; n < 300; n++) begin
      cycle();
      if (dops.size() != 0 && dops[0].st == S_WAIT && ptw_reads != reads) break;
    end
    pass(dops.size() != 0 && dops[0].st == S_WAIT && ptw_reads != reads,
         "directed miss did not walk");
    act_brk_tag = 3;
    act_brk_mis = 1'b1;
    cycle();
    pass(dops.size() == 0, "killed request still held");
    quiesce();
    reads = ptw_reads;
    run_op(h, pv2, 1'b0, r);
    pass(r.first == DST_OK && ptw_reads == reads, $sformatf(
         "walk of a killed requester did not fill the DTLB: %0d %0d, %0d PTE reads",
         r.first,
         r.last,
         ptw_reads - reads
         ));

    // Runahead: a walk that would miss the L1D answers INV and goes on
    if (NH > 0) begin
      int nm = ptw_reads_nomiss;
      int mi = ptw_miss_answers;
      act_flush = h;
      sfence(h, 1'b0, 0, 1'b0, 0);
      cycle();
      make_cold(h, a, pv);
      ra[h] = 1'b1;
      run_op(h, pv, 1'b0, r);
      pass(r.ans == ANS_INV, $sformatf(
           "runahead request with a missing PTE line ended with %0d", r.ans));
      pass(ptw_reads_nomiss > nm && ptw_miss_answers > mi, "no no-miss PTE read in runahead");
      quiesce();
      act_flush = h;
      ra[h] = 1'b0;
      cycle();
      reads = ptw_reads;
      run_op(h, pv, 1'b0, r);
      pass(r.first == DST_OK && ptw_reads == reads, "the runahead walk did not go on to fill");
    end

    // A fence with another address of a superpage reaches the L2 TLB entry of the first address
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    begin
      bit [40:0] sv;
      bit [40:0] sv2;
      if (good_super(h, a, sv)) begin
        longint unsigned path[$];
        bit [63:0] p;
        sv2 = sv;
        sv2[20:12] = sv[20:12] ^ 9'h0A5;
        run_op(h, sv, 1'b0, r);
        pass(r.last == DST_OK, "superpage did not translate");
        pt.walk_path(h, pt.roots[h][a], sv, path);
        p = mem.rd(path[1]);
        p[53:19] = p[53:19] + 35'h11;
        mem.wr(path[1], p);
        sfence(h, 1'b1, sv2[38:12], 1'b0, 0);
        cycle();
        run_op(h, sv, 1'b0, r);
        pass(r.last == DST_OK && r.first == DST_WAIT,
             "superpage kept after a fence of another of its addresses");
      end else begin
        fail("no room for the superpage check");
      end
    end

    // Address spaces that map one address differently never share entries
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    begin
      int b2 = (a + 1) % pt.n_as;
      bit [40:0] va_a;
      longint unsigned path[$];
      bit [63:0] p;
      run_op(h, pv, 1'b0, r);
      pass(r.last == DST_OK, "page of the first address space did not translate");
      // Give the second address space its own tables for the same address
      pt.walk_path(h, pt.roots[h][a], pv, path);
      mem.wr((longint'(pt.roots[h][b2]) << 12) + pv[38:30] * 8, pt.pointer(pt.alloc_table(), 1'b0));
      begin
        longint unsigned mid_b = longint'(mem.rd(
            (longint'(pt.roots[h][b2]) << 12) + pv[38:30] * 8
        ) >> 10) << 12;
        longint unsigned t0_b = pt.alloc_table();
        mem.wr(mid_b + pv[29:21] * 8, pt.pointer(t0_b, 1'b0));
        p = mem.rd(path[2]);
        p[53:10] = p[53:10] ^ 44'h777;
        mem.wr(t0_b + pv[20:12] * 8, p);
      end
      act_flush = h;
      set_as(h, b2);
      cycle();
      run_op(h, pv, 1'b0, r);
      pass(r.last == DST_OK && r.first == DST_WAIT,
           "address space switch hit the other space's entry");
      act_flush = h;
      set_as(h, a);
      cycle();
      reads = ptw_reads;
      run_op(h, pv, 1'b0, r);
      pass(r.last == DST_OK && r.first == DST_OK && ptw_reads == reads,
           "entry of the first address space lost on a switch without a fence");

      // A satp write that keeps the ASID and moves the root, in any cycle of a miss's way
      for (int off = 0; off < 5; off++) begin
        act_flush = h;
        sfence(h, 1'b0, 0, 1'b0, 0);
        cycle();
        void'(add_op(h, pv, 1'b0, 3, 1'b1, 16'd0));
        for (int n = 0; n < 50; n++) begin
          cycle();
          if (dops.size() != 0 && dops[0].st == S_WAIT) break;
        end
        cycles(off);
        ctx[h].root = pt.roots[h][b2];
        act_flush   = h;
        sfence(h, 1'b0, 0, 1'b0, 0);
        cycle();
        quiesce();
        run_op(h, pv, 1'b0, r);
        pass(r.last == DST_OK, $sformatf(
             "satp write %0d cycles after a miss left a stale translation", off));
        ctx[h].root = pt.roots[h][a];
        act_flush   = h;
        sfence(h, 1'b0, 0, 1'b0, 0);
        cycle();
      end
    end

    // A single flip in a DTLB entry is caught by parity and refetched
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    inj_arm = 1'b1;
    inj_double = 1'b0;
    inj_target = ARRAY_DTLB;
    inj_bit0 = rng.range(0, 27);
    inj_bit1 = 8'd0;
    n_evt = evts_of(ARRAY_DTLB);
    run_op(h, pv, 1'b0, r);
    pass(!inj_arm, "DTLB injection not applied");
    pass(r.last == DST_OK, "DTLB parity error not retried as a miss");
    pass(evts_of(ARRAY_DTLB) == n_evt + 1 && evts[$].hart == h && evts[$].addr[38:12] == pv[38:12],
         "DTLB parity event missing or wrong");

    // A single flip anywhere in the entry never gives a wrong translation
    for (int k = 0; k < 3; k++) begin
      act_flush = h;
      sfence(h, 1'b0, 0, 1'b0, 0);
      cycle();
      inj_arm = 1'b1;
      inj_double = 1'b0;
      inj_target = ARRAY_DTLB;
      inj_bit0 = rng.range(0, 82);
      run_op(h, pv, rng.pct(50), r);
      run_op(h, pv, 1'b0, r);
      run_op(h, pv, 1'b0, r);
      pass(!inj_arm, "DTLB injection not applied");
    end

    // A single flip in the L2 TLB is caught when the ITLB misses into it
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    inj_arm = 1'b1;
    inj_double = 1'b0;
    inj_target = ARRAY_L2TLB;
    inj_bit0 = rng.range(0, 27);
    n_evt = evts_of(ARRAY_L2TLB);
    run_op(h, pv, 1'b0, r);
    pass(!inj_arm, "L2 TLB injection not applied");
    run_fetch(h, pv, result, perr);
    pass(result == 1, $sformatf("fetch after an L2 TLB flip ended with %0d", result));
    pass(evts_of(ARRAY_L2TLB) == n_evt + 1 && evts[$].addr[38:12] == pv[38:12],
         "L2 TLB parity event missing or wrong");

    // A single flip in the ITLB is caught there
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    inj_arm = 1'b1;
    inj_double = 1'b0;
    inj_target = ARRAY_ITLB;
    inj_bit0 = rng.range(0, 27);
    run_fetch(h, pv, result, perr);
    pass(!inj_arm, "ITLB injection not applied");
    pass(result == 1 && perr, "ITLB parity error not caught and refetched");

    // A double flip lies outside the parity scheme: only the flip itself and the recovery are checked
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    inj_arm = 1'b1;
    inj_double = 1'b1;
    inj_target = ARRAY_DTLB;
    inj_bit0 = rng.range(0, 13);
    inj_bit1 = rng.range(14, 27);
    corrupt_page[{h[0], pv[38:12]}] = 1'b1;
    n_evt = evts_of(ARRAY_DTLB);
    run_op(h, pv, 1'b0, r);
    pass(!inj_arm, "double injection not applied");
    $display(
        "%s: double flip in a DTLB entry of hart %0d: parity events %0d, result %0d, address %h",
        NAME, h, evts_of(ARRAY_DTLB) - n_evt, r.first, r.pa);
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    corrupt_page.delete({h[0], pv[38:12]});
    run_op(h, pv, 1'b0, r);
    pass(r.last == DST_OK, "no recovery after a double flip and a fence");
    $display("%s: directed checks of hart %0d done at cycle %0d", NAME, h, cyc);
    gen_on   = g_on;
    fetch_on = f_on;
    kills_on = k_on;
  endtask

  // S mode with an open PMP and an empty DTLB, for the directed sequences below
  task automatic prepare(int h);
    pmp_open(h);
    ctx[h].priv = PRV_S;
    ctx[h].mprv = 1'b0;
    ctx[h].sum = 1'b0;
    ctx[h].mxr = 1'b0;
    ctx[h].sv39 = 1'b1;
    ra[h] = 1'b0;
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
  endtask

  // A page whose leaf has the given low PTE bits and PPN, at level 0 (4 KiB), 1 (2 MiB) or
  // 2 (1 GiB), in a root slot that maps nothing yet, with its path held by the L1D
  function automatic bit custom_page(int h, int a, int level, bit [9:0] flags, bit [43:0] ppn,
                                     output bit [40:0] va);
    longint unsigned root = longint'(pt.roots[h][a]) << 12;
    longint unsigned path[$];
    longint unsigned t1;
    longint unsigned t0;
    bit [63:0] p = 64'd0;
    int v2 = -1;
    int v1 = rng.range(0, 511);
    int v0 = rng.range(0, 511);
    for (int k = 0; k < 512 && v2 < 0; k++) begin
      int c = rng.range(0, 511);
      if (c != gvpn2[h] && mem.rd(root + c * 8) == 0) v2 = c;
    end
    if (v2 < 0) return 1'b0;
    p[53:10] = ppn;
    p[9:0]   = flags;
    if (level == 2) begin
      mem.wr(root + v2 * 8, p);
    end else begin
      t1 = pt.alloc_table();
      mem.wr(root + v2 * 8, pt.pointer(t1, 1'b0));
      if (level == 1) begin
        mem.wr(t1 + v1 * 8, p);
      end else begin
        t0 = pt.alloc_table();
        mem.wr(t1 + v1 * 8, pt.pointer(t0, 1'b0));
        mem.wr(t0 + v0 * 8, p);
      end
    end
    va = pt.va_of(v2, v1, v0);
    pt.walk_path(h, pt.roots[h][a], va, path);
    foreach (path[k]) mem.cold_line.delete(path[k] >> 6);
    return 1'b1;
  endfunction

  // Privilege state of one directed case
  function automatic void set_priv(int h, int priv, bit sum, bit mxr, bit mprv, int mpp);
    ctx[h].priv = priv;
    ctx[h].sum  = sum;
    ctx[h].mxr  = mxr;
    ctx[h].mprv = mprv;
    ctx[h].mpp  = mpp;
    act_flush   = h;
  endfunction

  // Run one data access and compare its cause (0 for a translation) with the expected one
  task automatic expect_data(int h, bit [40:0] va, bit store, int want, string name);
    dres_t r;
    run_op(h, va, store, r);
    if (want == 0) begin
      pass(r.last == DST_OK, $sformatf(
           "%s: hart %0d va %h store %0b ended with %0d, cause %0d",
           name,
           h,
           va,
           store,
           r.last,
           r.cause
           ));
    end else begin
      pass(r.last == DST_FAULT && r.cause == want, $sformatf(
           "%s: hart %0d va %h store %0b ended with %0d, cause %0d, expected cause %0d",
           name,
           h,
           va,
           store,
           r.last,
           r.cause,
           want
           ));
    end
  endtask

  // Compare the line that a cause 24 answer named with the poisoned PTE's address
  function automatic void expect_line(bit [33:0] line, longint unsigned pte, string name);
    pass(line == pte[39:6], $sformatf("%s: answer names line %h, PTE at %h", name, line, pte));
  endfunction

  task automatic expect_fetch(int h, bit [40:0] va, int want, string name);
    int result;
    bit perr;
    run_fetch(h, va, result, perr);
    if (want == 0) begin
      pass(result == 1, $sformatf("%s: hart %0d fetch %h ended with %0d", name, h, va, result));
    end else begin
      pass(result == 2 && fops[h].cause == want, $sformatf(
           "%s: hart %0d fetch %h ended with %0d, cause %0d, expected cause %0d",
           name,
           h,
           va,
           result,
           fops[h].cause,
           want
           ));
    end
  endtask

  // One directed case per rule of S and U translation: Svade, U pages and SUM, MXR, MPRV,
  // superpage alignment, the 40-bit physical address and PMP on the walk's PTE reads
  localparam bit [9:0] PTE_VRWXAD = 10'h0CF;
  localparam bit [9:0] PTE_BIT_R = 10'h002;
  localparam bit [9:0] PTE_BIT_W = 10'h004;
  localparam bit [9:0] PTE_BIT_X = 10'h008;
  localparam bit [9:0] PTE_BIT_U = 10'h010;
  localparam bit [9:0] PTE_BIT_A = 10'h040;
  localparam bit [9:0] PTE_BIT_D = 10'h080;

  task automatic priv_checks(int h);
    int a = cur_as[h];
    bit [40:0] va;
    bit [43:0] ppn = 44'h0C_0000 + rng.range(0, 'hFFFF);
    bit g_on = gen_on;
    bit f_on = fetch_on;
    bit k_on = kills_on;
    bit ok = 1'b1;

    quiesce();
    gen_on   = 1'b0;
    fetch_on = 1'b0;
    kills_on = 1'b0;
    prepare(h);
    $display("%s: privilege checks of hart %0d at cycle %0d", NAME, h, cyc);

    // Fault a clear A on every access and a clear D on stores
    ok &= custom_page(h, a, 0, PTE_VRWXAD & ~PTE_BIT_A, ppn, va);
    expect_data(h, va, 1'b0, 13, "load with A clear");
    expect_data(h, va, 1'b1, 15, "store with A clear");
    expect_fetch(h, va, 12, "fetch with A clear");
    ok &= custom_page(h, a, 0, PTE_VRWXAD & ~PTE_BIT_D, ppn, va);
    expect_data(h, va, 1'b0, 0, "load with D clear");
    expect_data(h, va, 1'b1, 15, "store with D clear");
    expect_fetch(h, va, 0, "fetch with D clear");
    ok &= custom_page(h, a, 0, PTE_VRWXAD & ~PTE_BIT_W, ppn, va);
    expect_data(h, va, 1'b1, 15, "store to a read-only page");
    ok &= custom_page(h, a, 0, PTE_VRWXAD & ~PTE_BIT_X, ppn, va);
    expect_fetch(h, va, 12, "fetch from a page without X");

    // Give U pages to U mode, and to S mode only for data with SUM
    ok &= custom_page(h, a, 0, PTE_VRWXAD | PTE_BIT_U, ppn, va);
    expect_data(h, va, 1'b0, 13, "S load from a U page without SUM");
    expect_data(h, va, 1'b1, 15, "S store to a U page without SUM");
    set_priv(h, PRV_S, 1'b1, 1'b0, 1'b0, PRV_U);
    cycle();
    expect_data(h, va, 1'b0, 0, "S load from a U page with SUM");
    expect_data(h, va, 1'b1, 0, "S store to a U page with SUM");
    expect_fetch(h, va, 12, "S fetch from a U page with SUM");
    set_priv(h, PRV_U, 1'b0, 1'b0, 1'b0, PRV_U);
    cycle();
    expect_data(h, va, 1'b0, 0, "U load from a U page");
    expect_fetch(h, va, 0, "U fetch from a U page");
    ok &= custom_page(h, a, 0, PTE_VRWXAD, ppn, va);
    expect_data(h, va, 1'b0, 13, "U load from an S page");
    expect_data(h, va, 1'b1, 15, "U store to an S page");
    expect_fetch(h, va, 12, "U fetch from an S page");

    // MXR lets loads read pages that are only executable
    set_priv(h, PRV_S, 1'b0, 1'b0, 1'b0, PRV_U);
    cycle();
    ok &= custom_page(h, a, 0, PTE_VRWXAD & ~(PTE_BIT_R | PTE_BIT_W), ppn, va);
    expect_data(h, va, 1'b0, 13, "load from an execute-only page without MXR");
    expect_fetch(h, va, 0, "fetch from an execute-only page");
    set_priv(h, PRV_S, 1'b0, 1'b1, 1'b0, PRV_U);
    cycle();
    expect_data(h, va, 1'b0, 0, "load from an execute-only page with MXR");
    expect_data(h, va, 1'b1, 15, "store to an execute-only page with MXR");

    // Translate M-mode loads and stores with MPP under MPRV
    set_priv(h, PRV_M, 1'b0, 1'b0, 1'b1, PRV_S);
    cycle();
    ok &= custom_page(h, a, 0, PTE_VRWXAD, ppn, va);
    expect_data(h, va, 1'b0, 0, "M load with MPRV and MPP S");
    set_priv(h, PRV_M, 1'b0, 1'b0, 1'b1, PRV_U);
    cycle();
    expect_data(h, va, 1'b0, 13, "M load with MPRV and MPP U from an S page");
    set_priv(h, PRV_M, 1'b0, 1'b0, 1'b1, PRV_M);
    cycle();
    expect_data(h, {1'b0, 40'h00_9000_0010}, 1'b0, 0, "M load with MPRV and MPP M is bare");
    expect_data(h, {1'b1, 40'h00_9000_0010}, 1'b0, 5, "bare load above the physical address");
    set_priv(h, PRV_S, 1'b0, 1'b0, 1'b0, PRV_U);
    cycle();

    // Translate aligned superpages and fault misaligned ones
    ok &= custom_page(h, a, 1, PTE_VRWXAD, ppn & ~44'h1FF, va);
    expect_data(h, va, 1'b0, 0, "aligned 2 MiB page");
    ok &= custom_page(h, a, 1, PTE_VRWXAD, (ppn & ~44'h1FF) | 44'h100, va);
    expect_data(h, va, 1'b0, 13, "misaligned 2 MiB page");
    expect_fetch(h, va, 12, "fetch from a misaligned 2 MiB page");
    ok &= custom_page(h, a, 2, PTE_VRWXAD, 44'h40_0000, va);
    expect_data(h, va, 1'b0, 0, "aligned 1 GiB page");
    ok &= custom_page(h, a, 2, PTE_VRWXAD, 44'h40_0200, va);
    expect_data(h, va, 1'b1, 15, "misaligned 1 GiB page");

    // Fault physical addresses above bit 39 after the permission checks
    ok &= custom_page(h, a, 0, PTE_VRWXAD, ppn | 44'h100_0000_0000 >> 12, va);
    expect_data(h, va, 1'b0, 5, "load from a leaf above the physical address");
    expect_data(h, va, 1'b1, 7, "store to a leaf above the physical address");
    expect_fetch(h, va, 1, "fetch from a leaf above the physical address");
    ok &= custom_page(h, a, 0, PTE_VRWXAD & ~PTE_BIT_A, ppn | 44'h100_0000_0000 >> 12, va);
    expect_data(h, va, 1'b0, 13, "page fault before the access fault of a wide leaf");
    begin
      longint unsigned path[$];
      bit [63:0] p;
      ok &= custom_page(h, a, 0, PTE_VRWXAD, ppn, va);
      pt.walk_path(h, pt.roots[h][a], va, path);
      p = mem.rd(path[1]);
      p[53:10] = p[53:10] | 44'h10_0000_0000;
      mem.wr(path[1], p);
      expect_data(h, va, 1'b0, 5, "table pointer above the physical address");
      expect_fetch(h, va, 1, "fetch through a table pointer above the physical address");
    end

    // Check PTE reads as S-mode loads and the leaf's page at TG
    begin
      longint unsigned path[$];
      longint unsigned table_pa;
      ok &= custom_page(h, a, 0, PTE_VRWXAD, ppn, va);
      pt.walk_path(h, pt.roots[h][a], va, path);
      table_pa = path[2] & ~64'hFFF;
      wait_walks(h);
      act_pmp = 1'b1;
      act_pmp_hart = h;
      act_pmp_csr = 'h3B0;
      act_pmp_data = (table_pa >> 2) | 'h1FF;
      cycle();
      act_pmp = 1'b1;
      act_pmp_hart = h;
      act_pmp_csr = 'h3A0;
      act_pmp_data = 64'h18;
      cycle();
      act_flush = h;
      sfence(h, 1'b0, 0, 1'b0, 0);
      cycle();
      expect_data(h, va, 1'b0, 5, "load whose PTE read PMP denies");
      expect_data(h, va, 1'b1, 7, "store whose PTE read PMP denies");
      expect_fetch(h, va, 1, "fetch whose PTE read PMP denies");
      wait_walks(h);
      act_pmp = 1'b1;
      act_pmp_hart = h;
      act_pmp_csr = 'h3B0;
      act_pmp_data = ((longint'(ppn) << 12) >> 2) | 'h1FF;
      cycle();
      act_pmp = 1'b1;
      act_pmp_hart = h;
      act_pmp_csr = 'h3A0;
      act_pmp_data = 64'h19;
      cycle();
      act_flush = h;
      sfence(h, 1'b0, 0, 1'b0, 0);
      cycle();
      expect_data(h, va, 1'b0, 0, "load from a page that PMP lets S read");
      expect_data(h, va, 1'b1, 7, "store to a page that PMP lets S only read");
      pmp_open(h);
    end

    // A poisoned PTE ends the walk with cause 24 for every access type and fills nothing, and
    // every answer names the line of that PTE
    begin
      longint unsigned path[$];
      ok &= custom_page(h, a, 0, PTE_VRWXAD, ppn, va);
      pt.walk_path(h, pt.roots[h][a], va, path);
      mem.poison_word[path[2]>>3] = 1'b1;
      data_fault_line[h] = '0;
      expect_data(h, va, 1'b0, 24, "load whose leaf PTE is poisoned");
      expect_line(data_fault_line[h], path[2], "load whose leaf PTE is poisoned");
      data_fault_line[h] = '0;
      expect_data(h, va, 1'b1, 24, "store whose leaf PTE is poisoned");
      expect_line(data_fault_line[h], path[2], "store whose leaf PTE is poisoned");
      fetch_fault_line[h] = '0;
      expect_fetch(h, va, 24, "fetch whose leaf PTE is poisoned");
      expect_line(fetch_fault_line[h], path[2], "fetch whose leaf PTE is poisoned");
      mem.poison_word.delete(path[2] >> 3);
      expect_data(h, va, 1'b0, 0, "load once the leaf PTE is written whole");
      ok &= custom_page(h, a, 0, PTE_VRWXAD, ppn, va);
      pt.walk_path(h, pt.roots[h][a], va, path);
      mem.poison_word[path[0]>>3] = 1'b1;
      fetch_fault_line[h] = '0;
      expect_fetch(h, va, 24, "fetch whose root PTE is poisoned");
      expect_line(fetch_fault_line[h], path[0], "fetch whose root PTE is poisoned");
      data_fault_line[h] = '0;
      expect_data(h, va, 1'b1, 24, "store whose root PTE is poisoned");
      expect_line(data_fault_line[h], path[0], "store whose root PTE is poisoned");
      mem.poison_word.delete(path[0] >> 3);
      expect_data(h, va, 1'b1, 0, "store once the root PTE is written whole");
    end

    // The root in satp above bit 39, and addresses that are not canonical
    begin
      bit [43:0] root = ctx[h].root;
      ok &= custom_page(h, a, 0, PTE_VRWXAD, ppn, va);
      ctx[h].root = root | 44'h1000_0000;
      act_flush   = h;
      sfence(h, 1'b0, 0, 1'b0, 0);
      cycle();
      expect_data(h, va, 1'b0, 5, "satp root above the physical address");
      ctx[h].root = root;
      act_flush   = h;
      sfence(h, 1'b0, 0, 1'b0, 0);
      cycle();
      expect_data(h, va, 1'b0, 0, "satp root restored");
      va[40:39] = ~{2{va[38]}};
      expect_data(h, va, 1'b0, 13, "address that is not canonical");
      expect_fetch(h, va, 12, "fetch from an address that is not canonical");
    end

    pass(ok, $sformatf("privilege checks of hart %0d found no room for their pages", h));
    $display("%s: privilege checks of hart %0d done at cycle %0d", NAME, h, cyc);
    gen_on   = g_on;
    fetch_on = f_on;
    kills_on = k_on;
  endtask

  // Wait for a set of directed requests to end
  task automatic wait_ops(int ids[$], int limit);
    for (int n = 0; n < limit; n++) begin
      bit busy = 1'b0;
      foreach (ids[k]) if (find_op(ids[k]) >= 0) busy = 1'b1;
      if (!busy) break;
      cycle();
    end
  endtask

  // Two harts (one in st1) cycle loads over 48 fresh pages, more than the 32 DTLB entries hold,
  // so that fills keep evicting entries while answered requesters replay, 0 to THRASH_REPLAY
  // cycles after the answer. Every load must end translated after at most one RETRY answer and
  // within THRASH_BOUND cycles of its issue.
  localparam int THRASH_PAGES = 48;
  localparam int THRASH_LOADS = 1200;
  localparam int THRASH_LIVE = 16;
  localparam int THRASH_REPLAY = 60;
  localparam int THRASH_BOUND = 400;

  task automatic thrash();
    bit [40:0] pages[$];
    int page_hart[$];
    int live[$];
    int done_ids[$];
    int issued = 0;
    int late = 0;
    int retried = 0;
    int worst = 0;
    int most_retries = 0;
    int fetches = 0;
    int unsigned fetch_retries = fetch_retry_n;
    bit g_on = gen_on;
    bit f_on = fetch_on;
    bit k_on = kills_on;

    quiesce();
    gen_on   = 1'b0;
    fetch_on = 1'b0;
    kills_on = 1'b0;
    for (int h = 0; h < NH; h++) prepare(h);
    replay_max = THRASH_REPLAY;
    for (int k = 0; k < THRASH_PAGES; k++) begin
      automatic int h = k % NH;
      bit [40:0] va;
      if (good_page(h, cur_as[h], 1'b0, va)) begin
        pages.push_back({va[40:12], 12'd0});
        page_hart.push_back(h);
      end
    end
    pass(pages.size() == THRASH_PAGES, $sformatf(
         "thrash found %0d of %0d pages", pages.size(), THRASH_PAGES));
    $display("%s: DTLB thrash over %0d pages of %0d harts at cycle %0d", NAME, pages.size(), NH,
             cyc);

    // Keep THRASH_LIVE loads in flight, each to a random page of the pool, and a fetch of
    // every hart to a page of its own
    for (int n = 0; n < 40 * THRASH_LOADS && (issued < THRASH_LOADS || live.size() != 0); n++) begin
      for (int f = 0; f < NH; f++) begin
        if (issued < THRASH_LOADS && fops[f].st == F_IDLE) begin
          automatic int pick = rng.range(0, THRASH_PAGES / NH - 1) * NH + f;
          fops[f].st = F_LOOK;
          fops[f].va = pages[pick] + 16 * rng.range(0, 255);
          fops[f].retries = 0;
          fops[f].delay = 0;
          fops[f].since = cyc;
          fops[f].directed = 1'b0;
          fops[f].perr_seen = 1'b0;
          fops[f].flips_born = evts.size() + inj_dones;
          fetches++;
        end
      end
      for (int k = live.size() - 1; k >= 0; k--) begin
        if (find_op(live[k]) < 0) begin
          done_ids.push_back(live[k]);
          live.delete(k);
        end
      end
      while (issued < THRASH_LOADS && live.size() < THRASH_LIVE) begin
        automatic int pick = rng.range(0, pages.size() - 1);
        automatic
        int
        id = add_op(
            page_hart[pick], pages[pick] + 8 * rng.range(0, 511), 1'b0, 3, 1'b1, 16'd0
        );
        if (id < 0) break;
        live.push_back(id);
        issued++;
      end
      cycle();
    end
    pass(live.size() == 0, $sformatf("thrash: %0d loads never ended", live.size()));
    foreach (live[k]) begin
      automatic int i = find_op(live[k]);
      if (i >= 0) begin
        fail($sformatf(
             "thrash: hart %0d va %h issued at cycle %0d never ended",
             dops[i].hart,
             dops[i].va,
             dres[live[k]].born
             ));
        retire_op(i, -2, -2, 0, 0);
      end
    end

    // Every load ends translated, after at most one RETRY, within the bound
    foreach (done_ids[k]) begin
      automatic dres_t r = dres[done_ids[k]];
      automatic int wait_cycles = int'(r.ended - r.born);
      pass(r.last == DST_OK, $sformatf(
           "thrash: load %0d ended with %0d, cause %0d", done_ids[k], r.last, r.cause));
      pass(r.retries <= 1, $sformatf(
           "thrash: load %0d issued at cycle %0d missed again after %0d RETRY answers",
           done_ids[k],
           r.born,
           r.retries
           ));
      pass(wait_cycles <= THRASH_BOUND, $sformatf(
           "thrash: load %0d issued at cycle %0d waited %0d cycles, bound %0d",
           done_ids[k],
           r.born,
           wait_cycles,
           THRASH_BOUND
           ));
      if (wait_cycles > THRASH_BOUND) late++;
      if (r.retries > 0) retried++;
      if (wait_cycles > worst) worst = wait_cycles;
      if (r.retries > most_retries) most_retries = r.retries;
    end
    $display(
        "%s: DTLB thrash ended at cycle %0d: %0d loads, %0d answered RETRY, at most %0d RETRY answers and %0d cycles for one load, %0d over the bound",
        NAME, cyc, done_ids.size(), retried, most_retries, worst, late);
    $display("%s: ITLB beside it: %0d fetches, %0d answered RETRY", NAME, fetches,
             fetch_retry_n - fetch_retries);
    pass(fetch_retry_n - fetch_retries > THRASH_LOADS / 40,
         "thrash: too few fetches went through a walk or the L2 TLB");
    pass(retried > THRASH_LOADS / 4, "thrash: too few loads went through a walk or the L2 TLB");
    replay_max = 3;
    gen_on = g_on;
    fetch_on = f_on;
    kills_on = k_on;
  endtask

  // The ITLB keeps the entry that answered a fetch until that fetch looks again, however many
  // fills the other hart makes meanwhile. Hart 0's fetch is held after its RETRY answer while
  // hart 1 fetches from more pages than the ITLB holds.
  localparam int ITLB_PIN_PAGES = 40;
  localparam int ITLB_PIN_FETCHES = 96;

  task automatic itlb_pin();
    bit [40:0] p0;
    bit [40:0] q[$];
    int result;
    bit perr;
    int fills = 0;
    bit g_on = gen_on;
    bit f_on = fetch_on;
    bit k_on = kills_on;

    if (NH < 2) begin
      $display("%s: ITLB pin check skipped: it needs a second hart to fill the ITLB", NAME);
      return;
    end
    quiesce();
    gen_on   = 1'b0;
    fetch_on = 1'b0;
    kills_on = 1'b0;
    for (int h = 0; h < NH; h++) prepare(h);
    if (!good_page(0, cur_as[0], 1'b0, p0)) fail("ITLB pin check found no page for hart 0");
    for (int k = 0; k < ITLB_PIN_PAGES; k++) begin
      bit [40:0] v;
      if (!good_page(1, cur_as[1], 1'b0, v)) fail("ITLB pin check found no pages for hart 1");
      q.push_back(v);
    end

    // Hart 0 misses, walks and is answered RETRY, then holds its lookup
    fops[0].st = F_LOOK;
    fops[0].va = p0 & ~41'hF;
    fops[0].retries = 0;
    fops[0].delay = 0;
    fops[0].since = cyc;
    fops[0].directed = 1'b1;
    fops[0].result = 0;
    fops[0].perr_seen = 1'b0;
    fops[0].flips_born = evts.size() + inj_dones;
    for (int n = 0; n < 2000 && fops[0].st != F_WAIT; n++) cycle();
    fetch_hold[0] = 1'b1;
    for (int n = 0; n < 2000 && fops[0].retries == 0 && fops[0].st != F_IDLE; n++) cycle();
    pass(fops[0].retries == 1 && fops[0].st == F_LOOK,
         "ITLB pin check: hart 0 was not answered RETRY");

    // Hart 1 cycles over more pages than the ITLB holds
    for (int k = 0; k < ITLB_PIN_FETCHES; k++) begin
      int answers = fetch_retry_n;
      run_fetch(1, q[k%ITLB_PIN_PAGES], result, perr);
      pass(result == 1, $sformatf("ITLB pin check: hart 1 fetch %0d ended with %0d", k, result));
      if (fetch_retry_n != answers) fills++;
    end
    pass(fills > ITLB_PIN_PAGES, $sformatf("ITLB pin check: only %0d fills by hart 1", fills));

    // Hart 0 looks again and must hit
    fetch_hold[0] = 1'b0;
    for (int n = 0; n < 2000 && fops[0].st != F_IDLE; n++) cycle();
    pass(fops[0].result == 1 && fops[0].retries == 1, $sformatf(
         "ITLB pin check: hart 0 fetch ended with %0d after %0d RETRY answers",
         fops[0].result,
         fops[0].retries
         ));
    fops[0].directed = 1'b0;
    $display("%s: ITLB kept hart 0's entry over %0d fills of hart 1", NAME, fills);
    gen_on   = g_on;
    fetch_on = f_on;
    kills_on = k_on;
  endtask

  // Fill a DTLB entry with one flipped bit and no lookup of it: its requester is flushed while
  // the walk runs, and the walk fills all the same
  task automatic plant_flip(int h, bit [40:0] va);
    int id;
    int i;
    inj_arm = 1'b1;
    inj_double = 1'b0;
    inj_target = ARRAY_DTLB;
    inj_bit0 = rng.range(0, 27);
    inj_bit1 = 8'd0;
    id = add_op(h, va, 1'b0, 3, 1'b1, 16'd0);
    for (int n = 0; n < 200; n++) begin
      i = find_op(id);
      if (i < 0 || dops[i].st == S_WAIT) break;
      cycle();
    end
    i = find_op(id);
    pass(i >= 0 && dops[i].st == S_WAIT, $sformatf("hart %0d va %h did not wait for a walk", h, va
         ));

    // Flush once the walk has read its first PTE
    for (int n = 0; n < 200; n++) begin
      if ((ptw_out[0].busy && ptw_out[0].hart == h) || (ptw_out[1].busy && ptw_out[1].hart == h))
        break;
      cycle();
    end
    pass(inj_arm && find_op(id) >= 0, $sformatf("hart %0d va %h: walk ended before the flush", h, va
         ));
    act_flush = h;
    cycle();
    for (int n = 0; n < 500 && inj_arm; n++) cycle();
    pass(!inj_arm, $sformatf("DTLB injection for hart %0d va %h not applied", h, va));
    wait_walks(h);
  endtask

  function automatic bit has_evt(int h, bit [40:0] va, int from);
    for (int k = from; k < evts.size(); k++) begin
      if (evts[k].array == ARRAY_DTLB && evts[k].hart == h && evts[k].addr[38:12] == va[38:12])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Two DTLB parity errors found in one cycle, one on each port: both are reported, both
  // entries invalidated and both loads retried as misses. A bad entry that both ports find in
  // one cycle is one error and is reported once.
  task automatic parity_pair();
    bit [40:0] va[2];
    int hs[2];
    int ids[$];
    int n_evt;
    bit g_on = gen_on;
    bit f_on = fetch_on;
    bit k_on = kills_on;

    quiesce();
    gen_on   = 1'b0;
    fetch_on = 1'b0;
    kills_on = 1'b0;
    for (int h = 0; h < NH; h++) prepare(h);
    for (int k = 0; k < 2; k++) begin
      hs[k] = k % NH;
      if (!good_page(hs[k], cur_as[hs[k]], 1'b0, va[k])) begin
        fail("parity pair found no suitable pages");
        gen_on   = g_on;
        fetch_on = f_on;
        kills_on = k_on;
        return;
      end
    end
    va[0][11:0] = 12'd0;
    va[1][11:0] = 12'd0;
    plant_flip(hs[0], va[0]);
    plant_flip(hs[1], va[1]);

    // Both lookups in one cycle, port 0 and port 1
    n_evt = evts.size();
    ids.push_back(add_op(hs[0], va[0], 1'b0, 3, 1'b1, 16'd0));
    ids.push_back(add_op(hs[1], va[1], 1'b0, 3, 1'b1, 16'd0));
    wait_ops(ids, 3000);
    cycles(4);
    pass(
        dres[ids[0]].first_cyc == dres[ids[1]].first_cyc && dres[ids[0]].first != DST_OK &&
         dres[ids[1]].first != DST_OK,
        "parity pair: the two lookups did not miss in one cycle");
    pass(dres[ids[0]].last == DST_OK && dres[ids[1]].last == DST_OK,
         "parity pair: a load with a parity error was not retried to a translation");
    pass(evts.size() - n_evt == 2, $sformatf(
         "parity pair: %0d parity events for two errors in one cycle", evts.size() - n_evt));
    pass(has_evt(hs[0], va[0], n_evt) && has_evt(hs[1], va[1], n_evt),
         "parity pair: an event names the wrong hart or page");
    $display("%s: two DTLB parity errors in one cycle gave %0d events", NAME, evts.size() - n_evt);

    // One bad entry that both ports find in one cycle
    act_flush = hs[0];
    sfence(hs[0], 1'b0, 0, 1'b0, 0);
    cycle();
    plant_flip(hs[0], va[0]);
    n_evt = evts.size();
    ids.delete();
    ids.push_back(add_op(hs[0], va[0], 1'b0, 3, 1'b1, 16'd0));
    ids.push_back(add_op(hs[0], va[0] + 8, 1'b0, 3, 1'b1, 16'd0));
    wait_ops(ids, 3000);
    cycles(4);
    pass(
        dres[ids[0]].first_cyc == dres[ids[1]].first_cyc &&
         dres[ids[0]].last == DST_OK && dres[ids[1]].last == DST_OK,
        "parity pair: a bad entry found by both ports was not retried to a translation");
    pass(evts.size() - n_evt == 1 && has_evt(hs[0], va[0], n_evt), $sformatf(
         "parity pair: %0d parity events for one bad entry found by both ports", evts.size() - n_evt
         ));

    // Port 1 finds a third error in the next cycle, while its first event still waits. The
    // error is held and its load replays, and the event goes out when the lookup comes again.
    begin
      bit [40:0] vh[3];
      bit [40:0] vd;
      int hh[3];
      dres_t r;
      for (int k = 0; k < 3; k++) begin
        hh[k] = k % NH;
        if (!good_page(hh[k], cur_as[hh[k]], 1'b0, vh[k])) fail("parity hold found no pages");
        vh[k][11:0] = 12'd0;
      end
      if (!good_page(0, cur_as[0], 1'b0, vd)) fail("parity hold found no pages");
      run_op(0, vd, 1'b0, r);
      for (int k = 0; k < 3; k++) plant_flip(hh[k], vh[k]);
      n_evt = evts.size();
      ids.delete();
      ids.push_back(add_op(hh[0], vh[0], 1'b0, 3, 1'b1, 16'd0));
      ids.push_back(add_op(hh[1], vh[1], 1'b0, 3, 1'b1, 16'd0));
      ids.push_back(add_op(0, vd, 1'b0, 3, 1'b1, 16'd0));
      ids.push_back(add_op(hh[2], vh[2], 1'b0, 3, 1'b1, 16'd0));
      wait_ops(ids, 3000);
      cycles(4);
      pass(
          dres[ids[0]].first_cyc == dres[ids[1]].first_cyc &&
           dres[ids[3]].first_cyc == dres[ids[0]].first_cyc + 1 && dres[ids[2]].first == DST_OK,
          "parity hold: the lookups did not meet as planned");
      pass(dres[ids[3]].first == DST_REPLAY, $sformatf(
           "parity hold: the third error gave status %0d, not a replay", dres[ids[3]].first));
      foreach (ids[k]) begin
        pass(dres[ids[k]].last == DST_OK, $sformatf(
             "parity hold: load %0d ended with %0d", k, dres[ids[k]].last));
      end
      pass(evts.size() - n_evt == 3 && has_evt(hh[0], vh[0], n_evt) && has_evt(hh[1], vh[1], n_evt
           ) && has_evt(hh[2], vh[2], n_evt), $sformatf(
           "parity hold: %0d parity events for three errors", evts.size() - n_evt));
      $display("%s: three DTLB parity errors over two cycles gave %0d events", NAME,
               evts.size() - n_evt);
    end
    gen_on   = g_on;
    fetch_on = f_on;
    kills_on = k_on;
  endtask

  // Reset with requests in flight; the bench takes the state that reset gives
  task automatic reset_unit(int n);
    act_reset = n;
    do cycle(); while (act_reset > 0);
    cycle();
  endtask

  // PMP that allows every access of the hart
  task automatic pmp_open(int h);
    wait_walks(h);
    act_pmp = 1'b1;
    act_pmp_hart = h;
    act_pmp_csr = 'h3BF;
    act_pmp_data = 64'h3F_FFFF_FFFF;
    cycle();
    act_pmp = 1'b1;
    act_pmp_hart = h;
    act_pmp_csr = 'h3A0;
    act_pmp_data = 64'd0;
    cycle();
    act_pmp = 1'b1;
    act_pmp_hart = h;
    act_pmp_csr = 'h3A2;
    act_pmp_data = 64'h1F00_0000_0000_0000;
    cycle();
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
  endtask

  // Bring a hart from reset to S mode with a PMP that allows its tables
  task automatic setup_hart(int h);
    frozen[h] = 1'b1;
    pmp_config(h, 1'b0);
    random_ctx(h);
    ctx[h].priv = PRV_S;
    set_as(h, 0);
    act_flush = h;
    sfence(h, 1'b0, 0, 1'b0, 0);
    cycle();
    frozen[h] = 1'b0;
  endtask

  initial begin
    done_o = 1'b0;
    checks = 0;
    errors = 0;
    worst_retries = 0;
    fetch_retry_n = 0;
    cyc = 0;
    next_id = 0;
    rng = new(SEED);
    mem = new();
    pmp = new();
    pmp.reset();
    pt = new(mem, rng, 64'h10_0000_0000);
    for (int a = 0; a < 4; a++) asids[a] = rng.range(1, 65535);
    for (int h = 0; h < NH; h++) begin
      pt.build_hart(h, SEED * 7 + 3);
      gvpn2[h] = pt.gvpn2[h];
    end
    gen_on = 1'b0;
    fetch_on = 1'b0;
    kills_on = 1'b0;
    max_ops = 10;
    replay_max = 3;
    p_flush = 4;
    p_brk = 3;
    p_cross = 4;
    p_ready = 85;
    inj_arm = 1'b0;
    inj_double = 1'b0;
    inj_target = 3'd7;
    inj_bit0 = 8'd0;
    inj_bit1 = 8'd0;
    fe_pmp_hart = 1'b0;
    fe_pmp_block = 36'd0;
    pmp_rd_hart = 1'b0;
    pmp_rd_addr = 12'd0;
    it_lk_hart = 1'b0;
    it_lk_vpage = 29'd0;
    itw_req_hart = 1'b0;
    itw_req_vpn = 27'd0;
    d_hart = '0;
    d_vpage = '0;
    d_addr = '0;
    d_size = '0;
    d_store = '0;
    d_rob = '0;
    d_mask = '0;
    rst_n = 1'b0;
    act_flush = -1;
    act_brk_tag = -1;
    act_rd_csr = -1;
    itw_owner = -1;
    it_ex_hart = -1;
    ex_id[0] = -1;
    ex_id[1] = -1;
    reset_unit(3);
    for (int h = 0; h < NH; h++) setup_hart(h);

    gen_on   = 1'b1;
    fetch_on = 1'b1;
    kills_on = 1'b1;
    for (int e = 0; e < EPOCHS; e++) begin
      automatic int h = rng.range(0, NH - 1);
      automatic int pick = rng.range(0, 99);
      if (e == EPOCHS / 3) begin
        for (int d = 0; d < NH; d++) directed(d);
        for (int d = 0; d < NH; d++) priv_checks(d);
        thrash();
        itlb_pin();
        parity_pair();
      end
      if (e == EPOCHS / 2) begin
        $display("%s: reset with requests in flight at cycle %0d", NAME, cyc);
        reset_unit(2);
        for (int d = 0; d < NH; d++) setup_hart(d);
      end
      if (pick < 15) begin
        act_flush = h;
        random_ctx(h);
        cycle();
      end else if (pick < 40) begin
        act_flush = h;
        set_as(h, rng.range(0, pt.n_as - 1));
        ctx[h].sv39 = rng.pct(90);
        if (rng.pct(30)) sfence(h, 1'b0, 0, 1'b0, 0);
        cycle();
      end else if (pick < 80) begin
        for (int k = 0; k < 4; k++) begin
          modify_pte(h);
          cycles(rng.range(5, 60));
        end
      end else begin
        frozen[h] = 1'b1;
        act_flush = h;
        cycle();
        wait_walks(h);
        pmp_config(h, e > EPOCHS / 2);
        act_flush = h;
        sfence(h, 1'b0, 0, 1'b0, 0);
        cycle();
        frozen[h] = 1'b0;
      end
      cycles(rng.range(300, 700));
      $display("%s: epoch %0d at cycle %0d, %0d checks, %0d errors", NAME, e, cyc, checks, errors);
    end
    quiesce();
    $display(
        "%s: DTLB results %0d translated, %0d faults, %0d waits; answers %0d retry, %0d fault, %0d INV",
        NAME, tg_ok, tg_fault, tg_wait, ans_retry, ans_fault, ans_inv);
    $display(
        "%s: %0d PTE reads (%0d no-miss), %0d waiting requests killed, %0d injections, %0d parity events",
        NAME, ptw_reads, ptw_reads_nomiss, kills_waiting, inj_dones, evts.size());
    $display("%s: at most %0d RETRY answers for one access", NAME, worst_retries);
    pass(tg_ok > 100 && tg_fault > 100 && ans_fault > 20 && ans_retry > 100 && kills_waiting > 5,
         "traffic too thin");
    done_o = 1'b1;
  end

  assign checks_o = checks;
  assign errors_o = errors;

endmodule
