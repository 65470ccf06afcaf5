#!/usr/bin/env python3
"""Random program generator"""

import argparse
import random

# x2 points into the data, x3 is the data base, x4 and x31 belong to the trap handler
REGS = [1] + list(range(5, 31))
SHORT_REGS = list(range(8, 16))
DATA_BYTES = 512

# With --shared, x30 points at a region that both harts' programs read and write
SHARED_BASE = 0x82000000
SHARED_BYTES = 256
SHARED_REG = 30
AMO_OPS = ["amoadd", "amoswap", "amoxor", "amoand", "amoor", "amomin", "amomax", "amominu", "amomaxu"]
FENCES = ["fence rw, rw", "fence r, r", "fence w, w", "fence r, rw", "fence rw, w", "fence.tso"]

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


# Privilege programs: the handler's switch request, page-table bits and CSRs each mode may touch
SWITCH_MAGIC = 0x5A5
PTE_RWX_AD = 0xCF
PTE_U = 0x10
PAGES = 512
CSR_READS = {
    "m": ["mstatus", "misa", "mhartid", "mtvec", "medeleg", "sstatus", "satp", "sscratch"],
    "s": ["sstatus", "sie", "sip", "stvec", "sscratch", "scounteren", "satp", "cycle", "time", "instret",
          "mstatus", "mscratch"],
    "u": ["cycle", "time", "instret", "sscratch", "sstatus"],
}
COUNTERS = {"cycle", "time", "instret"}
CSR_WRITES = {"m": "mscratch", "s": "sscratch", "u": "sscratch"}
DELEGABLE = [2, 3, 4, 6, 13, 15]
SUPERVISOR_INTERRUPTS = [0x2, 0x20, 0x200]

# FP programs: operations by operand shape, rounding modes and starting values
FP_BINARY = ["fadd", "fsub", "fmul", "fdiv", "fmin", "fmax", "fsgnj", "fsgnjn", "fsgnjx"]
FP_ROUNDED = {"fadd", "fsub", "fmul", "fdiv", "fsqrt", "fmadd", "fmsub", "fnmsub", "fnmadd"}
FP_FUSED = ["fmadd", "fmsub", "fnmsub", "fnmadd"]
FP_COMPARES = ["feq", "flt", "fle"]
FP_INTEGERS = ["w", "wu", "l", "lu"]
FP_MODES = ["rne", "rtz", "rdn", "rup", "rmm", "dyn"]
FP_FS = 0x6000
FP_VALUES = [0x0000000000000000, 0x8000000000000000, 0x3FF0000000000000, 0xBFF8000000000000, 0x7FF0000000000000,
             0xFFF0000000000000, 0x7FF8000000000000, 0x7FF4000000000000, 0x0000000000000001, 0x000FFFFFFFFFFFFF,
             0x0010000000000000, 0x7FEFFFFFFFFFFFFF, 0x41E0000000000000, 0xC3E0000000000000, 0x3FD5555555555555,
             0x4340000000000001, 0xFFFFFFFF00000000, 0xFFFFFFFF80000000, 0xFFFFFFFF3F800000, 0xFFFFFFFFBFC00000,
             0xFFFFFFFF7F800000, 0xFFFFFFFF7FC00000, 0xFFFFFFFF7FA00000, 0xFFFFFFFF00000001, 0xFFFFFFFF007FFFFF,
             0xFFFFFFFF00800000, 0xFFFFFFFF7F7FFFFF, 0xFFFFFFFF4F000000, 0xFFFFFFFF3EAAAAAB, 0x000000003F800000,
             0x7FFFFFFF40000000, 0x3FF0000000000001]


class Generator:
    def __init__(self, seed, privileged=False, fp=False, shared=False):
        self.rng = random.Random(seed)
        self.shared = shared
        self.stamp = (seed & 0xFFFF) << 40
        self.lines = []
        self.label = 0
        self.privileged = privileged
        self.fp = fp
        self.mode = "m"
        self.translated = False

    def emit(self, text):
        self.lines.append("  " + text)

    def new_label(self):
        self.label += 1
        return f"L{self.label}"

    def reg(self, avoid=()):
        taken = set(avoid) | ({SHARED_REG} if self.shared else set())
        return "x%d" % self.rng.choice([r for r in REGS if r not in taken])

    def short_reg(self, avoid=()):
        return "x%d" % self.rng.choice([r for r in SHORT_REGS if r not in avoid])

    def value(self):
        if self.rng.random() < 0.3:
            return self.rng.choice(CORNER_VALUES)
        return self.rng.getrandbits(64) - (1 << 63)

    def instruction(self, avoid):
        rng = self.rng
        if self.fp:
            kind = rng.choices(["r", "i", "shift", "lui", "load", "store", "rvc", "csr", "li", "trap", "fp"],
                               [15, 7, 5, 2, 6, 5, 8, 2, 3, 2, 45])[0]
        else:
            kind = rng.choices(["r", "i", "shift", "lui", "load", "store", "rvc", "csr", "li", "trap", "shared"],
                               [30, 14, 10, 3, 10, 8, 16, 3, 4, 2, 30 if self.shared else 0])[0]
        rd = self.reg(avoid)
        if kind == "shared":
            self.shared_access(rd, avoid)
        elif kind == "fp":
            self.fp_instruction(rd, avoid)
        elif kind == "r":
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
        elif kind == "csr" and self.privileged:
            if rng.random() < 0.5:
                op = rng.choice(["csrrw", "csrrs", "csrrc"])
                self.emit(f"{op} {rd}, {CSR_WRITES[self.mode]}, {self.reg()}")
            else:
                # Counter values differ between machines, so their reads go to x0
                csr = rng.choice(CSR_READS[self.mode])
                self.emit(f"csrr {'x0' if csr in COUNTERS else rd}, {csr}")
        elif kind == "csr":
            op = rng.choice(["csrrw", "csrrs", "csrrc"])
            if rng.random() < 0.5:
                self.emit(f"{op} {rd}, mscratch, {self.reg()}")
            else:
                self.emit(f"csrr {rd}, {rng.choice(['mstatus', 'misa', 'mhartid', 'mscratch', 'mtvec'])}")
        elif self.privileged and rng.random() < 0.5:
            self.privilege_trap(rd)
        else:
            self.trap()

    def shared_access(self, rd, avoid):
        """Loads, stores, AMOs, LR/SC and fences on the region both harts write; each store writes a value of its own"""
        rng = self.rng
        kind = rng.choices(["load", "store", "amo", "lrsc", "fence"], [35, 30, 15, 8, 12])[0]
        if kind == "load":
            op, size = rng.choice(LOADS)
            self.emit(f"{op} {rd}, {rng.randrange(0, SHARED_BYTES, size)}(x{SHARED_REG})")
        elif kind == "store":
            op, size = rng.choice(STORES)
            self.stamp += 1
            self.emit(f"li {rd}, {self.stamp ^ (rng.getrandbits(8) << 56) | (self.stamp & 0xFF)}")
            self.emit(f"{op} {rd}, {rng.randrange(0, SHARED_BYTES, size)}(x{SHARED_REG})")
        elif kind == "amo":
            size = rng.choice([4, 8])
            suffix = rng.choice(["", ".aq", ".rl", ".aqrl"])
            address = self.reg(set(avoid) | {int(rd[1:])})
            source = self.reg(set(avoid) | {int(address[1:])})
            self.stamp += 1
            self.emit(f"addi {address}, x{SHARED_REG}, {rng.randrange(0, SHARED_BYTES, size)}")
            self.emit(f"li {source}, {self.stamp | (self.stamp & 0xFF) << 24}")
            op = rng.choice(AMO_OPS)
            self.emit(f"{op}.{'w' if size == 4 else 'd'}{suffix} {rd}, {source}, ({address})")
        elif kind == "lrsc":
            size = rng.choice([4, 8])
            width = "w" if size == 4 else "d"
            address = self.reg(set(avoid) | {int(rd[1:])})
            value = self.reg(set(avoid) | {int(rd[1:]), int(address[1:])})
            self.emit(f"addi {address}, x{SHARED_REG}, {rng.randrange(0, SHARED_BYTES, size)}")
            self.emit(f"lr.{width}{rng.choice(['', '.aq'])} {value}, ({address})")
            self.stamp += 1
            self.emit(f"addi {value}, {value}, {(self.stamp & 0x3FF) | 1}")
            self.emit(f"sc.{width}{rng.choice(['', '.rl'])} {rd}, {value}, ({address})")
        else:
            self.emit(rng.choice(FENCES))

    def fp_instruction(self, rd, avoid):
        """Emit one F or D instruction, now and then with a trap or an FP CSR access."""
        rng = self.rng
        fmt = rng.choice("sd")
        fd, fa, fb, fc = (f"f{rng.randrange(32)}" for _ in range(4))
        mode = rng.choice(FP_MODES)
        kind = rng.choices(["binary", "sqrt", "fused", "compare", "class", "to_int", "from_int", "convert", "move",
                            "load", "store", "compressed", "csr", "reload", "trap"],
                           [24, 3, 14, 6, 2, 6, 5, 3, 5, 8, 6, 4, 4, 3, 2])[0]
        if kind == "binary":
            op = rng.choice(FP_BINARY)
            suffix = f", {mode}" if op in FP_ROUNDED else ""
            self.emit(f"{op}.{fmt} {fd}, {fa}, {fb}{suffix}")
        elif kind == "sqrt":
            self.emit(f"fsqrt.{fmt} {fd}, {fa}, {mode}")
        elif kind == "fused":
            self.emit(f"{rng.choice(FP_FUSED)}.{fmt} {fd}, {fa}, {fb}, {fc}, {mode}")
        elif kind == "compare":
            self.emit(f"{rng.choice(FP_COMPARES)}.{fmt} {rd}, {fa}, {fb}")
        elif kind == "class":
            self.emit(f"fclass.{fmt} {rd}, {fa}")
        elif kind == "to_int":
            self.emit(f"fcvt.{rng.choice(FP_INTEGERS)}.{fmt} {rd}, {fa}, {mode}")
        elif kind == "from_int":
            integer = rng.choice(FP_INTEGERS)
            # The assembler takes no rounding mode for the exact conversions to double
            exact = fmt == "d" and integer in ("w", "wu")
            self.emit(f"fcvt.{fmt}.{integer} {fd}, {self.reg()}" + ("" if exact else f", {mode}"))
        elif kind == "convert":
            if fmt == "s":
                self.emit(f"fcvt.s.d {fd}, {fa}, {mode}")
            else:
                self.emit(f"fcvt.d.s {fd}, {fa}")
        elif kind == "move":
            word = "w" if fmt == "s" else "d"
            if rng.random() < 0.5:
                self.emit(f"fmv.x.{word} {rd}, {fa}")
            else:
                self.emit(f"fmv.{word}.x {fd}, {self.reg()}")
        elif kind == "load":
            size = 4 if fmt == "s" else 8
            self.emit(f"fl{'w' if fmt == 's' else 'd'} {fd}, {rng.randrange(0, DATA_BYTES, size)}(x3)")
        elif kind == "store":
            size = 4 if fmt == "s" else 8
            self.emit(f"fs{'w' if fmt == 's' else 'd'} {fa}, {rng.randrange(0, DATA_BYTES, size)}(x3)")
        elif kind == "compressed":
            short = [r for r in SHORT_REGS if r not in avoid]
            op = rng.choice(["c.fld", "c.fsd", "c.fldsp", "c.fsdsp"])
            register = f"f{rng.randrange(8, 16)}" if op in ("c.fld", "c.fsd") else fd
            if op in ("c.fldsp", "c.fsdsp") or not short:
                self.emit(f"{op.replace('sp', '')}sp {register}, {rng.randrange(0, 249, 8)}(x2)")
            else:
                base = rng.choice(short)
                self.emit(f"addi x{base}, x3, {rng.randrange(0, 256, 8)}")
                self.emit(f"{op} {register}, {rng.randrange(0, 249, 8)}(x{base})")
        elif kind == "csr":
            choice = rng.randrange(5)
            if choice == 0:
                self.emit(f"frflags {rd}")
            elif choice == 1:
                self.emit(f"fsflags {rd}, {self.reg()}")
            elif choice == 2:
                self.emit(f"fsrmi {rd}, {rng.randrange(5)}")
            elif choice == 3:
                self.emit(f"frcsr {rd}")
            else:
                self.emit("fsflags x0")
        elif kind == "reload":
            self.emit(f"fld {fd}, {8 * rng.randrange(len(FP_VALUES))}(x3)")
        else:
            self.fp_trap(rd, fmt, fd, fa)

    def fp_trap(self, rd, fmt, fd, fa):
        """A misaligned FP access, or an FP instruction while FS is Off."""
        rng = self.rng
        size = 4 if fmt == "s" else 8
        letter = "w" if fmt == "s" else "d"
        choice = rng.randrange(3)
        if choice == 0:
            self.emit(f"fl{letter} {fd}, {rng.randrange(1, DATA_BYTES - size) | 1}(x3)")
        elif choice == 1:
            self.emit(f"fs{letter} {fa}, {rng.randrange(1, size) + 8 * rng.randrange(DATA_BYTES // 8 - 1)}(x3)")
        else:
            self.emit(f"li {rd}, {FP_FS:#x}")
            self.emit(f"csrc mstatus, {rd}")
            self.emit(f"fadd.{fmt} {fd}, {fa}, {fa}")
            self.emit(f"csrs mstatus, {rd}")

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
            # FP and shared-region programs also keep loop counters out of the loaded register
            self.emit(f"{op} {self.short_reg(avoid if self.fp or self.shared else ())}, "
                      f"{rng.randrange(0, 125 if size == 4 else 249, size)}(x{base})")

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

    def privilege_trap(self, rd):
        """Emit an instruction that traps for privilege, translation or delegation reasons."""
        rng = self.rng
        kinds = ["mret", "csr_m", "illegal_csr"]
        if self.mode == "u":
            kinds += ["sret", "wfi", "sfence", "csr_s"]
        if self.translated and self.mode != "m":
            kinds += ["unmapped_load", "unmapped_store"]
        if self.translated and self.mode == "u":
            kinds += ["supervisor_load"]
        if self.mode == "s":
            kinds += ["supervisor_enable"]
        if self.mode == "m":
            kinds = ["illegal_csr", "ecall", "interrupt"]
        kind = rng.choice(kinds)
        if kind in ("mret", "sret", "wfi"):
            self.emit(kind)
        elif kind == "sfence":
            self.emit("sfence.vma")
        elif kind == "csr_m":
            self.emit(f"csrr {rd}, {rng.choice(['mstatus', 'mscratch', 'mepc', 'pmpcfg0'])}")
        elif kind == "csr_s":
            self.emit(f"csrr {rd}, {rng.choice(['sstatus', 'stvec', 'satp', 'sscratch'])}")
        elif kind == "illegal_csr":
            self.emit(f"csrw {rng.choice(['cycle', 'mhartid', 'mvendorid'])}, {self.reg()}")
        elif kind == "ecall":
            self.emit("ecall")
        elif kind == "interrupt":
            # Raise a supervisor interrupt, taken once a segment below M mode enables it
            self.emit(f"li x4, {rng.choice(SUPERVISOR_INTERRUPTS):#x}")
            self.emit("csrs mip, x4")
            self.emit("csrs mie, x4")
        elif kind == "supervisor_enable":
            self.emit(f"{rng.choice(['csrsi', 'csrci'])} sstatus, 2")
        elif kind == "unmapped_load":
            self.emit(f"li {rd}, {rng.randrange(0x1000, 0x40000000, 8)}")
            self.emit(f"ld {self.reg()}, 0({rd})")
        elif kind == "unmapped_store":
            self.emit(f"li {rd}, {rng.randrange(0x1000, 0x40000000, 8)}")
            self.emit(f"sd {self.reg()}, 0({rd})")
        else:
            self.emit(f"la {rd}, rand_trap")
            self.emit(f"lw {self.reg()}, 0({rd})")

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
        counter_number = self.rng.choice([r for r in REGS if not (self.shared and r == SHARED_REG)])
        counter = f"x{counter_number}"
        label = self.new_label()
        self.emit(f"li {counter}, {self.rng.randint(2, 8)}")
        self.lines.append(f"{label}:")
        self.straight({counter_number}, self.rng.randint(3, 12))
        self.emit(f"addi {counter}, {counter}, -1")
        self.emit(f"bnez {counter}, {label}")

    def segments(self, blocks):
        """Run the blocks in M, S and U mode segments; S and U segments return to M through the handler."""
        rng = self.rng
        user_lines = []
        super_lines = []
        main_lines = self.lines
        remaining = blocks
        segment = 0
        while remaining > 0:
            count = min(remaining, rng.randint(2, 6))
            remaining -= count
            self.mode = rng.choice(["m", "s", "u", "u"])
            segment += 1
            if self.mode == "m":
                self.lines = main_lines
                for _ in range(count):
                    self.block()
                continue

            # Enter the segment through MRET, naming the return point in mscratch
            self.lines = main_lines
            mpp = {"s": 1, "u": 0}[self.mode]
            self.emit(f"la x4, rand_back{segment}")
            self.emit("csrw mscratch, x4")
            self.emit(f"la x4, rand_segment{segment}")
            self.emit("csrw mepc, x4")
            self.emit("li x4, 0x1800")
            self.emit("csrc mstatus, x4")
            if mpp:
                self.emit(f"li x4, {mpp << 11}")
                self.emit("csrs mstatus, x4")
            self.emit("mret")
            self.lines.append(f"rand_back{segment}:")

            self.lines = user_lines if self.mode == "u" else super_lines
            self.lines.append(f"rand_segment{segment}:")
            for _ in range(count):
                self.block()
            self.emit(f"li x31, {SWITCH_MAGIC}")
            self.emit("ecall")
        self.mode = "m"
        self.lines = main_lines
        return user_lines, super_lines

    def block(self):
        if self.rng.random() < 0.3:
            self.loop()
        else:
            self.straight(set(), self.rng.randint(5, 20))

    def privileged_setup(self):
        """Open memory to S and U mode, delegate some exceptions and build the Sv39 tables."""
        rng = self.rng
        delegated = sum(1 << cause for cause in DELEGABLE if rng.random() < 0.5)
        self.emit("la t0, rand_strap")
        self.emit("csrw stvec, t0")
        self.emit("li t0, 0x3fffffffff")
        self.emit("csrw pmpaddr0, t0")
        self.emit("li t0, 0x1f")
        self.emit("csrw pmpcfg0, t0")
        self.emit(f"li t0, {delegated:#x}")
        self.emit("csrw medeleg, t0")
        self.emit(f"li t0, {sum(bit for bit in SUPERVISOR_INTERRUPTS if rng.random() < 0.5):#x}")
        self.emit("csrw mideleg, t0")
        self.emit("li t0, 7")
        self.emit("csrw mcounteren, t0")
        self.emit(f"li t0, {rng.choice([0, 1, 5, 7])}")
        self.emit("csrw scounteren, t0")
        self.emit("li t0, 0x40000")
        self.emit("csrs mstatus, t0")
        if not self.translated:
            return

        # Identity map the first 2 MiB with 4 KiB pages, user pages for U code and the data
        self.emit("la t0, rand_root")
        self.emit("la t1, rand_l1")
        self.emit("srli t2, t1, 12")
        self.emit("slli t2, t2, 10")
        self.emit("ori t2, t2, 1")
        self.emit("sd t2, 16(t0)")
        self.emit("la t0, rand_l0")
        self.emit("srli t2, t0, 12")
        self.emit("slli t2, t2, 10")
        self.emit("ori t2, t2, 1")
        self.emit("sd t2, 0(t1)")
        self.emit("li t1, 0x80000000")
        self.emit(f"li t2, {PAGES}")
        self.lines.append("1:")
        self.emit("srli t3, t1, 12")
        self.emit("slli t3, t3, 10")
        self.emit(f"ori t3, t3, {PTE_RWX_AD}")
        for low, high in (("rand_user_start", "rand_user_end"), ("rand_data", "rand_data_end")):
            self.emit(f"la t4, {low}")
            self.emit("bltu t1, t4, 2f")
            self.emit(f"la t4, {high}")
            self.emit("bgeu t1, t4, 2f")
            self.emit(f"ori t3, t3, {PTE_U}")
            self.lines.append("2:")
        self.emit("sd t3, 0(t0)")
        self.emit("addi t0, t0, 8")
        self.emit("li t4, 4096")
        self.emit("add t1, t1, t4")
        self.emit("addi t2, t2, -1")
        self.emit("bnez t2, 1b")
        self.emit("la t0, rand_root")
        self.emit("srli t0, t0, 12")
        self.emit("li t1, 0x8000000000000000")
        self.emit("or t0, t0, t1")
        self.emit("csrw satp, t0")
        self.emit("sfence.vma")

    def program(self, blocks):
        if self.privileged:
            self.translated = self.rng.random() < 0.7
        title = "RV64IMC program with S and U mode segments" if self.privileged else "RV64IMC program"
        if self.shared:
            title = "RV64IMAC program on a region shared with the other hart"
        if self.fp:
            title = "RV64IMAFDC program with F and D mixed into integer, memory and branch work"
        head = [
            f"// Random {title}, written by dv/scripts/randprog.py",
            '#include "jc_test.h"',
            "",
            "  .data",
            "  .align 12" if self.privileged else "  .align 6",
            "rand_data:",
        ]
        if self.fp:
            # The data starts with FP values that the registers are loaded from
            head += ["  .dword 0x%016x" % value for value in FP_VALUES]
            head += ["  .dword 0x%016x" % self.rng.getrandbits(64) for _ in range(DATA_BYTES // 8 - len(FP_VALUES))]
        else:
            head += ["  .dword 0x%016x" % self.rng.getrandbits(64) for _ in range(DATA_BYTES // 8)]
        if self.privileged:
            head += ["  .align 12", "rand_data_end:"]
            if self.translated:
                head += ["rand_root:", "  .zero 4096", "rand_l1:", "  .zero 4096", "rand_l0:", "  .zero 4096"]
        head += [
            "",
            "  .text",
            "  .globl main",
            "main:",
            "  la t0, rand_trap",
            "  csrw mtvec, t0",
        ]
        if self.shared:
            head[2:2] = ["  .globl jc_shared", "  .globl jc_shared_end", f"  .set jc_shared, {SHARED_BASE:#x}",
                         f"  .set jc_shared_end, {SHARED_BASE + SHARED_BYTES:#x}"]
        self.lines = head
        if self.privileged:
            self.privileged_setup()
        self.emit("la x3, rand_data")
        self.emit("addi x2, x3, 256")
        for register in REGS:
            self.emit(f"li x{register}, {self.value()}")
        if self.shared:
            self.emit(f"li x{SHARED_REG}, {SHARED_BASE:#x}")
        if self.fp:
            for register in range(32):
                self.emit(f"fld f{register}, {8 * self.rng.randrange(len(FP_VALUES))}(x3)")
            self.emit(f"fsrmi {self.rng.randrange(5)}")
        user_lines, super_lines = [], []
        if self.privileged:
            user_lines, super_lines = self.segments(blocks)
        else:
            for _ in range(blocks):
                self.block()
        self.emit("PASS")
        self.lines += [
            "",
            "  // Step over the trapping instruction",
            "  .align 2",
            "rand_trap:",
            "  csrr x4, mcause",
        ]
        if self.privileged:
            self.lines += [
                "  // An interrupt clears its enable bit and returns",
                "  bgez x4, 4f",
                "  li x31, 1",
                "  sll x31, x31, x4",
                "  csrc mie, x31",
                "  mret",
                "4:",
                "  // An ECALL with the switch request returns to M mode at the point in mscratch",
                "  addi x4, x4, -8",
                "  bltz x4, 3f",
                "  addi x4, x4, -1",
                "  bgtz x4, 3f",
                f"  addi x31, x31, -{SWITCH_MAGIC}",
                "  bnez x31, 3f",
                "  csrr x4, mscratch",
                "  csrw mepc, x4",
                "  li x4, 0x1800",
                "  csrs mstatus, x4",
                "  mret",
                "3:",
            ]
        self.lines += [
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
        if self.privileged:
            self.lines += [
                "",
                "  // Step over an exception delegated to S mode",
                "  .align 2",
                "rand_strap:",
                "  csrr x4, scause",
                "  bgez x4, 4f",
                "  li x31, 1",
                "  sll x31, x31, x4",
                "  csrc sie, x31",
                "  sret",
                "4:",
                "  csrr x4, stval",
                "  csrr x4, sepc",
                "  lhu x31, 0(x4)",
                "  andi x31, x31, 3",
                "  xori x31, x31, 3",
                "  addi x4, x4, 2",
                "  bnez x31, 1f",
                "  addi x4, x4, 2",
                "1:",
                "  csrw sepc, x4",
                "  sret",
                "",
                "  // S-mode segments",
            ]
            self.lines += super_lines
            self.lines += [
                "",
                "  // U-mode segments, on pages of their own",
                '  .section .text.user, "ax"',
                "  .align 12",
                "rand_user_start:",
            ]
            self.lines += user_lines
            self.lines += ["  .align 12", "rand_user_end:"]
        return "\n".join(self.lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--blocks", type=int, default=60)
    parser.add_argument("--output", required=True)
    parser.add_argument("--priv", action="store_true", help="run blocks in M, S and U mode segments")
    parser.add_argument("--fp", action="store_true", help="mix F and D instructions into the blocks")
    parser.add_argument("--shared", action="store_true", help="also access a region the other hart's program shares")
    options = parser.parse_args()
    text = Generator(options.seed, options.priv, options.fp, options.shared).program(options.blocks)
    with open(options.output, "w") as handle:
        handle.write(text)
    print(f"randprog: seed {options.seed} written to {options.output}")


if __name__ == "__main__":
    main()
