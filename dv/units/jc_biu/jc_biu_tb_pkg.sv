// Bus interface unit testbench definitions

package jc_biu_tb_pkg;

  localparam int LINE_W = 34;
  localparam int ADDR_W = 40;
  localparam int MEM_LINES = 40;
  localparam logic [LINE_W-1:0] MEM_LINE_BASE = 34'h0_0200_0000;
  localparam logic [ADDR_W-1:0] IO_BASE = 40'h00_1000_0000;

  // Small generator, so that both simulators draw the same numbers
  class jc_biu_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    // Uniform in [0, n)
    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : int'(next() % longint'(n));
    endfunction

    function bit chance(int unsigned pct);
      return below(100) < pct;
    endfunction
  endclass

  function automatic logic [63:0] mix64(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Memory contents seen by reads: a function of the address and beat
  function automatic logic [127:0] beat_data(logic [ADDR_W-1:0] addr, int beat);
    logic [63:0] key;
    key = {22'd0, addr[ADDR_W-1:4], 2'(beat)};
    return {mix64(key ^ 64'hA5A5_0000_0000_0000), mix64(key)};
  endfunction

  function automatic logic [LINE_W-1:0] mem_line(int idx);
    return MEM_LINE_BASE + LINE_W'(idx) * 34'h111;
  endfunction

  // Line reads: some lines fail on one beat
  function automatic int rd_err_beat(logic [LINE_W-1:0] line);
    logic [63:0] h;
    h = mix64({30'd0, line} ^ 64'h77);
    return (h[3:0] == 4'd5 || h[3:0] == 4'd9) ? int'(h[5:4]) : -1;
  endfunction

  function automatic logic [1:0] rd_err_resp(logic [LINE_W-1:0] line);
    logic [63:0] h;
    h = mix64({30'd0, line} ^ 64'h77);
    return (h[3:0] == 4'd5) ? 2'b10 : 2'b11;
  endfunction

  // I/O reads and writes fail in one part of the I/O region
  function automatic logic [1:0] io_resp(logic [ADDR_W-1:0] addr);
    return addr[12] ? (addr[13] ? 2'b11 : 2'b10) : 2'b00;
  endfunction

  // Write-backs fail on some lines
  function automatic logic [1:0] wb_resp(logic [LINE_W-1:0] line);
    logic [63:0] h;
    h = mix64({30'd0, line} ^ 64'h99);
    return (h[3:0] == 4'd3) ? 2'b10 : 2'b00;
  endfunction

endpackage
