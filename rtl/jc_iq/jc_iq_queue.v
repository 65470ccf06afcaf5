// Issue queue: entries, wakeup, allocation and grant read-out

module jc_iq_queue #(
    parameter NUM_HARTS = 2,
    parameter N = 20,
    parameter NW = 4,
    parameter NS = 2,
    parameter PW = 8,
    parameter NB = 14,
    parameter HEAD = 0,
    parameter SRC_FP = 0
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    cancel_i,
    bc_valid_i,
    bc_fp_i,
    bc_preg_i,
    bc_inv_i,
    bc_dcur_i,
    bc_dnext_i,
    wr_valid_i,
    wr_hart_i,
    wr_rob_id_i,
    wr_mask_i,
    wr_pdst_i,
    wr_rd_we_i,
    wr_rd_fp_i,
    wr_kind_i,
    wr_pay_i,
    wr_tag_i,
    wr_sfp_i,
    wr_ready_i,
    wr_inv_i,
    wr_spec_i,
    head_valid_i,
    head_id_i,
    valid_o,
    rdy_o,
    inv_o,
    kind_o,
    head_o,
    older_o,
    gnt0_i,
    gnt1_i,
    g0_hart_o,
    g0_rob_id_o,
    g0_mask_o,
    g0_pdst_o,
    g0_rd_we_o,
    g0_rd_fp_o,
    g0_kind_o,
    g0_pay_o,
    g0_tag_o,
    g0_sfp_o,
    g0_inv_o,
    g0_dcur_o,
    g0_dnext_o,
    g0_kill_o,
    g1_hart_o,
    g1_rob_id_o,
    g1_mask_o,
    g1_pdst_o,
    g1_rd_we_o,
    g1_rd_fp_o,
    g1_kind_o,
    g1_pay_o,
    g1_tag_o,
    g1_sfp_o,
    g1_inv_o,
    g1_dcur_o,
    g1_dnext_o,
    g1_kill_o,
    free_o,
    used_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_iq_defs.vh"

  localparam KW = IQ_KIND_W;
  localparam DW = IQ_DEP_W;
  localparam CNT_W = IQ_CNT_W;
  localparam [CNT_W-1:0] N_CNT = N;

  input wire clk_i;
  input wire rst_ni;

  // Kills and load cancels
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire [DW-1:0] cancel_i;

  // Broadcast bus
  input wire [NB-1:0] bc_valid_i;
  input wire [NB-1:0] bc_fp_i;
  input wire [NB*PREG_W-1:0] bc_preg_i;
  input wire [NB-1:0] bc_inv_i;
  input wire [NB*DW-1:0] bc_dcur_i;
  input wire [NB*DW-1:0] bc_dnext_i;

  // Writes from dispatch, write 0 oldest
  input wire [NW-1:0] wr_valid_i;
  input wire [HART_W-1:0] wr_hart_i;
  input wire [NW*ROB_ID_W-1:0] wr_rob_id_i;
  input wire [NW*BR_MASK_W-1:0] wr_mask_i;
  input wire [NW*PREG_W-1:0] wr_pdst_i;
  input wire [NW-1:0] wr_rd_we_i;
  input wire [NW-1:0] wr_rd_fp_i;
  input wire [NW*KW-1:0] wr_kind_i;
  input wire [NW*PW-1:0] wr_pay_i;
  input wire [NW*NS*PREG_W-1:0] wr_tag_i;
  input wire [NW*NS-1:0] wr_sfp_i;
  input wire [NW*NS-1:0] wr_ready_i;
  input wire [NW*NS-1:0] wr_inv_i;
  input wire [NW*NS*DW-1:0] wr_spec_i;

  // ROB head of each hart
  input wire [NUM_HARTS-1:0] head_valid_i;
  input wire [NUM_HARTS*ROB_ID_W-1:0] head_id_i;

  // Entry state for select
  output wire [N-1:0] valid_o;
  output wire [N-1:0] rdy_o;
  output wire [N-1:0] inv_o;
  output wire [N*KW-1:0] kind_o;
  output wire [N-1:0] head_o;
  output wire [N*N-1:0] older_o;

  // Grants and the granted entries
  input wire [N-1:0] gnt0_i;
  input wire [N-1:0] gnt1_i;
  output reg [HART_W-1:0] g0_hart_o;
  output reg [ROB_ID_W-1:0] g0_rob_id_o;
  output reg [BR_MASK_W-1:0] g0_mask_o;
  output reg [PREG_W-1:0] g0_pdst_o;
  output reg g0_rd_we_o;
  output reg g0_rd_fp_o;
  output reg [KW-1:0] g0_kind_o;
  output reg [PW-1:0] g0_pay_o;
  output reg [NS*PREG_W-1:0] g0_tag_o;
  output reg [NS-1:0] g0_sfp_o;
  output reg g0_inv_o;
  output reg [DW-1:0] g0_dcur_o;
  output reg [DW-1:0] g0_dnext_o;
  output reg g0_kill_o;
  output reg [HART_W-1:0] g1_hart_o;
  output reg [ROB_ID_W-1:0] g1_rob_id_o;
  output reg [BR_MASK_W-1:0] g1_mask_o;
  output reg [PREG_W-1:0] g1_pdst_o;
  output reg g1_rd_we_o;
  output reg g1_rd_fp_o;
  output reg [KW-1:0] g1_kind_o;
  output reg [PW-1:0] g1_pay_o;
  output reg [NS*PREG_W-1:0] g1_tag_o;
  output reg [NS-1:0] g1_sfp_o;
  output reg g1_inv_o;
  output reg [DW-1:0] g1_dcur_o;
  output reg [DW-1:0] g1_dnext_o;
  output reg g1_kill_o;

  // Room, registered
  output reg [CNT_W-1:0] free_o;
  output reg [NUM_HARTS*CNT_W-1:0] used_o;

  // Entry state
  reg [N-1:0] iq_valid_q;
  reg [N-1:0] iq_issued_q;
  reg [N*DW-1:0] iq_idep_q;
  reg [N*HART_W-1:0] iq_hart_q;
  reg [N*ROB_ID_W-1:0] iq_rob_q;
  reg [N*BR_MASK_W-1:0] iq_mask_q;
  reg [N*PREG_W-1:0] iq_pdst_q;
  reg [N-1:0] iq_rd_we_q;
  reg [N-1:0] iq_rd_fp_q;
  reg [N*KW-1:0] iq_kind_q;
  reg [N*PW-1:0] iq_pay_q;
  reg [N*NS*PREG_W-1:0] iq_tag_q;
  reg [N*NS-1:0] iq_sfp_q;
  reg [N*NS-1:0] iq_ready_q;
  reg [N*NS-1:0] iq_inv_q;
  reg [N*NS*DW-1:0] iq_spec_q;
  reg [N-1:0] iq_head_q;
  wire [N-1:0] iq_head_nx;

  // Allocation
  wire [N*NW-1:0] iq_take;
  wire [N-1:0] iq_alloc;
  wire [NW-1:0] iq_wr_kill;
  wire [NW*BR_MASK_W-1:0] iq_wr_mask;
  wire [NW-1:0] iq_wr_go = wr_valid_i & ~iq_wr_kill;

  genvar k;
  genvar i;
  genvar s;

  generate
    for (k = 0; k < NW; k = k + 1) begin : g_wr_kill
      jc_iq_kill u_kill (
          .mask_i          (wr_mask_i[k*BR_MASK_W+:BR_MASK_W]),
          .hart_i          (wr_hart_i),
          .brk_valid_i     (brk_valid_i),
          .brk_mispredict_i(brk_mispredict_i),
          .brk_tag_i       (brk_tag_i),
          .flush_valid_i   (flush_valid_i),
          .flush_hart_i    (flush_hart_i),
          .kill_o          (iq_wr_kill[k]),
          .mask_o          (iq_wr_mask[k*BR_MASK_W+:BR_MASK_W])
      );
    end
  endgenerate

  jc_iq_alloc #(
      .N (N),
      .NW(NW)
  ) u_alloc (
      .free_i (~iq_valid_q),
      .req_i  (iq_wr_go),
      .take_o (iq_take),
      .alloc_o(iq_alloc)
  );

  jc_iq_age #(
      .N(N)
  ) u_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(iq_valid_q),
      .alloc_i(iq_alloc),
      .older_o(older_o)
  );

  // Per-entry wakeup, kill and grant handling
  wire [N*NS-1:0] iq_src_ready;
  wire [N*NS-1:0] iq_src_inv;
  wire [N*NS*DW-1:0] iq_src_dcur;
  wire [N*NS*DW-1:0] iq_src_dnext;
  wire [N*NS-1:0] iq_src_ready_nx;
  wire [N*NS-1:0] iq_src_inv_nx;
  wire [N*NS*DW-1:0] iq_src_spec_nx;
  wire [N-1:0] iq_kill;
  wire [N*BR_MASK_W-1:0] iq_mask_upd;
  wire [N-1:0] iq_inv;
  wire [N*DW-1:0] iq_dcur;
  wire [N*DW-1:0] iq_dnext;
  wire [N-1:0] iq_free;
  wire [N-1:0] iq_issue_hold;

  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      for (s = 0; s < NS; s = s + 1) begin : g_src
        localparam IS = i * NS + s;
        wire src_fp;

        if (((SRC_FP >> s) & 1) != 0) begin : g_fp
          assign src_fp = iq_sfp_q[IS];
        end else begin : g_int
          assign src_fp = 1'b0;
        end

        jc_iq_src #(
            .NB(NB)
        ) u_src (
            .tag_i     (iq_tag_q[IS*PREG_W+:PREG_W]),
            .fp_i      (src_fp),
            .ready_i   (iq_ready_q[IS]),
            .inv_i     (iq_inv_q[IS]),
            .spec_i    (iq_spec_q[IS*DW+:DW]),
            .cancel_i  (cancel_i),
            .bc_valid_i(bc_valid_i),
            .bc_fp_i   (bc_fp_i),
            .bc_preg_i (bc_preg_i),
            .bc_inv_i  (bc_inv_i),
            .bc_dcur_i (bc_dcur_i),
            .bc_dnext_i(bc_dnext_i),
            .ready_o   (iq_src_ready[IS]),
            .inv_o     (iq_src_inv[IS]),
            .dcur_o    (iq_src_dcur[IS*DW+:DW]),
            .dnext_o   (iq_src_dnext[IS*DW+:DW]),
            .ready_nx_o(iq_src_ready_nx[IS]),
            .inv_nx_o  (iq_src_inv_nx[IS]),
            .spec_nx_o (iq_src_spec_nx[IS*DW+:DW])
        );
      end

      // Entry view of its sources
      reg all_ready;
      reg any_inv;
      reg [DW-1:0] dcur;
      reg [DW-1:0] dnext;
      integer t;

      always @* begin
        all_ready = 1'b1;
        any_inv = 1'b0;
        dcur = {DW{1'b0}};
        dnext = {DW{1'b0}};
        for (t = 0; t < NS; t = t + 1) begin
          all_ready = all_ready & iq_src_ready[i*NS+t];
          any_inv = any_inv | iq_src_inv[i*NS+t];
          dcur = dcur | iq_src_dcur[(i*NS+t)*DW+:DW];
          dnext = dnext | iq_src_dnext[(i*NS+t)*DW+:DW];
        end
      end

      // An INV micro-op needs no value, so no load outcome can cancel its issue
      assign iq_inv[i] = any_inv;
      assign iq_dcur[i*DW+:DW] = any_inv ? {DW{1'b0}} : dcur;
      assign iq_dnext[i*DW+:DW] = any_inv ? {DW{1'b0}} : dnext;

      // An entry with an INV source leaves at once, whatever its other sources
      assign rdy_o[i] = iq_valid_q[i] && !iq_issued_q[i] && (all_ready || any_inv);
      assign inv_o[i] = any_inv;

      jc_iq_kill u_kill (
          .mask_i          (iq_mask_q[i*BR_MASK_W+:BR_MASK_W]),
          .hart_i          (iq_hart_q[i*HART_W+:HART_W]),
          .brk_valid_i     (brk_valid_i),
          .brk_mispredict_i(brk_mispredict_i),
          .brk_tag_i       (brk_tag_i),
          .flush_valid_i   (flush_valid_i),
          .flush_hart_i    (flush_hart_i),
          .kill_o          (iq_kill[i]),
          .mask_o          (iq_mask_upd[i*BR_MASK_W+:BR_MASK_W])
      );

      // Free once the issue can no longer be cancelled
      wire granted = gnt0_i[i] || gnt1_i[i];
      wire squash = (iq_dcur[i*DW+:DW] & cancel_i) != {DW{1'b0}};
      wire confirm_miss = (iq_idep_q[i*DW+:DW] & cancel_i) != {DW{1'b0}};
      wire spec_issue = granted && !squash && (iq_dnext[i*DW+:DW] != {DW{1'b0}});

      assign iq_free[i] = iq_kill[i] || (granted && !squash && (iq_dnext[i*DW+:DW] == {DW{1'b0}})) ||
          (iq_issued_q[i] && !confirm_miss);
      assign iq_issue_hold[i] = iq_valid_q[i] && !iq_kill[i] && spec_issue;
    end
  endgenerate

  assign valid_o = iq_valid_q;
  assign kind_o = iq_kind_q;

  // Control state
  always @(posedge clk_i or negedge rst_ni) begin : p_ctl
    integer e;
    if (!rst_ni) begin
      iq_valid_q <= {N{1'b0}};
      iq_issued_q <= {N{1'b0}};
      iq_idep_q <= {N * DW{1'b0}};
      iq_head_q <= {N{1'b0}};
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        iq_valid_q[e] <= iq_alloc[e] || (iq_valid_q[e] && !iq_free[e]);
        iq_issued_q[e] <= !iq_alloc[e] && iq_issue_hold[e];
        iq_idep_q[e*DW+:DW] <= iq_dnext[e*DW+:DW];
      end
      iq_head_q <= iq_head_nx;
    end
  end

  // Entry contents and source state
  always @(posedge clk_i) begin : p_data
    integer e;
    integer w;
    for (e = 0; e < N; e = e + 1) begin
      iq_mask_q[e*BR_MASK_W+:BR_MASK_W] <= iq_mask_upd[e*BR_MASK_W+:BR_MASK_W];
      iq_ready_q[e*NS+:NS] <= iq_src_ready_nx[e*NS+:NS];
      iq_inv_q[e*NS+:NS] <= iq_src_inv_nx[e*NS+:NS];
      iq_spec_q[e*NS*DW+:NS*DW] <= iq_src_spec_nx[e*NS*DW+:NS*DW];
      for (w = 0; w < NW; w = w + 1) begin
        if (iq_take[e*NW+w]) begin
          iq_hart_q[e*HART_W+:HART_W] <= wr_hart_i;
          iq_rob_q[e*ROB_ID_W+:ROB_ID_W] <= wr_rob_id_i[w*ROB_ID_W+:ROB_ID_W];
          iq_mask_q[e*BR_MASK_W+:BR_MASK_W] <= iq_wr_mask[w*BR_MASK_W+:BR_MASK_W];
          iq_pdst_q[e*PREG_W+:PREG_W] <= wr_pdst_i[w*PREG_W+:PREG_W];
          iq_rd_we_q[e] <= wr_rd_we_i[w];
          iq_rd_fp_q[e] <= wr_rd_fp_i[w];
          iq_kind_q[e*KW+:KW] <= wr_kind_i[w*KW+:KW];
          iq_pay_q[e*PW+:PW] <= wr_pay_i[w*PW+:PW];
          iq_tag_q[e*NS*PREG_W+:NS*PREG_W] <= wr_tag_i[w*NS*PREG_W+:NS*PREG_W];
          iq_sfp_q[e*NS+:NS] <= wr_sfp_i[w*NS+:NS];
          iq_ready_q[e*NS+:NS] <= wr_ready_i[w*NS+:NS];
          iq_inv_q[e*NS+:NS] <= wr_inv_i[w*NS+:NS];
          iq_spec_q[e*NS*DW+:NS*DW] <= wr_spec_i[w*NS*DW+:NS*DW];
        end
      end
    end
  end

  // Oldest instruction of its hart, for CSR and system micro-ops
  generate
    if (HEAD != 0) begin : g_head
      reg [N-1:0] head_nx;

      always @* begin : p_head
        integer e;
        integer h;
        for (e = 0; e < N; e = e + 1) begin
          head_nx[e] = 1'b0;
          for (h = 0; h < NUM_HARTS; h = h + 1) begin
            if (iq_hart_q[e*HART_W+:HART_W] == h[HART_W-1:0]) begin
              head_nx[e] = iq_valid_q[e] && head_valid_i[h] &&
                  (head_id_i[h*ROB_ID_W+:ROB_ID_W] == iq_rob_q[e*ROB_ID_W+:ROB_ID_W]);
            end
          end
        end
      end
      assign iq_head_nx = head_nx;
      assign head_o = iq_head_q;
    end else begin : g_no_head
      wire head_unused = ^{head_valid_i, head_id_i, iq_head_q};
      assign iq_head_nx = {N{1'b0}};
      assign head_o = {N{1'b0}};
    end
  endgenerate

  generate
    if (SRC_FP == 0) begin : g_no_sfp
      wire sfp_unused = ^iq_sfp_q;
    end
  endgenerate

  // Read out both granted entries
  always @* begin : p_grant
    integer e;
    g0_hart_o = {HART_W{1'b0}};
    g0_rob_id_o = {ROB_ID_W{1'b0}};
    g0_mask_o = {BR_MASK_W{1'b0}};
    g0_pdst_o = {PREG_W{1'b0}};
    g0_rd_we_o = 1'b0;
    g0_rd_fp_o = 1'b0;
    g0_kind_o = {KW{1'b0}};
    g0_pay_o = {PW{1'b0}};
    g0_tag_o = {NS * PREG_W{1'b0}};
    g0_sfp_o = {NS{1'b0}};
    g0_inv_o = 1'b0;
    g0_dcur_o = {DW{1'b0}};
    g0_dnext_o = {DW{1'b0}};
    g0_kill_o = 1'b0;
    g1_hart_o = {HART_W{1'b0}};
    g1_rob_id_o = {ROB_ID_W{1'b0}};
    g1_mask_o = {BR_MASK_W{1'b0}};
    g1_pdst_o = {PREG_W{1'b0}};
    g1_rd_we_o = 1'b0;
    g1_rd_fp_o = 1'b0;
    g1_kind_o = {KW{1'b0}};
    g1_pay_o = {PW{1'b0}};
    g1_tag_o = {NS * PREG_W{1'b0}};
    g1_sfp_o = {NS{1'b0}};
    g1_inv_o = 1'b0;
    g1_dcur_o = {DW{1'b0}};
    g1_dnext_o = {DW{1'b0}};
    g1_kill_o = 1'b0;
    for (e = 0; e < N; e = e + 1) begin
      g0_hart_o = g0_hart_o | ({HART_W{gnt0_i[e]}} & iq_hart_q[e*HART_W+:HART_W]);
      g0_rob_id_o = g0_rob_id_o | ({ROB_ID_W{gnt0_i[e]}} & iq_rob_q[e*ROB_ID_W+:ROB_ID_W]);
      g0_mask_o = g0_mask_o | ({BR_MASK_W{gnt0_i[e]}} & iq_mask_upd[e*BR_MASK_W+:BR_MASK_W]);
      g0_pdst_o = g0_pdst_o | ({PREG_W{gnt0_i[e]}} & iq_pdst_q[e*PREG_W+:PREG_W]);
      g0_rd_we_o = g0_rd_we_o | (gnt0_i[e] & iq_rd_we_q[e]);
      g0_rd_fp_o = g0_rd_fp_o | (gnt0_i[e] & iq_rd_fp_q[e]);
      g0_kind_o = g0_kind_o | ({KW{gnt0_i[e]}} & iq_kind_q[e*KW+:KW]);
      g0_pay_o = g0_pay_o | ({PW{gnt0_i[e]}} & iq_pay_q[e*PW+:PW]);
      g0_tag_o = g0_tag_o | ({NS * PREG_W{gnt0_i[e]}} & iq_tag_q[e*NS*PREG_W+:NS*PREG_W]);
      g0_sfp_o = g0_sfp_o | ({NS{gnt0_i[e]}} & iq_sfp_q[e*NS+:NS]);
      g0_inv_o = g0_inv_o | (gnt0_i[e] & iq_inv[e]);
      g0_dcur_o = g0_dcur_o | ({DW{gnt0_i[e]}} & iq_dcur[e*DW+:DW]);
      g0_dnext_o = g0_dnext_o | ({DW{gnt0_i[e]}} & iq_dnext[e*DW+:DW]);
      g0_kill_o = g0_kill_o | (gnt0_i[e] & iq_kill[e]);
      g1_hart_o = g1_hart_o | ({HART_W{gnt1_i[e]}} & iq_hart_q[e*HART_W+:HART_W]);
      g1_rob_id_o = g1_rob_id_o | ({ROB_ID_W{gnt1_i[e]}} & iq_rob_q[e*ROB_ID_W+:ROB_ID_W]);
      g1_mask_o = g1_mask_o | ({BR_MASK_W{gnt1_i[e]}} & iq_mask_upd[e*BR_MASK_W+:BR_MASK_W]);
      g1_pdst_o = g1_pdst_o | ({PREG_W{gnt1_i[e]}} & iq_pdst_q[e*PREG_W+:PREG_W]);
      g1_rd_we_o = g1_rd_we_o | (gnt1_i[e] & iq_rd_we_q[e]);
      g1_rd_fp_o = g1_rd_fp_o | (gnt1_i[e] & iq_rd_fp_q[e]);
      g1_kind_o = g1_kind_o | ({KW{gnt1_i[e]}} & iq_kind_q[e*KW+:KW]);
      g1_pay_o = g1_pay_o | ({PW{gnt1_i[e]}} & iq_pay_q[e*PW+:PW]);
      g1_tag_o = g1_tag_o | ({NS * PREG_W{gnt1_i[e]}} & iq_tag_q[e*NS*PREG_W+:NS*PREG_W]);
      g1_sfp_o = g1_sfp_o | ({NS{gnt1_i[e]}} & iq_sfp_q[e*NS+:NS]);
      g1_inv_o = g1_inv_o | (gnt1_i[e] & iq_inv[e]);
      g1_dcur_o = g1_dcur_o | ({DW{gnt1_i[e]}} & iq_dcur[e*DW+:DW]);
      g1_dnext_o = g1_dnext_o | ({DW{gnt1_i[e]}} & iq_dnext[e*DW+:DW]);
      g1_kill_o = g1_kill_o | (gnt1_i[e] & iq_kill[e]);
    end
  end

  // Room: frees of this cycle are counted one cycle late, so both counts are safe
  reg [CNT_W-1:0] iq_nfree;
  reg [CNT_W-1:0] iq_nwr;
  reg [NUM_HARTS*CNT_W-1:0] iq_nheld;

  always @* begin : p_count
    integer e;
    integer w;
    integer h;
    iq_nfree = {CNT_W{1'b0}};
    iq_nwr = {CNT_W{1'b0}};
    iq_nheld = {NUM_HARTS * CNT_W{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      iq_nfree = iq_nfree + {{(CNT_W - 1) {1'b0}}, !iq_valid_q[e]};
    end
    for (w = 0; w < NW; w = w + 1) begin
      iq_nwr = iq_nwr + {{(CNT_W - 1) {1'b0}}, wr_valid_i[w]};
    end
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        iq_nheld[h*CNT_W+:CNT_W] = iq_nheld[h*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}},
            iq_valid_q[e] && (iq_hart_q[e*HART_W+:HART_W] == h[HART_W-1:0])};
      end
      if (wr_hart_i == h[HART_W-1:0]) begin
        iq_nheld[h*CNT_W+:CNT_W] = iq_nheld[h*CNT_W+:CNT_W] + iq_nwr;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_o <= N_CNT;
      used_o <= {NUM_HARTS * CNT_W{1'b0}};
    end else begin
      free_o <= iq_nfree - iq_nwr;
      used_o <= iq_nheld;
    end
  end

endmodule
