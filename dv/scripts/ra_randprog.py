#!/usr/bin/env python3
"""Random programs built to miss: a pointer chase over a region larger than the L1D, with a
random window of work behind every step"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import randprog  # noqa: E402

# s1 walks the chase, s2 reads the region at a stride of its own, s3 holds the I/O window
CHASE = 9
STRIDE = 18
IO_BASE = 19
RESERVED = {CHASE, STRIDE, IO_BASE}
REGS = [r for r in randprog.REGS if r not in RESERVED]
CHASE_LINES = 2048
STRIDE_STEP = 9 * 64
IO_WINDOW = {0: 0x02004000, 1: 0x02004800}


class MissGenerator(randprog.Generator):
    def __init__(self, seed, hart):
        super().__init__(seed)
        self.hart = hart

    def reg(self, avoid=()):
        return "x%d" % self.rng.choice([r for r in REGS if r not in avoid])

    def instruction(self, avoid):
        super().instruction(set(avoid) | RESERVED)

    def special(self):
        """One access of a kind that must not leave the hart while it runs ahead."""
        rng = self.rng
        kind = rng.choice(["store_load", "csr", "fence", "lrsc", "amo", "ecall", "misaligned", "io", "branch"])
        rd = self.reg()
        offset = rng.randrange(0, randprog.DATA_BYTES, 8)
        if kind == "store_load":
            self.emit(f"sd {self.reg()}, {offset}(x3)")
            self.emit(f"ld {rd}, {offset}(x3)")
        elif kind == "csr":
            self.emit(f"csrrw {rd}, mscratch, {self.reg()}")
            self.emit(f"csrr {self.reg()}, mscratch")
        elif kind == "fence":
            self.emit(rng.choice(["fence", "fence rw, rw", "fence.tso"]))
        elif kind == "lrsc":
            base = self.reg()
            self.emit(f"addi {base}, x3, {offset}")
            self.emit(f"lr.d {rd}, ({base})")
            self.emit(f"addi {rd}, {rd}, 1")
            self.emit(f"sc.d {self.reg({int(base[1:])})}, {rd}, ({base})")
        elif kind == "amo":
            base = self.reg()
            op = rng.choice(["amoadd.d", "amoswap.d", "amoxor.d", "amoor.w", "amomax.w", "amominu.d"])
            self.emit(f"addi {base}, x3, {offset}")
            self.emit(f"{op} {self.reg({int(base[1:])})}, {self.reg()}, ({base})")
        elif kind == "ecall":
            self.emit("ecall")
        elif kind == "misaligned":
            self.emit(f"ld {rd}, {offset + 3}(x3)")
        elif kind == "io":
            io = rng.randrange(0, 256, 8)
            self.emit(f"sd {self.reg()}, {io}(x{IO_BASE})")
            self.emit(f"ld {rd}, {io}(x{IO_BASE})")
        else:
            # Branch on a value loaded from the chase, which is INV while the hart runs ahead
            label = self.new_label()
            self.emit(f"ld {rd}, 8(x{CHASE})")
            self.emit(f"andi {rd}, {rd}, 1")
            self.emit(f"beqz {rd}, {label}")
            self.straight(set(), rng.randint(1, 3))
            self.lines.append(f"{label}:")

    def episode(self):
        rng = self.rng

        # The chase step blocks at the ROB head; the stride load is independent of it
        self.emit(f"ld x{CHASE}, 0(x{CHASE})")
        self.emit(f"ld {self.reg()}, 0(x{STRIDE})")
        self.emit(f"addi x{STRIDE}, x{STRIDE}, {STRIDE_STEP}")
        for _ in range(rng.randint(1, 3)):
            self.straight(set(), rng.randint(3, 10))
            self.special()

    def program(self, episodes):
        rng = self.rng
        head = [
            "// Random RV64IMAC program that misses, written by dv/scripts/ra_randprog.py",
            '#include "jc_test.h"',
            '#include "ra_chase.h"',
            "",
            "  .data",
            "  .align 6",
            "rand_data:",
        ]
        head += ["  .dword 0x%016x" % rng.getrandbits(64) for _ in range(randprog.DATA_BYTES // 8)]
        head += [
            "",
            "  RA_CHASE_REGION",
            "",
            "  .text",
            "  .globl main",
            "main:",
            "  la t0, rand_trap",
            "  csrw mtvec, t0",
        ]
        self.lines = head
        self.emit("la x3, rand_data")
        self.emit("addi x2, x3, 256")
        self.emit(f"la x{CHASE}, ra_chase + {rng.randrange(CHASE_LINES) * 64}")
        self.emit(f"la x{STRIDE}, ra_chase + {rng.randrange(64) * 64 + 8}")
        self.emit(f"li x{IO_BASE}, {IO_WINDOW[self.hart]:#x}")
        for register in REGS:
            self.emit(f"li x{register}, {self.value()}")
        for _ in range(episodes):
            self.episode()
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
    parser.add_argument("--episodes", type=int, default=60)
    parser.add_argument("--hart", type=int, default=0, choices=[0, 1])
    parser.add_argument("--output", required=True)
    options = parser.parse_args()
    text = MissGenerator(options.seed * 7919 + 17, options.hart).program(options.episodes)
    with open(options.output, "w") as handle:
        handle.write(text)
    print(f"ra_randprog: seed {options.seed} hart {options.hart} written to {options.output}")


if __name__ == "__main__":
    main()
