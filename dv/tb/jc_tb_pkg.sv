// Testbench shared definitions

package jc_tb_pkg;

  `include "jc_params.vh"

  // AXI codes
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam int AXI_IDS = 1 << AXI_ID_W;
  localparam int AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int LINE_ADDR_BITS = PADDR_W - LINE_OFF_W;

  // Transaction attributes and IDs of the specification
  localparam logic [3:0] AXI_CACHE_LINE = 4'b1111;
  localparam logic [3:0] AXI_CACHE_IO = 4'b0000;
  localparam logic [2:0] AXI_PROT_INSN = 3'b100;
  localparam int AXI_WB_IDS = 8;
  localparam logic [AXI_ID_W-1:0] AXI_IO_WRITE_ID = 4'd8;
  localparam int AXI_IO_WRITES_MAX = 8;
  localparam int AXI_IO_READS_MAX = 1;

  // Interrupt bits as in mip
  localparam int MIP_MSIP = 3;
  localparam int MIP_MTIP = 7;
  localparam int MIP_SEIP = 9;
  localparam int MIP_MEIP = 11;

  // Seeded source of random numbers (splitmix64), the same on every simulator
  class jc_rng;
    logic [63:0] state;

    function new(longint unsigned seed, longint unsigned salt);
      state = seed ^ (salt * 64'h9E37_79B9_7F4A_7C15);
      void'(next());
    endfunction

    function logic [63:0] next();
      logic [63:0] z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    // Draw in [0, n)
    function int unsigned below(int unsigned n);
      logic [63:0] r;
      if (n == 0) return 0;
      r = next() >> 16;
      return int'(r % 64'(n));
    endfunction

    // Draw in [lo, hi]
    function int unsigned range(int unsigned lo, int unsigned hi);
      if (hi <= lo) return lo;
      return lo + below(hi - lo + 1);
    endfunction

    // True with a chance of pct percent
    function bit chance(int unsigned pct);
      return below(100) < pct;
    endfunction

    // True with a chance of pm per mille
    function bit chance_pm(int unsigned pm);
      return below(1000) < pm;
    endfunction
  endclass

  // Plusarg readers with defaults
  function automatic longint unsigned plus_dec(string name, longint unsigned dflt);
    longint unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return dflt;
  endfunction

  function automatic longint unsigned plus_hex(string name, longint unsigned dflt);
    logic [63:0] value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return dflt;
  endfunction

  function automatic longint unsigned plus_seed();
    return plus_dec("seed", 1);
  endfunction

  // One AXI read or write burst
  class jc_axi_txn;
    logic [AXI_ID_W-1:0] id;
    logic [PADDR_W-1:0] addr;
    int len;
    int size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [1:0] resp;
    longint unsigned seq;
    longint unsigned accept_cycle;
    longint unsigned due;
    int beat;
    bit held;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];

    // Address of beat i of an INCR or FIXED burst
    function logic [PADDR_W-1:0] beat_addr(int i);
      logic [PADDR_W-1:0] base;
      base = (addr >> size) << size;
      if (i == 0) return addr;
      if (burst == AXI_BURST_FIXED) return addr;
      return base + PADDR_W'(i << size);
    endfunction
  endclass

  // I/O reads as the L2 model answered them, in order, for the commit of their loads
  typedef struct {
    logic [PADDR_W-1:0] addr;
    int size;
    logic [63:0] data;
    logic [1:0] resp;
  } io_read_t;
  io_read_t io_reads[$];

  function automatic bit is_io(logic [PADDR_W-1:0] addr);
    return addr < IO_LIMIT;
  endfunction

  function automatic logic [LINE_ADDR_BITS-1:0] line_of(logic [PADDR_W-1:0] addr);
    return addr[PADDR_W-1:LINE_OFF_W];
  endfunction

endpackage
