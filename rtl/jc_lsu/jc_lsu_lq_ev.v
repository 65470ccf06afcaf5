// Load queue events

module jc_lsu_lq_ev #(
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
    head_valid_i,
    head_id_i,
    sta_valid_i,
    sta_sq_i,
    sta_pa_i,
    sta_bm_i,
    sq_old_i,
    lev_valid_i,
    lev_kind_i,
    lev_hart_i,
    lev_line_i,
    dans_valid_i,
    dans_hart_i,
    dans_rob_i,
    sq_v_i,
    sq_av_i,
    sq_dv_i,
    sq_atom_i,
    lq_v_i,
    lq_hart_i,
    lq_rob_i,
    lq_st_i,
    lq_exe_i,
    lq_twait_i,
    lq_mark_i,
    lq_msent_i,
    lq_wpend_i,
    lq_mask_i,
    lq_ra_i,
    lq_amo_i,
    lq_pa_i,
    lq_bm_i,
    lq_fwd_i,
    lq_fsq_i,
    lq_osq_i,
    lq_wk_i,
    lq_widx_i,
    lq_ssidx_i,
    lq_old_i,
    kill_o,
    at_head_o,
    ord_hit_o,
    tr_valid_o,
    tr_ssidx_o,
    tr_sq_o,
    dans_hit_o,
    rp_cand_o,
    io_cand_o,
    mk_valid_o,
    mk_idx_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam N = LQ_N;
  localparam W = LQ_IDX_W;
  localparam NH = NUM_HARTS;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus, runahead and ROB heads
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire [NH-1:0] ra_active_i;
  input wire [NH-1:0] head_valid_i;
  input wire [NH*ROB_ID_W-1:0] head_id_i;

  // Store address that passed TG, checked one cycle later
  input wire sta_valid_i;
  input wire [SQ_IDX_W-1:0] sta_sq_i;
  input wire [GRAN_W-1:0] sta_pa_i;
  input wire [BYTES_W-1:0] sta_bm_i;
  input wire [SQ_N*SQ_N-1:0] sq_old_i;

  // Line events and walk answers
  input wire [LEV_N-1:0] lev_valid_i;
  input wire [LEV_N-1:0] lev_kind_i;
  input wire [LEV_N*HART_W-1:0] lev_hart_i;
  input wire [LEV_N*LINE_ADDR_W-1:0] lev_line_i;
  input wire dans_valid_i;
  input wire [HART_W-1:0] dans_hart_i;
  input wire [ROB_ID_W-1:0] dans_rob_i;

  // Store queue state
  input wire [SQ_N-1:0] sq_v_i;
  input wire [SQ_N-1:0] sq_av_i;
  input wire [SQ_N-1:0] sq_dv_i;
  input wire [SQ_N-1:0] sq_atom_i;

  // Load queue state
  input wire [N-1:0] lq_v_i;
  input wire [N*HART_W-1:0] lq_hart_i;
  input wire [N*ROB_ID_W-1:0] lq_rob_i;
  input wire [N*LS_W-1:0] lq_st_i;
  input wire [N-1:0] lq_exe_i;
  input wire [N-1:0] lq_twait_i;
  input wire [N-1:0] lq_mark_i;
  input wire [N-1:0] lq_msent_i;
  input wire [N-1:0] lq_wpend_i;
  input wire [N*BR_MASK_W-1:0] lq_mask_i;
  input wire [N-1:0] lq_ra_i;
  input wire [N-1:0] lq_amo_i;
  input wire [N*GRAN_W-1:0] lq_pa_i;
  input wire [N*BYTES_W-1:0] lq_bm_i;
  input wire [N-1:0] lq_fwd_i;
  input wire [N*SQ_IDX_W-1:0] lq_fsq_i;
  input wire [N*SQ_N-1:0] lq_osq_i;
  input wire [N*WK_W-1:0] lq_wk_i;
  input wire [N*SQ_IDX_W-1:0] lq_widx_i;
  input wire [N*SSIT_W-1:0] lq_ssidx_i;
  input wire [N*N-1:0] lq_old_i;

  // Events of each entry
  output reg [N-1:0] kill_o;
  output reg [N-1:0] at_head_o;
  output reg [N-1:0] ord_hit_o;
  output reg tr_valid_o;
  output reg [SSIT_W-1:0] tr_ssidx_o;
  output wire [SQ_IDX_W-1:0] tr_sq_o;
  output reg [N-1:0] dans_hit_o;

  // Candidates, from flops only
  output reg [N-1:0] rp_cand_o;
  output reg [N-1:0] io_cand_o;
  output reg [NH-1:0] mk_valid_o;
  output reg [NH*W-1:0] mk_idx_o;

  // Per-hart inputs padded to the largest hart count, so that a hart selects in range
  wire [MAX_HARTS*(1)-1:0] head_valid_i_all = {
    {(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, head_valid_i
  };
  wire [MAX_HARTS*(ROB_ID_W)-1:0] head_id_i_all = {
    {(MAX_HARTS - NUM_HARTS) * (ROB_ID_W) {1'b0}}, head_id_i
  };
  wire [MAX_HARTS*(1)-1:0] ra_active_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, ra_active_i};

  // Reads by a store index see 32 entries; the eight past the SQ read as zero
  wire [32*(1)-1:0] sq_v_i_pad = {{(8 * (1)) {1'b0}}, sq_v_i};
  wire [32*(1)-1:0] sq_av_i_pad = {{(8 * (1)) {1'b0}}, sq_av_i};
  wire [32*(1)-1:0] sq_dv_i_pad = {{(8 * (1)) {1'b0}}, sq_dv_i};

  integer e;
  integer m;
  integer h;

  // Kill of each entry
  wire [BR_MASK_W-1:0] brk_bit = {{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i;
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      kill_o[e] = (brk_valid_i && brk_mispredict_i && ((lq_mask_i[e*BR_MASK_W+:BR_MASK_W] & brk_bit) != 0)) ||
          (flush_valid_i && (flush_hart_i == lq_hart_i[e*HART_W+:HART_W]));
    end
  end

  // Entry at its hart's ROB head
  reg [HART_W-1:0] hh;
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      hh = lq_hart_i[e*HART_W+:HART_W];
      at_head_o[e] = head_valid_i_all[hh] &&
          (head_id_i_all[hh*ROB_ID_W+:ROB_ID_W] == lq_rob_i[e*ROB_ID_W+:ROB_ID_W]);
    end
  end

  // Register the store address; a load in TG beside it replays, so a cycle later is in time
  reg sta_v_q;
  reg [SQ_IDX_W-1:0] sta_sq_q;
  reg [GRAN_W-1:0] sta_pa_q;
  reg [BYTES_W-1:0] sta_bm_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sta_v_q <= 1'b0;
    end else begin
      sta_v_q <= sta_valid_i;
    end
  end

  always @(posedge clk_i) begin
    sta_sq_q <= sta_sq_i;
    sta_pa_q <= sta_pa_i;
    sta_bm_q <= sta_bm_i;
  end

  assign tr_sq_o = sta_sq_q;

  // Stores younger than the store address: column s of the age matrix
  reg [31:0] young;
  reg [31:0] orow;
  always @* begin
    young = 32'd0;
    for (e = 0; e < SQ_N; e = e + 1) begin
      orow = {8'd0, sq_old_i[e*SQ_N+:SQ_N]};
      young[e] = orow[sta_sq_q];
    end
  end

  // Rule 2: a store address meets younger executed loads that did not take its data
  reg [N-1:0] sta_hit;
  reg [SQ_IDX_W-1:0] fsq;
  reg [31:0] srow;
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      fsq = lq_fsq_i[e*SQ_IDX_W+:SQ_IDX_W];
      srow = {8'd0, lq_osq_i[e*SQ_N+:SQ_N]};
      sta_hit[e] = sta_v_q && lq_v_i[e] && !lq_ra_i[e] && lq_exe_i[e] &&
          srow[sta_sq_q] && (lq_pa_i[e*GRAN_W+:GRAN_W] == sta_pa_q) &&
          ((lq_bm_i[e*BYTES_W+:BYTES_W] & sta_bm_q) != {BYTES_W{1'b0}}) &&
          !(lq_fwd_i[e] && sq_v_i_pad[fsq] && ((fsq == sta_sq_q) || young[fsq]));
    end
  end

  // Rule 3: the line left the L1D or took a store of the other hart. A load at its hart's ROB
  // head keeps its value when the line leaves, because no older load of the hart is left to read
  // newer data, and marking it would let a line that the L2 takes back after every fill hold the
  // head forever.
  reg [N-1:0] lev_hit;
  always @* begin
    lev_hit = {N{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      for (m = 0; m < LEV_N; m = m + 1) begin
        if (lev_valid_i[m] && lq_v_i[e] && !lq_ra_i[e] && lq_exe_i[e] &&
            (lq_pa_i[e*GRAN_W+3+:LINE_ADDR_W] == lev_line_i[m*LINE_ADDR_W+:LINE_ADDR_W]) &&
            (((lev_kind_i[m] == LEV_EVICT) && !at_head_o[e]) ||
             ((lev_kind_i[m] != LEV_EVICT) && (lev_hart_i[m*HART_W+:HART_W] != lq_hart_i[e*HART_W+:HART_W])))) begin
          lev_hit[e] = 1'b1;
        end
      end
    end
    ord_hit_o = sta_hit | lev_hit;
  end

  // Training pair of a store address: the lowest marked load
  always @* begin
    tr_valid_o = 1'b0;
    tr_ssidx_o = {SSIT_W{1'b0}};
    for (e = N - 1; e >= 0; e = e - 1) begin
      if (sta_hit[e]) begin
        tr_valid_o = 1'b1;
        tr_ssidx_o = lq_ssidx_i[e*SSIT_W+:SSIT_W];
      end
    end
  end

  // Walk answers to loads
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      dans_hit_o[e] = dans_valid_i && lq_v_i[e] && lq_twait_i[e] && !lq_amo_i[e] &&
          (lq_hart_i[e*HART_W+:HART_W] == dans_hart_i) &&
          (lq_rob_i[e*ROB_ID_W+:ROB_ID_W] == dans_rob_i);
    end
  end

  // Conditions a replayed load waits for
  reg [N-1:0] blocked;
  reg [SQ_IDX_W-1:0] wi;
  reg [31:0] wrow;
  reg w_live;
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      wi = lq_widx_i[e*SQ_IDX_W+:SQ_IDX_W];
      wrow = {8'd0, lq_osq_i[e*SQ_N+:SQ_N]};
      w_live = wrow[wi] && sq_v_i_pad[wi];
      case (lq_wk_i[e*WK_W+:WK_W])
        WK_DATA: blocked[e] = w_live && !sq_dv_i_pad[wi];
        WK_GONE: blocked[e] = w_live;
        WK_ADDR: blocked[e] = w_live && !sq_av_i_pad[wi];
        WK_TLB:  blocked[e] = lq_twait_i[e];
        WK_BAR:  blocked[e] = (lq_osq_i[e*SQ_N+:SQ_N] & sq_v_i & sq_atom_i) != {SQ_N{1'b0}};
        default: blocked[e] = 1'b0;
      endcase
    end
  end

  // Replay and I/O candidates; the picker drops one whose entry leaves in the pick cycle
  reg [HART_W-1:0] ch;
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      rp_cand_o[e] = lq_v_i[e] && (lq_st_i[e*LS_W+:LS_W] == LS_RPL) && !blocked[e];
      ch = lq_hart_i[e*HART_W+:HART_W];
      io_cand_o[e] = lq_v_i[e] && (lq_st_i[e*LS_W+:LS_W] == LS_IOW) && at_head_o[e] &&
          !ra_active_i_all[ch];
    end
  end

  // Oldest marked load of each hart that is not reported yet; a load still in flight or still owing
  // its INV write keeps its mark unreported, because jc_rob counts a mark as a completion
  reg [N-1:0] mk_cand;
  reg [N-1:0] mk_hot;
  integer b;
  always @* begin
    mk_valid_o = {NH{1'b0}};
    mk_idx_o   = {NH * W{1'b0}};
    for (h = 0; h < NH; h = h + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        mk_cand[e] = lq_v_i[e] && lq_mark_i[e] && !lq_msent_i[e] && (lq_st_i[e*LS_W+:LS_W] == LS_DONE) &&
            !lq_wpend_i[e] &&
            (lq_hart_i[e*HART_W+:HART_W] == h[HART_W-1:0]);
      end
      for (e = 0; e < N; e = e + 1) begin
        mk_hot[e] = mk_cand[e] && ((lq_old_i[e*N+:N] & mk_cand) == {N{1'b0}});
      end
      mk_valid_o[h] = (mk_cand != {N{1'b0}});
      for (b = 0; b < N; b = b + 1) begin
        if (mk_hot[b]) begin
          mk_idx_o[h*W+:W] = mk_idx_o[h*W+:W] | b[W-1:0];
        end
      end
    end
  end

endmodule
