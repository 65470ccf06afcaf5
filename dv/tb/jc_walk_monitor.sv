// Poisoned PTE reads at the ports of jc_mmu

module jc_walk_monitor #(
    parameter int NUM_HARTS = 2,
    parameter int PADDR_W = 40
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_valid_i,
    input logic flush_hart_i,
    input logic ptw_req_valid_i,
    input logic ptw_req_ready_i,
    input logic ptw_req_id_i,
    input logic ptw_req_hart_i,
    input logic [PADDR_W-1:0] ptw_req_paddr_i,
    input logic ptw_rsp_valid_i,
    input logic ptw_rsp_id_i,
    input logic ptw_rsp_poison_i
);

  localparam int LINE_OFF_W = 6;

  // Hart and line of each walker's open PTE read
  logic read_hart[2];
  logic [PADDR_W-1:0] read_line[2];

  // Poisoned PTE lines of each hart since its last flush
  bit [1:0] poisoned[NUM_HARTS];
  logic [PADDR_W-1:0] first_line[NUM_HARTS];
  bit two_poisoned;
  bit [1:0] behind_other;
  longint unsigned poisoned_reads = 0;
  longint unsigned two_poisoned_count = 0;
  longint unsigned behind_other_count = 0;

  // A trap commits with a hart flush, so a second poisoned line of a hart before its next
  // flush was read before the trap of the first walk committed
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < NUM_HARTS; h++) poisoned[h] = '0;
      two_poisoned = 1'b0;
      behind_other = '0;
    end else begin
      int h;
      logic [PADDR_W-1:0] line;
      two_poisoned = 1'b0;
      behind_other = '0;

      // Take the poisoned response before the flush of this edge
      if (ptw_rsp_valid_i && ptw_rsp_poison_i) begin
        h = int'(read_hart[ptw_rsp_id_i]) % NUM_HARTS;
        line = read_line[ptw_rsp_id_i];
        poisoned_reads++;
        // Mark a poisoned read of a hart while the other hart's poisoned walk awaits its trap
        if (NUM_HARTS == 2 && poisoned[1-h] != 0 && first_line[1-h] != line) begin
          behind_other[h] = 1'b1;
          behind_other_count++;
          $display("jc_walk_monitor: hart %0d read poisoned PTE line %h while hart %0d's poisoned line %h awaits its flush",
                   h, line, 1 - h, first_line[1-h]);
        end
        if (poisoned[h] == 0) begin
          poisoned[h] = 2'd1;
          first_line[h] = line;
        end else if (line != first_line[h] && poisoned[h] == 1) begin
          poisoned[h] = 2'd2;
          two_poisoned = 1'b1;
          two_poisoned_count++;
          $display("jc_walk_monitor: hart %0d read poisoned PTE lines %h and %h with no flush between them",
                   h, first_line[h], line);
        end
      end
      if (flush_valid_i) poisoned[int'(flush_hart_i)%NUM_HARTS] = '0;
      if (ptw_req_valid_i && ptw_req_ready_i) begin
        read_hart[ptw_req_id_i] = ptw_req_hart_i;
        read_line[ptw_req_id_i] = {ptw_req_paddr_i[PADDR_W-1:LINE_OFF_W], {LINE_OFF_W{1'b0}}};
      end
    end
  end

  // Two walks of one hart read poisoned PTEs of different lines before the first trap
  cp_walk_poison_two :
  cover property (@(posedge clk_i) disable iff (!rst_ni) two_poisoned);

  // A walk of hart 1, or of hart 0, reads a poisoned PTE while the other hart's trap is pending
  cp_walk_poison_harts_h1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) behind_other[1]);

  cp_walk_poison_harts_h0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) behind_other[0]);

  final
    $display("jc_walk_monitor: %0d poisoned PTE reads, %0d times a second poisoned line of a hart before its flush, %0d times behind the other hart's",
             poisoned_reads, two_poisoned_count, behind_other_count);

endmodule

bind jc_mmu jc_walk_monitor #(
    .NUM_HARTS(NUM_HARTS),
    .PADDR_W($bits(ptw_req_paddr_o))
) u_walk_monitor (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_valid_i(flush_valid_i),
    .flush_hart_i(flush_hart_i),
    .ptw_req_valid_i(ptw_req_valid_o),
    .ptw_req_ready_i(ptw_req_ready_i),
    .ptw_req_id_i(ptw_req_id_o),
    .ptw_req_hart_i(ptw_req_hart_o),
    .ptw_req_paddr_i(ptw_req_paddr_o),
    .ptw_rsp_valid_i(ptw_rsp_valid_i),
    .ptw_rsp_id_i(ptw_rsp_id_i),
    .ptw_rsp_poison_i(ptw_rsp_poison_i)
);
