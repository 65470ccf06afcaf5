// Reference hart
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace jc {

class System;

enum Priv : unsigned {
  kPrivU = 0,
  kPrivS = 1,
  kPrivM = 3,
};

// Exception codes
enum ExceptionCause : unsigned {
  kCauseFetchMisaligned = 0,
  kCauseFetchAccess = 1,
  kCauseIllegal = 2,
  kCauseBreakpoint = 3,
  kCauseLoadMisaligned = 4,
  kCauseLoadAccess = 5,
  kCauseStoreMisaligned = 6,
  kCauseStoreAccess = 7,
  kCauseEcallU = 8,
  kCauseEcallS = 9,
  kCauseEcallM = 11,
  kCauseFetchPageFault = 12,
  kCauseLoadPageFault = 13,
  kCauseStorePageFault = 15,
  kCausePoison = 24,
};

// Interrupt codes
enum InterruptCause : unsigned {
  kIrqSupervisorSoftware = 1,
  kIrqMachineSoftware = 3,
  kIrqSupervisorTimer = 5,
  kIrqMachineTimer = 7,
  kIrqSupervisorExternal = 9,
  kIrqMachineExternal = 11,
};

// CSR numbers
enum CsrNumber : unsigned {
  kCsrFflags = 0x001,
  kCsrFrm = 0x002,
  kCsrFcsr = 0x003,
  kCsrSstatus = 0x100,
  kCsrSie = 0x104,
  kCsrStvec = 0x105,
  kCsrScounteren = 0x106,
  kCsrSenvcfg = 0x10a,
  kCsrSscratch = 0x140,
  kCsrSepc = 0x141,
  kCsrScause = 0x142,
  kCsrStval = 0x143,
  kCsrSip = 0x144,
  kCsrSatp = 0x180,
  kCsrMstatus = 0x300,
  kCsrMisa = 0x301,
  kCsrMedeleg = 0x302,
  kCsrMideleg = 0x303,
  kCsrMie = 0x304,
  kCsrMtvec = 0x305,
  kCsrMcounteren = 0x306,
  kCsrMenvcfg = 0x30a,
  kCsrMcountinhibit = 0x320,
  kCsrMhpmevent3 = 0x323,
  kCsrMhpmevent31 = 0x33f,
  kCsrMscratch = 0x340,
  kCsrMepc = 0x341,
  kCsrMcause = 0x342,
  kCsrMtval = 0x343,
  kCsrMip = 0x344,
  kCsrPmpcfg0 = 0x3a0,
  kCsrPmpcfg2 = 0x3a2,
  kCsrPmpcfg15 = 0x3af,
  kCsrPmpaddr0 = 0x3b0,
  kCsrPmpaddr15 = 0x3bf,
  kCsrPmpaddr63 = 0x3ef,
  kCsrMcycle = 0xb00,
  kCsrMinstret = 0xb02,
  kCsrMhpmcounter3 = 0xb03,
  kCsrMhpmcounter31 = 0xb1f,
  kCsrCycle = 0xc00,
  kCsrTime = 0xc01,
  kCsrInstret = 0xc02,
  kCsrHpmcounter3 = 0xc03,
  kCsrHpmcounter31 = 0xc1f,
  kCsrMvendorid = 0xf11,
  kCsrMarchid = 0xf12,
  kCsrMimpid = 0xf13,
  kCsrMhartid = 0xf14,
  kCsrMconfigptr = 0xf15,
};

// mip and mie bits
constexpr uint64_t kMipSsip = 1ull << kIrqSupervisorSoftware;
constexpr uint64_t kMipMsip = 1ull << kIrqMachineSoftware;
constexpr uint64_t kMipStip = 1ull << kIrqSupervisorTimer;
constexpr uint64_t kMipMtip = 1ull << kIrqMachineTimer;
constexpr uint64_t kMipSeip = 1ull << kIrqSupervisorExternal;
constexpr uint64_t kMipMeip = 1ull << kIrqMachineExternal;
constexpr uint64_t kMipInputs = kMipMsip | kMipMtip | kMipSeip | kMipMeip;

// mstatus fields
constexpr uint64_t kStatusSie = 1ull << 1;
constexpr uint64_t kStatusMie = 1ull << 3;
constexpr uint64_t kStatusSpie = 1ull << 5;
constexpr uint64_t kStatusMpie = 1ull << 7;
constexpr uint64_t kStatusSpp = 1ull << 8;
constexpr unsigned kStatusMppShift = 11;
constexpr uint64_t kStatusMpp = 3ull << kStatusMppShift;
constexpr uint64_t kStatusFs = 3ull << 13;
constexpr uint64_t kStatusMprv = 1ull << 17;
constexpr uint64_t kStatusSum = 1ull << 18;
constexpr uint64_t kStatusMxr = 1ull << 19;
constexpr uint64_t kStatusTvm = 1ull << 20;
constexpr uint64_t kStatusTw = 1ull << 21;
constexpr uint64_t kStatusTsr = 1ull << 22;
constexpr uint64_t kStatusUxl = 2ull << 32;
constexpr uint64_t kStatusSxl = 2ull << 34;
constexpr uint64_t kStatusSd = 1ull << 63;

// Memory map
constexpr uint64_t kIoLimit = 0x80000000ull;
constexpr unsigned kPhysicalAddressBits = 40;

inline bool is_io(uint64_t addr) { return addr < kIoLimit; }
inline bool outside_physical(uint64_t addr) { return (addr >> kPhysicalAddressBits) != 0; }

// Memory access kinds; AMOs, LR's store side and SC count as stores
enum class Access : unsigned {
  kFetch,
  kLoad,
  kStore,
};

constexpr unsigned kPmpEntries = 16;

// FP instruction classes: any F or D instruction, an FP load and an FP store, compressed
// forms included
constexpr unsigned kFpInsn = 1;
constexpr unsigned kFpLoadInsn = 2;
constexpr unsigned kFpStoreInsn = 4;
inline unsigned fp_insn_class(uint32_t insn) {
  if ((insn & 3) != 3) {
    const unsigned quadrant = insn & 3;
    const unsigned f3 = (insn >> 13) & 7;
    if ((quadrant == 0 || quadrant == 2) && f3 == 1) return kFpInsn | kFpLoadInsn;
    if ((quadrant == 0 || quadrant == 2) && f3 == 5) return kFpInsn | kFpStoreInsn;
    return 0;
  }
  const unsigned opcode = insn & 0x7f;
  if (opcode == 0x07) return kFpInsn | kFpLoadInsn;
  if (opcode == 0x27) return kFpInsn | kFpStoreInsn;
  if (opcode == 0x53 || opcode == 0x43 || opcode == 0x47 || opcode == 0x4b || opcode == 0x4f) return kFpInsn;
  return 0;
}

// A reservation covers one 64-byte line
constexpr unsigned kReservationShift = 6;

// One commit-trace slot
struct Slot {
  uint64_t pc = 0;
  uint32_t insn = 0;
  bool trap = false;
  bool intr = false;
  uint32_t cause = 0;
  uint64_t tval = 0;
  bool rd_we = false;
  bool rd_fp = false;
  uint32_t rd = 0;
  uint64_t rd_data = 0;
  bool st_valid = false;
  uint64_t st_addr = 0;
  uint32_t st_mask = 0;
  uint64_t st_data = 0;
  // Accrued fflags after an F or D instruction, zero in every other slot
  uint32_t fflags = 0;
};

struct CsrWrite {
  unsigned number;
  uint64_t value;
};

// Everything one step did
struct Commit {
  Slot slot;
  unsigned length = 0;
  unsigned priv = kPrivM;
  uint64_t fetch_paddr[2] = {};
  bool load_valid = false;
  uint64_t load_addr = 0;
  uint64_t load_paddr = 0;
  unsigned store_size = 0;
  uint64_t store_paddr = 0;
  uint64_t store_value = 0;
  std::vector<CsrWrite> csr_writes;
  bool rd_from_trace = false;
  bool sc_failed_after_other = false;
  bool atomic_bus_fault = false;
  bool unimplemented = false;
  std::string what;
};

struct IsaConfig {
  bool ext_a = true;
  bool ext_c = true;
  bool ext_d = false;
  bool ext_f = false;
  bool ext_m = true;
  bool has_s = true;
  bool has_u = true;

  uint64_t misa() const;
};

// Parse an ISA string such as rv64imac or rv64gc and a privilege string such as msu
bool parse_isa(const std::string& isa, const std::string& priv, IsaConfig& config, std::string& error);

const char* exception_name(unsigned cause);
const char* csr_name(unsigned number);

class Hart {
 public:
  Hart(System& system, unsigned index, uint64_t hart_id, const IsaConfig& config);

  void reset(uint64_t boot_pc);

  // Execute the instruction at pc or take its exception, with timing-dependent values from seen
  void step(const Slot* seen, Commit& commit);

  // Take interrupt code at the current pc
  void take_interrupt(unsigned code, Commit& commit);

  // Take an exception at the current pc that the model cannot predict
  void take_exception(unsigned cause, uint64_t tval, Commit& commit);

  // Interrupts pending and enabled now, as a mask of codes
  uint64_t interrupts_ready() const;
  unsigned highest_priority(uint64_t ready) const;
  bool wakeup_pending() const;

  void set_irq_levels(uint64_t levels) { irq_levels_ = levels & kMipInputs; }
  bool reservation_valid() const { return reservation_valid_; }
  uint64_t reservation_addr() const { return reservation_addr_; }
  void clear_reservation() { reservation_valid_ = false; }

  // A store of another hart to the line of the last LR, which can explain a failed SC
  void note_other_store(uint64_t paddr) {
    if ((paddr >> kReservationShift) == (reservation_addr_ >> kReservationShift)) reservation_hit_ = true;
  }
  bool reservation_hit() const { return reservation_hit_; }

  // Data accesses of the current mode go through Sv39
  bool data_translated() const;

  uint64_t pc() const { return pc_; }
  uint64_t xreg(unsigned index) const { return x_[index]; }
  uint64_t freg(unsigned index) const { return f_[index]; }
  unsigned priv() const { return priv_; }
  unsigned index() const { return index_; }
  uint64_t instret() const { return minstret_; }

  // PTE reads of the walks of the last step, for bus errors that the testbench places on them
  struct WalkRead {
    Access access;
    uint64_t vaddr;
    uint64_t pte_paddr;
  };
  mutable std::vector<WalkRead> walk_reads;

 private:
  uint32_t fetch(Commit& commit);
  void execute(uint32_t insn, Commit& commit);
  void execute_rvc(uint32_t insn, Commit& commit);
  void execute_op(uint32_t insn, bool word, Commit& commit);
  void execute_op_imm(uint32_t insn, bool word, Commit& commit);
  void execute_branch(uint32_t insn, Commit& commit);
  void execute_load(uint32_t insn, Commit& commit);
  void execute_store(uint32_t insn, Commit& commit);
  void execute_amo(uint32_t insn, Commit& commit);
  void execute_system(uint32_t insn, Commit& commit);
  void execute_csr(uint32_t insn, Commit& commit);
  void execute_mret(Commit& commit);
  void execute_sret(Commit& commit);

  // F and D
  void floating_point(uint32_t insn, Commit& commit);
  void fp_load(uint32_t insn, Commit& commit);
  void fp_store(uint32_t insn, Commit& commit);
  void fp_fused(uint32_t insn, Commit& commit);
  void fp_operation(uint32_t insn, Commit& commit);
  unsigned fp_rounding(uint32_t insn) const;
  void write_fd(unsigned rd, uint64_t value, Commit& commit);
  void fp_accrue(unsigned flags, Commit& commit);
  void fp_dirty(Commit& commit);
  bool fp_off() const { return (mstatus_ & kStatusFs) == 0; }
  bool fp_csr_write(unsigned number, uint64_t value, Commit& commit);

  // Translation and physical memory checks
  unsigned data_priv() const;
  uint64_t translate(uint64_t vaddr, unsigned size, Access access, unsigned priv) const;
  uint64_t walk_sv39(uint64_t vaddr, Access access, unsigned priv) const;
  void check_physical(uint64_t paddr, uint64_t vaddr, unsigned size, Access access, unsigned priv) const;
  bool pmp_allows(uint64_t paddr, unsigned size, Access access, unsigned priv) const;
  bool pmp_locked_address(unsigned entry) const;
  void pmpcfg_write(unsigned number, uint64_t value);
  void pmpaddr_write(unsigned entry, uint64_t value);
  uint64_t pmpcfg_read(unsigned number) const;

  uint64_t load_value(uint64_t addr, uint64_t paddr, unsigned size, unsigned rd, Commit& commit, bool fp = false);
  void store_value(uint64_t addr, uint64_t paddr, uint64_t value, unsigned size, Commit& commit);
  void write_rd(unsigned rd, uint64_t value, Commit& commit);
  void next_pc(uint64_t target) { pc_next_ = target; }

  bool csr_exists(unsigned number) const;
  bool counter_enabled(unsigned number) const;
  uint64_t csr_read(unsigned number) const;
  void csr_write(unsigned number, uint64_t value, Commit& commit);
  uint64_t mstatus_read() const;
  uint64_t mstatus_mask() const;
  uint64_t mip_read() const;
  void trap_entry(uint64_t cause, uint64_t tval, bool interrupt, Commit& commit);

  System* system_;
  unsigned index_;
  uint64_t hart_id_;
  IsaConfig config_;

  // Architectural state
  uint64_t x_[32] = {};
  uint64_t f_[32] = {};
  unsigned fflags_ = 0;
  unsigned frm_ = 0;
  uint64_t pc_ = 0;
  uint64_t pc_next_ = 0;
  unsigned priv_ = kPrivM;
  uint64_t mstatus_ = 0;
  uint64_t medeleg_ = 0;
  uint64_t mideleg_ = 0;
  uint64_t mie_ = 0;
  uint64_t mip_software_ = 0;
  uint64_t irq_levels_ = 0;
  uint64_t mtvec_ = 0;
  uint64_t mcounteren_ = 0;
  uint64_t mscratch_ = 0;
  uint64_t mepc_ = 0;
  uint64_t mcause_ = 0;
  uint64_t mtval_ = 0;
  uint64_t mcycle_ = 0;
  uint64_t minstret_ = 0;
  uint64_t mcountinhibit_ = 0;
  uint64_t stvec_ = 0;
  uint64_t scounteren_ = 0;
  uint64_t sscratch_ = 0;
  uint64_t sepc_ = 0;
  uint64_t scause_ = 0;
  uint64_t stval_ = 0;
  uint64_t satp_ = 0;
  uint8_t pmpcfg_[kPmpEntries] = {};
  uint64_t pmpaddr_[kPmpEntries] = {};
  bool reservation_valid_ = false;
  uint64_t reservation_addr_ = 0;
  bool reservation_hit_ = false;

  // Per-step bookkeeping
  const Slot* seen_ = nullptr;
  bool counters_written_ = false;
};

}  // namespace jc
