// Row lists and free rows

module jc_rob_rows #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    offer_valid_o,
    offer_row_o,
    alloc_i,
    alloc_hart_i,
    alloc_row_i,
    alloc_ok_o,
    free_head_i,
    trunc_i,
    trunc_hart_i,
    trunc_row_i,
    flush_i,
    row_valid_o,
    row_hart_o,
    row_seq_o,
    row_kill_o,
    head_row_o,
    head_seq_o,
    nonempty_o,
    used_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Free row offered to rename
  output wire offer_valid_o;
  output wire [ROB_ROW_W-1:0] offer_row_o;

  // Allocation, commit, truncation and flush
  input wire alloc_i;
  input wire [HART_W-1:0] alloc_hart_i;
  input wire [ROB_ROW_W-1:0] alloc_row_i;
  output wire alloc_ok_o;
  input wire [NUM_HARTS-1:0] free_head_i;
  input wire trunc_i;
  input wire [HART_W-1:0] trunc_hart_i;
  input wire [ROB_ROW_W-1:0] trunc_row_i;
  input wire [NUM_HARTS-1:0] flush_i;

  // Row state
  output wire [ROB_ROWS-1:0] row_valid_o;
  output wire [ROB_ROWS*HART_W-1:0] row_hart_o;
  output wire [ROB_ROWS*ROB_SEQ_W-1:0] row_seq_o;
  output wire [ROB_ROWS-1:0] row_kill_o;
  output wire [NUM_HARTS*ROB_ROW_W-1:0] head_row_o;
  output wire [NUM_HARTS*ROB_SEQ_W-1:0] head_seq_o;
  output wire [NUM_HARTS-1:0] nonempty_o;
  output wire [NUM_HARTS*ROB_CNT_W-1:0] used_o;

  reg [ROB_ROWS-1:0] row_valid_q;
  reg [ROB_ROWS*HART_W-1:0] row_hart_q;
  reg [ROB_ROWS*ROB_SEQ_W-1:0] row_seq_q;
  reg [ROB_ROWS*ROB_ROW_W-1:0] row_link_q;
  reg [NUM_HARTS*ROB_ROW_W-1:0] head_row_q;
  reg [NUM_HARTS*ROB_ROW_W-1:0] tail_row_q;
  reg [NUM_HARTS*ROB_SEQ_W-1:0] head_seq_q;
  reg [NUM_HARTS*ROB_SEQ_W-1:0] next_seq_q;

  // Lowest free row
  reg [ROB_ROW_W-1:0] offer_row;
  integer r;
  always @* begin
    offer_row = {ROB_ROW_W{1'b0}};
    for (r = ROB_ROWS - 1; r >= 0; r = r - 1) begin
      if (!row_valid_q[r]) begin
        offer_row = r[ROB_ROW_W-1:0];
      end
    end
  end

  assign offer_valid_o = !(&row_valid_q);
  assign offer_row_o   = offer_row;

  // Drop an allocation of a hart that is flushed or truncated in the same cycle
  reg alloc_drop;
  integer h;
  always @* begin
    alloc_drop = trunc_i && (trunc_hart_i == alloc_hart_i);
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (flush_i[h] && (alloc_hart_i == h[HART_W-1:0])) begin
        alloc_drop = 1'b1;
      end
    end
  end

  wire alloc_ok = alloc_i && !alloc_drop && !row_valid_q[alloc_row_i];

  // Rows younger than the truncation row
  wire [ROB_SEQ_W-1:0] trunc_seq = row_seq_q[trunc_row_i*ROB_SEQ_W+:ROB_SEQ_W];
  reg [ROB_SEQ_W-1:0] trunc_base;
  reg [ROB_ROWS-1:0] trunc_kill;
  reg [ROB_ROWS-1:0] flush_kill;
  reg [ROB_ROWS-1:0] head_free;
  reg [ROB_SEQ_W-1:0] row_age;
  reg [ROB_SEQ_W-1:0] trunc_age;
  always @* begin
    trunc_base = {ROB_SEQ_W{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (trunc_hart_i == h[HART_W-1:0]) begin
        trunc_base = head_seq_q[h*ROB_SEQ_W+:ROB_SEQ_W];
      end
    end
    trunc_age = trunc_seq - trunc_base;
    for (r = 0; r < ROB_ROWS; r = r + 1) begin
      row_age = row_seq_q[r*ROB_SEQ_W+:ROB_SEQ_W] - trunc_base;
      trunc_kill[r] = trunc_i && row_valid_q[r] &&
          (row_hart_q[r*HART_W+:HART_W] == trunc_hart_i) && (row_age > trunc_age);
      flush_kill[r] = 1'b0;
      head_free[r] = 1'b0;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (flush_i[h] && (row_hart_q[r*HART_W+:HART_W] == h[HART_W-1:0])) begin
          flush_kill[r] = row_valid_q[r];
        end
        if (free_head_i[h] && (head_row_q[h*ROB_ROW_W+:ROB_ROW_W] == r[ROB_ROW_W-1:0])) begin
          head_free[r] = 1'b1;
        end
      end
    end
  end

  // Rows in use by each hart
  reg [NUM_HARTS*ROB_CNT_W-1:0] used;
  reg [NUM_HARTS-1:0] nonempty;
  reg [ROB_SEQ_W-1:0] held;
  integer u;
  always @* begin
    for (u = 0; u < NUM_HARTS; u = u + 1) begin
      held = next_seq_q[u*ROB_SEQ_W+:ROB_SEQ_W] - head_seq_q[u*ROB_SEQ_W+:ROB_SEQ_W];
      used[u*ROB_CNT_W+:ROB_CNT_W] = held;
      nonempty[u] = (held != {ROB_SEQ_W{1'b0}});
    end
  end

  // Row ownership
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= {ROB_ROWS{1'b0}};
    end else begin
      for (r = 0; r < ROB_ROWS; r = r + 1) begin
        if (alloc_ok && (alloc_row_i == r[ROB_ROW_W-1:0])) begin
          row_valid_q[r] <= 1'b1;
        end else if (trunc_kill[r] || flush_kill[r] || head_free[r]) begin
          row_valid_q[r] <= 1'b0;
        end
      end
    end
  end

  // Hart, sequence number and link of each row
  always @(posedge clk_i) begin
    if (alloc_ok) begin
      row_hart_q[alloc_row_i*HART_W+:HART_W] <= alloc_hart_i;
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (alloc_hart_i == h[HART_W-1:0]) begin
          row_seq_q[alloc_row_i*ROB_SEQ_W+:ROB_SEQ_W] <= next_seq_q[h*ROB_SEQ_W+:ROB_SEQ_W];
          if (nonempty[h]) begin
            row_link_q[tail_row_q[h*ROB_ROW_W+:ROB_ROW_W]*ROB_ROW_W+:ROB_ROW_W] <= alloc_row_i;
          end
        end
      end
    end
  end

  // Head and tail of each hart
  reg [NUM_HARTS*ROB_ROW_W-1:0] head_row_d;
  reg [NUM_HARTS*ROB_ROW_W-1:0] tail_row_d;
  reg [NUM_HARTS*ROB_SEQ_W-1:0] head_seq_d;
  reg [NUM_HARTS*ROB_SEQ_W-1:0] next_seq_d;
  reg [ROB_SEQ_W-1:0] count;
  reg alloc_here;
  reg trunc_here;
  reg empty_first;
  always @* begin
    head_row_d = head_row_q;
    tail_row_d = tail_row_q;
    head_seq_d = head_seq_q;
    next_seq_d = next_seq_q;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      count = used[h*ROB_CNT_W+:ROB_CNT_W];
      alloc_here = alloc_ok && (alloc_hart_i == h[HART_W-1:0]);
      trunc_here = trunc_i && (trunc_hart_i == h[HART_W-1:0]);

      // Empty before the allocation of this cycle
      empty_first = (count == {ROB_SEQ_W{1'b0}}) ||
          (free_head_i[h] && (count == {{(ROB_SEQ_W - 1) {1'b0}}, 1'b1}));

      if (flush_i[h]) begin
        head_seq_d[h*ROB_SEQ_W+:ROB_SEQ_W] = next_seq_q[h*ROB_SEQ_W+:ROB_SEQ_W];
      end else begin
        head_seq_d[h*ROB_SEQ_W+:ROB_SEQ_W] = head_seq_q[h*ROB_SEQ_W+:ROB_SEQ_W] +
            {{(ROB_SEQ_W - 1) {1'b0}}, free_head_i[h]};
        if (trunc_here) begin
          next_seq_d[h*ROB_SEQ_W+:ROB_SEQ_W] = trunc_seq + 1'b1;
          tail_row_d[h*ROB_ROW_W+:ROB_ROW_W] = trunc_row_i;
        end else if (alloc_here) begin
          next_seq_d[h*ROB_SEQ_W+:ROB_SEQ_W] = next_seq_q[h*ROB_SEQ_W+:ROB_SEQ_W] + 1'b1;
          tail_row_d[h*ROB_ROW_W+:ROB_ROW_W] = alloc_row_i;
        end
        if (empty_first && alloc_here) begin
          head_row_d[h*ROB_ROW_W+:ROB_ROW_W] = alloc_row_i;
        end else if (free_head_i[h]) begin
          head_row_d[h*ROB_ROW_W+:ROB_ROW_W] =
              row_link_q[head_row_q[h*ROB_ROW_W+:ROB_ROW_W]*ROB_ROW_W+:ROB_ROW_W];
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_row_q <= {NUM_HARTS * ROB_ROW_W{1'b0}};
      tail_row_q <= {NUM_HARTS * ROB_ROW_W{1'b0}};
      head_seq_q <= {NUM_HARTS * ROB_SEQ_W{1'b0}};
      next_seq_q <= {NUM_HARTS * ROB_SEQ_W{1'b0}};
    end else begin
      head_row_q <= head_row_d;
      tail_row_q <= tail_row_d;
      head_seq_q <= head_seq_d;
      next_seq_q <= next_seq_d;
    end
  end

  // Rows in use by each hart

  assign alloc_ok_o  = alloc_ok;
  assign row_valid_o = row_valid_q;
  assign row_hart_o  = row_hart_q;
  assign row_seq_o   = row_seq_q;
  assign row_kill_o  = trunc_kill | flush_kill;
  assign head_row_o  = head_row_q;
  assign head_seq_o  = head_seq_q;
  assign nonempty_o  = nonempty;
  assign used_o      = used;

endmodule
