// Testbench DPI-C imports
package jc_dpi_pkg;

  // ELF images and the testbench memory
  import "DPI-C" function int jc_mem_load_elf(
    input  string  path,
    output longint entry
  );
  import "DPI-C" function longint jc_elf_symbol(
    input string path,
    input string name
  );
  import "DPI-C" function longint jc_mem_read64(input longint paddr);
  import "DPI-C" function void jc_mem_write64(
    input longint paddr,
    input longint data,
    input byte strb
  );

  // Reference model
  import "DPI-C" function void jc_ref_init(
    input int num_harts,
    input longint hart_id_base
  );
  import "DPI-C" function void jc_ref_reset_hart(
    input int hart,
    input longint boot_pc
  );
  import "DPI-C" function void jc_ref_set_irq(
    input int hart,
    input int mip_bits
  );
  import "DPI-C" function void jc_ref_set_mtime(input longint mtime);
  import "DPI-C" function int jc_ref_check(
    input int hart,
    input longint pc,
    input int insn,
    input int trap,
    input int intr,
    input int cause,
    input longint tval,
    input int rd_we,
    input int rd_fp,
    input int rd,
    input longint rd_data,
    input int st_valid,
    input longint st_addr,
    input int st_mask,
    input longint st_data,
    input int fflags
  );
  import "DPI-C" function string jc_ref_last_error();
  import "DPI-C" function void jc_ref_accept_bus_faults(input int enable);
  import "DPI-C" function void jc_ref_accept_poison(input int enable);

  // A write of another agent, seen by the model's memory from now on
  import "DPI-C" function void jc_ref_mem_write64(
    input longint paddr,
    input longint data
  );

  // Writes of an agent outside the core, which the RVWMO checker judges in shared regions, also
  // for a single hart once it accepts them
  import "DPI-C" function void jc_ref_accept_agent(input int enable);
  import "DPI-C" function void jc_ref_agent_write64(
    input longint paddr,
    input longint data
  );
  import "DPI-C" function int jc_ref_last_load(output longint addr);
  import "DPI-C" function int jc_ref_last_store(output longint paddr);

  // What the last checked slot was: bit 0 FP instruction, 1 FP load, 2 FP store, 3 I/O access,
  // 5:4 privilege, 6 data through Sv39, 7 FP load judged by the RVWMO checker, 8 SC failed after
  // a store of the other hart to its line, 11:9 bus fault (1 fetch, 2 load, 3 I/O load, 4 walk)
  import "DPI-C" function int jc_ref_last_info();

  // Access type of the walk of the last slot that took cause 24 with a PTE read of that address
  // (1 fetch, 2 load, 3 store, else 0), and the PTE the model's walk read last
  import "DPI-C" function int jc_ref_last_walk_poison(output longint pte);
  import "DPI-C" function void jc_ref_read_error_window(
    input longint lo,
    input longint hi
  );

  // Memory-order checker of shared data
  import "DPI-C" function int jc_ref_final_byte(
    input longint paddr,
    input int value
  );
  import "DPI-C" function string jc_ref_memory_order_summary();
  import "DPI-C" function longint jc_ref_read64(input longint paddr);

endpackage
