// Return stack of one hart

module jc_bp_ras (
    clk_i,
    rst_ni,
    top_o,
    ptr_o,
    f3_push_i,
    f3_pop_i,
    f3_value_i,
    rep_en_i,
    rep_ptr_i,
    rep_top_i,
    rep_push_i,
    rep_pop_i,
    rep_value_i,
    flush_i,
    cm_push_i,
    cm_pop_i,
    cm_value_i,
    ckpt_i,
    restore_i
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  input wire clk_i;
  input wire rst_ni;
  output wire [PC_W-1:0] top_o;
  output wire [BP_RAS_PTR_W-1:0] ptr_o;

  // Block delivered in F3
  input wire f3_push_i;
  input wire f3_pop_i;
  input wire [PC_W-1:0] f3_value_i;

  // Mispredict repair
  input wire rep_en_i;
  input wire [BP_RAS_PTR_W-1:0] rep_ptr_i;
  input wire [PC_W-1:0] rep_top_i;
  input wire rep_push_i;
  input wire rep_pop_i;
  input wire [PC_W-1:0] rep_value_i;

  // Hart flush, commit and runahead
  input wire flush_i;
  input wire cm_push_i;
  input wire cm_pop_i;
  input wire [PC_W-1:0] cm_value_i;
  input wire ckpt_i;
  input wire restore_i;

  reg [PC_W-1:0] ra_spec_q[0:BP_RAS_N-1];
  reg [PC_W-1:0] ra_comm_q[0:BP_RAS_N-1];
  reg [PC_W-1:0] ra_ckpt_q[0:BP_RAS_N-1];
  reg [BP_RAS_PTR_W-1:0] ra_spec_ptr_q;
  reg [BP_RAS_PTR_W-1:0] ra_comm_ptr_q;
  reg [BP_RAS_PTR_W-1:0] ra_ckpt_ptr_q;

  // Committed stack after this cycle's commit
  wire [BP_RAS_PTR_W-1:0] ra_comm_up = ra_comm_ptr_q + 1'b1;
  wire [BP_RAS_PTR_W-1:0] ra_comm_ptr_next = cm_push_i ? ra_comm_up :
      (cm_pop_i ? ra_comm_ptr_q - 1'b1 : ra_comm_ptr_q);
  reg [PC_W-1:0] ra_comm_next[0:BP_RAS_N-1];
  integer next_index;

  always @(*) begin
    for (next_index = 0; next_index < BP_RAS_N; next_index = next_index + 1) begin
      if (cm_push_i && (ra_comm_up == next_index[BP_RAS_PTR_W-1:0])) begin
        ra_comm_next[next_index] = cm_value_i;
      end else begin
        ra_comm_next[next_index] = ra_comm_q[next_index];
      end
    end
  end

  // Speculative pointer moves
  wire [BP_RAS_PTR_W-1:0] ra_spec_up = ra_spec_ptr_q + 1'b1;
  wire [BP_RAS_PTR_W-1:0] ra_rep_up = rep_ptr_i + 1'b1;
  wire [BP_RAS_PTR_W-1:0] ra_rep_ptr = rep_push_i ? ra_rep_up : (rep_pop_i ? rep_ptr_i - 1'b1 : rep_ptr_i);
  wire [BP_RAS_PTR_W-1:0] ra_f3_ptr = f3_push_i ? ra_spec_up :
      (f3_pop_i ? ra_spec_ptr_q - 1'b1 : ra_spec_ptr_q);

  integer entry_index;

  // Restore, flush, repair, then delivery
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ra_spec_ptr_q <= {BP_RAS_PTR_W{1'b0}};
      ra_comm_ptr_q <= {BP_RAS_PTR_W{1'b0}};
      ra_ckpt_ptr_q <= {BP_RAS_PTR_W{1'b0}};
      for (entry_index = 0; entry_index < BP_RAS_N; entry_index = entry_index + 1) begin
        ra_spec_q[entry_index] <= {PC_W{1'b0}};
        ra_comm_q[entry_index] <= {PC_W{1'b0}};
        ra_ckpt_q[entry_index] <= {PC_W{1'b0}};
      end
    end else begin
      if (restore_i) begin
        ra_spec_ptr_q <= ra_ckpt_ptr_q;
        for (entry_index = 0; entry_index < BP_RAS_N; entry_index = entry_index + 1) begin
          ra_spec_q[entry_index] <= ra_ckpt_q[entry_index];
        end
      end else if (flush_i) begin
        ra_spec_ptr_q <= ra_comm_ptr_next;
        for (entry_index = 0; entry_index < BP_RAS_N; entry_index = entry_index + 1) begin
          ra_spec_q[entry_index] <= ra_comm_next[entry_index];
        end
      end else if (rep_en_i) begin
        ra_spec_ptr_q <= ra_rep_ptr;
        ra_spec_q[rep_ptr_i] <= rep_top_i;
        if (rep_push_i) begin
          ra_spec_q[ra_rep_up] <= rep_value_i;
        end
      end else begin
        ra_spec_ptr_q <= ra_f3_ptr;
        if (f3_push_i) begin
          ra_spec_q[ra_spec_up] <= f3_value_i;
        end
      end

      if (restore_i) begin
        ra_comm_ptr_q <= ra_ckpt_ptr_q;
        for (entry_index = 0; entry_index < BP_RAS_N; entry_index = entry_index + 1) begin
          ra_comm_q[entry_index] <= ra_ckpt_q[entry_index];
        end
      end else begin
        ra_comm_ptr_q <= ra_comm_ptr_next;
        for (entry_index = 0; entry_index < BP_RAS_N; entry_index = entry_index + 1) begin
          ra_comm_q[entry_index] <= ra_comm_next[entry_index];
        end
      end

      if (ckpt_i) begin
        ra_ckpt_ptr_q <= ra_comm_ptr_next;
        for (entry_index = 0; entry_index < BP_RAS_N; entry_index = entry_index + 1) begin
          ra_ckpt_q[entry_index] <= ra_comm_next[entry_index];
        end
      end
    end
  end

  assign top_o = ra_spec_q[ra_spec_ptr_q];
  assign ptr_o = ra_spec_ptr_q;

endmodule
