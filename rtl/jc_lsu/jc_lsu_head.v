// Head engine: I/O loads, LR, SC and AMOs at the ROB head

module jc_lsu_head #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    io_cand_i,
    at_cand_i,
    lq_kill_i,
    sq_kill_i,
    io_free_i,
    io_out_i,
    drain_done_i,
    lq_hart_i,
    lq_mask_i,
    lq_va_i,
    lq_pa_i,
    lq_size_i,
    lq_uns_i,
    lq_box_i,
    lq_prd_i,
    lq_rdfp_i,
    lq_we_i,
    sq_hart_i,
    sq_mask_i,
    sq_kind_i,
    sq_aop_i,
    sq_word_i,
    sq_size_i,
    sq_va_i,
    sq_pa_i,
    sq_bm_i,
    sq_data_i,
    sq_lqi_i,
    hold_req_o,
    hold_ack_i,
    io_rd_req_valid_o,
    io_rd_req_ready_i,
    io_rd_req_hart_o,
    io_rd_req_addr_o,
    io_rd_req_size_o,
    io_rd_rsp_valid_i,
    io_rd_rsp_data_i,
    io_rd_rsp_err_i,
    lk_req_valid_o,
    lk_req_ready_i,
    lk_req_hart_o,
    lk_req_kind_o,
    lk_req_paddr_o,
    lk_req_size_o,
    lk_rsp_valid_i,
    lk_rsp_data_i,
    lk_rsp_err_i,
    lk_rsp_poison_i,
    lk_rsp_resv_i,
    lk_wr_valid_o,
    lk_wr_data_o,
    lk_wr_mask_o,
    wbq_valid_o,
    wbq_kill_o,
    wbq_prd_o,
    wbq_fp_o,
    wbq_data_o,
    wbq_take_i,
    lqd_valid_o,
    lqd_idx_o,
    sqd_valid_o,
    sqd_idx_o,
    hd_exc_o,
    hd_cause_o,
    hd_data_o,
    hd_scok_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NH = NUM_HARTS;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Candidates at the ROB heads and the conditions of each hart
  input wire [LQ_N-1:0] io_cand_i;
  input wire [SQ_N-1:0] at_cand_i;
  input wire [LQ_N-1:0] lq_kill_i;
  input wire [SQ_N-1:0] sq_kill_i;
  input wire [NH-1:0] io_free_i;
  input wire [NH-1:0] io_out_i;
  input wire [NH-1:0] drain_done_i;

  // Entry fields
  input wire [LQ_N*HART_W-1:0] lq_hart_i;
  input wire [LQ_N*BR_MASK_W-1:0] lq_mask_i;
  input wire [LQ_N*XLEN-1:0] lq_va_i;
  input wire [LQ_N*GRAN_W-1:0] lq_pa_i;
  input wire [LQ_N*SIZE_W-1:0] lq_size_i;
  input wire [LQ_N-1:0] lq_uns_i;
  input wire [LQ_N-1:0] lq_box_i;
  input wire [LQ_N*PREG_W-1:0] lq_prd_i;
  input wire [LQ_N-1:0] lq_rdfp_i;
  input wire [LQ_N-1:0] lq_we_i;
  input wire [SQ_N*HART_W-1:0] sq_hart_i;
  input wire [SQ_N*BR_MASK_W-1:0] sq_mask_i;
  input wire [SQ_N*SK_W-1:0] sq_kind_i;
  input wire [SQ_N*OP_W-1:0] sq_aop_i;
  input wire [SQ_N-1:0] sq_word_i;
  input wire [SQ_N*SIZE_W-1:0] sq_size_i;
  input wire [SQ_N*XLEN-1:0] sq_va_i;
  input wire [SQ_N*GRAN_W-1:0] sq_pa_i;
  input wire [SQ_N*BYTES_W-1:0] sq_bm_i;
  input wire [SQ_N*XLEN-1:0] sq_data_i;
  input wire [SQ_N*LQ_IDX_W-1:0] sq_lqi_i;

  // Interrupt hold of each hart, granted by jc_rob
  output wire [NH-1:0] hold_req_o;
  input wire [NH-1:0] hold_ack_i;

  // I/O read channel
  output wire io_rd_req_valid_o;
  input wire io_rd_req_ready_i;
  output wire [HART_W-1:0] io_rd_req_hart_o;
  output wire [PADDR_W-1:0] io_rd_req_addr_o;
  output wire [SIZE_W-1:0] io_rd_req_size_o;
  input wire io_rd_rsp_valid_i;
  input wire [XLEN-1:0] io_rd_rsp_data_i;
  input wire io_rd_rsp_err_i;

  // Locked read-modify-write path of jc_dc
  output wire lk_req_valid_o;
  input wire lk_req_ready_i;
  output wire [HART_W-1:0] lk_req_hart_o;
  output wire [LKK_W-1:0] lk_req_kind_o;
  output wire [PADDR_W-1:0] lk_req_paddr_o;
  output wire [SIZE_W-1:0] lk_req_size_o;
  input wire lk_rsp_valid_i;
  input wire [XLEN-1:0] lk_rsp_data_i;
  input wire lk_rsp_err_i;
  input wire lk_rsp_poison_i;
  input wire lk_rsp_resv_i;
  output wire lk_wr_valid_o;
  output wire [XLEN-1:0] lk_wr_data_o;
  output wire [BYTES_W-1:0] lk_wr_mask_o;

  // Register write request
  output wire wbq_valid_o;
  output wire wbq_kill_o;
  output wire [PREG_W-1:0] wbq_prd_o;
  output wire wbq_fp_o;
  output wire [XLEN-1:0] wbq_data_o;
  input wire wbq_take_i;

  // Completion of the operation in its queue entry
  output wire lqd_valid_o;
  output wire [LQ_IDX_W-1:0] lqd_idx_o;
  output wire sqd_valid_o;
  output wire [SQ_IDX_W-1:0] sqd_idx_o;
  output wire hd_exc_o;
  output wire [CAUSE_W-1:0] hd_cause_o;
  output wire [XLEN-1:0] hd_data_o;
  output wire hd_scok_o;

  // Per-hart inputs padded to the largest hart count, so that a hart selects in range
  wire [MAX_HARTS*(1)-1:0] drain_done_i_all = {
    {(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, drain_done_i
  };
  wire [MAX_HARTS*(1)-1:0] io_free_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, io_free_i};
  wire [MAX_HARTS*(1)-1:0] io_out_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, io_out_i};
  wire [MAX_HARTS*(1)-1:0] hold_ack_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, hold_ack_i};

  // Reads by a store index see 32 entries; the eight past the SQ read as zero
  wire [32*(LQ_IDX_W)-1:0] sq_lqi_i_pad = {{(8 * (LQ_IDX_W)) {1'b0}}, sq_lqi_i};
  wire [32*(SK_W)-1:0] sq_kind_i_pad = {{(8 * (SK_W)) {1'b0}}, sq_kind_i};
  wire [32*(HART_W)-1:0] sq_hart_i_pad = {{(8 * (HART_W)) {1'b0}}, sq_hart_i};
  wire [32*(BR_MASK_W)-1:0] sq_mask_i_pad = {{(8 * (BR_MASK_W)) {1'b0}}, sq_mask_i};
  wire [32*(GRAN_W)-1:0] sq_pa_i_pad = {{(8 * (GRAN_W)) {1'b0}}, sq_pa_i};
  wire [32*(XLEN)-1:0] sq_va_i_pad = {{(8 * (XLEN)) {1'b0}}, sq_va_i};
  wire [32*(SIZE_W)-1:0] sq_size_i_pad = {{(8 * (SIZE_W)) {1'b0}}, sq_size_i};
  wire [32*(1)-1:0] sq_word_i_pad = {{(8 * (1)) {1'b0}}, sq_word_i};
  wire [32*(OP_W)-1:0] sq_aop_i_pad = {{(8 * (OP_W)) {1'b0}}, sq_aop_i};
  wire [32*(BYTES_W)-1:0] sq_bm_i_pad = {{(8 * (BYTES_W)) {1'b0}}, sq_bm_i};
  wire [32*(XLEN)-1:0] sq_data_i_pad = {{(8 * (XLEN)) {1'b0}}, sq_data_i};

  reg [HE_W-1:0] st_q;
  reg dead_q;
  reg io_q;
  reg [LKK_W-1:0] kind_q;
  reg [HART_W-1:0] hart_q;
  reg [BR_MASK_W-1:0] mask_q;
  reg [LQ_IDX_W-1:0] lq_q;
  reg [SQ_IDX_W-1:0] sq_q;
  reg [PADDR_W-1:0] paddr_q;
  reg [SIZE_W-1:0] size_q;
  reg uns_q;
  reg box_q;
  reg word_q;
  reg [OP_W-1:0] aop_q;
  reg [BYTES_W-1:0] bm_q;
  reg [XLEN-1:0] opnd_q;
  reg [PREG_W-1:0] prd_q;
  reg fp_q;
  reg we_q;
  reg [XLEN-1:0] res_q;
  reg [XLEN-1:0] store_q;
  reg [BYTES_W-1:0] wmask_q;
  reg exc_q;
  reg [CAUSE_W-1:0] cause_q;
  reg scok_q;
  reg hold_q;
  reg prio_q;

  // Kill of the operation in hand
  wire op_alive;
  wire [BR_MASK_W-1:0] op_mask;

  jc_lsu_kill u_kill (
      .valid_i         (st_q != HE_IDLE),
      .mask_i          (mask_q),
      .hart_i          (hart_q),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (op_alive),
      .mask_o          (op_mask)
  );

  wire killed = (st_q != HE_IDLE) && !op_alive;

  // Pick an atomic whose hart has drained, else an I/O load whose hart has no I/O store left
  reg at_found;
  reg io_found;
  reg [SQ_IDX_W-1:0] at_idx;
  reg [LQ_IDX_W-1:0] io_idx;
  reg [HART_W-1:0] ph;
  integer e;
  integer pass;
  always @* begin
    at_found = 1'b0;
    io_found = 1'b0;
    at_idx   = {SQ_IDX_W{1'b0}};
    io_idx   = {LQ_IDX_W{1'b0}};
    for (pass = 0; pass < 2; pass = pass + 1) begin
      for (e = 0; e < SQ_N; e = e + 1) begin
        ph = sq_hart_i[e*HART_W+:HART_W];
        if (at_cand_i[e] && drain_done_i_all[ph] && !at_found && ((ph == prio_q) == (pass == 0))) begin
          at_found = 1'b1;
          at_idx   = e[SQ_IDX_W-1:0];
        end
      end
      for (e = 0; e < LQ_N; e = e + 1) begin
        ph = lq_hart_i[e*HART_W+:HART_W];
        if (io_cand_i[e] && io_free_i_all[ph] && !io_out_i_all[ph] && !io_found &&
            ((ph == prio_q) == (pass == 0))) begin
          io_found = 1'b1;
          io_idx   = e[LQ_IDX_W-1:0];
        end
      end
    end
  end

  // Start from flops only; an entry that leaves in the start cycle is not started
  wire start = (st_q == HE_IDLE) && (at_found || io_found);
  wire start_io = !at_found;

  // Clear a correctly resolved branch from the mask taken at the start, because the queue entry
  // it is read from drops that bit only at the end of this cycle
  wire [BR_MASK_W-1:0] start_mask_raw = start_io ? lq_mask_i[io_idx*BR_MASK_W+:BR_MASK_W] :
      sq_mask_i_pad[at_idx*BR_MASK_W+:BR_MASK_W];
  wire start_resolved = brk_valid_i && !brk_mispredict_i;
  wire [BR_MASK_W-1:0] start_mask = start_resolved ?
      (start_mask_raw & ~({{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i)) : start_mask_raw;

  wire [31:0] sq_kill_pad = {8'd0, sq_kill_i};
  wire start_dead = start_io ? lq_kill_i[io_idx] : sq_kill_pad[at_idx];
  wire [LQ_IDX_W-1:0] at_lq = sq_lqi_i_pad[at_idx*LQ_IDX_W+:LQ_IDX_W];
  wire [LQ_IDX_W-1:0] st_lq = start_io ? io_idx : at_lq;
  wire [SK_W-1:0] at_kind = sq_kind_i_pad[at_idx*SK_W+:SK_W];

  // Atomic operand taken from its lanes; atomics are naturally aligned, at offset 0 or 4
  wire [XLEN-1:0] at_data = sq_data_i_pad[at_idx*XLEN+:XLEN];
  wire at_upper = sq_va_i_pad[at_idx*XLEN+2];
  wire [XLEN-1:0] at_opnd = at_upper ? {32'd0, at_data[63:32]} : at_data;

  // AMO arithmetic on the word or doubleword at the address
  wire [5:0] sh = {paddr_q[2:0], 3'b000};
  wire [XLEN-1:0] old_sh = paddr_q[2] ? {32'd0, lk_rsp_data_i[63:32]} : lk_rsp_data_i;
  wire [XLEN-1:0] old_v = word_q ? {{32{old_sh[31]}}, old_sh[31:0]} : old_sh;
  wire [XLEN-1:0] op_v = word_q ? {{32{opnd_q[31]}}, opnd_q[31:0]} : opnd_q;
  wire [XLEN-1:0] old_u = word_q ? {32'd0, old_sh[31:0]} : old_sh;
  wire [XLEN-1:0] op_u = word_q ? {32'd0, opnd_q[31:0]} : opnd_q;
  wire lt_s = $signed(old_v) < $signed(op_v);
  wire lt_u = old_u < op_u;
  reg [XLEN-1:0] amo_v;
  always @* begin
    case (aop_q)
      OP_AMO_ADD: amo_v = old_v + op_v;
      OP_AMO_XOR: amo_v = old_v ^ op_v;
      OP_AMO_AND: amo_v = old_v & op_v;
      OP_AMO_OR: amo_v = old_v | op_v;
      OP_AMO_MIN: amo_v = lt_s ? old_v : op_v;
      OP_AMO_MAX: amo_v = lt_s ? op_v : old_v;
      OP_AMO_MINU: amo_v = lt_u ? old_v : op_v;
      OP_AMO_MAXU: amo_v = lt_u ? op_v : old_v;
      default: amo_v = op_v;
    endcase
  end
  reg [XLEN-1:0] amo_word;
  always @* begin
    if (!word_q) begin
      amo_word = amo_v;
    end else if (paddr_q[2]) begin
      amo_word = {amo_v[31:0], 32'd0};
    end else begin
      amo_word = {32'd0, amo_v[31:0]};
    end
  end

  // I/O load value
  wire [XLEN-1:0] io_sh = io_rd_rsp_data_i >> sh;
  reg  [XLEN-1:0] io_v;
  always @* begin
    case (size_q)
      MEM_SIZE_B: io_v = {{(XLEN - 8) {!uns_q && io_sh[7]}}, io_sh[7:0]};
      MEM_SIZE_H: io_v = {{(XLEN - 16) {!uns_q && io_sh[15]}}, io_sh[15:0]};
      MEM_SIZE_W: io_v = {{(XLEN - 32) {!uns_q && io_sh[31]}}, io_sh[31:0]};
      default: io_v = io_sh;
    endcase
  end

  // Sequence
  wire req_go = (st_q == HE_SEND) && !killed;
  wire req_done = req_go && (io_q ? io_rd_req_ready_i : lk_req_ready_i);
  wire rsp = (st_q == HE_WAIT) && (io_q ? io_rd_rsp_valid_i : lk_rsp_valid_i);
  wire needs_write = !io_q && (kind_q != LKK_LR);
  wire lk_fail = lk_rsp_err_i || (lk_rsp_poison_i && (kind_q != LKK_SC));
  wire sc_ok = lk_rsp_resv_i && !lk_fail;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q   <= HE_IDLE;
      dead_q <= 1'b0;
      hold_q <= 1'b0;
      prio_q <= 1'b0;
    end else begin
      if (NH > 1) begin
        prio_q <= !prio_q;
      end
      case (st_q)
        HE_IDLE: begin
          dead_q <= 1'b0;
          if (start && !start_dead) begin
            st_q   <= HE_HOLD;
            hold_q <= 1'b1;
          end
        end
        HE_HOLD: begin
          if (killed) begin
            st_q   <= HE_IDLE;
            hold_q <= 1'b0;
          end else if (hold_ack_i_all[hart_q]) begin
            st_q <= HE_SEND;
          end
        end
        HE_SEND: begin
          if (killed) begin
            st_q   <= HE_IDLE;
            hold_q <= 1'b0;
          end else if (req_done) begin
            st_q   <= HE_WAIT;
            hold_q <= 1'b0;
          end
        end
        HE_WAIT: begin
          if (killed) begin
            dead_q <= 1'b1;
          end
          if (rsp) begin
            st_q <= needs_write ? HE_WRITE : HE_RESULT;
          end
        end
        HE_WRITE: begin
          st_q <= HE_RESULT;
          if (killed) begin
            dead_q <= 1'b1;
          end
        end
        default: begin
          if (killed || dead_q || !we_q || exc_q || wbq_take_i) begin
            st_q <= HE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk_i) begin
    if (start) begin
      io_q <= start_io;
      kind_q <= (at_kind == SK_LR) ? LKK_LR : ((at_kind == SK_SC) ? LKK_SC : LKK_AMO);
      hart_q <= start_io ? lq_hart_i[io_idx*HART_W+:HART_W] : sq_hart_i_pad[at_idx*HART_W+:HART_W];
      mask_q <= start_mask;
      lq_q <= st_lq;
      sq_q <= at_idx;
      paddr_q <= start_io ? {lq_pa_i[io_idx*GRAN_W+:GRAN_W], lq_va_i[io_idx*XLEN+:3]} :
          {sq_pa_i_pad[at_idx*GRAN_W+:GRAN_W], sq_va_i_pad[at_idx*XLEN+:3]};
      size_q <= start_io ? lq_size_i[io_idx*SIZE_W+:SIZE_W] : sq_size_i_pad[at_idx*SIZE_W+:SIZE_W];
      uns_q <= lq_uns_i[st_lq];
      box_q <= lq_box_i[st_lq];
      word_q <= sq_word_i_pad[at_idx];
      aop_q <= sq_aop_i_pad[at_idx*OP_W+:OP_W];
      bm_q <= sq_bm_i_pad[at_idx*BYTES_W+:BYTES_W];
      opnd_q <= at_opnd;
      prd_q <= lq_prd_i[st_lq*PREG_W+:PREG_W];
      fp_q <= lq_rdfp_i[st_lq];
      we_q <= lq_we_i[st_lq];
    end else begin
      mask_q <= op_mask;
    end
    if (rsp) begin
      scok_q  <= !io_q && (kind_q == LKK_SC) && sc_ok;
      store_q <= amo_word;
      wmask_q <= {BYTES_W{1'b0}};
      if (io_q) begin
        exc_q   <= io_rd_rsp_err_i;
        cause_q <= CAUSE_LOAD_ACCESS;
        res_q   <= box_q ? {32'hFFFF_FFFF, io_v[31:0]} : io_v;
      end else begin
        exc_q <= lk_fail;
        cause_q <= lk_rsp_poison_i && !lk_rsp_err_i ? CAUSE_LOAD_ECC :
            ((kind_q == LKK_LR) ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS);
        case (kind_q)
          LKK_SC: begin
            res_q   <= {{(XLEN - 1) {1'b0}}, !sc_ok};
            wmask_q <= (sc_ok && !dead_q && !killed) ? bm_q : {BYTES_W{1'b0}};
          end
          LKK_AMO: begin
            res_q   <= old_v;
            wmask_q <= (!lk_fail && !dead_q && !killed) ? bm_q : {BYTES_W{1'b0}};
          end
          default: res_q <= old_v;
        endcase
      end
    end
  end

  // Hold interrupts from the request until the operation has been accepted
  genvar g;
  generate
    for (g = 0; g < NH; g = g + 1) begin : g_hold
      localparam [HART_W-1:0] GH = g;
      assign hold_req_o[g] = hold_q && (hart_q == GH);
    end
  endgenerate

  assign io_rd_req_valid_o = req_go && io_q;
  assign io_rd_req_hart_o = hart_q;
  assign io_rd_req_addr_o = paddr_q;
  assign io_rd_req_size_o = size_q;

  assign lk_req_valid_o = req_go && !io_q;
  assign lk_req_hart_o = hart_q;
  assign lk_req_kind_o = kind_q;
  assign lk_req_paddr_o = paddr_q;
  assign lk_req_size_o = size_q;

  assign lk_wr_valid_o = (st_q == HE_WRITE);
  assign lk_wr_data_o = store_q;
  assign lk_wr_mask_o = (killed || dead_q) ? {BYTES_W{1'b0}} : wmask_q;

  // Result: a register write if the operation has one, and its completion
  // Claim the write port from flops; a kill of this cycle only drops the write
  wire in_result = (st_q == HE_RESULT) && !killed && !dead_q;
  assign wbq_valid_o = (st_q == HE_RESULT) && !dead_q && we_q && !exc_q;
  assign wbq_kill_o = killed;
  assign wbq_prd_o = prd_q;
  assign wbq_fp_o = fp_q;
  assign wbq_data_o = res_q;

  wire finish = in_result && (!we_q || exc_q || wbq_take_i);
  assign lqd_valid_o = finish && io_q;
  assign lqd_idx_o = lq_q;
  assign sqd_valid_o = finish && !io_q;
  assign sqd_idx_o = sq_q;
  assign hd_exc_o = exc_q;
  assign hd_cause_o = cause_q;
  assign hd_data_o = store_q;
  assign hd_scok_o = scok_q;

endmodule
