// Store order at an I/O mark

module jc_fence_check
  import jc_tb_pkg::*;
  import jc_dpi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI handshakes seen by the L2
    input logic [AXI_ID_W-1:0] axi_arid_i,
    input logic [AXI_ADDR_W-1:0] axi_araddr_i,
    input logic [2:0] axi_arprot_i,
    input logic axi_arvalid_i,
    input logic axi_arready_i,
    input logic [AXI_ID_W-1:0] axi_rid_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    input logic axi_rready_i,
    input logic [AXI_ADDR_W-1:0] axi_awaddr_i,
    input logic axi_awvalid_i,
    input logic axi_awready_i,

    // Back-invalidate handshakes
    input logic bi_req_valid_i,
    input logic [LINE_ADDR_BITS-1:0] bi_req_addr_i,
    input logic bi_req_ready_i,
    input logic bi_rsp_valid_i,
    input logic [LINE_ADDR_BITS-1:0] bi_rsp_addr_i,
    input logic bi_rsp_ready_i
);

  localparam int HARTS = 2;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // Store address, value and mark window of each hart (+fence_check<h>=ADDR:DATA:LO:HI)
  bit set[HARTS];
  logic [PADDR_W-1:0] store_addr[HARTS];
  logic [63:0] store_data[HARTS];
  logic [PADDR_W-1:0] mark_lo[HARTS];
  logic [PADDR_W-1:0] mark_hi[HARTS];
  longint unsigned line[HARTS];

  // Ownership of each line as the L2 counts it. A back-invalidate accepted after the AR
  // handshake of the read that granted the line does not release it, because the core may have
  // answered it before it issued that read.
  longint unsigned cycle;
  bit held[HARTS];
  longint unsigned grant_ar[HARTS];
  longint unsigned bi_accept[HARTS];
  longint unsigned reads_accepted[HARTS];
  longint unsigned reads_answered[HARTS];
  longint unsigned responses[HARTS];
  longint unsigned rd_line[AXI_IDS][$];
  longint unsigned rd_accept[AXI_IDS][$];

  // Results
  longint unsigned marks[HARTS];
  int errors = 0;
  bit mark_held = 1'b0;

  initial
    for (int h = 0; h < HARTS; h++) begin
      string text;
      set[h] = 1'b0;
      marks[h] = 0;
      if ($value$plusargs($sformatf("fence_check%0d=%%s", h), text)) begin
        if ($sscanf(text, "%h:%h:%h:%h", store_addr[h], store_data[h], mark_lo[h], mark_hi[h]) != 4)
          $fatal(1, "jc_fence_check: bad +fence_check%0d=%s", h, text);
        set[h]  = 1'b1;
        line[h] = longint'(line_of(store_addr[h]));
        $display("jc_fence_check: hart %0d store %h to %h, checked at every write to %h..%h", h, store_data[h],
                 store_addr[h], mark_lo[h], mark_hi[h]);
      end
    end

  function automatic void clear_state();
    for (int id = 0; id < AXI_IDS; id++) begin
      rd_line[id].delete();
      rd_accept[id].delete();
    end
    for (int h = 0; h < HARTS; h++) begin
      held[h] = 1'b0;
      grant_ar[h] = 0;
      bi_accept[h] = NEVER;
      reads_accepted[h] = 0;
      reads_answered[h] = 0;
      responses[h] = 0;
    end
  endfunction

  // Judges one write of a mark window
  function automatic void check_mark(int h);
    logic [63:0] seen;
    bit open;
    string state;
    seen  = 64'(jc_mem_read64(longint'(store_addr[h])));
    state = held[h] ? "held by the core" : "not held";
    open = reads_accepted[h] != reads_answered[h];
    marks[h]++;
    $display("jc_fence_check: cycle %0d: mark %h of hart %0d, line %h %s, memory %h, %0d reads of it answered, a read open %0d",
             cycle, axi_awaddr_i, h, store_addr[h], state, seen,
             reads_answered[h], open);
    if (held[h] && seen != store_data[h]) mark_held = 1'b1;
    if (!held[h] && seen != store_data[h]) begin
      // Count the failure and run on, so that the other hart's mark is judged too
      errors++;
      $display("jc_fence_check: error: cycle %0d: mark %h reached AW while the L2 does not count line %h as held by the core and memory holds %h at %h, expected %h",
               cycle, axi_awaddr_i, store_addr[h], seen, store_addr[h], store_data[h]);
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
      cycle = 0;
      mark_held = 1'b0;
    end else begin
      cycle++;
      mark_held = 1'b0;

      // Reads by ID, so that each last beat finds its line
      if (axi_arvalid_i && axi_arready_i) begin
        longint unsigned ar_line;
        ar_line = is_io(axi_araddr_i) || axi_arprot_i[2] ? NEVER : longint'(line_of(axi_araddr_i));
        rd_line[axi_arid_i].push_back(ar_line);
        rd_accept[axi_arid_i].push_back(cycle);
        for (int h = 0; h < HARTS; h++) if (set[h] && ar_line == line[h]) reads_accepted[h]++;
      end
      if (axi_rvalid_i && axi_rready_i && axi_rlast_i && rd_line[axi_rid_i].size() != 0) begin
        longint unsigned r_line;
        longint unsigned r_accept;
        r_line   = rd_line[axi_rid_i].pop_front();
        r_accept = rd_accept[axi_rid_i].pop_front();
        for (int h = 0; h < HARTS; h++)
        if (set[h] && r_line == line[h]) begin
          reads_answered[h]++;
          if (axi_rresp_i == AXI_RESP_OKAY) begin
            held[h] = 1'b1;
            grant_ar[h] = r_accept;
          end
        end
      end

      // Back-invalidates: a response releases a line granted by a read accepted before it
      if (bi_req_valid_i && bi_req_ready_i)
        for (int h = 0; h < HARTS; h++) if (set[h] && longint'(bi_req_addr_i) == line[h]) bi_accept[h] = cycle;
      if (bi_rsp_valid_i && bi_rsp_ready_i)
        for (int h = 0; h < HARTS; h++)
        if (set[h] && longint'(bi_rsp_addr_i) == line[h]) begin
          responses[h]++;
          if (bi_accept[h] == NEVER || grant_ar[h] <= bi_accept[h]) held[h] = 1'b0;
          bi_accept[h] = NEVER;
        end

      // Judge marks last, so that a response in the same cycle has already released the line
      if (axi_awvalid_i && axi_awready_i && is_io(axi_awaddr_i))
        for (int h = 0; h < HARTS; h++)
        if (set[h] && axi_awaddr_i >= mark_lo[h] && axi_awaddr_i < mark_hi[h]) check_mark(h);
    end
  end

  // Every hart with a check reached its mark, and no mark failed
  function automatic int finish_check();
    int missed;
    missed = errors;
    if (errors != 0) $error("jc_fence_check: %0d marks reached AW before the store's line was held or written", errors);
    for (int h = 0; h < HARTS; h++) begin
      if (!set[h]) continue;
      $display("jc_fence_check: hart %0d: %0d marks checked, line %h read %0d times, %0d back-invalidate responses",
               h, marks[h], store_addr[h], reads_accepted[h], responses[h]);
      if (marks[h] == 0) begin
        $error("jc_fence_check: hart %0d never wrote its mark window %h..%h", h, mark_lo[h], mark_hi[h]);
        missed++;
      end
    end
    return missed;
  endfunction

  // A mark passed with the line held by the core and the store not yet in memory
  cp_fence_mark_held :
  cover property (@(posedge clk_i) mark_held);

endmodule
