// Instruction fields
#pragma once

#include <cstdint>

namespace jc {

// Register and function fields
inline unsigned opcode(uint32_t insn) { return insn & 0x7f; }
inline unsigned rd_of(uint32_t insn) { return (insn >> 7) & 0x1f; }
inline unsigned funct3(uint32_t insn) { return (insn >> 12) & 0x7; }
inline unsigned rs1_of(uint32_t insn) { return (insn >> 15) & 0x1f; }
inline unsigned rs2_of(uint32_t insn) { return (insn >> 20) & 0x1f; }

// Immediates of loads and stores
inline int64_t imm_i(uint32_t insn) { return static_cast<int32_t>(insn) >> 20; }
inline int64_t imm_s(uint32_t insn) {
  return static_cast<int32_t>((insn & 0xfe000000) | ((insn >> 7) & 0x1f) << 20) >> 20;
}

}  // namespace jc
