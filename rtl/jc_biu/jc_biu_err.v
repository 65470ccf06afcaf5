// Error status, log and injection registers

module jc_biu_err #(
    parameter EVT_N = 6
) (
    clk_i,
    rst_ni,
    evt_valid_i,
    evt_code_i,
    evt_array_i,
    evt_hart_i,
    evt_addr_i,
    status_we_i,
    log_we_i,
    inj_we_i,
    wdata_i,
    inj_done_i,
    status_o,
    log_o,
    addr_o,
    inj_o,
    err_irq_o,
    inj_arm_o,
    inj_double_o,
    inj_target_o,
    inj_bit0_o,
    inj_bit1_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"

  input wire clk_i;
  input wire rst_ni;

  // Error events
  input wire [EVT_N-1:0] evt_valid_i;
  input wire [EVT_N*APB_ERR_EVT_W-1:0] evt_code_i;
  input wire [EVT_N*APB_ARRAY_W-1:0] evt_array_i;
  input wire [EVT_N*HART_W-1:0] evt_hart_i;
  input wire [EVT_N*PADDR_W-1:0] evt_addr_i;

  // Register writes
  input wire status_we_i;
  input wire log_we_i;
  input wire inj_we_i;
  input wire [APB_DATA_W-1:0] wdata_i;
  input wire inj_done_i;

  // Register values
  output wire [APB_DATA_W-1:0] status_o;
  output wire [APB_DATA_W-1:0] log_o;
  output wire [PADDR_W-1:0] addr_o;
  output wire [APB_DATA_W-1:0] inj_o;
  output wire err_irq_o;

  // Injection fields
  output wire inj_arm_o;
  output wire inj_double_o;
  output wire [APB_ARRAY_W-1:0] inj_target_o;
  output wire [APB_ERR_INJ_POS_W-1:0] inj_bit0_o;
  output wire [APB_ERR_INJ_POS_W-1:0] inj_bit1_o;

  localparam [APB_ERR_EVT_W-1:0] EVT_LAST = APB_ERR_EVT_BUS_PF;
  localparam [APB_DATA_W-1:0] APB_ONE = 1;

  reg     [       APB_DATA_W-1:0] status_q;
  reg                             irq_q;
  reg                             log_valid_q;
  reg                             log_overflow_q;
  reg     [    APB_ERR_EVT_W-1:0] log_event_q;
  reg     [      APB_ARRAY_W-1:0] log_array_q;
  reg     [           HART_W-1:0] log_hart_q;
  reg     [          PADDR_W-1:0] log_addr_q;
  reg                             inj_arm_q;
  reg                             inj_double_q;
  reg     [      APB_ARRAY_W-1:0] inj_target_q;
  reg     [APB_ERR_INJ_POS_W-1:0] inj_bit0_q;
  reg     [APB_ERR_INJ_POS_W-1:0] inj_bit1_q;

  // Events with a defined code, their status bits, and the first of them
  reg     [            EVT_N-1:0] evt_ok;
  reg     [       APB_DATA_W-1:0] evt_bits;
  reg     [    APB_ERR_EVT_W-1:0] first_code;
  reg     [      APB_ARRAY_W-1:0] first_array;
  reg     [           HART_W-1:0] first_hart;
  reg     [          PADDR_W-1:0] first_addr;
  integer                         e;

  always @(*) begin
    evt_bits = {APB_DATA_W{1'b0}};
    first_code = APB_ERR_EVT_NONE;
    first_array = {APB_ARRAY_W{1'b0}};
    first_hart = {HART_W{1'b0}};
    first_addr = {PADDR_W{1'b0}};
    for (e = 0; e < EVT_N; e = e + 1) begin
      evt_ok[e] = evt_valid_i[e] && (evt_code_i[e*APB_ERR_EVT_W+:APB_ERR_EVT_W] != APB_ERR_EVT_NONE)
          && (evt_code_i[e*APB_ERR_EVT_W+:APB_ERR_EVT_W] <= EVT_LAST);
      if (evt_ok[e]) begin
        evt_bits = evt_bits | (APB_ONE << evt_code_i[e*APB_ERR_EVT_W+:APB_ERR_EVT_W]);
      end
    end
    for (e = EVT_N - 1; e >= 0; e = e - 1) begin
      if (evt_ok[e]) begin
        first_code  = evt_code_i[e*APB_ERR_EVT_W+:APB_ERR_EVT_W];
        first_array = evt_array_i[e*APB_ARRAY_W+:APB_ARRAY_W];
        first_hart  = evt_hart_i[e*HART_W+:HART_W];
        first_addr  = evt_addr_i[e*PADDR_W+:PADDR_W];
      end
    end
  end

  wire any_evt = |evt_ok;
  wire many_evt = |(evt_ok & (evt_ok - 1'b1));

  // An event at the clearing edge keeps its bit
  wire [APB_DATA_W-1:0] status_clear = status_we_i ? (wdata_i & APB_ERR_STATUS_WMASK) : {APB_DATA_W{1'b0}};
  wire [APB_DATA_W-1:0] status_d = ((status_q & ~status_clear) | evt_bits) & APB_ERR_STATUS_WMASK;

  wire clear_valid = log_we_i && wdata_i[APB_ERR_LOG_VALID_BIT];
  wire clear_overflow = log_we_i && wdata_i[APB_ERR_LOG_OVERFLOW_BIT];
  wire capture = any_evt && (!log_valid_q || clear_valid);
  wire lost = (any_evt && !capture) || (capture && many_evt);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q       <= APB_ERR_STATUS_RST;
      log_valid_q    <= 1'b0;
      log_overflow_q <= 1'b0;
      log_event_q    <= APB_ERR_EVT_NONE;
      log_array_q    <= {APB_ARRAY_W{1'b0}};
      log_hart_q     <= {HART_W{1'b0}};
      log_addr_q     <= {PADDR_W{1'b0}};
    end else begin
      status_q       <= status_d;
      log_valid_q    <= capture || (log_valid_q && !clear_valid);
      log_overflow_q <= lost || (log_overflow_q && !clear_overflow);
      if (capture) begin
        log_event_q <= first_code;
        log_array_q <= first_array;
        log_hart_q  <= first_hart;
        log_addr_q  <= first_addr;
      end
    end
  end

  // The interrupt flop takes reset at a clock edge, as the APB port flops do
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_d & APB_ERR_STATUS_IRQ_MASK);
    end
  end

  // Injection: a write replaces the armed one, and target 7 arms nothing
  wire [APB_ARRAY_W-1:0] inj_target_w = wdata_i[APB_ERR_INJ_TARGET_LSB+:APB_ARRAY_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_arm_q    <= 1'b0;
      inj_double_q <= 1'b0;
      inj_target_q <= {APB_ARRAY_W{1'b0}};
      inj_bit0_q   <= {APB_ERR_INJ_POS_W{1'b0}};
      inj_bit1_q   <= {APB_ERR_INJ_POS_W{1'b0}};
    end else if (inj_we_i) begin
      inj_arm_q    <= wdata_i[APB_ERR_INJ_ARM_BIT] && (inj_target_w != APB_ARRAY_NONE);
      inj_double_q <= wdata_i[APB_ERR_INJ_DOUBLE_BIT];
      inj_target_q <= inj_target_w;
      inj_bit0_q   <= wdata_i[APB_ERR_INJ_BIT0_LSB+:APB_ERR_INJ_POS_W];
      inj_bit1_q   <= wdata_i[APB_ERR_INJ_BIT1_LSB+:APB_ERR_INJ_POS_W];
    end else if (inj_done_i) begin
      inj_arm_q <= 1'b0;
    end
  end

  assign status_o = status_q;
  assign log_o = {
    {(APB_DATA_W - APB_ERR_LOG_HART_BIT - 1) {1'b0}},
    log_hart_q,
    1'b0,
    log_array_q,
    log_event_q,
    2'b00,
    log_overflow_q,
    log_valid_q
  };
  assign addr_o = log_addr_q;
  assign inj_o = {
    {(APB_DATA_W - APB_ERR_INJ_BIT1_LSB - APB_ERR_INJ_POS_W) {1'b0}},
    inj_bit1_q,
    inj_bit0_q,
    1'b0,
    inj_target_q,
    2'b00,
    inj_double_q,
    inj_arm_q
  };
  assign err_irq_o = irq_q;
  assign inj_arm_o = inj_arm_q;
  assign inj_double_o = inj_double_q;
  assign inj_target_o = inj_target_q;
  assign inj_bit0_o = inj_bit0_q;
  assign inj_bit1_o = inj_bit1_q;

endmodule
