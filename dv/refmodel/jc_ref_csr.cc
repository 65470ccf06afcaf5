// Reference hart CSRs, traps and interrupts
#include <cstdio>
#include <initializer_list>

#include "jc_ref_hart.h"
#include "jc_ref_system.h"

namespace jc {

namespace {

constexpr uint64_t kMedelegMask = 0xb3feull;
constexpr uint64_t kCounterenMask = 0x7;
constexpr uint64_t kMcountinhibitMask = 0x5;
constexpr uint64_t kSupervisorInterrupts = kMipSsip | kMipStip | kMipSeip;
constexpr uint64_t kSstatusMask = kStatusSie | kStatusSpie | kStatusSpp | kStatusFs | kStatusSum | kStatusMxr;
constexpr unsigned kSatpModeShift = 60;
constexpr uint64_t kSatpModeBare = 0;
constexpr uint64_t kSatpModeSv39 = 8;

// Interrupt priority within one privilege level, highest first
constexpr unsigned kInterruptOrder[] = {kIrqMachineExternal,    kIrqMachineSoftware, kIrqMachineTimer,
                                        kIrqSupervisorExternal, kIrqSupervisorSoftware, kIrqSupervisorTimer};

}  // namespace

uint64_t Hart::mstatus_mask() const {
  uint64_t mask = kStatusMie | kStatusMpie | kStatusMpp;
  if (config_.has_s) mask |= kStatusSie | kStatusSpie | kStatusSpp | kStatusSum | kStatusMxr | kStatusTvm | kStatusTsr;
  if (config_.has_u) mask |= kStatusMprv | kStatusTw;
  if (config_.ext_f || config_.has_s) mask |= kStatusFs;
  return mask;
}

uint64_t Hart::mstatus_read() const {
  uint64_t value = mstatus_;
  if (config_.has_u) value |= kStatusUxl;
  if (config_.has_s) value |= kStatusSxl;
  if ((mstatus_ & kStatusFs) == kStatusFs) value |= kStatusSd;
  return value;
}

uint64_t Hart::mip_read() const {
  const uint64_t writable = config_.has_s ? (kMipSsip | kMipStip | kMipSeip) : 0;
  uint64_t levels = irq_levels_ & (kMipMsip | kMipMtip | kMipMeip);
  if (config_.has_s) levels |= irq_levels_ & kMipSeip;
  return (mip_software_ & writable) | levels;
}

bool Hart::csr_exists(unsigned number) const {
  switch (number) {
    case kCsrMstatus:
    case kCsrMisa:
    case kCsrMie:
    case kCsrMtvec:
    case kCsrMscratch:
    case kCsrMepc:
    case kCsrMcause:
    case kCsrMtval:
    case kCsrMip:
    case kCsrMcycle:
    case kCsrMinstret:
    case kCsrMcountinhibit:
    case kCsrCycle:
    case kCsrTime:
    case kCsrInstret:
    case kCsrMvendorid:
    case kCsrMarchid:
    case kCsrMimpid:
    case kCsrMhartid:
    case kCsrMconfigptr:
      return true;
    case kCsrMedeleg:
    case kCsrMideleg:
    case kCsrSstatus:
    case kCsrSie:
    case kCsrStvec:
    case kCsrScounteren:
    case kCsrSenvcfg:
    case kCsrSscratch:
    case kCsrSepc:
    case kCsrScause:
    case kCsrStval:
    case kCsrSip:
    case kCsrSatp:
      return config_.has_s;
    case kCsrMcounteren:
    case kCsrMenvcfg:
      return config_.has_u;
    case kCsrFflags:
    case kCsrFrm:
    case kCsrFcsr:
      return config_.ext_f;
    default:
      break;
  }
  if (number >= kCsrMhpmcounter3 && number <= kCsrMhpmcounter31) return true;
  if (number >= kCsrMhpmevent3 && number <= kCsrMhpmevent31) return true;

  // RV64 has the even pmpcfg registers only
  if (number >= kCsrPmpcfg0 && number <= kCsrPmpcfg15) return (number & 1) == 0;
  if (number >= kCsrPmpaddr0 && number <= kCsrPmpaddr63) return true;
  return false;
}

// Counters below M mode need their mcounteren bit, and in U mode their scounteren bit as well
bool Hart::counter_enabled(unsigned number) const {
  if (number < kCsrCycle || number > kCsrHpmcounter31) return true;
  const uint64_t bit = 1ull << (number - kCsrCycle);
  if (priv_ < kPrivM && (mcounteren_ & bit) == 0) return false;
  if (priv_ < kPrivS && config_.has_s && (scounteren_ & bit) == 0) return false;
  return true;
}

uint64_t Hart::csr_read(unsigned number) const {
  switch (number) {
    case kCsrMstatus:
      return mstatus_read();
    case kCsrMisa:
      return config_.misa();
    case kCsrMedeleg:
      return medeleg_;
    case kCsrMideleg:
      return mideleg_;
    case kCsrMie:
      return mie_;
    case kCsrMtvec:
      return mtvec_;
    case kCsrMcounteren:
      return mcounteren_;
    case kCsrMcountinhibit:
      return mcountinhibit_;
    case kCsrMscratch:
      return mscratch_;
    case kCsrMepc:
      return mepc_;
    case kCsrMcause:
      return mcause_;
    case kCsrMtval:
      return mtval_;
    case kCsrMip:
      return mip_read();
    case kCsrSstatus:
      return mstatus_read() & (kSstatusMask | kStatusUxl | kStatusSd);
    case kCsrSie:
      return mie_ & mideleg_;
    case kCsrSip:
      return mip_read() & mideleg_;
    case kCsrStvec:
      return stvec_;
    case kCsrScounteren:
      return scounteren_;
    case kCsrSscratch:
      return sscratch_;
    case kCsrSepc:
      return sepc_;
    case kCsrScause:
      return scause_;
    case kCsrStval:
      return stval_;
    case kCsrSatp:
      return satp_;
    case kCsrMcycle:
    case kCsrCycle:
      return mcycle_;
    case kCsrMinstret:
    case kCsrInstret:
      return minstret_;
    case kCsrTime:
      return system_->mtime;
    case kCsrMhartid:
      return hart_id_;
    case kCsrFflags:
      return fflags_;
    case kCsrFrm:
      return frm_;
    case kCsrFcsr:
      return (frm_ << 5) | fflags_;
    default:
      break;
  }
  if (number >= kCsrPmpcfg0 && number <= kCsrPmpcfg15) return pmpcfg_read(number);
  if (number >= kCsrPmpaddr0 && number <= kCsrPmpaddr15) return pmpaddr_[number - kCsrPmpaddr0];
  return 0;
}

void Hart::csr_write(unsigned number, uint64_t value, Commit& commit) {
  if (fp_csr_write(number, value, commit)) return;

  // The CSR whose write is logged, as Spike names it
  unsigned logged = number;
  switch (number) {
    case kCsrMstatus: {
      uint64_t next = value & mstatus_mask();

      // Keep MPP unchanged when the value names an absent mode
      const unsigned mpp = (next >> kStatusMppShift) & 3;
      const bool legal = mpp == kPrivM || (mpp == kPrivS && config_.has_s) || (mpp == kPrivU && config_.has_u);
      if (!legal) next = (next & ~kStatusMpp) | (mstatus_ & kStatusMpp);
      mstatus_ = next;
      break;
    }
    case kCsrSstatus:
      mstatus_ = (mstatus_ & ~kSstatusMask) | (value & kSstatusMask);
      logged = kCsrMstatus;
      break;
    case kCsrMedeleg:
      medeleg_ = value & kMedelegMask;
      break;
    case kCsrMideleg:
      mideleg_ = value & kSupervisorInterrupts;
      break;
    case kCsrMie:
      mie_ = value & (kMipMsip | kMipMtip | kMipMeip | (config_.has_s ? kSupervisorInterrupts : 0));
      break;
    case kCsrSie:
      mie_ = (mie_ & ~mideleg_) | (value & mideleg_);
      commit.csr_writes.push_back(CsrWrite{kCsrSie, mie_ & mideleg_});
      logged = kCsrMie;
      break;
    case kCsrMtvec:
      // Reserved modes 2 and 3 read back as 0 and 1
      mtvec_ = value & ~2ull;
      break;
    case kCsrStvec:
      stvec_ = value & ~2ull;
      break;
    case kCsrMcounteren:
      mcounteren_ = value & kCounterenMask;
      break;
    case kCsrScounteren:
      scounteren_ = value & kCounterenMask;
      break;
    case kCsrMcountinhibit:
      mcountinhibit_ = value & kMcountinhibitMask;
      break;
    case kCsrMscratch:
      mscratch_ = value;
      break;
    case kCsrSscratch:
      sscratch_ = value;
      break;
    case kCsrMepc:
      mepc_ = value & ~1ull;
      break;
    case kCsrSepc:
      sepc_ = value & ~1ull;
      break;
    case kCsrMcause:
      mcause_ = value;
      break;
    case kCsrScause:
      scause_ = value;
      break;
    case kCsrMtval:
      mtval_ = value;
      break;
    case kCsrStval:
      stval_ = value;
      break;
    case kCsrMip:
      mip_software_ = value & (config_.has_s ? kSupervisorInterrupts : 0);
      break;
    case kCsrSip:
      // Only a delegated SSIP is writable here
      mip_software_ = (mip_software_ & ~(mideleg_ & kMipSsip)) | (value & mideleg_ & kMipSsip);
      logged = kCsrMip;
      break;
    case kCsrSatp: {
      // A write that names an unsupported mode changes nothing
      const uint64_t mode = value >> kSatpModeShift;
      if (mode == kSatpModeBare || mode == kSatpModeSv39) satp_ = value;
      break;
    }
    case kCsrMcycle:
      mcycle_ = value;
      counters_written_ = true;
      break;
    case kCsrMinstret:
      minstret_ = value;
      counters_written_ = true;
      break;
    default:
      if (number >= kCsrPmpcfg0 && number <= kCsrPmpcfg15) {
        pmpcfg_write(number, value);
      } else if (number >= kCsrPmpaddr0 && number <= kCsrPmpaddr63) {
        pmpaddr_write(number - kCsrPmpaddr0, value);
      }

      // misa, envcfg, hardwired counters and events ignore writes
      break;
  }
  commit.csr_writes.push_back(CsrWrite{logged, csr_read(logged)});
}

void Hart::execute_csr(uint32_t insn, Commit& commit) {
  const unsigned number = insn >> 20;
  const unsigned f3 = (insn >> 12) & 7;
  const unsigned rd = (insn >> 7) & 0x1f;
  const unsigned source_field = (insn >> 15) & 0x1f;
  const bool immediate = (f3 & 4) != 0;
  const unsigned op = f3 & 3;
  const uint64_t source = immediate ? source_field : x_[source_field];
  const bool writes = op == 1 || source_field != 0;

  // Access checks
  if (!csr_exists(number)) throw TrapSignal{kCauseIllegal, insn};
  if (number >= kCsrFflags && number <= kCsrFcsr && fp_off()) throw TrapSignal{kCauseIllegal, insn};
  if (((number >> 8) & 3) > priv_) throw TrapSignal{kCauseIllegal, insn};
  if (writes && (number >> 10) == 3) throw TrapSignal{kCauseIllegal, insn};
  if (!counter_enabled(number)) throw TrapSignal{kCauseIllegal, insn};
  if (number == kCsrSatp && priv_ == kPrivS && (mstatus_ & kStatusTvm) != 0) throw TrapSignal{kCauseIllegal, insn};

  uint64_t old = csr_read(number);

  // Counter values and interrupt levels depend on timing, so they come from the trace
  const bool timed = number == kCsrCycle || number == kCsrTime || number == kCsrInstret || number == kCsrMcycle ||
                     number == kCsrMinstret;
  const bool trace_value = seen_ != nullptr && !seen_->trap && seen_->rd_we && seen_->rd == rd && rd != 0;
  if (timed && trace_value) {
    old = seen_->rd_data;
    commit.rd_from_trace = true;
  } else if ((number == kCsrMip || number == kCsrSip) && trace_value) {
    uint64_t inputs = kMipMsip | kMipMtip | kMipMeip;
    if (config_.has_s && (mip_software_ & kMipSeip) == 0) inputs |= kMipSeip;
    if (number == kCsrSip) inputs &= mideleg_;
    old = (old & ~inputs) | (seen_->rd_data & inputs);
    commit.rd_from_trace = true;
  }

  if (writes) {
    // CSRRS and CSRRC on mip and sip start from the software bits, not the SEIP input
    uint64_t base = old;
    if (number == kCsrMip) base = (old & ~kMipSeip) | (mip_software_ & kMipSeip);
    if (number == kCsrSip) base = (old & ~kMipSeip) | (mip_software_ & mideleg_ & kMipSeip);
    uint64_t next = source;
    if (op == 2) next = base | source;
    if (op == 3) next = base & ~source;
    csr_write(number, next, commit);
  }
  write_rd(rd, old, commit);
}

void Hart::execute_mret(Commit& commit) {
  if (priv_ != kPrivM) throw TrapSignal{kCauseIllegal, 0x30200073};
  const unsigned target = (mstatus_ >> kStatusMppShift) & 3;
  uint64_t next = mstatus_ & ~(kStatusMie | kStatusMpp);
  if ((mstatus_ & kStatusMpie) != 0) next |= kStatusMie;
  next |= kStatusMpie;
  const unsigned least = config_.has_u ? kPrivU : kPrivM;
  next |= static_cast<uint64_t>(least) << kStatusMppShift;

  // Leaving M mode clears MPRV
  if (target != kPrivM) next &= ~kStatusMprv;
  mstatus_ = next;
  priv_ = target;
  next_pc(mepc_);
  commit.csr_writes.push_back(CsrWrite{kCsrMstatus, mstatus_read()});
}

void Hart::execute_sret(Commit& commit) {
  const bool trapped = priv_ == kPrivS && (mstatus_ & kStatusTsr) != 0;
  if (!config_.has_s || priv_ < kPrivS || trapped) throw TrapSignal{kCauseIllegal, 0x10200073};
  const unsigned target = (mstatus_ & kStatusSpp) != 0 ? kPrivS : kPrivU;
  uint64_t next = mstatus_ & ~(kStatusSie | kStatusSpp | kStatusMprv);
  if ((mstatus_ & kStatusSpie) != 0) next |= kStatusSie;
  next |= kStatusSpie;
  mstatus_ = next;
  priv_ = target;
  next_pc(sepc_);
  commit.csr_writes.push_back(CsrWrite{kCsrMstatus, mstatus_read()});
}

void Hart::trap_entry(uint64_t cause, uint64_t tval, bool interrupt, Commit& commit) {
  commit.slot.trap = true;
  commit.slot.intr = interrupt;
  commit.slot.cause = static_cast<uint32_t>(cause);
  commit.slot.tval = tval;

  // A trap ends any reservation
  reservation_valid_ = false;
  const uint64_t code = (interrupt ? (1ull << 63) : 0) | cause;

  // Delegated traps from S and U mode go to S mode
  const uint64_t delegated = interrupt ? mideleg_ : medeleg_;
  if (priv_ <= kPrivS && cause < 64 && ((delegated >> cause) & 1) != 0) {
    sepc_ = pc_;
    scause_ = code;
    stval_ = tval;
    uint64_t next = mstatus_ & ~(kStatusSpie | kStatusSie | kStatusSpp);
    if ((mstatus_ & kStatusSie) != 0) next |= kStatusSpie;
    if (priv_ == kPrivS) next |= kStatusSpp;
    mstatus_ = next;
    priv_ = kPrivS;
    const uint64_t base = stvec_ & ~3ull;
    pc_ = (interrupt && (stvec_ & 3) == 1) ? base + 4 * cause : base;
    return;
  }

  mepc_ = pc_;
  mcause_ = code;
  mtval_ = tval;
  uint64_t next = mstatus_ & ~(kStatusMpie | kStatusMie | kStatusMpp);
  if ((mstatus_ & kStatusMie) != 0) next |= kStatusMpie;
  next |= static_cast<uint64_t>(priv_) << kStatusMppShift;
  mstatus_ = next;
  priv_ = kPrivM;
  const uint64_t base = mtvec_ & ~3ull;
  pc_ = (interrupt && (mtvec_ & 3) == 1) ? base + 4 * cause : base;
}

void Hart::take_interrupt(unsigned code, Commit& commit) {
  commit = Commit();
  commit.slot.pc = pc_;
  commit.priv = priv_;
  try {
    trap_entry(code, 0, true, commit);
  } catch (const UnimplementedSignal& signal) {
    commit.unimplemented = true;
    commit.what = signal.what;
  }
}

void Hart::take_exception(unsigned cause, uint64_t tval, Commit& commit) {
  commit = Commit();
  commit.slot.pc = pc_;
  commit.priv = priv_;
  try {
    trap_entry(cause, tval, false, commit);
  } catch (const UnimplementedSignal& signal) {
    commit.unimplemented = true;
    commit.what = signal.what;
  }
}

uint64_t Hart::interrupts_ready() const {
  const uint64_t pending = mip_read() & mie_;

  // Interrupts not delegated are enabled by MIE in M mode and always below it
  const bool machine_enabled = priv_ < kPrivM || (mstatus_ & kStatusMie) != 0;
  uint64_t ready = machine_enabled ? pending & ~mideleg_ : 0;

  // Delegated ones by SIE in S mode, always in U mode and never in M mode
  const bool supervisor_enabled = priv_ < kPrivS || (priv_ == kPrivS && (mstatus_ & kStatusSie) != 0);
  if (supervisor_enabled) ready |= pending & mideleg_;
  return ready;
}

unsigned Hart::highest_priority(uint64_t ready) const {
  // Interrupts taken to M mode come before those delegated to S mode
  for (const uint64_t level : {ready & ~mideleg_, ready & mideleg_}) {
    for (unsigned code : kInterruptOrder) {
      if ((level >> code) & 1) return code;
    }
  }
  return 0;
}

bool Hart::wakeup_pending() const { return (mip_read() & mie_) != 0; }

}  // namespace jc
