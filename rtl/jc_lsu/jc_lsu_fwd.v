// Store queue search of one load pipe

module jc_lsu_fwd #(
    parameter PIPE = 0
) (
    clk_i,
    ex_valid_i,
    ex_hart_i,
    ex_osq_i,
    ex_off_i,
    ex_bm_i,
    tg_hart_i,
    tg_pa_i,
    tg_bm_i,
    sq_v_i,
    sq_av_i,
    sq_dv_i,
    sq_atom_i,
    sq_pa_i,
    sq_bm_i,
    sq_data_i,
    sq_old_i,
    sta_any_i,
    sta_ok_i,
    sta_hart_i,
    sta_idx_i,
    sta_pa_i,
    sta_bm_i,
    tg_found_o,
    tg_fsq_o,
    tg_st_bm_o,
    tg_st_dv_o,
    tg_st_atom_o,
    tg_st_data_o,
    tg_sta_now_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam QN = SQ_N;
  localparam OFF_W = PAGE_OFF_W - 3;

  input wire clk_i;

  // Load in EX: hart, older stores, page offset of its word and its bytes
  input wire ex_valid_i;
  input wire [HART_W-1:0] ex_hart_i;
  input wire [QN-1:0] ex_osq_i;
  input wire [OFF_W-1:0] ex_off_i;
  input wire [BYTES_W-1:0] ex_bm_i;

  // Load in TG: hart, translated word address and bytes
  input wire [HART_W-1:0] tg_hart_i;
  input wire [GRAN_W-1:0] tg_pa_i;
  input wire [BYTES_W-1:0] tg_bm_i;

  // SQ state
  input wire [QN-1:0] sq_v_i;
  input wire [QN-1:0] sq_av_i;
  input wire [QN-1:0] sq_dv_i;
  input wire [QN-1:0] sq_atom_i;
  input wire [QN*GRAN_W-1:0] sq_pa_i;
  input wire [QN*BYTES_W-1:0] sq_bm_i;
  input wire [QN*XLEN-1:0] sq_data_i;
  input wire [QN*QN-1:0] sq_old_i;

  // Store address in TG of pipe 1
  input wire sta_any_i;
  input wire sta_ok_i;
  input wire [HART_W-1:0] sta_hart_i;
  input wire [SQ_IDX_W-1:0] sta_idx_i;
  input wire [GRAN_W-1:0] sta_pa_i;
  input wire [BYTES_W-1:0] sta_bm_i;

  // Youngest older store that overlaps the load, and its bytes and data
  output wire tg_found_o;
  output reg [SQ_IDX_W-1:0] tg_fsq_o;
  output reg [BYTES_W-1:0] tg_st_bm_o;
  output reg tg_st_dv_o;
  output reg tg_st_atom_o;
  output reg [XLEN-1:0] tg_st_data_o;
  output wire tg_sta_now_o;

  integer j;
  integer s;

  // EX: page-offset match against older stores, with the store address now in TG
  wire [31:0] sta_bit = 32'd1 << sta_idx_i;
  wire sta_bit_unused = ^sta_bit[31:QN];
  wire [31:0] ex_osq_pad = {8'd0, ex_osq_i};
  reg [QN-1:0] ex_offm;
  always @* begin
    for (j = 0; j < QN; j = j + 1) begin
      ex_offm[j] = ex_osq_i[j] && sq_v_i[j] && sq_av_i[j] &&
          (sq_pa_i[j*GRAN_W+:OFF_W] == ex_off_i) &&
          ((sq_bm_i[j*BYTES_W+:BYTES_W] & ex_bm_i) != {BYTES_W{1'b0}});
    end
    if (sta_any_i && (sta_hart_i == ex_hart_i) && ex_osq_pad[sta_idx_i] &&
        (sta_pa_i[OFF_W-1:0] == ex_off_i) && ((sta_bm_i & ex_bm_i) != {BYTES_W{1'b0}})) begin
      ex_offm = ex_offm | sta_bit[QN-1:0];
    end
  end

  reg [QN-1:0] tg_offm_q;
  reg [QN-1:0] tg_osq_q;

  always @(posedge clk_i) begin
    if (ex_valid_i) begin
      tg_offm_q <= ex_offm;
      tg_osq_q  <= ex_osq_i;
    end
  end

  // TG: page match, then the one match that no other match is younger than
  reg [QN-1:0] tg_match;
  reg [QN-1:0] tg_young;
  reg [QN-1:0] younger;
  always @* begin
    for (s = 0; s < QN; s = s + 1) begin
      tg_match[s] = tg_offm_q[s] && sq_v_i[s] && sq_av_i[s] &&
          (sq_pa_i[s*GRAN_W+OFF_W+:GRAN_W-OFF_W] == tg_pa_i[GRAN_W-1:OFF_W]);
    end
    for (s = 0; s < QN; s = s + 1) begin
      for (j = 0; j < QN; j = j + 1) begin
        younger[j] = sq_old_i[j*QN+s];
      end
      tg_young[s] = tg_match[s] && ((tg_match & younger) == {QN{1'b0}});
    end
  end

  // Select the youngest match's fields from its one-hot vector
  always @* begin
    tg_fsq_o = {SQ_IDX_W{1'b0}};
    tg_st_bm_o = {BYTES_W{1'b0}};
    tg_st_dv_o = 1'b0;
    tg_st_atom_o = 1'b0;
    tg_st_data_o = {XLEN{1'b0}};
    for (s = 0; s < QN; s = s + 1) begin
      if (tg_young[s]) begin
        tg_fsq_o = tg_fsq_o | s[SQ_IDX_W-1:0];
        tg_st_bm_o = tg_st_bm_o | sq_bm_i[s*BYTES_W+:BYTES_W];
        tg_st_dv_o = tg_st_dv_o | sq_dv_i[s];
        tg_st_atom_o = tg_st_atom_o | sq_atom_i[s];
        tg_st_data_o = tg_st_data_o | sq_data_i[s*XLEN+:XLEN];
      end
    end
  end

  assign tg_found_o = (tg_young != {QN{1'b0}});

  // A store address of the same hart in TG of pipe 1 that this load cannot see yet. It does not
  // matter when it is older than the youngest match, which then decides the load alone.
  wire [31:0] tg_osq_pad = {8'd0, tg_osq_q};
  reg [QN-1:0] sta_older;
  reg [31:0] older_row;
  always @* begin
    for (s = 0; s < QN; s = s + 1) begin
      older_row = {{(32 - QN) {1'b0}}, sq_old_i[s*QN+:QN]};
      sta_older[s] = older_row[sta_idx_i];
    end
  end
  wire sta_hidden = ((tg_young & sta_older) != {QN{1'b0}});
  assign tg_sta_now_o = (PIPE == 0) && sta_ok_i && (sta_hart_i == tg_hart_i) && tg_osq_pad[sta_idx_i] &&
      (sta_pa_i == tg_pa_i) && ((sta_bm_i & tg_bm_i) != {BYTES_W{1'b0}}) && !sta_hidden;

endmodule
