// Commit trace checker

module jc_trace_checker #(
    parameter int NUM_HARTS = 2,
    parameter int SLOTS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SLOTS-1:0] trc_valid_o,
    input logic [SLOTS-1:0] trc_hart_o,
    input logic [SLOTS*64-1:0] trc_pc_o,
    input logic [SLOTS*32-1:0] trc_insn_o,
    input logic [SLOTS-1:0] trc_trap_o,
    input logic [SLOTS-1:0] trc_intr_o,
    input logic [SLOTS*6-1:0] trc_cause_o,
    input logic [SLOTS*64-1:0] trc_tval_o,
    input logic [SLOTS-1:0] trc_rd_we_o,
    input logic [SLOTS-1:0] trc_rd_fp_o,
    input logic [SLOTS*5-1:0] trc_rd_o,
    input logic [SLOTS*64-1:0] trc_rd_data_o,
    input logic [SLOTS-1:0] trc_st_valid_o,
    input logic [SLOTS*64-1:0] trc_st_addr_o,
    input logic [SLOTS*8-1:0] trc_st_mask_o,
    input logic [SLOTS*64-1:0] trc_st_data_o
);

  // Where control goes after an instruction
  localparam int NEXT_SEQ = 0;
  localparam int NEXT_JUMP = 1;
  localparam int NEXT_BRANCH = 2;
  localparam int NEXT_ANY = 3;

  localparam logic [31:0] INSN_MRET = 32'h3020_0073;
  localparam logic [31:0] INSN_SRET = 32'h1020_0073;

  // Reset values until the third edge that samples rst_ni high
  int released;
  always @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) released <= 0;
    else if (released < 3) released <= released + 1;
  wire in_reset = !rst_ni || released < 3;

  // Flops that start from random state and see no reset edge take their reset values at the
  // first clock edge, so the reset values are checked from the second edge of the simulation
  logic started = 1'b0;
  always @(posedge clk_i) started <= 1'b1;

  wire [SLOTS*(1+1+64+32+1+1+6+64+1+1+5+64+1+64+8+64)-1:0] all_fields = {
    trc_valid_o,
    trc_hart_o,
    trc_pc_o,
    trc_insn_o,
    trc_trap_o,
    trc_intr_o,
    trc_cause_o,
    trc_tval_o,
    trc_rd_we_o,
    trc_rd_fp_o,
    trc_rd_o,
    trc_rd_data_o,
    trc_st_valid_o,
    trc_st_addr_o,
    trc_st_mask_o,
    trc_st_data_o
  };

  // Decodes the kind of control transfer, its offset and the link register
  function automatic int next_kind(logic [31:0] insn);
    if (insn[1:0] == 2'b11) begin
      if (insn == INSN_MRET || insn == INSN_SRET) return NEXT_ANY;
      case (insn[6:0])
        7'b1101111: return NEXT_JUMP;
        7'b1100111: return NEXT_ANY;
        7'b1100011: return NEXT_BRANCH;
        default: return NEXT_SEQ;
      endcase
    end
    if (insn[1:0] == 2'b01 && insn[15:13] == 3'b101) return NEXT_JUMP;
    if (insn[1:0] == 2'b01 && insn[15:14] == 2'b11) return NEXT_BRANCH;
    if (insn[1:0] == 2'b10 && insn[15:13] == 3'b100 && insn[11:7] != 0 && insn[6:2] == 0)
      return NEXT_ANY;
    return NEXT_SEQ;
  endfunction

  function automatic logic [63:0] offset(logic [31:0] insn);
    if (insn[1:0] == 2'b11) begin
      if (insn[6:0] == 7'b1101111)
        return {{44{insn[31]}}, insn[19:12], insn[20], insn[30:21], 1'b0};
      return {{52{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
    end
    if (insn[15:13] == 3'b101)
      return {{53{insn[12]}}, insn[8], insn[10:9], insn[6], insn[7], insn[2], insn[11], insn[5:3], 1'b0};
    return {{56{insn[12]}}, insn[6:5], insn[2], insn[11:10], insn[4:3], 1'b0};
  endfunction

  // Register that a jump links, or 0
  function automatic logic [4:0] link_rd(logic [31:0] insn);
    if (insn[1:0] == 2'b11 && (insn[6:0] == 7'b1101111 || insn[6:0] == 7'b1100111))
      return insn[11:7];
    if (insn[1:0] == 2'b10 && insn[15:12] == 4'b1001 && insn[11:7] != 0 && insn[6:2] == 0)
      return 5'd1;
    return 5'd0;
  endfunction

  function automatic bit store_shape_ok(logic [63:0] addr, logic [7:0] mask);
    case (mask)
      8'h01 << addr[2:0]: return 1'b1;
      8'h03 << addr[2:0]: return addr[0] == 1'b0;
      8'h0F << addr[2:0]: return addr[1:0] == 2'b00;
      8'hFF: return addr[2:0] == 3'b000;
      default: return 1'b0;
    endcase
  endfunction

  // Expected PCs of each hart, carried from slot to slot
  logic [63:0] expect_pc_q[NUM_HARTS];
  logic [63:0] expect_alt_q[NUM_HARTS];
  logic [NUM_HARTS-1:0] expect_valid_q;
  logic [NUM_HARTS-1:0] expect_two_q;
  logic [63:0] expect_pc_d[NUM_HARTS];
  logic [63:0] expect_alt_d[NUM_HARTS];
  logic [NUM_HARTS-1:0] expect_valid_d;
  logic [NUM_HARTS-1:0] expect_two_d;
  logic [SLOTS-1:0] err_pc;
  logic [SLOTS-1:0] err_link;
  logic [SLOTS-1:0] err_x0;
  logic [SLOTS-1:0] err_trap_write;
  logic [SLOTS-1:0] err_intr;
  logic [SLOTS-1:0] err_after_trap;
  logic [SLOTS-1:0] err_store;
  logic [SLOTS-1:0] err_insn;
  logic [SLOTS-1:0] err_hart;
  logic [SLOTS-1:0] err_unknown;

  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      expect_pc_d[h] = expect_pc_q[h];
      expect_alt_d[h] = expect_alt_q[h];
    end
    expect_valid_d = expect_valid_q;
    expect_two_d = expect_two_q;
    err_pc = '0;
    err_link = '0;
    err_x0 = '0;
    err_trap_write = '0;
    err_intr = '0;
    err_after_trap = '0;
    err_store = '0;
    err_insn = '0;
    err_hart = '0;
    err_unknown = '0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [63:0] pc;
      logic [31:0] insn;
      logic [63:0] length;
      int h;
      pc = trc_pc_o[64*s+:64];
      insn = trc_insn_o[32*s+:32];
      length = insn[1:0] == 2'b11 ? 64'd4 : 64'd2;
      h = int'(trc_hart_o[s]);
      if (trc_valid_o[s]) begin
        if ($isunknown({trc_hart_o[s], pc, insn, trc_trap_o[s], trc_intr_o[s], trc_rd_we_o[s],
                        trc_st_valid_o[s]}) ||
            (trc_trap_o[s] && $isunknown({trc_cause_o[6*s+:6], trc_tval_o[64*s+:64]})) ||
            (trc_rd_we_o[s] && $isunknown({trc_rd_fp_o[s], trc_rd_o[5*s+:5],
                                           trc_rd_data_o[64*s+:64]})) ||
            (trc_st_valid_o[s] && $isunknown({trc_st_addr_o[64*s+:64], trc_st_mask_o[8*s+:8],
                                              trc_st_data_o[64*s+:64]}))) begin
          err_unknown[s] = 1'b1;
        end else if (h >= NUM_HARTS) begin
          err_hart[s] = 1'b1;
        end else begin
          err_x0[s] = trc_rd_we_o[s] && !trc_rd_fp_o[s] && trc_rd_o[5*s+:5] == 0;
          err_trap_write[s] = trc_trap_o[s] && (trc_rd_we_o[s] || trc_st_valid_o[s]);
          err_intr[s] = trc_intr_o[s] && !trc_trap_o[s];
          err_store[s] = trc_st_valid_o[s] &&
              !store_shape_ok(trc_st_addr_o[64*s+:64], trc_st_mask_o[8*s+:8]);
          err_insn[s] = !trc_trap_o[s] && insn[1:0] != 2'b11 && insn[31:16] != 0;
          for (int later = s + 1; later < SLOTS; later++)
          if (trc_trap_o[s] && trc_valid_o[later] && trc_hart_o[later] == trc_hart_o[s])
            err_after_trap[s] = 1'b1;

          // The slot's PC follows the hart's previous slot
          if (expect_valid_d[h] && pc != expect_pc_d[h] && !(expect_two_d[h] && pc == expect_alt_d[h]))
            err_pc[s] = 1'b1;

          // A jump links the address after it
          if (!trc_trap_o[s] && link_rd(insn) != 0 &&
              !(trc_rd_we_o[s] && !trc_rd_fp_o[s] && trc_rd_o[5*s+:5] == link_rd(insn) &&
                trc_rd_data_o[64*s+:64] == pc + length))
            err_link[s] = 1'b1;

          // Where the next slot of this hart must be
          expect_two_d[h] = 1'b0;
          if (trc_trap_o[s]) begin
            expect_valid_d[h] = 1'b0;
          end else begin
            case (next_kind(insn))
              NEXT_SEQ: begin
                expect_valid_d[h] = 1'b1;
                expect_pc_d[h] = pc + length;
              end
              NEXT_JUMP: begin
                expect_valid_d[h] = 1'b1;
                expect_pc_d[h] = pc + offset(insn);
              end
              NEXT_BRANCH: begin
                expect_valid_d[h] = 1'b1;
                expect_two_d[h] = 1'b1;
                expect_pc_d[h] = pc + length;
                expect_alt_d[h] = pc + offset(insn);
              end
              default: expect_valid_d[h] = 1'b0;
            endcase
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        expect_pc_q[h]  <= '0;
        expect_alt_q[h] <= '0;
      end
      expect_valid_q <= '0;
      expect_two_q   <= '0;
    end else if (!in_reset) begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        expect_pc_q[h]  <= expect_pc_d[h];
        expect_alt_q[h] <= expect_alt_d[h];
      end
      expect_valid_q <= expect_valid_d;
      expect_two_q   <= expect_two_d;
    end
  end

  a_reset_values :
  assert property (@(posedge clk_i) started && in_reset |-> all_fields == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: trace not at its reset value in reset");
  end

  a_known_valid :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(trc_valid_o))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: unknown slot valid");
  end

  a_known_slot :
  assert property (@(posedge clk_i) disable iff (in_reset) err_unknown == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: unknown field in valid slots %b", err_unknown);
  end

  a_hart :
  assert property (@(posedge clk_i) disable iff (in_reset) err_hart == 0 &&
      (NUM_HARTS > 1 || trc_hart_o == 0))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: hart number out of range (%b)", trc_hart_o);
  end

  a_pc_follows :
  assert property (@(posedge clk_i) disable iff (in_reset) err_pc == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: slots %b do not follow the previous commit of their hart", err_pc);
  end

  a_link :
  assert property (@(posedge clk_i) disable iff (in_reset) err_link == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: jump in slots %b does not link its next PC", err_link);
  end

  a_no_x0 :
  assert property (@(posedge clk_i) disable iff (in_reset) err_x0 == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: write to x0 reported in slots %b", err_x0);
  end

  a_trap_no_write :
  assert property (@(posedge clk_i) disable iff (in_reset) err_trap_write == 0 && err_intr == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: trap with a write or interrupt without a trap in slots %b %b",
           err_trap_write, err_intr);
  end

  a_trap_last :
  assert property (@(posedge clk_i) disable iff (in_reset) err_after_trap == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: trap in slots %b is not the last slot of its hart", err_after_trap);
  end

  a_store_shape :
  assert property (@(posedge clk_i) disable iff (in_reset) err_store == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: store mask does not match an aligned access in slots %b", err_store);
  end

  a_short_insn :
  assert property (@(posedge clk_i) disable iff (in_reset) err_insn == 0)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_trace_checker: 16-bit instruction not zero-extended in slots %b", err_insn);
  end

endmodule
