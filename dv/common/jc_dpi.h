// Testbench DPI-C entry points
#pragma once

#ifdef __cplusplus
extern "C" {
#endif

// ELF images and the testbench memory
int jc_mem_load_elf(const char* path, long long* entry);
long long jc_elf_symbol(const char* path, const char* name);
long long jc_mem_read64(long long paddr);
void jc_mem_write64(long long paddr, long long data, char strb);

// Reference model
void jc_ref_init(int num_harts, long long hart_id_base);
void jc_ref_reset_hart(int hart, long long boot_pc);
void jc_ref_set_irq(int hart, int mip_bits);
void jc_ref_set_mtime(long long mtime);
int jc_ref_check(int hart, long long pc, int insn, int trap, int intr, int cause, long long tval, int rd_we,
                 int rd_fp, int rd, long long rd_data, int st_valid, long long st_addr, int st_mask,
                 long long st_data, int fflags);
const char* jc_ref_last_error(void);
void jc_ref_accept_bus_faults(int enable);
void jc_ref_accept_poison(int enable);
void jc_ref_mem_write64(long long paddr, long long data);
void jc_ref_accept_agent(int enable);
void jc_ref_agent_write64(long long paddr, long long data);
int jc_ref_last_load(long long* addr);
int jc_ref_last_store(long long* paddr);
int jc_ref_last_info(void);
int jc_ref_last_walk_poison(long long* pte);
void jc_ref_read_error_window(long long lo, long long hi);

// Memory-order checker of shared data
int jc_ref_final_byte(long long paddr, int value);
const char* jc_ref_memory_order_summary(void);
long long jc_ref_read64(long long paddr);

#ifdef __cplusplus
}
#endif
