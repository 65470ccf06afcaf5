// Walk cache of non-leaf PTEs

module jc_mmu_wcache #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    lk_hart_i,
    lk_asid_i,
    lk_key_i,
    lk_hit_o,
    lk_level_o,
    lk_ppn_o,
    lk_g_o,
    ins_valid_i,
    ins_hart_i,
    ins_asid_i,
    ins_g_i,
    ins_mid_i,
    ins_key_i,
    ins_ppn_i,
    sf_valid_i,
    sf_hart_i,
    sf_asid_valid_i,
    sf_asid_i
);

  `include "jc_params.vh"
  `include "jc_mmu_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Lookup: the deepest table that a walk of this page can start from
  input wire [HART_W-1:0] lk_hart_i;
  input wire [ASID_W-1:0] lk_asid_i;
  input wire [WC_KEY_W-1:0] lk_key_i;
  output reg lk_hit_o;
  output reg [LEVEL_W-1:0] lk_level_o;
  output reg [PPN_W-1:0] lk_ppn_o;
  output reg lk_g_o;

  // Insert: a root-level pointer (mid clear, key VPN[2]) or a mid-level pointer (key VPN[2:1])
  input wire ins_valid_i;
  input wire [HART_W-1:0] ins_hart_i;
  input wire [ASID_W-1:0] ins_asid_i;
  input wire ins_g_i;
  input wire ins_mid_i;
  input wire [WC_KEY_W-1:0] ins_key_i;
  input wire [PPN_W-1:0] ins_ppn_i;

  // SFENCE.VMA of one hart
  input wire sf_valid_i;
  input wire [HART_W-1:0] sf_hart_i;
  input wire sf_asid_valid_i;
  input wire [ASID_W-1:0] sf_asid_i;

  reg [WALK_CACHE_N-1:0] valid_q;
  reg [WALK_CACHE_N-1:0] mid_q;
  reg [WALK_CACHE_N-1:0] g_q;
  reg [WALK_CACHE_N*HART_W-1:0] hart_q;
  reg [WALK_CACHE_N*ASID_W-1:0] asid_q;
  reg [WALK_CACHE_N*WC_KEY_W-1:0] key_q;
  reg [WALK_CACHE_N*PPN_W-1:0] ppn_q;
  reg [WC_IDX_W-1:0] next_q;

  // Match the page's prefixes, the lowest entry wins
  reg [WALK_CACHE_N-1:0] ctx_match;
  reg [WALK_CACHE_N-1:0] mid_hit;
  reg [WALK_CACHE_N-1:0] root_hit;
  reg [PPN_W-1:0] mid_ppn;
  reg [PPN_W-1:0] root_ppn;
  reg mid_g;
  reg root_g;
  integer i;

  always @(*) begin
    mid_ppn  = {PPN_W{1'b0}};
    root_ppn = {PPN_W{1'b0}};
    mid_g    = 1'b0;
    root_g   = 1'b0;
    for (i = WALK_CACHE_N - 1; i >= 0; i = i - 1) begin
      ctx_match[i] = valid_q[i] && (hart_q[i*HART_W+:HART_W] == lk_hart_i) &&
          (g_q[i] || asid_q[i*ASID_W+:ASID_W] == lk_asid_i);
      mid_hit[i] = ctx_match[i] && mid_q[i] && (key_q[i*WC_KEY_W+:WC_KEY_W] == lk_key_i);
      root_hit[i] = ctx_match[i] && !mid_q[i] &&
          (key_q[i*WC_KEY_W+VPN_PART_W+:VPN_PART_W] == lk_key_i[WC_KEY_W-1:VPN_PART_W]);
      if (mid_hit[i]) begin
        mid_ppn = ppn_q[i*PPN_W+:PPN_W];
        mid_g   = g_q[i];
      end
      if (root_hit[i]) begin
        root_ppn = ppn_q[i*PPN_W+:PPN_W];
        root_g   = g_q[i];
      end
    end
    lk_hit_o = |(mid_hit | root_hit);
    if (|mid_hit) begin
      lk_level_o = LEVEL_4K;
      lk_ppn_o   = mid_ppn;
      lk_g_o     = mid_g;
    end else begin
      lk_level_o = LEVEL_2M;
      lk_ppn_o   = root_ppn;
      lk_g_o     = root_g;
    end
  end

  // Insert over the same prefix, else into a free entry, else round robin
  wire sf_block = sf_valid_i && (sf_hart_i == ins_hart_i);
  wire ins_go = ins_valid_i && !sf_block;
  reg [WALK_CACHE_N-1:0] same;
  reg [WC_IDX_W-1:0] same_idx;
  reg [WC_IDX_W-1:0] free_idx;
  reg [WC_IDX_W-1:0] ins_idx;
  integer j;

  always @(*) begin
    same_idx = {WC_IDX_W{1'b0}};
    free_idx = {WC_IDX_W{1'b0}};
    for (j = WALK_CACHE_N - 1; j >= 0; j = j - 1) begin
      same[j] = valid_q[j] && (mid_q[j] == ins_mid_i) &&
          (hart_q[j*HART_W+:HART_W] == ins_hart_i) && (g_q[j] == ins_g_i) &&
          (asid_q[j*ASID_W+:ASID_W] == ins_asid_i) && (key_q[j*WC_KEY_W+:WC_KEY_W] == ins_key_i);
      if (same[j]) same_idx = j[WC_IDX_W-1:0];
      if (!valid_q[j]) free_idx = j[WC_IDX_W-1:0];
    end
    if (|same) ins_idx = same_idx;
    else if (!(&valid_q)) ins_idx = free_idx;
    else ins_idx = next_q;
  end

  // Entries of the hart, globals kept when an ASID is given
  reg [WALK_CACHE_N-1:0] sf_clear;
  integer s;

  always @(*) begin
    for (s = 0; s < WALK_CACHE_N; s = s + 1) begin
      sf_clear[s] = sf_valid_i && (hart_q[s*HART_W+:HART_W] == sf_hart_i) &&
          (!sf_asid_valid_i || (!g_q[s] && asid_q[s*ASID_W+:ASID_W] == sf_asid_i));
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {WALK_CACHE_N{1'b0}};
      mid_q <= {WALK_CACHE_N{1'b0}};
      g_q <= {WALK_CACHE_N{1'b0}};
      hart_q <= {WALK_CACHE_N * HART_W{1'b0}};
      asid_q <= {WALK_CACHE_N * ASID_W{1'b0}};
      key_q <= {WALK_CACHE_N * WC_KEY_W{1'b0}};
      ppn_q <= {WALK_CACHE_N * PPN_W{1'b0}};
      next_q <= {WC_IDX_W{1'b0}};
    end else begin
      valid_q <= valid_q & ~sf_clear;
      if (ins_go) begin
        valid_q[ins_idx] <= 1'b1;
        mid_q[ins_idx] <= ins_mid_i;
        g_q[ins_idx] <= ins_g_i;
        hart_q[ins_idx*HART_W+:HART_W] <= ins_hart_i;
        asid_q[ins_idx*ASID_W+:ASID_W] <= ins_asid_i;
        key_q[ins_idx*WC_KEY_W+:WC_KEY_W] <= ins_key_i;
        ppn_q[ins_idx*PPN_W+:PPN_W] <= ins_ppn_i;
        if (!(|same) && (&valid_q)) next_q <= next_q + 1'b1;
      end
    end
  end

endmodule
