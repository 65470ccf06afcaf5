// Locked read-modify-write path and LR reservations

module jc_dc_lock #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    ra_active_i,
    flush_valid_i,
    flush_hart_i,
    lk_req_valid_i,
    lk_req_ready_o,
    lk_req_hart_i,
    lk_req_kind_i,
    lk_req_paddr_i,
    lk_rsp_valid_o,
    lk_rsp_data_o,
    lk_rsp_err_o,
    lk_rsp_poison_o,
    lk_rsp_resv_o,
    lk_wr_valid_i,
    lk_wr_data_i,
    lk_wr_mask_i,
    mp_valid_o,
    mp_write_o,
    mp_flag_o,
    mp_hart_o,
    mp_paddr_o,
    mp_way_o,
    mp_data_o,
    grant_i,
    rpt_valid_i,
    rpt_outcome_i,
    rpt_data_i,
    rpt_mshr_i,
    lock_set_valid_i,
    lock_set_set_i,
    lock_set_way_i,
    lock_valid_o,
    lock_set_o,
    lock_way_o,
    done_vec_i,
    done_err_vec_i,
    done_bi_vec_i,
    bi_pend_i,
    bi_pend_lines_i,
    rc_line_valid_i,
    rc_line_i,
    rc_sw_valid_i,
    rc_sw_set_i,
    rc_sw_way_i,
    rc_store_valid_i,
    rc_store_hart_i,
    rc_store_line_i,
    rx_valid_o,
    rx_set_o,
    rx_way_o,
    prot_valid_o,
    prot_lines_o,
    prot_pause_o
);

  `include "jc_params.vh"
  `include "jc_dc_defs.vh"

  localparam ST_W = 3;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RD = 3'd1;
  localparam [2:0] ST_RDF = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_LKW = 3'd4;
  localparam [2:0] ST_WR = 3'd5;
  localparam [2:0] ST_WRF = 3'd6;

  input wire clk_i;
  input wire rst_ni;

  input wire [NUM_HARTS-1:0] ra_active_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // LR, SC and AMOs from jc_lsu at the ROB head
  input wire lk_req_valid_i;
  output wire lk_req_ready_o;
  input wire [HART_W-1:0] lk_req_hart_i;
  input wire [DC_LK_W-1:0] lk_req_kind_i;
  input wire [PADDR_W-1:0] lk_req_paddr_i;
  output reg lk_rsp_valid_o;
  output reg [XLEN-1:0] lk_rsp_data_o;
  output reg lk_rsp_err_o;
  output reg lk_rsp_poison_o;
  output reg lk_rsp_resv_o;
  input wire lk_wr_valid_i;
  input wire [XLEN-1:0] lk_wr_data_i;
  input wire [DC_WORD_BYTES-1:0] lk_wr_mask_i;

  // Main pipe
  output wire mp_valid_o;
  output wire mp_write_o;
  output wire mp_flag_o;
  output wire [HART_W-1:0] mp_hart_o;
  output wire [PADDR_W-1:3] mp_paddr_o;
  output wire [DC_WAY_W-1:0] mp_way_o;
  output wire [XLEN-1:0] mp_data_o;
  input wire grant_i;
  input wire rpt_valid_i;
  input wire [DC_OC_W-1:0] rpt_outcome_i;
  input wire [XLEN-1:0] rpt_data_i;
  input wire [MSHR_IDX_W-1:0] rpt_mshr_i;

  // Line lock, set in MP0 of the read
  input wire lock_set_valid_i;
  input wire [L1D_SET_W-1:0] lock_set_set_i;
  input wire [DC_WAY_W-1:0] lock_set_way_i;
  output reg lock_valid_o;
  output reg [L1D_SET_W-1:0] lock_set_o;
  output reg [DC_WAY_W-1:0] lock_way_o;

  input wire [MSHR_N-1:0] done_vec_i;
  input wire [MSHR_N-1:0] done_err_vec_i;
  input wire [MSHR_N-1:0] done_bi_vec_i;

  // Lines with a back-invalidate in jc_dc, and reservation clears
  input wire [DC_BI_N-1:0] bi_pend_i;
  input wire [DC_BI_N*LINE_ADDR_W-1:0] bi_pend_lines_i;
  input wire rc_line_valid_i;
  input wire [LINE_ADDR_W-1:0] rc_line_i;
  input wire rc_sw_valid_i;
  input wire [L1D_SET_W-1:0] rc_sw_set_i;
  input wire [DC_WAY_W-1:0] rc_sw_way_i;
  input wire rc_store_valid_i;
  input wire [HART_W-1:0] rc_store_hart_i;
  input wire [LINE_ADDR_W-1:0] rc_store_line_i;

  // Reserved lines kept from replacement
  output wire [MAX_HARTS-1:0] rx_valid_o;
  output wire [MAX_HARTS*L1D_SET_W-1:0] rx_set_o;
  output wire [MAX_HARTS*DC_WAY_W-1:0] rx_way_o;

  // Lines whose back-invalidate lookup waits: each hart's reservation, then each hart's line
  // installed for its locked access
  output wire [2*MAX_HARTS-1:0] prot_valid_o;
  output wire [2*MAX_HARTS*LINE_ADDR_W-1:0] prot_lines_o;

  // A protection does not count down while the locked path serves the other hart, because the
  // hart's SC cannot come before that access ends
  output wire [2*MAX_HARTS-1:0] prot_pause_o;

  reg [ST_W-1:0] state_q;
  reg [HART_W-1:0] hart_q;
  reg [DC_LK_W-1:0] kind_q;
  reg [PADDR_W-1:0] paddr_q;
  reg [XLEN-1:0] old_q;
  reg poison_q;
  reg [XLEN-1:0] new_q;
  reg keep_poison_q;
  reg [MSHR_IDX_W-1:0] mshr_q;
  reg noresv_q;

  reg [NUM_HARTS-1:0] resv_valid_q;
  reg [PADDR_W-1:0] resv_addr_q[0:NUM_HARTS-1];
  reg [L1D_SET_W-1:0] resv_set_q[0:NUM_HARTS-1];
  reg [DC_WAY_W-1:0] resv_way_q[0:NUM_HARTS-1];
  reg [DC_RESV_CNT_W-1:0] resv_cnt_q[0:NUM_HARTS-1];

  wire op_lr = (kind_q == DC_LK_LR);
  wire op_sc = (kind_q == DC_LK_SC);
  wire in_sc = (lk_req_kind_i == DC_LK_SC);
  wire take = lk_req_valid_i && lk_req_ready_o;

  // Per-hart views with a power-of-two number of entries
  localparam [HART_W-1:0] HART_MASK = (NUM_HARTS > 1) ? {HART_W{1'b1}} : {HART_W{1'b0}};
  wire [HART_W-1:0] req_hart = lk_req_hart_i & HART_MASK;
  wire [MAX_HARTS-1:0] ra_view;
  wire [MAX_HARTS-1:0] resv_valid_view;
  wire [PADDR_W-1:0] resv_addr_view[0:MAX_HARTS-1];

  // A hart in runahead is never accepted
  assign lk_req_ready_o = (state_q == ST_IDLE) && !ra_view[req_hart];

  wire resv_ok = resv_valid_view[req_hart] && (resv_addr_view[req_hart] == lk_req_paddr_i);
  wire resv_held = resv_valid_view[hart_q] && (resv_addr_view[hart_q] == paddr_q);

  assign mp_valid_o = (state_q == ST_RD) || (state_q == ST_WR);
  assign mp_write_o = (state_q == ST_WR);
  assign mp_flag_o  = (state_q == ST_WR) ? keep_poison_q : !op_lr;
  assign mp_hart_o  = hart_q;
  assign mp_paddr_o = paddr_q[PADDR_W-1:3];
  assign mp_way_o   = lock_way_o;
  assign mp_data_o  = new_q;

  // Merge the written bytes over the word that was read
  reg [XLEN-1:0] merged;
  integer index;

  always @(*) begin
    for (index = 0; index < DC_WORD_BYTES; index = index + 1) begin
      merged[index*8+:8] = lk_wr_mask_i[index] ? lk_wr_data_i[index*8+:8] : old_q[index*8+:8];
    end
  end

  wire rpt_data = rpt_valid_i && (rpt_outcome_i == DC_OC_DATA);
  wire rpt_poison = rpt_valid_i && (rpt_outcome_i == DC_OC_POISON);
  wire rpt_retry = rpt_valid_i && (rpt_outcome_i == DC_OC_RETRY);
  wire rpt_wait = rpt_valid_i && (rpt_outcome_i == DC_OC_WAIT);
  wire rpt_done = rpt_valid_i && (rpt_outcome_i == DC_OC_DONE);
  wire wait_end = (state_q == ST_WAIT) && done_vec_i[mshr_q];
  wire wait_err = wait_end && done_err_vec_i[mshr_q];
  wire wait_noinst = wait_end && done_bi_vec_i[mshr_q];
  wire read_end = (state_q == ST_RDF) && (rpt_data || rpt_poison);
  wire sc_lost = (state_q == ST_RDF) && op_sc && (rpt_wait || ((rpt_data || rpt_poison) && !resv_held));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      hart_q <= {HART_W{1'b0}};
      kind_q <= DC_LK_LR;
      paddr_q <= {PADDR_W{1'b0}};
      old_q <= {XLEN{1'b0}};
      poison_q <= 1'b0;
      new_q <= {XLEN{1'b0}};
      keep_poison_q <= 1'b0;
      mshr_q <= {MSHR_IDX_W{1'b0}};
      noresv_q <= 1'b0;
      lock_valid_o <= 1'b0;
      lock_set_o <= {L1D_SET_W{1'b0}};
      lock_way_o <= {DC_WAY_W{1'b0}};
      lk_rsp_valid_o <= 1'b0;
      lk_rsp_data_o <= {XLEN{1'b0}};
      lk_rsp_err_o <= 1'b0;
      lk_rsp_poison_o <= 1'b0;
      lk_rsp_resv_o <= 1'b0;
    end else begin
      lk_rsp_valid_o <= 1'b0;
      if (lock_set_valid_i) begin
        lock_valid_o <= 1'b1;
        lock_set_o   <= lock_set_set_i;
        lock_way_o   <= lock_set_way_i;
      end
      case (state_q)
        ST_IDLE: begin
          if (take) begin
            hart_q   <= req_hart;
            kind_q   <= lk_req_kind_i;
            paddr_q  <= lk_req_paddr_i;
            noresv_q <= 1'b0;
            if (in_sc && !resv_ok) begin
              // Fail at once, and take the write cycle that jc_lsu still sends
              state_q <= ST_LKW;
              lk_rsp_valid_o <= 1'b1;
              lk_rsp_data_o <= {XLEN{1'b0}};
              lk_rsp_err_o <= 1'b0;
              lk_rsp_poison_o <= 1'b0;
              lk_rsp_resv_o <= 1'b0;
            end else begin
              state_q <= ST_RD;
            end
          end
        end
        ST_RD: begin
          if (grant_i) begin
            state_q <= ST_RDF;
          end
        end
        ST_RDF: begin
          if (sc_lost) begin
            // The reservation went before the lock was taken, so the SC fails
            state_q <= ST_LKW;
            lock_valid_o <= 1'b0;
            lk_rsp_valid_o <= 1'b1;
            lk_rsp_data_o <= {XLEN{1'b0}};
            lk_rsp_err_o <= 1'b0;
            lk_rsp_poison_o <= 1'b0;
            lk_rsp_resv_o <= 1'b0;
          end else if (read_end) begin
            old_q <= rpt_data_i;
            poison_q <= rpt_poison;
            state_q <= op_lr ? ST_IDLE : ST_LKW;
            lk_rsp_valid_o <= 1'b1;
            lk_rsp_data_o <= rpt_data_i;
            lk_rsp_err_o <= 1'b0;
            lk_rsp_poison_o <= rpt_poison;
            lk_rsp_resv_o <= op_sc;
            if (op_lr) begin
              lock_valid_o <= 1'b0;
            end
          end else if (rpt_retry) begin
            state_q <= ST_RD;
            lock_valid_o <= 1'b0;
          end else if (rpt_wait) begin
            state_q <= ST_WAIT;
            mshr_q  <= rpt_mshr_i;
          end
        end
        ST_WAIT: begin
          if (wait_err) begin
            state_q <= op_lr ? ST_IDLE : ST_LKW;
            lk_rsp_valid_o <= 1'b1;
            lk_rsp_data_o <= {XLEN{1'b0}};
            lk_rsp_err_o <= 1'b1;
            lk_rsp_poison_o <= 1'b0;
            lk_rsp_resv_o <= 1'b0;
          end else if (wait_end) begin
            state_q <= ST_RD;
            // An LR whose miss a back-invalidate met reads the line again but reserves nothing
            if (wait_noinst) begin
              noresv_q <= 1'b1;
            end
          end
        end
        ST_LKW: begin
          // Write back the word that was read even under a zero mask, so that a single-bit
          // error corrected by that read leaves the array. Without the lock, only end.
          if (lk_wr_valid_i) begin
            if (lock_valid_o) begin
              new_q <= merged;
              keep_poison_q <= poison_q && (lk_wr_mask_i != {DC_WORD_BYTES{1'b1}});
              state_q <= ST_WR;
            end else begin
              state_q <= ST_IDLE;
              lock_valid_o <= 1'b0;
            end
          end
        end
        ST_WR: begin
          if (grant_i) begin
            state_q <= ST_WRF;
          end
        end
        default: begin
          if (rpt_done) begin
            state_q <= ST_IDLE;
            lock_valid_o <= 1'b0;
          end
        end
      endcase
    end
  end

  // A back-invalidate of the access's line is in jc_dc
  reg bi_on_line;
  integer slot;

  always @(*) begin
    bi_on_line = 1'b0;
    for (slot = 0; slot < DC_BI_N; slot = slot + 1) begin
      if (bi_pend_i[slot] && (bi_pend_lines_i[slot*LINE_ADDR_W+:LINE_ADDR_W] == paddr_q[PADDR_W-1:LINE_OFF_W])) begin
        bi_on_line = 1'b1;
      end
    end
  end

  // A line installed for the access while a back-invalidate of it waits stays until the access
  // is done, so that the access runs before the line leaves. Each hart keeps its own, so that
  // one hart's access does not end the other's LR/SC pair.
  wire ip_start = wait_end && !wait_err && !wait_noinst && bi_on_line;
  wire ip_access_end = ((state_q == ST_WRF) && rpt_done) || ((state_q == ST_LKW) && lk_wr_valid_i && !lock_valid_o);

  // Reservations, one line per hart
  wire lr_done = read_end && op_lr && !rpt_poison && !noresv_q;
  wire [HART_W-1:0] sc_hart = (state_q == ST_IDLE) ? req_hart : hart_q;
  wire sc_end = ((state_q == ST_IDLE) && take && in_sc && !resv_ok) ||
      ((state_q == ST_RDF) && op_sc && (read_end || rpt_wait)) || ((state_q == ST_WAIT) && op_sc && wait_err);

  genvar hart;
  generate
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_resv
      localparam [HART_W-1:0] HART = hart;
      wire [LINE_ADDR_W-1:0] line = resv_addr_q[hart][PADDR_W-1:LINE_OFF_W];
      wire trap = flush_valid_i && (flush_hart_i == HART) && !ra_active_i[hart];
      wire blocked = (state_q != ST_IDLE) && (hart_q != HART);
      wire lost = trap ||
          (rc_line_valid_i && (rc_line_i == line)) ||
          (rc_sw_valid_i && (rc_sw_set_i == resv_set_q[hart]) && (rc_sw_way_i == resv_way_q[hart])) ||
          (rc_store_valid_i && (rc_store_hart_i != HART) && (rc_store_line_i == line));

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          resv_valid_q[hart] <= 1'b0;
          resv_addr_q[hart]  <= {PADDR_W{1'b0}};
          resv_set_q[hart]   <= {L1D_SET_W{1'b0}};
          resv_way_q[hart]   <= {DC_WAY_W{1'b0}};
          resv_cnt_q[hart]   <= {DC_RESV_CNT_W{1'b0}};
        end else begin
          if ((resv_cnt_q[hart] != {DC_RESV_CNT_W{1'b0}}) && !blocked) begin
            resv_cnt_q[hart] <= resv_cnt_q[hart] - {{(DC_RESV_CNT_W - 1) {1'b0}}, 1'b1};
          end
          // Any flush, runahead included, ends the protection but not the reservation
          if ((flush_valid_i && (flush_hart_i == HART)) || ra_active_i[hart]) begin
            resv_cnt_q[hart] <= {DC_RESV_CNT_W{1'b0}};
          end
          if (lost || (sc_end && (sc_hart == HART))) begin
            resv_valid_q[hart] <= 1'b0;
            resv_cnt_q[hart]   <= {DC_RESV_CNT_W{1'b0}};
          end
          if (lr_done && (hart_q == HART)) begin
            resv_valid_q[hart] <= 1'b1;
            resv_addr_q[hart]  <= paddr_q;
            resv_set_q[hart]   <= lock_set_o;
            resv_way_q[hart]   <= lock_way_o;
            // An LR while a back-invalidate of the line waits starts no protection
            resv_cnt_q[hart]   <= bi_on_line ? {DC_RESV_CNT_W{1'b0}} : DC_RESV_CYCLES;
          end
        end
      end

      // Install protection, ended by an AMO's or SC's write, the hart's SC or the loss of its
      // reservation after an LR, a flush of the hart or its runahead, or after 64 cycles
      reg ip_q;
      reg [LINE_ADDR_W-1:0] ip_line_q;
      reg [DC_RESV_CNT_W-1:0] ip_cnt_q;
      wire ip_lose = lost || (flush_valid_i && (flush_hart_i == HART)) || ra_active_i[hart] ||
          (sc_end && (sc_hart == HART)) || (ip_access_end && (hart_q == HART)) ||
          ((ip_cnt_q == {{(DC_RESV_CNT_W - 1) {1'b0}}, 1'b1}) && !blocked);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ip_q      <= 1'b0;
          ip_line_q <= {LINE_ADDR_W{1'b0}};
          ip_cnt_q  <= {DC_RESV_CNT_W{1'b0}};
        end else if (ip_start && (hart_q == HART)) begin
          ip_q      <= 1'b1;
          ip_line_q <= paddr_q[PADDR_W-1:LINE_OFF_W];
          ip_cnt_q  <= DC_RESV_CYCLES;
        end else if (ip_q) begin
          ip_q <= !ip_lose;
          if (!blocked) begin
            ip_cnt_q <= ip_cnt_q - {{(DC_RESV_CNT_W - 1) {1'b0}}, 1'b1};
          end
        end
      end

      assign rx_valid_o[hart] = resv_valid_q[hart] && ((resv_cnt_q[hart] != {DC_RESV_CNT_W{1'b0}}) ||
          (ip_q && (ip_line_q == line)));
      assign prot_valid_o[hart] = resv_valid_q[hart] && (resv_cnt_q[hart] != {DC_RESV_CNT_W{1'b0}});
      assign prot_lines_o[hart*LINE_ADDR_W+:LINE_ADDR_W] = line;
      assign prot_valid_o[MAX_HARTS+hart] = ip_q;
      assign prot_lines_o[(MAX_HARTS+hart)*LINE_ADDR_W+:LINE_ADDR_W] = ip_line_q;
      assign prot_pause_o[hart] = blocked;
      assign prot_pause_o[MAX_HARTS+hart] = blocked;
      assign ra_view[hart] = ra_active_i[hart];
      assign resv_valid_view[hart] = resv_valid_q[hart];
      assign resv_addr_view[hart] = resv_addr_q[hart];
      assign rx_set_o[hart*L1D_SET_W+:L1D_SET_W] = resv_set_q[hart];
      assign rx_way_o[hart*DC_WAY_W+:DC_WAY_W] = resv_way_q[hart];
    end

    for (hart = NUM_HARTS; hart < MAX_HARTS; hart = hart + 1) begin : g_none
      assign prot_valid_o[hart] = 1'b0;
      assign prot_lines_o[hart*LINE_ADDR_W+:LINE_ADDR_W] = {LINE_ADDR_W{1'b0}};
      assign prot_valid_o[MAX_HARTS+hart] = 1'b0;
      assign prot_lines_o[(MAX_HARTS+hart)*LINE_ADDR_W+:LINE_ADDR_W] = {LINE_ADDR_W{1'b0}};
      assign prot_pause_o[hart] = 1'b0;
      assign prot_pause_o[MAX_HARTS+hart] = 1'b0;
      assign ra_view[hart] = 1'b0;
      assign resv_valid_view[hart] = 1'b0;
      assign resv_addr_view[hart] = {PADDR_W{1'b0}};
    end

    if (NUM_HARTS < MAX_HARTS) begin : g_pad
      assign rx_valid_o[MAX_HARTS-1:NUM_HARTS] = {(MAX_HARTS - NUM_HARTS) {1'b0}};
      assign rx_set_o[MAX_HARTS*L1D_SET_W-1:NUM_HARTS*L1D_SET_W] =
          {((MAX_HARTS - NUM_HARTS) * L1D_SET_W) {1'b0}};
      assign rx_way_o[MAX_HARTS*DC_WAY_W-1:NUM_HARTS*DC_WAY_W] =
          {((MAX_HARTS - NUM_HARTS) * DC_WAY_W) {1'b0}};
    end
  endgenerate

endmodule
