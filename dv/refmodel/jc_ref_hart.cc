// Reference hart execution
#include "jc_ref_hart.h"

#include "jc_ref_fields.h"
#include "jc_ref_system.h"

namespace jc {

namespace {

// Fields of the integer instructions
inline unsigned funct7(uint32_t insn) { return insn >> 25; }

inline int64_t imm_b(uint32_t insn) {
  const uint32_t value = (insn & 0x80000000) | ((insn & 0x80) << 23) | ((insn >> 1) & 0x3f000000) | ((insn << 12) & 0x00f00000);
  return static_cast<int32_t>(value) >> 19;
}
inline int64_t imm_u(uint32_t insn) { return static_cast<int32_t>(insn & 0xfffff000); }
inline int64_t imm_j(uint32_t insn) {
  const uint32_t value = (insn & 0x80000000) | ((insn & 0xff000) << 11) | ((insn & 0x100000) << 2) | ((insn >> 9) & 0x3ff000);
  return static_cast<int32_t>(value) >> 11;
}

inline uint64_t sext32(uint64_t value) { return static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(value))); }

// Major opcodes
enum : unsigned {
  kOpLoad = 0x03,
  kOpLoadFp = 0x07,
  kOpMiscMem = 0x0f,
  kOpImm = 0x13,
  kOpAuipc = 0x17,
  kOpImm32 = 0x1b,
  kOpStore = 0x23,
  kOpStoreFp = 0x27,
  kOpAmo = 0x2f,
  kOpOp = 0x33,
  kOpLui = 0x37,
  kOpOp32 = 0x3b,
  kOpMadd = 0x43,
  kOpMsub = 0x47,
  kOpNmsub = 0x4b,
  kOpNmadd = 0x4f,
  kOpFp = 0x53,
  kOpBranch = 0x63,
  kOpJalr = 0x67,
  kOpJal = 0x6f,
  kOpSystem = 0x73,
};

// M extension results
uint64_t divide(uint64_t a, uint64_t b, unsigned f3, bool word) {
  if (word) {
    const int32_t sa = static_cast<int32_t>(a);
    const int32_t sb = static_cast<int32_t>(b);
    const uint32_t ua = static_cast<uint32_t>(a);
    const uint32_t ub = static_cast<uint32_t>(b);
    switch (f3) {
      case 4:
        if (sb == 0) return ~0ull;
        if (sa == INT32_MIN && sb == -1) return sext32(static_cast<uint32_t>(INT32_MIN));
        return sext32(static_cast<uint32_t>(sa / sb));
      case 5:
        if (ub == 0) return ~0ull;
        return sext32(ua / ub);
      case 6:
        if (sb == 0) return sext32(ua);
        if (sa == INT32_MIN && sb == -1) return 0;
        return sext32(static_cast<uint32_t>(sa % sb));
      default:
        if (ub == 0) return sext32(ua);
        return sext32(ua % ub);
    }
  }
  const int64_t sa = static_cast<int64_t>(a);
  const int64_t sb = static_cast<int64_t>(b);
  switch (f3) {
    case 4:
      if (sb == 0) return ~0ull;
      if (sa == INT64_MIN && sb == -1) return a;
      return static_cast<uint64_t>(sa / sb);
    case 5:
      if (b == 0) return ~0ull;
      return a / b;
    case 6:
      if (sb == 0) return a;
      if (sa == INT64_MIN && sb == -1) return 0;
      return static_cast<uint64_t>(sa % sb);
    default:
      if (b == 0) return a;
      return a % b;
  }
}

uint64_t multiply(uint64_t a, uint64_t b, unsigned f3) {
  using s128 = __int128;
  using u128 = unsigned __int128;
  switch (f3) {
    case 0:
      return a * b;
    case 1:
      return static_cast<uint64_t>((static_cast<s128>(static_cast<int64_t>(a)) * static_cast<int64_t>(b)) >> 64);
    case 2:
      return static_cast<uint64_t>((static_cast<s128>(static_cast<int64_t>(a)) * static_cast<s128>(static_cast<u128>(b))) >> 64);
    default:
      return static_cast<uint64_t>((static_cast<u128>(a) * b) >> 64);
  }
}

}  // namespace

Hart::Hart(System& system, unsigned index, uint64_t hart_id, const IsaConfig& config)
    : system_(&system), index_(index), hart_id_(hart_id), config_(config) {}

void Hart::reset(uint64_t boot_pc) {
  for (uint64_t& reg : x_) reg = 0;
  for (uint64_t& reg : f_) reg = 0;
  fflags_ = 0;
  frm_ = 0;
  pc_ = boot_pc;
  priv_ = kPrivM;
  mstatus_ = 0;
  medeleg_ = 0;
  mideleg_ = 0;
  mie_ = 0;
  mip_software_ = 0;
  mtvec_ = 0;
  mcounteren_ = 0;
  mscratch_ = 0;
  mepc_ = 0;
  mcause_ = 0;
  mtval_ = 0;
  mcycle_ = 0;
  minstret_ = 0;
  mcountinhibit_ = 0;
  stvec_ = 0;
  scounteren_ = 0;
  sscratch_ = 0;
  sepc_ = 0;
  scause_ = 0;
  stval_ = 0;
  satp_ = 0;
  for (unsigned entry = 0; entry < kPmpEntries; entry++) {
    pmpcfg_[entry] = 0;
    pmpaddr_[entry] = 0;
  }
  reservation_valid_ = false;
  reservation_addr_ = 0;
}

void Hart::step(const Slot* seen, Commit& commit) {
  commit = Commit();
  commit.slot.pc = pc_;
  commit.priv = priv_;
  seen_ = seen;
  counters_written_ = false;
  try {
    const uint32_t insn = fetch(commit);
    pc_next_ = pc_ + commit.length;
    if (commit.length == 2) {
      execute_rvc(insn, commit);
    } else {
      execute(insn, commit);
    }

    // Retire, with the accrued flags that the trace shows after an F or D instruction
    pc_ = pc_next_;
    if ((fp_insn_class(commit.slot.insn) & kFpInsn) != 0) commit.slot.fflags = fflags_;
    if (!counters_written_) {
      if ((mcountinhibit_ & 4) == 0) minstret_++;
      if ((mcountinhibit_ & 1) == 0) mcycle_++;
    }
  } catch (const TrapSignal& trap) {
    commit.slot.rd_we = false;
    commit.slot.rd = 0;
    commit.slot.rd_data = 0;
    commit.slot.st_valid = false;
    commit.load_valid = false;
    commit.store_size = 0;
    commit.csr_writes.clear();
    commit.rd_from_trace = false;
    trap_entry(trap.cause, trap.tval, false, commit);
  } catch (const UnimplementedSignal& signal) {
    commit.unimplemented = true;
    commit.what = signal.what;
  }
  seen_ = nullptr;
}

uint32_t Hart::fetch(Commit& commit) {
  // Translate and check each half on its own, since the upper one can lie in another page
  commit.fetch_paddr[0] = translate(pc_, 2, Access::kFetch, priv_);
  const uint32_t low = static_cast<uint32_t>(system_->memory.read(commit.fetch_paddr[0], 2));
  if ((low & 3) != 3) {
    commit.length = 2;
    commit.slot.insn = low;
    return low;
  }
  commit.fetch_paddr[1] = translate(pc_ + 2, 2, Access::kFetch, priv_);
  const uint32_t insn = low | (static_cast<uint32_t>(system_->memory.read(commit.fetch_paddr[1], 2)) << 16);
  commit.length = 4;
  commit.slot.insn = insn;
  return insn;
}

void Hart::write_rd(unsigned rd, uint64_t value, Commit& commit) {
  if (rd == 0) return;
  x_[rd] = value;
  commit.slot.rd_we = true;
  commit.slot.rd = rd;
  commit.slot.rd_data = value;
}

void Hart::execute(uint32_t insn, Commit& commit) {
  const unsigned rd = rd_of(insn);
  const uint64_t rs1 = x_[rs1_of(insn)];
  switch (opcode(insn)) {
    case kOpLui:
      write_rd(rd, static_cast<uint64_t>(imm_u(insn)), commit);
      return;
    case kOpAuipc:
      write_rd(rd, pc_ + static_cast<uint64_t>(imm_u(insn)), commit);
      return;
    case kOpJal:
      write_rd(rd, pc_ + commit.length, commit);
      next_pc(pc_ + static_cast<uint64_t>(imm_j(insn)));
      return;
    case kOpJalr: {
      if (funct3(insn) != 0) break;
      const uint64_t target = (rs1 + static_cast<uint64_t>(imm_i(insn))) & ~1ull;
      write_rd(rd, pc_ + commit.length, commit);
      next_pc(target);
      return;
    }
    case kOpBranch:
      execute_branch(insn, commit);
      return;
    case kOpLoad:
      execute_load(insn, commit);
      return;
    case kOpStore:
      execute_store(insn, commit);
      return;
    case kOpImm:
      execute_op_imm(insn, false, commit);
      return;
    case kOpImm32:
      execute_op_imm(insn, true, commit);
      return;
    case kOpOp:
      execute_op(insn, false, commit);
      return;
    case kOpOp32:
      execute_op(insn, true, commit);
      return;
    case kOpMiscMem:
      // FENCE.I has nothing to do because the model fetches from memory every step
      if (funct3(insn) == 0 || funct3(insn) == 1) return;
      break;
    case kOpAmo:
      if (!config_.ext_a) break;
      execute_amo(insn, commit);
      return;
    case kOpSystem:
      execute_system(insn, commit);
      return;
    case kOpLoadFp:
    case kOpStoreFp:
    case kOpMadd:
    case kOpMsub:
    case kOpNmsub:
    case kOpNmadd:
    case kOpFp:
      floating_point(insn, commit);
      return;
    default:
      break;
  }
  throw TrapSignal{kCauseIllegal, insn};
}

void Hart::execute_branch(uint32_t insn, Commit& commit) {
  (void)commit;
  const uint64_t a = x_[rs1_of(insn)];
  const uint64_t b = x_[rs2_of(insn)];
  bool taken = false;
  switch (funct3(insn)) {
    case 0:
      taken = a == b;
      break;
    case 1:
      taken = a != b;
      break;
    case 4:
      taken = static_cast<int64_t>(a) < static_cast<int64_t>(b);
      break;
    case 5:
      taken = static_cast<int64_t>(a) >= static_cast<int64_t>(b);
      break;
    case 6:
      taken = a < b;
      break;
    case 7:
      taken = a >= b;
      break;
    default:
      throw TrapSignal{kCauseIllegal, insn};
  }
  if (taken) next_pc(pc_ + static_cast<uint64_t>(imm_b(insn)));
}

void Hart::execute_op_imm(uint32_t insn, bool word, Commit& commit) {
  const unsigned rd = rd_of(insn);
  const uint64_t a = x_[rs1_of(insn)];
  const int64_t imm = imm_i(insn);
  const unsigned f3 = funct3(insn);
  const unsigned shamt = (insn >> 20) & (word ? 0x1f : 0x3f);
  const unsigned shift_funct = word ? funct7(insn) : (insn >> 26);
  const unsigned arith_funct = word ? 0x20 : 0x10;
  uint64_t result = 0;
  if (word) {
    switch (f3) {
      case 0:
        result = sext32(a + static_cast<uint64_t>(imm));
        break;
      case 1:
        if (shift_funct != 0) throw TrapSignal{kCauseIllegal, insn};
        result = sext32(static_cast<uint32_t>(a) << shamt);
        break;
      case 5:
        if (shift_funct == 0) {
          result = sext32(static_cast<uint32_t>(a) >> shamt);
        } else if (shift_funct == arith_funct) {
          result = sext32(static_cast<uint32_t>(static_cast<int32_t>(a) >> shamt));
        } else {
          throw TrapSignal{kCauseIllegal, insn};
        }
        break;
      default:
        throw TrapSignal{kCauseIllegal, insn};
    }
    write_rd(rd, result, commit);
    return;
  }
  switch (f3) {
    case 0:
      result = a + static_cast<uint64_t>(imm);
      break;
    case 1:
      if (shift_funct != 0) throw TrapSignal{kCauseIllegal, insn};
      result = a << shamt;
      break;
    case 2:
      result = static_cast<int64_t>(a) < imm ? 1 : 0;
      break;
    case 3:
      result = a < static_cast<uint64_t>(imm) ? 1 : 0;
      break;
    case 4:
      result = a ^ static_cast<uint64_t>(imm);
      break;
    case 5:
      if (shift_funct == 0) {
        result = a >> shamt;
      } else if (shift_funct == arith_funct) {
        result = static_cast<uint64_t>(static_cast<int64_t>(a) >> shamt);
      } else {
        throw TrapSignal{kCauseIllegal, insn};
      }
      break;
    case 6:
      result = a | static_cast<uint64_t>(imm);
      break;
    default:
      result = a & static_cast<uint64_t>(imm);
      break;
  }
  write_rd(rd, result, commit);
}

void Hart::execute_op(uint32_t insn, bool word, Commit& commit) {
  const unsigned rd = rd_of(insn);
  const uint64_t a = x_[rs1_of(insn)];
  const uint64_t b = x_[rs2_of(insn)];
  const unsigned f3 = funct3(insn);
  const unsigned f7 = funct7(insn);
  uint64_t result = 0;

  // M extension
  if (f7 == 1) {
    if (!config_.ext_m) throw TrapSignal{kCauseIllegal, insn};
    if (f3 >= 4) {
      result = divide(a, b, f3, word);
    } else if (word) {
      if (f3 != 0) throw TrapSignal{kCauseIllegal, insn};
      result = sext32(static_cast<uint32_t>(a) * static_cast<uint32_t>(b));
    } else {
      result = multiply(a, b, f3);
    }
    write_rd(rd, result, commit);
    return;
  }

  if (f7 != 0 && f7 != 0x20) throw TrapSignal{kCauseIllegal, insn};
  const bool alt = f7 == 0x20;
  if (word) {
    const unsigned shamt = b & 0x1f;
    switch (f3) {
      case 0:
        result = sext32(alt ? a - b : a + b);
        break;
      case 1:
        if (alt) throw TrapSignal{kCauseIllegal, insn};
        result = sext32(static_cast<uint32_t>(a) << shamt);
        break;
      case 5:
        result = alt ? sext32(static_cast<uint32_t>(static_cast<int32_t>(a) >> shamt))
                     : sext32(static_cast<uint32_t>(a) >> shamt);
        break;
      default:
        throw TrapSignal{kCauseIllegal, insn};
    }
    write_rd(rd, result, commit);
    return;
  }
  const unsigned shamt = b & 0x3f;
  if (alt && f3 != 0 && f3 != 5) throw TrapSignal{kCauseIllegal, insn};
  switch (f3) {
    case 0:
      result = alt ? a - b : a + b;
      break;
    case 1:
      result = a << shamt;
      break;
    case 2:
      result = static_cast<int64_t>(a) < static_cast<int64_t>(b) ? 1 : 0;
      break;
    case 3:
      result = a < b ? 1 : 0;
      break;
    case 4:
      result = a ^ b;
      break;
    case 5:
      result = alt ? static_cast<uint64_t>(static_cast<int64_t>(a) >> shamt) : a >> shamt;
      break;
    case 6:
      result = a | b;
      break;
    default:
      result = a & b;
      break;
  }
  write_rd(rd, result, commit);
}

uint64_t Hart::load_value(uint64_t addr, uint64_t paddr, unsigned size, unsigned rd, Commit& commit, bool fp) {
  commit.load_valid = true;
  commit.load_addr = addr;
  commit.load_paddr = paddr;
  bool other_writer = false;
  uint64_t value = 0;
  if (!is_io(paddr)) value = system_->load(index_, paddr, size, other_writer);

  // I/O data and data last written by another hart come from the trace
  const bool from_trace = is_io(paddr) || other_writer;
  const bool traced_rd = seen_ != nullptr && !seen_->trap && seen_->rd_we && seen_->rd_fp == fp && seen_->rd == rd;
  if (from_trace && traced_rd && (fp || rd != 0)) {
    commit.rd_from_trace = true;
    return seen_->rd_data;
  }
  return value;
}

void Hart::store_value(uint64_t addr, uint64_t paddr, uint64_t value, unsigned size, Commit& commit) {
  const uint64_t mask = size == 8 ? ~0ull : ((1ull << (8 * size)) - 1);
  const unsigned offset = addr & 7;
  commit.slot.st_valid = true;
  commit.slot.st_addr = addr;
  commit.slot.st_mask = ((1u << size) - 1) << offset;
  commit.slot.st_data = (value & mask) << (8 * offset);
  commit.store_size = size;
  commit.store_paddr = paddr;
  commit.store_value = value & mask;
  if (!is_io(paddr)) system_->store(index_, paddr, value & mask, size);
}

void Hart::execute_load(uint32_t insn, Commit& commit) {
  const unsigned f3 = funct3(insn);
  if (f3 == 7) throw TrapSignal{kCauseIllegal, insn};
  const unsigned size = 1u << (f3 & 3);
  const uint64_t addr = x_[rs1_of(insn)] + static_cast<uint64_t>(imm_i(insn));
  if ((addr & (size - 1)) != 0) throw TrapSignal{kCauseLoadMisaligned, addr};
  const uint64_t paddr = translate(addr, size, Access::kLoad, data_priv());
  const unsigned rd = rd_of(insn);
  uint64_t value = load_value(addr, paddr, size, rd, commit);
  if (!commit.rd_from_trace) {
    switch (f3) {
      case 0:
        value = static_cast<uint64_t>(static_cast<int64_t>(static_cast<int8_t>(value)));
        break;
      case 1:
        value = static_cast<uint64_t>(static_cast<int64_t>(static_cast<int16_t>(value)));
        break;
      case 2:
        value = sext32(value);
        break;
      default:
        break;
    }
  }
  write_rd(rd, value, commit);
}

void Hart::execute_store(uint32_t insn, Commit& commit) {
  const unsigned f3 = funct3(insn);
  if (f3 > 3) throw TrapSignal{kCauseIllegal, insn};
  const unsigned size = 1u << f3;
  const uint64_t addr = x_[rs1_of(insn)] + static_cast<uint64_t>(imm_s(insn));
  if ((addr & (size - 1)) != 0) throw TrapSignal{kCauseStoreMisaligned, addr};
  const uint64_t paddr = translate(addr, size, Access::kStore, data_priv());
  store_value(addr, paddr, x_[rs2_of(insn)], size, commit);
}

void Hart::execute_amo(uint32_t insn, Commit& commit) {
  const unsigned f3 = funct3(insn);
  const unsigned f5 = insn >> 27;
  if (f3 != 2 && f3 != 3) throw TrapSignal{kCauseIllegal, insn};
  switch (f5) {
    case 0x00:
    case 0x01:
    case 0x03:
    case 0x04:
    case 0x08:
    case 0x0c:
    case 0x10:
    case 0x14:
    case 0x18:
    case 0x1c:
      break;
    case 0x02:
      if (rs2_of(insn) != 0) throw TrapSignal{kCauseIllegal, insn};
      break;
    default:
      throw TrapSignal{kCauseIllegal, insn};
  }
  const unsigned size = f3 == 2 ? 4 : 8;
  const bool word = size == 4;
  const unsigned rd = rd_of(insn);
  const uint64_t addr = x_[rs1_of(insn)];
  const uint64_t source = x_[rs2_of(insn)];
  const bool is_lr = f5 == 0x02;

  // Check alignment before translation, and refuse atomics on I/O after it
  const Access access = is_lr ? Access::kLoad : Access::kStore;
  if ((addr & (size - 1)) != 0) throw TrapSignal{is_lr ? kCauseLoadMisaligned : kCauseStoreMisaligned, addr};
  const uint64_t paddr = translate(addr, size, access, data_priv());
  if (is_io(paddr)) throw TrapSignal{is_lr ? kCauseLoadAccess : kCauseStoreAccess, addr};

  // An SC or AMO whose fill failed takes cause 7 and writes nothing, which only the bus decides
  if (!is_lr && seen_ != nullptr && seen_->trap && !seen_->intr && seen_->cause == kCauseStoreAccess &&
      seen_->tval == addr && system_->accept_bus_faults) {
    commit.atomic_bus_fault = true;
    throw TrapSignal{kCauseStoreAccess, addr};
  }

  if (is_lr) {
    uint64_t value = load_value(addr, paddr, size, rd, commit);
    if (word && !commit.rd_from_trace) value = sext32(value);
    reservation_valid_ = true;
    reservation_addr_ = paddr;
    reservation_hit_ = false;
    write_rd(rd, value, commit);
    return;
  }

  if (f5 == 0x03) {
    // A success needs the reservation, but the trace may always show a failure
    bool success = reservation_valid_ && reservation_addr_ == paddr;
    if (seen_ != nullptr && !seen_->trap && !seen_->st_valid) success = false;
    reservation_valid_ = false;
    commit.sc_failed_after_other = !success && reservation_hit_;
    if (success) store_value(addr, paddr, source, size, commit);
    write_rd(rd, success ? 0 : 1, commit);
    return;
  }

  uint64_t old = load_value(addr, paddr, size, rd, commit);
  if (word && !commit.rd_from_trace) old = sext32(old);
  const uint64_t a = word ? sext32(old) : old;
  const uint64_t b = word ? sext32(source) : source;
  uint64_t result = 0;
  switch (f5) {
    case 0x01:
      result = b;
      break;
    case 0x00:
      result = a + b;
      break;
    case 0x04:
      result = a ^ b;
      break;
    case 0x0c:
      result = a & b;
      break;
    case 0x08:
      result = a | b;
      break;
    case 0x10:
      result = static_cast<int64_t>(a) < static_cast<int64_t>(b) ? a : b;
      break;
    case 0x14:
      result = static_cast<int64_t>(a) > static_cast<int64_t>(b) ? a : b;
      break;
    case 0x18:
      result = (word ? static_cast<uint32_t>(a) < static_cast<uint32_t>(b) : a < b) ? a : b;
      break;
    default:
      result = (word ? static_cast<uint32_t>(a) > static_cast<uint32_t>(b) : a > b) ? a : b;
      break;
  }
  store_value(addr, paddr, result, size, commit);
  write_rd(rd, old, commit);
}

void Hart::execute_system(uint32_t insn, Commit& commit) {
  if (funct3(insn) != 0) {
    if (funct3(insn) == 4) throw TrapSignal{kCauseIllegal, insn};
    execute_csr(insn, commit);
    return;
  }
  switch (insn) {
    case 0x00000073:
      throw TrapSignal{priv_ == kPrivM ? kCauseEcallM : (priv_ == kPrivS ? kCauseEcallS : kCauseEcallU), 0};
    case 0x00100073:
      throw TrapSignal{kCauseBreakpoint, pc_};
    case 0x30200073:
      execute_mret(commit);
      return;
    case 0x10200073:
      execute_sret(commit);
      return;
    case 0x10500073: {
      // WFI retires at once, is refused in U mode when S mode exists, and in S mode under TW
      const bool refused =
          (priv_ == kPrivU && config_.has_s) || (priv_ < kPrivM && (mstatus_ & kStatusTw) != 0);
      if (refused) throw TrapSignal{kCauseIllegal, insn};
      return;
    }
    default:
      // SFENCE.VMA has nothing to do because the model walks the page tables on every access
      if (funct7(insn) == 0x09 && rd_of(insn) == 0 && config_.has_s) {
        const bool trapped = priv_ == kPrivS && (mstatus_ & kStatusTvm) != 0;
        if (priv_ == kPrivU || trapped) throw TrapSignal{kCauseIllegal, insn};
        return;
      }
      break;
  }
  throw TrapSignal{kCauseIllegal, insn};
}

}  // namespace jc
