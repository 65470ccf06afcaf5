// F2 way select, parity and fetch checks

module jc_fe_f2 #(
    parameter NUM_HARTS = 2
) (
    f2_valid_i,
    f2_hart_i,
    f2_poff_i,
    f2_set_i,
    tlb_hit_i,
    tlb_miss_i,
    tlb_pfault_i,
    tlb_afault_i,
    tlb_ppn_i,
    tlb_perr_i,
    tag_i,
    valid_i,
    data_i,
    pmp_ok_i,
    err_valid_i,
    err_line_i,
    pend_fault_i,
    pend_cause_i,
    srv_valid_i,
    srv_line_i,
    srv_block_i,
    srv_data_i,
    paddr_o,
    tlb_wait_o,
    fault_o,
    pend_use_o,
    err_use_o,
    index_bad_o,
    parity_o,
    pinv_ways_o,
    hit_o,
    miss_o,
    srv_hit_o,
    data_o,
    hwfault_o,
    cause_o,
    evt_valid_o,
    evt_array_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_fe_defs.vh"

  localparam WORD_BITS = 32;

  input wire f2_valid_i;
  input wire [HART_W-1:0] f2_hart_i;
  input wire [PAGE_OFF_W-1:0] f2_poff_i;
  input wire [L1I_SET_W-1:0] f2_set_i;

  // ITLB result of the F1 lookup
  input wire tlb_hit_i;
  input wire tlb_miss_i;
  input wire tlb_pfault_i;
  input wire tlb_afault_i;
  input wire [PPN_W-1:0] tlb_ppn_i;
  input wire tlb_perr_i;

  // Set read in F1
  input wire [L1I_WAYS*L1I_TAGW_BITS-1:0] tag_i;
  input wire [L1I_WAYS-1:0] valid_i;
  input wire [L1I_WAYS*L1I_ROW_BITS-1:0] data_i;

  // PMP by 4-byte word of the block
  input wire [L1I_PAR_N-1:0] pmp_ok_i;

  // Failed fills and translation faults waiting for a refetch
  input wire [NUM_HARTS-1:0] err_valid_i;
  input wire [NUM_HARTS*LINE_ADDR_W-1:0] err_line_i;
  input wire [NUM_HARTS-1:0] pend_fault_i;
  input wire [NUM_HARTS*CAUSE_W-1:0] pend_cause_i;

  // Blocks of fills that were not installed, one per hart
  input wire [NUM_HARTS-1:0] srv_valid_i;
  input wire [NUM_HARTS*LINE_ADDR_W-1:0] srv_line_i;
  input wire [NUM_HARTS*L1I_BEAT_W-1:0] srv_block_i;
  input wire [NUM_HARTS*BLOCK_BITS-1:0] srv_data_i;

  output wire [PADDR_W-1:0] paddr_o;
  output wire tlb_wait_o;
  output wire fault_o;
  output wire pend_use_o;
  output wire err_use_o;
  output wire index_bad_o;
  output wire parity_o;
  output reg [L1I_WAYS-1:0] pinv_ways_o;
  output wire hit_o;
  output wire miss_o;
  output wire srv_hit_o;
  output reg [BLOCK_BITS-1:0] data_o;
  output reg [HW_N-1:0] hwfault_o;
  output reg [CAUSE_W-1:0] cause_o;
  output wire evt_valid_o;
  output wire [EVT_ARRAY_W-1:0] evt_array_o;

  assign paddr_o = {tlb_ppn_i, f2_poff_i};

  wire [L1I_TAG_W-1:0] ptag = paddr_o[PADDR_W-1:L1I_SET_W+LINE_OFF_W];
  wire [LINE_ADDR_W-1:0] pline = paddr_o[PADDR_W-1:LINE_OFF_W];

  // State of the block's hart
  reg pend;
  reg err_hit;
  reg [CAUSE_W-1:0] pend_cause;
  reg srv_match;
  reg [BLOCK_BITS-1:0] srv_data;

  always @(*) begin : b_pend
    integer h;
    pend = 1'b0;
    err_hit = 1'b0;
    pend_cause = {CAUSE_W{1'b0}};
    srv_match = 1'b0;
    srv_data = {BLOCK_BITS{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (f2_hart_i == h[HART_W-1:0]) begin
        pend = pend_fault_i[h];
        err_hit = err_valid_i[h] && err_line_i[h*LINE_ADDR_W+:LINE_ADDR_W] == pline;
        pend_cause = pend_cause_i[h*CAUSE_W+:CAUSE_W];
        srv_match = srv_valid_i[h] && srv_line_i[h*LINE_ADDR_W+:LINE_ADDR_W] == pline &&
            srv_block_i[h*L1I_BEAT_W+:L1I_BEAT_W] == paddr_o[LINE_OFF_W-1:BLOCK_OFF_W];
        srv_data = srv_data_i[h*BLOCK_BITS+:BLOCK_BITS];
      end
    end
  end

  // Tag compare and parity per way
  reg [L1I_WAYS-1:0] tag_perr;
  reg [L1I_WAYS-1:0] way_hit;
  reg [L1I_ROW_BITS-1:0] row;
  reg data_perr;
  reg [L1I_TAGW_BITS-1:0] tword;

  always @(*) begin : b_row
    integer k;
    integer w;
    row = {L1I_ROW_BITS{1'b0}};
    for (w = 0; w < L1I_WAYS; w = w + 1) begin
      tword = tag_i[w*L1I_TAGW_BITS+:L1I_TAGW_BITS];
      tag_perr[w] = valid_i[w] && ^tword;
      way_hit[w] = valid_i[w] && !tag_perr[w] && tword[L1I_TAG_W-1:0] == ptag;
      row = row | (data_i[w*L1I_ROW_BITS+:L1I_ROW_BITS] & {L1I_ROW_BITS{way_hit[w]}});
    end
    data_perr = 1'b0;
    for (k = 0; k < L1I_PAR_N; k = k + 1) begin
      data_perr = data_perr || (^row[k*WORD_BITS+:WORD_BITS] != row[BLOCK_BITS+k]);
    end
  end

  // Outcome in priority order
  wire tlb_fault = tlb_pfault_i || tlb_afault_i;
  wire io_fault = tlb_hit_i && paddr_o < IO_LIMIT;
  wire any_tag_perr = |tag_perr;
  wire any_hit = |way_hit;

  assign tlb_wait_o = f2_valid_i && tlb_miss_i && !pend;
  assign pend_use_o = f2_valid_i && tlb_miss_i && pend;
  assign index_bad_o = f2_valid_i && tlb_hit_i && !tlb_fault && !io_fault &&
      paddr_o[PAGE_OFF_W] != f2_set_i[L1I_SET_W-1];
  wire checked = f2_valid_i && tlb_hit_i && !tlb_fault && !io_fault && !index_bad_o;
  wire tag_bad = checked && any_tag_perr;
  wire data_bad = checked && !any_tag_perr && any_hit && data_perr;
  assign parity_o = tag_bad || data_bad;
  assign srv_hit_o = checked && !any_tag_perr && !any_hit && !err_hit && srv_match;
  assign hit_o = (checked && !any_tag_perr && any_hit && !data_perr) || srv_hit_o;
  assign err_use_o = checked && !any_tag_perr && !any_hit && err_hit;
  assign miss_o = checked && !any_tag_perr && !any_hit && !err_hit && !srv_match;

  // A kept block stands in for a way that misses
  always @(*) begin
    data_o = srv_hit_o ? srv_data : row[BLOCK_BITS-1:0];
  end
  assign fault_o = pend_use_o || (f2_valid_i && tlb_hit_i && (tlb_fault || io_fault)) || err_use_o;

  always @(*) begin : b_pinv_ways
    integer k;
    pinv_ways_o = tag_bad ? tag_perr : way_hit;
    hwfault_o   = {HW_N{1'b1}};
    cause_o     = CAUSE_INSN_ACCESS;
    if (pend_use_o) begin
      cause_o = pend_cause;
    end else if (tlb_pfault_i) begin
      cause_o = CAUSE_INSN_PAGE;
    end else if (hit_o) begin
      for (k = 0; k < L1I_PAR_N; k = k + 1) begin
        hwfault_o[2*k]   = !pmp_ok_i[k];
        hwfault_o[2*k+1] = !pmp_ok_i[k];
      end
    end
  end

  // Parity events, the ITLB's included
  assign evt_valid_o = parity_o || (f2_valid_i && tlb_perr_i);
  assign evt_array_o = tag_bad ? INJ_L1I_TAG : data_bad ? INJ_L1I_DATA : INJ_ITLB;

endmodule
