// Free-register pool

module jc_ren_pool #(
    parameter PREG_N = 192,
    parameter PREG_W = 8,
    parameter POOL_N = 16,
    parameter BANKS  = 4,
    parameter LANES  = 4
) (
    input  wire                        clk_i,
    input  wire                        rst_ni,
    input  wire [          PREG_N-1:0] free_i,
    output wire [          PREG_N-1:0] pick_o,
    input  wire [ $clog2(LANES+1)-1:0] pop_i,
    output wire [    LANES*PREG_W-1:0] head_o,
    output wire [$clog2(POOL_N+1)-1:0] count_o
);

  localparam PTR_W = $clog2(POOL_N);
  localparam CNT_W = $clog2(POOL_N + 1);
  localparam POP_W = $clog2(LANES + 1);
  localparam BANK_N = PREG_N / BANKS;
  localparam [CNT_W-1:0] REFILL_MAX = POOL_N - BANKS;

  reg  [POOL_N*PREG_W-1:0] ent_q;
  reg  [        PTR_W-1:0] head_q;
  reg  [        CNT_W-1:0] count_q;

  wire                     refill = (count_q <= REFILL_MAX);

  // Isolate the lowest free register of each bank
  reg  [        BANKS-1:0] bank_hit;
  reg  [ BANKS*PREG_W-1:0] bank_preg;
  reg  [       PREG_N-1:0] pick;
  reg  [       BANK_N-1:0] bank_free;
  reg  [       BANK_N-1:0] bank_low;
  reg  [       PREG_W-1:0] bank_index;
  localparam [PREG_W-1:0] BANK_STEP = BANKS;

  reg     [PREG_W-1:0] reg_index;
  integer              b;
  integer              i;
  always @* begin
    bank_hit  = {BANKS{1'b0}};
    bank_preg = {BANKS * PREG_W{1'b0}};
    pick      = {PREG_N{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      for (i = 0; i < BANK_N; i = i + 1) begin
        bank_free[i] = free_i[i*BANKS+b];
      end
      bank_low   = bank_free & (~bank_free + 1'b1);
      bank_index = {PREG_W{1'b0}};
      reg_index  = b[PREG_W-1:0];
      for (i = 0; i < BANK_N; i = i + 1) begin
        if (bank_low[i]) begin
          bank_index = bank_index | reg_index;
        end
        reg_index = reg_index + BANK_STEP;
        if (refill) begin
          pick[i*BANKS+b] = bank_low[i];
        end
      end
      bank_hit[b] = refill && (bank_free != {BANK_N{1'b0}});
      bank_preg[b*PREG_W+:PREG_W] = bank_index;
    end
  end

  // Compact the bank picks behind the tail
  reg [BANKS*PTR_W-1:0] push_slot;
  reg [      CNT_W-1:0] push_n;
  reg [      PTR_W-1:0] tail;
  always @* begin
    tail   = head_q + count_q[PTR_W-1:0];
    push_n = {CNT_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      push_slot[b*PTR_W+:PTR_W] = tail + push_n[PTR_W-1:0];
      push_n = push_n + {{(CNT_W - 1) {1'b0}}, bank_hit[b]};
    end
  end

  // Store picked registers
  always @(posedge clk_i) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      if (bank_hit[b]) begin
        ent_q[push_slot[b*PTR_W+:PTR_W]*PREG_W+:PREG_W] <= bank_preg[b*PREG_W+:PREG_W];
      end
    end
  end

  // Advance head and count
  wire [CNT_W-1:0] pop_n = {{(CNT_W - POP_W) {1'b0}}, pop_i};
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= {PTR_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      head_q  <= head_q + pop_n[PTR_W-1:0];
      count_q <= count_q - pop_n + push_n;
    end
  end

  // Read the oldest entries
  reg     [LANES*PREG_W-1:0] head;
  reg     [       PTR_W-1:0] slot;
  integer                    k;
  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      slot = head_q + k[PTR_W-1:0];
      head[k*PREG_W+:PREG_W] = ent_q[slot*PREG_W+:PREG_W];
    end
  end

  assign pick_o  = pick;
  assign head_o  = head;
  assign count_o = count_q;

endmodule
