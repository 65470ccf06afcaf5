// Fence, FENCE.I and SFENCE.VMA sequencer

module jc_rob_eng #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    start_i,
    start_hart_i,
    start_kind_i,
    start_vaddr_i,
    start_asid_i,
    start_all_addr_i,
    start_all_asid_i,
    start_satp_i,
    abort_i,
    commit_i,
    idle_o,
    done_o,
    locked_o,
    satp_wr_o,
    drain_req_o,
    drain_done_i,
    dc_clean_req_o,
    dc_clean_hart_o,
    dc_clean_done_i,
    ic_inval_req_o,
    ic_inval_done_i,
    sfence_req_o,
    sfence_hart_o,
    sfence_vaddr_o,
    sfence_asid_o,
    sfence_all_addr_o,
    sfence_all_asid_o,
    sfence_done_i
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Start, abort and end of an operation
  input wire start_i;
  input wire [HART_W-1:0] start_hart_i;
  input wire [ROB_KIND_W-1:0] start_kind_i;
  input wire [XLEN-1:0] start_vaddr_i;
  input wire [ASID_W-1:0] start_asid_i;
  input wire start_all_addr_i;
  input wire start_all_asid_i;
  input wire start_satp_i;
  input wire [NUM_HARTS-1:0] abort_i;
  input wire commit_i;
  output wire idle_o;
  output wire [NUM_HARTS-1:0] done_o;
  output wire [NUM_HARTS-1:0] locked_o;
  output wire [NUM_HARTS-1:0] satp_wr_o;

  // Store drain, L1D clean, L1I invalidate and TLB fence
  output wire [NUM_HARTS-1:0] drain_req_o;
  input wire [NUM_HARTS-1:0] drain_done_i;
  output wire dc_clean_req_o;
  output wire [HART_W-1:0] dc_clean_hart_o;
  input wire dc_clean_done_i;
  output wire ic_inval_req_o;
  input wire ic_inval_done_i;
  output wire sfence_req_o;
  output wire [HART_W-1:0] sfence_hart_o;
  output wire [XLEN-1:0] sfence_vaddr_o;
  output wire [ASID_W-1:0] sfence_asid_o;
  output wire sfence_all_addr_o;
  output wire sfence_all_asid_o;
  input wire sfence_done_i;

  reg [ENG_W-1:0] phase_q;
  reg [HART_W-1:0] hart_q;
  reg [ROB_KIND_W-1:0] kind_q;
  reg [XLEN-1:0] vaddr_q;
  reg [ASID_W-1:0] asid_q;
  reg all_addr_q;
  reg all_asid_q;
  reg satp_q;

  // Abort only while the stores drain or the operation waits to commit
  reg aborted;
  reg drained;
  integer h;
  always @* begin
    aborted = 1'b0;
    drained = 1'b0;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (hart_q == h[HART_W-1:0]) begin
        aborted = abort_i[h];
        drained = drain_done_i[h];
      end
    end
  end

  reg [ENG_W-1:0] phase_d;
  always @* begin
    phase_d = phase_q;
    case (phase_q)
      ENG_IDLE: begin
        if (start_i) begin
          phase_d = ENG_DRAIN;
        end
      end
      ENG_DRAIN: begin
        if (aborted) begin
          phase_d = ENG_IDLE;
        end else if (drained) begin
          if (kind_q == KIND_FENCE_I) begin
            phase_d = ENG_CLEAN;
          end else if (kind_q == KIND_SFENCE) begin
            phase_d = ENG_TLB;
          end else begin
            phase_d = ENG_DONE;
          end
        end
      end
      ENG_CLEAN: begin
        if (dc_clean_done_i) begin
          phase_d = ENG_INVAL;
        end
      end
      ENG_INVAL: begin
        if (ic_inval_done_i) begin
          phase_d = ENG_DONE;
        end
      end
      ENG_TLB: begin
        if (sfence_done_i) begin
          phase_d = ENG_DONE;
        end
      end
      ENG_DONE: begin
        if (commit_i || aborted) begin
          phase_d = ENG_IDLE;
        end
      end
      default: phase_d = ENG_IDLE;
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= ENG_IDLE;
      hart_q  <= {HART_W{1'b0}};
      kind_q  <= KIND_FENCE;
      satp_q  <= 1'b0;
    end else begin
      phase_q <= phase_d;
      if (phase_q == ENG_IDLE && start_i) begin
        hart_q <= start_hart_i;
        kind_q <= start_kind_i;
        satp_q <= start_satp_i;
      end
    end
  end

  // SFENCE.VMA operands
  always @(posedge clk_i) begin
    if (phase_q == ENG_IDLE && start_i) begin
      vaddr_q <= start_vaddr_i;
      asid_q <= start_asid_i;
      all_addr_q <= start_all_addr_i;
      all_asid_q <= start_all_asid_i;
    end
  end

  // Per-hart views
  genvar g;
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_hart
      localparam [HART_W-1:0] ME = g;
      wire mine = (hart_q == ME);
      assign drain_req_o[g] = mine && (phase_q == ENG_DRAIN);
      assign done_o[g] = mine && (phase_q == ENG_DONE);
      assign locked_o[g] = mine && ((phase_q == ENG_CLEAN) || (phase_q == ENG_INVAL) ||
          (phase_q == ENG_TLB) || ((phase_q == ENG_DONE) && satp_q));

      // Write satp once the stores have drained and before the TLBs are fenced, so that no
      // walk after the fence uses the old root. The hart is locked from then on until the
      // write commits, so an interrupt cannot leave satp written and the write uncommitted.
      assign satp_wr_o[g] = mine && (phase_q == ENG_DRAIN) && drained && !aborted && satp_q;
    end
  endgenerate

  assign idle_o = (phase_q == ENG_IDLE);
  assign dc_clean_req_o = (phase_q == ENG_CLEAN);
  assign dc_clean_hart_o = hart_q;
  assign ic_inval_req_o = (phase_q == ENG_INVAL);
  assign sfence_req_o = (phase_q == ENG_TLB);
  assign sfence_hart_o = hart_q;
  assign sfence_vaddr_o = vaddr_q;
  assign sfence_asid_o = asid_q;
  assign sfence_all_addr_o = all_addr_q;
  assign sfence_all_asid_o = all_asid_q;

endmodule
