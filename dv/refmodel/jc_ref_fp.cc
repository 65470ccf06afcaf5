// Reference hart F and D instructions
#include "jc_ref_fields.h"
#include "jc_ref_hart.h"
#include "jc_ref_softfloat.h"
#include "jc_ref_system.h"

namespace jc {

namespace sf = softfloat;

namespace {

// Fields of F and D only
inline unsigned rs3_of(uint32_t insn) { return insn >> 27; }
inline unsigned format_of(uint32_t insn) { return (insn >> 25) & 3; }

inline uint64_t sext32(uint64_t value) { return static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(value))); }

enum : unsigned {
  kOpLoadFp = 0x07,
  kOpStoreFp = 0x27,
  kOpMadd = 0x43,
  kOpMsub = 0x47,
  kOpNmsub = 0x4b,
  kOpNmadd = 0x4f,
};

// OP-FP funct5 values
enum : unsigned {
  kFpAdd = 0x00,
  kFpSub = 0x01,
  kFpMul = 0x02,
  kFpDiv = 0x03,
  kFpSignInject = 0x04,
  kFpMinMax = 0x05,
  kFpConvertFormat = 0x08,
  kFpSqrt = 0x0b,
  kFpCompare = 0x14,
  kFpToInteger = 0x18,
  kFpFromInteger = 0x1a,
  kFpMoveToInteger = 0x1c,
  kFpMoveFromInteger = 0x1e,
};

constexpr uint64_t kBox = 0xffffffff00000000ull;
constexpr unsigned kFflagsMask = 0x1f;
constexpr unsigned kFrmMask = 0x7;
constexpr unsigned kFrmShift = 5;
constexpr unsigned kDynamicRounding = 7;
constexpr unsigned kLastRounding = sf::kRoundNearestMaxMagnitude;

// A single operand that is not NaN-boxed reads as the canonical NaN
uint64_t operand(sf::Format format, uint64_t reg) {
  if (format == sf::kDouble) return reg;
  return (reg & kBox) == kBox ? (reg & 0xffffffffull) : sf::canonical_nan(sf::kSingle);
}

uint64_t result(sf::Format format, uint64_t value) { return format == sf::kDouble ? value : (value | kBox); }

}  // namespace

void Hart::floating_point(uint32_t insn, Commit& commit) {
  if (!config_.ext_f || fp_off()) throw TrapSignal{kCauseIllegal, insn};
  switch (opcode(insn)) {
    case kOpLoadFp:
      fp_load(insn, commit);
      return;
    case kOpStoreFp:
      fp_store(insn, commit);
      return;
    case kOpMadd:
    case kOpMsub:
    case kOpNmsub:
    case kOpNmadd:
      fp_fused(insn, commit);
      return;
    default:
      fp_operation(insn, commit);
      return;
  }
}

void Hart::write_fd(unsigned rd, uint64_t value, Commit& commit) {
  f_[rd] = value;
  commit.slot.rd_we = true;
  commit.slot.rd_fp = true;
  commit.slot.rd = rd;
  commit.slot.rd_data = value;
  fp_dirty(commit);
}

void Hart::fp_dirty(Commit& commit) {
  if ((mstatus_ & kStatusFs) == kStatusFs) return;
  mstatus_ |= kStatusFs;
  commit.csr_writes.push_back(CsrWrite{kCsrMstatus, mstatus_read()});
}

void Hart::fp_accrue(unsigned flags, Commit& commit) {
  if (flags == 0) return;
  fflags_ |= flags;
  commit.csr_writes.push_back(CsrWrite{kCsrFflags, fflags_});
  fp_dirty(commit);
}

// Static mode, or frm for the dynamic one; the reserved modes are illegal
unsigned Hart::fp_rounding(uint32_t insn) const {
  const unsigned rm = funct3(insn) == kDynamicRounding ? frm_ : funct3(insn);
  if (rm > kLastRounding) throw TrapSignal{kCauseIllegal, insn};
  return rm;
}

// fflags, frm and fcsr writes; returns false for any other CSR
bool Hart::fp_csr_write(unsigned number, uint64_t value, Commit& commit) {
  switch (number) {
    case kCsrFflags:
      fflags_ = value & kFflagsMask;
      commit.csr_writes.push_back(CsrWrite{kCsrFflags, fflags_});
      break;
    case kCsrFrm:
      frm_ = value & kFrmMask;
      commit.csr_writes.push_back(CsrWrite{kCsrFrm, frm_});
      break;
    case kCsrFcsr:
      // Logged as its two fields, as Spike logs it
      fflags_ = value & kFflagsMask;
      frm_ = (value >> kFrmShift) & kFrmMask;
      commit.csr_writes.push_back(CsrWrite{kCsrFflags, fflags_});
      commit.csr_writes.push_back(CsrWrite{kCsrFrm, frm_});
      break;
    default:
      return false;
  }
  fp_dirty(commit);
  return true;
}

void Hart::fp_load(uint32_t insn, Commit& commit) {
  const unsigned f3 = funct3(insn);
  if (f3 != 2 && !(f3 == 3 && config_.ext_d)) throw TrapSignal{kCauseIllegal, insn};
  const unsigned size = f3 == 2 ? 4 : 8;
  const uint64_t addr = x_[rs1_of(insn)] + static_cast<uint64_t>(imm_i(insn));
  if ((addr & (size - 1)) != 0) throw TrapSignal{kCauseLoadMisaligned, addr};
  const uint64_t paddr = translate(addr, size, Access::kLoad, data_priv());
  const unsigned rd = rd_of(insn);
  uint64_t value = load_value(addr, paddr, size, rd, commit, true);
  if (!commit.rd_from_trace && size == 4) value = result(sf::kSingle, value);
  write_fd(rd, value, commit);
}

void Hart::fp_store(uint32_t insn, Commit& commit) {
  const unsigned f3 = funct3(insn);
  if (f3 != 2 && !(f3 == 3 && config_.ext_d)) throw TrapSignal{kCauseIllegal, insn};
  const unsigned size = f3 == 2 ? 4 : 8;
  const uint64_t addr = x_[rs1_of(insn)] + static_cast<uint64_t>(imm_s(insn));
  if ((addr & (size - 1)) != 0) throw TrapSignal{kCauseStoreMisaligned, addr};
  const uint64_t paddr = translate(addr, size, Access::kStore, data_priv());
  store_value(addr, paddr, f_[rs2_of(insn)], size, commit);
}

void Hart::fp_fused(uint32_t insn, Commit& commit) {
  const unsigned fmt = format_of(insn);
  if (fmt > 1 || (fmt == 1 && !config_.ext_d)) throw TrapSignal{kCauseIllegal, insn};
  const sf::Format format = fmt == 0 ? sf::kSingle : sf::kDouble;
  const unsigned rm = fp_rounding(insn);
  const unsigned op = opcode(insn);
  const bool negate_product = op == kOpNmsub || op == kOpNmadd;
  const bool negate_addend = op == kOpMsub || op == kOpNmadd;
  unsigned flags = 0;
  const uint64_t value =
      sf::fused_multiply_add(format, operand(format, f_[rs1_of(insn)]), operand(format, f_[rs2_of(insn)]),
                             operand(format, f_[rs3_of(insn)]), negate_product, negate_addend, rm, flags);
  write_fd(rd_of(insn), result(format, value), commit);
  fp_accrue(flags, commit);
}

void Hart::fp_operation(uint32_t insn, Commit& commit) {
  const unsigned fmt = format_of(insn);
  if (fmt > 1 || (fmt == 1 && !config_.ext_d)) throw TrapSignal{kCauseIllegal, insn};
  const sf::Format format = fmt == 0 ? sf::kSingle : sf::kDouble;
  const unsigned funct5 = insn >> 27;
  const unsigned f3 = funct3(insn);
  const unsigned rd = rd_of(insn);
  const unsigned rs2 = rs2_of(insn);
  const uint64_t a = operand(format, f_[rs1_of(insn)]);
  const uint64_t b = operand(format, f_[rs2]);
  const uint64_t sign_bit = format == sf::kSingle ? 1ull << 31 : 1ull << 63;
  unsigned flags = 0;
  switch (funct5) {
    case kFpAdd:
    case kFpSub:
    case kFpMul:
    case kFpDiv: {
      const unsigned rm = fp_rounding(insn);
      uint64_t value = 0;
      if (funct5 == kFpAdd) value = sf::add(format, a, b, rm, flags);
      if (funct5 == kFpSub) value = sf::sub(format, a, b, rm, flags);
      if (funct5 == kFpMul) value = sf::mul(format, a, b, rm, flags);
      if (funct5 == kFpDiv) value = sf::div(format, a, b, rm, flags);
      write_fd(rd, result(format, value), commit);
      break;
    }
    case kFpSqrt: {
      if (rs2 != 0) break;
      const unsigned rm = fp_rounding(insn);
      write_fd(rd, result(format, sf::sqrt(format, a, rm, flags)), commit);
      break;
    }
    case kFpSignInject: {
      uint64_t sign = 0;
      if (f3 == 0) {
        sign = b & sign_bit;
      } else if (f3 == 1) {
        sign = ~b & sign_bit;
      } else if (f3 == 2) {
        sign = (a ^ b) & sign_bit;
      } else {
        break;
      }
      write_fd(rd, result(format, (a & ~sign_bit) | sign), commit);
      return;
    }
    case kFpMinMax:
      if (f3 > 1) break;
      write_fd(rd, result(format, f3 == 0 ? sf::min(format, a, b, flags) : sf::max(format, a, b, flags)), commit);
      fp_accrue(flags, commit);
      return;
    case kFpConvertFormat: {
      // fmt names the result and rs2 the source
      if (!config_.ext_d || rs2 != (fmt ^ 1)) break;
      const sf::Format source = format == sf::kSingle ? sf::kDouble : sf::kSingle;
      const unsigned rm = fp_rounding(insn);
      const uint64_t value = sf::convert(format, source, operand(source, f_[rs1_of(insn)]), rm, flags);
      write_fd(rd, result(format, value), commit);
      break;
    }
    case kFpCompare: {
      bool value = false;
      if (f3 == 2) {
        value = sf::equal(format, a, b, flags);
      } else if (f3 == 1) {
        value = sf::less(format, a, b, flags);
      } else if (f3 == 0) {
        value = sf::less_equal(format, a, b, flags);
      } else {
        break;
      }
      write_rd(rd, value ? 1 : 0, commit);
      fp_accrue(flags, commit);
      return;
    }
    case kFpToInteger: {
      if (rs2 > 3) break;
      const unsigned rm = fp_rounding(insn);
      write_rd(rd, sf::to_integer(format, a, static_cast<sf::IntegerKind>(rs2), rm, flags), commit);
      fp_accrue(flags, commit);
      return;
    }
    case kFpFromInteger: {
      if (rs2 > 3) break;
      const unsigned rm = fp_rounding(insn);
      const uint64_t value = sf::from_integer(format, x_[rs1_of(insn)], static_cast<sf::IntegerKind>(rs2), rm, flags);
      write_fd(rd, result(format, value), commit);
      break;
    }
    case kFpMoveToInteger:
      if (rs2 != 0) break;
      if (f3 == 0) {
        // FMV.X.W moves the raw low 32 bits, boxed or not
        const uint64_t raw = f_[rs1_of(insn)];
        write_rd(rd, format == sf::kSingle ? sext32(raw) : raw, commit);
        return;
      }
      if (f3 == 1) {
        write_rd(rd, sf::classify(format, a), commit);
        return;
      }
      break;
    case kFpMoveFromInteger:
      if (rs2 != 0 || f3 != 0) break;
      write_fd(rd, format == sf::kSingle ? result(format, x_[rs1_of(insn)] & 0xffffffffull) : x_[rs1_of(insn)],
               commit);
      return;
    default:
      break;
  }
  if (!commit.slot.rd_we) throw TrapSignal{kCauseIllegal, insn};
  fp_accrue(flags, commit);
}

}  // namespace jc
