// Back-invalidate slots and responses

module jc_biu_bi (
    clk_i,
    rst_ni,
    bi_req_valid_i,
    bi_req_addr_i,
    bi_req_ready_o,
    bi_rsp_valid_o,
    bi_rsp_addr_o,
    bi_rsp_ready_i,
    ar_valid_i,
    ar_line_i,
    ar_ready_i,
    src_fly_i,
    src_line_i,
    src_done_i,
    wb_busy_i,
    wb_line_i,
    wb_new_valid_i,
    wb_new_idx_i,
    wb_new_line_i,
    wb_clear_i,
    bi_inv_valid_o,
    bi_inv_slot_o,
    bi_inv_line_o,
    bi_inv_fly_o,
    cap_owed_i,
    bi_dc_done_valid_i,
    bi_dc_done_slot_i,
    bi_fe_done_valid_i,
    bi_fe_done_slot_i,
    bi_busy_o,
    bi_line_o
);

  `include "jc_params.vh"
  `include "jc_biu_defs.vh"

  localparam BI_TRACK_N = BIU_BI_SLOTS + 1;

  input wire clk_i;
  input wire rst_ni;

  // Back-invalidate port
  input wire bi_req_valid_i;
  input wire [LINE_ADDR_W-1:0] bi_req_addr_i;
  output wire bi_req_ready_o;
  output wire bi_rsp_valid_o;
  output wire [LINE_ADDR_W-1:0] bi_rsp_addr_o;
  input wire bi_rsp_ready_i;

  // Read presented on AR
  input wire ar_valid_i;
  input wire [LINE_ADDR_W-1:0] ar_line_i;
  input wire ar_ready_i;

  // Reads in flight
  input wire [BIU_SRC_N-1:0] src_fly_i;
  input wire [BIU_SRC_N*LINE_ADDR_W-1:0] src_line_i;
  input wire [BIU_SRC_N-1:0] src_done_i;

  // Write-backs waiting for B
  input wire [WBB_N-1:0] wb_busy_i;
  input wire [WBB_N*LINE_ADDR_W-1:0] wb_line_i;
  input wire wb_new_valid_i;
  input wire [WBB_IDX_W-1:0] wb_new_idx_i;
  input wire [LINE_ADDR_W-1:0] wb_new_line_i;
  input wire [WBB_N-1:0] wb_clear_i;

  // Requests to the L1s and their completions
  output wire bi_inv_valid_o;
  output wire [BIU_BI_SLOT_W-1:0] bi_inv_slot_o;
  output wire [LINE_ADDR_W-1:0] bi_inv_line_o;
  output wire [MSHR_N-1:0] bi_inv_fly_o;
  input wire cap_owed_i;
  input wire bi_dc_done_valid_i;
  input wire [BIU_BI_SLOT_W-1:0] bi_dc_done_slot_i;
  input wire bi_fe_done_valid_i;
  input wire [BIU_BI_SLOT_W-1:0] bi_fe_done_slot_i;

  // Lines that hold reads back
  output wire [BI_TRACK_N-1:0] bi_busy_o;
  output wire [BI_TRACK_N*LINE_ADDR_W-1:0] bi_line_o;

  reg                                    cap_valid_q;
  reg     [             LINE_ADDR_W-1:0] cap_line_q;
  reg                                    ready_q;

  reg     [            BIU_BI_SLOTS-1:0] slot_valid_q;
  reg     [BIU_BI_SLOTS*LINE_ADDR_W-1:0] slot_line_q;
  reg     [            BIU_BI_SLOTS-1:0] dc_done_q;
  reg     [            BIU_BI_SLOTS-1:0] fe_done_q;
  reg     [            BIU_BI_SLOTS-1:0] sent_q;
  reg     [  BIU_BI_SLOTS*BIU_SRC_N-1:0] read_wait_q;
  reg     [      BIU_BI_SLOTS*WBB_N-1:0] wb_wait_q;

  reg                                    rsp_valid_q;
  reg     [           BIU_BI_SLOT_W-1:0] rsp_slot_q;
  reg     [             LINE_ADDR_W-1:0] rsp_line_q;

  reg                                    inv_valid_q;
  reg     [           BIU_BI_SLOT_W-1:0] inv_slot_q;
  reg     [             LINE_ADDR_W-1:0] inv_line_q;
  reg     [                  MSHR_N-1:0] inv_fly_q;

  wire                                   accept = bi_req_valid_i && ready_q;

  // Lowest free slot
  reg     [           BIU_BI_SLOT_W-1:0] free_slot;
  reg                                    free_found;
  integer                                k;

  always @(*) begin
    free_slot  = {BIU_BI_SLOT_W{1'b0}};
    free_found = 1'b0;
    for (k = BIU_BI_SLOTS - 1; k >= 0; k = k - 1) begin
      if (!slot_valid_q[k]) begin
        free_slot  = k[BIU_BI_SLOT_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  // Take the request only while AR holds no unaccepted read of its line
  wire ar_same_line = ar_valid_i && !ar_ready_i && (ar_line_i == cap_line_q);
  wire ready_d = cap_valid_q && !accept && free_found && !ar_same_line;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
      cap_line_q  <= {LINE_ADDR_W{1'b0}};
      ready_q     <= 1'b0;
    end else begin
      ready_q <= ready_d;
      if (accept) begin
        cap_valid_q <= 1'b0;
      end else if (!cap_valid_q && bi_req_valid_i && !cap_owed_i) begin
        cap_valid_q <= 1'b1;
        cap_line_q  <= bi_req_addr_i;
      end
    end
  end

  // Line reads already issued for the captured line
  reg [BIU_SRC_N-1:0] read_match;
  integer s;

  always @(*) begin
    read_match = {BIU_SRC_N{1'b0}};
    for (s = 0; s < BIU_LINE_SRC_N; s = s + 1) begin
      read_match[s] = src_fly_i[s] && !src_done_i[s]
          && (src_line_i[s*LINE_ADDR_W+:LINE_ADDR_W] == cap_line_q);
    end
  end

  // Write-backs of a line after this edge
  wire [WBB_N-1:0] wb_new_vec = wb_new_valid_i ? ({{(WBB_N - 1) {1'b0}}, 1'b1} << wb_new_idx_i)
                                               : {WBB_N{1'b0}};
  wire [WBB_N-1:0] wb_busy_d = (wb_busy_i | wb_new_vec) & ~wb_clear_i;
  wire [LINE_ADDR_W-1:0] done_line = slot_line_q[bi_dc_done_slot_i*LINE_ADDR_W+:LINE_ADDR_W];
  reg [WBB_N-1:0] wb_match;
  integer w;

  always @(*) begin
    for (w = 0; w < WBB_N; w = w + 1) begin
      wb_match[w] = wb_busy_d[w] && (wb_new_vec[w] ? (wb_new_line_i == done_line)
          : (wb_line_i[w*LINE_ADDR_W+:LINE_ADDR_W] == done_line));
    end
  end

  // Slots that may respond
  reg [BIU_BI_SLOTS-1:0] ready_slots;
  reg [BIU_BI_SLOT_W-1:0] rsp_pick;
  integer r;

  always @(*) begin
    rsp_pick = {BIU_BI_SLOT_W{1'b0}};
    for (r = 0; r < BIU_BI_SLOTS; r = r + 1) begin
      ready_slots[r] = slot_valid_q[r] && dc_done_q[r] && fe_done_q[r] && !sent_q[r]
          && (read_wait_q[r*BIU_SRC_N+:BIU_SRC_N] == {BIU_SRC_N{1'b0}})
          && (wb_wait_q[r*WBB_N+:WBB_N] == {WBB_N{1'b0}});
    end
    for (r = BIU_BI_SLOTS - 1; r >= 0; r = r - 1) begin
      if (ready_slots[r]) begin
        rsp_pick = r[BIU_BI_SLOT_W-1:0];
      end
    end
  end

  wire rsp_done = rsp_valid_q && bi_rsp_ready_i;
  wire rsp_load = (|ready_slots) && (!rsp_valid_q || bi_rsp_ready_i);

  // Slot state
  genvar g;
  generate
    for (g = 0; g < BIU_BI_SLOTS; g = g + 1) begin : g_slot
      wire [BIU_BI_SLOT_W-1:0] slot_id = g;
      wire alloc = accept && (free_slot == slot_id);
      wire dc_done = bi_dc_done_valid_i && (bi_dc_done_slot_i == slot_id);
      wire fe_done = bi_fe_done_valid_i && (bi_fe_done_slot_i == slot_id);
      wire freed = rsp_done && (rsp_slot_q == slot_id);
      wire picked = rsp_load && (rsp_pick == slot_id);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_valid_q[g] <= 1'b0;
          slot_line_q[g*LINE_ADDR_W+:LINE_ADDR_W] <= {LINE_ADDR_W{1'b0}};
          dc_done_q[g] <= 1'b0;
          fe_done_q[g] <= 1'b0;
          sent_q[g] <= 1'b0;
          read_wait_q[g*BIU_SRC_N+:BIU_SRC_N] <= {BIU_SRC_N{1'b0}};
          wb_wait_q[g*WBB_N+:WBB_N] <= {WBB_N{1'b0}};
        end else if (alloc) begin
          slot_valid_q[g] <= 1'b1;
          slot_line_q[g*LINE_ADDR_W+:LINE_ADDR_W] <= cap_line_q;
          dc_done_q[g] <= 1'b0;
          fe_done_q[g] <= 1'b0;
          sent_q[g] <= 1'b0;
          read_wait_q[g*BIU_SRC_N+:BIU_SRC_N] <= read_match;
          wb_wait_q[g*WBB_N+:WBB_N] <= {WBB_N{1'b0}};
        end else begin
          if (freed) begin
            slot_valid_q[g] <= 1'b0;
          end
          if (dc_done) begin
            dc_done_q[g] <= 1'b1;
          end
          if (fe_done) begin
            fe_done_q[g] <= 1'b1;
          end
          if (picked) begin
            sent_q[g] <= 1'b1;
          end
          read_wait_q[g*BIU_SRC_N+:BIU_SRC_N] <= read_wait_q[g*BIU_SRC_N+:BIU_SRC_N] & ~src_done_i;
          wb_wait_q[g*WBB_N+:WBB_N] <= dc_done ? wb_match
              : (wb_wait_q[g*WBB_N+:WBB_N] & ~wb_clear_i);
        end
      end
    end
  endgenerate

  // Response register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_slot_q  <= {BIU_BI_SLOT_W{1'b0}};
      rsp_line_q  <= {LINE_ADDR_W{1'b0}};
    end else if (rsp_load) begin
      rsp_valid_q <= 1'b1;
      rsp_slot_q  <= rsp_pick;
      rsp_line_q  <= slot_line_q[rsp_pick*LINE_ADDR_W+:LINE_ADDR_W];
    end else if (bi_rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  // Request to the L1s
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_valid_q <= 1'b0;
      inv_slot_q  <= {BIU_BI_SLOT_W{1'b0}};
      inv_line_q  <= {LINE_ADDR_W{1'b0}};
      inv_fly_q   <= {MSHR_N{1'b0}};
    end else begin
      inv_valid_q <= accept;
      if (accept) begin
        inv_slot_q <= free_slot;
        inv_line_q <= cap_line_q;
        inv_fly_q  <= read_match[MSHR_N-1:0];
      end
    end
  end

  assign bi_req_ready_o = ready_q;
  assign bi_rsp_valid_o = rsp_valid_q;
  assign bi_rsp_addr_o = rsp_line_q;
  assign bi_inv_valid_o = inv_valid_q;
  assign bi_inv_slot_o = inv_slot_q;
  assign bi_inv_line_o = inv_line_q;
  assign bi_inv_fly_o = inv_fly_q;
  assign bi_busy_o = {cap_valid_q, slot_valid_q};
  assign bi_line_o = {cap_line_q, slot_line_q};

endmodule
