// Random AXI master and back-invalidate responder standing in for the core

module jc_selftest_master
  import jc_tb_pkg::*;
  import jc_dpi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 master, named as on the core
    output logic [AXI_ID_W-1:0] axi_awid_o,
    output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
    output logic [AXI_LEN_W-1:0] axi_awlen_o,
    output logic [2:0] axi_awsize_o,
    output logic [1:0] axi_awburst_o,
    output logic axi_awlock_o,
    output logic [3:0] axi_awcache_o,
    output logic [2:0] axi_awprot_o,
    output logic axi_awvalid_o,
    input logic axi_awready_i,
    output logic [AXI_DATA_W-1:0] axi_wdata_o,
    output logic [AXI_STRB_W-1:0] axi_wstrb_o,
    output logic axi_wlast_o,
    output logic axi_wvalid_o,
    input logic axi_wready_i,
    input logic [AXI_ID_W-1:0] axi_bid_i,
    input logic [1:0] axi_bresp_i,
    input logic axi_bvalid_i,
    output logic axi_bready_o,
    output logic [AXI_ID_W-1:0] axi_arid_o,
    output logic [AXI_ADDR_W-1:0] axi_araddr_o,
    output logic [AXI_LEN_W-1:0] axi_arlen_o,
    output logic [2:0] axi_arsize_o,
    output logic [1:0] axi_arburst_o,
    output logic axi_arlock_o,
    output logic [3:0] axi_arcache_o,
    output logic [2:0] axi_arprot_o,
    output logic axi_arvalid_o,
    input logic axi_arready_i,
    input logic [AXI_ID_W-1:0] axi_rid_i,
    input logic [AXI_DATA_W-1:0] axi_rdata_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    output logic axi_rready_o,

    // Back-invalidate, named as on the core
    input logic bi_req_valid_i,
    input logic [LINE_ADDR_BITS-1:0] bi_req_addr_i,
    output logic bi_req_ready_o,
    output logic bi_rsp_valid_o,
    output logic [LINE_ADDR_BITS-1:0] bi_rsp_addr_o,
    input logic bi_rsp_ready_i
);

  localparam int MEM_LINES = 24;
  localparam int ERR_LINES = 4;
  localparam int IO_WORDS = 8;
  localparam int ERR_WORDS = 2;
  localparam logic [PADDR_W-1:0] MEM_BASE = 40'h00_8010_0000;
  localparam logic [PADDR_W-1:0] IO_BASE = 40'h00_1000_0000;
  localparam int HARTS = 2;
  localparam int K_LINE = 0;
  localparam int K_IO = 1;

  // One request of the master with what it expects back
  class st_req;
    int kind;
    logic [AXI_ID_W-1:0] id;
    logic [PADDR_W-1:0] addr;
    int size;
    int len;
    logic [1:0] resp;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    longint unsigned issue_cycle;
    longint unsigned min_latency;
    bit check_latency;
    bit insn;
    bit aw_taken;
    int beats;
  endclass

  // Settings
  longint unsigned ops;
  longint unsigned memlat;
  longint unsigned l2_lat;
  longint unsigned io_lat;
  longint unsigned jitter;
  string brk;
  longint unsigned brk_at;
  logic [PADDR_W-1:0] err_line_base;
  logic [PADDR_W-1:0] err_word_base;

  // Scoreboard: what memory holds once every acknowledged write is in
  logic [AXI_DATA_W-1:0] sb_line[MEM_LINES+ERR_LINES][AXI_BEATS_PER_LINE];
  logic [63:0] sb_word[IO_WORDS+ERR_WORDS];

  // Line and word states
  int rd_busy[MEM_LINES+ERR_LINES];
  int data_busy[MEM_LINES+ERR_LINES];
  int bi_busy[MEM_LINES+ERR_LINES];
  int wb_busy[MEM_LINES+ERR_LINES];
  bit held[MEM_LINES+ERR_LINES];
  bit dirty[MEM_LINES+ERR_LINES];
  bit in_l2[MEM_LINES+ERR_LINES];
  bit latency_unknown[MEM_LINES+ERR_LINES];
  int word_rd_busy[IO_WORDS+ERR_WORDS];
  int word_wr_busy[IO_WORDS+ERR_WORDS];
  int data_reads;
  int insn_reads;
  int io_reads;
  int wb_writes;
  int io_writes;
  int released;

  // Channels
  jc_rng rng;
  longint unsigned cycle = 0;
  longint unsigned issued;
  st_req ar_q[$];
  st_req aw_q[$];
  st_req w_q[$];
  int w_beat;
  st_req rd_open[AXI_IDS][$];
  st_req wr_open[AXI_IDS][$];

  // Back-invalidates taken and not yet answered
  longint unsigned bi_lines[$];
  bit bi_wb_sent[$];
  bit rsp_busy;
  longint unsigned rsp_line;
  bit brk_done;
  st_req brk_req;

  // Results, read by the test
  int errors;
  longint unsigned reads_done;
  longint unsigned writes_done;
  longint unsigned err_resps;
  longint unsigned hits_seen;
  longint unsigned misses_seen;
  longint unsigned bi_answered;
  longint unsigned reads_after_reset;
  longint unsigned resets_seen;
  bit idle;

  function automatic void fail(string msg);
    errors++;
    $error("jc_selftest_master: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic logic [PADDR_W-1:0] line_addr(int i);
    if (i < MEM_LINES) return MEM_BASE + PADDR_W'(i * 64 * 3);
    return err_line_base + PADDR_W'((i - MEM_LINES) * 64);
  endfunction

  function automatic logic [PADDR_W-1:0] word_addr(int w);
    if (w < IO_WORDS) return IO_BASE + PADDR_W'(w * 8);
    return err_word_base + PADDR_W'((w - IO_WORDS) * 8);
  endfunction

  function automatic int line_index(longint unsigned line);
    for (int i = 0; i < MEM_LINES + ERR_LINES; i++)
    if (longint'(line_of(line_addr(i))) == line) return i;
    return -1;
  endfunction

  function automatic int word_index(logic [PADDR_W-1:0] addr);
    for (int w = 0; w < IO_WORDS + ERR_WORDS; w++)
    if (word_addr(w) == (addr & ~PADDR_W'(7))) return w;
    return -1;
  endfunction

  function automatic logic [1:0] expect_resp(logic [PADDR_W-1:0] addr);
    if (addr >= err_line_base && addr < err_line_base + PADDR_W'(ERR_LINES * 64))
      return AXI_RESP_SLVERR;
    if (addr >= err_word_base && addr < err_word_base + PADDR_W'(ERR_WORDS * 8))
      return AXI_RESP_DECERR;
    return AXI_RESP_OKAY;
  endfunction

  initial begin
    ops = plus_dec("ops", 3000);
    memlat = plus_dec("memlat", 300);
    l2_lat = plus_dec("axi_l2_lat", 14);
    io_lat = plus_dec("axi_io_lat", 20);
    jitter = plus_dec("axi_jitter", 0);
    brk_at = plus_dec("break_at", 400);
    if (!$value$plusargs("break=%s", brk)) brk = "";
    err_line_base = PADDR_W'(plus_hex("axi_slverr_lo", 0));
    err_word_base = PADDR_W'(plus_hex("axi_decerr_lo", 0));
    if (err_line_base < IO_LIMIT || err_word_base >= IO_LIMIT || err_word_base == 0)
      $fatal(1, "jc_selftest_master: needs a memory SLVERR region and an I/O DECERR region");
    rng = new(plus_seed(), 64'h5E1F);
    errors = 0;
    reads_done = 0;
    writes_done = 0;
    err_resps = 0;
    hits_seen = 0;
    misses_seen = 0;
    bi_answered = 0;
    reads_after_reset = 0;
    resets_seen = 0;
    brk_done = 1'b0;

    // Fill the pool by the back door
    for (int i = 0; i < MEM_LINES + ERR_LINES; i++) begin
      for (int b = 0; b < AXI_BEATS_PER_LINE; b++) begin
        sb_line[i][b] = {rng.next(), rng.next()};
        jc_mem_write64(line_addr(i) + 16 * b, sb_line[i][b][63:0], 8'hFF);
        jc_mem_write64(line_addr(i) + 16 * b + 8, sb_line[i][b][127:64], 8'hFF);
      end
      in_l2[i] = 1'b0;
      latency_unknown[i] = 1'b0;
    end
    for (int w = 0; w < IO_WORDS + ERR_WORDS; w++) begin
      sb_word[w] = rng.next();
      jc_mem_write64(word_addr(w), sb_word[w], 8'hFF);
    end
    if (brk != "") $display("jc_selftest_master: breaking rule '%s' at cycle %0d", brk, brk_at);
  end

  // Requests

  function automatic void read_line(int i, bit insn);
    st_req t;
    t = new();
    t.kind = K_LINE;
    t.insn = insn;
    t.id = AXI_ID_W'(rng.below(AXI_IDS));
    t.addr = line_addr(i);
    t.size = 4;
    t.len = AXI_BEATS_PER_LINE - 1;
    t.resp = expect_resp(t.addr);
    for (int b = 0; b < AXI_BEATS_PER_LINE; b++) t.data.push_back(sb_line[i][b]);
    rd_busy[i]++;
    if (insn) insn_reads++;
    else begin
      data_busy[i]++;
      data_reads++;
    end
    ar_q.push_back(t);
  endfunction

  function automatic void read_word(int w);
    st_req t;
    logic [63:0] word;
    t = new();
    t.kind = K_IO;
    t.id = AXI_ID_W'(rng.below(AXI_IDS));
    t.size = rng.below(4);
    t.addr = word_addr(w) + PADDR_W'(rng.below(8 >> t.size) << t.size);
    t.len = 0;
    t.resp = expect_resp(t.addr);
    word = sb_word[w];
    t.data.push_back(t.addr[3] ? {word, 64'h0} : {64'h0, word});
    t.strb.push_back(AXI_STRB_W'(((1 << (1 << t.size)) - 1) << t.addr[3:0]));
    word_rd_busy[w]++;
    io_reads++;
    ar_q.push_back(t);
  endfunction

  function automatic void write_back(int i);
    st_req t;
    t = new();
    t.kind = K_LINE;
    t.id = AXI_ID_W'(rng.below(AXI_WB_IDS));
    t.addr = line_addr(i);
    t.size = 4;
    t.len = AXI_BEATS_PER_LINE - 1;
    t.resp = expect_resp(t.addr);
    for (int b = 0; b < AXI_BEATS_PER_LINE; b++) begin
      t.data.push_back({rng.next(), rng.next()});
      t.strb.push_back('1);
    end
    wb_busy[i]++;
    wb_writes++;
    dirty[i] = 1'b0;
    aw_q.push_back(t);
    w_q.push_back(t);
    wr_open[t.id].push_back(t);
  endfunction

  function automatic void write_word(int w);
    st_req t;
    t = new();
    t.kind = K_IO;
    t.id = AXI_IO_WRITE_ID;
    t.size = rng.below(4);
    t.addr = word_addr(w) + PADDR_W'(rng.below(8 >> t.size) << t.size);
    t.len = 0;
    t.resp = expect_resp(t.addr);
    t.data.push_back({rng.next(), rng.next()});
    t.strb.push_back(AXI_STRB_W'(((1 << (1 << t.size)) - 1) << t.addr[3:0]));
    word_wr_busy[w]++;
    io_writes++;
    aw_q.push_back(t);
    w_q.push_back(t);
    wr_open[t.id].push_back(t);
  endfunction

  // Line reads allowed by the core's ordering rules and limits
  function automatic bit may_read(int i, bit insn);
    if (wb_busy[i] != 0 || bi_busy[i] != 0) return 1'b0;
    if (insn) return insn_reads < HARTS;
    return data_busy[i] == 0 && data_reads < MSHR_N;
  endfunction

  // Picks new requests that keep the core's side of the contract
  function automatic void issue();
    int i;
    int w;
    bit insn;
    if (issued >= ops) return;
    if (ar_q.size() < 2 && rng.chance(45)) begin
      int pick;
      pick = rng.below(100);
      insn = rng.chance(20);
      if (pick < 70) begin
        i = rng.below(MEM_LINES);
        if (may_read(i, insn)) begin
          read_line(i, insn);
          issued++;
        end
      end else if (pick < 80) begin
        i = MEM_LINES + rng.below(ERR_LINES);
        if (may_read(i, insn)) begin
          read_line(i, insn);
          issued++;
        end
      end else begin
        w = rng.below(IO_WORDS + ERR_WORDS);
        if (word_wr_busy[w] == 0 && io_reads < AXI_IO_READS_MAX) begin
          read_word(w);
          issued++;
        end
      end
    end
    if (aw_q.size() < 2 && rng.chance(30)) begin
      int pick;
      pick = rng.below(100);
      if (pick < 70) begin
        i = rng.below(MEM_LINES);
        if (held[i] && rd_busy[i] == 0 && wb_busy[i] == 0 && wb_writes < WBB_N) begin
          write_back(i);
          issued++;
        end
      end else if (pick < 80) begin
        i = MEM_LINES + rng.below(ERR_LINES);
        if (rd_busy[i] == 0 && wb_busy[i] == 0 && wb_writes < WBB_N) begin
          write_back(i);
          issued++;
        end
      end else begin
        w = rng.below(IO_WORDS + ERR_WORDS);
        if (word_rd_busy[w] == 0 && io_writes < AXI_IO_WRITES_MAX) begin
          write_word(w);
          issued++;
        end
      end
    end
  endfunction

  // Deliberate breaks of the contract, one per run
  function automatic void break_rule();
    int i;
    if (brk == "" || brk_done || cycle < brk_at) return;
    if (brk == "wb_read" || brk == "wb_wb") begin
      if (brk_req == null) begin
        i = rng.below(MEM_LINES);
        if (rd_busy[i] != 0 || wb_busy[i] != 0) return;
        write_back(i);
        brk_req = aw_q[aw_q.size()-1];
        return;
      end
      if (!brk_req.aw_taken) return;
      i = line_index(longint'(line_of(brk_req.addr)));
      if (wb_busy[i] == 0) begin
        brk_req = null;
        return;
      end
      if (brk == "wb_read") read_line(i, 1'b0);
      else write_back(i);
      $display("jc_selftest_master: broke '%s' on line %h at cycle %0d", brk, brk_req.addr, cycle);
      brk_done = 1'b1;
    end
    if (brk == "bi_read")
      for (int n = 0; n < MEM_LINES; n++)
      if (bi_busy[n] != 0 && data_busy[n] == 0 && wb_busy[n] == 0 && !brk_done) begin
        read_line(n, 1'b0);
        brk_done = 1'b1;
        $display("jc_selftest_master: broke '%s' on line %h at cycle %0d", brk, line_addr(n),
                 cycle);
      end
  endfunction

  // Back-invalidate responder: wait for the line's reads, write back dirty data, then answer
  function automatic void serve_back_invalidates();
    int ready[$];
    int i;
    for (int n = 0; n < bi_lines.size(); n++) begin
      i = line_index(bi_lines[n]);
      if (i < 0) begin
        ready.push_back(n);
        continue;
      end
      if (rd_busy[i] != 0) continue;
      // A dirty line waits for a free write-back buffer entry before it leaves
      if (dirty[i] && held[i] && wb_busy[i] == 0 && !bi_wb_sent[n]) begin
        if (wb_writes < WBB_N) begin
          write_back(i);
          bi_wb_sent[n] = 1'b1;
          if (brk == "bi_early" && !brk_done && cycle >= brk_at) brk_req = aw_q[aw_q.size()-1];
        end
        continue;
      end

      // Answer as soon as the write-back's address is taken, before its B, when that rule is broken
      if (brk_req != null && !brk_done && brk == "bi_early" && bi_wb_sent[n] &&
          brk_req.aw_taken && wb_busy[i] != 0 && line_index(
              longint'(line_of(brk_req.addr))
          ) == i) begin
        $display("jc_selftest_master: broke '%s' on line %h at cycle %0d", brk, line_addr(i),
                 cycle);
        brk_done = 1'b1;
        ready.push_back(n);
        continue;
      end
      if (wb_busy[i] != 0) continue;
      ready.push_back(n);
    end
    if (!rsp_busy && ready.size() != 0) begin
      int pick;
      pick = ready[rng.below(ready.size())];
      rsp_busy = 1'b1;
      rsp_line = bi_lines[pick];
      bi_rsp_addr_o <= LINE_ADDR_BITS'(bi_lines[pick]);
      i = line_index(bi_lines[pick]);
      if (i >= 0) begin
        held[i]  = 1'b0;
        dirty[i] = 1'b0;
      end
      bi_lines.delete(pick);
      bi_wb_sent.delete(pick);
    end else if (!rsp_busy && brk == "bi_unasked" && !brk_done && cycle >= brk_at) begin
      rsp_busy = 1'b1;
      rsp_line = ~64'h0;
      bi_rsp_addr_o <= LINE_ADDR_BITS'(line_of(IO_BASE));
      brk_done = 1'b1;
      $display("jc_selftest_master: broke '%s' at cycle %0d", brk, cycle);
    end
  endfunction

  // Response checks
  function automatic void take_r();
    st_req t;
    int i;
    if (rd_open[axi_rid_i].size() == 0) begin
      fail($sformatf("R beat with ID %0d and no read open", axi_rid_i));
      return;
    end
    t = rd_open[axi_rid_i][0];
    if (t.beats == 0) begin
      longint unsigned latency;
      latency = cycle - t.issue_cycle;
      if (t.check_latency && latency < t.min_latency)
        fail($sformatf(
             "read %h answered after %0d cycles, at least %0d expected",
             t.addr,
             latency,
             t.min_latency
             ));
      if (t.check_latency && latency > t.min_latency + jitter + 2000)
        fail($sformatf("read %h answered after %0d cycles", t.addr, latency));
    end
    if (axi_rresp_i != t.resp)
      fail($sformatf(
           "read %h beat %0d response %0d, expected %0d", t.addr, t.beats, axi_rresp_i, t.resp));
    else if (t.resp == AXI_RESP_OKAY) begin
      logic [AXI_DATA_W-1:0] mask;
      mask = '1;
      if (t.kind == K_IO) for (int b = 0; b < AXI_STRB_W; b++) mask[8*b+:8] = {8{t.strb[0][b]}};
      if (((axi_rdata_i ^ t.data[t.beats]) & mask) != 0)
        fail($sformatf(
             "read %h ID %0d beat %0d data %h, expected %h",
             t.addr,
             t.id,
             t.beats,
             axi_rdata_i & mask,
             t.data[t.beats] & mask
             ));
    end
    if (axi_rlast_i != (t.beats == t.len))
      fail($sformatf("read %h RLAST %0d on beat %0d of %0d", t.addr, axi_rlast_i, t.beats, t.len + 1
           ));
    t.beats++;
    if (t.beats > t.len) begin
      void'(rd_open[axi_rid_i].pop_front());
      reads_done++;
      if (resets_seen != 0) reads_after_reset++;
      if (t.resp != AXI_RESP_OKAY) err_resps++;
      if (t.kind == K_LINE) begin
        i = line_index(longint'(line_of(t.addr)));
        rd_busy[i]--;
        if (t.insn) insn_reads--;
        else begin
          data_busy[i]--;
          data_reads--;
        end
        if (t.resp == AXI_RESP_OKAY && i < MEM_LINES) begin
          held[i] = 1'b1;
          if (rng.chance(50)) dirty[i] = 1'b1;
        end
      end else begin
        word_rd_busy[word_index(t.addr)]--;
        io_reads--;
      end
    end
  endfunction

  function automatic void take_b();
    st_req t;
    int i;
    if (wr_open[axi_bid_i].size() == 0) begin
      fail($sformatf("B with ID %0d and no write open", axi_bid_i));
      return;
    end
    t = wr_open[axi_bid_i].pop_front();
    if (t.beats != t.len + 1) fail($sformatf("B for write %h before its last W beat", t.addr));
    if (axi_bresp_i != t.resp)
      fail($sformatf("write %h response %0d, expected %0d", t.addr, axi_bresp_i, t.resp));
    writes_done++;
    if (t.resp != AXI_RESP_OKAY) err_resps++;
    if (t.kind == K_LINE) begin
      i = line_index(longint'(line_of(t.addr)));
      wb_busy[i]--;
      wb_writes--;
      if (axi_bresp_i == AXI_RESP_OKAY) begin
        for (int b = 0; b < AXI_BEATS_PER_LINE; b++) sb_line[i][b] = t.data[b];
        in_l2[i] = 1'b1;
      end
    end else begin
      int w;
      w = word_index(t.addr);
      word_wr_busy[w]--;
      io_writes--;
      if (axi_bresp_i == AXI_RESP_OKAY)
        for (int b = 0; b < 8; b++)
        if (t.strb[0][8*t.addr[3]+b]) sb_word[w][8*b+:8] = t.data[0][64*t.addr[3]+8*b+:8];
    end
  endfunction

  // After a reset, a write without its B may or may not have reached memory
  function automatic void settle_after_reset();
    for (int id = 0; id < AXI_IDS; id++)
    for (int n = 0; n < wr_open[id].size(); n++) begin
      st_req t;
      t = wr_open[id][n];
      if (t.kind == K_LINE) begin
        int i;
        bit old_data;
        bit new_data;
        i = line_index(longint'(line_of(t.addr)));
        old_data = 1'b1;
        new_data = t.resp == AXI_RESP_OKAY && t.beats == t.len + 1;
        for (int b = 0; b < AXI_BEATS_PER_LINE; b++) begin
          logic [AXI_DATA_W-1:0] mem;
          mem = {jc_mem_read64(line_addr(i) + 16 * b + 8), jc_mem_read64(line_addr(i) + 16 * b)};
          if (mem != sb_line[i][b]) old_data = 1'b0;
          if (mem != t.data[b]) new_data = 1'b0;
        end
        if (!old_data && !new_data)
          fail($sformatf("line %h holds neither the old nor the new data after reset", line_addr(i)
               ));
        if (new_data) for (int b = 0; b < AXI_BEATS_PER_LINE; b++) sb_line[i][b] = t.data[b];
        latency_unknown[i] = 1'b1;
      end else begin
        sb_word[word_index(t.addr)] = jc_mem_read64(t.addr & ~PADDR_W'(7));
      end
    end
  endfunction

  function automatic void clear_state();
    for (int id = 0; id < AXI_IDS; id++) begin
      rd_open[id].delete();
      wr_open[id].delete();
    end
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    w_beat = 0;
    bi_lines.delete();
    bi_wb_sent.delete();
    rsp_busy   = 1'b0;
    data_reads = 0;
    insn_reads = 0;
    io_reads   = 0;
    wb_writes  = 0;
    io_writes  = 0;
    released   = 0;
    for (int i = 0; i < MEM_LINES + ERR_LINES; i++) begin
      rd_busy[i] = 0;
      data_busy[i] = 0;
      bi_busy[i] = 0;
      wb_busy[i] = 0;
      held[i] = 1'b0;
      dirty[i] = 1'b0;
    end
    for (int w = 0; w < IO_WORDS + ERR_WORDS; w++) begin
      word_rd_busy[w] = 0;
      word_wr_busy[w] = 0;
    end
    if (brk_req != null && !brk_done) brk_req = null;
  endfunction

  // A back-invalidate is not accepted while the AR channel holds a read of its line
  function automatic bit read_waits(longint unsigned line);
    foreach (ar_q[n]) if (ar_q[n].kind == K_LINE && longint'(line_of(ar_q[n].addr)) == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void drive_outputs();
    st_req t;

    // Read address
    axi_arvalid_o <= ar_q.size() != 0;
    if (ar_q.size() != 0) begin
      t = ar_q[0];
      axi_arid_o <= t.id;
      axi_araddr_o <= t.addr;
      axi_arlen_o <= AXI_LEN_W'(t.len);
      axi_arsize_o <= 3'(t.size);
      axi_arburst_o <= AXI_BURST_INCR;
      axi_arcache_o <= t.kind == K_LINE ? AXI_CACHE_LINE : AXI_CACHE_IO;
      axi_arprot_o <= t.insn ? AXI_PROT_INSN : 3'b000;
    end

    // Write address, disturbed while it waits when that rule is broken
    axi_awvalid_o <= aw_q.size() != 0;
    if (aw_q.size() != 0) begin
      t = aw_q[0];
      axi_awid_o <= t.id;
      axi_awaddr_o <= t.addr;
      axi_awlen_o <= AXI_LEN_W'(t.len);
      axi_awsize_o <= 3'(t.size);
      axi_awburst_o <= AXI_BURST_INCR;
      axi_awcache_o <= t.kind == K_LINE ? AXI_CACHE_LINE : AXI_CACHE_IO;
      if (brk == "aw_unstable" && !brk_done && cycle >= brk_at && axi_awvalid_o && !axi_awready_i)
      begin
        axi_awaddr_o <= t.addr ^ 40'h40;
        brk_done = 1'b1;
        $display("jc_selftest_master: broke '%s' at cycle %0d", brk, cycle);
      end
    end

    // Write data, from the cycle in which its address is valid, unless that rule is broken
    axi_wvalid_o <= 1'b0;
    if (w_q.size() != 0 && (w_q[0].aw_taken || (aw_q.size() != 0 && aw_q[0] == w_q[0]) ||
                            (brk == "w_early" && cycle >= brk_at))) begin
      t = w_q[0];
      axi_wvalid_o <= 1'b1;
      if (!t.aw_taken && !(aw_q.size() != 0 && aw_q[0] == t) && !brk_done) begin
        brk_done = 1'b1;
        $display("jc_selftest_master: broke 'w_early' at cycle %0d", cycle);
      end
      axi_wdata_o <= t.data[w_beat];
      axi_wstrb_o <= t.strb[w_beat];
      axi_wlast_o <= w_beat == t.len;
      if (brk == "wlast" && !brk_done && cycle >= brk_at && t.len != 0 && w_beat == t.len - 1) begin
        brk_req  = t;
        brk_done = 1'b1;
        $display("jc_selftest_master: broke '%s' at cycle %0d", brk, cycle);
      end
      if (brk == "wlast" && brk_req == t && w_beat == t.len - 1) axi_wlast_o <= 1'b1;
    end

    axi_rready_o   <= rng.chance(80);
    axi_bready_o   <= rng.chance(80);
    bi_req_ready_o <= rng.chance(70) && bi_req_valid_i && !read_waits(longint'(bi_req_addr_i));
    bi_rsp_valid_o <= rsp_busy;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (cycle != 0) begin
        resets_seen++;
        settle_after_reset();
      end
      clear_state();
      axi_awvalid_o <= 1'b0;
      axi_wvalid_o <= 1'b0;
      axi_arvalid_o <= 1'b0;
      axi_rready_o <= 1'b0;
      axi_bready_o <= 1'b0;
      bi_req_ready_o <= 1'b0;
      bi_rsp_valid_o <= 1'b0;
      axi_awlock_o <= 1'b0;
      axi_arlock_o <= 1'b0;
      axi_awcache_o <= 4'b0000;
      axi_arcache_o <= 4'b0000;
      axi_awprot_o <= 3'b000;
      axi_arprot_o <= 3'b000;
      axi_awid_o <= '0;
      axi_awaddr_o <= '0;
      axi_awlen_o <= '0;
      axi_awsize_o <= '0;
      axi_awburst_o <= '0;
      axi_arid_o <= '0;
      axi_araddr_o <= '0;
      axi_arlen_o <= '0;
      axi_arsize_o <= '0;
      axi_arburst_o <= '0;
      axi_wdata_o <= '0;
      axi_wstrb_o <= '0;
      axi_wlast_o <= 1'b0;
      bi_rsp_addr_o <= '0;
    end else if (released < 2 && !(brk == "early_ready" && cycle >= brk_at)) begin

      // Outputs keep their reset values until the third edge that samples reset released
      released++;
    end else begin
      if (released < 2 && !brk_done) begin
        brk_done = 1'b1;
        $display("jc_selftest_master: broke '%s' at cycle %0d", brk, cycle);
      end
      released = 2;
      cycle++;

      // Handshakes of this edge
      if (axi_arvalid_o && axi_arready_i) begin
        st_req t;
        int i;
        t = ar_q.pop_front();
        t.issue_cycle = cycle;
        t.beats = 0;
        t.check_latency = 1'b1;
        if (t.kind == K_IO) begin
          t.min_latency = io_lat;
        end else begin
          i = line_index(longint'(line_of(t.addr)));
          t.min_latency = in_l2[i] ? l2_lat : memlat;
          if (latency_unknown[i]) t.check_latency = 1'b0;
          latency_unknown[i] = 1'b0;
          if (in_l2[i]) hits_seen++;
          else misses_seen++;
          if (expect_resp(t.addr) == AXI_RESP_OKAY) in_l2[i] = 1'b1;
        end
        rd_open[t.id].push_back(t);
      end
      if (axi_awvalid_o && axi_awready_i) begin
        st_req t;
        t = aw_q.pop_front();
        t.aw_taken = 1'b1;
      end
      if (axi_wvalid_o && axi_wready_i) begin
        w_q[0].beats++;
        if (w_beat == w_q[0].len) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (axi_rvalid_i && axi_rready_o) take_r();
      if (axi_bvalid_i && axi_bready_o) take_b();
      if (bi_rsp_valid_o && bi_rsp_ready_i) begin
        int i;
        rsp_busy = 1'b0;
        bi_answered++;
        i = line_index(rsp_line);
        if (i >= 0) bi_busy[i]--;
      end
      if (bi_req_valid_i && bi_req_ready_o) begin
        int i;
        bi_lines.push_back(longint'(bi_req_addr_i));
        bi_wb_sent.push_back(1'b0);
        i = line_index(longint'(bi_req_addr_i));
        if (i >= 0) bi_busy[i]++;
      end

      // New work
      break_rule();
      issue();
      serve_back_invalidates();
      drive_outputs();
      idle = issued >= ops && ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 &&
          bi_lines.size() == 0 && !rsp_busy;
      for (int id = 0; id < AXI_IDS; id++)
      if (rd_open[id].size() != 0 || wr_open[id].size() != 0) idle = 1'b0;
    end
  end

  initial begin
    issued = 0;
    idle = 1'b0;
    brk_req = null;
    clear_state();
  end

endmodule
