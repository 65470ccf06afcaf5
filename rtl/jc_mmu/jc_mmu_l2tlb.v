// Set-associative L2 TLB

module jc_mmu_l2tlb #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    lk_valid_i,
    lk_ready_o,
    lk_hart_i,
    lk_vpn_i,
    lk_asid_i,
    rs_valid_o,
    rs_hit_o,
    rs_entry_o,
    rs_perr_o,
    perr_hold_i,
    wr_valid_i,
    wr_entry_i,
    sf_valid_i,
    sf_hart_i,
    sf_addr_valid_i,
    sf_vpn_i,
    sf_asid_valid_i,
    inj_arm_i,
    inj_double_i,
    inj_bit0_i,
    inj_bit1_i,
    inj_done_o
);

  `include "jc_params.vh"
  `include "jc_mmu_defs.vh"

  localparam INJ_POS_W = 8;
  localparam PLRU_W = L2TLB_WAYS - 1;

  input wire clk_i;
  input wire rst_ni;

  // Lookup, taken in every cycle
  input wire lk_valid_i;
  output wire lk_ready_o;
  input wire [HART_W-1:0] lk_hart_i;
  input wire [VPN_W-1:0] lk_vpn_i;
  input wire [ASID_W-1:0] lk_asid_i;

  // Result, the cycle after an accepted lookup, as an L1 TLB fill
  output reg rs_valid_o;
  output reg rs_hit_o;
  output reg [TE_DATA_W-1:0] rs_entry_o;
  output reg rs_perr_o;

  // Leave a bad entry in place, because its error cannot be recorded this cycle
  input wire perr_hold_i;

  // Write of a walk's leaf
  input wire wr_valid_i;
  input wire [TE_DATA_W-1:0] wr_entry_i;

  // SFENCE.VMA of one hart, may invalidate more than it names
  input wire sf_valid_i;
  input wire [HART_W-1:0] sf_hart_i;
  input wire sf_addr_valid_i;
  input wire [VPN_W-1:0] sf_vpn_i;
  input wire sf_asid_valid_i;

  // Error injection into the next entry written
  input wire inj_arm_i;
  input wire inj_double_i;
  input wire [INJ_POS_W-1:0] inj_bit0_i;
  input wire [INJ_POS_W-1:0] inj_bit1_i;
  output wire inj_done_o;

  // Set of a page, spread by hart
  function [L2_SET_W-1:0] set_of;
    input [HART_W-1:0] hart;
    input [VPN_W-1:0] vpn;
    begin
      set_of = vpn[L2_SET_W-1:0];
      if (NUM_HARTS > 1) set_of[L2_SET_W-1] = vpn[L2_SET_W-1] ^ hart[0];
    end
  endfunction

  // Per entry flags beside the RAM, used for lookups and SFENCE
  reg [L2TLB_N-1:0] valid_q;
  reg [L2TLB_N-1:0] own_q;
  reg [L2TLB_N-1:0] glob_q;
  reg [L2TLB_N-1:0] super_q;
  reg [L2_SETS*PLRU_W-1:0] plru_q;

  // Lookup stage
  wire lk_go = lk_valid_i;
  wire [L2_SET_W-1:0] lk_set = set_of(lk_hart_i, lk_vpn_i);
  reg lk_q;
  reg [HART_W-1:0] lk_hart_q;
  reg [VPN_W-1:0] lk_vpn_q;
  reg [ASID_W-1:0] lk_asid_q;
  reg [L2_SET_W-1:0] lk_set_q;
  reg [L2TLB_WAYS-1:0] lk_hide_q;

  assign lk_ready_o = 1'b1;

  // Write stage
  wire [HART_W-1:0] wr_hart = wr_entry_i[TE_HART_LSB+:HART_W];
  wire [VPN_W-1:0] wr_vpn = wr_entry_i[TE_VPN_LSB+:VPN_W];
  wire [LEVEL_W-1:0] wr_level = wr_entry_i[TE_LEVEL_LSB+:LEVEL_W];
  wire wr_go = wr_valid_i && !(sf_valid_i && sf_hart_i == wr_hart);
  wire [L2_SET_W-1:0] wr_set = set_of(wr_hart, wr_vpn);
  wire [L2TLB_WAYS-1:0] wr_set_valid = valid_q[wr_set*L2TLB_WAYS+:L2TLB_WAYS];
  wire [PLRU_W-1:0] wr_plru = plru_q[wr_set*PLRU_W+:PLRU_W];
  reg [L2_WAY_W-1:0] wr_way;
  wire [L2_SET_W+L2_WAY_W-1:0] wr_idx = {wr_set, wr_way};
  integer v;

  always @(*) begin
    if (!wr_plru[0]) wr_way = wr_plru[1] ? 2'd1 : 2'd0;
    else wr_way = wr_plru[2] ? 2'd3 : 2'd2;
    for (v = L2TLB_WAYS - 1; v >= 0; v = v - 1) begin
      if (!wr_set_valid[v]) wr_way = v[L2_WAY_W-1:0];
    end
  end

  wire [L2E_DATA_W-1:0] wr_data = {
    wr_entry_i[TE_WIDE_BIT],
    wr_entry_i[TE_PERM_LSB+:PERM_N],
    wr_level,
    wr_entry_i[TE_G_BIT],
    wr_hart,
    wr_entry_i[TE_ASID_LSB+:ASID_W],
    wr_vpn[VPN_W-1:L2_SET_W],
    wr_entry_i[TE_PPN_LSB+:PPN_W]
  };

  // Injected bit flips over the whole RAM word
  reg [L2E_W-1:0] inj_flip;
  integer b;

  always @(*) begin
    for (b = 0; b < L2E_W; b = b + 1) begin
      inj_flip[b] = inj_arm_i &&
          ((inj_bit0_i == b[INJ_POS_W-1:0]) || (inj_double_i && inj_bit1_i == b[INJ_POS_W-1:0]));
    end
  end

  assign inj_done_o = inj_arm_i && wr_go;

  wire [L2E_W-1:0] wr_word = {^wr_data, wr_data} ^ inj_flip;

  // One RAM per way
  wire [L2TLB_WAYS*L2E_W-1:0] rd_word;

  genvar g;
  generate
    for (g = 0; g < L2TLB_WAYS; g = g + 1) begin : g_way
      jc_ram_1r1w #(
          .DEPTH(L2_SETS),
          .WIDTH(L2E_W)
      ) u_ram (
          .clk_i  (clk_i),
          .re_i   (lk_go),
          .raddr_i(lk_set),
          .rdata_o(rd_word[g*L2E_W+:L2E_W]),
          .we_i   (wr_go && (wr_way == g)),
          .waddr_i(wr_set),
          .wdata_i(wr_word)
      );
    end
  endgenerate

  // A way written in the cycle of its read returns the old word, so the result skips it
  wire [L2TLB_WAYS-1:0] lk_hide = (wr_go && wr_set == lk_set) ?
      ({{(L2TLB_WAYS - 1) {1'b0}}, 1'b1} << wr_way) : {L2TLB_WAYS{1'b0}};

  // Compare every way of the set read
  reg [L2TLB_WAYS-1:0] rs_match;
  reg [L2TLB_WAYS-1:0] rs_good;
  reg [L2TLB_WAYS-1:0] rs_bad;
  reg [L2E_W-1:0] rs_word;
  reg [L2E_W-1:0] rs_sel;
  reg [L2_WAY_W-1:0] rs_way;
  reg [L2_TAG_W-1:0] tag_diff;
  reg [LEVEL_W-1:0] rs_level;
  integer r;

  always @(*) begin
    rs_sel = {L2E_W{1'b0}};
    rs_way = 2'd0;
    for (r = L2TLB_WAYS - 1; r >= 0; r = r - 1) begin
      rs_word = rd_word[r*L2E_W+:L2E_W];
      rs_level = rs_word[L2E_LEVEL_LSB+:LEVEL_W];
      tag_diff = rs_word[L2E_TAG_LSB+:L2_TAG_W] ^ lk_vpn_q[VPN_W-1:L2_SET_W];
      rs_match[r] = valid_q[lk_set_q*L2TLB_WAYS+r] && !lk_hide_q[r] &&
          (rs_word[L2E_HART_LSB+:HART_W] == lk_hart_q) &&
          (rs_word[L2E_G_BIT] || rs_word[L2E_ASID_LSB+:ASID_W] == lk_asid_q) &&
          (tag_diff[L2_TAG_W-1:2*VPN_PART_W-L2_SET_W] == {(L2_TAG_W - 2 * VPN_PART_W + L2_SET_W) {1'b0}}) &&
          (rs_level == LEVEL_1G ||
           tag_diff[2*VPN_PART_W-L2_SET_W-1:VPN_PART_W-L2_SET_W] == {VPN_PART_W{1'b0}}) &&
          (rs_level != LEVEL_4K || tag_diff[VPN_PART_W-L2_SET_W-1:0] == 1'b0);
      rs_bad[r] = rs_match[r] && (^rs_word);
      rs_good[r] = rs_match[r] && !(^rs_word);
      if (rs_good[r]) begin
        rs_sel = rs_word;
        rs_way = r[L2_WAY_W-1:0];
      end
    end
  end

  wire rs_hit = lk_q && (|rs_good);
  wire [L2TLB_WAYS-1:0] rs_drop = rs_bad & {L2TLB_WAYS{lk_q && !perr_hold_i}};
  wire [PPN_W-1:0] rs_ppn = rs_sel[L2E_PPN_LSB+:PPN_W];

  always @(*) begin
    rs_valid_o = lk_q;
    rs_hit_o = rs_hit;
    rs_perr_o = lk_q && (|rs_bad);
    rs_entry_o = {
      rs_sel[L2E_WIDE_BIT],
      rs_sel[L2E_PERM_LSB+:PERM_N],
      rs_sel[L2E_LEVEL_LSB+:LEVEL_W],
      rs_sel[L2E_G_BIT],
      lk_hart_q,
      rs_sel[L2E_ASID_LSB+:ASID_W],
      lk_vpn_q,
      rs_ppn
    };
  end

  // SFENCE.VMA: the hart's entries, globals kept with an ASID, superpages and the set with an address
  wire [L2_SET_W-1:0] sf_set = set_of(sf_hart_i, sf_vpn_i);
  reg [L2TLB_N-1:0] sf_clear;
  integer n;

  always @(*) begin
    for (n = 0; n < L2TLB_N; n = n + 1) begin
      sf_clear[n] = sf_valid_i && (NUM_HARTS == 1 || own_q[n] == sf_hart_i[0]) &&
          (!sf_asid_valid_i || !glob_q[n]) &&
          (!sf_addr_valid_i || super_q[n] || sf_set == n[L2_SET_W+L2_WAY_W-1:L2_WAY_W]);
    end
  end

  // Pseudo-LRU state, pointed away from the way used
  function [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] bits;
    input [L2_WAY_W-1:0] way;
    begin
      plru_touch = bits;
      plru_touch[0] = !way[1];
      if (!way[1]) plru_touch[1] = !way[0];
      else plru_touch[2] = !way[0];
    end
  endfunction

  // Flags, pipeline and replacement state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {L2TLB_N{1'b0}};
      own_q <= {L2TLB_N{1'b0}};
      glob_q <= {L2TLB_N{1'b0}};
      super_q <= {L2TLB_N{1'b0}};
      plru_q <= {L2_SETS * PLRU_W{1'b0}};
      lk_q <= 1'b0;
      lk_hart_q <= {HART_W{1'b0}};
      lk_vpn_q <= {VPN_W{1'b0}};
      lk_asid_q <= {ASID_W{1'b0}};
      lk_set_q <= {L2_SET_W{1'b0}};
      lk_hide_q <= {L2TLB_WAYS{1'b0}};
    end else begin
      lk_q <= lk_go;
      if (lk_go) begin
        lk_hart_q <= lk_hart_i;
        lk_vpn_q  <= lk_vpn_i;
        lk_asid_q <= lk_asid_i;
        lk_set_q  <= lk_set;
        lk_hide_q <= lk_hide;
      end
      valid_q <= valid_q & ~sf_clear & ~({{(L2TLB_N - L2TLB_WAYS) {1'b0}}, rs_drop}
          << (lk_set_q * L2TLB_WAYS));
      if (rs_hit) begin
        plru_q[lk_set_q*PLRU_W+:PLRU_W] <= plru_touch(plru_q[lk_set_q*PLRU_W+:PLRU_W], rs_way);
      end
      if (wr_go) begin
        valid_q[wr_idx] <= 1'b1;
        own_q[wr_idx] <= wr_hart[0];
        glob_q[wr_idx] <= wr_entry_i[TE_G_BIT];
        super_q[wr_idx] <= (wr_level != LEVEL_4K);
        plru_q[wr_set*PLRU_W+:PLRU_W] <= plru_touch(wr_plru, wr_way);
      end
    end
  end

endmodule
