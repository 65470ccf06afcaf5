// One entry of the L1 TLB and its comparators

module jc_mmu_tlb_entry #(
    parameter PORTS = 1
) (
    clk_i,
    we_i,
    wdata_i,
    lk_hart_i,
    lk_asid_i,
    lk_vpn_i,
    lk_cmp_o,
    f_hart_i,
    f_asid_i,
    f_g_i,
    f_vpn_i,
    f_level_i,
    f_cmp_o,
    sf_hart_i,
    sf_addr_valid_i,
    sf_vpn_i,
    sf_asid_valid_i,
    sf_asid_i,
    sf_cmp_o,
    perr_o,
    ppn_o,
    level_o,
    perm_o,
    wide_o
);

  `include "jc_params.vh"
  `include "jc_mmu_defs.vh"

  input wire clk_i;

  // Write of the whole entry word, parity included
  input wire we_i;
  input wire [TE_W-1:0] wdata_i;

  // Lookups: hart, ASID of that hart and page of every port
  input wire [PORTS*HART_W-1:0] lk_hart_i;
  input wire [PORTS*ASID_W-1:0] lk_asid_i;
  input wire [PORTS*VPN_W-1:0] lk_vpn_i;
  output wire [PORTS-1:0] lk_cmp_o;

  // A fill that must not coexist with this entry
  input wire [HART_W-1:0] f_hart_i;
  input wire [ASID_W-1:0] f_asid_i;
  input wire f_g_i;
  input wire [VPN_W-1:0] f_vpn_i;
  input wire [LEVEL_W-1:0] f_level_i;
  output wire f_cmp_o;

  // SFENCE.VMA
  input wire [HART_W-1:0] sf_hart_i;
  input wire sf_addr_valid_i;
  input wire [VPN_W-1:0] sf_vpn_i;
  input wire sf_asid_valid_i;
  input wire [ASID_W-1:0] sf_asid_i;
  output wire sf_cmp_o;

  // Parity and the fields a hit returns
  output wire perr_o;
  output wire [PPN_W-1:0] ppn_o;
  output wire [LEVEL_W-1:0] level_o;
  output wire [PERM_N-1:0] perm_o;
  output wire wide_o;

  reg [TE_W-1:0] word_q;

  // Data only, validity is kept by the TLB
  always @(posedge clk_i) begin
    if (we_i) word_q <= wdata_i;
  end

  wire [VPN_W-1:0] vpn = word_q[TE_VPN_LSB+:VPN_W];
  wire [ASID_W-1:0] asid = word_q[TE_ASID_LSB+:ASID_W];
  wire [HART_W-1:0] hart = word_q[TE_HART_LSB+:HART_W];
  wire g = word_q[TE_G_BIT];

  assign perr_o  = ^word_q;
  assign ppn_o   = word_q[TE_PPN_LSB+:PPN_W];
  assign level_o = word_q[TE_LEVEL_LSB+:LEVEL_W];
  assign perm_o  = word_q[TE_PERM_LSB+:PERM_N];
  assign wide_o  = word_q[TE_WIDE_BIT];

  // Compare two page numbers down to the given level
  function vpn_eq;
    input [VPN_W-1:0] a;
    input [VPN_W-1:0] b;
    input [LEVEL_W-1:0] level;
    begin
      vpn_eq = (a[3*VPN_PART_W-1:2*VPN_PART_W] == b[3*VPN_PART_W-1:2*VPN_PART_W]) &&
          (level == LEVEL_1G || a[2*VPN_PART_W-1:VPN_PART_W] == b[2*VPN_PART_W-1:VPN_PART_W]) &&
          (level != LEVEL_4K || a[VPN_PART_W-1:0] == b[VPN_PART_W-1:0]);
    end
  endfunction

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      assign lk_cmp_o[p] = (hart == lk_hart_i[p*HART_W+:HART_W]) &&
          (g || asid == lk_asid_i[p*ASID_W+:ASID_W]) &&
          vpn_eq(
          vpn, lk_vpn_i[p*VPN_W+:VPN_W], level_o
      );
    end
  endgenerate

  // A fill overlaps this entry if one lookup could hit both
  wire [LEVEL_W-1:0] wide_level = (level_o > f_level_i) ? level_o : f_level_i;
  assign f_cmp_o = (hart == f_hart_i) && (g || f_g_i || asid == f_asid_i) && vpn_eq(
      vpn, f_vpn_i, wide_level
  );

  // Globals stay when an ASID is given
  assign sf_cmp_o = (hart == sf_hart_i) && (!sf_asid_valid_i || (!g && asid == sf_asid_i)) &&
      (!sf_addr_valid_i || vpn_eq(
      vpn, sf_vpn_i, level_o
  ));

endmodule
