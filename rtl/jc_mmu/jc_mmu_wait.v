// Requesters waiting for a translation

module jc_mmu_wait #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ra_active_i,
    al_valid_i,
    al_hart_i,
    al_vpn_i,
    al_store_i,
    al_rob_id_i,
    al_br_mask_i,
    al_ok_o,
    tg_seen_i,
    itw_req_valid_i,
    itw_req_ready_o,
    itw_req_hart_i,
    itw_req_vpn_i,
    itw_cancel_i,
    lk_valid_o,
    lk_ready_i,
    lk_idx_o,
    lk_hart_o,
    lk_vpn_o,
    lk_fetch_o,
    res_idx_i,
    res_ok_o,
    res_go_i,
    res_state_i,
    res_walker_i,
    walker_idle_i,
    walker_missed_i,
    walker_done_i,
    walker_fk_i,
    walker_stale_i,
    walker_line_i,
    walker_live_fetch_o,
    fill_dtlb_i,
    fill_idx_i,
    pin_o,
    ans_valid_o,
    ans_hart_o,
    ans_rob_id_o,
    ans_kind_o,
    ans_cause_o,
    ans_line_o,
    itw_rsp_valid_o,
    itw_rsp_hart_o,
    itw_rsp_fault_o,
    itw_rsp_cause_o,
    itw_rsp_line_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_mmu_defs.vh"

  localparam WAIT_N = WAIT_DATA_N + NUM_HARTS;
  localparam [WAIT_IDX_W-1:0] FETCH_BASE = WAIT_DATA_N;
  localparam [WAIT_IDX_W-1:0] LAST = WAIT_N - 1;
  localparam DTG_PORTS = 2;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  input wire [NUM_HARTS-1:0] ra_active_i;

  // DTLB misses from TG, already alive this cycle and with this cycle's mask update
  input wire [DTG_PORTS-1:0] al_valid_i;
  input wire [DTG_PORTS*HART_W-1:0] al_hart_i;
  input wire [DTG_PORTS*VPN_W-1:0] al_vpn_i;
  input wire [DTG_PORTS-1:0] al_store_i;
  input wire [DTG_PORTS*ROB_ID_W-1:0] al_rob_id_i;
  input wire [DTG_PORTS*BR_MASK_W-1:0] al_br_mask_i;
  output reg [DTG_PORTS-1:0] al_ok_o;

  // Lookups in TG that may be the replay of an answered requester (hart and ROB ID as above)
  input wire [DTG_PORTS-1:0] tg_seen_i;

  // ITLB misses, one per hart
  input wire itw_req_valid_i;
  output wire itw_req_ready_o;
  input wire [HART_W-1:0] itw_req_hart_i;
  input wire [VPN_W-1:0] itw_req_vpn_i;
  input wire [NUM_HARTS-1:0] itw_cancel_i;

  // L2 TLB lookup
  output wire lk_valid_o;
  input wire lk_ready_i;
  output wire [WAIT_IDX_W-1:0] lk_idx_o;
  output wire [HART_W-1:0] lk_hart_o;
  output wire [VPN_W-1:0] lk_vpn_o;
  output wire lk_fetch_o;

  // Outcome of that lookup, the next cycle
  input wire [WAIT_IDX_W-1:0] res_idx_i;
  output wire res_ok_o;
  input wire res_go_i;
  input wire [WS_W-1:0] res_state_i;
  input wire [WALKER_W-1:0] res_walker_i;

  // Walkers
  input wire walker_idle_i;
  input wire [WALKERS-1:0] walker_missed_i;
  input wire [WALKERS-1:0] walker_done_i;
  input wire [WALKERS*FK_W-1:0] walker_fk_i;
  input wire [WALKERS-1:0] walker_stale_i;
  input wire [WALKERS*LINE_ADDR_W-1:0] walker_line_i;
  output reg [WALKERS-1:0] walker_live_fetch_o;

  // DTLB fill of this cycle, and the entries that answered requesters have yet to use
  input wire fill_dtlb_i;
  input wire [L1_IDX_W-1:0] fill_idx_i;
  output reg [L1TLB_N-1:0] pin_o;

  // Answer to a data requester
  output wire ans_valid_o;
  output wire [HART_W-1:0] ans_hart_o;
  output wire [ROB_ID_W-1:0] ans_rob_id_o;
  output wire [ANS_W-1:0] ans_kind_o;
  output wire [CAUSE_W-1:0] ans_cause_o;
  output wire [LINE_ADDR_W-1:0] ans_line_o;

  // Answer to the front end
  output wire itw_rsp_valid_o;
  output wire [HART_W-1:0] itw_rsp_hart_o;
  output wire itw_rsp_fault_o;
  output wire [CAUSE_W-1:0] itw_rsp_cause_o;
  output wire [LINE_ADDR_W-1:0] itw_rsp_line_o;

  reg [WAIT_N*WS_W-1:0] state_q;
  reg [WAIT_N*HART_W-1:0] hart_q;
  reg [WAIT_N*VPN_W-1:0] vpn_q;
  reg [WAIT_N-1:0] store_q;
  reg [WAIT_N*ROB_ID_W-1:0] rob_q;
  reg [WAIT_N*BR_MASK_W-1:0] mask_q;
  reg [WAIT_N*WALKER_W-1:0] walker_q;
  reg [WAIT_N*ANS_W-1:0] kind_q;
  reg [WAIT_N*FK_W-1:0] fk_q;
  reg [WAIT_N*LINE_ADDR_W-1:0] line_q;
  reg [WAIT_N-1:0] pin_q;
  reg [WAIT_N*L1_IDX_W-1:0] pin_idx_q;
  reg [WAIT_IDX_W-1:0] rr_q;

  // Cause of a fault for the access kind
  function [CAUSE_W-1:0] cause_of;
    input fetch;
    input store;
    input [FK_W-1:0] fk;
    begin
      if (fk == FK_POISON) cause_of = CAUSE_LOAD_ECC;
      else if (fetch) cause_of = (fk == FK_PAGE) ? CAUSE_INSN_PAGE : CAUSE_INSN_ACCESS;
      else if (store) cause_of = (fk == FK_PAGE) ? CAUSE_STORE_PAGE : CAUSE_STORE_ACCESS;
      else cause_of = (fk == FK_PAGE) ? CAUSE_LOAD_PAGE : CAUSE_LOAD_ACCESS;
    end
  endfunction

  // Kills this cycle
  reg [WAIT_N-1:0] killed;
  reg [WAIT_N-1:0] busy;
  reg [WAIT_N-1:0] in_look;
  reg [WAIT_N-1:0] in_ans;
  reg [BR_MASK_W-1:0] kmask;
  integer i;
  integer fh;

  always @(*) begin
    for (i = 0; i < WAIT_N; i = i + 1) begin
      busy[i] = (state_q[i*WS_W+:WS_W] != WS_IDLE);
      in_look[i] = (state_q[i*WS_W+:WS_W] == WS_LOOK);
      in_ans[i] = (state_q[i*WS_W+:WS_W] == WS_ANS);
    end
    for (i = 0; i < WAIT_DATA_N; i = i + 1) begin
      kmask = mask_q[i*BR_MASK_W+:BR_MASK_W];
      killed[i] = (brk_valid_i && brk_mispredict_i && kmask[brk_tag_i]) ||
          (flush_valid_i && hart_q[i*HART_W+:HART_W] == flush_hart_i);
    end
    for (fh = 0; fh < NUM_HARTS; fh = fh + 1) begin
      killed[WAIT_DATA_N+fh] = (flush_valid_i && flush_hart_i == fh[HART_W-1:0]) ||
          itw_cancel_i[fh];
    end
  end

  // Waiter fields padded to a power of two, so that a slot number selects in range
  localparam SLOTS = 1 << WAIT_IDX_W;
  localparam PAD = SLOTS - WAIT_N;
  wire [SLOTS-1:0] busy_all = {{PAD{1'b1}}, busy};
  wire [SLOTS-1:0] killed_all = {{PAD{1'b0}}, killed};
  wire [SLOTS-1:0] store_all = {{PAD{1'b0}}, store_q};
  wire [SLOTS*WS_W-1:0] state_all = {{PAD * WS_W{1'b0}}, state_q};
  wire [SLOTS*HART_W-1:0] hart_all = {{PAD * HART_W{1'b0}}, hart_q};
  wire [SLOTS*VPN_W-1:0] vpn_all = {{PAD * VPN_W{1'b0}}, vpn_q};
  wire [SLOTS*ROB_ID_W-1:0] rob_all = {{PAD * ROB_ID_W{1'b0}}, rob_q};
  wire [SLOTS*ANS_W-1:0] kind_all = {{PAD * ANS_W{1'b0}}, kind_q};
  wire [SLOTS*FK_W-1:0] fk_all = {{PAD * FK_W{1'b0}}, fk_q};
  wire [SLOTS*LINE_ADDR_W-1:0] line_all = {{PAD * LINE_ADDR_W{1'b0}}, line_q};
  wire [MAX_HARTS-1:0] ra_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, ra_active_i};

  // Free data slots for the two TG ports, port 0 first
  reg [WAIT_IDX_W-1:0] free0;
  reg [WAIT_IDX_W-1:0] free1;
  reg [1:0] free_n;
  integer f;

  always @(*) begin
    free0  = {WAIT_IDX_W{1'b0}};
    free1  = {WAIT_IDX_W{1'b0}};
    free_n = 2'd0;
    for (f = 0; f < WAIT_DATA_N; f = f + 1) begin
      if (!busy[f] && free_n == 2'd1) begin
        free1  = f[WAIT_IDX_W-1:0];
        free_n = 2'd2;
      end
      if (!busy[f] && free_n == 2'd0) begin
        free0  = f[WAIT_IDX_W-1:0];
        free_n = 2'd1;
      end
    end
    al_ok_o[0] = al_valid_i[0] && (free_n != 2'd0);
    if (al_ok_o[0]) al_ok_o[1] = al_valid_i[1] && (free_n == 2'd2);
    else al_ok_o[1] = al_valid_i[1] && (free_n != 2'd0);
  end

  wire [WAIT_IDX_W-1:0] al_slot1 = al_ok_o[0] ? free1 : free0;

  // ITLB slot of the requesting hart
  wire [WAIT_IDX_W-1:0] itw_slot = FETCH_BASE + {{(WAIT_IDX_W - 1) {1'b0}}, (NUM_HARTS > 1) && itw_req_hart_i[0]};
  assign itw_req_ready_o = !busy_all[itw_slot] && !(flush_valid_i && flush_hart_i == itw_req_hart_i);
  wire itw_take = itw_req_valid_i && itw_req_ready_o;

  // Round-robin pick of a lookup
  reg [WAIT_IDX_W-1:0] lk_pick;
  reg lk_found;
  reg lk_found_hi;
  reg [WAIT_IDX_W-1:0] lk_pick_hi;
  integer l;

  always @(*) begin
    lk_pick = {WAIT_IDX_W{1'b0}};
    lk_pick_hi = {WAIT_IDX_W{1'b0}};
    lk_found = 1'b0;
    lk_found_hi = 1'b0;
    for (l = WAIT_N - 1; l >= 0; l = l - 1) begin
      if (in_look[l]) begin
        lk_pick  = l[WAIT_IDX_W-1:0];
        lk_found = 1'b1;
        if (l >= rr_q) begin
          lk_pick_hi  = l[WAIT_IDX_W-1:0];
          lk_found_hi = 1'b1;
        end
      end
    end
    if (lk_found_hi) lk_pick = lk_pick_hi;
  end

  assign lk_valid_o = lk_found;
  assign lk_idx_o   = lk_pick;
  assign lk_hart_o  = hart_all[lk_pick*HART_W+:HART_W];
  assign lk_vpn_o   = vpn_all[lk_pick*VPN_W+:VPN_W];
  assign lk_fetch_o = (lk_pick >= FETCH_BASE);
  wire lk_take = lk_found && lk_ready_i;

  assign res_ok_o = (state_all[res_idx_i*WS_W+:WS_W] == WS_L2);

  // Lowest data answer, lowest fetch answer
  reg [WAIT_IDX_W-1:0] ans_pick;
  reg ans_found;
  reg [WAIT_IDX_W-1:0] fa_pick;
  reg fa_found;
  integer a;

  always @(*) begin
    ans_pick  = {WAIT_IDX_W{1'b0}};
    ans_found = 1'b0;
    fa_pick   = FETCH_BASE;
    fa_found  = 1'b0;
    for (a = WAIT_N - 1; a >= 0; a = a - 1) begin
      if (in_ans[a] && a < WAIT_DATA_N) begin
        ans_pick  = a[WAIT_IDX_W-1:0];
        ans_found = 1'b1;
      end
      if (in_ans[a] && a >= WAIT_DATA_N) begin
        fa_pick  = a[WAIT_IDX_W-1:0];
        fa_found = 1'b1;
      end
    end
  end

  assign ans_valid_o = ans_found && !killed_all[ans_pick];
  assign ans_hart_o = hart_all[ans_pick*HART_W+:HART_W];
  assign ans_rob_id_o = rob_all[ans_pick*ROB_ID_W+:ROB_ID_W];
  assign ans_kind_o = kind_all[ans_pick*ANS_W+:ANS_W];
  assign ans_cause_o = cause_of(1'b0, store_all[ans_pick], fk_all[ans_pick*FK_W+:FK_W]);
  assign ans_line_o = line_all[ans_pick*LINE_ADDR_W+:LINE_ADDR_W];

  assign itw_rsp_valid_o = fa_found && !killed_all[fa_pick];
  assign itw_rsp_hart_o = hart_all[fa_pick*HART_W+:HART_W];
  assign itw_rsp_fault_o = (kind_all[fa_pick*ANS_W+:ANS_W] == ANS_FAULT);
  assign itw_rsp_cause_o = cause_of(1'b1, 1'b0, fk_all[fa_pick*FK_W+:FK_W]);
  assign itw_rsp_line_o = line_all[fa_pick*LINE_ADDR_W+:LINE_ADDR_W];

  // Walkers with a live fetch waiter
  reg [WALKER_W-1:0] wk;
  integer v;

  always @(*) begin
    walker_live_fetch_o = {WALKERS{1'b0}};
    for (v = WAIT_DATA_N; v < WAIT_N; v = v + 1) begin
      wk = walker_q[v*WALKER_W+:WALKER_W];
      if (state_q[v*WS_W+:WS_W] == WS_WALK) walker_live_fetch_o[wk] = 1'b1;
    end
  end

  // Replays of parked requesters reaching TG
  reg [WAIT_N-1:0] replayed;
  integer r;
  integer rp;

  always @(*) begin
    replayed = {WAIT_N{1'b0}};
    for (r = 0; r < WAIT_DATA_N; r = r + 1) begin
      for (rp = 0; rp < DTG_PORTS; rp = rp + 1) begin
        if (tg_seen_i[rp] && al_hart_i[rp*HART_W+:HART_W] == hart_q[r*HART_W+:HART_W] &&
            al_rob_id_i[rp*ROB_ID_W+:ROB_ID_W] == rob_q[r*ROB_ID_W+:ROB_ID_W]) begin
          replayed[r] = 1'b1;
        end
      end
    end
  end

  // DTLB entries pinned by answered data requesters
  integer pn;

  always @(*) begin
    pin_o = {L1TLB_N{1'b0}};
    for (pn = 0; pn < WAIT_DATA_N; pn = pn + 1) begin
      if (pin_q[pn]) pin_o[pin_idx_q[pn*L1_IDX_W+:L1_IDX_W]] = 1'b1;
    end
  end

  // Next state of every waiter
  reg [WAIT_N*WS_W-1:0] state_d;
  reg [WAIT_N*ANS_W-1:0] kind_d;
  reg [WAIT_N*FK_W-1:0] fk_d;
  reg [WAIT_N*LINE_ADDR_W-1:0] line_d;
  reg [WAIT_N*WALKER_W-1:0] walker_d;
  reg [WAIT_N-1:0] pin_d;
  reg [WAIT_N*L1_IDX_W-1:0] pin_idx_d;
  reg [WS_W-1:0] st;
  reg [WALKER_W-1:0] w;
  integer n;

  always @(*) begin
    state_d   = state_q;
    kind_d    = kind_q;
    fk_d      = fk_q;
    line_d    = line_q;
    walker_d  = walker_q;
    pin_d     = pin_q;
    pin_idx_d = pin_idx_q;
    for (n = 0; n < WAIT_N; n = n + 1) begin
      st = state_q[n*WS_W+:WS_W];
      w  = walker_q[n*WALKER_W+:WALKER_W];
      case (st)
        WS_LOOK: begin
          if (lk_take && lk_pick == n[WAIT_IDX_W-1:0]) state_d[n*WS_W+:WS_W] = WS_L2;
        end
        WS_L2: begin
          if (res_go_i && res_idx_i == n[WAIT_IDX_W-1:0]) begin
            state_d[n*WS_W+:WS_W] = res_state_i;
            walker_d[n*WALKER_W+:WALKER_W] = res_walker_i;
            kind_d[n*ANS_W+:ANS_W] = ANS_RETRY;
            fk_d[n*FK_W+:FK_W] = FK_NONE;
            // Pin the entry that an L2 TLB hit fills for a data requester
            if (res_state_i == WS_ANS && n < WAIT_DATA_N && fill_dtlb_i) begin
              pin_d[n] = 1'b1;
              pin_idx_d[n*L1_IDX_W+:L1_IDX_W] = fill_idx_i;
            end
          end
        end
        WS_WAITW: begin
          if (walker_idle_i) state_d[n*WS_W+:WS_W] = WS_LOOK;
        end
        WS_WALK: begin
          if (walker_done_i[w]) begin
            state_d[n*WS_W+:WS_W] = WS_ANS;
            if (walker_stale_i[w] || walker_fk_i[w*FK_W+:FK_W] == FK_NONE) begin
              kind_d[n*ANS_W+:ANS_W] = ANS_RETRY;
            end else begin
              kind_d[n*ANS_W+:ANS_W] = ANS_FAULT;
              fk_d[n*FK_W+:FK_W] = walker_fk_i[w*FK_W+:FK_W];
              // Keep the line of the PTE that failed, for the trap's error record
              line_d[n*LINE_ADDR_W+:LINE_ADDR_W] = walker_line_i[w*LINE_ADDR_W+:LINE_ADDR_W];
            end
            // A walk that ends without a fault or a fence fills in this very cycle
            if (n < WAIT_DATA_N && !walker_stale_i[w] && walker_fk_i[w*FK_W+:FK_W] == FK_NONE &&
                fill_dtlb_i) begin
              pin_d[n] = 1'b1;
              pin_idx_d[n*L1_IDX_W+:L1_IDX_W] = fill_idx_i;
            end
          end else if (n < WAIT_DATA_N && walker_missed_i[w] && ra_all[hart_q[n*HART_W+:HART_W]]) begin
            state_d[n*WS_W+:WS_W]  = WS_ANS;
            kind_d[n*ANS_W+:ANS_W] = ANS_INV;
          end
        end
        WS_ANS: begin
          if ((n < WAIT_DATA_N) ? (ans_pick == n[WAIT_IDX_W-1:0]) : (fa_pick == n[WAIT_IDX_W-1:0])) begin
            state_d[n*WS_W+:WS_W] = pin_q[n] ? WS_PARK : WS_IDLE;
          end
        end
        WS_PARK: begin
          if (replayed[n]) state_d[n*WS_W+:WS_W] = WS_IDLE;
        end
        default: ;
      endcase
      if (killed[n]) state_d[n*WS_W+:WS_W] = WS_IDLE;
      if (state_d[n*WS_W+:WS_W] == WS_IDLE) pin_d[n] = 1'b0;
    end

    // New requesters
    if (al_ok_o[0]) state_d[free0*WS_W+:WS_W] = WS_LOOK;
    if (al_ok_o[1]) state_d[al_slot1*WS_W+:WS_W] = WS_LOOK;
    if (itw_take) state_d[itw_slot*WS_W+:WS_W] = WS_LOOK;
  end

  // Branch masks lose the resolved bit
  wire [BR_MASK_W-1:0] brk_clear = (brk_valid_i && !brk_mispredict_i) ? ({{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i) :
      {BR_MASK_W{1'b0}};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {WAIT_N * WS_W{1'b0}};
      hart_q <= {WAIT_N * HART_W{1'b0}};
      vpn_q <= {WAIT_N * VPN_W{1'b0}};
      store_q <= {WAIT_N{1'b0}};
      rob_q <= {WAIT_N * ROB_ID_W{1'b0}};
      mask_q <= {WAIT_N * BR_MASK_W{1'b0}};
      walker_q <= {WAIT_N * WALKER_W{1'b0}};
      kind_q <= {WAIT_N * ANS_W{1'b0}};
      fk_q <= {WAIT_N * FK_W{1'b0}};
      line_q <= {WAIT_N * LINE_ADDR_W{1'b0}};
      pin_q <= {WAIT_N{1'b0}};
      pin_idx_q <= {WAIT_N * L1_IDX_W{1'b0}};
      rr_q <= {WAIT_IDX_W{1'b0}};
    end else begin
      state_q   <= state_d;
      kind_q    <= kind_d;
      fk_q      <= fk_d;
      line_q    <= line_d;
      walker_q  <= walker_d;
      pin_q     <= pin_d;
      pin_idx_q <= pin_idx_d;
      mask_q    <= mask_q & ~{WAIT_N{brk_clear}};
      if (lk_take) rr_q <= (lk_pick == LAST) ? {WAIT_IDX_W{1'b0}} : lk_pick + 1'b1;
      if (al_ok_o[0]) begin
        hart_q[free0*HART_W+:HART_W] <= al_hart_i[0+:HART_W];
        vpn_q[free0*VPN_W+:VPN_W] <= al_vpn_i[0+:VPN_W];
        store_q[free0] <= al_store_i[0];
        rob_q[free0*ROB_ID_W+:ROB_ID_W] <= al_rob_id_i[0+:ROB_ID_W];
        mask_q[free0*BR_MASK_W+:BR_MASK_W] <= al_br_mask_i[0+:BR_MASK_W];
      end
      if (al_ok_o[1]) begin
        hart_q[al_slot1*HART_W+:HART_W] <= al_hart_i[HART_W+:HART_W];
        vpn_q[al_slot1*VPN_W+:VPN_W] <= al_vpn_i[VPN_W+:VPN_W];
        store_q[al_slot1] <= al_store_i[1];
        rob_q[al_slot1*ROB_ID_W+:ROB_ID_W] <= al_rob_id_i[ROB_ID_W+:ROB_ID_W];
        mask_q[al_slot1*BR_MASK_W+:BR_MASK_W] <= al_br_mask_i[BR_MASK_W+:BR_MASK_W];
      end
      if (itw_take) begin
        hart_q[itw_slot*HART_W+:HART_W] <= itw_req_hart_i;
        vpn_q[itw_slot*VPN_W+:VPN_W] <= itw_req_vpn_i;
        store_q[itw_slot] <= 1'b0;
        rob_q[itw_slot*ROB_ID_W+:ROB_ID_W] <= {ROB_ID_W{1'b0}};
        mask_q[itw_slot*BR_MASK_W+:BR_MASK_W] <= {BR_MASK_W{1'b0}};
      end
    end
  end

endmodule
