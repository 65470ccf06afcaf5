// DTLB result stage: PMA, PMP and miss hand-off in TG

module jc_mmu_dtg #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    dpriv_i,
    pmp_state_i,
    ex_valid_i,
    ex_hart_i,
    ex_vpage_i,
    ex_addr_i,
    ex_size_i,
    ex_store_i,
    ex_rob_id_i,
    ex_br_mask_i,
    tlb_hit_i,
    tlb_miss_i,
    tlb_pfault_i,
    tlb_afault_i,
    tlb_ppn_i,
    tlb_perr_i,
    perr_held_i,
    al_valid_o,
    al_hart_o,
    al_vpn_o,
    al_store_o,
    al_rob_id_o,
    al_br_mask_o,
    al_ok_i,
    tg_status_o,
    tg_cause_o,
    tg_paddr_o,
    tg_io_o,
    tg_cross_o,
    tg_seen_o,
    perr_o,
    perr_hart_o,
    perr_vpn_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_mmu_defs.vh"

  localparam PORTS = 2;
  localparam SIZE_W = 2;
  localparam [SIZE_W-1:0] SIZE_8B = 2'd3;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Data privilege and PMP entries of every hart
  input wire [NUM_HARTS*2-1:0] dpriv_i;
  input wire [NUM_HARTS*PMP_HART_W-1:0] pmp_state_i;

  // Requests in EX
  input wire [PORTS-1:0] ex_valid_i;
  input wire [PORTS*HART_W-1:0] ex_hart_i;
  input wire [PORTS*VPAGE_W-1:0] ex_vpage_i;
  input wire [PORTS*PC_W-1:0] ex_addr_i;
  input wire [PORTS*SIZE_W-1:0] ex_size_i;
  input wire [PORTS-1:0] ex_store_i;
  input wire [PORTS*ROB_ID_W-1:0] ex_rob_id_i;
  input wire [PORTS*BR_MASK_W-1:0] ex_br_mask_i;

  // DTLB results in TG
  input wire [PORTS-1:0] tlb_hit_i;
  input wire [PORTS-1:0] tlb_miss_i;
  input wire [PORTS-1:0] tlb_pfault_i;
  input wire [PORTS-1:0] tlb_afault_i;
  input wire [PORTS*PPN_W-1:0] tlb_ppn_i;
  input wire [PORTS-1:0] tlb_perr_i;

  // The lookup's parity error could not be recorded, and its entry stays
  input wire [PORTS-1:0] perr_held_i;

  // Misses handed to the waiter table
  output reg [PORTS-1:0] al_valid_o;
  output wire [PORTS*HART_W-1:0] al_hart_o;
  output wire [PORTS*VPN_W-1:0] al_vpn_o;
  output wire [PORTS-1:0] al_store_o;
  output wire [PORTS*ROB_ID_W-1:0] al_rob_id_o;
  output wire [PORTS*BR_MASK_W-1:0] al_br_mask_o;
  input wire [PORTS-1:0] al_ok_i;

  // Results in TG
  output reg [PORTS*DST_W-1:0] tg_status_o;
  output reg [PORTS*CAUSE_W-1:0] tg_cause_o;
  output wire [PORTS*PADDR_W-1:0] tg_paddr_o;
  output wire [PORTS-1:0] tg_io_o;
  output wire [PORTS-1:0] tg_cross_o;
  output wire [PORTS-1:0] tg_seen_o;

  // Parity errors found by the DTLB
  output wire [PORTS-1:0] perr_o;
  output wire [PORTS*HART_W-1:0] perr_hart_o;
  output wire [PORTS*VPN_W-1:0] perr_vpn_o;

  wire [BR_MASK_W-1:0] brk_bit = {{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i;
  wire [BR_MASK_W-1:0] brk_clear = (brk_valid_i && !brk_mispredict_i) ? brk_bit : {BR_MASK_W{1'b0}};

  // EX to TG registers
  reg [PORTS-1:0] tg_valid_q;
  reg [PORTS*HART_W-1:0] tg_hart_q;
  reg [PORTS*VPAGE_W-1:0] tg_vpage_q;
  reg [PORTS*PC_W-1:0] tg_addr_q;
  reg [PORTS*SIZE_W-1:0] tg_size_q;
  reg [PORTS-1:0] tg_store_q;
  reg [PORTS*ROB_ID_W-1:0] tg_rob_q;
  reg [PORTS*BR_MASK_W-1:0] tg_mask_q;

  reg [PORTS-1:0] ex_alive;
  reg [PORTS-1:0] tg_alive;
  reg [BR_MASK_W-1:0] ex_mask;
  reg [BR_MASK_W-1:0] tg_mask;
  integer p;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      ex_mask = ex_br_mask_i[p*BR_MASK_W+:BR_MASK_W];
      tg_mask = tg_mask_q[p*BR_MASK_W+:BR_MASK_W];
      ex_alive[p] = ex_valid_i[p] && !(brk_valid_i && brk_mispredict_i && ex_mask[brk_tag_i]) &&
          !(flush_valid_i && flush_hart_i == ex_hart_i[p*HART_W+:HART_W]);
      tg_alive[p] = tg_valid_q[p] && !(brk_valid_i && brk_mispredict_i && tg_mask[brk_tag_i]) &&
          !(flush_valid_i && flush_hart_i == tg_hart_q[p*HART_W+:HART_W]);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tg_valid_q <= {PORTS{1'b0}};
      tg_hart_q  <= {PORTS * HART_W{1'b0}};
      tg_vpage_q <= {PORTS * VPAGE_W{1'b0}};
      tg_addr_q  <= {PORTS * PC_W{1'b0}};
      tg_size_q  <= {PORTS * SIZE_W{1'b0}};
      tg_store_q <= {PORTS{1'b0}};
      tg_rob_q   <= {PORTS * ROB_ID_W{1'b0}};
      tg_mask_q  <= {PORTS * BR_MASK_W{1'b0}};
    end else begin
      tg_valid_q <= ex_alive;
      tg_hart_q  <= ex_hart_i;
      tg_vpage_q <= ex_vpage_i;
      tg_addr_q  <= ex_addr_i;
      tg_size_q  <= ex_size_i;
      tg_store_q <= ex_store_i;
      tg_rob_q   <= ex_rob_id_i;
      tg_mask_q  <= ex_br_mask_i & ~{PORTS{brk_clear}};
    end
  end

  // Per-hart inputs padded to the largest hart count
  wire [MAX_HARTS*2-1:0] dpriv_all = {{(MAX_HARTS - NUM_HARTS) * 2{1'b0}}, dpriv_i};
  wire [MAX_HARTS*PMP_HART_W-1:0] pmp_state_all = {
    {(MAX_HARTS - NUM_HARTS) * PMP_HART_W{1'b0}}, pmp_state_i
  };

  // Physical address, PMA and PMP of each port
  wire [PORTS-1:0] pmp_ok;

  genvar g;
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      wire [HART_W-1:0] hart = tg_hart_q[g*HART_W+:HART_W];
      wire [PC_W-1:0] addr = tg_addr_q[g*PC_W+:PC_W];
      wire [PADDR_W-1:0] paddr = {tlb_ppn_i[g*PPN_W+:PPN_W], addr[PAGE_OFF_W-1:0]};
      wire [PMP_WORDS-1:0] word_one = {{(PMP_WORDS - 1) {1'b0}}, 1'b1} << paddr[3:2];
      wire [PMP_WORDS-1:0] words = (tg_size_q[g*SIZE_W+:SIZE_W] == SIZE_8B) ?
          (paddr[3] ? 4'b1100 : 4'b0011) : word_one;
      wire [PMP_WORDS-1:0] word_ok_unused;
      wire [PMP_HART_W-1:0] pmp_state = hart[0] ? pmp_state_all[PMP_HART_W+:PMP_HART_W] :
          pmp_state_all[0+:PMP_HART_W];
      wire [1:0] priv = hart[0] ? dpriv_all[3:2] : dpriv_all[1:0];

      jc_mmu_pmp_chk u_pmp (
          .state_i  (pmp_state),
          .priv_i   (priv),
          .acc_i    (tg_store_q[g] ? ACC_STORE : ACC_LOAD),
          .block_i  (paddr[PADDR_W-1:4]),
          .words_i  (words),
          .word_ok_o(word_ok_unused),
          .ok_o     (pmp_ok[g])
      );

      assign tg_paddr_o[g*PADDR_W+:PADDR_W] = paddr;
      assign tg_io_o[g] = (paddr < IO_LIMIT);
      assign tg_cross_o[g] = (addr[PC_W-1:PAGE_OFF_W] != tg_vpage_q[g*VPAGE_W+:VPAGE_W]);
      assign tg_seen_o[g] = tg_valid_q[g] && !tg_cross_o[g];
      assign perr_o[g] = tg_valid_q[g] && tlb_perr_i[g] && !perr_held_i[g];
      assign perr_hart_o[g*HART_W+:HART_W] = hart;
      assign perr_vpn_o[g*VPN_W+:VPN_W] = tg_vpage_q[g*VPAGE_W+:VPN_W];
    end
  endgenerate

  // Miss hand-off, with this cycle's branch resolution applied
  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      al_valid_o[p] = tg_alive[p] && tlb_miss_i[p] && !tg_cross_o[p] &&
          !(tlb_perr_i[p] && perr_held_i[p]);
    end
  end

  assign al_hart_o = tg_hart_q;
  assign al_store_o = tg_store_q;
  assign al_rob_id_o = tg_rob_q;
  assign al_br_mask_o = tg_mask_q & ~{PORTS{brk_clear}};

  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_vpn
      assign al_vpn_o[g*VPN_W+:VPN_W] = tg_vpage_q[g*VPAGE_W+:VPN_W];
    end
  endgenerate

  // Status and cause
  reg store;
  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      store = tg_store_q[p];
      tg_cause_o[p*CAUSE_W+:CAUSE_W] = store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
      if (tlb_hit_i[p]) begin
        if (tlb_pfault_i[p]) begin
          tg_status_o[p*DST_W+:DST_W] = DST_FAULT;
          tg_cause_o[p*CAUSE_W+:CAUSE_W] = store ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
        end else if (tlb_afault_i[p] || !pmp_ok[p]) begin
          tg_status_o[p*DST_W+:DST_W] = DST_FAULT;
        end else begin
          tg_status_o[p*DST_W+:DST_W] = DST_OK;
        end
      end else if (tlb_perr_i[p] && perr_held_i[p]) begin
        tg_status_o[p*DST_W+:DST_W] = DST_REPLAY;
      end else if (al_ok_i[p]) begin
        tg_status_o[p*DST_W+:DST_W] = DST_WAIT;
      end else begin
        tg_status_o[p*DST_W+:DST_W] = DST_REPLAY;
      end
    end
  end

endmodule
