// APB3 register block

module jc_biu_apb #(
    parameter NUM_HARTS = 2,
    parameter EVT_N = 6
) (
    clk_i,
    rst_ni,
    apb_psel_i,
    apb_penable_i,
    apb_pwrite_i,
    apb_paddr_i,
    apb_pwdata_i,
    apb_prdata_o,
    apb_pready_o,
    apb_pslverr_o,
    err_irq_o,
    evt_valid_i,
    evt_code_i,
    evt_array_i,
    evt_hart_i,
    evt_addr_i,
    inj_done_i,
    inj_arm_o,
    inj_double_o,
    inj_target_o,
    inj_bit0_o,
    inj_bit1_o,
    smt_ra_yield_o,
    smt_pf_cap_o,
    mshr_busy_i,
    rd_fail_i,
    wr_fail_i,
    ra_active_i,
    evt_instret_i,
    evt_ra_entered_i,
    evt_ra_flt_short_i,
    evt_ra_flt_overlap_i,
    evt_ra_flt_useless_i,
    evt_pf_issued_i,
    evt_pf_dropped_i,
    ra_en_o,
    ra_short_en_o,
    ra_overlap_en_o,
    ra_useless_en_o,
    ra_threshold_o,
    ra_short_limit_o,
    cap_rob_o,
    cap_lq_o,
    cap_sq_o,
    cap_snap_o,
    cap_iq_a_o,
    cap_iq_b_o,
    cap_iq_mem_o,
    cap_iq_fp_o,
    cap_commit_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_biu_defs.vh"

  localparam OFS_W = 8;
  localparam BLOCK_W = APB_ADDR_W - OFS_W;
  localparam CORE_CNT_N = 3;
  localparam RAW = APB_RA_LIMIT_W;

  input wire clk_i;
  input wire rst_ni;

  // APB3 slave
  input wire apb_psel_i;
  input wire apb_penable_i;
  input wire apb_pwrite_i;
  input wire [APB_ADDR_W-1:0] apb_paddr_i;
  input wire [APB_DATA_W-1:0] apb_pwdata_i;
  output wire [APB_DATA_W-1:0] apb_prdata_o;
  output wire apb_pready_o;
  output wire apb_pslverr_o;
  output wire err_irq_o;

  // Error events and injection
  input wire [EVT_N-1:0] evt_valid_i;
  input wire [EVT_N*APB_ERR_EVT_W-1:0] evt_code_i;
  input wire [EVT_N*APB_ARRAY_W-1:0] evt_array_i;
  input wire [EVT_N*HART_W-1:0] evt_hart_i;
  input wire [EVT_N*PADDR_W-1:0] evt_addr_i;
  input wire inj_done_i;
  output wire inj_arm_o;
  output wire inj_double_o;
  output wire [APB_ARRAY_W-1:0] inj_target_o;
  output wire [APB_ERR_INJ_POS_W-1:0] inj_bit0_o;
  output wire [APB_ERR_INJ_POS_W-1:0] inj_bit1_o;

  // SMT policy
  output wire [APB_SMT_CTRL_RA_YIELD_W-1:0] smt_ra_yield_o;
  output wire [APB_SMT_CTRL_PF_CAP_W-1:0] smt_pf_cap_o;

  // Core counter events
  input wire [BIU_MSHR_CNT_W-1:0] mshr_busy_i;
  input wire rd_fail_i;
  input wire wr_fail_i;

  // Hart counter events
  input wire [NUM_HARTS-1:0] ra_active_i;
  input wire [NUM_HARTS*BIU_INSTRET_W-1:0] evt_instret_i;
  input wire [NUM_HARTS-1:0] evt_ra_entered_i;
  input wire [NUM_HARTS-1:0] evt_ra_flt_short_i;
  input wire [NUM_HARTS-1:0] evt_ra_flt_overlap_i;
  input wire [NUM_HARTS-1:0] evt_ra_flt_useless_i;
  input wire [NUM_HARTS*BIU_PF_CNT_W-1:0] evt_pf_issued_i;
  input wire [NUM_HARTS*BIU_PF_CNT_W-1:0] evt_pf_dropped_i;

  // Hart control fields
  output wire [NUM_HARTS-1:0] ra_en_o;
  output wire [NUM_HARTS-1:0] ra_short_en_o;
  output wire [NUM_HARTS-1:0] ra_overlap_en_o;
  output wire [NUM_HARTS-1:0] ra_useless_en_o;
  output wire [NUM_HARTS*RAW-1:0] ra_threshold_o;
  output wire [NUM_HARTS*RAW-1:0] ra_short_limit_o;
  output wire [NUM_HARTS*APB_CAP_A_ROB_W-1:0] cap_rob_o;
  output wire [NUM_HARTS*APB_CAP_A_LQ_W-1:0] cap_lq_o;
  output wire [NUM_HARTS*APB_CAP_A_SQ_W-1:0] cap_sq_o;
  output wire [NUM_HARTS*APB_CAP_A_SNAP_W-1:0] cap_snap_o;
  output wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_a_o;
  output wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_b_o;
  output wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_mem_o;
  output wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_fp_o;
  output wire [NUM_HARTS*APB_CAP_C_COMMIT_W-1:0] cap_commit_o;

  localparam [APB_DATA_W-1:0] HWCFG = (NUM_HARTS == 1) ? APB_HWCFG_RST_ST1 : APB_HWCFG_RST_SMT2;
  localparam [APB_SMT_CTRL_RA_YIELD_W-1:0] YIELD_MIN = 1;
  localparam [APB_SMT_CTRL_PF_CAP_W-1:0] PF_CAP_MAX = MSHR_N;

  function [APB_ADDR_W-1:0] core_cnt_lo;
    input integer index;
    begin
      case (index)
        0: core_cnt_lo = APB_MSHR_OCC_LO_OFS;
        1: core_cnt_lo = APB_MSHR_FULL_LO_OFS;
        default: core_cnt_lo = APB_BUS_ERR_LO_OFS;
      endcase
    end
  endfunction

  function [APB_ADDR_W-1:0] core_cnt_hi;
    input integer index;
    begin
      case (index)
        0: core_cnt_hi = APB_MSHR_OCC_HI_OFS;
        1: core_cnt_hi = APB_MSHR_FULL_HI_OFS;
        default: core_cnt_hi = APB_BUS_ERR_HI_OFS;
      endcase
    end
  endfunction

  reg pready_q;
  reg pslverr_q;
  reg [APB_DATA_W-1:0] prdata_q;
  reg [APB_DATA_W-1:0] snap_q;
  reg [APB_DATA_W-1:0] stage_q;

  // Address decode
  wire [BLOCK_W-1:0] block = apb_paddr_i[APB_ADDR_W-1:OFS_W];
  wire [OFS_W-1:0] ofs = apb_paddr_i[OFS_W-1:0];
  wire core_block = (block == {BLOCK_W{1'b0}});

  wire sel_id = core_block && (apb_paddr_i == APB_ID_OFS);
  wire sel_hwcfg = core_block && (apb_paddr_i == APB_HWCFG_OFS);
  wire sel_smt = core_block && (apb_paddr_i == APB_SMT_CTRL_OFS);
  wire sel_status = core_block && (apb_paddr_i == APB_ERR_STATUS_OFS);
  wire sel_log = core_block && (apb_paddr_i == APB_ERR_LOG_OFS);
  wire sel_addr_lo = core_block && (apb_paddr_i == APB_ERR_ADDR_LO_OFS);
  wire sel_addr_hi = core_block && (apb_paddr_i == APB_ERR_ADDR_HI_OFS);
  wire sel_inj = core_block && (apb_paddr_i == APB_ERR_INJ_OFS);

  // Completing cycle of a transfer
  wire apb_done = apb_psel_i && apb_penable_i && pready_q;
  wire mapped;
  wire wr = apb_done && apb_pwrite_i && mapped;

  // SMT control, with the values the units use
  reg [APB_DATA_W-1:0] smt_q;
  reg [APB_SMT_CTRL_RA_YIELD_W-1:0] ra_yield_q;
  reg [APB_SMT_CTRL_PF_CAP_W-1:0] pf_cap_q;
  wire [APB_SMT_CTRL_RA_YIELD_W-1:0] ra_yield_w = apb_pwdata_i[APB_SMT_CTRL_RA_YIELD_LSB+:APB_SMT_CTRL_RA_YIELD_W];
  wire [APB_SMT_CTRL_PF_CAP_W-1:0] pf_cap_w = apb_pwdata_i[APB_SMT_CTRL_PF_CAP_LSB+:APB_SMT_CTRL_PF_CAP_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      smt_q      <= APB_SMT_CTRL_RST;
      ra_yield_q <= APB_SMT_CTRL_RST[APB_SMT_CTRL_RA_YIELD_LSB+:APB_SMT_CTRL_RA_YIELD_W];
      pf_cap_q   <= APB_SMT_CTRL_RST[APB_SMT_CTRL_PF_CAP_LSB+:APB_SMT_CTRL_PF_CAP_W];
    end else if (wr && sel_smt) begin
      smt_q      <= apb_pwdata_i & APB_SMT_CTRL_WMASK;
      ra_yield_q <= (ra_yield_w == {APB_SMT_CTRL_RA_YIELD_W{1'b0}}) ? YIELD_MIN : ra_yield_w;
      pf_cap_q   <= (pf_cap_w > PF_CAP_MAX) ? PF_CAP_MAX : pf_cap_w;
    end
  end

  assign smt_ra_yield_o = ra_yield_q;
  assign smt_pf_cap_o   = pf_cap_q;

  // Error registers
  wire [APB_DATA_W-1:0] status_value;
  wire [APB_DATA_W-1:0] log_value;
  wire [   PADDR_W-1:0] err_addr;
  wire [APB_DATA_W-1:0] inj_value;

  jc_biu_err #(
      .EVT_N(EVT_N)
  ) u_err (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .evt_valid_i (evt_valid_i),
      .evt_code_i  (evt_code_i),
      .evt_array_i (evt_array_i),
      .evt_hart_i  (evt_hart_i),
      .evt_addr_i  (evt_addr_i),
      .status_we_i (wr && sel_status),
      .log_we_i    (wr && sel_log),
      .inj_we_i    (wr && sel_inj),
      .wdata_i     (apb_pwdata_i),
      .inj_done_i  (inj_done_i),
      .status_o    (status_value),
      .log_o       (log_value),
      .addr_o      (err_addr),
      .inj_o       (inj_value),
      .err_irq_o   (err_irq_o),
      .inj_arm_o   (inj_arm_o),
      .inj_double_o(inj_double_o),
      .inj_target_o(inj_target_o),
      .inj_bit0_o  (inj_bit0_o),
      .inj_bit1_o  (inj_bit1_o)
  );

  // Core counters
  reg [BIU_MSHR_CNT_W-1:0] mshr_busy_q;
  reg [               1:0] bus_err_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_busy_q <= {BIU_MSHR_CNT_W{1'b0}};
      bus_err_q   <= 2'd0;
    end else begin
      mshr_busy_q <= mshr_busy_i;
      bus_err_q   <= {1'b0, rd_fail_i} + {1'b0, wr_fail_i};
    end
  end

  localparam [BIU_MSHR_CNT_W-1:0] MSHR_ALL = MSHR_N;
  wire [CORE_CNT_N*BIU_MSHR_CNT_W-1:0] core_inc = {
    {3'b000, bus_err_q}, {{(BIU_MSHR_CNT_W - 1) {1'b0}}, (mshr_busy_q == MSHR_ALL)}, mshr_busy_q
  };
  wire [CORE_CNT_N*64-1:0] core_cnt;
  reg [APB_DATA_W-1:0] core_cnt_rdata;
  reg [APB_DATA_W-1:0] core_cnt_hi_value;
  reg core_lo_hit;
  reg core_hi_hit;
  integer c;

  genvar g;
  generate
    for (g = 0; g < CORE_CNT_N; g = g + 1) begin : g_core_cnt
      jc_biu_cnt64 #(
          .INC_W(BIU_MSHR_CNT_W)
      ) u_cnt (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .inc_i       (core_inc[g*BIU_MSHR_CNT_W+:BIU_MSHR_CNT_W]),
          .load_i      (wr && (apb_paddr_i == core_cnt_lo(g))),
          .load_value_i({stage_q, apb_pwdata_i}),
          .value_o     (core_cnt[g*64+:64])
      );
    end
  endgenerate

  always @(*) begin
    core_cnt_rdata = {APB_DATA_W{1'b0}};
    core_cnt_hi_value = {APB_DATA_W{1'b0}};
    core_lo_hit = 1'b0;
    core_hi_hit = 1'b0;
    for (c = 0; c < CORE_CNT_N; c = c + 1) begin
      if (apb_paddr_i == core_cnt_lo(c)) begin
        core_lo_hit = 1'b1;
        core_cnt_rdata = core_cnt_rdata | core_cnt[c*64+:APB_DATA_W];
        core_cnt_hi_value = core_cnt_hi_value | core_cnt[c*64+APB_DATA_W+:APB_DATA_W];
      end
      if (apb_paddr_i == core_cnt_hi(c)) begin
        core_hi_hit = 1'b1;
      end
    end
  end

  // Hart blocks
  wire [NUM_HARTS-1:0] hart_block;
  wire [NUM_HARTS-1:0] hart_mapped;
  wire [NUM_HARTS-1:0] hart_lo;
  wire [NUM_HARTS-1:0] hart_hi;
  wire [NUM_HARTS*APB_DATA_W-1:0] hart_rdata;
  wire [NUM_HARTS*APB_DATA_W-1:0] hart_cnt_hi;

  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_hart
      localparam [BLOCK_W-1:0] BLOCK = g + 1;
      assign hart_block[g] = (block == BLOCK);

      jc_biu_hart #(
          .NUM_HARTS(NUM_HARTS)
      ) u_hart (
          .clk_i               (clk_i),
          .rst_ni              (rst_ni),
          .ofs_i               (ofs),
          .we_i                (wr && hart_block[g]),
          .wdata_i             (apb_pwdata_i),
          .stage_i             (stage_q),
          .mapped_o            (hart_mapped[g]),
          .cnt_lo_o            (hart_lo[g]),
          .rdata_o             (hart_rdata[g*APB_DATA_W+:APB_DATA_W]),
          .cnt_hi_o            (hart_cnt_hi[g*APB_DATA_W+:APB_DATA_W]),
          .cnt_hi_sel_o        (hart_hi[g]),
          .ra_active_i         (ra_active_i[g]),
          .evt_instret_i       (evt_instret_i[g*BIU_INSTRET_W+:BIU_INSTRET_W]),
          .evt_ra_entered_i    (evt_ra_entered_i[g]),
          .evt_ra_flt_short_i  (evt_ra_flt_short_i[g]),
          .evt_ra_flt_overlap_i(evt_ra_flt_overlap_i[g]),
          .evt_ra_flt_useless_i(evt_ra_flt_useless_i[g]),
          .evt_pf_issued_i     (evt_pf_issued_i[g*BIU_PF_CNT_W+:BIU_PF_CNT_W]),
          .evt_pf_dropped_i    (evt_pf_dropped_i[g*BIU_PF_CNT_W+:BIU_PF_CNT_W]),
          .ra_en_o             (ra_en_o[g]),
          .ra_short_en_o       (ra_short_en_o[g]),
          .ra_overlap_en_o     (ra_overlap_en_o[g]),
          .ra_useless_en_o     (ra_useless_en_o[g]),
          .ra_threshold_o      (ra_threshold_o[g*RAW+:RAW]),
          .ra_short_limit_o    (ra_short_limit_o[g*RAW+:RAW]),
          .cap_rob_o           (cap_rob_o[g*APB_CAP_A_ROB_W+:APB_CAP_A_ROB_W]),
          .cap_lq_o            (cap_lq_o[g*APB_CAP_A_LQ_W+:APB_CAP_A_LQ_W]),
          .cap_sq_o            (cap_sq_o[g*APB_CAP_A_SQ_W+:APB_CAP_A_SQ_W]),
          .cap_snap_o          (cap_snap_o[g*APB_CAP_A_SNAP_W+:APB_CAP_A_SNAP_W]),
          .cap_iq_a_o          (cap_iq_a_o[g*APB_CAP_B_IQ_W+:APB_CAP_B_IQ_W]),
          .cap_iq_b_o          (cap_iq_b_o[g*APB_CAP_B_IQ_W+:APB_CAP_B_IQ_W]),
          .cap_iq_mem_o        (cap_iq_mem_o[g*APB_CAP_B_IQ_W+:APB_CAP_B_IQ_W]),
          .cap_iq_fp_o         (cap_iq_fp_o[g*APB_CAP_B_IQ_W+:APB_CAP_B_IQ_W]),
          .cap_commit_o        (cap_commit_o[g*APB_CAP_C_COMMIT_W+:APB_CAP_C_COMMIT_W])
      );
    end
  endgenerate

  // Select the addressed register
  reg [APB_DATA_W-1:0] block_rdata;
  reg [APB_DATA_W-1:0] block_cnt_hi;
  reg block_mapped;
  reg block_lo;
  reg block_hi;
  integer h;

  always @(*) begin
    block_rdata = ({APB_DATA_W{sel_id}} & APB_ID_RST)
        | ({APB_DATA_W{sel_hwcfg}} & HWCFG)
        | ({APB_DATA_W{sel_smt}} & smt_q)
        | ({APB_DATA_W{sel_status}} & status_value)
        | ({APB_DATA_W{sel_log}} & log_value)
        | ({APB_DATA_W{sel_addr_lo}} & err_addr[APB_DATA_W-1:0])
        | ({APB_DATA_W{sel_addr_hi}} & {{(2 * APB_DATA_W - PADDR_W) {1'b0}}, err_addr[PADDR_W-1:APB_DATA_W]})
        | ({APB_DATA_W{sel_inj}} & inj_value)
        | core_cnt_rdata;
    block_cnt_hi = core_cnt_hi_value;
    block_mapped = sel_id || sel_hwcfg || sel_smt || sel_status || sel_log || sel_addr_lo
        || sel_addr_hi || sel_inj || (core_block && (core_lo_hit || core_hi_hit));
    block_lo = core_block && core_lo_hit;
    block_hi = core_block && core_hi_hit;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (hart_block[h]) begin
        block_rdata = hart_rdata[h*APB_DATA_W+:APB_DATA_W];
        block_cnt_hi = hart_cnt_hi[h*APB_DATA_W+:APB_DATA_W];
        block_mapped = hart_mapped[h];
        block_lo = hart_lo[h];
        block_hi = hart_hi[h];
      end
    end
  end

  // Every register matches its whole address, so a misaligned address matches none and an
  // unmapped read selects no value
  assign mapped = block_mapped;

  // Answer one cycle after the transfer is seen, with no further wait state
  wire start = apb_psel_i && !pready_q;
  wire read_ok = start && !apb_pwrite_i;

  // The port flops take reset at a clock edge, so that a master that stays out of reset never
  // sees PREADY, PSLVERR or PRDATA change between its edges
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= {APB_DATA_W{1'b0}};
    end else begin
      pready_q  <= start;
      pslverr_q <= start && !mapped;
      prdata_q  <= read_ok ? (block_hi ? snap_q : block_rdata) : {APB_DATA_W{1'b0}};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= {APB_DATA_W{1'b0}};
    end else if (read_ok && block_lo) begin
      snap_q <= block_cnt_hi;
    end
  end

  // Staging register of counter high words
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {APB_DATA_W{1'b0}};
    end else if (wr && block_hi) begin
      stage_q <= apb_pwdata_i;
    end else if (wr && block_lo) begin
      stage_q <= {APB_DATA_W{1'b0}};
    end
  end

  assign apb_prdata_o  = prdata_q;
  assign apb_pready_o  = pready_q;
  assign apb_pslverr_o = pslverr_q;

endmodule
