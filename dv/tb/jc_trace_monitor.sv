// Commit trace monitor

module jc_trace_monitor
  import jc_tb_pkg::*;
  import jc_dpi_pkg::*;
#(
    parameter int NUM_HARTS = 2,
    parameter int SLOTS = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SLOTS-1:0] trc_valid_i,
    input logic [SLOTS-1:0] trc_hart_i,
    input logic [SLOTS*64-1:0] trc_pc_i,
    input logic [SLOTS*32-1:0] trc_insn_i,
    input logic [SLOTS-1:0] trc_trap_i,
    input logic [SLOTS-1:0] trc_intr_i,
    input logic [SLOTS*6-1:0] trc_cause_i,
    input logic [SLOTS*64-1:0] trc_tval_i,
    input logic [SLOTS-1:0] trc_rd_we_i,
    input logic [SLOTS-1:0] trc_rd_fp_i,
    input logic [SLOTS*5-1:0] trc_rd_i,
    input logic [SLOTS*64-1:0] trc_rd_data_i,
    input logic [SLOTS-1:0] trc_st_valid_i,
    input logic [SLOTS*64-1:0] trc_st_addr_i,
    input logic [SLOTS*8-1:0] trc_st_mask_i,
    input logic [SLOTS*64-1:0] trc_st_data_i,
    input logic [SLOTS*5-1:0] trc_fflags_i
);

  // Set by the testbench
  string elf_name[NUM_HARTS] = '{default: ""};
  logic [63:0] tohost[NUM_HARTS] = '{default: '1};
  longint unsigned seed;

  // Per hart results since the last reset
  longint unsigned cycle;
  longint unsigned last_commit_cycle;
  longint unsigned instret[NUM_HARTS];
  longint unsigned traps[NUM_HARTS];
  longint unsigned interrupts[NUM_HARTS];
  bit done[NUM_HARTS];
  longint unsigned done_cycle[NUM_HARTS];
  longint unsigned done_instret[NUM_HARTS];
  logic [63:0] last_pc[NUM_HARTS];

  // Cycles of each hart by the number of its commit slots, until it is done
  longint unsigned commit_hist[NUM_HARTS][SLOTS+1];

  // Commit counts of the last cycles, to compare with a lagging counter
  localparam int HISTORY = 32;
  longint unsigned instret_history[NUM_HARTS][HISTORY];
  logic [63:0] tohost_word[NUM_HARTS];
  bit mismatch;

  // Lines of the loads that took cause 24, which the model accepts with +poison_ok, and those of
  // them loaded through a virtual page other than their physical page
  bit poison_line[longint unsigned];
  bit poison_line_moved[longint unsigned];

  // PTE lines of the walks of accesses that took cause 24, by line, with the walk's access type
  int walk_poison_line[longint unsigned];
  longint unsigned poison_traps;

  // Stored bytes per hart, for the final memory check
  logic [7:0] stored[NUM_HARTS][longint unsigned];
  bit physical_stores;

  int log_fd;
  localparam int CAUSE_POISON = 24;

  initial begin
    string path;
    seed = plus_seed();
    mismatch = 1'b0;
    physical_stores = 1'b1;
    log_fd = 0;
    if ($value$plusargs("trace_log=%s", path)) begin
      log_fd = $fopen(path, "w");
      if (log_fd == 0) $error("jc_trace_monitor: cannot open trace log %s", path);
    end
    clear();
  end

  function automatic void clear();
    cycle = 0;
    last_commit_cycle = 0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      instret[h] = 0;
      traps[h] = 0;
      interrupts[h] = 0;
      done[h] = 1'b0;
      done_cycle[h] = 0;
      done_instret[h] = 0;
      last_pc[h] = '0;
      for (int k = 0; k <= SLOTS; k++) commit_hist[h][k] = 0;
      for (int i = 0; i < HISTORY; i++) instret_history[h][i] = 0;
      tohost_word[h] = '0;
      stored[h].delete();
    end
    poison_line.delete();
    poison_line_moved.delete();
    walk_poison_line.delete();
    poison_traps = 0;
  endfunction

  // Commits of hart h counted at the end of cycle 'when', which lies in the last HISTORY cycles
  function automatic longint unsigned instret_at(int h, longint unsigned when);
    if (when + HISTORY <= cycle || when > cycle) return instret[h];
    return instret_history[h][when%HISTORY];
  endfunction

  function automatic bit all_done();
    for (int h = 0; h < NUM_HARTS; h++) if (!done[h]) return 1'b0;
    return 1'b1;
  endfunction

  // Marks a hart done by a tohost value seen on the trace or on the bus
  function automatic void finish_hart(int h, logic [63:0] value, string where);
    if (done[h] || value == 0) return;
    done[h] = 1'b1;
    done_cycle[h] = cycle;
    done_instret[h] = instret[h];
    tohost_word[h] = value;
    $display("jc_trace_monitor: hart %0d wrote tohost %h at cycle %0d (%s)", h, value, cycle,
             where);
  endfunction

  // Spike names of exception causes
  function automatic string trap_name(int cause);
    case (cause)
      0: return "trap_instruction_address_misaligned";
      1: return "trap_instruction_access_fault";
      2: return "trap_illegal_instruction";
      3: return "trap_breakpoint";
      4: return "trap_load_address_misaligned";
      5: return "trap_load_access_fault";
      6: return "trap_store_address_misaligned";
      7: return "trap_store_access_fault";
      8: return "trap_user_ecall";
      9: return "trap_supervisor_ecall";
      11: return "trap_machine_ecall";
      12: return "trap_instruction_page_fault";
      13: return "trap_load_page_fault";
      15: return "trap_store_page_fault";
      default: return $sformatf("trap #%0d", cause);
    endcase
  endfunction

  // ecall traps carry no trap value in the log
  function automatic bit trap_has_tval(int cause);
    return !(cause == 8 || cause == 9 || cause == 10 || cause == 11);
  endfunction

  // The trace carries no privilege level, so the log shows '-' in its place
  function automatic void log_slot(int s, int h);
    string line;
    logic [31:0] insn;
    int cause;
    insn  = trc_insn_i[32*s+:32];
    cause = int'(trc_cause_i[6*s+:6]);
    if (trc_trap_i[s]) begin
      if (trc_intr_i[s])
        $fdisplay(
            log_fd, "core %3d: exception interrupt #%0d, epc 0x%016h", h, cause, trc_pc_i[64*s+:64]
        );
      else begin
        $fdisplay(log_fd, "core %3d: exception %s, epc 0x%016h", h, trap_name(cause),
                  trc_pc_i[64*s+:64]);
        if (trap_has_tval(cause))
          $fdisplay(log_fd, "core %3d:           tval 0x%016h", h, trc_tval_i[64*s+:64]);
      end
      return;
    end
    if (insn[1:0] == 2'b11)
      line = $sformatf("core %3d: - 0x%016h (0x%08h)", h, trc_pc_i[64*s+:64], insn);
    else line = $sformatf("core %3d: - 0x%016h (0x%04h)", h, trc_pc_i[64*s+:64], insn[15:0]);
    if (trc_rd_we_i[s]) begin
      string reg_name;
      reg_name = $sformatf("%s%0d", trc_rd_fp_i[s] ? "f" : "x", trc_rd_i[5*s+:5]);
      if (trc_rd_i[5*s+:5] < 10) reg_name = {reg_name, " "};
      line = {line, $sformatf(" %s 0x%016h", reg_name, trc_rd_data_i[64*s+:64])};
    end
    if (trc_st_valid_i[s]) begin
      logic [7:0] mask;
      logic [63:0] data;
      int low;
      int bytes;
      mask  = trc_st_mask_i[8*s+:8];
      low   = 0;
      bytes = 0;
      for (int i = 7; i >= 0; i--) if (mask[i]) low = i;
      for (int i = 0; i < 8; i++) bytes += int'(mask[i]);
      data = trc_st_data_i[64*s+:64] >> (8 * low);
      case (bytes)
        1: line = {line, $sformatf(" mem 0x%016h 0x%02h", trc_st_addr_i[64*s+:64], data[7:0])};
        2: line = {line, $sformatf(" mem 0x%016h 0x%04h", trc_st_addr_i[64*s+:64], data[15:0])};
        4: line = {line, $sformatf(" mem 0x%016h 0x%08h", trc_st_addr_i[64*s+:64], data[31:0])};
        default: line = {line, $sformatf(" mem 0x%016h 0x%016h", trc_st_addr_i[64*s+:64], data)};
      endcase
    end
    $fdisplay(log_fd, "%s", line);
  endfunction

  function automatic string slot_text(int s);
    return $sformatf(
        "pc %h insn %h trap %0d intr %0d cause %0d tval %h rd_we %0d rd_fp %0d rd %0d rd_data %h st %0d addr %h mask %h data %h fflags %h",
        trc_pc_i[64*s+:64],
        trc_insn_i[32*s+:32],
        trc_trap_i[s],
        trc_intr_i[s],
        trc_cause_i[6*s+:6],
        trc_tval_i[64*s+:64],
        trc_rd_we_i[s],
        trc_rd_fp_i[s],
        trc_rd_i[5*s+:5],
        trc_rd_data_i[64*s+:64],
        trc_st_valid_i[s],
        trc_st_addr_i[64*s+:64],
        trc_st_mask_i[8*s+:8],
        trc_st_data_i[64*s+:64],
        trc_fflags_i[5*s+:5]
    );
  endfunction

  function automatic void record_store(int s, int h);
    longint paddr;
    logic [63:0] addr;
    logic [63:0] base;
    logic [ 7:0] mask;
    logic [63:0] data;
    addr = trc_st_addr_i[64*s+:64];
    mask = trc_st_mask_i[8*s+:8];
    data = trc_st_data_i[64*s+:64];
    base = addr & ~64'h7;

    // Watch tohost
    if (base == (tohost[h] & ~64'h7)) begin
      logic [63:0] word;
      word = tohost_word[h];
      for (int i = 0; i < 8; i++) if (mask[i]) word[8*i+:8] = data[8*i+:8];
      tohost_word[h] = word;
      finish_hart(h, word, "trace");
    end

    // Key the bytes by the physical address that the model translated for this slot
    if (jc_ref_last_store(paddr) == 1) base = 64'(paddr) & ~64'h7;
    if (base >= (64'h1 << PADDR_W)) begin
      if (physical_stores)
        $display(
            "jc_trace_monitor: store to %h is not a physical address, final memory check off", addr
        );
      physical_stores = 1'b0;
    end
    if (physical_stores)
      for (int i = 0; i < 8; i++) if (mask[i]) stored[h][longint'(base)+i] = data[8*i+:8];
  endfunction

  // Rules of the trace itself, before the reference model sees the slot
  function automatic bit slot_well_formed(int s, int h);
    if ($isunknown(trc_hart_i[s]) || h >= NUM_HARTS) begin
      $error("jc_trace_monitor: cycle %0d slot %0d names hart %b", cycle, s, trc_hart_i[s]);
      return 1'b0;
    end
    if (trc_rd_we_i[s] && !trc_rd_fp_i[s] && trc_rd_i[5*s+:5] == 0) begin
      $error("jc_trace_monitor: cycle %0d slot %0d reports a write to x0", cycle, s);
      return 1'b0;
    end
    if (trc_trap_i[s] && (trc_rd_we_i[s] || trc_st_valid_i[s])) begin
      $error("jc_trace_monitor: cycle %0d slot %0d is a trap with a register write or store",
             cycle, s);
      return 1'b0;
    end
    for (int later = s + 1; later < SLOTS; later++)
    if (trc_trap_i[s] && trc_valid_i[later] && int'(trc_hart_i[later]) == h) begin
      $error("jc_trace_monitor: cycle %0d trap in slot %0d is followed by slot %0d of hart %0d",
             cycle, s, later, h);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Bytes and sign of a load instruction, or 0 for anything else. FLW NaN-boxes its 4 bytes.
  function automatic int load_bytes(logic [31:0] insn, output bit signed_load, output bit nan_box);
    signed_load = 1'b0;
    nan_box = 1'b0;
    if (insn[1:0] == 2'b11) begin
      if (insn[6:0] == 7'b0000111 && (insn[14:12] == 3'b010 || insn[14:12] == 3'b011)) begin
        nan_box = !insn[12];
        return 1 << insn[13:12];
      end
      if (insn[6:0] != 7'b0000011) return 0;
      signed_load = !insn[14];
      return 1 << insn[13:12];
    end
    if (insn[15:13] == 3'b010 && (insn[1:0] == 2'b00 || insn[1:0] == 2'b10)) begin
      signed_load = 1'b1;
      return 4;
    end
    if (insn[15:13] == 3'b011 && (insn[1:0] == 2'b00 || insn[1:0] == 2'b10)) return 8;
    if (insn[15:13] == 3'b001 && (insn[1:0] == 2'b00 || insn[1:0] == 2'b10)) return 8;
    return 0;
  endfunction

  // Every I/O load that reached the bus takes exactly one AXI I/O read, whose data it returns
  function automatic void check_io_load(int s, int h);
    longint addr;
    io_read_t r;
    int bytes;
    bit signed_load;
    bit nan_box;
    logic [63:0] value;
    int index;
    if (jc_ref_last_load(addr) == 0 || !is_io(PADDR_W'(addr)) || (addr >> PADDR_W) != 0) return;
    // The harts' I/O reads may commit out of bus order, so the oldest read of the address serves
    index = -1;
    for (int i = 0; i < io_reads.size() && index < 0; i++)
    if (io_reads[i].addr == PADDR_W'(addr)) index = i;
    if (index < 0) begin
      $error("jc_trace_monitor: cycle %0d hart %0d I/O load at %h, pc %h, with no AXI read of its own",
             cycle, h, addr, trc_pc_i[64*s+:64]);
      mismatch = 1'b1;
      return;
    end
    r = io_reads[index];
    io_reads.delete(index);
    bytes = load_bytes(trc_insn_i[32*s+:32], signed_load, nan_box);
    if (bytes != 0 && r.size != bytes) begin
      $error("jc_trace_monitor: cycle %0d hart %0d I/O load at %h size %0d, the AXI read was at %h size %0d",
             cycle, h, addr, bytes, r.addr, r.size);
      mismatch = 1'b1;
      return;
    end
    if (trc_trap_i[s]) begin
      if (r.resp == AXI_RESP_OKAY) begin
        $error("jc_trace_monitor: cycle %0d hart %0d I/O load at %h trapped after an OKAY read", cycle,
               h, addr);
        mismatch = 1'b1;
      end
      return;
    end
    if (r.resp != AXI_RESP_OKAY) begin
      $error("jc_trace_monitor: cycle %0d hart %0d I/O load at %h committed after an error response",
             cycle, h, addr);
      mismatch = 1'b1;
      return;
    end
    if (!trc_rd_we_i[s] || bytes == 0) return;
    value = r.data >> (8 * addr[2:0]);
    case (bytes)
      1: value = signed_load ? {{56{value[7]}}, value[7:0]} : {56'h0, value[7:0]};
      2: value = signed_load ? {{48{value[15]}}, value[15:0]} : {48'h0, value[15:0]};
      4: value = nan_box ? {32'hFFFF_FFFF, value[31:0]} : signed_load ? {{32{value[31]}}, value[31:0]} :
          {32'h0, value[31:0]};
      default: ;
    endcase
    if (trc_rd_data_i[64*s+:64] != value) begin
      $error("jc_trace_monitor: cycle %0d hart %0d I/O load at %h returned %h, its AXI read gave %h",
             cycle, h, addr, trc_rd_data_i[64*s+:64], value);
      mismatch = 1'b1;
    end
  endfunction

  function automatic void check_slot(int s);
    int h;
    int result;
    h = int'(trc_hart_i[s]);
    if (!slot_well_formed(s, h)) begin
      mismatch = 1'b1;
      return;
    end
    if (log_fd != 0) log_slot(s, h);
    result = jc_ref_check(
        h,
        trc_pc_i[64*s+:64],
        int'(trc_insn_i[32*s+:32]),
        int'(trc_trap_i[s]),
        int'(trc_intr_i[s]),
        int'(trc_cause_i[6*s+:6]),
        trc_tval_i[64*s+:64],
        int'(trc_rd_we_i[s]),
        int'(trc_rd_fp_i[s]),
        int'(trc_rd_i[5*s+:5]),
        trc_rd_data_i[64*s+:64],
        int'(trc_st_valid_i[s]),
        trc_st_addr_i[64*s+:64],
        int'(trc_st_mask_i[8*s+:8]),
        trc_st_data_i[64*s+:64],
        int'(trc_fflags_i[5*s+:5])
    );
    if (result != 0) begin
      mismatch = 1'b1;
      $error("trace mismatch: program %s seed %0d cycle %0d hart %0d slot %0d expected %s seen %s",
             elf_name[h], seed, cycle, h, s, jc_ref_last_error(), slot_text(s));
      if (log_fd != 0) $fflush(log_fd);
      $finish;
    end
    check_io_load(s, h);
    note_slot_kind(jc_ref_last_info());
    if (trc_trap_i[s] && !trc_intr_i[s] && trc_cause_i[6*s+:6] == CAUSE_POISON) begin
      longint paddr;
      longint pte;
      int walk_kind;
      if (jc_ref_last_load(paddr) == 1) begin
        poison_line[longint'(line_of(PADDR_W'(paddr)))] = 1'b1;
        if ((trc_tval_i[64*s+:64] >> 12) != (longint'(paddr) >> 12))
          poison_line_moved[longint'(line_of(PADDR_W'(paddr)))] = 1'b1;
      end
      walk_kind = jc_ref_last_walk_poison(pte);
      if (walk_kind != 0) walk_poison_line[longint'(line_of(PADDR_W'(pte)))] = walk_kind;
      poison_traps++;
      $display("jc_trace_monitor: cause 24 at pc %h tval %h, physical address %h, hart %0d, cycle %0d",
               trc_pc_i[64*s+:64], trc_tval_i[64*s+:64], paddr, h, cycle);
    end
    last_pc[h] = trc_pc_i[64*s+:64];
    if (trc_trap_i[s]) begin
      traps[h]++;
      if (trc_intr_i[s]) interrupts[h]++;
    end else begin
      instret[h]++;
    end
    if (trc_st_valid_i[s] && !trc_trap_i[s]) record_store(s, h);
  endfunction

  // Kinds of checked slots that the cover points below count, for one cycle
  localparam int INFO_FP = 0;
  localparam int INFO_FP_LOAD = 1;
  localparam int INFO_FP_STORE = 2;
  localparam int INFO_IO = 3;
  localparam int INFO_PRIV_LSB = 4;
  localparam int INFO_SV39 = 6;
  localparam int INFO_FP_SHARED = 7;
  localparam int INFO_SC_OTHER = 8;
  localparam int INFO_BUS_LSB = 9;
  localparam int PRIV_S = 1;
  localparam int PRIV_U = 0;
  bit seen_fp_s_sv39;
  bit seen_fp_u_sv39;
  bit seen_fp_io_load;
  bit seen_fp_io_store;
  bit seen_fp_shared_load;
  bit seen_sc_fail_other;
  bit [5:0] seen_bus_fault;

  function automatic void clear_seen();
    seen_fp_s_sv39 = 1'b0;
    seen_fp_u_sv39 = 1'b0;
    seen_fp_io_load = 1'b0;
    seen_fp_io_store = 1'b0;
    seen_fp_shared_load = 1'b0;
    seen_sc_fail_other = 1'b0;
    seen_bus_fault = '0;
  endfunction

  function automatic void note_slot_kind(int info);
    logic [31:0] bits;
    int priv;
    bits = 32'(info);
    priv = int'(bits[INFO_PRIV_LSB+:2]);
    if (bits[INFO_FP] && bits[INFO_SV39] && priv == PRIV_S) seen_fp_s_sv39 = 1'b1;
    if (bits[INFO_FP] && bits[INFO_SV39] && priv == PRIV_U) seen_fp_u_sv39 = 1'b1;
    if (bits[INFO_FP_LOAD] && bits[INFO_IO]) seen_fp_io_load = 1'b1;
    if (bits[INFO_FP_STORE] && bits[INFO_IO]) seen_fp_io_store = 1'b1;
    if (bits[INFO_FP_SHARED]) seen_fp_shared_load = 1'b1;
    if (bits[INFO_SC_OTHER]) seen_sc_fail_other = 1'b1;
    seen_bus_fault[int'(bits[INFO_BUS_LSB+:3])] = 1'b1;
  endfunction

  // Adds this cycle to each running hart's histogram of commit slots
  function automatic void count_commits();
    int n[NUM_HARTS];
    for (int h = 0; h < NUM_HARTS; h++) n[h] = 0;
    for (int s = 0; s < SLOTS; s++)
    if (trc_valid_i[s] && !trc_trap_i[s] && int'(trc_hart_i[s]) < NUM_HARTS) n[trc_hart_i[s]]++;
    for (int h = 0; h < NUM_HARTS; h++) if (!done[h]) commit_hist[h][n[h]]++;
  endfunction

  // Reset values until the third edge that samples rst_ni high
  int released;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
      clear_seen();
      released = 0;
    end else if (released < 3) begin
      released++;
      if (trc_valid_i !== '0) begin
        $error("jc_trace_monitor: trace valid %b in reset", trc_valid_i);
        mismatch = 1'b1;
      end
    end else begin
      cycle++;
      if ($isunknown(trc_valid_i)) begin
        $error("jc_trace_monitor: cycle %0d trace valid unknown (%b)", cycle, trc_valid_i);
        mismatch = 1'b1;
      end else if (!mismatch) begin
        clear_seen();
        count_commits();
        for (int s = 0; s < SLOTS; s++) if (trc_valid_i[s] && !mismatch) check_slot(s);
        if (trc_valid_i != 0) last_commit_cycle = cycle;
        for (int h = 0; h < NUM_HARTS; h++) instret_history[h][cycle%HISTORY] = instret[h];
      end
    end
  end

  final if (log_fd != 0) $fclose(log_fd);

  // Cover points of checked slots, each taken in the cycle after its slot
  cp_fp_s_sv39 :
  cover property (@(posedge clk_i) seen_fp_s_sv39);

  cp_fp_u_sv39 :
  cover property (@(posedge clk_i) seen_fp_u_sv39);

  cp_fp_io_load :
  cover property (@(posedge clk_i) seen_fp_io_load);

  cp_fp_io_store :
  cover property (@(posedge clk_i) seen_fp_io_store);

  cp_rvwmo_fp_load :
  cover property (@(posedge clk_i) seen_fp_shared_load);

  cp_sc_fail_other_hart :
  cover property (@(posedge clk_i) seen_sc_fail_other);

  cp_bus_err_fetch :
  cover property (@(posedge clk_i) seen_bus_fault[1]);

  cp_bus_err_load :
  cover property (@(posedge clk_i) seen_bus_fault[2]);

  cp_bus_err_io_load :
  cover property (@(posedge clk_i) seen_bus_fault[3]);

  cp_bus_err_walk :
  cover property (@(posedge clk_i) seen_bus_fault[4]);

  cp_bus_err_atomic :
  cover property (@(posedge clk_i) seen_bus_fault[5]);

endmodule
