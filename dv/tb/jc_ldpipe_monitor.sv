// Load pipe monitor

module jc_ldpipe_monitor #(
    parameter int NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    running_i,
    ra_mode_i,
    mq_rdy_i,
    mq_kind_i,
    mq_hart_i,
    mq_gnt0_i,
    mq_gnt1_i,
    slot_req_i,
    tg_valid_i,
    tg_load_i,
    tg_inj_i,
    tg_hart_i,
    tg_out_i,
    tg_wk_i,
    tg_to_dc_i,
    tg_inv_i,
    tg_cross_i,
    tg_tlb_i,
    tg_barrier_i,
    tg_sswait_i,
    tg_sta_now_i,
    dc_tg_valid_i,
    dc_tg_bank_i,
    dc_busy_next_i,
    dc_set_clash_i,
    dc_p4_clash_i,
    dc_mp0_op_i,
    dc_mp1_valid_i,
    dc_mp1_op_i,
    dc_mp1_wr_i,
    da_valid_i,
    da_hart_i,
    da_ra_i,
    da_status_i,
    da_fwd_stall_i,
    da_full_fwd_i,
    da_part_fwd_i,
    da_terr_i,
    da_hit_i,
    da_lost_i,
    da_mo_i,
    mshr_busy_i,
    pf_busy_i
);

  `include "jc_params.vh"

  localparam int NH = NUM_HARTS;
  localparam int NQ = IQ_MEM_N;

  // Codes as in the unit definition files of jc_iq, jc_lsu and jc_dc
  localparam logic [1:0] KM_LOAD = 2'd0;
  localparam logic [2:0] TO_CACHE = 3'd0;
  localparam logic [2:0] TO_EXC = 3'd1;
  localparam logic [2:0] TO_RPL = 3'd2;
  localparam logic [2:0] TO_INV = 3'd4;
  localparam logic [2:0] WK_DATA = 3'd1;
  localparam logic [2:0] WK_GONE = 3'd2;
  localparam logic [1:0] DST_OK = 2'd0;
  localparam logic [1:0] DST_FAULT = 2'd1;
  localparam logic [1:0] DST_WAIT = 2'd2;
  localparam logic [2:0] DC_LD_HIT = 3'd0;
  localparam logic [2:0] DC_LD_MISS = 3'd1;
  localparam logic [2:0] DC_LD_REPLAY = 3'd2;
  localparam logic [2:0] DC_LD_INV = 3'd3;
  localparam logic [1:0] DC_MO_OK = 2'd0;
  localparam logic [2:0] DC_OP_INSTALL = 3'd0;
  localparam logic [2:0] DC_OP_DRAIN = 3'd6;
  localparam logic [2:0] DC_OP_WALK = 3'd7;

  input logic clk_i;
  input logic rst_ni;
  input bit running_i[NH];
  input logic [NH-1:0] ra_mode_i;
  input logic [NQ-1:0] mq_rdy_i;
  input logic [2*NQ-1:0] mq_kind_i;
  input logic [NQ*HART_W-1:0] mq_hart_i;
  input logic [NQ-1:0] mq_gnt0_i;
  input logic [NQ-1:0] mq_gnt1_i;
  input logic [1:0] slot_req_i;
  input logic [1:0] tg_valid_i;
  input logic [1:0] tg_load_i;
  input logic [1:0] tg_inj_i;
  input logic [2*HART_W-1:0] tg_hart_i;
  input logic [5:0] tg_out_i;
  input logic [5:0] tg_wk_i;
  input logic [1:0] tg_to_dc_i;
  input logic [1:0] tg_inv_i;
  input logic [1:0] tg_cross_i;
  input logic [3:0] tg_tlb_i;
  input logic [1:0] tg_barrier_i;
  input logic [1:0] tg_sswait_i;
  input logic [1:0] tg_sta_now_i;
  input logic [1:0] dc_tg_valid_i;
  input logic [5:0] dc_tg_bank_i;
  input logic [7:0] dc_busy_next_i;
  input logic [1:0] dc_set_clash_i;
  input logic dc_p4_clash_i;
  input logic [2:0] dc_mp0_op_i;
  input logic dc_mp1_valid_i;
  input logic [2:0] dc_mp1_op_i;
  input logic [7:0] dc_mp1_wr_i;
  input logic [1:0] da_valid_i;
  input logic [2*HART_W-1:0] da_hart_i;
  input logic [1:0] da_ra_i;
  input logic [5:0] da_status_i;
  input logic [1:0] da_fwd_stall_i;
  input logic [1:0] da_full_fwd_i;
  input logic [1:0] da_part_fwd_i;
  input logic [1:0] da_terr_i;
  input logic [1:0] da_hit_i;
  input logic [1:0] da_lost_i;
  input logic [3:0] da_mo_i;
  input logic [4:0] mshr_busy_i;
  input logic [4:0] pf_busy_i;

  // Events counted per pipe and per hart of the load
  typedef enum int {
    E_ISSUE,
    E_INJECT,
    E_TG_RA,
    E_TG_INV_SRC,
    E_RPL_CROSS,
    E_RPL_TLB_WAIT,
    E_RPL_TLB_OTHER,
    E_RPL_BARRIER,
    E_RPL_SSWAIT,
    E_RPL_STA_NOW,
    E_RPL_FWD_DATA,
    E_RPL_FWD_GONE,
    E_TG_INV,
    E_TG_EXC,
    E_TG_OTHER,
    E_DC_HIT,
    E_DC_FWD,
    E_DC_MISS,
    E_DC_INV_MISS,
    E_DC_INV_NO_MSHR,
    E_DC_RPL_FWD_STALL,
    E_DC_RPL_ECC,
    E_DC_RPL_BANK_INSTALL,
    E_DC_RPL_BANK_DRAIN,
    E_DC_RPL_BANK_WALK,
    E_DC_RPL_BANK_MAIN_OTHER,
    E_DC_RPL_BANK_P4,
    E_DC_RPL_SET,
    E_DC_RPL_PART_FWD,
    E_DC_RPL_MSHR,
    E_DC_OTHER,
    E_COUNT
  } event_e;

  string names[E_COUNT] = '{
      "issued from the memory queue",
      "replay injected by jc_lsu",
      "  of these, hart in runahead",
      "INV source, no access",
      "TG replay: page crossing",
      "TG replay: DTLB miss, walk wait",
      "TG replay: DTLB replay",
      "TG replay: older atomic barrier",
      "TG replay: store-set wait",
      "TG replay: store address in TG beside",
      "TG replay: store data not ready",
      "TG replay: partial cover, store must leave",
      "TG INV (runahead)",
      "TG exception",
      "TG other (I/O)",
      "DC hit",
      "DC full forward",
      "DC miss, waits on an MSHR",
      "DC INV, runahead miss",
      "  of these, no MSHR allocated",
      "DC replay: forwarding stall",
      "DC replay: tag error",
      "DC replay: bank, fill install or victim",
      "DC replay: bank, store drain",
      "DC replay: bank, walk read",
      "DC replay: bank, other main pipe op",
      "DC replay: bank, P4 load of another line",
      "DC replay: set tag change or lock",
      "DC replay: partial forward",
      "DC replay: no MSHR (busy, full)",
      "DC other"
  };

  longint unsigned cycles[NH];
  longint unsigned count[2][NH][E_COUNT];
  longint unsigned rdy_cycles[NH];
  longint unsigned rdy_entries[NH];
  longint unsigned rdy_waiting[NH];
  longint unsigned lost_other[NH];
  longint unsigned lost_other_ra[NH];
  longint unsigned lost_slot[NH];
  longint unsigned lost_old_own[NH];
  longint unsigned mshr_sum;
  longint unsigned pf_sum;
  longint unsigned mshr_full;
  longint unsigned all_cycles;

  // Cause of a lost bank, kept from TG into DA
  int bank_cause_q[2];

  initial begin
    for (int h = 0; h < NH; h++) begin
      cycles[h] = 0;
      rdy_cycles[h] = 0;
      rdy_entries[h] = 0;
      rdy_waiting[h] = 0;
      lost_other[h] = 0;
      lost_other_ra[h] = 0;
      lost_slot[h] = 0;
      lost_old_own[h] = 0;
      for (int p = 0; p < 2; p++) for (int e = 0; e < E_COUNT; e++) count[p][h][e] = 0;
    end
    mshr_sum = 0;
    pf_sum = 0;
    mshr_full = 0;
    all_cycles = 0;
  end

  // Classify a bank loss from the main pipe's op that holds the bank
  function automatic int main_cause(int bank);
    logic [2:0] op;
    op = (dc_mp1_valid_i && dc_mp1_wr_i[bank]) ? dc_mp1_op_i : dc_mp0_op_i;
    if (op == DC_OP_INSTALL) return E_DC_RPL_BANK_INSTALL;
    if (op == DC_OP_DRAIN) return E_DC_RPL_BANK_DRAIN;
    if (op == DC_OP_WALK) return E_DC_RPL_BANK_WALK;
    return E_DC_RPL_BANK_MAIN_OTHER;
  endfunction

  always @(posedge clk_i)
    if (rst_ni) begin
      int gh[2];
      bit got[NH];
      bit other_ra[NH];

      // Bank cause at TG, seen with the load in DA
      for (int p = 0; p < 2; p++)
      if (dc_tg_valid_i[p]) begin
        int bank;
        bank = int'(dc_tg_bank_i[p*3+:3]);
        if (dc_set_clash_i[p]) bank_cause_q[p] = E_DC_RPL_SET;
        else if (dc_busy_next_i[bank]) bank_cause_q[p] = main_cause(bank);
        else if (p == 1 && dc_p4_clash_i) bank_cause_q[p] = E_DC_RPL_BANK_P4;
        else bank_cause_q[p] = E_DC_OTHER;
      end

      all_cycles++;
      mshr_sum += mshr_busy_i;
      pf_sum += pf_busy_i;
      mshr_full += (mshr_busy_i >= 16);

      // Memory queue: ready loads and who took the pipes
      for (int h = 0; h < NH; h++) begin
        got[h] = 1'b0;
        other_ra[h] = 1'b0;
        for (int g = 0; g < NH; g++) if (g != h && ra_mode_i[g]) other_ra[h] = 1'b1;
      end
      gh[0] = -1;
      gh[1] = -1;
      for (int e = 0; e < NQ; e++) begin
        if (mq_gnt0_i[e]) gh[0] = int'(mq_hart_i[e*HART_W+:HART_W]);
        if (mq_gnt1_i[e]) gh[1] = int'(mq_hart_i[e*HART_W+:HART_W]);
      end
      for (int p = 0; p < 2; p++) if (gh[p] >= 0) got[gh[p]] = 1'b1;
      for (int h = 0; h < NH; h++)
      if (running_i[h]) begin
        int ready;
        int waiting;
        ready = 0;
        waiting = 0;
        cycles[h]++;
        for (int e = 0; e < NQ; e++)
        if (mq_rdy_i[e] && mq_kind_i[e*2+:2] == KM_LOAD && int'(mq_hart_i[e*HART_W+:HART_W]) == h) begin
          ready++;
          if (!mq_gnt0_i[e] && !mq_gnt1_i[e]) waiting++;
        end
        rdy_entries[h] += ready;
        rdy_waiting[h] += waiting;
        if (ready != 0) rdy_cycles[h]++;
        if (waiting != 0) begin
          bit other_took;
          other_took = 1'b0;
          for (int p = 0; p < 2; p++) if (gh[p] >= 0 && gh[p] != h) other_took = 1'b1;
          if (other_took) begin
            lost_other[h]++;
            if (other_ra[h]) lost_other_ra[h]++;
          end else if (slot_req_i != 2'b00) lost_slot[h]++;
          else lost_old_own[h]++;
        end
      end

      // jc_lsu TG outcome of each load
      for (int p = 0; p < 2; p++)
      if (tg_valid_i[p] && tg_load_i[p]) begin
        int h;
        logic [2:0] out;
        logic [2:0] wk;
        int ev;
        h = int'(tg_hart_i[p*HART_W+:HART_W]);
        out = tg_out_i[p*3+:3];
        wk = tg_wk_i[p*3+:3];
        if (h < NH && running_i[h]) begin
          count[p][h][tg_inj_i[p] ? E_INJECT : E_ISSUE]++;
          if (ra_mode_i[h]) count[p][h][E_TG_RA]++;
          ev = -1;
          if (tg_inv_i[p]) ev = E_TG_INV_SRC;
          else if (out == TO_RPL) begin
            if (tg_cross_i[p]) ev = E_RPL_CROSS;
            else if (tg_tlb_i[p*2+:2] == DST_WAIT) ev = E_RPL_TLB_WAIT;
            else if (tg_tlb_i[p*2+:2] != DST_OK && tg_tlb_i[p*2+:2] != DST_FAULT) ev = E_RPL_TLB_OTHER;
            else if (tg_barrier_i[p]) ev = E_RPL_BARRIER;
            else if (tg_sswait_i[p]) ev = E_RPL_SSWAIT;
            else if (tg_sta_now_i[p]) ev = E_RPL_STA_NOW;
            else if (wk == WK_DATA) ev = E_RPL_FWD_DATA;
            else if (wk == WK_GONE) ev = E_RPL_FWD_GONE;
            else ev = E_TG_OTHER;
          end else if (out == TO_INV) ev = E_TG_INV;
          else if (out == TO_EXC) ev = E_TG_EXC;
          else if (out != TO_CACHE) ev = E_TG_OTHER;
          if (ev >= 0) count[p][h][ev]++;
        end
      end

      // jc_dc DA outcome of each load
      for (int p = 0; p < 2; p++)
      if (da_valid_i[p]) begin
        int h;
        logic [2:0] st;
        int ev;
        h = int'(da_hart_i[p*HART_W+:HART_W]);
        st = da_status_i[p*3+:3];
        if (h < NH && running_i[h]) begin
          ev = E_DC_OTHER;
          if (st == DC_LD_HIT) ev = da_full_fwd_i[p] ? E_DC_FWD : E_DC_HIT;
          else if (st == DC_LD_MISS) ev = E_DC_MISS;
          else if (st == DC_LD_INV) begin
            ev = E_DC_INV_MISS;
            if (da_mo_i[p*2+:2] != DC_MO_OK) count[p][h][E_DC_INV_NO_MSHR]++;
          end else if (st == DC_LD_REPLAY) begin
            if (da_fwd_stall_i[p]) ev = E_DC_RPL_FWD_STALL;
            else if (da_terr_i[p]) ev = E_DC_RPL_ECC;
            else if (da_hit_i[p] && da_lost_i[p]) ev = bank_cause_q[p];
            else if (da_part_fwd_i[p]) ev = E_DC_RPL_PART_FWD;
            else ev = E_DC_RPL_MSHR;
          end
          count[p][h][ev]++;
        end
      end
    end

  // Print one table per hart, both pipes side by side
  final begin
    $display("ldpipe: average MSHRs busy %0.2f, prefetch MSHRs %0.2f, cycles with all 16 busy %0d",
             all_cycles == 0 ? 0.0 : real'(mshr_sum) / real'(all_cycles),
             all_cycles == 0 ? 0.0 : real'(pf_sum) / real'(all_cycles), mshr_full);
    for (int h = 0; h < NH; h++) begin
      $display("ldpipe: hart %0d, %0d cycles", h, cycles[h]);
      $display("ldpipe: hart %0d   memory queue: cycles with a ready load %0d, ready load entries %0d, not selected %0d",
               h, rdy_cycles[h], rdy_entries[h], rdy_waiting[h]);
      $display("ldpipe: hart %0d   cycles with a ready load not selected: other hart took a pipe %0d", h,
               lost_other[h]);
      $display("ldpipe: hart %0d     of these, other hart in runahead %0d", h, lost_other_ra[h]);
      $display("ldpipe: hart %0d   cycles with a ready load not selected: replay slot held a pipe %0d", h,
               lost_slot[h]);
      $display("ldpipe: hart %0d   cycles with a ready load not selected: own older ops took the pipes %0d",
               h, lost_old_own[h]);
      for (int e = 0; e < E_COUNT; e++)
      if (count[0][h][e] + count[1][h][e] != 0)
        $display("ldpipe: hart %0d   %-44s P4 %8d  P5 %8d", h, names[e], count[0][h][e], count[1][h][e]);
    end
  end

endmodule

bind jc_core jc_ldpipe_monitor #(
    .NUM_HARTS(NUM_HARTS)
) u_ldpipe_monitor (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    .running_i(u_slot_monitor.running),
    .ra_mode_i(ra_active),
    .mq_rdy_i(u_iq.qm_rdy),
    .mq_kind_i(u_iq.qm_kind),
    .mq_hart_i(u_iq.u_qm.u_queue.iq_hart_q),
    .mq_gnt0_i(u_iq.u_qm.iq_gnt0),
    .mq_gnt1_i(u_iq.u_qm.iq_gnt1),
    .slot_req_i(lsu_slot_req),
    .tg_valid_i({u_lsu.g_pipe[1].u_pipe.tg_alive, u_lsu.g_pipe[0].u_pipe.tg_alive}),
    .tg_load_i({u_lsu.g_pipe[1].u_pipe.tg_load, u_lsu.g_pipe[0].u_pipe.tg_load}),
    .tg_inj_i({u_lsu.g_pipe[1].u_pipe.tg_inj_q, u_lsu.g_pipe[0].u_pipe.tg_inj_q}),
    .tg_hart_i({u_lsu.g_pipe[1].u_pipe.tg_hart_q, u_lsu.g_pipe[0].u_pipe.tg_hart_q}),
    .tg_out_i({u_lsu.g_pipe[1].u_pipe.tgw_out_o, u_lsu.g_pipe[0].u_pipe.tgw_out_o}),
    .tg_wk_i({u_lsu.g_pipe[1].u_pipe.tgw_wk_o, u_lsu.g_pipe[0].u_pipe.tgw_wk_o}),
    .tg_to_dc_i({u_lsu.g_pipe[1].u_pipe.tg_to_dc, u_lsu.g_pipe[0].u_pipe.tg_to_dc}),
    .tg_inv_i({u_lsu.g_pipe[1].u_pipe.tg_inv_q, u_lsu.g_pipe[0].u_pipe.tg_inv_q}),
    .tg_cross_i({u_lsu.g_pipe[1].u_pipe.tg_cross, u_lsu.g_pipe[0].u_pipe.tg_cross}),
    .tg_tlb_i({u_lsu.g_pipe[1].u_pipe.dtlb_status_i, u_lsu.g_pipe[0].u_pipe.dtlb_status_i}),
    .tg_barrier_i({u_lsu.g_pipe[1].u_pipe.tg_barrier_q, u_lsu.g_pipe[0].u_pipe.tg_barrier_q}),
    .tg_sswait_i({u_lsu.g_pipe[1].u_pipe.tg_sswait_q, u_lsu.g_pipe[0].u_pipe.tg_sswait_q}),
    .tg_sta_now_i({u_lsu.g_pipe[1].u_pipe.tg_sta_now, u_lsu.g_pipe[0].u_pipe.tg_sta_now}),
    .dc_tg_valid_i(u_dc.ld_valid_i),
    .dc_tg_bank_i({u_dc.ld_paddr_i[PADDR_W+3+:3], u_dc.ld_paddr_i[3+:3]}),
    .dc_busy_next_i(u_dc.busy_next),
    .dc_set_clash_i(u_dc.set_clash),
    .dc_p4_clash_i(u_dc.p4_bank_clash),
    .dc_mp0_op_i(u_dc.u_mpipe.mp0_op),
    .dc_mp1_valid_i(u_dc.u_mpipe.mp1_v),
    .dc_mp1_op_i(u_dc.u_mpipe.mp1_op),
    .dc_mp1_wr_i(u_dc.u_mpipe.mp1_wr),
    .da_valid_i({u_dc.g_pipe[1].u_pipe.da_v_q, u_dc.g_pipe[0].u_pipe.da_v_q}),
    .da_hart_i({u_dc.g_pipe[1].u_pipe.da_hart_q, u_dc.g_pipe[0].u_pipe.da_hart_q}),
    .da_ra_i({u_dc.g_pipe[1].u_pipe.da_ra, u_dc.g_pipe[0].u_pipe.da_ra}),
    .da_status_i({u_dc.g_pipe[1].u_pipe.da_status, u_dc.g_pipe[0].u_pipe.da_status}),
    .da_fwd_stall_i({u_dc.g_pipe[1].u_pipe.da_fwd_stall_i, u_dc.g_pipe[0].u_pipe.da_fwd_stall_i}),
    .da_full_fwd_i({u_dc.g_pipe[1].u_pipe.da_full_fwd, u_dc.g_pipe[0].u_pipe.da_full_fwd}),
    .da_part_fwd_i({u_dc.g_pipe[1].u_pipe.da_part_fwd, u_dc.g_pipe[0].u_pipe.da_part_fwd}),
    .da_terr_i({u_dc.g_pipe[1].u_pipe.da_terr_q, u_dc.g_pipe[0].u_pipe.da_terr_q}),
    .da_hit_i({u_dc.g_pipe[1].u_pipe.da_hit_q, u_dc.g_pipe[0].u_pipe.da_hit_q}),
    .da_lost_i({u_dc.g_pipe[1].u_pipe.da_lost_q, u_dc.g_pipe[0].u_pipe.da_lost_q}),
    .da_mo_i({u_dc.g_pipe[1].u_pipe.da_mrsp_outcome_i, u_dc.g_pipe[0].u_pipe.da_mrsp_outcome_i}),
    .mshr_busy_i(u_dc.mshr_busy_o),
    .pf_busy_i(u_dc.pf_busy_o)
);
