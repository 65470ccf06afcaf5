// L1I tag, valid and data arrays

module jc_fe_l1i (
    clk_i,
    rst_ni,
    rd_en_i,
    rd_row_i,
    rd_data_o,
    lk_set_i,
    lk_tag_o,
    lk_valid_o,
    pinv_valid_i,
    pinv_set_i,
    pinv_ways_i,
    wr_en_i,
    wr_first_i,
    wr_way_i,
    wr_row_i,
    wr_data_i,
    ins_valid_i,
    ins_set_i,
    ins_way_i,
    ins_tag_i,
    bi_valid_i,
    bi_line_i,
    fencei_i,
    vic_set_i,
    vic_excl_i,
    vic_take_i,
    vic_way_o,
    inj_arm_i,
    inj_double_i,
    inj_target_i,
    inj_bit0_i,
    inj_bit1_i,
    inj_done_o
);

  `include "jc_params.vh"
  `include "jc_fe_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // F1 data read, data in F2
  input wire rd_en_i;
  input wire [L1I_ROW_W-1:0] rd_row_i;
  output wire [L1I_WAYS*L1I_ROW_BITS-1:0] rd_data_o;

  // F2 tag lookup
  input wire [L1I_SET_W-1:0] lk_set_i;
  output reg [L1I_WAYS*L1I_TAGW_BITS-1:0] lk_tag_o;
  output reg [L1I_WAYS-1:0] lk_valid_o;

  // Parity invalidation from F2
  input wire pinv_valid_i;
  input wire [L1I_SET_W-1:0] pinv_set_i;
  input wire [L1I_WAYS-1:0] pinv_ways_i;

  // Fill row write
  input wire wr_en_i;
  input wire wr_first_i;
  input wire [L1I_WAY_W-1:0] wr_way_i;
  input wire [L1I_ROW_W-1:0] wr_row_i;
  input wire [BLOCK_BITS-1:0] wr_data_i;

  // Line install
  input wire ins_valid_i;
  input wire [L1I_SET_W-1:0] ins_set_i;
  input wire [L1I_WAY_W-1:0] ins_way_i;
  input wire [L1I_TAG_W-1:0] ins_tag_i;

  // Back-invalidate and FENCE.I
  input wire bi_valid_i;
  input wire [LINE_ADDR_W-1:0] bi_line_i;
  input wire fencei_i;

  // Victim choice
  input wire [L1I_SET_W-1:0] vic_set_i;
  input wire [L1I_WAYS-1:0] vic_excl_i;
  input wire vic_take_i;
  output reg [L1I_WAY_W-1:0] vic_way_o;

  // Error injection
  input wire inj_arm_i;
  input wire inj_double_i;
  input wire [2:0] inj_target_i;
  input wire [INJ_POS_W-1:0] inj_bit0_i;
  input wire [INJ_POS_W-1:0] inj_bit1_i;
  output wire inj_done_o;

  localparam WORD_BITS = 32;

  wire [L1I_WAYS*L1I_TAGW_BITS-1:0] tag_lk;
  wire [L1I_WAYS*L1I_TAGW_BITS-1:0] tag_ins;
  wire [L1I_WAYS*L1I_TAGW_BITS-1:0] tag_bi;
  reg [L1I_SETS*L1I_WAYS-1:0] valid_q;
  reg [L1I_WAYS*L1I_SETS-1:0] valid_d;
  reg [L1I_WAY_W-1:0] rr_q;

  // Injection flips
  reg [L1I_ROW_BITS-1:0] data_flip;
  reg [L1I_TAGW_BITS-1:0] tag_flip;

  always @(*) begin : b_data_flip
    integer b;
    data_flip = {L1I_ROW_BITS{1'b0}};
    tag_flip  = {L1I_TAGW_BITS{1'b0}};
    for (b = 0; b < L1I_ROW_BITS; b = b + 1) begin
      data_flip[b] = (inj_bit0_i == b[INJ_POS_W-1:0]) ||
          (inj_double_i && inj_bit1_i == b[INJ_POS_W-1:0]);
    end
    for (b = 0; b < L1I_TAGW_BITS; b = b + 1) begin
      tag_flip[b] = (inj_bit0_i == b[INJ_POS_W-1:0]) ||
          (inj_double_i && inj_bit1_i == b[INJ_POS_W-1:0]);
    end
  end

  // Fill row with parity
  reg [L1I_PAR_N-1:0] wr_par;

  always @(*) begin : b_wr_par
    integer k;
    for (k = 0; k < L1I_PAR_N; k = k + 1) begin
      wr_par[k] = ^wr_data_i[k*WORD_BITS+:WORD_BITS];
    end
  end

  wire inj_data = inj_arm_i && inj_target_i == INJ_L1I_DATA && wr_en_i && wr_first_i;
  wire [L1I_ROW_BITS-1:0] wr_word = {wr_par, wr_data_i} ^
      (inj_data ? data_flip : {L1I_ROW_BITS{1'b0}});

  // Data arrays, one per way
  genvar w;
  generate
    for (w = 0; w < L1I_WAYS; w = w + 1) begin : g_way
      wire way_wr = wr_en_i && wr_way_i == w;

      jc_ram_sp #(
          .DEPTH(L1I_ROWS),
          .WIDTH(L1I_ROW_BITS)
      ) u_data (
          .clk_i  (clk_i),
          .en_i   (rd_en_i || way_wr),
          .we_i   (way_wr),
          .addr_i (way_wr ? wr_row_i : rd_row_i),
          .wdata_i(wr_word),
          .rdata_o(rd_data_o[w*L1I_ROW_BITS+:L1I_ROW_BITS])
      );
    end
  endgenerate

  // Tag lookup of one set

  always @(*) begin : b_lk_tag
    integer i;
    for (i = 0; i < L1I_WAYS; i = i + 1) begin
      lk_tag_o[i*L1I_TAGW_BITS+:L1I_TAGW_BITS] = tag_lk[i*L1I_TAGW_BITS+:L1I_TAGW_BITS];
      lk_valid_o[i] = valid_q[{lk_set_i, i[L1I_WAY_W-1:0]}];
    end
  end

  // Duplicate and back-invalidate matches
  wire [L1I_SET_W-1:0] bi_set = bi_line_i[L1I_SET_W-1:0];
  wire [L1I_TAG_W-1:0] bi_tag = bi_line_i[LINE_ADDR_W-1:L1I_SET_W];
  reg  [ L1I_WAYS-1:0] ins_dup;
  reg  [ L1I_WAYS-1:0] bi_hit;

  always @(*) begin : b_ins_dup
    integer i;
    for (i = 0; i < L1I_WAYS; i = i + 1) begin
      ins_dup[i] = valid_q[{ins_set_i, i[L1I_WAY_W-1:0]}] && i[L1I_WAY_W-1:0] != ins_way_i &&
          tag_ins[i*L1I_TAGW_BITS+:L1I_TAG_W] == ins_tag_i;
      bi_hit[i] = bi_valid_i && valid_q[{bi_set, i[L1I_WAY_W-1:0]}] &&
          tag_bi[i*L1I_TAGW_BITS+:L1I_TAG_W] == bi_tag;
    end
  end

  wire ins_go = ins_valid_i && !(|ins_dup);
  wire inj_tag = inj_arm_i && inj_target_i == INJ_L1I_TAG && ins_go;
  wire [L1I_TAGW_BITS-1:0] ins_word = {^ins_tag_i, ins_tag_i} ^
      (inj_tag ? tag_flip : {L1I_TAGW_BITS{1'b0}});

  assign inj_done_o = inj_data || inj_tag;

  // Next valid bits
  always @(*) begin : b_valid_d
    integer i;
    valid_d = valid_q;
    if (ins_go) valid_d[{ins_set_i, ins_way_i}] = 1'b1;
    if (wr_en_i && wr_first_i) valid_d[{wr_row_i[L1I_ROW_W-1:L1I_BEAT_W], wr_way_i}] = 1'b0;
    for (i = 0; i < L1I_WAYS; i = i + 1) begin
      if (pinv_valid_i && pinv_ways_i[i]) valid_d[{pinv_set_i, i[L1I_WAY_W-1:0]}] = 1'b0;
      if (bi_hit[i]) valid_d[{bi_set, i[L1I_WAY_W-1:0]}] = 1'b0;
    end
    if (fencei_i) valid_d = {L1I_SETS * L1I_WAYS{1'b0}};
  end

  // Victim: an invalid way, else the round-robin way, never an excluded one
  reg [L1I_WAY_W-1:0] rr_next;
  reg vic_found;

  always @(*) begin : b_vic_way
    integer i;
    vic_way_o = rr_q;
    vic_found = 1'b0;
    for (i = 0; i < L1I_WAYS; i = i + 1) begin
      if (!vic_found && !valid_q[{vic_set_i, i[L1I_WAY_W-1:0]}] && !vic_excl_i[i]) begin
        vic_way_o = i[L1I_WAY_W-1:0];
        vic_found = 1'b1;
      end
    end
    if (!vic_found && vic_excl_i[rr_q]) vic_way_o = rr_q + 1'b1;
    rr_next = vic_way_o + 1'b1;
  end

  // Tag arrays, one per way to keep each under the flop-array limit
  genvar way;
  generate
    for (way = 0; way < L1I_WAYS; way = way + 1) begin : g_tag
      localparam [L1I_WAY_W-1:0] WAY_ID = way;
      reg [L1I_TAGW_BITS-1:0] tag_q[0:L1I_SETS-1];

      always @(posedge clk_i) begin
        if (ins_go && ins_way_i == WAY_ID) tag_q[ins_set_i] <= ins_word;
      end

      assign tag_lk[way*L1I_TAGW_BITS+:L1I_TAGW_BITS]  = tag_q[lk_set_i];
      assign tag_ins[way*L1I_TAGW_BITS+:L1I_TAGW_BITS] = tag_q[ins_set_i];
      assign tag_bi[way*L1I_TAGW_BITS+:L1I_TAGW_BITS]  = tag_q[bi_set];
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {L1I_SETS * L1I_WAYS{1'b0}};
      rr_q <= {L1I_WAY_W{1'b0}};
    end else begin
      valid_q <= valid_d;
      if (vic_take_i) rr_q <= rr_next;
    end
  end

endmodule
