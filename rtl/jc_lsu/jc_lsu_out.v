// Completion ports to jc_rob and register write ports

module jc_lsu_out #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    lq_v_i,
    lq_kill_i,
    lq_commit_i,
    lq_hart_i,
    lq_rob_i,
    lq_cpend_i,
    lq_cexc_i,
    lq_ccause_i,
    lq_cinv_i,
    lq_mark_i,
    lq_va_i,
    lq_pa_i,
    lq_wpend_i,
    lq_prd_i,
    lq_rdfp_i,
    lq_we_i,
    lq_box_i,
    lq_st_i,
    sq_v_i,
    sq_kill_i,
    sq_hart_i,
    sq_rob_i,
    sq_cpend_i,
    sq_cexc_i,
    sq_ccause_i,
    sq_cinv_i,
    sq_va_i,
    sq_pa_i,
    mk_valid_i,
    mk_idx_i,
    pw_claim_i,
    pw_valid_i,
    pw_prd_i,
    pw_fp_i,
    pw_data_i,
    pw_inv_i,
    hq_valid_i,
    hq_kill_i,
    hq_prd_i,
    hq_fp_i,
    hq_data_i,
    hq_take_o,
    fl_valid_i,
    fl_ready_o,
    fl_lq_idx_i,
    fl_data_i,
    fl_err_i,
    fl_poison_i,
    lq_cmp_clr_o,
    sq_cmp_clr_o,
    mk_clr_o,
    wp_clr_o,
    mem_cmp_valid_o,
    mem_cmp_hart_o,
    mem_cmp_rob_id_o,
    mem_cmp_exc_o,
    mem_cmp_cause_o,
    mem_cmp_tval_o,
    mem_cmp_line_o,
    mem_cmp_inv_o,
    mem_cmp_replay_o,
    wb_valid_o,
    wb_prd_o,
    wb_fp_o,
    wb_data_o,
    wb_inv_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NH = NUM_HARTS;
  localparam P = LSU_PIPES;
  localparam C = CMP_PORTS;

  input wire clk_i;
  input wire rst_ni;

  // LQ and SQ state
  input wire [LQ_N-1:0] lq_v_i;
  input wire [LQ_N-1:0] lq_kill_i;
  input wire [LQ_N-1:0] lq_commit_i;
  input wire [LQ_N*HART_W-1:0] lq_hart_i;
  input wire [LQ_N*ROB_ID_W-1:0] lq_rob_i;
  input wire [LQ_N-1:0] lq_cpend_i;
  input wire [LQ_N-1:0] lq_cexc_i;
  input wire [LQ_N*CAUSE_W-1:0] lq_ccause_i;
  input wire [LQ_N-1:0] lq_cinv_i;
  input wire [LQ_N-1:0] lq_mark_i;
  input wire [LQ_N*XLEN-1:0] lq_va_i;
  input wire [LQ_N*GRAN_W-1:0] lq_pa_i;
  input wire [LQ_N-1:0] lq_wpend_i;
  input wire [LQ_N*PREG_W-1:0] lq_prd_i;
  input wire [LQ_N-1:0] lq_rdfp_i;
  input wire [LQ_N-1:0] lq_we_i;
  input wire [LQ_N-1:0] lq_box_i;
  input wire [LQ_N*LS_W-1:0] lq_st_i;
  input wire [SQ_N-1:0] sq_v_i;
  input wire [SQ_N-1:0] sq_kill_i;
  input wire [SQ_N*HART_W-1:0] sq_hart_i;
  input wire [SQ_N*ROB_ID_W-1:0] sq_rob_i;
  input wire [SQ_N-1:0] sq_cpend_i;
  input wire [SQ_N-1:0] sq_cexc_i;
  input wire [SQ_N*CAUSE_W-1:0] sq_ccause_i;
  input wire [SQ_N-1:0] sq_cinv_i;
  input wire [SQ_N*XLEN-1:0] sq_va_i;
  input wire [SQ_N*GRAN_W-1:0] sq_pa_i;

  // Oldest unreported mark of each hart
  input wire [NH-1:0] mk_valid_i;
  input wire [NH*LQ_IDX_W-1:0] mk_idx_i;

  // Register writes of the pipes in RES
  input wire [P-1:0] pw_claim_i;
  input wire [P-1:0] pw_valid_i;
  input wire [P*PREG_W-1:0] pw_prd_i;
  input wire [P-1:0] pw_fp_i;
  input wire [P*XLEN-1:0] pw_data_i;
  input wire [P-1:0] pw_inv_i;

  // Register write of the head engine
  input wire hq_valid_i;
  input wire hq_kill_i;
  input wire [PREG_W-1:0] hq_prd_i;
  input wire hq_fp_i;
  input wire [XLEN-1:0] hq_data_i;
  output wire hq_take_o;

  // Fill-served loads
  input wire fl_valid_i;
  output wire fl_ready_o;
  input wire [LQ_IDX_W-1:0] fl_lq_idx_i;
  input wire [XLEN-1:0] fl_data_i;
  input wire fl_err_i;
  input wire fl_poison_i;

  // Clears of what was sent
  output reg [LQ_N-1:0] lq_cmp_clr_o;
  output reg [SQ_N-1:0] sq_cmp_clr_o;
  output reg [LQ_N-1:0] mk_clr_o;
  output reg [LQ_N-1:0] wp_clr_o;

  // Completion ports, registered
  output reg [C-1:0] mem_cmp_valid_o;
  output reg [C*HART_W-1:0] mem_cmp_hart_o;
  output reg [C*ROB_ID_W-1:0] mem_cmp_rob_id_o;
  output reg [C-1:0] mem_cmp_exc_o;
  output reg [C*CAUSE_W-1:0] mem_cmp_cause_o;
  output reg [C*XLEN-1:0] mem_cmp_tval_o;
  output reg [C*LINE_ADDR_W-1:0] mem_cmp_line_o;
  output reg [C-1:0] mem_cmp_inv_o;
  output reg [C-1:0] mem_cmp_replay_o;

  // Register write ports
  output reg [P-1:0] wb_valid_o;
  output reg [P*PREG_W-1:0] wb_prd_o;
  output reg [P-1:0] wb_fp_o;
  output reg [P*XLEN-1:0] wb_data_o;
  output reg [P-1:0] wb_inv_o;

  // Reads by a store index see 32 entries; the eight past the SQ read as zero
  wire [32*(HART_W)-1:0] sq_hart_i_pad = {{(8 * (HART_W)) {1'b0}}, sq_hart_i};
  wire [32*(ROB_ID_W)-1:0] sq_rob_i_pad = {{(8 * (ROB_ID_W)) {1'b0}}, sq_rob_i};
  wire [32*(1)-1:0] sq_cexc_i_pad = {{(8 * (1)) {1'b0}}, sq_cexc_i};
  wire [32*(CAUSE_W)-1:0] sq_ccause_i_pad = {{(8 * (CAUSE_W)) {1'b0}}, sq_ccause_i};
  wire [32*(1)-1:0] sq_cinv_i_pad = {{(8 * (1)) {1'b0}}, sq_cinv_i};
  wire [32*(XLEN)-1:0] sq_va_i_pad = {{(8 * (XLEN)) {1'b0}}, sq_va_i};
  wire [32*(GRAN_W)-1:0] sq_pa_i_pad = {{(8 * (GRAN_W)) {1'b0}}, sq_pa_i};


  // Lowest and highest set bit of a completion vector
  function [CQ_N-1:0] lowest;
    input [CQ_N-1:0] v;
    reg [CQ_N-1:0] below;
    begin
      below  = v << 1;
      below  = below | (below << 1);
      below  = below | (below << 2);
      below  = below | (below << 4);
      below  = below | (below << 8);
      below  = below | (below << 16);
      below  = below | (below << 32);
      lowest = v & ~below;
    end
  endfunction

  function [CQ_N-1:0] highest;
    input [CQ_N-1:0] v;
    reg [CQ_N-1:0] above;
    begin
      above   = v >> 1;
      above   = above | (above >> 1);
      above   = above | (above >> 2);
      above   = above | (above >> 4);
      above   = above | (above >> 8);
      above   = above | (above >> 16);
      above   = above | (above >> 32);
      highest = v & ~above;
    end
  endfunction

  function [CQ_W-1:0] index_of;
    input [CQ_N-1:0] v;
    integer b;
    begin
      index_of = {CQ_W{1'b0}};
      for (b = 0; b < CQ_N; b = b + 1) begin
        if (v[b]) begin
          index_of = index_of | b[CQ_W-1:0];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------- completions
  // Pick from flops only; a pick killed in this cycle is dropped at the output register
  wire [CQ_N-1:0] pend = {sq_cpend_i & sq_v_i, lq_cpend_i & lq_v_i};
  wire [CQ_N-1:0] dead = {sq_kill_i, lq_kill_i};
  reg [CQ_W-1:0] ptr_q;
  reg [CQ_N-1:0] from_ptr;
  integer i;
  always @* begin
    for (i = 0; i < CQ_N; i = i + 1) begin
      from_ptr[i] = (i >= ptr_q);
    end
  end

  // First pending from the pointer on, and the highest other one
  wire [CQ_N-1:0] a_up = lowest(pend & from_ptr);
  wire [CQ_N-1:0] a_hot = (a_up != {CQ_N{1'b0}}) ? a_up : lowest(pend);
  wire [CQ_N-1:0] b_hot = highest(pend & ~a_hot);
  wire a_found = (a_hot != {CQ_N{1'b0}});
  wire b_found = (b_hot != {CQ_N{1'b0}});
  wire [CQ_W-1:0] a_idx = index_of(a_hot);
  wire [CQ_W-1:0] b_idx = index_of(b_hot);
  wire a_dead = |(a_hot & dead);
  wire b_dead = |(b_hot & dead);

  // Give a mark of hart h port h; pending completions take the ports left. A mark of a load that
  // commits in this cycle is dropped, because its ROB ID is reused from the next cycle on.
  reg [C-1:0] port_mark;
  reg [C-1:0] port_pick;
  reg [C-1:0] port_dead;
  reg [C*CQ_W-1:0] port_idx;
  reg [C*LQ_IDX_W-1:0] port_mk;
  reg a_used;
  reg b_used;
  integer c;
  always @* begin
    port_mark = {C{1'b0}};
    port_pick = {C{1'b0}};
    port_dead = {C{1'b0}};
    port_idx = {C * CQ_W{1'b0}};
    port_mk = {C * LQ_IDX_W{1'b0}};
    a_used = 1'b0;
    b_used = 1'b0;
    for (c = 0; c < C; c = c + 1) begin
      if ((c < NH) && mk_valid_i[c%NH]) begin
        port_mark[c] = 1'b1;
        port_mk[c*LQ_IDX_W+:LQ_IDX_W] = mk_idx_i[(c%NH)*LQ_IDX_W+:LQ_IDX_W];
        port_dead[c] = lq_kill_i[mk_idx_i[(c%NH)*LQ_IDX_W+:LQ_IDX_W]] ||
            lq_commit_i[mk_idx_i[(c%NH)*LQ_IDX_W+:LQ_IDX_W]];
      end else if (a_found && !a_used) begin
        port_pick[c] = 1'b1;
        port_idx[c*CQ_W+:CQ_W] = a_idx;
        port_dead[c] = a_dead;
        a_used = 1'b1;
      end else if (b_found && !b_used) begin
        port_pick[c] = 1'b1;
        port_idx[c*CQ_W+:CQ_W] = b_idx;
        port_dead[c] = b_dead;
        b_used = 1'b1;
      end
    end
  end

  // Clear what was picked; SQ entry s sits at index 32+s, so its low five bits are s
  reg [CQ_W-1:0] pi;
  always @* begin
    lq_cmp_clr_o = {LQ_N{1'b0}};
    sq_cmp_clr_o = {SQ_N{1'b0}};
    mk_clr_o = {LQ_N{1'b0}};
    for (c = 0; c < C; c = c + 1) begin
      pi = port_idx[c*CQ_W+:CQ_W];
      if (port_pick[c]) begin
        if (pi < LQ_N) begin
          lq_cmp_clr_o[pi[LQ_IDX_W-1:0]] = 1'b1;
        end else begin
          sq_cmp_clr_o[pi[SQ_IDX_W-1:0]] = 1'b1;
        end
      end
      if (port_mark[c]) begin
        mk_clr_o[port_mk[c*LQ_IDX_W+:LQ_IDX_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= {CQ_W{1'b0}};
      mem_cmp_valid_o <= {C{1'b0}};
    end else begin
      ptr_q <= (ptr_q == CQ_N - 1) ? {CQ_W{1'b0}} : ptr_q + 1'b1;
      mem_cmp_valid_o <= (port_mark | port_pick) & ~port_dead;
    end
  end

  // Payload of each port
  reg [C*HART_W-1:0] o_hart;
  reg [C*ROB_ID_W-1:0] o_rob;
  reg [C-1:0] o_exc;
  reg [C*CAUSE_W-1:0] o_cause;
  reg [C*XLEN-1:0] o_tval;
  reg [C*LINE_ADDR_W-1:0] o_line;
  reg [C-1:0] o_inv;
  reg [C-1:0] o_replay;
  reg [CQ_W-1:0] oi;
  reg [LQ_IDX_W-1:0] li;
  reg [SQ_IDX_W-1:0] si;
  integer oc;
  always @* begin
    for (oc = 0; oc < C; oc = oc + 1) begin
      oi = port_idx[oc*CQ_W+:CQ_W];
      li = port_mark[oc] ? port_mk[oc*LQ_IDX_W+:LQ_IDX_W] : oi[LQ_IDX_W-1:0];
      si = oi[SQ_IDX_W-1:0];
      if (port_mark[oc] || (oi < LQ_N)) begin
        o_hart[oc*HART_W+:HART_W] = lq_hart_i[li*HART_W+:HART_W];
        o_rob[oc*ROB_ID_W+:ROB_ID_W] = lq_rob_i[li*ROB_ID_W+:ROB_ID_W];
        o_exc[oc] = !port_mark[oc] && lq_cexc_i[li];
        o_cause[oc*CAUSE_W+:CAUSE_W] = lq_ccause_i[li*CAUSE_W+:CAUSE_W];
        o_tval[oc*XLEN+:XLEN] = lq_va_i[li*XLEN+:XLEN];
        o_line[oc*LINE_ADDR_W+:LINE_ADDR_W] = lq_pa_i[li*GRAN_W+LINE_OFF_W-3+:LINE_ADDR_W];
        o_inv[oc] = !port_mark[oc] && lq_cinv_i[li];
        o_replay[oc] = port_mark[oc] || lq_mark_i[li];
      end else begin
        o_hart[oc*HART_W+:HART_W] = sq_hart_i_pad[si*HART_W+:HART_W];
        o_rob[oc*ROB_ID_W+:ROB_ID_W] = sq_rob_i_pad[si*ROB_ID_W+:ROB_ID_W];
        o_exc[oc] = sq_cexc_i_pad[si];
        o_cause[oc*CAUSE_W+:CAUSE_W] = sq_ccause_i_pad[si*CAUSE_W+:CAUSE_W];
        o_tval[oc*XLEN+:XLEN] = sq_va_i_pad[si*XLEN+:XLEN];
        o_line[oc*LINE_ADDR_W+:LINE_ADDR_W] = sq_pa_i_pad[si*GRAN_W+LINE_OFF_W-3+:LINE_ADDR_W];
        o_inv[oc] = sq_cinv_i_pad[si];
        o_replay[oc] = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    mem_cmp_hart_o <= o_hart;
    mem_cmp_rob_id_o <= o_rob;
    mem_cmp_exc_o <= o_exc;
    mem_cmp_cause_o <= o_cause;
    mem_cmp_tval_o <= o_tval;
    mem_cmp_line_o <= o_line;
    mem_cmp_inv_o <= o_inv;
    mem_cmp_replay_o <= o_replay;
  end

  // ---------------------------------------------------------------- register writes
  // Claim ports from flops; a kill of this cycle only drops the write
  wire fl_live = lq_v_i[fl_lq_idx_i] && (lq_st_i[fl_lq_idx_i*LS_W+:LS_W] == LS_MISS);
  wire fl_need = fl_valid_i && fl_live && lq_we_i[fl_lq_idx_i] && !fl_err_i && !fl_poison_i;
  wire fl_dead = lq_kill_i[fl_lq_idx_i];

  // Lowest pending INV write
  wire [LQ_N-1:0] wp_vec = lq_v_i & lq_wpend_i;
  reg wp_found;
  reg [LQ_IDX_W-1:0] wp_idx;
  reg [LQ_N-1:0] wp_hot;
  reg [LQ_N-1:0] wp_below;
  integer w;
  always @* begin
    wp_below = wp_vec << 1;
    wp_below = wp_below | (wp_below << 1);
    wp_below = wp_below | (wp_below << 2);
    wp_below = wp_below | (wp_below << 4);
    wp_below = wp_below | (wp_below << 8);
    wp_below = wp_below | (wp_below << 16);
    wp_hot = wp_vec & ~wp_below;
    wp_found = (wp_vec != {LQ_N{1'b0}});
    wp_idx = {LQ_IDX_W{1'b0}};
    for (w = 0; w < LQ_N; w = w + 1) begin
      if (wp_hot[w]) begin
        wp_idx = wp_idx | w[LQ_IDX_W-1:0];
      end
    end
  end
  wire wp_need = wp_found && lq_we_i[wp_idx];
  wire wp_dead = lq_kill_i[wp_idx];

  // The pipes claim their ports in RES; the engine, fills and INV writes take free ports in order
  reg hq_got;
  reg fl_got;
  reg wp_got;
  integer q;
  always @* begin
    hq_got = 1'b0;
    fl_got = 1'b0;
    wp_got = 1'b0;
    wb_valid_o = pw_valid_i & pw_claim_i;
    wb_prd_o = pw_prd_i;
    wb_fp_o = pw_fp_i;
    wb_data_o = pw_data_i;
    wb_inv_o = pw_inv_i;
    for (q = 0; q < P; q = q + 1) begin
      if (!pw_claim_i[q]) begin
        if (hq_valid_i && !hq_got) begin
          hq_got = 1'b1;
          wb_valid_o[q] = !hq_kill_i;
          wb_prd_o[q*PREG_W+:PREG_W] = hq_prd_i;
          wb_fp_o[q] = hq_fp_i;
          wb_data_o[q*XLEN+:XLEN] = hq_data_i;
          wb_inv_o[q] = 1'b0;
        end else if (fl_need && !fl_got) begin
          fl_got = 1'b1;
          wb_valid_o[q] = !fl_dead;
          wb_prd_o[q*PREG_W+:PREG_W] = lq_prd_i[fl_lq_idx_i*PREG_W+:PREG_W];
          wb_fp_o[q] = lq_rdfp_i[fl_lq_idx_i];
          wb_data_o[q*XLEN+:XLEN] = lq_box_i[fl_lq_idx_i] ? {32'hFFFF_FFFF, fl_data_i[31:0]} : fl_data_i;
          wb_inv_o[q] = 1'b0;
        end else if (wp_need && !wp_got) begin
          wp_got = 1'b1;
          wb_valid_o[q] = !wp_dead;
          wb_prd_o[q*PREG_W+:PREG_W] = lq_prd_i[wp_idx*PREG_W+:PREG_W];
          wb_fp_o[q] = lq_rdfp_i[wp_idx];
          wb_data_o[q*XLEN+:XLEN] = {XLEN{1'b0}};
          wb_inv_o[q] = 1'b1;
        end
      end
    end
    wp_clr_o = {LQ_N{1'b0}};
    if (wp_found && (wp_got || !wp_need)) begin
      wp_clr_o[wp_idx] = 1'b1;
    end
  end

  assign hq_take_o  = hq_got;
  assign fl_ready_o = fl_got || !fl_need;

endmodule
