// Reference hart CSRs, traps and interrupts
#include <cstdio>

#include "jc_ref_hart.h"
#include "jc_ref_system.h"

namespace jc {

namespace {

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

constexpr uint64_t kMedelegMask = 0xb3feull;
constexpr uint64_t kMcounterenMask = 0x7;

// Interrupt priority, highest first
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
      return config_.has_s;
    case kCsrMcounteren:
      return config_.has_u;
    default:
      break;
  }
  if (number >= kCsrMhpmcounter3 && number <= kCsrMhpmcounter31) return true;
  if (number >= kCsrMhpmevent3 && number <= kCsrMhpmevent31) return true;
  return false;
}

bool Hart::csr_known_unimplemented(unsigned number) const {
  // CSRs this core has that the model does not model yet
  if (config_.ext_f && number >= kCsrFflags && number <= kCsrFcsr) return true;
  if (config_.has_s && number >= kCsrSstatus && number <= kCsrSatp) return true;
  if (config_.has_u && (number == kCsrMenvcfg || number == kCsrMcountinhibit)) return true;
  if (number >= kCsrPmpcfg0 && number <= kCsrPmpaddr63) return true;
  return false;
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
    default:
      return 0;
  }
}

void Hart::csr_write(unsigned number, uint64_t value, Commit& commit) {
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
    case kCsrMedeleg:
      medeleg_ = value & kMedelegMask;
      break;
    case kCsrMideleg:
      mideleg_ = value & (kMipSsip | kMipStip | kMipSeip);
      break;
    case kCsrMie:
      mie_ = value & (kMipMsip | kMipMtip | kMipMeip | (config_.has_s ? (kMipSsip | kMipStip | kMipSeip) : 0));
      break;
    case kCsrMtvec:
      // Reserved modes 2 and 3 read back as 0 and 1
      mtvec_ = value & ~2ull;
      break;
    case kCsrMcounteren:
      mcounteren_ = value & kMcounterenMask;
      break;
    case kCsrMscratch:
      mscratch_ = value;
      break;
    case kCsrMepc:
      mepc_ = value & ~1ull;
      break;
    case kCsrMcause:
      mcause_ = value;
      break;
    case kCsrMtval:
      mtval_ = value;
      break;
    case kCsrMip:
      mip_software_ = value & (config_.has_s ? (kMipSsip | kMipStip | kMipSeip) : 0);
      break;
    case kCsrMcycle:
      mcycle_ = value;
      counters_written_ = true;
      break;
    case kCsrMinstret:
      minstret_ = value;
      counters_written_ = true;
      break;
    default:
      // misa, hardwired counters and events ignore writes
      break;
  }
  commit.csr_writes.push_back(CsrWrite{number, csr_read(number)});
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
  if (!csr_exists(number)) {
    if (csr_known_unimplemented(number)) {
      char text[64];
      std::snprintf(text, sizeof(text), "CSR 0x%03x", number);
      throw UnimplementedSignal{text};
    }
    throw TrapSignal{kCauseIllegal, insn};
  }
  if (((number >> 8) & 3) > priv_) throw TrapSignal{kCauseIllegal, insn};
  if (writes && (number >> 10) == 3) throw TrapSignal{kCauseIllegal, insn};

  uint64_t old = csr_read(number);

  // Counter values and interrupt levels depend on timing, so they come from the trace
  const bool timed = number == kCsrCycle || number == kCsrTime || number == kCsrInstret || number == kCsrMcycle ||
                     number == kCsrMinstret;
  const bool trace_value = seen_ != nullptr && !seen_->trap && seen_->rd_we && seen_->rd == rd && rd != 0;
  if (timed && trace_value) {
    old = seen_->rd_data;
    commit.rd_from_trace = true;
  } else if (number == kCsrMip && trace_value) {
    uint64_t inputs = kMipMsip | kMipMtip | kMipMeip;
    if (config_.has_s && (mip_software_ & kMipSeip) == 0) inputs |= kMipSeip;
    old = (old & ~inputs) | (seen_->rd_data & inputs);
    commit.rd_from_trace = true;
  }

  if (writes) {
    uint64_t next = source;
    if (op == 2) next = old | source;
    if (op == 3) next = old & ~source;
    csr_write(number, next, commit);
  }
  write_rd(rd, old, commit);
}

void Hart::execute_mret(Commit& commit) {
  if (priv_ != kPrivM) throw TrapSignal{kCauseIllegal, 0x30200073};
  const unsigned target = (mstatus_ >> kStatusMppShift) & 3;
  if (target != kPrivM) {
    char text[64];
    std::snprintf(text, sizeof(text), "MRET to privilege mode %u", target);
    throw UnimplementedSignal{text};
  }
  uint64_t next = mstatus_ & ~(kStatusMie | kStatusMpp);
  if ((mstatus_ & kStatusMpie) != 0) next |= kStatusMie;
  next |= kStatusMpie;
  const unsigned least = config_.has_u ? kPrivU : kPrivM;
  next |= static_cast<uint64_t>(least) << kStatusMppShift;
  mstatus_ = next;
  priv_ = target;
  next_pc(mepc_);
  commit.csr_writes.push_back(CsrWrite{kCsrMstatus, mstatus_read()});
}

void Hart::trap_entry(uint64_t cause, uint64_t tval, bool interrupt, Commit& commit) {
  if (priv_ != kPrivM) throw UnimplementedSignal{"trap taken below machine mode"};
  commit.slot.trap = true;
  commit.slot.intr = interrupt;
  commit.slot.cause = static_cast<uint32_t>(cause);
  commit.slot.tval = tval;

  mepc_ = pc_;
  mcause_ = (interrupt ? (1ull << 63) : 0) | cause;
  mtval_ = tval;
  uint64_t next = mstatus_ & ~(kStatusMpie | kStatusMie | kStatusMpp);
  if ((mstatus_ & kStatusMie) != 0) next |= kStatusMpie;
  next |= static_cast<uint64_t>(priv_) << kStatusMppShift;
  mstatus_ = next;
  priv_ = kPrivM;

  // A trap ends any reservation
  reservation_valid_ = false;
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
  // Machine-level interrupts are the ones not delegated, enabled by MIE in M mode and always below it
  const uint64_t pending = mip_read() & mie_ & ~mideleg_;
  const bool enabled = priv_ < kPrivM || (mstatus_ & kStatusMie) != 0;
  return enabled ? pending : 0;
}

unsigned Hart::highest_priority(uint64_t ready) const {
  for (unsigned code : kInterruptOrder) {
    if ((ready >> code) & 1) return code;
  }
  return 0;
}

bool Hart::wakeup_pending() const { return (mip_read() & mie_) != 0; }

}  // namespace jc
