#!/usr/bin/env python3
"""Random program generator"""

import argparse
import random

# x2 points into the data, x3 is the data base, x4 and x31 belong to the trap handler
REGS = [1] + list(range(5, 31))
SHORT_REGS = list(range(8, 16))
DATA_BYTES = 512

R_OPS = ["add", "sub", "sll", "srl", "sra", "slt", "sltu", "xor", "or", "and", "addw", "subw", "sllw", "srlw",
         "sraw", "mul", "mulh", "mulhsu", "mulhu", "mulw", "div", "divu", "rem", "remu", "divw", "divuw", "remw",
         "remuw"]
I_OPS = ["addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"]
SHIFT_OPS = [("slli", 63), ("srli", 63), ("srai", 63), ("slliw", 31), ("srliw", 31), ("sraiw", 31)]
LOADS = [("lb", 1), ("lbu", 1), ("lh", 2), ("lhu", 2), ("lw", 4), ("lwu", 4), ("ld", 8)]
STORES = [("sb", 1), ("sh", 2), ("sw", 4), ("sd", 8)]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]
CORNER_VALUES = [0, 1, -1, 0x7FFFFFFFFFFFFFFF, -0x8000000000000000, 0x7FFFFFFF, -0x80000000, 0x80000000,
                 0xFFFFFFFF, 31, 32, 63, 64]


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []
        self.label = 0

    def emit(self, text):
        self.lines.append("  " + text)

    def new_label(self):
        self.label += 1
        return f"L{self.label}"

    def reg(self, avoid=()):
        return "x%d" % self.rng.choice([r for r in REGS if r not in avoid])

    def short_reg(self, avoid=()):
        return "x%d" % self.rng.choice([r for r in SHORT_REGS if r not in avoid])

    def value(self):
        if self.rng.random() < 0.3:
            return self.rng.choice(CORNER_VALUES)
        return self.rng.getrandbits(64) - (1 << 63)

    def instruction(self, avoid):
        rng = self.rng
        kind = rng.choices(["r", "i", "shift", "lui", "load", "store", "rvc", "csr", "li", "trap"],
                           [30, 14, 10, 3, 10, 8, 16, 3, 4, 2])[0]
        rd = self.reg(avoid)
        if kind == "r":
            self.emit(f"{rng.choice(R_OPS)} {rd}, {self.reg()}, {self.reg()}")
        elif kind == "i":
            self.emit(f"{rng.choice(I_OPS)} {rd}, {self.reg()}, {rng.randint(-2048, 2047)}")
        elif kind == "shift":
            op, limit = rng.choice(SHIFT_OPS)
            self.emit(f"{op} {rd}, {self.reg()}, {rng.choice([0, 1, limit, rng.randint(0, limit)])}")
        elif kind == "lui":
            self.emit(f"{rng.choice(['lui', 'auipc'])} {rd}, {rng.randint(0, 0xFFFFF)}")
        elif kind == "li":
            self.emit(f"li {rd}, {self.value()}")
        elif kind == "load":
            op, size = rng.choice(LOADS)
            self.emit(f"{op} {rd}, {rng.randrange(0, DATA_BYTES, size)}(x3)")
        elif kind == "store":
            op, size = rng.choice(STORES)
            self.emit(f"{op} {self.reg()}, {rng.randrange(0, DATA_BYTES, size)}(x3)")
        elif kind == "rvc":
            self.compressed(avoid)
        elif kind == "csr":
            op = rng.choice(["csrrw", "csrrs", "csrrc"])
            if rng.random() < 0.5:
                self.emit(f"{op} {rd}, mscratch, {self.reg()}")
            else:
                self.emit(f"csrr {rd}, {rng.choice(['mstatus', 'misa', 'mhartid', 'mscratch', 'mtvec'])}")
        else:
            self.trap()

    def compressed(self, avoid):
        rng = self.rng
        short = [r for r in SHORT_REGS if r not in avoid]
        kind = rng.choice(["addi", "li", "lui", "mv", "add", "slli", "short_alu", "short_shift", "addiw", "sp_mem",
                           "short_mem"])
        rd = self.reg(avoid)
        nonzero = rng.choice([i for i in range(-32, 32) if i != 0])
        if kind == "addi":
            self.emit(f"c.addi {rd}, {nonzero}")
        elif kind == "li":
            self.emit(f"c.li {rd}, {rng.randint(-32, 31)}")
        elif kind == "lui":
            rd = self.reg(set(avoid) | {2})
            self.emit(f"c.lui {rd}, {rng.choice(list(range(1, 32)) + list(range(0xFFFE0, 0x100000)))}")
        elif kind == "mv":
            self.emit(f"c.mv {rd}, {self.reg()}")
        elif kind == "add":
            self.emit(f"c.add {rd}, {self.reg()}")
        elif kind == "slli":
            self.emit(f"c.slli {rd}, {rng.randint(1, 63)}")
        elif kind == "addiw":
            self.emit(f"c.addiw {rd}, {rng.randint(-32, 31)}")
        elif not short:
            self.emit(f"c.addi {rd}, {nonzero}")
        elif kind == "short_alu":
            op = rng.choice(["c.sub", "c.xor", "c.or", "c.and", "c.subw", "c.addw"])
            self.emit(f"{op} x{rng.choice(short)}, {self.short_reg()}")
        elif kind == "short_shift":
            op = rng.choice(["c.srli", "c.srai", "c.andi"])
            operand = rng.randint(-32, 31) if op == "c.andi" else rng.randint(1, 63)
            self.emit(f"{op} x{rng.choice(short)}, {operand}")
        elif kind == "sp_mem":
            op, size = rng.choice([("c.lwsp", 4), ("c.ldsp", 8), ("c.swsp", 4), ("c.sdsp", 8)])
            register = self.reg(set(avoid) | {2}) if "l" in op[2] else self.reg()
            self.emit(f"{op} {register}, {rng.randrange(0, 253 if size == 4 else 249, size)}(x2)")
        else:
            base = rng.choice(short)
            op, size = rng.choice([("c.lw", 4), ("c.ld", 8), ("c.sw", 4), ("c.sd", 8)])
            self.emit(f"addi x{base}, x3, {rng.randrange(0, 256, 8)}")
            self.emit(f"{op} {self.short_reg()}, {rng.randrange(0, 125 if size == 4 else 249, size)}(x{base})")

    def trap(self):
        rng = self.rng
        kind = rng.choice(["ecall", "ebreak", "c.ebreak", "illegal", "illegal_c", "misaligned_load",
                           "misaligned_store"])
        if kind == "illegal":
            self.emit(".word 0x%08x" % rng.choice([0x0000000B, 0x42000033, 0x0000701B, 0x7C002573]))
        elif kind == "illegal_c":
            self.emit(".hword 0x0000")
        elif kind == "misaligned_load":
            op, size = rng.choice(LOADS[2:])
            self.emit(f"{op} {self.reg()}, {rng.randrange(1, DATA_BYTES - size, 2 if size == 2 else 1) | 1}(x3)")
        elif kind == "misaligned_store":
            op, size = rng.choice(STORES[1:])
            self.emit(f"{op} {self.reg()}, {rng.randrange(1, DATA_BYTES - size) | 1}(x3)")
        else:
            self.emit(kind)

    def straight(self, avoid, count):
        for _ in range(count):
            if self.rng.random() < 0.12:
                label = self.new_label()
                self.emit(f"{self.rng.choice(BRANCHES)} {self.reg()}, {self.reg()}, {label}")
                for _ in range(self.rng.randint(1, 4)):
                    self.instruction(avoid)
                self.lines.append(f"{label}:")
            else:
                self.instruction(avoid)

    def loop(self):
        counter_number = self.rng.choice(REGS)
        counter = f"x{counter_number}"
        label = self.new_label()
        self.emit(f"li {counter}, {self.rng.randint(2, 8)}")
        self.lines.append(f"{label}:")
        self.straight({counter_number}, self.rng.randint(3, 12))
        self.emit(f"addi {counter}, {counter}, -1")
        self.emit(f"bnez {counter}, {label}")

    def program(self, blocks):
        head = [
            "// Random RV64IMC program, written by dv/scripts/randprog.py",
            '#include "jc_test.h"',
            "",
            "  .data",
            "  .align 6",
            "rand_data:",
        ]
        head += ["  .dword 0x%016x" % self.rng.getrandbits(64) for _ in range(DATA_BYTES // 8)]
        head += [
            "",
            "  .text",
            "  .globl main",
            "main:",
            "  la t0, rand_trap",
            "  csrw mtvec, t0",
            "  la x3, rand_data",
            "  addi x2, x3, 256",
        ]
        self.lines = head
        for register in REGS:
            self.emit(f"li x{register}, {self.value()}")
        for _ in range(blocks):
            if self.rng.random() < 0.3:
                self.loop()
            else:
                self.straight(set(), self.rng.randint(5, 20))
        self.emit("PASS")
        self.lines += [
            "",
            "  // Step over the trapping instruction",
            "  .align 2",
            "rand_trap:",
            "  csrr x4, mcause",
            "  csrr x4, mtval",
            "  csrr x4, mepc",
            "  lhu x31, 0(x4)",
            "  andi x31, x31, 3",
            "  xori x31, x31, 3",
            "  addi x4, x4, 2",
            "  bnez x31, 1f",
            "  addi x4, x4, 2",
            "1:",
            "  csrw mepc, x4",
            "  mret",
        ]
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=60)
    parser.add_argument("--output", required=True)
    options = parser.parse_args()
    text = Generator(options.seed).program(options.blocks)
    with open(options.output, "w") as handle:
        handle.write(text)
    print(f"randprog: seed {options.seed} written to {options.output}")


if __name__ == "__main__":
    main()
