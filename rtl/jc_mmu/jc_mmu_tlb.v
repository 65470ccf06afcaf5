// Fully associative L1 TLB

module jc_mmu_tlb #(
    parameter NUM_HARTS = 2,
    parameter PORTS = 1,
    parameter ENTRIES = 32
) (
    clk_i,
    rst_ni,
    csr_priv_i,
    csr_sum_i,
    csr_mxr_i,
    csr_sv39_i,
    csr_asid_i,
    lk_valid_i,
    lk_hart_i,
    lk_vpage_i,
    lk_acc_i,
    rs_valid_o,
    rs_hit_o,
    rs_miss_o,
    rs_pfault_o,
    rs_afault_o,
    rs_ppn_o,
    rs_perr_o,
    perr_hold_i,
    fill_valid_i,
    fill_entry_i,
    fill_idx_o,
    pin_i,
    sf_valid_i,
    sf_hart_i,
    sf_addr_valid_i,
    sf_vpn_i,
    sf_asid_valid_i,
    sf_asid_i,
    inj_arm_i,
    inj_double_i,
    inj_bit0_i,
    inj_bit1_i,
    inj_done_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_mmu_defs.vh"

  localparam IDX_W = $clog2(ENTRIES);
  localparam INJ_POS_W = 8;

  input wire clk_i;
  input wire rst_ni;

  // Translation state per hart
  input wire [NUM_HARTS*2-1:0] csr_priv_i;
  input wire [NUM_HARTS-1:0] csr_sum_i;
  input wire [NUM_HARTS-1:0] csr_mxr_i;
  input wire [NUM_HARTS-1:0] csr_sv39_i;
  input wire [NUM_HARTS*ASID_W-1:0] csr_asid_i;

  // Lookup
  input wire [PORTS-1:0] lk_valid_i;
  input wire [PORTS*HART_W-1:0] lk_hart_i;
  input wire [PORTS*VPAGE_W-1:0] lk_vpage_i;
  input wire [PORTS*ACC_W-1:0] lk_acc_i;

  // Result, one cycle after the lookup
  output reg [PORTS-1:0] rs_valid_o;
  output reg [PORTS-1:0] rs_hit_o;
  output reg [PORTS-1:0] rs_miss_o;
  output reg [PORTS-1:0] rs_pfault_o;
  output reg [PORTS-1:0] rs_afault_o;
  output reg [PORTS*PPN_W-1:0] rs_ppn_o;
  output reg [PORTS-1:0] rs_perr_o;

  // Ports that must leave a bad entry in place this cycle
  input wire [PORTS-1:0] perr_hold_i;

  // Fill and the entry it writes
  input wire fill_valid_i;
  input wire [TE_DATA_W-1:0] fill_entry_i;
  output wire [IDX_W-1:0] fill_idx_o;

  // Entries that answered requesters have yet to use
  input wire [ENTRIES-1:0] pin_i;

  // SFENCE.VMA of one hart
  input wire sf_valid_i;
  input wire [HART_W-1:0] sf_hart_i;
  input wire sf_addr_valid_i;
  input wire [VPN_W-1:0] sf_vpn_i;
  input wire sf_asid_valid_i;
  input wire [ASID_W-1:0] sf_asid_i;

  // Error injection into the next entry written
  input wire inj_arm_i;
  input wire inj_double_i;
  input wire [INJ_POS_W-1:0] inj_bit0_i;
  input wire [INJ_POS_W-1:0] inj_bit1_i;
  output wire inj_done_o;

  // Per-hart inputs padded to the largest hart count
  wire [MAX_HARTS*2-1:0] priv_all = {{(MAX_HARTS - NUM_HARTS) * 2{1'b0}}, csr_priv_i};
  wire [MAX_HARTS-1:0] sum_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, csr_sum_i};
  wire [MAX_HARTS-1:0] mxr_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, csr_mxr_i};
  wire [MAX_HARTS-1:0] sv39_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, csr_sv39_i};
  wire [MAX_HARTS*ASID_W-1:0] asid_all = {{(MAX_HARTS - NUM_HARTS) * ASID_W{1'b0}}, csr_asid_i};

  reg [ENTRIES-1:0] valid_q;
  reg [ENTRIES-1:0] used_q;
  reg [MAX_HARTS-1:0] own_pin_q;
  reg [MAX_HARTS*IDX_W-1:0] own_idx_q;

  // Sv39 permission, Svade and U-bit check of a leaf
  function perm_ok;
    input [1:0] priv;
    input sum;
    input mxr;
    input [ACC_W-1:0] acc;
    input [PERM_N-1:0] perm;
    reg u_ok;
    reg rwx_ok;
    reg ad_ok;
    begin
      if (priv == PRIV_U) u_ok = perm[PERM_U];
      else u_ok = !perm[PERM_U] || (sum && acc != ACC_FETCH);
      case (acc)
        ACC_FETCH: rwx_ok = perm[PERM_X];
        ACC_LOAD:  rwx_ok = perm[PERM_R] || (mxr && perm[PERM_X]);
        default:   rwx_ok = perm[PERM_WR];
      endcase
      ad_ok   = perm[PERM_A] && (acc != ACC_STORE || perm[PERM_D]);
      perm_ok = u_ok && rwx_ok && ad_ok;
    end
  endfunction

  // Context of every port's lookup
  wire [PORTS*ASID_W-1:0] lk_asid;
  wire [ PORTS*VPN_W-1:0] lk_vpn;

  genvar g;
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_ctx
      assign lk_asid[g*ASID_W+:ASID_W] = lk_hart_i[g*HART_W] ? asid_all[ASID_W+:ASID_W] :
          asid_all[0+:ASID_W];
      assign lk_vpn[g*VPN_W+:VPN_W] = lk_vpage_i[g*VPAGE_W+:VPN_W];
    end
  endgenerate

  // Fill request and its victim
  wire [HART_W-1:0] f_hart = fill_entry_i[TE_HART_LSB+:HART_W];
  wire [ASID_W-1:0] f_asid = fill_entry_i[TE_ASID_LSB+:ASID_W];
  wire [VPN_W-1:0] f_vpn = fill_entry_i[TE_VPN_LSB+:VPN_W];
  wire [LEVEL_W-1:0] f_level = fill_entry_i[TE_LEVEL_LSB+:LEVEL_W];
  wire f_g = fill_entry_i[TE_G_BIT];
  wire fill_go = fill_valid_i && !(sf_valid_i && sf_hart_i == f_hart);
  reg [IDX_W-1:0] f_victim;

  // Injected bit flips over the whole entry word
  reg [TE_W-1:0] inj_flip;
  integer b;

  always @(*) begin
    for (b = 0; b < TE_W; b = b + 1) begin
      inj_flip[b] = inj_arm_i &&
          ((inj_bit0_i == b[INJ_POS_W-1:0]) || (inj_double_i && inj_bit1_i == b[INJ_POS_W-1:0]));
    end
  end

  assign inj_done_o = inj_arm_i && fill_go;

  wire [TE_W-1:0] fill_word = {^fill_entry_i, fill_entry_i} ^ inj_flip;

  // Entries
  wire [PORTS*ENTRIES-1:0] cmp_all;
  wire [ENTRIES-1:0] f_cmp;
  wire [ENTRIES-1:0] sf_cmp;
  wire [ENTRIES-1:0] ent_perr;
  wire [ENTRIES*PPN_W-1:0] ent_ppn;
  wire [ENTRIES*LEVEL_W-1:0] ent_level;
  wire [ENTRIES*PERM_N-1:0] ent_perm;
  wire [ENTRIES-1:0] ent_wide;

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_ent
      wire [PORTS-1:0] cmp;

      jc_mmu_tlb_entry #(
          .PORTS(PORTS)
      ) u_entry (
          .clk_i          (clk_i),
          .we_i           (fill_go && f_victim == g),
          .wdata_i        (fill_word),
          .lk_hart_i      (lk_hart_i),
          .lk_asid_i      (lk_asid),
          .lk_vpn_i       (lk_vpn),
          .lk_cmp_o       (cmp),
          .f_hart_i       (f_hart),
          .f_asid_i       (f_asid),
          .f_g_i          (f_g),
          .f_vpn_i        (f_vpn),
          .f_level_i      (f_level),
          .f_cmp_o        (f_cmp[g]),
          .sf_hart_i      (sf_hart_i),
          .sf_addr_valid_i(sf_addr_valid_i),
          .sf_vpn_i       (sf_vpn_i),
          .sf_asid_valid_i(sf_asid_valid_i),
          .sf_asid_i      (sf_asid_i),
          .sf_cmp_o       (sf_cmp[g]),
          .perr_o         (ent_perr[g]),
          .ppn_o          (ent_ppn[g*PPN_W+:PPN_W]),
          .level_o        (ent_level[g*LEVEL_W+:LEVEL_W]),
          .perm_o         (ent_perm[g*PERM_N+:PERM_N]),
          .wide_o         (ent_wide[g])
      );

      genvar q;
      for (q = 0; q < PORTS; q = q + 1) begin : g_cmp
        assign cmp_all[q*ENTRIES+g] = cmp[q];
      end
    end
  endgenerate

  // Lookups: select the entry that hits, then check it
  reg [PORTS-1:0] lk_hit;
  reg [PORTS-1:0] lk_miss;
  reg [PORTS-1:0] lk_pfault;
  reg [PORTS-1:0] lk_afault;
  reg [PORTS*PPN_W-1:0] lk_ppn;
  reg [PORTS-1:0] lk_perr;
  reg [ENTRIES-1:0] lk_good_all;
  reg [ENTRIES-1:0] lk_bad_all;

  reg [HART_W-1:0] p_hart;
  reg [VPAGE_W-1:0] p_vpage;
  reg [2*VPN_PART_W-1:0] p_vpn;
  reg [ACC_W-1:0] p_acc;
  reg [1:0] p_priv;
  reg p_translate;
  reg p_canon;
  reg [ENTRIES-1:0] p_match;
  reg [ENTRIES-1:0] p_good;
  reg [PPN_W-1:0] s_ppn;
  reg [LEVEL_W-1:0] s_level;
  reg [PERM_N-1:0] s_perm;
  reg s_wide;
  reg [PPN_W-1:0] p_ppn;
  reg p_ok;
  integer p;
  integer k;

  always @(*) begin
    lk_hit = {PORTS{1'b0}};
    lk_miss = {PORTS{1'b0}};
    lk_pfault = {PORTS{1'b0}};
    lk_afault = {PORTS{1'b0}};
    lk_ppn = {PORTS * PPN_W{1'b0}};
    lk_perr = {PORTS{1'b0}};
    lk_good_all = {ENTRIES{1'b0}};
    lk_bad_all = {ENTRIES{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      p_hart = lk_hart_i[p*HART_W+:HART_W];
      p_vpage = lk_vpage_i[p*VPAGE_W+:VPAGE_W];
      p_vpn = p_vpage[2*VPN_PART_W-1:0];
      p_acc = lk_acc_i[p*ACC_W+:ACC_W];
      p_priv = p_hart[0] ? priv_all[3:2] : priv_all[1:0];
      p_translate = sv39_all[p_hart] && (p_priv != PRIV_M);
      p_canon = (p_vpage[VPAGE_W-1:VPN_W] == {2{p_vpage[VPN_W-1]}});
      p_match = valid_q & cmp_all[p*ENTRIES+:ENTRIES];
      p_good = p_match & ~ent_perr;

      s_ppn = {PPN_W{1'b0}};
      s_level = {LEVEL_W{1'b0}};
      s_perm = {PERM_N{1'b0}};
      s_wide = 1'b0;
      for (k = 0; k < ENTRIES; k = k + 1) begin
        s_ppn   = s_ppn | (ent_ppn[k*PPN_W+:PPN_W] & {PPN_W{p_good[k]}});
        s_level = s_level | (ent_level[k*LEVEL_W+:LEVEL_W] & {LEVEL_W{p_good[k]}});
        s_perm  = s_perm | (ent_perm[k*PERM_N+:PERM_N] & {PERM_N{p_good[k]}});
        s_wide  = s_wide | (ent_wide[k] & p_good[k]);
      end
      case (s_level)
        LEVEL_1G: p_ppn = {s_ppn[PPN_W-1:2*VPN_PART_W], p_vpn[2*VPN_PART_W-1:0]};
        LEVEL_2M: p_ppn = {s_ppn[PPN_W-1:VPN_PART_W], p_vpn[VPN_PART_W-1:0]};
        default:  p_ppn = s_ppn;
      endcase
      p_ok = perm_ok(p_priv, sum_all[p_hart], mxr_all[p_hart], p_acc, s_perm);

      // Bare, non-canonical, hit or miss
      if (!p_translate) begin
        lk_hit[p] = 1'b1;
        lk_afault[p] = p_vpage[VPAGE_W-1];
        lk_ppn[p*PPN_W+:PPN_W] = p_vpage[PPN_W-1:0];
      end else if (!p_canon) begin
        lk_hit[p] = 1'b1;
        lk_pfault[p] = 1'b1;
      end else if (|p_good) begin
        lk_hit[p] = 1'b1;
        lk_pfault[p] = !p_ok;
        lk_afault[p] = p_ok && s_wide;
        lk_ppn[p*PPN_W+:PPN_W] = p_ppn;
      end else begin
        lk_miss[p] = 1'b1;
      end
      // Report a bad entry once, on the lowest port that matches it this cycle and may record
      // it. A held port leaves the entry in place for a later lookup to record.
      if (lk_valid_i[p] && p_translate && p_canon) begin
        lk_perr[p]  = |(p_match & ent_perr & ~lk_bad_all);
        lk_good_all = lk_good_all | p_good;
        p_match     = p_match & {ENTRIES{!perr_hold_i[p]}};
        lk_bad_all  = lk_bad_all | (p_match & ent_perr);
      end
    end
  end

  // Pin each hart's last fill until that hart hits it, and the entries of answered requesters.
  // No more than ten entries are pinned, so a fill always finds a victim.
  reg [ENTRIES-1:0] pinned;
  integer c;

  always @(*) begin
    pinned = pin_i;
    for (c = 0; c < MAX_HARTS; c = c + 1) begin
      if (own_pin_q[c]) pinned[own_idx_q[c*IDX_W+:IDX_W]] = 1'b1;
    end
  end

  // Victim: an overlapping entry, else a free one, else one neither pinned nor recently used,
  // else one not pinned
  wire [ENTRIES-1:0] f_conflict = valid_q & f_cmp;
  reg [IDX_W-1:0] f_conflict_idx;
  reg [IDX_W-1:0] f_free_idx;
  reg [IDX_W-1:0] f_old_idx;
  reg [IDX_W-1:0] f_loose_idx;
  reg f_old_found;
  integer v;

  always @(*) begin
    f_conflict_idx = {IDX_W{1'b0}};
    f_free_idx = {IDX_W{1'b0}};
    f_old_idx = {IDX_W{1'b0}};
    f_loose_idx = {IDX_W{1'b0}};
    f_old_found = 1'b0;
    for (v = ENTRIES - 1; v >= 0; v = v - 1) begin
      if (f_conflict[v]) f_conflict_idx = v[IDX_W-1:0];
      if (!valid_q[v]) f_free_idx = v[IDX_W-1:0];
      if (!used_q[v] && !pinned[v]) begin
        f_old_idx   = v[IDX_W-1:0];
        f_old_found = 1'b1;
      end
      if (!pinned[v]) f_loose_idx = v[IDX_W-1:0];
    end
    if (|f_conflict) f_victim = f_conflict_idx;
    else if (!(&valid_q)) f_victim = f_free_idx;
    else if (f_old_found) f_victim = f_old_idx;
    else f_victim = f_loose_idx;
  end

  assign fill_idx_o = f_victim;

  wire [ENTRIES-1:0] sf_hit = {ENTRIES{sf_valid_i}} & valid_q & sf_cmp;

  // Next valid and recently used bits
  reg  [ENTRIES-1:0] valid_d;
  reg  [ENTRIES-1:0] touch;
  reg  [ENTRIES-1:0] used_d;

  always @(*) begin
    valid_d = valid_q & ~lk_bad_all & ~sf_hit;
    touch   = lk_good_all;
    if (fill_go) begin
      valid_d = valid_d & ~f_conflict;
      valid_d[f_victim] = 1'b1;
      touch[f_victim] = 1'b1;
    end
    // Start a new round of used bits when the hits alone fill them. The fill is left out of
    // that test to keep the victim choice off this path.
    used_d = used_q | touch;
    if (&(used_q | lk_good_all)) used_d = touch;
  end

  // Move a hart's own pin to its fill, and drop it on a hit or a removal
  reg [MAX_HARTS-1:0] own_pin_d;
  reg [MAX_HARTS*IDX_W-1:0] own_idx_d;
  reg [IDX_W-1:0] own_idx;
  integer o;

  always @(*) begin
    own_pin_d = own_pin_q;
    own_idx_d = own_idx_q;
    for (o = 0; o < MAX_HARTS; o = o + 1) begin
      own_idx = own_idx_q[o*IDX_W+:IDX_W];
      if (lk_good_all[own_idx] || !valid_d[own_idx]) own_pin_d[o] = 1'b0;
      if (fill_go && f_hart == o[HART_W-1:0]) begin
        own_pin_d[o] = 1'b1;
        own_idx_d[o*IDX_W+:IDX_W] = f_victim;
      end
    end
  end

  // Valid, used and result registers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {ENTRIES{1'b0}};
      used_q <= {ENTRIES{1'b0}};
      own_pin_q <= {MAX_HARTS{1'b0}};
      own_idx_q <= {MAX_HARTS * IDX_W{1'b0}};
      rs_valid_o <= {PORTS{1'b0}};
      rs_hit_o <= {PORTS{1'b0}};
      rs_miss_o <= {PORTS{1'b0}};
      rs_pfault_o <= {PORTS{1'b0}};
      rs_afault_o <= {PORTS{1'b0}};
      rs_ppn_o <= {PORTS * PPN_W{1'b0}};
      rs_perr_o <= {PORTS{1'b0}};
    end else begin
      valid_q <= valid_d;
      used_q <= used_d;
      own_pin_q <= own_pin_d;
      own_idx_q <= own_idx_d;
      rs_valid_o <= lk_valid_i;
      rs_hit_o <= lk_hit & lk_valid_i;
      rs_miss_o <= lk_miss & lk_valid_i;
      rs_pfault_o <= lk_pfault & lk_valid_i;
      rs_afault_o <= lk_afault & lk_valid_i;
      rs_ppn_o <= lk_ppn;
      rs_perr_o <= lk_perr;
    end
  end

endmodule
