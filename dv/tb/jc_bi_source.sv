// Back-invalidate source of the L2 model

module jc_bi_source
  import jc_tb_pkg::*;
  import jc_dpi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Back-invalidate ports
    output logic bi_req_valid_o,
    output logic [LINE_ADDR_BITS-1:0] bi_req_addr_o,
    input logic bi_req_ready_i,
    input logic bi_rsp_valid_i,
    input logic [LINE_ADDR_BITS-1:0] bi_rsp_addr_i,
    output logic bi_rsp_ready_o,

    // AXI traffic seen by the L2
    input logic [AXI_ID_W-1:0] axi_arid_i,
    input logic [AXI_ADDR_W-1:0] axi_araddr_i,
    input logic axi_arvalid_i,
    input logic axi_arready_i,
    input logic [AXI_ID_W-1:0] axi_rid_i,
    input logic axi_rlast_i,
    input logic axi_rvalid_i,
    input logic axi_rready_i,
    input logic [AXI_ID_W-1:0] axi_awid_i,
    input logic [AXI_ADDR_W-1:0] axi_awaddr_i,
    input logic axi_awvalid_i,
    input logic axi_awready_i,
    input logic [AXI_ID_W-1:0] axi_bid_i,
    input logic axi_bvalid_i,
    input logic axi_bready_i
);

  localparam longint unsigned NO_LINE = 64'hFFFF_FFFF_FFFF_FFFF;

  // Settings
  longint unsigned rate_pm = plus_dec("bi_rate", 0);
  longint unsigned max_open = plus_dec("bi_max_open", 4);
  longint unsigned window_n = plus_dec("bi_window", 64);
  longint unsigned rsp_bp_pct = plus_dec("bi_rsp_bp", plus_dec("axi_bp", 0));
  longint unsigned timeout = plus_dec("bi_timeout", 100000);
  longint unsigned cold_pct = plus_dec("bi_cold", 10);
  bit after_reset = plus_dec("bi_after_reset", 1) != 0;

  // State
  jc_rng rng = new(plus_seed(), 64'hB1);
  longint unsigned cycle;
  longint unsigned bi_open[longint unsigned];
  int rd_open[longint unsigned];
  int wb_open[longint unsigned];
  longint unsigned rd_lines[AXI_IDS][$];
  longint unsigned wr_lines[AXI_IDS][$];
  longint unsigned window[$];
  bit in_window[longint unsigned];
  bit ever_read[longint unsigned];
  bit read_since_mark[longint unsigned];
  longint unsigned forced[$];
  bit first_after_reset;
  bit paused = 1'b0;
  bit rsp_held;
  bit ar_held;
  longint unsigned closing[$];
  logic req_valid_n;
  longint unsigned req_line_n;

  // What each request met: a read or a write-back of its line open at acceptance, a write-back
  // issued after it, and the responses per line
  bit met_read[longint unsigned];
  bit met_wb[longint unsigned];
  bit wb_after[longint unsigned];
  int unsigned rsp_count[longint unsigned];
  bit last_met_read[longint unsigned];
  bit last_wb_after[longint unsigned];
  bit rsp_met_read;
  bit rsp_met_wb;
  bit rsp_wb_after;

  // A second agent's write at the response of a line's request, in memory and the model
  logic [PADDR_W-1:0] agent_addr[longint unsigned];
  logic [63:0] agent_data[longint unsigned];

  // Lines taken back after each fill and written with a new version at the response, and lines
  // taken back in the cycle after each of their first reads (+bi_fill_line<h>, +bi_read_line<h>)
  localparam int TAKE_LINES = 2;
  longint unsigned fill_delay_min = plus_dec("bi_fill_delay_min", 1);
  longint unsigned fill_delay_max = plus_dec("bi_fill_delay_max", 12);
  longint unsigned read_take_count = plus_dec("bi_read_count", 40);
  bit fill_take[longint unsigned];
  longint unsigned version[longint unsigned];
  longint unsigned fill_due[$];
  longint unsigned fill_due_line[$];
  bit read_take[longint unsigned];
  longint unsigned read_count[longint unsigned];
  longint unsigned urgent[$];
  longint unsigned stat_fill_takes = 0;
  longint unsigned stat_read_takes = 0;

  // Statistics and errors, read by tests
  longint unsigned stat_requests = 0;
  longint unsigned stat_responses = 0;
  longint unsigned stat_max_open = 0;
  longint unsigned stat_errors = 0;

  initial begin
    for (int h = 0; h < TAKE_LINES; h++) begin
      longint unsigned addr;
      if ($value$plusargs($sformatf("bi_fill_line%0d=%%h", h), addr)) begin
        fill_take[longint'(line_of(PADDR_W'(addr)))] = 1'b1;
        version[longint'(line_of(PADDR_W'(addr)))] = 0;
        $display("jc_bi_source: line %h is taken back %0d to %0d cycles after each fill and written anew",
                 addr, fill_delay_min, fill_delay_max);
      end
      if ($value$plusargs($sformatf("bi_read_line%0d=%%h", h), addr)) begin
        read_take[longint'(line_of(PADDR_W'(addr)))] = 1'b1;
        read_count[longint'(line_of(PADDR_W'(addr)))] = 0;
        $display("jc_bi_source: line %h is taken back after each of its first %0d reads", addr, read_take_count);
      end
    end
    if (fill_delay_max < fill_delay_min) fill_delay_max = fill_delay_min;
    if (max_open < 1) max_open = 1;
    if (window_n < 1) window_n = 1;
    $display("jc_bi_source: rate %0d per mille, up to %0d open, window %0d lines", rate_pm,
             max_open, window_n);
  end

  function automatic void fail(string msg);
    stat_errors++;
    $error("jc_bi_source: cycle %0d: %s", cycle, msg);
  endfunction

  // Testbench control
  function automatic void force_line(longint unsigned line);
    forced.push_back(line);
  endfunction

  function automatic void mark();
    read_since_mark.delete();
  endfunction

  function automatic void pause(bit on);
    paused = on;
  endfunction

  function automatic int busy();
    return forced.size() + bi_open.num() + int'(bi_req_valid_o);
  endfunction

  function automatic void note_read(longint unsigned line);
    ever_read[line] = 1'b1;
    read_since_mark[line] = 1'b1;
    if (in_window.exists(line)) return;
    window.push_back(line);
    in_window[line] = 1'b1;
    if (longint'(window.size()) > longint'(window_n)) in_window.delete(window.pop_front());
  endfunction

  // Word w of version v of a line taken back after its fills: the version above, and below it
  // four bytes that each change with the version
  function automatic logic [63:0] version_word(longint unsigned v, int w);
    logic [63:0] word;
    word[63:32] = 32'(v);
    for (int k = 0; k < 4; k++) word[8*k+:8] = 8'(v + 64'(16 * w + k));
    return word;
  endfunction

  // Writes the next version into every word of the line, in memory and in the reference model
  function automatic void write_version(longint unsigned line);
    longint unsigned base;
    version[line]++;
    base = line << LINE_OFF_W;
    for (int w = 0; w < LINE_BYTES / 8; w++) begin
      jc_mem_write64(longint'(base + 8 * w), longint'(version_word(version[line], w)), 8'hFF);
      jc_ref_agent_write64(longint'(base + 8 * w), longint'(version_word(version[line], w)));
    end
    $display("jc_bi_source: cycle %0d: line %h holds version %0d after the response", cycle, base, version[line]);
  endfunction

  // Schedules the take-back of a line after its fill, and of a line after its read
  function automatic void fill_ended(longint unsigned line);
    if (!fill_take.exists(line)) return;
    fill_due.push_back(cycle + 64'(rng.range(int'(fill_delay_min), int'(fill_delay_max))));
    fill_due_line.push_back(line);
  endfunction

  function automatic void read_accepted(longint unsigned line);
    if (!read_take.exists(line)) return;
    read_count[line]++;
    if (read_count[line] > read_take_count) return;
    urgent.push_back(line);
    stat_read_takes++;
    $display("jc_bi_source: cycle %0d: read %0d of line %h accepted, back-invalidate in the next cycle", cycle,
             read_count[line], line << LINE_OFF_W);
  endfunction

  function automatic void release_due();
    while (fill_due.size() != 0 && fill_due[0] <= cycle) begin
      void'(fill_due.pop_front());
      force_line(fill_due_line.pop_front());
      stat_fill_takes++;
    end
  endfunction

  // Checks a new response against the open requests and the line's traffic before this edge
  function automatic void check_response(longint unsigned line);
    if (!bi_open.exists(line)) begin
      fail($sformatf("response for line %h without an open request", line));
      return;
    end
    if (rd_open.exists(line))
      fail($sformatf("response for line %h before the last beat of its read", line));
    if (wb_open.exists(line))
      fail($sformatf("response for line %h while its write-back waits for B", line));
    if (axi_awvalid_i && axi_awready_i && !is_io(
            axi_awaddr_i
        ) && longint'(line_of(
            axi_awaddr_i
        )) == line)
      fail($sformatf("response for line %h in the cycle its write-back is issued", line));
  endfunction

  function automatic void take_response(longint unsigned line);
    if (!bi_open.exists(line)) return;
    bi_open.delete(line);
    closing.push_back(line);
    stat_responses++;
    rsp_count[line] = rsp_count.exists(line) ? rsp_count[line] + 1 : 1;
    rsp_met_read = met_read.exists(line);
    rsp_met_wb = met_wb.exists(line);
    rsp_wb_after = wb_after.exists(line);
    last_met_read[line] = rsp_met_read;
    last_wb_after[line] = rsp_wb_after;
    met_read.delete(line);
    met_wb.delete(line);
    wb_after.delete(line);
    if (agent_addr.exists(line)) begin
      jc_mem_write64(longint'(agent_addr[line]), longint'(agent_data[line]), 8'hFF);
      jc_ref_mem_write64(longint'(agent_addr[line]), longint'(agent_data[line]));
      $display("jc_bi_source: cycle %0d: after the response for line %h the second agent wrote %h at %h", cycle,
               line << LINE_OFF_W, agent_data[line], agent_addr[line]);
      agent_addr.delete(line);
      agent_data.delete(line);
    end
    if (fill_take.exists(line)) write_version(line);
  endfunction

  // No read of a line is issued between the acceptance of its back-invalidate and the response
  function automatic void check_read_issue();
    longint unsigned line;
    if (is_io(axi_araddr_i)) return;
    line = longint'(line_of(axi_araddr_i));
    foreach (closing[i])
    if (closing[i] == line)
      fail($sformatf("read of line %h issued before its back-invalidate response was taken", line));
    if (bi_open.exists(line) && bi_open[line] < cycle)
      fail($sformatf("read of line %h issued while its back-invalidate is open", line));
  endfunction

  function automatic void rd_count(longint unsigned line, int delta);
    int n;
    n = (rd_open.exists(line) ? rd_open[line] : 0) + delta;
    if (n > 0) rd_open[line] = n;
    else rd_open.delete(line);
  endfunction

  function automatic void wb_count(longint unsigned line, int delta);
    int n;
    n = (wb_open.exists(line) ? wb_open[line] : 0) + delta;
    if (n > 0) wb_open[line] = n;
    else wb_open.delete(line);
  endfunction

  function automatic void track_axi();
    longint unsigned line;
    if (axi_arvalid_i && axi_arready_i) begin
      line = is_io(axi_araddr_i) ? NO_LINE : longint'(line_of(axi_araddr_i));
      rd_lines[axi_arid_i].push_back(line);
      if (line != NO_LINE) begin
        rd_count(line, 1);
        note_read(line);
        read_accepted(line);
      end
    end
    if (axi_rvalid_i && axi_rready_i && axi_rlast_i && rd_lines[axi_rid_i].size() != 0) begin
      line = rd_lines[axi_rid_i].pop_front();
      if (line != NO_LINE) begin
        rd_count(line, -1);
        fill_ended(line);
      end
    end
    if (axi_awvalid_i && axi_awready_i) begin
      line = is_io(axi_awaddr_i) ? NO_LINE : longint'(line_of(axi_awaddr_i));
      wr_lines[axi_awid_i].push_back(line);
      if (line != NO_LINE) wb_count(line, 1);
      if (line != NO_LINE && bi_open.exists(line)) wb_after[line] = 1'b1;
    end
    if (axi_bvalid_i && axi_bready_i && wr_lines[axi_bid_i].size() != 0) begin
      line = wr_lines[axi_bid_i].pop_front();
      if (line != NO_LINE) wb_count(line, -1);
    end
  endfunction

  // Picks the next request: forced lines first, then random recently read lines
  function automatic void next_request();
    longint unsigned line;
    req_valid_n = 1'b0;
    if (longint'(bi_open.num()) >= longint'(max_open)) return;
    if (forced.size() != 0) begin
      for (int i = 0; i < forced.size(); i++)
      if (!bi_open.exists(forced[i])) begin
        req_valid_n = 1'b1;
        req_line_n  = forced[i];
        forced.delete(i);
        return;
      end
      return;
    end
    if (paused || window.size() == 0 || !rng.chance_pm(int'(rate_pm))) return;
    line = window[rng.below(window.size())];

    // Now and then a line that the core never read, in memory or in I/O
    if (rng.chance(int'(cold_pct)))
      line = rng.chance(
          50
      ) ? longint'(line_of(
          PADDR_W'(rng.below(1 << 20) << LINE_OFF_W)
      )) : line + 64'(rng.range(
          1, 1 << 12
      ));
    if (bi_open.exists(line)) return;
    req_valid_n = 1'b1;
    req_line_n  = line;
  endfunction

  function automatic void clear_state();
    for (int id = 0; id < AXI_IDS; id++) begin
      rd_lines[id].delete();
      wr_lines[id].delete();
    end
    bi_open.delete();
    met_read.delete();
    met_wb.delete();
    wb_after.delete();
    agent_addr.delete();
    agent_data.delete();
    rd_open.delete();
    wb_open.delete();
    forced.delete();
    read_since_mark.delete();
    fill_due.delete();
    fill_due_line.delete();
    urgent.delete();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
      cycle = 0;
      first_after_reset = after_reset;
      rsp_held = 1'b0;
      ar_held = 1'b0;
      bi_req_valid_o <= 1'b0;
      bi_req_addr_o  <= '0;
      bi_rsp_ready_o <= 1'b0;
    end else begin
      cycle++;

      // A response is checked in its first cycle, against the state before this edge. The
      // cover flags of a taken response are cleared first, so they hold for one cycle.
      closing.delete();
      rsp_met_read = 1'b0;
      rsp_met_wb = 1'b0;
      rsp_wb_after = 1'b0;
      if (bi_rsp_valid_i && !rsp_held) check_response(longint'(bi_rsp_addr_i));
      if (bi_rsp_valid_i && bi_rsp_ready_o) take_response(longint'(bi_rsp_addr_i));
      rsp_held = bi_rsp_valid_i && !bi_rsp_ready_o;
      if (axi_arvalid_i && !ar_held) check_read_issue();
      ar_held = axi_arvalid_i && !axi_arready_i;
      if (bi_req_valid_o && bi_req_ready_i) begin
        bi_open[longint'(bi_req_addr_o)] = cycle;
        if (rd_open.exists(longint'(bi_req_addr_o))) met_read[longint'(bi_req_addr_o)] = 1'b1;
        if (wb_open.exists(longint'(bi_req_addr_o))) met_wb[longint'(bi_req_addr_o)] = 1'b1;
        stat_requests++;
        if (longint'(bi_open.num()) > longint'(stat_max_open)) stat_max_open = bi_open.num();
      end
      track_axi();
      foreach (bi_open[line])
      if (cycle - bi_open[line] == timeout)
        fail($sformatf("no response for line %h after %0d cycles", line, timeout));

      // Hold a request until it is taken. A take-back after a read goes out in the next cycle.
      release_due();
      if (bi_req_valid_o && !bi_req_ready_i) begin
        req_valid_n = 1'b1;
        req_line_n  = longint'(bi_req_addr_o);
      end else if (urgent.size() != 0 && !bi_open.exists(urgent[0])) begin
        req_valid_n = 1'b1;
        req_line_n  = urgent.pop_front();
      end else if (first_after_reset) begin
        req_valid_n = 1'b1;
        req_line_n = window.size() != 0 ? window[rng.below(window.size())] :
            longint'(line_of(IO_LIMIT));
      end else begin
        next_request();
      end
      first_after_reset = 1'b0;
      bi_req_valid_o <= req_valid_n;
      if (req_valid_n) bi_req_addr_o <= LINE_ADDR_BITS'(req_line_n);
      bi_rsp_ready_o <= !rng.chance(int'(rsp_bp_pct));
    end
  end

  cp_bi_mshr :
  cover property (@(posedge clk_i) rsp_met_read);

  cp_bi_wb_pending :
  cover property (@(posedge clk_i) rsp_met_wb);

  cp_bi_dirty :
  cover property (@(posedge clk_i) rsp_wb_after);

endmodule
