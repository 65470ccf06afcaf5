// Main pipe MP0 tag lookup, tag check and victim choice

module jc_dc_mplookup (
    set_i,
    tag_i,
    tag_words_i,
    tag_valid_i,
    tag_dirty_i,
    tag_plru_i,
    lock_valid_i,
    lock_set_i,
    lock_way_i,
    rx_valid_i,
    rx_set_i,
    rx_way_i,
    way_hit_o,
    hit_way_o,
    any_hit_o,
    hit_dirty_o,
    locked_hit_o,
    any_terr_o,
    err_way_o,
    err_single_o,
    err_tag_raw_o,
    err_tag_fixed_o,
    vict_way_o,
    vict_valid_o,
    vict_dirty_o,
    vict_line_o,
    dirty_any_o,
    clean_way_o,
    clean_line_o,
    clean_locked_o
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  input wire [L1D_SET_W-1:0] set_i;
  input wire [L1D_TAG_W-1:0] tag_i;
  input wire [L1D_WAYS*DC_TAG_WORD_W-1:0] tag_words_i;
  input wire [L1D_WAYS-1:0] tag_valid_i;
  input wire [L1D_WAYS-1:0] tag_dirty_i;
  input wire [DC_PLRU_W-1:0] tag_plru_i;

  // Ways that an install must not replace
  input wire lock_valid_i;
  input wire [L1D_SET_W-1:0] lock_set_i;
  input wire [DC_WAY_W-1:0] lock_way_i;
  input wire [MAX_HARTS-1:0] rx_valid_i;
  input wire [MAX_HARTS*L1D_SET_W-1:0] rx_set_i;
  input wire [MAX_HARTS*DC_WAY_W-1:0] rx_way_i;

  // Hit
  output wire [L1D_WAYS-1:0] way_hit_o;
  output wire [DC_WAY_W-1:0] hit_way_o;
  output wire any_hit_o;
  output wire hit_dirty_o;
  output wire locked_hit_o;

  // First tag with an error
  output wire any_terr_o;
  output wire [DC_WAY_W-1:0] err_way_o;
  output wire err_single_o;
  output wire [L1D_TAG_W-1:0] err_tag_raw_o;
  output wire [L1D_TAG_W-1:0] err_tag_fixed_o;

  // Victim of an install
  output wire [DC_WAY_W-1:0] vict_way_o;
  output wire vict_valid_o;
  output wire vict_dirty_o;
  output wire [LINE_ADDR_W-1:0] vict_line_o;

  // First dirty line of a clean step
  output wire dirty_any_o;
  output wire [DC_WAY_W-1:0] clean_way_o;
  output wire [LINE_ADDR_W-1:0] clean_line_o;
  output wire clean_locked_o;

  wire [L1D_WAYS-1:0] way_terr;
  wire [L1D_WAYS-1:0] way_single;
  wire [L1D_WAYS*L1D_TAG_W-1:0] way_fixed;

  genvar way;
  generate
    for (way = 0; way < L1D_WAYS; way = way + 1) begin : g_tagchk
      wire [DC_TAG_WORD_W-1:0] word = tag_words_i[way*DC_TAG_WORD_W+:DC_TAG_WORD_W];
      wire double;

      jc_dc_secded_dec #(
          .DATA_W (L1D_TAG_W),
          .CHECK_W(DC_TAG_CHK_W)
      ) u_dec (
          .data_i  (word[L1D_TAG_W-1:0]),
          .check_i (word[DC_TAG_WORD_W-1:L1D_TAG_W]),
          .data_o  (way_fixed[way*L1D_TAG_W+:L1D_TAG_W]),
          .single_o(way_single[way]),
          .double_o(double)
      );

      assign way_terr[way]  = tag_valid_i[way] && (way_single[way] || double);
      assign way_hit_o[way] = tag_valid_i[way] && (word[L1D_TAG_W-1:0] == tag_i);
    end
  endgenerate

  function [DC_WAY_W-1:0] first_way;
    input [L1D_WAYS-1:0] bits;
    integer index;
    begin
      first_way = {DC_WAY_W{1'b0}};
      for (index = L1D_WAYS - 1; index >= 0; index = index - 1) begin
        if (bits[index]) begin
          first_way = index[DC_WAY_W-1:0];
        end
      end
    end
  endfunction

  wire lock_here = lock_valid_i && (lock_set_i == set_i);

  assign hit_way_o = first_way(way_hit_o);
  assign any_hit_o = |way_hit_o;
  assign hit_dirty_o = tag_dirty_i[hit_way_o];
  assign locked_hit_o = lock_here && (lock_way_i == hit_way_o);

  assign any_terr_o = |way_terr;
  assign err_way_o = first_way(way_terr);
  assign err_single_o = way_single[err_way_o];
  assign err_tag_raw_o = tag_words_i[err_way_o*DC_TAG_WORD_W+:L1D_TAG_W];
  assign err_tag_fixed_o = way_fixed[err_way_o*L1D_TAG_W+:L1D_TAG_W];

  reg [L1D_WAYS-1:0] excluded;
  integer hart;

  always @(*) begin
    excluded = {L1D_WAYS{1'b0}};
    if (lock_here) begin
      excluded[lock_way_i] = 1'b1;
    end
    for (hart = 0; hart < MAX_HARTS; hart = hart + 1) begin
      if (rx_valid_i[hart] && (rx_set_i[hart*L1D_SET_W+:L1D_SET_W] == set_i)) begin
        excluded[rx_way_i[hart*DC_WAY_W+:DC_WAY_W]] = 1'b1;
      end
    end
  end

  // Invalid way first, then the pseudo-LRU way, then any allowed way
  wire plru_top = tag_plru_i[0];
  wire plru_mid = plru_top ? tag_plru_i[2] : tag_plru_i[1];
  wire plru_low = tag_plru_i[3+{plru_top, plru_mid}];
  wire [DC_WAY_W-1:0] plru_way = {plru_top, plru_mid, plru_low};
  wire [L1D_WAYS-1:0] free_ways = ~tag_valid_i & ~excluded;

  assign vict_way_o = (|free_ways) ? first_way(
      free_ways
  ) : (!excluded[plru_way] ? plru_way : first_way(
      ~excluded
  ));
  assign vict_valid_o = tag_valid_i[vict_way_o];
  assign vict_dirty_o = vict_valid_o && tag_dirty_i[vict_way_o];
  assign vict_line_o = {tag_words_i[vict_way_o*DC_TAG_WORD_W+:L1D_TAG_W], set_i};

  wire [L1D_WAYS-1:0] dirty_ways = tag_valid_i & tag_dirty_i;

  assign dirty_any_o = |dirty_ways;
  assign clean_way_o = first_way(dirty_ways);
  assign clean_line_o = {tag_words_i[clean_way_o*DC_TAG_WORD_W+:L1D_TAG_W], set_i};
  assign clean_locked_o = lock_here && (lock_way_i == clean_way_o);

endmodule
