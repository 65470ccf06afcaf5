#!/usr/bin/env python3
"""F and D instruction program: every operation at every rounding mode on special and random operands"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))
import fp_vectors as fv  # noqa: E402

BOX = 0xFFFFFFFF00000000
MASK64 = (1 << 64) - 1
RM_NAMES = ["rne", "rtz", "rdn", "rup", "rmm"]
DYNAMIC = 7

# Operations with a rounding mode: (group, name, kind, model op); kind gives the operand and result files
ROUNDED = [
    ("arith", "fadd", "ff-f", "add"), ("arith", "fsub", "ff-f", "sub"), ("arith", "fmul", "ff-f", "mul"),
    ("arith", "fdiv", "ff-f", "div"), ("arith", "fsqrt", "f-f", "sqrt"), ("arith", "fmadd", "fff-f", "fmadd"),
    ("arith", "fmsub", "fff-f", "fmsub"), ("arith", "fnmsub", "fff-f", "fnmsub"), ("arith", "fnmadd", "fff-f", "fnmadd"),
    ("convert", "fcvt.w", "f-x", "cvt_to_w"), ("convert", "fcvt.wu", "f-x", "cvt_to_wu"),
    ("convert", "fcvt.l", "f-x", "cvt_to_l"), ("convert", "fcvt.lu", "f-x", "cvt_to_lu"),
    ("convert", "fcvt.from.w", "x-f", "cvt_from_w"), ("convert", "fcvt.from.wu", "x-f", "cvt_from_wu"),
    ("convert", "fcvt.from.l", "x-f", "cvt_from_l"), ("convert", "fcvt.from.lu", "x-f", "cvt_from_lu"),
    ("convert", "fcvt.f", "f-f", "cvt_f_f"),
]

# Operations without one
UNROUNDED = [
    ("misc", "fsgnj", "ff-f"), ("misc", "fsgnjn", "ff-f"), ("misc", "fsgnjx", "ff-f"), ("misc", "fmin", "ff-f"),
    ("misc", "fmax", "ff-f"), ("misc", "feq", "ff-x"), ("misc", "flt", "ff-x"), ("misc", "fle", "ff-x"),
    ("misc", "fclass", "f-x"), ("misc", "fmv.x", "f-x"), ("misc", "fmv.f", "x-f"),
]

# Store and load pairs of the forwarding group, with their sizes
STLF_STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8), ("fsw", 4), ("fsd", 8)]
STLF_LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8), ("flw", 4), ("fld", 8)]

# Conversions the assembler takes only without a rounding mode, as funct7 and rs2
EXACT_ENCODINGS = {("fcvt.f", "d"): (0x21, "x0"), ("fcvt.from.w", "d"): (0x69, "x0"),
                   ("fcvt.from.wu", "d"): (0x69, "x1")}


def unbox(fmt, reg):
    if fmt == "d":
        return reg
    return reg & 0xFFFFFFFF if reg >> 32 == 0xFFFFFFFF else fv.canonical_nan("s")


def box(fmt, value):
    return value if fmt == "d" else value | BOX


def sext32(value):
    value &= 0xFFFFFFFF
    return value | 0xFFFFFFFF00000000 if value >> 31 else value


class Program:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.expect = fv.Expect()
        self.code = []
        self.table = []
        self.frm = 0
        self.pairs = 0

    def fp_operands(self, fmt, count, source=None):
        """Operand registers: boxed specials, random values and now and then an unboxed single."""
        source = source or fmt
        specials = fv.special_values(source)
        sets = []
        # Fixed cases first: both zeros, infinities, NaNs, the extremes
        top = (1 << fv.FORMATS[source]["exponent"]) - 1
        fraction_max = (1 << fv.FORMATS[source]["fraction"]) - 1
        quiet = 1 << (fv.FORMATS[source]["fraction"] - 1)
        fixed = [fv.pack(source, 0, 0, 0), fv.pack(source, 1, 0, 0), fv.pack(source, 0, top, 0),
                 fv.pack(source, 1, top, 0), fv.pack(source, 0, top, quiet), fv.pack(source, 1, top, 1),
                 fv.pack(source, 0, top - 1, fraction_max), fv.pack(source, 1, 1, 0), fv.pack(source, 0, 0, 1),
                 fv.pack(source, 1, 0, fraction_max)]
        for n in range(count):
            values = []
            for position in range(3):
                if n < len(fixed) and position == 0:
                    value = fixed[n]
                elif n < len(fixed):
                    value = fixed[(n * 3 + position * 7) % len(fixed)]
                elif n % 3 == 0:
                    value = self.rng.choice(specials)
                else:
                    value = fv.random_value(source, self.rng)
                values.append(box(source, value))
            sets.append(values)
        if source == "s":
            # Singles whose NaN box is broken read as the canonical NaN
            sets.append([0x000000003F800000, box("s", 0x40000000), box("s", 0x3F800000)])
            sets.append([box("s", 0x3F800000), 0xFFFFFFFE40000000, 0x7FF0000000000000])
        return sets

    def int_operands(self, name, count):
        width, signed = fv.INTEGERS[name][:2]
        values = [0, 1, (1 << (width - 1)) - 1, 1 << (width - 1), (1 << width) - 1, (1 << 24) + 1, (1 << 53) + 3]
        while len(values) < count:
            values.append(fv.random_integer(name, self.rng))
        # Bits above a word operand are ignored
        if width == 32:
            values = [value | (0xDEADBEEF00000000 if n % 2 else 0) for n, value in enumerate(values)]
        return [[value & MASK64, 0, 0] for value in values]

    def expected(self, name, op, fmt, rm, regs):
        """Result register value and flags, from softfloatpy and the specification's rules."""
        if name == "fcvt.f":
            source = "d" if fmt == "s" else "s"
            value, flags = self.expect.run(op, fmt, rm, unbox(source, regs[0]), 0, 0)
            return box(fmt, value), flags
        if op.startswith("cvt_from_"):
            value, flags = self.expect.run(op, fmt, rm, regs[0], 0, 0)
            return box(fmt, value), flags
        a, b, c = (unbox(fmt, reg) for reg in regs)
        value, flags = self.expect.run(op, fmt, rm, a, b, c)
        if op.startswith("cvt_to_"):
            return value, flags
        return box(fmt, value), flags

    def unrounded(self, name, fmt, regs):
        width = fv.FORMATS[fmt]["width"]
        sign = 1 << (width - 1)
        a, b = unbox(fmt, regs[0]), unbox(fmt, regs[1])
        if name == "fsgnj":
            return box(fmt, (a & ~sign) | (b & sign)), 0
        if name == "fsgnjn":
            return box(fmt, (a & ~sign) | (~b & sign)), 0
        if name == "fsgnjx":
            return box(fmt, a ^ (b & sign)), 0
        if name in ("fmin", "fmax"):
            value, flags = self.expect.run(name[1:], fmt, 0, a, b, 0)
            return box(fmt, value), flags
        if name in ("feq", "flt", "fle"):
            return self.expect.run(name[1:], fmt, 0, a, b, 0)
        if name == "fclass":
            return self.expect.classify(fmt, a), 0
        if name == "fmv.x":
            # The raw low bits move, boxed or not
            return (sext32(regs[0]) if fmt == "s" else regs[0]), 0
        return box(fmt, regs[0] & ((1 << width) - 1)), 0

    def instruction(self, name, fmt, rm):
        rm_text = "dyn" if rm == DYNAMIC else RM_NAMES[rm]
        if (name, fmt) in EXACT_ENCODINGS:
            funct7, rs2 = EXACT_ENCODINGS[(name, fmt)]
            source = "f1" if name == "fcvt.f" else "a1"
            return f".insn r 0x53, {rm}, {funct7:#x}, f4, {source}, {rs2}"
        if name == "fcvt.f":
            return f"fcvt.{fmt}.{'d' if fmt == 's' else 's'} f4, f1, {rm_text}"
        if name.startswith("fcvt.from."):
            return f"fcvt.{fmt}.{name[10:]} f4, a1, {rm_text}"
        if name.startswith("fcvt."):
            return f"fcvt.{name[5:]}.{fmt} a2, f1, {rm_text}"
        if name in ("fsqrt",):
            return f"{name}.{fmt} f4, f1, {rm_text}"
        if name in ("fmadd", "fmsub", "fnmsub", "fnmadd"):
            return f"{name}.{fmt} f4, f1, f2, f3, {rm_text}"
        return f"{name}.{fmt} f4, f1, f2, {rm_text}"

    def plain_instruction(self, name, fmt):
        word = "w" if fmt == "s" else "d"
        if name == "fmv.x":
            return f"fmv.x.{word} a2, f1"
        if name == "fmv.f":
            return f"fmv.{word}.x f4, a1"
        if name == "fclass":
            return f"fclass.{fmt} a2, f1"
        if name in ("feq", "flt", "fle"):
            return f"{name}.{fmt} a2, f1, f2"
        return f"{name}.{fmt} f4, f1, f2"

    def emit(self, text, kind, regs, value, flags, rm=None):
        if rm == DYNAMIC:
            self.code.append(f"  fsrmi {self.frm}")
        sources, result = kind.split("-")
        if sources.startswith("x"):
            self.code.append("  ld a1, 0(s0)")
        else:
            for n in range(len(sources)):
                self.code.append(f"  fld f{n + 1}, {8 * n}(s0)")
        self.code.append(f"  {text}")
        self.code.append("  call fp_check_f" if result == "f" else "  call fp_check_x")
        self.table.append((regs + [0, 0, 0])[:3] + [value & MASK64, flags])

    def forwarding(self):
        """Every store size and offset against every load size and offset of the same doubleword,
        integer and FP both ways, with store data from long FP operations. The trace check judges
        each loaded value, and the program checks their XOR, worked out here."""
        quotient = 0x3FFAAAAAAAAAAAAB
        memory = bytearray(64)
        a1, a2, a4, a5 = 0x0123456789ABCDEF, MASK64, 0x1F2E3D4C5B6A7988, 0
        slot = 0
        for store, store_size in STLF_STORES:
            for store_offset in range(0, 8, store_size):
                for load, load_size in STLF_LOADS:
                    for load_offset in range(0, 8, load_size):
                        base = 8 * (slot % 8)
                        slot += 1
                        self.code.append("  add a1, a1, a4")
                        a1 = (a1 + a4) & MASK64
                        self.code.append("  sd a2, %d(s1)" % base)
                        memory[base:base + 8] = a2.to_bytes(8, "little")
                        data = a1
                        if store.startswith("f"):
                            if slot % 4 == 0:
                                self.code.append("  fdiv.d f1, f4, f5")
                                data = quotient
                            else:
                                self.code.append("  fmv.%s.x f1, a1" % ("w" if store == "fsw" else "d"))
                                data = box("s", a1 & 0xFFFFFFFF) if store == "fsw" else a1
                            self.code.append("  %s f1, %d(s1)" % (store, base + store_offset))
                        else:
                            self.code.append("  %s a1, %d(s1)" % (store, base + store_offset))
                        address = base + store_offset
                        memory[address:address + store_size] = (data & ((1 << (8 * store_size)) - 1)).to_bytes(
                            store_size, "little")
                        target = "f3" if load.startswith("f") else "a3"
                        self.code.append("  %s %s, %d(s1)" % (load, target, base + load_offset))
                        address = base + load_offset
                        value = int.from_bytes(memory[address:address + load_size], "little")
                        if load in ("lb", "lh", "lw") and value >> (8 * load_size - 1):
                            value |= MASK64 ^ ((1 << (8 * load_size)) - 1)
                        if load == "flw":
                            value = box("s", value)
                        if load.startswith("f"):
                            self.code.append("  fmv.x.d a3, f3")
                        self.code.append("  xor a5, a5, a3")
                        a5 ^= value
                        self.code.append("  add a2, a2, a1")
                        a2 = (a2 + a1) & MASK64
        self.code += ["  li s11, 1", f"  li t0, {a5:#x}", "  beq a5, t0, 1f", "  j jc_fail", "1:"]
        self.pairs = slot

    def build(self, group, sets):
        if group == "stlf":
            self.code += ["  la s1, fp_buffer", "  li a1, 0x0123456789abcdef", "  li a2, -1", "  li a4, 0x1f2e3d4c5b6a7988",
                          "  li a5, 0", "  li t0, 0x4014000000000000", "  fmv.d.x f4, t0",
                          "  li t0, 0x4008000000000000", "  fmv.d.x f5, t0"]
            self.forwarding()
            return
        for fmt in ("s", "d"):
            for _, name, kind, op in [entry for entry in ROUNDED if entry[0] == group]:
                if kind.startswith("x"):
                    operand_sets = self.int_operands(op[9:], sets)
                elif name == "fcvt.f":
                    operand_sets = self.fp_operands(fmt, sets, source="d" if fmt == "s" else "s")
                else:
                    operand_sets = self.fp_operands(fmt, sets)
                for regs in operand_sets:
                    for rm in list(range(5)) + [DYNAMIC]:
                        effective = self.frm if rm == DYNAMIC else rm
                        value, flags = self.expected(name, op, fmt, effective, regs)
                        self.emit(self.instruction(name, fmt, rm), kind, regs, value, flags, rm)
                    self.frm = (self.frm + 1) % 5
            for _, name, kind in [entry for entry in UNROUNDED if entry[0] == group]:
                if kind.startswith("x"):
                    operand_sets = self.int_operands("l", sets)
                else:
                    operand_sets = self.fp_operands(fmt, sets * 2)
                for regs in operand_sets:
                    value, flags = self.unrounded(name, fmt, regs)
                    self.emit(self.plain_instruction(name, fmt), kind, regs, value, flags)

    def write(self, path, group):
        lines = [f"// Generated by fp_ops.py --group {group}; do not edit", '#include "jc_test.h"', "",
                 "  .text", "  .globl main", "main:", "  addi sp, sp, -16", "  sd ra, 0(sp)",
                 "  la s0, fp_table", "  li s11, 1", "  fsflags x0", "  fsrmi 0"]
        lines += self.code
        lines += ["  fsrmi 0", "  ld ra, 0(sp)", "  addi sp, sp, 16", "  li a0, 0", "  ret", "",
                  "  // Compare the FP result and the flags with the table row, then clear the flags",
                  "fp_check_f:", "  fmv.x.d t0, f4", "  j 1f",
                  "fp_check_x:", "  mv t0, a2",
                  "1:", "  ld t1, 24(s0)", "  bne t0, t1, 2f", "  fsflags t2, x0", "  ld t1, 32(s0)",
                  "  bne t2, t1, 2f", "  addi s0, s0, 40", "  addi s11, s11, 1", "  ret", "2:", "  j jc_fail", "",
                  "  // Operands a, b and c, the result and the flags of each test", "  .data", "  .align 6",
                  "fp_buffer:", "  .space 64", "fp_table:"]
        for row in self.table:
            lines.append("  .dword " + ", ".join(f"0x{value:016x}" for value in row))
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--group", choices=["arith", "convert", "misc", "stlf"], required=True)
    parser.add_argument("--sets", type=int, default=16, help="operand sets per operation and format")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--output", required=True)
    options = parser.parse_args()
    program = Program(options.seed)
    program.build(options.group, options.sets)
    program.write(options.output, options.group)
    if options.group == "stlf":
        print(f"fp_ops.py: {options.output}: {program.pairs} store and load pairs")
    else:
        print(f"fp_ops.py: {options.output}: {len(program.table)} tests")


if __name__ == "__main__":
    sys.exit(main())
