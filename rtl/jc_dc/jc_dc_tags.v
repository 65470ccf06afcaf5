// Tag, valid, dirty and pseudo-LRU arrays

module jc_dc_tags (
    clk_i,
    rst_ni,
    ld_set_i,
    ld_tags_o,
    ld_valid_o,
    ld_dirty_o,
    mp_set_i,
    mp_tags_o,
    mp_valid_o,
    mp_dirty_o,
    mp_plru_o,
    tag_we_i,
    tag_set_i,
    tag_way_i,
    tag_data_i,
    tag_install_i,
    line_we_i,
    line_set_i,
    line_way_i,
    line_valid_i,
    line_dirty_i,
    dirty_we_i,
    dirty_set_i,
    dirty_way_i,
    touch_valid_i,
    touch_set_i,
    touch_way_i,
    dirty_sets_o,
    inj_arm_i,
    inj_double_i,
    inj_target_i,
    inj_bit0_i,
    inj_bit1_i,
    inj_done_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_dc_defs.vh"

  localparam LINES = L1D_SETS * L1D_WAYS;
  localparam TOUCH_N = 3;

  input wire clk_i;
  input wire rst_ni;

  // Load pipe read ports, pipe p in slice p
  input wire [2*L1D_SET_W-1:0] ld_set_i;
  output wire [2*L1D_WAYS*DC_TAG_WORD_W-1:0] ld_tags_o;
  output wire [2*L1D_WAYS-1:0] ld_valid_o;
  output wire [2*L1D_WAYS-1:0] ld_dirty_o;

  // Main pipe read port
  input wire [L1D_SET_W-1:0] mp_set_i;
  output wire [L1D_WAYS*DC_TAG_WORD_W-1:0] mp_tags_o;
  output wire [L1D_WAYS-1:0] mp_valid_o;
  output wire [L1D_WAYS-1:0] mp_dirty_o;
  output wire [DC_PLRU_W-1:0] mp_plru_o;

  // Tag write, encoded here
  input wire tag_we_i;
  input wire [L1D_SET_W-1:0] tag_set_i;
  input wire [DC_WAY_W-1:0] tag_way_i;
  input wire [L1D_TAG_W-1:0] tag_data_i;
  input wire tag_install_i;

  // Valid and dirty of one line, from MP0
  input wire line_we_i;
  input wire [L1D_SET_W-1:0] line_set_i;
  input wire [DC_WAY_W-1:0] line_way_i;
  input wire line_valid_i;
  input wire line_dirty_i;

  // Dirty set by a write in MP2
  input wire dirty_we_i;
  input wire [L1D_SET_W-1:0] dirty_set_i;
  input wire [DC_WAY_W-1:0] dirty_way_i;

  // Pseudo-LRU touches, applied in index order
  input wire [TOUCH_N-1:0] touch_valid_i;
  input wire [TOUCH_N*L1D_SET_W-1:0] touch_set_i;
  input wire [TOUCH_N*DC_WAY_W-1:0] touch_way_i;

  output wire [L1D_SETS-1:0] dirty_sets_o;

  // Error injection
  input wire inj_arm_i;
  input wire inj_double_i;
  input wire [APB_ARRAY_W-1:0] inj_target_i;
  input wire [APB_ERR_INJ_POS_W-1:0] inj_bit0_i;
  input wire [APB_ERR_INJ_POS_W-1:0] inj_bit1_i;
  output wire inj_done_o;

  reg [LINES-1:0] valid_q;
  reg [LINES-1:0] dirty_q;
  reg [DC_PLRU_W-1:0] plru_q[0:L1D_SETS-1];

  wire [DC_TAG_CHK_W-1:0] tag_check;
  wire [DC_TAG_WORD_W-1:0] tag_word;
  wire [DC_TAG_WORD_W-1:0] inj_flip;
  wire inj_hit;

  // Encode the tag and apply an armed injection to an install
  jc_dc_secded_enc #(
      .DATA_W (L1D_TAG_W),
      .CHECK_W(DC_TAG_CHK_W)
  ) u_enc (
      .data_i (tag_data_i),
      .check_o(tag_check)
  );

  genvar pos;
  generate
    for (pos = 0; pos < DC_TAG_WORD_W; pos = pos + 1) begin : g_flip
      assign inj_flip[pos] = (inj_bit0_i == pos) || (inj_double_i && (inj_bit1_i == pos));
    end
  endgenerate

  assign inj_hit = tag_we_i && tag_install_i && inj_arm_i && (inj_target_i == APB_ARRAY_L1D_TAG);
  assign tag_word = {tag_check, tag_data_i} ^ (inj_hit ? inj_flip : {DC_TAG_WORD_W{1'b0}});
  assign inj_done_o = inj_hit;

  // One tag array per way, three read ports
  genvar way;
  generate
    for (way = 0; way < L1D_WAYS; way = way + 1) begin : g_way
      reg [DC_TAG_WORD_W-1:0] tag_q[0:L1D_SETS-1];

      always @(posedge clk_i) begin
        if (tag_we_i && (tag_way_i == way)) begin
          tag_q[tag_set_i] <= tag_word;
        end
      end

      assign ld_tags_o[way*DC_TAG_WORD_W+:DC_TAG_WORD_W] = tag_q[ld_set_i[0+:L1D_SET_W]];
      assign ld_tags_o[(L1D_WAYS+way)*DC_TAG_WORD_W+:DC_TAG_WORD_W] =
          tag_q[ld_set_i[L1D_SET_W+:L1D_SET_W]];
      assign mp_tags_o[way*DC_TAG_WORD_W+:DC_TAG_WORD_W] = tag_q[mp_set_i];
    end
  endgenerate

  assign ld_valid_o = {
    valid_q[ld_set_i[L1D_SET_W+:L1D_SET_W]*L1D_WAYS+:L1D_WAYS],
    valid_q[ld_set_i[0+:L1D_SET_W]*L1D_WAYS+:L1D_WAYS]
  };
  assign ld_dirty_o = {
    dirty_q[ld_set_i[L1D_SET_W+:L1D_SET_W]*L1D_WAYS+:L1D_WAYS],
    dirty_q[ld_set_i[0+:L1D_SET_W]*L1D_WAYS+:L1D_WAYS]
  };
  assign mp_valid_o = valid_q[mp_set_i*L1D_WAYS+:L1D_WAYS];
  assign mp_dirty_o = dirty_q[mp_set_i*L1D_WAYS+:L1D_WAYS];
  assign mp_plru_o = plru_q[mp_set_i];

  // Dirty lines per set
  genvar set;
  generate
    for (set = 0; set < L1D_SETS; set = set + 1) begin : g_sum
      assign dirty_sets_o[set] = |(valid_q[set*L1D_WAYS+:L1D_WAYS] & dirty_q[set*L1D_WAYS+:L1D_WAYS]);
    end
  endgenerate

  // Valid and dirty, the MP0 update wins over the MP2 dirty set
  wire [DC_ROW_W-1:0] dirty_line = {dirty_set_i, dirty_way_i};
  wire [DC_ROW_W-1:0] state_line = {line_set_i, line_way_i};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {LINES{1'b0}};
      dirty_q <= {LINES{1'b0}};
    end else begin
      if (dirty_we_i) begin
        dirty_q[dirty_line] <= 1'b1;
      end
      if (line_we_i) begin
        valid_q[state_line] <= line_valid_i;
        dirty_q[state_line] <= line_dirty_i;
      end
    end
  end

  // Point the tree away from a touched way
  function [DC_PLRU_W-1:0] plru_touch;
    input [DC_PLRU_W-1:0] bits;
    input [DC_WAY_W-1:0] touched;
    reg [DC_PLRU_W-1:0] next;
    begin
      next = bits;
      next[0] = !touched[2];
      next[1+touched[2]] = !touched[1];
      next[3+touched[2:1]] = !touched[0];
      plru_touch = next;
    end
  endfunction

  genvar tset;
  generate
    for (tset = 0; tset < L1D_SETS; tset = tset + 1) begin : g_plru
      localparam [L1D_SET_W-1:0] SET = tset;
      integer step;
      reg [DC_PLRU_W-1:0] bits;

      always @(*) begin
        bits = plru_q[tset];
        for (step = 0; step < TOUCH_N; step = step + 1) begin
          if (touch_valid_i[step] && (touch_set_i[step*L1D_SET_W+:L1D_SET_W] == SET)) begin
            bits = plru_touch(bits, touch_way_i[step*DC_WAY_W+:DC_WAY_W]);
          end
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          plru_q[tset] <= {DC_PLRU_W{1'b0}};
        end else begin
          plru_q[tset] <= bits;
        end
      end
    end
  endgenerate

endmodule
