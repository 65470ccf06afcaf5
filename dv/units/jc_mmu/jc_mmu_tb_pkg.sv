// Sv39, PMP and memory models for the translation unit test

package jc_mmu_tb_pkg;

  localparam longint unsigned PA_LIMIT = 64'h100_0000_0000;
  localparam longint unsigned IO_TOP = 64'h8000_0000;

  // Access kinds and privileges as the privileged specification numbers them
  localparam int ACC_FETCH = 0;
  localparam int ACC_LOAD = 1;
  localparam int ACC_STORE = 2;
  localparam int PRV_U = 0;
  localparam int PRV_S = 1;
  localparam int PRV_M = 3;

  // Outcome of a translation before the final PMP and PMA check
  localparam int X_OK = 0;
  localparam int X_PAGE = 1;
  localparam int X_ACCESS = 2;
  localparam int X_POISON = 3;

  typedef struct {
    int kind;
    longint unsigned pa;
    int steps;
  } xlate_t;

  // Translation state of one hart
  typedef struct {
    int priv;
    bit mprv;
    int mpp;
    bit sum;
    bit mxr;
    bit sv39;
    bit [15:0] asid;
    bit [43:0] root;
  } ctx_t;

  function automatic int fault_cause(int acc, int kind);
    if (kind == X_POISON) return 24;
    case (acc)
      ACC_FETCH: return (kind == X_PAGE) ? 12 : 1;
      ACC_LOAD:  return (kind == X_PAGE) ? 13 : 5;
      default:   return (kind == X_PAGE) ? 15 : 7;
    endcase
  endfunction

  // Deterministic generator, so that both simulators see the same stimulus
  class rng_t;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % (longint'(hi) - longint'(lo) + 64'd1));
    endfunction

    function bit pct(int p);
      return range(0, 99) < p;
    endfunction
  endclass

  // Physical memory: 8-byte words, pages that answer with a bus error, lines held by the L1D,
  // and words that the L1D holds with an uncorrectable error in a dirty line
  class mem_model;
    bit [63:0] words[longint unsigned];
    bit err_page[longint unsigned];
    bit cold_line[longint unsigned];
    bit poison_word[longint unsigned];

    function bit [63:0] rd(longint unsigned pa);
      if (words.exists(pa >> 3)) return words[pa>>3];
      return 64'd0;
    endfunction

    function void wr(longint unsigned pa, bit [63:0] value);
      words[pa>>3] = value;
    endfunction

    function bit is_err(longint unsigned pa);
      return err_page.exists(pa >> 12);
    endfunction

    function bit is_cold(longint unsigned pa);
      return cold_line.exists(pa >> 6);
    endfunction

    function bit is_poison(longint unsigned pa);
      return poison_word.exists(pa >> 3) && !is_cold(pa);
    endfunction
  endclass

  // PMP registers of the harts, written and checked as the privileged specification says
  class pmp_model;
    bit [ 7:0] cfg [2][16];
    bit [37:0] addr[2][16];

    function void reset();
      foreach (cfg[h, i]) begin
        cfg[h][i]  = 8'd0;
        addr[h][i] = 38'd0;
      end
    endfunction

    function bit locked(int h, int i);
      return cfg[h][i][7];
    endfunction

    function void write(int h, int csr, bit [63:0] data);
      if (csr == 'h3A0 || csr == 'h3A2) begin
        int base = (csr == 'h3A0) ? 0 : 8;
        for (int b = 0; b < 8; b++) begin
          bit [7:0] v = data[8*b+:8];
          if (locked(h, base + b)) continue;
          v[6:5] = 2'b00;
          if (!v[0]) v[1] = 1'b0;
          cfg[h][base+b] = v;
        end
      end else if (csr >= 'h3B0 && csr <= 'h3BF) begin
        int i = csr - 'h3B0;
        if (locked(h, i)) return;
        if (i < 15 && locked(h, i + 1) && cfg[h][i+1][4:3] == 2'd1) return;
        addr[h][i] = data[37:0];
      end
    endfunction

    function bit [63:0] read(int h, int csr);
      bit [63:0] v = 64'd0;
      if (csr == 'h3A0 || csr == 'h3A2) begin
        int base = (csr == 'h3A0) ? 0 : 8;
        for (int b = 0; b < 8; b++) v[8*b+:8] = cfg[h][base+b];
      end else if (csr >= 'h3B0 && csr <= 'h3BF) begin
        v[37:0] = addr[h][csr-'h3B0];
      end
      return v;
    endfunction

    // Does entry i cover byte a
    function bit covers(int h, int i, longint unsigned a);
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned na;
      int ones;
      case (cfg[h][i][4:3])
        2'd1: begin
          lo = (i == 0) ? 0 : (longint'(addr[h][i-1]) << 2);
          hi = longint'(addr[h][i]) << 2;
          return (a >= lo) && (a < hi);
        end
        2'd2: return (a >> 2) == longint'(addr[h][i]);
        2'd3: begin
          na   = addr[h][i];
          ones = 0;
          while (ones < 38 && na[ones]) ones++;
          lo = (na >> (ones + 1)) << (ones + 3);
          hi = lo + (64'd1 << (ones + 3));
          return (a >= lo) && (a < hi);
        end
        default: return 1'b0;
      endcase
    endfunction

    function bit check(int h, longint unsigned pa, int bytes, int acc, int priv);
      for (int i = 0; i < 16; i++) begin
        int n = 0;
        for (int b = 0; b < bytes; b++) if (covers(h, i, pa + b)) n++;
        if (n == 0) continue;
        if (n != bytes) return 1'b0;
        if (priv == PRV_M && !cfg[h][i][7]) return 1'b1;
        case (acc)
          ACC_FETCH: return cfg[h][i][2];
          ACC_LOAD:  return cfg[h][i][0];
          default:   return cfg[h][i][1];
        endcase
      end
      return (priv == PRV_M);
    endfunction
  endclass

  // Sv39 translation, following the privileged specification's algorithm step by step
  function automatic xlate_t translate(mem_model mem, pmp_model pmp, int h, ctx_t c, bit [40:0] va,
                                       int acc);
    xlate_t r;
    int priv = (acc != ACC_FETCH && c.priv == PRV_M && c.mprv) ? c.mpp : c.priv;
    longint unsigned a;
    bit [63:0] pte;
    int i;
    bit [8:0] vpn[3];
    bit [43:0] ppn;
    longint unsigned pa_ppn;
    r.kind  = X_OK;
    r.pa    = 0;
    r.steps = 0;
    if (priv == PRV_M || !c.sv39) begin
      if (va[40]) r.kind = X_ACCESS;
      else r.pa = va[39:0];
      return r;
    end
    if (va[40:39] != {2{va[38]}}) begin
      r.kind = X_PAGE;
      return r;
    end
    vpn[0] = va[20:12];
    vpn[1] = va[29:21];
    vpn[2] = va[38:30];
    a = longint'(c.root) << 12;
    i = 2;
    forever begin
      longint unsigned pte_addr = a + vpn[i] * 8;
      r.steps++;
      // Step 2: the PTE access must pass the physical-memory checks
      if (pte_addr >= PA_LIMIT || pte_addr < IO_TOP || !pmp.check(
              h, pte_addr, 8, ACC_LOAD, PRV_S
          ) || mem.is_err(
              pte_addr
          )) begin
        r.kind = X_ACCESS;
        return r;
      end
      if (mem.is_poison(pte_addr)) begin
        r.kind = X_POISON;
        return r;
      end
      pte = mem.rd(pte_addr);
      // Step 3: invalid, reserved encoding or reserved bits
      if (!pte[0] || (!pte[1] && pte[2]) || pte[63:54] != 0) begin
        r.kind = X_PAGE;
        return r;
      end
      // Step 4: a pointer to the next level
      if (!pte[1] && !pte[3]) begin
        if (pte[7] || pte[6] || pte[4]) begin
          r.kind = X_PAGE;
          return r;
        end
        i = i - 1;
        if (i < 0) begin
          r.kind = X_PAGE;
          return r;
        end
        a = longint'(pte[53:10]) << 12;
        continue;
      end
      break;
    end
    // Step 5: permissions of the leaf
    if (priv == PRV_U && !pte[4]) r.kind = X_PAGE;
    if (priv == PRV_S && pte[4] && (acc == ACC_FETCH || !c.sum)) r.kind = X_PAGE;
    case (acc)
      ACC_FETCH: if (!pte[3]) r.kind = X_PAGE;
      ACC_LOAD:  if (!(pte[1] || (c.mxr && pte[3]))) r.kind = X_PAGE;
      default:   if (!pte[2]) r.kind = X_PAGE;
    endcase
    if (r.kind != X_OK) return r;
    // Step 6: misaligned superpage
    ppn = pte[53:10];
    if ((i == 2 && ppn[17:0] != 0) || (i == 1 && ppn[8:0] != 0)) begin
      r.kind = X_PAGE;
      return r;
    end
    // Step 7: Svade, no hardware update of A and D
    if (!pte[6] || (acc == ACC_STORE && !pte[7])) begin
      r.kind = X_PAGE;
      return r;
    end
    // Step 8: physical address
    pa_ppn = ppn;
    if (i >= 1) pa_ppn = (pa_ppn & ~64'h1FF) | vpn[0];
    if (i == 2) pa_ppn = (pa_ppn & ~64'h3FE00) | (longint'(vpn[1]) << 9);
    r.pa = (pa_ppn << 12) | va[11:0];
    if (r.pa >= PA_LIMIT) r.kind = X_ACCESS;
    return r;
  endfunction

  // Data access outcome: translation, then PMP on the physical address
  function automatic int data_cause(mem_model mem, pmp_model pmp, int h, ctx_t c, bit [40:0] va,
                                    bit store, int bytes, output longint unsigned pa);
    xlate_t r = translate(mem, pmp, h, c, va, store ? ACC_STORE : ACC_LOAD);
    int priv = (c.priv == PRV_M && c.mprv) ? c.mpp : c.priv;
    pa = r.pa;
    if (r.kind != X_OK) return fault_cause(store ? ACC_STORE : ACC_LOAD, r.kind);
    if (!pmp.check(h, r.pa, bytes, store ? ACC_STORE : ACC_LOAD, priv)) return store ? 7 : 5;
    return 0;
  endfunction

  // Fetch of one 4-byte word: PMA and PMP
  function automatic bit fetch_word_ok(pmp_model pmp, int h, ctx_t c, longint unsigned pa);
    if (pa < IO_TOP) return 1'b0;
    return pmp.check(h, pa, 4, ACC_FETCH, c.priv);
  endfunction

  // Page tables built at random, with every page size and the faulting encodings
  class pt_builder;
    mem_model mem;
    rng_t rng;
    rng_t lay;
    longint unsigned next_table;
    longint unsigned table_pages[$];
    bit [40:0] vas[2][4][$];
    bit [43:0] roots[2][4];
    int gvpn2[2];
    int n_as;

    function new(mem_model m, rng_t r, longint unsigned pool);
      mem = m;
      rng = r;
      next_table = pool;
      n_as = 3;
    endfunction

    function longint unsigned alloc_table();
      longint unsigned pa = next_table;
      next_table += 4096;
      table_pages.push_back(pa);
      // Most table lines are held by the L1D, some are not
      for (int l = 0; l < 64; l++) if (rng.range(0, 99) < 35) mem.cold_line[(pa>>6)+l] = 1'b1;
      return pa;
    endfunction

    function bit [63:0] pointer(longint unsigned table_pa, bit g);
      bit [63:0] p = 64'd0;
      p[53:10] = table_pa >> 12;
      p[0] = 1'b1;
      p[5] = g;
      return p;
    endfunction

    // A leaf of the given level with random permissions and the odd cases mixed in
    function bit [63:0] leaf(int level, bit g);
      bit [63:0] p = 64'd0;
      bit [43:0] ppn;
      int pick = rng.range(0, 99);
      bit odd_ppn = (pick >= 8 && pick < 30);
      ppn = rng.next();
      ppn[43:28] = 16'd0;
      if (ppn[27:19] == 0) ppn[27] = 1'b1;
      if (pick < 8) ppn[27:19] = 9'd0;
      if (pick >= 8 && pick < 16) ppn[43:28] = rng.range(1, 65535);
      if (level >= 1 && !(pick >= 16 && pick < 30)) ppn[8:0] = 9'd0;
      if (level == 2 && !(pick >= 16 && pick < 30)) ppn[17:9] = 9'd0;
      if (level >= 1 && pick >= 16 && pick < 30 && ppn[8:0] == 0) ppn[0] = 1'b1;
      p[53:10] = ppn;
      p[0] = odd_ppn || (rng.range(0, 99) >= 4);
      p[1] = odd_ppn || (rng.range(0, 99) < 75);
      p[2] = (rng.range(0, 99) < 55);
      p[3] = (rng.range(0, 99) < 55);
      if (!p[1] && !p[3]) p[1] = (rng.range(0, 99) >= 5);
      if (!p[1] && !p[3]) p[3] = !p[2];
      p[4] = rng.range(0, 1);
      p[5] = g;
      p[6] = odd_ppn || (rng.range(0, 99) < 88);
      p[7] = (rng.range(0, 99) < 65);
      if (!odd_ppn && rng.range(0, 99) < 3) p[63:54] = rng.range(1, 1023);
      return p;
    endfunction

    // A pointer with something wrong with it, to a table whose entry at index is a valid leaf
    function bit [63:0] odd_pointer(int index, int level);
      longint unsigned t = alloc_table();
      bit [63:0] p = pointer(t, 1'b0);
      bit [63:0] l = leaf(level, 1'b0);
      l[0] = 1'b1;
      l[1] = 1'b1;
      l[6] = 1'b1;
      l[63:54] = 10'd0;
      mem.wr(t + index * 8, l);
      case (rng.range(
          0, 6
      ))
        0: p[53:38] = rng.range(1, 65535);
        1: p[53:10] = rng.range(1, 'h7FFFF);
        2: p[6] = 1'b1;
        3: p[7] = 1'b1;
        4: p[4] = 1'b1;
        5: p[63:54] = 10'h200;
        default: mem.err_page[p[53:10]] = 1'b1;
      endcase
      return p;
    endfunction

    function bit [40:0] va_of(int v2, int v1, int v0);
      bit [40:0] va;
      va[38:30] = v2;
      va[29:21] = v1;
      va[20:12] = v0;
      va[11:0]  = rng.range(0, 4095);
      va[40:39] = {2{va[38]}};
      return va;
    endfunction

    // Several addresses inside one superpage, so that they spread over L2 TLB sets
    function void push_super(int h, int a, int v2, int v1);
      for (int k = 0; k < 3; k++) begin
        int w1 = (v1 < 0) ? rng.range(0, 511) : v1;
        int w0 = rng.range(0, 511);
        vas[h][a].push_back(va_of(v2, w1, w0));
      end
    endfunction

    // A level-1 table with 2 MiB leaves and level-0 tables; lay picks the layout, rng the contents
    function longint unsigned mid_table(int h, int a, int v2, bit g, bit shared);
      longint unsigned t1 = alloc_table();
      int n1 = lay.range(4, 9);
      for (int k = 0; k < n1; k++) begin
        int v1 = lay.range(0, 511);
        int pick = lay.range(0, 99);
        if (pick < 35) begin
          mem.wr(t1 + v1 * 8, leaf(1, g));
          push_super(h, a, v2, v1);
        end else if (pick < 85) begin
          longint unsigned t0 = alloc_table();
          int n0 = lay.range(3, 8);
          mem.wr(t1 + v1 * 8, pointer(t0, 1'b0));
          for (int j = 0; j < n0; j++) begin
            // Hart 1 moves some pages by VPN bit 7, which lands them in hart 0's L2 TLB sets
            int v0 = lay.range(0, 511) ^ ((h == 1 && rng.range(0, 1) == 1) ? 'h80 : 0);
            if (lay.range(0, 99) < 5) mem.wr(t0 + v0 * 8, pointer(alloc_table(), 1'b0));
            else mem.wr(t0 + v0 * 8, leaf(0, g || (rng.range(0, 99) < 10 && shared)));
            vas[h][a].push_back(va_of(v2, v1, v0));
          end
          vas[h][a].push_back(va_of(v2, v1, lay.range(0, 511)));
        end else begin
          int v0 = lay.range(0, 511);
          mem.wr(t1 + v1 * 8, odd_pointer(v0, 0));
          vas[h][a].push_back(va_of(v2, v1, v0));
        end
      end
      return t1;
    endfunction

    // Address spaces of a hart: private regions and one global region shared by all of them.
    // Every hart gets the same layout of virtual addresses with its own tables and leaves, and
    // the address spaces of a hart reuse root slots with different tables.
    function void build_hart(int h, longint unsigned layout_seed);
      longint unsigned root[4];
      int g2;
      longint unsigned gtab;
      lay = new(layout_seed);
      g2 = 256 + lay.range(0, 255);
      gvpn2[h] = g2;
      for (int a = 0; a < n_as; a++) begin
        root[a] = alloc_table();
        roots[h][a] = root[a] >> 12;
      end
      gtab = mid_table(h, 0, g2, 1'b0, 1'b1);
      for (int a = 0; a < n_as; a++) begin
        mem.wr(root[a] + g2 * 8, pointer(gtab, 1'b1));
        if (a > 0) begin
          for (int k = 0; k < vas[h][0].size(); k++) begin
            if (vas[h][0][k][38:30] == g2) vas[h][a].push_back(vas[h][0][k]);
          end
        end
      end
      for (int a = 0; a < n_as; a++) begin
        int n2 = lay.range(3, 5);
        int used[int];
        used[g2] = 1;
        for (int k = 0; k < n2; k++) begin
          int v2 = lay.range(0, 7) * 64 + (k % 4);
          int pick = lay.range(0, 99);
          if (used.exists(v2)) continue;
          used[v2] = 1;
          if (pick < 18) begin
            mem.wr(root[a] + v2 * 8, leaf(2, 1'b0));
            push_super(h, a, v2, -1);
          end else if (pick < 85) begin
            mem.wr(root[a] + v2 * 8, pointer(mid_table(h, a, v2, 1'b0, 1'b0), 1'b0));
          end else begin
            int v1 = lay.range(0, 511);
            mem.wr(root[a] + v2 * 8, odd_pointer(v1, 1));
            vas[h][a].push_back(va_of(v2, v1, lay.range(0, 511)));
          end
        end
        // Unmapped and non-canonical addresses
        vas[h][a].push_back(va_of(lay.range(0, 511), 0, 0));
        begin
          bit [40:0] bad = va_of(lay.range(0, 511), 1, 1);
          bad[40:39] = 2'b10;
          vas[h][a].push_back(bad);
        end
      end
    endfunction

    // Addresses of the PTEs that a walk of va reads, empty when the walk faults on an access
    function automatic void walk_path(int h, bit [43:0] root, bit [40:0] va,
                                      ref longint unsigned path[$]);
      longint unsigned a = longint'(root) << 12;
      bit [8:0] vpn[3];
      path.delete();
      vpn[0] = va[20:12];
      vpn[1] = va[29:21];
      vpn[2] = va[38:30];
      for (int i = 2; i >= 0; i--) begin
        longint unsigned pte_addr = a + vpn[i] * 8;
        bit [63:0] pte;
        if (pte_addr >= PA_LIMIT || pte_addr < IO_TOP || mem.is_err(pte_addr)) begin
          path.delete();
          return;
        end
        path.push_back(pte_addr);
        pte = mem.rd(pte_addr);
        if (!pte[0] || pte[1] || pte[3] || pte[63:54] != 0) return;
        a = longint'(pte[53:10]) << 12;
      end
    endfunction

    // Address of the last PTE that a walk of va reads, or 0
    function longint unsigned last_pte(pmp_model pmp, int h, bit [43:0] root, bit [40:0] va,
                                       output int level);
      longint unsigned a = longint'(root) << 12;
      bit [8:0] vpn[3];
      vpn[0] = va[20:12];
      vpn[1] = va[29:21];
      vpn[2] = va[38:30];
      for (int i = 2; i >= 0; i--) begin
        longint unsigned pte_addr = a + vpn[i] * 8;
        bit [63:0] pte;
        level = i;
        if (pte_addr >= PA_LIMIT || pte_addr < IO_TOP || mem.is_err(pte_addr)) return 0;
        pte = mem.rd(pte_addr);
        if (!pte[0] || pte[1] || pte[3] || pte[63:54] != 0 || i == 0) return pte_addr;
        a = longint'(pte[53:10]) << 12;
      end
      return 0;
    endfunction
  endclass

endpackage
