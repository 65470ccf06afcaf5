// AXI4 model of the private L2 and memory

module jc_axi_mem
  import jc_tb_pkg::*;
  import jc_dpi_pkg::*;
#(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Write address
    input logic [AXI_ID_W-1:0] axi_awid_i,
    input logic [AXI_ADDR_W-1:0] axi_awaddr_i,
    input logic [AXI_LEN_W-1:0] axi_awlen_i,
    input logic [2:0] axi_awsize_i,
    input logic [1:0] axi_awburst_i,
    input logic axi_awlock_i,
    input logic [3:0] axi_awcache_i,
    input logic [2:0] axi_awprot_i,
    input logic axi_awvalid_i,
    output logic axi_awready_o,

    // Write data
    input logic [AXI_DATA_W-1:0] axi_wdata_i,
    input logic [AXI_STRB_W-1:0] axi_wstrb_i,
    input logic axi_wlast_i,
    input logic axi_wvalid_i,
    output logic axi_wready_o,

    // Write response
    output logic [AXI_ID_W-1:0] axi_bid_o,
    output logic [1:0] axi_bresp_o,
    output logic axi_bvalid_o,
    input logic axi_bready_i,

    // Read address
    input logic [AXI_ID_W-1:0] axi_arid_i,
    input logic [AXI_ADDR_W-1:0] axi_araddr_i,
    input logic [AXI_LEN_W-1:0] axi_arlen_i,
    input logic [2:0] axi_arsize_i,
    input logic [1:0] axi_arburst_i,
    input logic axi_arlock_i,
    input logic [3:0] axi_arcache_i,
    input logic [2:0] axi_arprot_i,
    input logic axi_arvalid_i,
    output logic axi_arready_o,

    // Read data
    output logic [AXI_ID_W-1:0] axi_rid_o,
    output logic [AXI_DATA_W-1:0] axi_rdata_o,
    output logic [1:0] axi_rresp_o,
    output logic axi_rlast_o,
    output logic axi_rvalid_o,
    input logic axi_rready_i
);

  localparam int W_AHEAD = 2;
  localparam int WATCH_N = 4;

  // Settings
  longint unsigned memlat = plus_dec("memlat", 300);
  longint unsigned l2_lat = plus_dec("axi_l2_lat", 14);
  longint unsigned io_lat = plus_dec("axi_io_lat", 20);
  longint unsigned jitter = plus_dec("axi_jitter", 0);
  longint unsigned bp_pct = plus_dec("axi_bp", 0);
  longint unsigned gap_pct = plus_dec("axi_gap", plus_dec("axi_bp", 0));
  longint unsigned l2_lines = plus_dec("axi_l2_lines", 8192);
  longint unsigned max_rd = plus_dec("axi_max_rd", 64);
  longint unsigned max_wr = plus_dec("axi_max_wr", 32);
  longint unsigned post_reset_ready = plus_dec("axi_post_reset_ready", 16);
  bit aw_after_w = plus_dec("axi_aw_after_w", 0) != 0;
  bit ready_in_reset = $test$plusargs("axi_ready_in_reset");
  logic [PADDR_W-1:0] slverr_lo = PADDR_W'(plus_hex("axi_slverr_lo", 0));
  logic [PADDR_W-1:0] slverr_hi = PADDR_W'(plus_hex("axi_slverr_hi", 0));
  logic [PADDR_W-1:0] decerr_lo = PADDR_W'(plus_hex("axi_decerr_lo", 0));
  logic [PADDR_W-1:0] decerr_hi = PADDR_W'(plus_hex("axi_decerr_hi", 0));
  logic [PADDR_W-1:0] wr_slverr_lo = PADDR_W'(plus_hex("axi_wr_slverr_lo", 0));
  logic [PADDR_W-1:0] wr_slverr_hi = PADDR_W'(plus_hex("axi_wr_slverr_hi", 0));
  logic [PADDR_W-1:0] wr_decerr_lo = PADDR_W'(plus_hex("axi_wr_decerr_lo", 0));
  logic [PADDR_W-1:0] wr_decerr_hi = PADDR_W'(plus_hex("axi_wr_decerr_hi", 0));
  logic [PADDR_W-1:0] io_count_lo = PADDR_W'(plus_hex("axi_io_count_lo", 0));
  logic [PADDR_W-1:0] io_count_hi = PADDR_W'(plus_hex("axi_io_count_hi", 0));
  logic [PADDR_W-1:0] fixlat_lo = PADDR_W'(plus_hex("axi_lat_lo", 0));
  logic [PADDR_W-1:0] fixlat_hi = PADDR_W'(plus_hex("axi_lat_hi", 0));
  longint unsigned fixlat = plus_dec("axi_lat", plus_dec("memlat", 300));
  logic [PADDR_W-1:0] fixlat_count_addr = PADDR_W'(plus_hex("axi_lat_count", 0));
  logic [PADDR_W-1:0] b_hold_lo = PADDR_W'(plus_hex("axi_b_hold_lo", 0));
  logic [PADDR_W-1:0] b_hold_hi = PADDR_W'(plus_hex("axi_b_hold_hi", 0));
  longint unsigned b_hold = plus_dec("axi_b_hold", 0);

  // Lines whose first read alone ends with SLVERR
  logic [PADDR_W-1:0] once_lo = PADDR_W'(plus_hex("axi_slverr_once_lo", 0));
  logic [PADDR_W-1:0] once_hi = PADDR_W'(plus_hex("axi_slverr_once_hi", 0));
  bit once_failed[longint unsigned];
  longint unsigned stat_once_errors = 0;

  // State
  jc_rng rng = new(plus_seed(), 64'h41);
  longint unsigned cycle;
  longint unsigned seq;
  int post_reset;
  logic [7:0] io_count = 8'h00;
  jc_axi_txn rd_q[AXI_IDS][$];
  jc_axi_txn aw_q[$];
  jc_axi_txn wr_q[AXI_IDS][$];
  jc_axi_txn b_q[AXI_IDS][$];
  logic [AXI_DATA_W-1:0] w_data[$];
  logic [AXI_STRB_W-1:0] w_strb[$];
  int w_burst_beats[$];
  int w_cur_beats;
  int rd_count;
  int wr_count;
  int io_wr_count;
  int wb_count;
  int data_rd_count;
  int insn_rd_count;
  int io_rd_count;
  int data_rd_line[longint unsigned];
  longint unsigned aw_total;
  longint unsigned w_bursts_total;
  jc_axi_txn r_cur;
  jc_axi_txn b_cur;

  // Outputs for the next cycle
  logic b_valid_n;
  logic r_valid_n;
  logic ar_ready_n;
  logic aw_ready_n;
  logic w_ready_n;

  // Write-backs between AW and B, per line
  int wb_open[longint unsigned];

  // L2 presence, and the lines it evicted for the back-invalidate source
  longint unsigned evicted[$];
  bit l2_has[longint unsigned];
  int l2_index[longint unsigned];
  longint unsigned l2_keys[$];

  // Addresses watched by the testbench (tohost)
  logic [PADDR_W-1:0] watch_addr[WATCH_N] = '{default: '1};
  bit watch_seen[WATCH_N] = '{default: 1'b0};
  logic [63:0] watch_data[WATCH_N] = '{default: '0};

  // Writes of the program's mailbox region, in the order performed, for the testbench
  logic [PADDR_W-1:0] mbox_lo = '1;
  logic [PADDR_W-1:0] mbox_hi = '0;
  logic [PADDR_W-1:0] mbox_addr[$];
  logic [63:0] mbox_data[$];

  // Lines that a second agent holds, with the word it wrote there, given back on the next read
  logic [63:0] agent_word[longint unsigned];
  logic [PADDR_W-1:0] agent_addr[longint unsigned];
  longint unsigned stat_agent_recalls = 0;

  // Reads of the fixed-latency region between AR and their last beat, and the L1D line reads
  // among them, with the most of those open after the handshakes of any edge
  int fixlat_open = 0;
  int fixlat_data_open = 0;
  int fixlat_data_peak = 0;
  longint unsigned fixlat_data_peak_cycle = 0;

  // B responses per line, to see a write-back that follows the B of an earlier one at once
  localparam longint unsigned WB_AFTER_B_CYCLES = 64;
  longint unsigned last_b[longint unsigned];
  bit last_b_held[longint unsigned];
  longint unsigned stat_wb_after_held_b = 0;
  bit wb_after_held_b = 1'b0;

  // Statistics, read by tests
  longint unsigned stat_reads = 0;
  longint unsigned stat_writes = 0;
  longint unsigned stat_l2_hits = 0;
  longint unsigned stat_l2_misses = 0;
  longint unsigned stat_reorders = 0;
  longint unsigned stat_interleaves = 0;
  longint unsigned stat_stalls = 0;
  longint unsigned stat_err_resps = 0;
  longint unsigned stat_err_since_reset = 0;
  longint unsigned stat_contract_errors = 0;

  initial begin
    if (memlat < 1) memlat = 1;
    if (l2_lat < 1) l2_lat = 1;
    if (io_lat < 1) io_lat = 1;
    if (fixlat < 1) fixlat = 1;
    $display("jc_axi_mem: memlat %0d l2 hit %0d io %0d jitter %0d backpressure %0d%% gaps %0d%%",
             memlat, l2_lat, io_lat, jitter, bp_pct, gap_pct);
  end

  function automatic void contract(string msg);
    stat_contract_errors++;
    $error("jc_axi_mem: contract: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic logic [1:0] region_resp(logic [PADDR_W-1:0] addr);
    if (addr >= slverr_lo && addr < slverr_hi) return AXI_RESP_SLVERR;
    if (addr >= decerr_lo && addr < decerr_hi) return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  // Writes also fail in the write-only windows
  function automatic logic [1:0] write_resp(logic [PADDR_W-1:0] addr);
    if (addr >= wr_slverr_lo && addr < wr_slverr_hi) return AXI_RESP_SLVERR;
    if (addr >= wr_decerr_lo && addr < wr_decerr_hi) return AXI_RESP_DECERR;
    return region_resp(addr);
  endfunction

  function automatic bit write_fails(logic [PADDR_W-1:0] addr);
    return write_resp(addr) != AXI_RESP_OKAY;
  endfunction

  function automatic logic [1:0] burst_resp(jc_axi_txn t, bit is_write);
    logic [1:0] resp;
    resp = AXI_RESP_OKAY;
    for (int i = 0; i <= t.len; i++) begin
      logic [1:0] r;
      r = is_write ? write_resp(t.beat_addr(i)) : region_resp(t.beat_addr(i));
      if (r != AXI_RESP_OKAY && resp == AXI_RESP_OKAY) resp = r;
    end
    return resp;
  endfunction

  // Checks a burst against the shapes and attributes of the specification
  function automatic void check_shape(jc_axi_txn t, bit is_write, bit lock);
    string kind;
    kind = is_write ? "AW" : "AR";
    if (lock) contract($sformatf("%s %h with lock set", kind, t.addr));
    if (t.burst != AXI_BURST_INCR)
      contract($sformatf("%s %h burst type %0d is not INCR", kind, t.addr, t.burst));
    if (is_io(t.addr)) begin
      if (t.len != 0 || t.size > 3)
        contract($sformatf(
                 "%s I/O %h len %0d size %0d is not one beat of at most 8 bytes",
                 kind,
                 t.addr,
                 t.len,
                 t.size
                 ));
      if ((t.addr & ((PADDR_W'(1) << t.size) - 1)) != 0)
        contract($sformatf("%s I/O %h is not aligned to size %0d", kind, t.addr, t.size));
      if (t.cache != AXI_CACHE_IO)
        contract($sformatf("%s I/O %h with cache %b", kind, t.addr, t.cache));
      if (!is_write && t.prot[2]) contract($sformatf("instruction read of I/O address %h", t.addr));
      else if (t.prot != 0) contract($sformatf("%s I/O %h with prot %b", kind, t.addr, t.prot));
    end else begin
      if (t.len != AXI_BEATS_PER_LINE - 1 || t.size != 4 || t.addr[LINE_OFF_W-1:0] != 0)
        contract($sformatf("%s %h len %0d size %0d is not a line burst", kind, t.addr, t.len, t.size
                 ));
      if (t.cache != AXI_CACHE_LINE)
        contract($sformatf("%s line %h with cache %b", kind, t.addr, t.cache));
      if (t.prot != 0 && (is_write || t.prot != AXI_PROT_INSN))
        contract($sformatf("%s line %h with prot %b", kind, t.addr, t.prot));
    end
  endfunction

  // Counts a read against the limits and ordering rules, or takes it off
  function automatic void count_read(jc_axi_txn t, int delta);
    longint unsigned line;
    line = longint'(line_of(t.addr));
    if (is_io(t.addr)) begin
      io_rd_count += delta;
      if (delta > 0 && io_rd_count > AXI_IO_READS_MAX)
        contract($sformatf("I/O read %h while another I/O read is open", t.addr));
      if (delta > 0 && NUM_HARTS == 1 && io_wr_count != 0)
        contract($sformatf("I/O read %h while an I/O write waits for B", t.addr));
    end else if (t.prot[2]) begin
      insn_rd_count += delta;
      if (delta > 0 && insn_rd_count > NUM_HARTS)
        contract($sformatf(
                 "instruction read %h with %0d instruction reads open", t.addr, insn_rd_count - 1));
    end else begin
      data_rd_count += delta;
      if (delta > 0 && data_rd_count > MSHR_N)
        contract($sformatf("data read %h with %0d data reads open", t.addr, data_rd_count - 1));
      if (delta > 0 && data_rd_line.exists(line))
        contract($sformatf("second data read of line %h", t.addr));
      if (delta > 0) data_rd_line[line] = 1;
      else data_rd_line.delete(line);
    end
  endfunction

  // L2 presence model
  function automatic bit l2_lookup(longint unsigned line, bit install = 1'b1);
    int victim;
    longint unsigned last;
    if (l2_has.exists(line)) return 1'b1;
    if (!install) return 1'b0;
    l2_has[line]   = 1'b1;
    l2_index[line] = l2_keys.size();
    l2_keys.push_back(line);
    if (longint'(l2_keys.size()) > longint'(l2_lines)) begin
      victim = rng.below(l2_keys.size());
      last   = l2_keys[l2_keys.size()-1];
      evicted.push_back(l2_keys[victim]);
      l2_has.delete(l2_keys[victim]);
      l2_index.delete(l2_keys[victim]);
      if (victim != l2_keys.size() - 1) begin
        l2_keys[victim] = last;
        l2_index[last]  = victim;
      end
      void'(l2_keys.pop_back());
    end
    return 1'b0;
  endfunction

  // A read answered with an error does not bring its line into the L2
  function automatic longint unsigned read_latency(jc_axi_txn t);
    if (t.addr >= fixlat_lo && t.addr < fixlat_hi) return fixlat;
    if (is_io(t.addr)) return io_lat;
    if (l2_lookup(longint'(line_of(t.addr)), t.resp == AXI_RESP_OKAY)) begin
      stat_l2_hits++;
      return l2_lat;
    end
    stat_l2_misses++;
    return memlat;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_chunk(logic [PADDR_W-1:0] addr);
    longint unsigned base;
    base = longint'(addr) & ~longint'(AXI_BEAT_BYTES - 1);
    return {jc_mem_read64(base + 8), jc_mem_read64(base)};
  endfunction

  // Accepts a read burst
  function automatic void accept_ar();
    jc_axi_txn t;
    longint unsigned line;
    t = new();
    t.id = axi_arid_i;
    t.addr = axi_araddr_i;
    t.len = int'(axi_arlen_i);
    t.size = int'(axi_arsize_i);
    t.burst = axi_arburst_i;
    t.cache = axi_arcache_i;
    t.prot = axi_arprot_i;
    t.seq = seq++;
    t.accept_cycle = cycle;
    t.beat = 0;
    check_shape(t, 1'b0, axi_arlock_i);
    count_read(t, 1);
    line = longint'(line_of(t.addr));
    if (!is_io(t.addr) && wb_open.exists(line))
      contract($sformatf("read of line %h while its write-back waits for B", t.addr));
    t.resp = burst_resp(t, 1'b0);

    // Fail the first read of a line in the one-shot window, and no later one
    if (t.resp == AXI_RESP_OKAY && t.addr >= once_lo && t.addr < once_hi && !once_failed.exists(line)) begin
      once_failed[line] = 1'b1;
      t.resp = AXI_RESP_SLVERR;
      stat_once_errors++;
      $display("jc_axi_mem: cycle %0d: first read of line %h fails once with SLVERR", cycle, t.addr);
    end else if (t.addr >= once_lo && t.addr < once_hi) begin
      $display("jc_axi_mem: cycle %0d: read of line %h after its one-shot failure", cycle, t.addr);
    end
    t.due = cycle + read_latency(t) + rng.below(int'(jitter) + 1);

    // The L2 takes a line back from the second agent before it answers a read of it
    if (!is_io(t.addr) && agent_word.exists(line)) begin
      jc_mem_write64(longint'(agent_addr[line]), longint'(agent_word[line]), 8'hFF);
      jc_ref_mem_write64(longint'(agent_addr[line]), longint'(agent_word[line]));
      $display("jc_axi_mem: cycle %0d: read of line %h takes it back from the second agent, which wrote %h at %h",
               cycle, t.addr, agent_word[line], agent_addr[line]);
      agent_word.delete(line);
      agent_addr.delete(line);
      stat_agent_recalls++;
    end
    for (int i = 0; i <= t.len; i++) begin
      if (t.resp != AXI_RESP_OKAY) begin
        t.data.push_back({rng.next(), rng.next()});
      end else if (fixlat_count_addr != 0 && is_io(t.addr) && (t.addr & ~PADDR_W'(7)) == fixlat_count_addr) begin

        // Reads of the count word see the reads of the fixed-latency region open at this AR
        t.data.push_back({2{64'(fixlat_open)}});
      end else if (t.addr >= io_count_lo && t.addr < io_count_hi) begin
        logic [AXI_DATA_W-1:0] d;

        // Reads of the counting window see a new value each time
        for (int b = 0; b < AXI_BEAT_BYTES; b++) d[8*b+:8] = io_count + 8'(b);
        io_count = io_count + 8'h11;
        t.data.push_back(d);
      end else begin
        t.data.push_back(read_chunk(t.beat_addr(i)));
      end
    end
    rd_q[t.id].push_back(t);
    rd_count++;
    stat_reads++;
    if (t.addr >= fixlat_lo && t.addr < fixlat_hi) begin
      fixlat_open++;
      if (!is_io(t.addr) && !t.prot[2]) fixlat_data_open++;
      $display("jc_axi_mem: cycle %0d: read of %h in the slow region, answered from cycle %0d", cycle, t.addr,
               t.due);
    end
  endfunction

  // Accepts a write address
  function automatic void accept_aw();
    jc_axi_txn t;
    longint unsigned line;
    t = new();
    t.id = axi_awid_i;
    t.addr = axi_awaddr_i;
    t.len = int'(axi_awlen_i);
    t.size = int'(axi_awsize_i);
    t.burst = axi_awburst_i;
    t.cache = axi_awcache_i;
    t.prot = axi_awprot_i;
    t.seq = seq++;
    t.accept_cycle = cycle;
    t.beat = 0;
    check_shape(t, 1'b1, axi_awlock_i);
    line = longint'(line_of(t.addr));
    aw_total++;
    if (is_io(t.addr)) begin
      if (t.id != AXI_IO_WRITE_ID) contract($sformatf("I/O write %h with AWID %0d", t.addr, t.id));
      io_wr_count++;
      if (io_wr_count > AXI_IO_WRITES_MAX)
        contract($sformatf("I/O write %h with %0d I/O writes open", t.addr, io_wr_count - 1));
    end else begin
      if (t.id >= AXI_WB_IDS) contract($sformatf("write-back %h with AWID %0d", t.addr, t.id));
      wb_count++;
      if (wb_count > WBB_N)
        contract($sformatf("write-back %h with %0d write-backs open", t.addr, wb_count - 1));
      if (wb_open.exists(line))
        contract($sformatf("second write-back of line %h while an earlier one waits for B", t.addr
                 ));
      if (t.addr >= b_hold_lo && t.addr < b_hold_hi)
        $display("jc_axi_mem: cycle %0d: write-back of line %h in the hold region%s", cycle, t.addr,
                 last_b.exists(line) ? $sformatf(", %0d cycles after the last B of the line", cycle - last_b[line]) : "");
      wb_after_held_b = last_b.exists(line) && last_b_held[line] && cycle - last_b[line] <= WB_AFTER_B_CYCLES;
      if (wb_after_held_b) begin
        stat_wb_after_held_b++;
        $display("jc_axi_mem: cycle %0d: write-back of line %h %0d cycles after the held B of the last one",
                 cycle, t.addr, cycle - last_b[line]);
      end
      wb_open[line] = wb_open.exists(line) ? wb_open[line] + 1 : 1;
    end
    aw_q.push_back(t);
    wr_count++;
    stat_writes++;
  endfunction

  // W data never comes before the cycle in which its write's AWVALID goes high
  function automatic void check_w_order();
    if (w_cur_beats == 0 && w_bursts_total >= aw_total + longint'(axi_awvalid_i))
      contract(
          $sformatf(
          "W beat before its write's AWVALID (%0d writes, %0d W bursts)", aw_total, w_bursts_total
          ));
  endfunction

  function automatic void accept_w();
    w_data.push_back(axi_wdata_i);
    w_strb.push_back(axi_wstrb_i);
    w_cur_beats++;
    if (axi_wlast_i) begin
      w_burst_beats.push_back(w_cur_beats);
      w_cur_beats = 0;
      w_bursts_total++;
    end else if (w_cur_beats > 256) begin
      contract("write burst longer than 256 beats");
    end
  endfunction

  // Joins write addresses with their data in order
  function automatic void pair_writes();
    jc_axi_txn t;
    int beats;
    while (aw_q.size() != 0 && w_burst_beats.size() != 0) begin
      t = aw_q.pop_front();
      beats = w_burst_beats.pop_front();
      if (beats != t.len + 1)
        contract($sformatf(
                 "write %h: WLAST on beat %0d of a %0d-beat burst", t.addr, beats, t.len + 1));
      for (int i = 0; i < beats; i++) begin
        logic [AXI_DATA_W-1:0] d;
        logic [AXI_STRB_W-1:0] s;
        logic [AXI_STRB_W-1:0] lanes;
        logic [PADDR_W-1:0] a;
        d = w_data.pop_front();
        s = w_strb.pop_front();
        a = t.beat_addr(i);
        lanes = AXI_STRB_W'(((1 << (1 << t.size)) - 1) << (a[3:0] & ~4'((1 << t.size) - 1)));
        if (!is_io(t.addr) && s != '1)
          contract($sformatf("write-back %h beat %0d strobes %h not all set", t.addr, i, s));
        if (is_io(t.addr) && s != lanes)
          contract($sformatf("I/O write %h strobes %h, the access's bytes are %h", t.addr, s, lanes
                   ));
        if (i <= t.len) begin
          t.data.push_back(d);
          t.strb.push_back(s);
        end
      end
      t.resp = burst_resp(t, 1'b1);
      t.due  = cycle + (is_io(t.addr) ? io_lat : l2_lat) + rng.below(int'(jitter) + 1);

      // Writes of the hold region are performed and answered late
      t.held = t.addr >= b_hold_lo && t.addr < b_hold_hi;
      if (t.held) t.due += b_hold;
      wr_q[t.id].push_back(t);
    end
  endfunction

  function automatic void perform(jc_axi_txn t);
    if (t.resp != AXI_RESP_OKAY) return;
    if (!is_io(t.addr)) void'(l2_lookup(longint'(line_of(t.addr))));
    for (int i = 0; i < t.data.size(); i++) begin
      longint unsigned base;
      base = longint'(t.beat_addr(i)) & ~longint'(AXI_BEAT_BYTES - 1);
      for (int half = 0; half < AXI_BEAT_BYTES / 8; half++) begin
        logic [ 7:0] s8;
        logic [63:0] d64;
        s8  = t.strb[i][8*half+:8];
        d64 = t.data[i][64*half+:64];
        if (s8 != 0) begin
          jc_mem_write64(base + 8 * half, d64, byte'(s8));
          if (base + 8 * half >= longint'(mbox_lo) && base + 8 * half < longint'(mbox_hi)) begin
            mbox_addr.push_back(PADDR_W'(base + 8 * half));
            mbox_data.push_back(jc_mem_read64(base + 8 * half));
          end
          for (int w = 0; w < WATCH_N; w++)
          if ((longint'(watch_addr[w]) & ~longint'(7)) == base + 8 * half) begin
            watch_seen[w] = 1'b1;
            watch_data[w] = jc_mem_read64(base + 8 * half);
          end
        end
      end
    end
  endfunction

  // Performs writes in order per ID, in random order across IDs
  function automatic void perform_writes();
    int ready_ids[$];
    int pick;
    jc_axi_txn t;
    for (int id = 0; id < AXI_IDS; id++)
    if (wr_q[id].size() != 0 && wr_q[id][0].due <= cycle + 1) ready_ids.push_back(id);
    for (int n = 0; n < 2 && ready_ids.size() != 0; n++) begin
      pick = rng.below(ready_ids.size());
      t = wr_q[ready_ids[pick]].pop_front();
      perform(t);
      b_q[t.id].push_back(t);
      ready_ids.delete(pick);
    end
  endfunction

  function automatic void retire_b(jc_axi_txn t);
    longint unsigned line;
    line = longint'(line_of(t.addr));
    if (t.resp != AXI_RESP_OKAY) begin
      stat_err_resps++;
      stat_err_since_reset++;
    end
    if (is_io(t.addr)) begin
      io_wr_count--;
    end else begin
      last_b[line] = cycle;
      last_b_held[line] = t.held;
      wb_count--;
      if (wb_open.exists(line)) begin
        wb_open[line] = wb_open[line] - 1;
        if (wb_open[line] == 0) wb_open.delete(line);
      end
    end
    wr_count--;
  endfunction

  function automatic void drive_b();
    int ids[$];
    b_valid_n = axi_bvalid_o && !axi_bready_i;
    if (b_valid_n) return;
    b_cur = null;
    if (post_reset == 0 && rng.chance(int'(gap_pct))) return;
    for (int id = 0; id < AXI_IDS; id++) if (b_q[id].size() != 0) ids.push_back(id);
    if (ids.size() == 0) return;
    b_cur = b_q[ids[rng.below(ids.size())]].pop_front();
    b_valid_n = 1'b1;
  endfunction

  function automatic void drive_r();
    int ids[$];
    jc_axi_txn t;
    r_valid_n = axi_rvalid_o && !axi_rready_i;
    if (r_valid_n) return;
    r_cur = null;
    if (post_reset == 0 && rng.chance(int'(gap_pct))) return;
    for (int id = 0; id < AXI_IDS; id++)
    if (rd_q[id].size() != 0 && rd_q[id][0].due <= cycle + 1) ids.push_back(id);
    if (ids.size() == 0) return;
    t = rd_q[ids[rng.below(ids.size())]][0];

    // Count interleaved beats and overtaken requests
    for (int id = 0; id < AXI_IDS; id++)
    if (id != int'(t.id) && rd_q[id].size() != 0) begin
      if (rd_q[id][0].beat != 0) stat_interleaves++;
      if (t.beat == 0 && rd_q[id][0].seq < t.seq) stat_reorders++;
    end

    r_cur = t;
    r_valid_n = 1'b1;
  endfunction

  function automatic void r_done();
    jc_axi_txn t;
    t = r_cur;
    t.beat++;
    if (t.beat > t.len) begin
      void'(rd_q[t.id].pop_front());
      if (t.resp != AXI_RESP_OKAY) begin
        stat_err_resps++;
        stat_err_since_reset++;
      end
      if (is_io(t.addr)) begin
        io_read_t r;
        r.addr = t.addr;
        r.size = 1 << t.size;
        r.data = t.data[0][64*t.addr[3]+:64];
        r.resp = t.resp;
        io_reads.push_back(r);
      end
      count_read(t, -1);
      rd_count--;
      if (t.addr >= fixlat_lo && t.addr < fixlat_hi) begin
        fixlat_open--;
        if (!is_io(t.addr) && !t.prot[2]) fixlat_data_open--;
      end
    end
  endfunction

  function automatic void drive_ready();
    bit stall;
    int w_started;
    if (post_reset != 0) begin
      ar_ready_n = 1'b1;
      aw_ready_n = 1'b1;
      w_ready_n  = 1'b1;
      return;
    end
    w_started = w_burst_beats.size() + (w_cur_beats != 0 ? 1 : 0);
    stall = rng.chance(int'(bp_pct));
    ar_ready_n = !stall && rd_count < int'(max_rd);
    stat_stalls += longint'(stall);
    stall = rng.chance(int'(bp_pct));
    aw_ready_n = !stall && wr_count < int'(max_wr) && (!aw_after_w || w_started > aw_q.size());
    stat_stalls += longint'(stall);
    stall = rng.chance(int'(bp_pct));
    w_ready_n = !stall && (w_burst_beats.size() < aw_q.size() + W_AHEAD);
    stat_stalls += longint'(stall);
  endfunction

  function automatic void clear_state();
    for (int id = 0; id < AXI_IDS; id++) begin
      rd_q[id].delete();
      wr_q[id].delete();
      b_q[id].delete();
    end
    aw_q.delete();
    w_data.delete();
    w_strb.delete();
    w_burst_beats.delete();
    wb_open.delete();
    w_cur_beats = 0;
    rd_count = 0;
    fixlat_open = 0;
    fixlat_data_open = 0;
    wr_count = 0;
    io_wr_count = 0;
    wb_count = 0;
    data_rd_count = 0;
    insn_rd_count = 0;
    io_rd_count = 0;
    data_rd_line.delete();
    aw_total = 0;
    w_bursts_total = 0;
    r_cur = null;
    b_cur = null;
    seq = 0;
    io_reads.delete();
  endfunction

  // The L2 side is reset with the core, so nothing from before a reset is answered
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
      cycle = 0;
      stat_err_since_reset = 0;
      post_reset = int'(post_reset_ready);
      axi_awready_o <= ready_in_reset;
      axi_wready_o <= ready_in_reset;
      axi_arready_o <= ready_in_reset;
      axi_bvalid_o <= 1'b0;
      axi_bid_o <= '0;
      axi_bresp_o <= '0;
      axi_rvalid_o <= 1'b0;
      axi_rid_o <= '0;
      axi_rdata_o <= '0;
      axi_rresp_o <= '0;
      axi_rlast_o <= 1'b0;
    end else begin
      cycle++;
      wb_after_held_b = 1'b0;

      // Handshakes of this edge
      if (axi_wvalid_i) check_w_order();
      if (axi_awvalid_i && axi_awready_o) accept_aw();
      if (axi_wvalid_i && axi_wready_o) accept_w();
      if (axi_arvalid_i && axi_arready_o) accept_ar();
      if (axi_rvalid_o && axi_rready_i) r_done();
      if (axi_bvalid_o && axi_bready_i) retire_b(b_cur);
      pair_writes();
      perform_writes();

      // Keep the most L1D reads of the slow region open at once
      if (fixlat_data_open > fixlat_data_peak) begin
        fixlat_data_peak = fixlat_data_open;
        fixlat_data_peak_cycle = cycle;
      end

      // Outputs for the next cycle
      drive_r();
      drive_b();
      drive_ready();
      if (post_reset != 0) post_reset--;
      axi_arready_o <= ar_ready_n;
      axi_awready_o <= aw_ready_n;
      axi_wready_o  <= w_ready_n;
      axi_rvalid_o  <= r_valid_n;
      axi_bvalid_o  <= b_valid_n;
      if (r_valid_n && r_cur != null) begin
        axi_rid_o   <= r_cur.id;
        axi_rdata_o <= r_cur.data[r_cur.beat];
        axi_rresp_o <= r_cur.resp;
        axi_rlast_o <= r_cur.beat == r_cur.len;
      end
      if (b_valid_n && b_cur != null) begin
        axi_bid_o   <= b_cur.id;
        axi_bresp_o <= b_cur.resp;
      end
    end
  end

  cp_wb_after_wb :
  cover property (@(posedge clk_i) wb_after_held_b);

endmodule
