// Sv39 page-table walker

module jc_mmu_walker (
    clk_i,
    rst_ni,
    start_i,
    start_hart_i,
    start_vpn_i,
    start_asid_i,
    start_level_i,
    start_ppn_i,
    start_g_i,
    start_fetch_i,
    join_i,
    join_fetch_i,
    sf_valid_i,
    sf_hart_i,
    busy_o,
    hart_o,
    vpn_o,
    asid_o,
    stale_o,
    missed_o,
    chk_req_o,
    chk_grant_i,
    chk_ok_i,
    pte_addr_o,
    req_valid_o,
    req_grant_i,
    rsp_valid_i,
    rsp_data_i,
    rsp_err_i,
    rsp_miss_i,
    rsp_poison_i,
    wc_ins_valid_o,
    wc_ins_g_o,
    wc_ins_mid_o,
    wc_ins_key_o,
    wc_ins_ppn_o,
    fill_req_o,
    fill_entry_o,
    fill_itlb_o,
    fill_dtlb_o,
    fill_grant_i,
    done_o,
    done_fk_o,
    done_stale_o
);

  `include "jc_params.vh"
  `include "jc_mmu_defs.vh"

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_CHK = 3'd1;
  localparam [ST_W-1:0] ST_REQ = 3'd2;
  localparam [ST_W-1:0] ST_RSP = 3'd3;
  localparam [ST_W-1:0] ST_DONE = 3'd4;
  localparam PTE_OFF_W = 3;
  localparam PPN_HI_W = PTE_PPN_W - PPN_W;
  localparam RSVD_W = PTE_W - PTE_RSVD_LSB;

  input wire clk_i;
  input wire rst_ni;

  // Start of a walk, from the walk cache or from satp
  input wire start_i;
  input wire [HART_W-1:0] start_hart_i;
  input wire [VPN_W-1:0] start_vpn_i;
  input wire [ASID_W-1:0] start_asid_i;
  input wire [LEVEL_W-1:0] start_level_i;
  input wire [PTE_PPN_W-1:0] start_ppn_i;
  input wire start_g_i;
  input wire start_fetch_i;

  // Another requester waits on this walk
  input wire join_i;
  input wire join_fetch_i;

  // SFENCE.VMA or satp write ends the hart's generation
  input wire sf_valid_i;
  input wire [HART_W-1:0] sf_hart_i;

  // State seen by the allocation and the waiters
  output wire busy_o;
  output wire [HART_W-1:0] hart_o;
  output wire [VPN_W-1:0] vpn_o;
  output wire [ASID_W-1:0] asid_o;
  output wire stale_o;
  output wire missed_o;

  // PMP and PMA check of the PTE address
  output wire chk_req_o;
  input wire chk_grant_i;
  input wire chk_ok_i;
  output wire [PADDR_W-1:0] pte_addr_o;

  // PTE read
  output wire req_valid_o;
  input wire req_grant_i;
  input wire rsp_valid_i;
  input wire [PTE_W-1:0] rsp_data_i;
  input wire rsp_err_i;
  input wire rsp_miss_i;
  input wire rsp_poison_i;

  // Walk cache insert
  output wire wc_ins_valid_o;
  output wire wc_ins_g_o;
  output wire wc_ins_mid_o;
  output wire [WC_KEY_W-1:0] wc_ins_key_o;
  output wire [PPN_W-1:0] wc_ins_ppn_o;

  // Leaf fill into the TLBs
  output wire fill_req_o;
  output wire [TE_DATA_W-1:0] fill_entry_o;
  output wire fill_itlb_o;
  output wire fill_dtlb_o;
  input wire fill_grant_i;

  // End of the walk
  output wire done_o;
  output wire [FK_W-1:0] done_fk_o;
  output wire done_stale_o;

  reg [ST_W-1:0] state_q;
  reg [HART_W-1:0] hart_q;
  reg [VPN_W-1:0] vpn_q;
  reg [ASID_W-1:0] asid_q;
  reg [LEVEL_W-1:0] level_q;
  reg [PTE_PPN_W-1:0] ppn_q;
  reg g_q;
  reg want_i_q;
  reg want_d_q;
  reg stale_q;
  reg missed_q;
  reg [FK_W-1:0] fk_q;
  reg [PERM_N-1:0] perm_q;

  wire stale_now = stale_q || (sf_valid_i && sf_hart_i == hart_q);

  // PTE address of the current level
  reg [VPN_PART_W-1:0] vpn_part;
  always @(*) begin
    case (level_q)
      LEVEL_1G: vpn_part = vpn_q[3*VPN_PART_W-1:2*VPN_PART_W];
      LEVEL_2M: vpn_part = vpn_q[2*VPN_PART_W-1:VPN_PART_W];
      default:  vpn_part = vpn_q[VPN_PART_W-1:0];
    endcase
  end

  assign pte_addr_o = {ppn_q[PPN_W-1:0], vpn_part, {PTE_OFF_W{1'b0}}};
  wire table_wide = (ppn_q[PTE_PPN_W-1:PPN_W] != {PPN_HI_W{1'b0}});
  wire table_io = (pte_addr_o < IO_LIMIT);

  // PTE fields
  wire [PTE_PPN_W-1:0] pte_ppn = rsp_data_i[PTE_PPN_LSB+:PTE_PPN_W];
  wire pte_v = rsp_data_i[PTE_V];
  wire pte_r = rsp_data_i[PTE_R];
  wire pte_w = rsp_data_i[PTE_WR];
  wire pte_x = rsp_data_i[PTE_X];
  wire pte_u = rsp_data_i[PTE_U];
  wire pte_g = rsp_data_i[PTE_G];
  wire pte_a = rsp_data_i[PTE_A];
  wire pte_d = rsp_data_i[PTE_D];
  wire pte_rsvd = (rsp_data_i[PTE_W-1:PTE_RSVD_LSB] != {RSVD_W{1'b0}});
  wire pte_leaf = pte_r || pte_x;
  wire pte_bad = !pte_v || (!pte_r && pte_w) || pte_rsvd;
  wire pte_misaligned = (level_q == LEVEL_1G && pte_ppn[2*VPN_PART_W-1:0] != {2 * VPN_PART_W{1'b0}}) ||
      (level_q == LEVEL_2M && pte_ppn[VPN_PART_W-1:0] != {VPN_PART_W{1'b0}});
  wire pte_next_bad = (level_q == LEVEL_4K) || pte_d || pte_a || pte_u;
  wire pte_take = (state_q == ST_RSP) && rsp_valid_i && !rsp_err_i && !rsp_miss_i && !rsp_poison_i;
  wire pte_fault = pte_bad || (pte_leaf ? pte_misaligned : pte_next_bad);

  // Cache a valid pointer to the next table
  assign wc_ins_valid_o = pte_take && !pte_fault && !pte_leaf && !stale_now &&
      (pte_ppn[PTE_PPN_W-1:PPN_W] == {PPN_HI_W{1'b0}});
  assign wc_ins_g_o = g_q || pte_g;
  assign wc_ins_mid_o = (level_q == LEVEL_2M);
  assign wc_ins_key_o = (level_q == LEVEL_2M) ? vpn_q[VPN_W-1:VPN_PART_W] :
      {vpn_q[VPN_W-1:2*VPN_PART_W], {VPN_PART_W{1'b0}}};
  assign wc_ins_ppn_o = pte_ppn[PPN_W-1:0];

  // Walk state
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      hart_q <= {HART_W{1'b0}};
      vpn_q <= {VPN_W{1'b0}};
      asid_q <= {ASID_W{1'b0}};
      level_q <= LEVEL_4K;
      ppn_q <= {PTE_PPN_W{1'b0}};
      g_q <= 1'b0;
      want_i_q <= 1'b0;
      want_d_q <= 1'b0;
      stale_q <= 1'b0;
      missed_q <= 1'b0;
      fk_q <= FK_NONE;
      perm_q <= {PERM_N{1'b0}};
    end else begin
      if (state_q != ST_IDLE) stale_q <= stale_now;
      if (join_i) begin
        want_i_q <= want_i_q || join_fetch_i;
        want_d_q <= want_d_q || !join_fetch_i;
      end
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_CHK;
            hart_q <= start_hart_i;
            vpn_q <= start_vpn_i;
            asid_q <= start_asid_i;
            level_q <= start_level_i;
            ppn_q <= start_ppn_i;
            g_q <= start_g_i;
            want_i_q <= start_fetch_i;
            want_d_q <= !start_fetch_i;
            stale_q <= 1'b0;
            missed_q <= 1'b0;
            fk_q <= FK_NONE;
          end
        end
        ST_CHK: begin
          if (chk_grant_i) begin
            if (chk_ok_i && !table_wide && !table_io) begin
              state_q <= ST_REQ;
            end else begin
              state_q <= ST_DONE;
              fk_q <= FK_ACCESS;
            end
          end
        end
        ST_REQ: begin
          if (req_grant_i) state_q <= ST_RSP;
        end
        ST_RSP: begin
          if (rsp_valid_i) begin
            if (rsp_err_i) begin
              state_q <= ST_DONE;
              fk_q <= FK_ACCESS;
            end else if (rsp_poison_i) begin
              state_q <= ST_DONE;
              fk_q <= FK_POISON;
            end else if (rsp_miss_i) begin
              state_q  <= ST_REQ;
              missed_q <= 1'b1;
            end else if (pte_fault) begin
              state_q <= ST_DONE;
              fk_q <= FK_PAGE;
            end else if (pte_leaf) begin
              state_q <= ST_DONE;
              ppn_q <= pte_ppn;
              g_q <= g_q || pte_g;
              perm_q <= {pte_d, pte_a, pte_u, pte_x, pte_w, pte_r};
            end else begin
              state_q <= ST_CHK;
              level_q <= level_q - 1'b1;
              ppn_q <= pte_ppn;
              g_q <= g_q || pte_g;
            end
          end
        end
        ST_DONE: begin
          if (done_o) state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign busy_o = (state_q != ST_IDLE);
  assign hart_o = hart_q;
  assign vpn_o = vpn_q;
  assign asid_o = asid_q;
  assign stale_o = stale_now;
  assign missed_o = missed_q;
  assign chk_req_o = (state_q == ST_CHK);
  assign req_valid_o = (state_q == ST_REQ);

  // Leaf entry, filled only by a walk of the current generation
  assign fill_req_o = (state_q == ST_DONE) && (fk_q == FK_NONE) && !stale_now;
  assign fill_itlb_o = want_i_q;
  assign fill_dtlb_o = want_d_q;
  assign fill_entry_o = {
    (ppn_q[PTE_PPN_W-1:PPN_W] != {PPN_HI_W{1'b0}}),
    perm_q,
    level_q,
    g_q,
    hart_q,
    asid_q,
    vpn_q,
    ppn_q[PPN_W-1:0]
  };

  assign done_o = (state_q == ST_DONE) && (!fill_req_o || fill_grant_i);
  assign done_fk_o = fk_q;
  assign done_stale_o = stale_now;

endmodule
