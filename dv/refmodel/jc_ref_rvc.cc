// Reference hart compressed instructions
#include "jc_ref_hart.h"
#include "jc_ref_system.h"

namespace jc {

namespace {

inline uint32_t bit(uint32_t value, unsigned position) { return (value >> position) & 1; }
inline uint32_t bits(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((1u << (high - low + 1)) - 1);
}
inline int32_t sign_extend(uint32_t value, unsigned width) {
  const uint32_t shift = 32 - width;
  return static_cast<int32_t>(value << shift) >> shift;
}

// 32-bit encoders
uint32_t enc_r(uint32_t f7, uint32_t rs2, uint32_t rs1, uint32_t f3, uint32_t rd, uint32_t op) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}
uint32_t enc_i(int32_t imm, uint32_t rs1, uint32_t f3, uint32_t rd, uint32_t op) {
  return (static_cast<uint32_t>(imm & 0xfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}
uint32_t enc_s(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t f3, uint32_t op) {
  const uint32_t value = static_cast<uint32_t>(imm);
  return (bits(value, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (bits(value, 4, 0) << 7) | op;
}
uint32_t enc_b(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t f3) {
  const uint32_t value = static_cast<uint32_t>(imm);
  return (bit(value, 12) << 31) | (bits(value, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
         (bits(value, 4, 1) << 8) | (bit(value, 11) << 7) | 0x63;
}
uint32_t enc_j(int32_t imm, uint32_t rd) {
  const uint32_t value = static_cast<uint32_t>(imm);
  return (bit(value, 20) << 31) | (bits(value, 10, 1) << 21) | (bit(value, 11) << 20) | (bits(value, 19, 12) << 12) |
         (rd << 7) | 0x6f;
}

constexpr uint32_t kIllegal = 0;

// Expand a 16-bit instruction, or flag it as reserved
uint32_t expand(uint32_t c) {
  const uint32_t quadrant = c & 3;
  const uint32_t f3 = bits(c, 15, 13);
  const uint32_t rd = bits(c, 11, 7);
  const uint32_t rs2 = bits(c, 6, 2);
  const uint32_t rd_short = bits(c, 4, 2) + 8;
  const uint32_t rs1_short = bits(c, 9, 7) + 8;
  const int32_t imm6 = sign_extend((bit(c, 12) << 5) | bits(c, 6, 2), 6);
  const uint32_t shamt = (bit(c, 12) << 5) | bits(c, 6, 2);

  if (quadrant == 0) {
    const uint32_t offset_w = (bits(c, 12, 10) << 3) | (bit(c, 6) << 2) | (bit(c, 5) << 6);
    const uint32_t offset_d = (bits(c, 12, 10) << 3) | (bits(c, 6, 5) << 6);
    switch (f3) {
      case 0: {
        const uint32_t imm = (bits(c, 12, 11) << 4) | (bits(c, 10, 7) << 6) | (bit(c, 6) << 2) | (bit(c, 5) << 3);
        if (imm == 0) return kIllegal;
        return enc_i(static_cast<int32_t>(imm), 2, 0, rd_short, 0x13);
      }
      case 1:
        return enc_i(static_cast<int32_t>(offset_d), rs1_short, 3, rd_short, 0x07);
      case 5:
        return enc_s(static_cast<int32_t>(offset_d), rd_short, rs1_short, 3, 0x27);
      case 2:
        return enc_i(static_cast<int32_t>(offset_w), rs1_short, 2, rd_short, 0x03);
      case 3:
        return enc_i(static_cast<int32_t>(offset_d), rs1_short, 3, rd_short, 0x03);
      case 6:
        return enc_s(static_cast<int32_t>(offset_w), rd_short, rs1_short, 2, 0x23);
      case 7:
        return enc_s(static_cast<int32_t>(offset_d), rd_short, rs1_short, 3, 0x23);
      default:
        return kIllegal;
    }
  }

  if (quadrant == 1) {
    switch (f3) {
      case 0:
        return enc_i(imm6, rd, 0, rd, 0x13);
      case 1:
        if (rd == 0) return kIllegal;
        return enc_i(imm6, rd, 0, rd, 0x1b);
      case 2:
        return enc_i(imm6, 0, 0, rd, 0x13);
      case 3: {
        if (rd == 2) {
          const uint32_t raw = (bit(c, 12) << 9) | (bit(c, 6) << 4) | (bit(c, 5) << 6) | (bits(c, 4, 3) << 7) |
                               (bit(c, 2) << 5);
          if (raw == 0) return kIllegal;
          return enc_i(sign_extend(raw, 10), 2, 0, 2, 0x13);
        }
        const uint32_t raw = (bit(c, 12) << 17) | (bits(c, 6, 2) << 12);
        if (raw == 0) return kIllegal;
        return (static_cast<uint32_t>(sign_extend(raw, 18)) & 0xfffff000) | (rd << 7) | 0x37;
      }
      case 4: {
        const uint32_t f2 = bits(c, 11, 10);
        if (f2 == 0) return (shamt << 20) | (rs1_short << 15) | (5 << 12) | (rs1_short << 7) | 0x13;
        if (f2 == 1) {
          return (0x10u << 26) | (shamt << 20) | (rs1_short << 15) | (5 << 12) | (rs1_short << 7) | 0x13;
        }
        if (f2 == 2) return enc_i(imm6, rs1_short, 7, rs1_short, 0x13);
        const uint32_t f = bits(c, 6, 5);
        if (bit(c, 12) == 0) {
          static const uint32_t kFunct3[] = {0, 4, 6, 7};
          return enc_r(f == 0 ? 0x20 : 0, rd_short, rs1_short, kFunct3[f], rs1_short, 0x33);
        }
        if (f == 0) return enc_r(0x20, rd_short, rs1_short, 0, rs1_short, 0x3b);
        if (f == 1) return enc_r(0, rd_short, rs1_short, 0, rs1_short, 0x3b);
        return kIllegal;
      }
      case 5: {
        const uint32_t raw = (bit(c, 12) << 11) | (bit(c, 11) << 4) | (bits(c, 10, 9) << 8) | (bit(c, 8) << 10) |
                             (bit(c, 7) << 6) | (bit(c, 6) << 7) | (bits(c, 5, 3) << 1) | (bit(c, 2) << 5);
        return enc_j(sign_extend(raw, 12), 0);
      }
      default: {
        const uint32_t raw = (bit(c, 12) << 8) | (bits(c, 11, 10) << 3) | (bits(c, 6, 5) << 6) | (bits(c, 4, 3) << 1) |
                             (bit(c, 2) << 5);
        return enc_b(sign_extend(raw, 9), 0, rs1_short, f3 == 6 ? 0 : 1);
      }
    }
  }

  if (quadrant == 2) {
    switch (f3) {
      case 0:
        return (shamt << 20) | (rd << 15) | (1 << 12) | (rd << 7) | 0x13;
      case 1: {
        const uint32_t offset = (bit(c, 12) << 5) | (bits(c, 6, 5) << 3) | (bits(c, 4, 2) << 6);
        return enc_i(static_cast<int32_t>(offset), 2, 3, rd, 0x07);
      }
      case 5: {
        const uint32_t offset = (bits(c, 12, 10) << 3) | (bits(c, 9, 7) << 6);
        return enc_s(static_cast<int32_t>(offset), rs2, 2, 3, 0x27);
      }
      case 2: {
        if (rd == 0) return kIllegal;
        const uint32_t offset = (bit(c, 12) << 5) | (bits(c, 6, 4) << 2) | (bits(c, 3, 2) << 6);
        return enc_i(static_cast<int32_t>(offset), 2, 2, rd, 0x03);
      }
      case 3: {
        if (rd == 0) return kIllegal;
        const uint32_t offset = (bit(c, 12) << 5) | (bits(c, 6, 5) << 3) | (bits(c, 4, 2) << 6);
        return enc_i(static_cast<int32_t>(offset), 2, 3, rd, 0x03);
      }
      case 4:
        if (bit(c, 12) == 0) {
          if (rs2 == 0) {
            if (rd == 0) return kIllegal;
            return enc_i(0, rd, 0, 0, 0x67);
          }
          return enc_r(0, rs2, 0, 0, rd, 0x33);
        }
        if (rs2 == 0) {
          if (rd == 0) return 0x00100073;
          return enc_i(0, rd, 0, 1, 0x67);
        }
        return enc_r(0, rs2, rd, 0, rd, 0x33);
      case 6: {
        const uint32_t offset = (bits(c, 12, 9) << 2) | (bits(c, 8, 7) << 6);
        return enc_s(static_cast<int32_t>(offset), rs2, 2, 2, 0x23);
      }
      default: {
        const uint32_t offset = (bits(c, 12, 10) << 3) | (bits(c, 9, 7) << 6);
        return enc_s(static_cast<int32_t>(offset), rs2, 2, 3, 0x23);
      }
    }
  }
  return kIllegal;
}

}  // namespace

void Hart::execute_rvc(uint32_t insn, Commit& commit) {
  if (!config_.ext_c) throw TrapSignal{kCauseIllegal, insn};
  const uint32_t expanded = expand(insn);
  if (expanded == kIllegal) throw TrapSignal{kCauseIllegal, insn};

  // Run the 32-bit form, reporting the 16-bit bits in an illegal-instruction tval
  try {
    execute(expanded, commit);
  } catch (const TrapSignal& trap) {
    if (trap.cause == kCauseIllegal) throw TrapSignal{kCauseIllegal, insn};
    throw;
  }
}

}  // namespace jc
