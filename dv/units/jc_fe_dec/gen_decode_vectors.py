#!/usr/bin/env python3
"""Decoder test vectors, built with the GNU assembler and disassembler.

The assembler encodes every line of the team's case lists, and the disassembler
judges every compressed parcel and a seeded random sweep of 32-bit words. The
expected micro-op fields come from the instruction text through the table below,
which follows the RISC-V unprivileged and privileged ISA specifications and the
field conventions of rtl/include/jc_uop.vh. Only the shared constants of rtl/include are read.
"""

import argparse
import os
import random
import re
import shutil
import subprocess
import sys

TOOL_PREFIX = "riscv64-unknown-elf-"
MARCH = "rv64gc"

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))


def say(text):
    print("gen_decode_vectors: " + text, flush=True)


def fail(text):
    print("gen_decode_vectors: error: " + text, file=sys.stderr, flush=True)
    sys.exit(1)


# Constants of the shared includes
def read_constants():
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(\w+)\s*=\s*(?:(\d+)'([dhb]))?([0-9a-fA-F_]+)\s*;")
    for name in ("jc_params.vh", "jc_isa.vh", "jc_uop.vh"):
        with open(os.path.join(ROOT, "rtl", "include", name)) as handle:
            for line in handle:
                match = pattern.match(line)
                if not match:
                    continue
                base = {"d": 10, "h": 16, "b": 2, None: 10}[match.group(3)]
                values[match.group(1)] = int(match.group(4).replace("_", ""), base)
    return values


K = read_constants()

# Register names
X_ABI = ["zero", "ra", "sp", "gp", "tp", "t0", "t1", "t2", "s0", "s1"] + \
    ["a%d" % i for i in range(8)] + ["s%d" % i for i in range(2, 12)] + ["t%d" % i for i in range(3, 7)]
F_ABI = ["ft%d" % i for i in range(8)] + ["fs0", "fs1"] + ["fa%d" % i for i in range(8)] + \
    ["fs%d" % i for i in range(2, 12)] + ["ft%d" % i for i in range(8, 12)]
X_REGS = {name: index for index, name in enumerate(X_ABI)}
X_REGS.update({"x%d" % i: i for i in range(32)})
X_REGS["fp"] = 8
F_REGS = {name: index for index, name in enumerate(F_ABI)}
F_REGS.update({"f%d" % i: i for i in range(32)})

ROUNDING = {"rne": 0, "rtz": 1, "rdn": 2, "rup": 3, "rmm": 4, "dyn": 7}


class Illegal(Exception):
    pass


# Instruction table: mnemonic -> FU, operation, operand form and register files
def build_table():
    table = {}

    def add(name, fu, op, form, rd=None, rs1=None, rs2=None, rs3=None, **extra):
        entry = dict(fu=fu, op=op, form=form, rd=rd, rs1=rs1, rs2=rs2, rs3=rs3, word=0, fmt=0,
                     rm=False, rm_default=7, cvt=0)
        entry.update(extra)
        table[name] = entry

    # RV64I
    add("lui", "FU_ALU", "OP_ALU_LUI", "U", rd="x")
    add("auipc", "FU_ALU", "OP_ALU_AUIPC", "U", rd="x")
    add("jal", "FU_BRU", "OP_BR_JAL", "J", rd="x")
    add("jalr", "FU_BRU", "OP_BR_JALR", "JR", rd="x", rs1="x")
    for name, op in (("beq", "EQ"), ("bne", "NE"), ("blt", "LT"), ("bge", "GE"), ("bltu", "LTU"),
                     ("bgeu", "GEU")):
        add(name, "FU_BRU", "OP_BR_" + op, "B", rs1="x", rs2="x")
    for name, unsigned, size in (("lb", 0, "B"), ("lh", 0, "H"), ("lw", 0, "W"), ("ld", 0, "D"),
                                 ("lbu", 1, "B"), ("lhu", 1, "H"), ("lwu", 1, "W")):
        add(name, "FU_LOAD", (unsigned << 2) | K["MEM_SIZE_" + size], "L", rd="x", rs1="x")
    for name, size in (("sb", "B"), ("sh", "H"), ("sw", "W"), ("sd", "D")):
        add(name, "FU_STORE", K["MEM_SIZE_" + size], "S", rs1="x", rs2="x")
    for name, op in (("addi", "ADD"), ("slti", "SLT"), ("sltiu", "SLTU"), ("xori", "XOR"),
                     ("ori", "OR"), ("andi", "AND")):
        add(name, "FU_ALU", "OP_ALU_" + op, "I", rd="x", rs1="x")
    add("addiw", "FU_ALU", "OP_ALU_ADD", "I", rd="x", rs1="x", word=1)
    for name, op in (("slli", "SLL"), ("srli", "SRL"), ("srai", "SRA")):
        add(name, "FU_ALU", "OP_ALU_" + op, "SH", rd="x", rs1="x")
        add(name[:-1] + "iw", "FU_ALU", "OP_ALU_" + op, "SH", rd="x", rs1="x", word=1)
    for name, op in (("add", "ADD"), ("sub", "SUB"), ("sll", "SLL"), ("slt", "SLT"), ("sltu", "SLTU"),
                     ("xor", "XOR"), ("srl", "SRL"), ("sra", "SRA"), ("or", "OR"), ("and", "AND")):
        add(name, "FU_ALU", "OP_ALU_" + op, "R", rd="x", rs1="x", rs2="x")
    for name, op in (("addw", "ADD"), ("subw", "SUB"), ("sllw", "SLL"), ("srlw", "SRL"),
                     ("sraw", "SRA")):
        add(name, "FU_ALU", "OP_ALU_" + op, "R", rd="x", rs1="x", rs2="x", word=1)
    add("fence", "FU_SYS", "OP_SYS_FENCE", "FENCE")
    add("fence.tso", "FU_SYS", "OP_SYS_FENCE", "NONE", imm=0x833)
    add("fence.i", "FU_SYS", "OP_SYS_FENCE_I", "NONE")
    add("ecall", "FU_SYS", "OP_SYS_ECALL", "NONE")
    add("ebreak", "FU_SYS", "OP_SYS_EBREAK", "NONE")

    # M
    for name, op in (("mul", "MUL"), ("mulh", "MULH"), ("mulhsu", "MULHSU"), ("mulhu", "MULHU")):
        add(name, "FU_MUL", "OP_MUL_" + op, "R", rd="x", rs1="x", rs2="x")
    add("mulw", "FU_MUL", "OP_MUL_MUL", "R", rd="x", rs1="x", rs2="x", word=1)
    for name, op in (("div", "DIV"), ("divu", "DIVU"), ("rem", "REM"), ("remu", "REMU")):
        add(name, "FU_DIV", "OP_DIV_" + op, "R", rd="x", rs1="x", rs2="x")
        add(name + "w", "FU_DIV", "OP_DIV_" + op, "R", rd="x", rs1="x", rs2="x", word=1)

    # A
    amos = (("lr", "LR"), ("sc", "SC"), ("amoswap", "SWAP"), ("amoadd", "ADD"), ("amoxor", "XOR"),
            ("amoand", "AND"), ("amoor", "OR"), ("amomin", "MIN"), ("amomax", "MAX"),
            ("amominu", "MINU"), ("amomaxu", "MAXU"))
    for base, op in amos:
        for width, word in ((".w", 1), (".d", 0)):
            for order, bits in (("", 0), (".aq", 2), (".rl", 1), (".aqrl", 3)):
                if base == "lr":
                    add(base + width + order, "FU_AMO", "OP_AMO_LR", "LR", rd="x", rs1="x",
                        word=word, imm=bits)
                else:
                    add(base + width + order, "FU_AMO", "OP_AMO_" + op, "AMO", rd="x", rs1="x",
                        rs2="x", word=word, imm=bits)

    # F and D
    for suffix, fmt in ((".s", 0), (".d", 1)):
        size = "W" if fmt == 0 else "D"
        load = "flw" if fmt == 0 else "fld"
        store = "fsw" if fmt == 0 else "fsd"
        add(load, "FU_LOAD", K["MEM_SIZE_" + size], "L", rd="f", rs1="x", fmt=fmt)
        add(store, "FU_STORE", K["MEM_SIZE_" + size], "S", rs1="x", rs2="f", fmt=fmt)
        for name, op in (("fmadd", "MADD"), ("fmsub", "MSUB"), ("fnmsub", "NMSUB"),
                         ("fnmadd", "NMADD")):
            add(name + suffix, "FU_FPU", "OP_FP_" + op, "FR4", rd="f", rs1="f", rs2="f", rs3="f",
                fmt=fmt, rm=True)
        for name, op in (("fadd", "ADD"), ("fsub", "SUB"), ("fmul", "MUL")):
            add(name + suffix, "FU_FPU", "OP_FP_" + op, "FR", rd="f", rs1="f", rs2="f", fmt=fmt,
                rm=True)
        add("fdiv" + suffix, "FU_FDIV", "OP_FDIV_DIV", "FR", rd="f", rs1="f", rs2="f", fmt=fmt,
            rm=True)
        add("fsqrt" + suffix, "FU_FDIV", "OP_FDIV_SQRT", "F1", rd="f", rs1="f", fmt=fmt, rm=True)
        for name, op in (("fsgnj", "SGNJ"), ("fsgnjn", "SGNJN"), ("fsgnjx", "SGNJX"),
                         ("fmin", "MIN"), ("fmax", "MAX")):
            add(name + suffix, "FU_FPU", "OP_FP_" + op, "FR", rd="f", rs1="f", rs2="f", fmt=fmt)
        for name, op in (("feq", "EQ"), ("flt", "LT"), ("fle", "LE")):
            add(name + suffix, "FU_FPU", "OP_FP_" + op, "FR", rd="x", rs1="f", rs2="f", fmt=fmt)
        add("fclass" + suffix, "FU_FPU", "OP_FP_CLASS", "F1", rd="x", rs1="f", fmt=fmt)
        for integer, cvt in (("w", "CVT_W"), ("wu", "CVT_WU"), ("l", "CVT_L"), ("lu", "CVT_LU")):
            add("fcvt.%s%s" % (integer, suffix), "FU_FPU", "OP_FP_CVT_I_F", "F1", rd="x", rs1="f",
                fmt=fmt, rm=True, cvt=K[cvt])
            # The assembler writes rm=000 where FCVT.D.W and FCVT.D.WU omit it
            add("fcvt%s.%s" % (suffix, integer), "FU_FPU", "OP_FP_CVT_F_I", "F1", rd="f", rs1="x",
                fmt=fmt, rm=True, cvt=K[cvt],
                rm_default=0 if (fmt == 1 and integer in ("w", "wu")) else 7)
    add("fcvt.s.d", "FU_FPU", "OP_FP_CVT_F_F", "F1", rd="f", rs1="f", fmt=0, rm=True)
    add("fcvt.d.s", "FU_FPU", "OP_FP_CVT_F_F", "F1", rd="f", rs1="f", fmt=1, rm=True, rm_default=0)
    add("fmv.x.w", "FU_FPU", "OP_FP_MV_X_F", "F1", rd="x", rs1="f", fmt=0)
    add("fmv.x.d", "FU_FPU", "OP_FP_MV_X_F", "F1", rd="x", rs1="f", fmt=1)
    add("fmv.w.x", "FU_FPU", "OP_FP_MV_F_X", "F1", rd="f", rs1="x", fmt=0)
    add("fmv.d.x", "FU_FPU", "OP_FP_MV_F_X", "F1", rd="f", rs1="x", fmt=1)

    # Zicsr
    for name, op in (("csrrw", "RW"), ("csrrs", "RS"), ("csrrc", "RC")):
        add(name, "FU_CSR", "OP_CSR_" + op, "CSR", rd="x", rs1="x")
        add(name + "i", "FU_CSR", "OP_CSR_" + op, "CSRI", rd="x")

    # Privileged
    add("mret", "FU_SYS", "OP_SYS_MRET", "NONE")
    add("sret", "FU_SYS", "OP_SYS_SRET", "NONE")
    add("wfi", "FU_SYS", "OP_SYS_WFI", "NONE")
    add("sfence.vma", "FU_SYS", "OP_SYS_SFENCE_VMA", "SFENCE", rs1="x", rs2="x")
    return table


TABLE = build_table()

# Instructions the disassembler knows that the core does not implement
NOT_IMPLEMENTED = {
    "dret": "debug mode is not implemented",
    "uret": "the N extension is not implemented",
}

# Compressed forms as the disassembler prints them, mapped to the expansion the C chapter gives
C_EXPANSION = {
    "c.addi4spn": lambda o: "addi %s, %s, %s" % (o[0], o[1], o[2]),
    "c.fld": lambda o: "fld %s, %s" % (o[0], o[1]),
    "c.lw": lambda o: "lw %s, %s" % (o[0], o[1]),
    "c.ld": lambda o: "ld %s, %s" % (o[0], o[1]),
    "c.fsd": lambda o: "fsd %s, %s" % (o[0], o[1]),
    "c.sw": lambda o: "sw %s, %s" % (o[0], o[1]),
    "c.sd": lambda o: "sd %s, %s" % (o[0], o[1]),
    "c.nop": lambda o: "addi x0, x0, 0",
    "c.addi": lambda o: "addi %s, %s, %s" % (o[0], o[0], o[1]),
    "c.addiw": lambda o: "addiw %s, %s, %s" % (o[0], o[0], o[1]),
    "c.li": lambda o: "addi %s, x0, %s" % (o[0], o[1]),
    "c.addi16sp": lambda o: "addi %s, %s, %s" % (o[0], o[0], o[1]),
    "c.lui": lambda o: "lui %s, %s" % (o[0], o[1]),
    "c.srli": lambda o: "srli %s, %s, %s" % (o[0], o[0], o[1]),
    "c.srli64": lambda o: "srli %s, %s, 0" % (o[0], o[0]),
    "c.srai": lambda o: "srai %s, %s, %s" % (o[0], o[0], o[1]),
    "c.srai64": lambda o: "srai %s, %s, 0" % (o[0], o[0]),
    "c.andi": lambda o: "andi %s, %s, %s" % (o[0], o[0], o[1]),
    "c.sub": lambda o: "sub %s, %s, %s" % (o[0], o[0], o[1]),
    "c.xor": lambda o: "xor %s, %s, %s" % (o[0], o[0], o[1]),
    "c.or": lambda o: "or %s, %s, %s" % (o[0], o[0], o[1]),
    "c.and": lambda o: "and %s, %s, %s" % (o[0], o[0], o[1]),
    "c.subw": lambda o: "subw %s, %s, %s" % (o[0], o[0], o[1]),
    "c.addw": lambda o: "addw %s, %s, %s" % (o[0], o[0], o[1]),
    "c.j": lambda o: "jal x0, %s" % o[0],
    "c.beqz": lambda o: "beq %s, x0, %s" % (o[0], o[1]),
    "c.bnez": lambda o: "bne %s, x0, %s" % (o[0], o[1]),
    "c.slli": lambda o: "slli %s, %s, %s" % (o[0], o[0], o[1]),
    "c.slli64": lambda o: "slli %s, %s, 0" % (o[0], o[0]),
    "c.fldsp": lambda o: "fld %s, %s" % (o[0], o[1]),
    "c.lwsp": lambda o: "lw %s, %s" % (o[0], o[1]),
    "c.ldsp": lambda o: "ld %s, %s" % (o[0], o[1]),
    "c.jr": lambda o: "jalr x0, 0(%s)" % o[0],
    "c.mv": lambda o: "add %s, x0, %s" % (o[0], o[1]),
    "c.ebreak": lambda o: "ebreak",
    "c.jalr": lambda o: "jalr x1, 0(%s)" % o[0],
    "c.add": lambda o: "add %s, %s, %s" % (o[0], o[0], o[1]),
    "c.fsdsp": lambda o: "fsd %s, %s" % (o[0], o[1]),
    "c.swsp": lambda o: "sw %s, %s" % (o[0], o[1]),
    "c.sdsp": lambda o: "sd %s, %s" % (o[0], o[1]),
}


# Tools
def tool(name):
    return TOOL_PREFIX + name


def run(command, cwd):
    result = subprocess.run(command, cwd=cwd, capture_output=True, text=True)
    return result.returncode, result.stdout, result.stderr


def assemble(lines, rvc, workdir, tag):
    """Assemble one instruction per line; return the bytes of each line, or the failing lines."""
    source = os.path.join(workdir, tag + ".s")
    obj = os.path.join(workdir, tag + ".o")
    binary = os.path.join(workdir, tag + ".bin")
    with open(source, "w") as handle:
        handle.write(".option norelax\n.option %s\n" % ("rvc" if rvc else "norvc"))
        for index, line in enumerate(lines):
            handle.write("L%d: %s\n" % (index, line))
        handle.write("L%d:\n" % len(lines))
    code, _, errors = run([tool("as"), "-march=" + MARCH, "-o", obj, source], workdir)
    if code != 0:
        bad = []
        for match in re.finditer(r"\.s:(\d+): Error: (.*)", errors):
            number = int(match.group(1)) - 3
            if 0 <= number < len(lines):
                bad.append((number, match.group(2)))
        return None, bad or [(-1, errors.strip())]
    code, symbols, errors = run([tool("nm"), obj], workdir)
    if code != 0:
        fail("nm failed: " + errors)
    code, _, errors = run([tool("objcopy"), "-O", "binary", "-j", ".text", obj, binary], workdir)
    if code != 0:
        fail("objcopy failed: " + errors)
    with open(binary, "rb") as handle:
        text = handle.read()
    address = {}
    for line in symbols.splitlines():
        parts = line.split()
        if len(parts) == 3 and re.fullmatch(r"L\d+", parts[2]):
            address[int(parts[2][1:])] = int(parts[0], 16)
    if len(address) != len(lines) + 1:
        fail("%s: %d labels for %d lines" % (tag, len(address), len(lines)))
    return [text[address[i]:address[i + 1]] for i in range(len(lines))], []


def disassemble(words, width, workdir, tag):
    """Disassemble a list of 16- or 32-bit words; return (address, text) for each."""
    source = os.path.join(workdir, tag + ".s")
    obj = os.path.join(workdir, tag + ".o")
    with open(source, "w") as handle:
        handle.write(".option norelax\n.option rvc\n")
        for word in words:
            handle.write(".insn %d, 0x%0*x\n" % (width // 8, width // 4, word))
    code, _, errors = run([tool("as"), "-march=" + MARCH, "-o", obj, source], workdir)
    if code != 0:
        fail("%s: assembler refused .insn words: %s" % (tag, errors[:400]))
    code, listing, errors = run([tool("objdump"), "-d", "-M", "no-aliases,numeric", obj], workdir)
    if code != 0:
        fail("objdump failed: " + errors)
    result = []
    line_pattern = re.compile(r"^\s*([0-9a-f]+):\t([0-9a-f ]+?)\s*\t(.*)$")
    for line in listing.splitlines():
        match = line_pattern.match(line)
        if match:
            result.append((int(match.group(1), 16), match.group(3).strip()))
    if len(result) != len(words):
        fail("%s: %d disassembled lines for %d words" % (tag, len(result), len(words)))
    for index, (address, _) in enumerate(result):
        if address != index * width // 8:
            fail("%s: word %d disassembled at 0x%x" % (tag, index, address))
    return result


# Operand parsing
def split_text(text):
    text = re.sub(r"\s*<[^>]*>", "", text.strip())
    text = re.sub(r"\s*#.*$", "", text)
    parts = text.split(None, 1)
    mnemonic = parts[0].lower()
    operands = [item.strip() for item in parts[1].split(",")] if len(parts) > 1 else []
    return mnemonic, operands


def xreg(name):
    if name not in X_REGS:
        raise ValueError("not an integer register: " + name)
    return X_REGS[name]


def freg(name):
    if name not in F_REGS:
        raise ValueError("not an FP register: " + name)
    return F_REGS[name]


def reg(kind, name):
    return xreg(name) if kind == "x" else freg(name)


def number(text):
    return int(text, 0)


def memory(operand):
    match = re.fullmatch(r"(-?\w*)\((\w+)\)", operand)
    if not match:
        raise ValueError("not a memory operand: " + operand)
    return number(match.group(1) or "0"), match.group(2)


def target(operand, address):
    match = re.fullmatch(r"\.\s*([+-])\s*(\w+)", operand)
    if match:
        value = number(match.group(2))
        return value if match.group(1) == "+" else -value
    if address is None:
        raise ValueError("absolute target without an address: " + operand)
    offset = (int(operand, 16) - address) & (2**64 - 1)
    return offset - 2**64 if offset >> 63 else offset


def fence_set(text):
    if text == "unknown":
        return 0
    value = 0
    for letter in text:
        value |= {"i": 8, "o": 4, "r": 2, "w": 1}[letter]
    return value


def rounding(operand):
    if operand == "unknown":
        raise Illegal("reserved rounding mode")
    if operand not in ROUNDING:
        raise ValueError("not a rounding mode: " + operand)
    return ROUNDING[operand]


def sext32(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value & 0xFFFFFFFF


def expect(text, csr_numbers, address=None):
    """Expected micro-op fields of one instruction text, or Illegal."""
    mnemonic, ops = split_text(text)
    if mnemonic in NOT_IMPLEMENTED:
        raise Illegal(NOT_IMPLEMENTED[mnemonic])
    if mnemonic not in TABLE:
        raise ValueError("mnemonic not in the table: " + mnemonic)
    entry = TABLE[mnemonic]
    form = entry["form"]
    fields = dict(fu=K[entry["fu"]], op=K[entry["op"]] if isinstance(entry["op"], str) else entry["op"],
                  word=entry["word"], fmt=entry["fmt"], rm=0, cvt=entry["cvt"], use_imm=0,
                  imm=entry.get("imm", 0), rd=0, rd_we=0, rd_fp=0, rs1=0, rs1_en=0, rs1_fp=0, rs2=0,
                  rs2_en=0, rs2_fp=0, rs3=0, rs3_en=0, call=0, ret=0)
    rd = rs1 = rs2 = rs3 = None
    imm = None
    rm = None
    count = len(ops)

    def want(low, high=None):
        if not (low <= count <= (low if high is None else high)):
            raise ValueError("operand count of '%s'" % text)

    if form == "R":
        want(3)
        rd, rs1, rs2 = ops
    elif form == "I":
        want(3)
        rd, rs1 = ops[0], ops[1]
        imm = sext32(number(ops[2]), 12)
        if not -2048 <= number(ops[2]) <= 2047:
            raise ValueError("immediate out of range: " + text)
    elif form == "SH":
        want(3)
        rd, rs1 = ops[0], ops[1]
        imm = number(ops[2])
    elif form == "U":
        want(2)
        rd = ops[0]
        imm = (number(ops[1]) << 12) & 0xFFFFFFFF
    elif form == "J":
        want(2)
        rd = ops[0]
        imm = target(ops[1], address) & 0xFFFFFFFF
    elif form == "JR":
        want(2)
        rd = ops[0]
        offset, rs1 = memory(ops[1])
        imm = sext32(offset, 12)
    elif form == "B":
        want(3)
        rs1, rs2 = ops[0], ops[1]
        imm = target(ops[2], address) & 0xFFFFFFFF
    elif form == "L":
        want(2)
        rd = ops[0]
        offset, rs1 = memory(ops[1])
        imm = sext32(offset, 12)
    elif form == "S":
        want(2)
        rs2 = ops[0]
        offset, rs1 = memory(ops[1])
        imm = sext32(offset, 12)
    elif form in ("CSR", "CSRI"):
        want(3)
        rd = ops[0]
        csr = ops[1]
        fields["imm"] = number(csr) if re.fullmatch(r"(0x[0-9a-fA-F]+|\d+)", csr) else csr_numbers[csr]
        if form == "CSR":
            rs1 = ops[2]
        else:
            fields["rs1"] = number(ops[2])
            fields["use_imm"] = 1
    elif form == "AMO":
        want(3)
        rd, rs2 = ops[0], ops[1]
        rs1 = re.fullmatch(r"\((\w+)\)", ops[2]).group(1)
    elif form == "LR":
        want(2)
        rd = ops[0]
        rs1 = re.fullmatch(r"\((\w+)\)", ops[1]).group(1)
    elif form in ("FR", "FR4", "F1"):
        regs = {"FR": 3, "FR4": 4, "F1": 2}[form]
        want(regs, regs + 1 if entry["rm"] else regs)
        rd, rs1 = ops[0], ops[1]
        if regs >= 3:
            rs2 = ops[2]
        if regs == 4:
            rs3 = ops[3]
        if entry["rm"]:
            rm = rounding(ops[regs]) if count > regs else entry["rm_default"]
    elif form == "FENCE":
        want(0, 2)
        pred, succ = (fence_set(ops[0]), fence_set(ops[1])) if count == 2 else (15, 15)
        fields["imm"] = (pred << 4) | succ
    elif form == "SFENCE":
        want(2)
        rs1, rs2 = ops
    elif form == "NONE":
        want(0)
    else:
        raise ValueError("form " + form)

    if imm is not None:
        fields["imm"] = imm
    if form in ("I", "SH", "U", "J", "JR", "L", "S"):
        fields["use_imm"] = 1
    if rm is not None:
        if rm in (5, 6):
            raise Illegal("reserved rounding mode")
        fields["rm"] = rm
    if rd is not None:
        number_rd = reg(entry["rd"], rd)
        if entry["rd"] == "f" or number_rd != 0:
            fields.update(rd=number_rd, rd_we=1, rd_fp=int(entry["rd"] == "f"))
    if rs1 is not None:
        fields.update(rs1=reg(entry["rs1"], rs1), rs1_en=1, rs1_fp=int(entry["rs1"] == "f"))
    if rs2 is not None:
        fields.update(rs2=reg(entry["rs2"], rs2), rs2_en=1, rs2_fp=int(entry["rs2"] == "f"))
    if rs3 is not None:
        fields.update(rs3=freg(rs3), rs3_en=1)

    # Return-address stack hints, as the unconditional jump section tabulates them
    if mnemonic in ("jal", "jalr"):
        link_rd = xreg(rd) in (1, 5)
        link_rs1 = mnemonic == "jalr" and xreg(rs1) in (1, 5)
        fields["call"] = int(link_rd)
        fields["ret"] = int(link_rs1 and not (link_rd and xreg(rd) == xreg(rs1)))
    return fields


def illegal_fields():
    return dict(fu=K["FU_NONE"], op=0, word=0, fmt=0, rm=0, cvt=0, use_imm=0, imm=0, rd=0, rd_we=0,
                rd_fp=0, rs1=0, rs1_en=0, rs1_fp=0, rs2=0, rs2_en=0, rs2_fp=0, rs3=0, rs3_en=0, call=0,
                ret=0)


FIELD_ORDER = ["fu", "op", "word", "fmt", "rm", "cvt", "use_imm", "imm", "rd", "rd_we", "rd_fp", "rs1",
               "rs1_en", "rs1_fp", "rs2", "rs2_en", "rs2_fp", "rs3", "rs3_en", "call", "ret"]


# Case lists
def read_cases(folder):
    cases = []
    names = sorted(name for name in os.listdir(folder) if name.endswith(".txt"))
    if not names:
        fail("no case lists in " + folder)
    for name in names:
        with open(os.path.join(folder, name)) as handle:
            for number_line, line in enumerate(handle, 1):
                text = line.split("#", 1)[0].strip()
                if not text:
                    continue
                where = "%s:%d" % (name, number_line)
                if "=>" in text:
                    left, right = (part.strip() for part in text.split("=>", 1))
                    cases.append(dict(where=where, left=left, right=right))
                else:
                    cases.append(dict(where=where, left=text, right=None))
    return cases


def resolve_csrs(names, workdir):
    names = sorted(names)
    if not names:
        return {}
    lines = ["csrrs x0, %s, x0" % name for name in names]
    encodings, bad = assemble(lines, False, workdir, "csr")
    if encodings is None:
        fail("assembler refused CSR names " + refused(names, bad))
    return {name: int.from_bytes(data, "little") >> 20 for name, data in zip(names, encodings)}


def csr_names_in(texts):
    found = set()
    for text in texts:
        mnemonic, ops = split_text(text)
        if mnemonic in TABLE and TABLE[mnemonic]["form"] in ("CSR", "CSRI") and len(ops) == 3:
            if not re.fullmatch(r"(0x[0-9a-fA-F]+|\d+)", ops[1]):
                found.add(ops[1])
    return found


def refused(items, bad):
    """Describe the lines the assembler refused."""
    return "; ".join("%s: %s" % (items[i] if i >= 0 else "assembler", why) for i, why in bad[:8])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", required=True, help="folder of case lists")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweep", type=int, default=20000, help="random 32-bit words")
    parser.add_argument("--fetch-fault-percent", type=float, default=3.0)
    args = parser.parse_args()

    for name in ("as", "objdump", "nm", "objcopy"):
        if shutil.which(tool(name)) is None:
            fail("missing tool " + tool(name) + " (Debian package gcc-riscv64-unknown-elf)")
    args.out = os.path.abspath(args.out)
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    workdir = os.path.join(args.out, "asm")
    os.makedirs(workdir, exist_ok=True)
    vectors = []
    stats = dict(list_total=0, list_rvc=0, list_illegal=0, c16=0, c16_illegal=0, sweep=0,
                 sweep_illegal=0, sweep_override=0)

    # Case lists: 32-bit lines, and compressed or illegal lines with their expansion
    cases = read_cases(args.cases)
    say("%d case lines from %s" % (len(cases), args.cases))
    plain = [case for case in cases if case["right"] is None]
    marked = [case for case in cases if case["right"] is not None]
    plain_bytes, bad = assemble([case["left"] for case in plain], False, workdir, "plain")
    if plain_bytes is None:
        fail("assembler refused " + refused([c["where"] for c in plain], bad))
    marked_bytes, bad = assemble([case["left"] for case in marked], True, workdir, "marked")
    if marked_bytes is None:
        fail("assembler refused " + refused([c["where"] for c in marked], bad))
    expansions = [case for case in marked if case["right"] != "illegal"]
    expansion_bytes, bad = assemble([case["right"] for case in expansions], False, workdir, "expand")
    if expansion_bytes is None:
        fail("assembler refused " + refused([c["where"] for c in expansions], bad))
    expansion_of = {id(case): data for case, data in zip(expansions, expansion_bytes)}
    csr_numbers = resolve_csrs(csr_names_in([c["left"] for c in plain] + [c["right"] for c in expansions]),
                               workdir)

    for case, data in zip(plain, plain_bytes):
        if len(data) != 4:
            fail("%s: '%s' assembled to %d bytes, not 4" % (case["where"], case["left"], len(data)))
        try:
            fields = expect(case["left"], csr_numbers)
        except Illegal as why:
            fail("%s: '%s' is illegal (%s); mark it '=> illegal'" % (case["where"], case["left"], why))
        except ValueError as why:
            fail("%s: %s" % (case["where"], why))
        vectors.append(dict(name="%s %s" % (case["where"], case["left"]), kind=32,
                            enc=int.from_bytes(data, "little"), expand=0, cill=0, fields=fields))
    for case, data in zip(marked, marked_bytes):
        encoding = int.from_bytes(data, "little")
        name = "%s %s => %s" % (case["where"], case["left"], case["right"])
        if len(data) == 4:
            if case["right"] != "illegal":
                fail("%s: 32-bit line with an expansion: %s" % (case["where"], case["left"]))
            vectors.append(dict(name=name, kind=32, enc=encoding, expand=0, cill=0, fields=None))
            stats["list_illegal"] += 1
            continue
        if len(data) != 2:
            fail("%s: '%s' assembled to %d bytes" % (case["where"], case["left"], len(data)))
        stats["list_rvc"] += 1
        if case["right"] == "illegal":
            vectors.append(dict(name=name, kind=16, enc=encoding, expand=0, cill=1, fields=None))
            stats["list_illegal"] += 1
            continue
        wide = expansion_of[id(case)]
        if len(wide) != 4:
            fail("%s: expansion '%s' assembled to %d bytes" % (case["where"], case["right"], len(wide)))
        try:
            fields = expect(case["right"], csr_numbers)
        except (Illegal, ValueError) as why:
            fail("%s: expansion: %s" % (case["where"], why))
        vectors.append(dict(name=name, kind=16, enc=encoding, expand=int.from_bytes(wide, "little"),
                            cill=0, fields=fields))
    stats["list_total"] = len(cases)
    say("case lists: %d vectors (%d compressed, %d illegal)" % (len(cases), stats["list_rvc"],
                                                               stats["list_illegal"]))

    # Every compressed parcel, judged by the disassembler
    parcels = [word for word in range(1 << 16) if word & 3 != 3]
    listing = disassemble(parcels, 16, workdir, "c16")
    texts = []
    for word, (address, text) in zip(parcels, listing):
        mnemonic, ops = split_text(text)
        if mnemonic == ".insn":
            texts.append((word, None, "disassembler: reserved"))
        elif mnemonic == "c.unimp":
            texts.append((word, None, "all-zero parcel is defined illegal"))
        elif mnemonic == "c.addi16sp" and number(ops[1]) == 0:
            texts.append((word, None, "C.ADDI16SP with nzimm=0 is reserved"))
        elif mnemonic in C_EXPANSION:
            if mnemonic in ("c.j",):
                ops = [".%+d" % target(ops[0], address)]
            elif mnemonic in ("c.beqz", "c.bnez"):
                ops = [ops[0], ".%+d" % target(ops[1], address)]
            texts.append((word, C_EXPANSION[mnemonic](ops), text))
        else:
            fail("compressed parcel 0x%04x: no expansion rule for '%s'" % (word, text))
    wide_lines = [wide for _, wide, _ in texts if wide is not None]
    wide_bytes, bad = assemble(wide_lines, False, workdir, "c16wide")
    if wide_bytes is None:
        fail("assembler refused " + refused(wide_lines, bad))
    position = 0
    for word, wide, text in texts:
        if wide is None:
            vectors.append(dict(name="c16 0x%04x %s" % (word, text), kind=16, enc=word, expand=0, cill=1,
                                fields=None))
            stats["c16_illegal"] += 1
            continue
        data = wide_bytes[position]
        position += 1
        try:
            fields = expect(wide, csr_numbers)
        except (Illegal, ValueError) as why:
            fail("compressed parcel 0x%04x (%s): %s" % (word, wide, why))
        vectors.append(dict(name="c16 0x%04x %s => %s" % (word, text, wide), kind=16, enc=word,
                            expand=int.from_bytes(data, "little"), cill=0, fields=fields))
    # Parcels whose low bits are 11 start a 32-bit instruction; the expander flags them
    for word in rng.sample([w for w in range(1 << 16) if w & 3 == 3], 64):
        vectors.append(dict(name="c16 0x%04x not a compressed parcel" % word, kind=16, enc=word, expand=0,
                            cill=1, fields=None))
    stats["c16"] = len(parcels)
    say("compressed parcels: %d, %d illegal, and 64 parcels of 32-bit instructions" %
        (len(parcels), stats["c16_illegal"]))

    # Random 32-bit words: uniform, by major opcode, and near the legal encodings of the lists
    opcodes = [0x03, 0x07, 0x0F, 0x13, 0x17, 0x1B, 0x23, 0x27, 0x2F, 0x33, 0x37, 0x3B, 0x43, 0x47,
               0x4B, 0x4F, 0x53, 0x63, 0x67, 0x6F, 0x73]
    seeds = [v["enc"] for v in vectors if v["kind"] == 32 and v["fields"] is not None] + \
        [v["expand"] for v in vectors if v["kind"] == 16 and v["fields"] is not None]
    # Exact conversions with every rounding mode, which the assembler can only write as rm=000
    words = []
    for funct7, rs2 in ((0x21, 0), (0x69, 0), (0x69, 1)):
        for rm in range(8):
            for rd, rs1 in ((0, 31), (31, 0), (10, 11)):
                words.append((funct7 << 25) | (rs2 << 20) | (rs1 << 15) | (rm << 12) | (rd << 7) | 0x53)
    directed = len(words)
    for _ in range(args.sweep):
        pick = rng.random()
        if pick < 0.02:
            words.append(rng.getrandbits(32) & ~3 | rng.randrange(3))
        elif pick < 0.03:
            words.append(rng.getrandbits(25) << 7 | rng.choice([0x1F, 0x3F, 0x7F]))
        elif pick < 0.15:
            words.append(rng.getrandbits(32) | 3)
        elif pick < 0.60:
            words.append((rng.getrandbits(25) << 7) | rng.choice(opcodes))
        else:
            word = rng.choice(seeds)
            for _ in range(rng.randint(1, 3)):
                word ^= 1 << rng.randrange(2, 32)
            words.append(word)
    # Only 32-bit encodings go to the disassembler; the length rule alone rejects the rest
    def is_32bit(word):
        return word & 3 == 3 and word & 0x1C != 0x1C

    judged = [word for word in words if is_32bit(word)]
    judged_listing = iter(disassemble(judged, 32, workdir, "sweep"))
    listing = [next(judged_listing) if is_32bit(word) else (None, ".word") for word in words]

    # Rounding modes the disassembler refuses on exact conversions
    retry = [i for i, (word, (_, text)) in enumerate(zip(words, listing))
             if text.startswith(".insn") and word & 0x7F == 0x53 and (word >> 12) & 7]
    second = disassemble([words[i] & ~(7 << 12) for i in retry], 32, workdir, "sweep_rm") if retry else []
    retried = {index: text for index, (_, text) in zip(retry, second)}

    sweep_texts = [text for _, text in listing]
    csr_numbers.update(resolve_csrs(csr_names_in(sweep_texts) - set(csr_numbers), workdir))
    roundtrip = []
    for index, (word, (address, text)) in enumerate(zip(words, listing)):
        mnemonic, ops = split_text(text)
        fields = None
        reason = text
        if not is_32bit(word):
            reason = "not a 32-bit encoding"
        elif mnemonic == ".insn" and word & 0x7F == 0x0F and (word >> 12) & 7 in (0, 1):
            # The ISA has base implementations ignore fm, rs1 and rd of FENCE and imm, rs1 and rd of
            # FENCE.I, where the disassembler refuses nonzero reserved fields
            if (word >> 12) & 7 == 0:
                fields = expect("fence", csr_numbers)
                fields["imm"] = word >> 20
            else:
                fields = expect("fence.i", csr_numbers)
            stats["sweep_override"] += 1
            reason = "fence with reserved fields"
        elif index in retried and split_text(retried[index])[0] in ("fcvt.d.s", "fcvt.d.w", "fcvt.d.wu"):
            rm = (word >> 12) & 7
            stats["sweep_override"] += 1
            reason = "%s with rm=%d" % (retried[index], rm)
            if rm not in (5, 6):
                fields = expect(retried[index], csr_numbers, address)
                fields["rm"] = rm
        elif mnemonic == ".insn":
            reason = "disassembler: not an instruction"
        else:
            try:
                fields = expect(text, csr_numbers, address)
                roundtrip.append((index, text))
            except Illegal as why:
                reason = "%s: %s" % (text, why)
                if mnemonic in NOT_IMPLEMENTED:
                    stats["sweep_override"] += 1
            except ValueError as why:
                fail("sweep word 0x%08x '%s': %s" % (word, text, why))
        if fields is None:
            stats["sweep_illegal"] += 1
        vectors.append(dict(name="sweep 0x%08x %s" % (word, reason), kind=32, enc=word, expand=0, cill=0,
                            fields=fields))
    stats["sweep"] = len(words)

    # Reassemble each legal disassembly so that the text the fields came from is the whole encoding
    lines = []
    for index, text in roundtrip:
        mnemonic, ops = split_text(text)
        entry = TABLE[mnemonic]
        address = listing[index][0]
        if entry["form"] == "J":
            ops = [ops[0], ".%+d" % target(ops[1], address)]
        elif entry["form"] == "B":
            ops = [ops[0], ops[1], ".%+d" % target(ops[2], address)]
        lines.append("%s %s" % (mnemonic, ", ".join(ops)))
    again, bad = assemble(lines, False, workdir, "roundtrip")
    if again is None:
        fail("round trip refused " + refused(lines, bad))
    for (index, text), data in zip(roundtrip, again):
        if int.from_bytes(data, "little") != words[index]:
            fail("round trip of 0x%08x '%s' gave 0x%08x" % (words[index], text,
                                                          int.from_bytes(data, "little")))
    say("32-bit words: %d directed and %d random (seed %d), %d illegal, %d judged by the core's own "
        "rules, %d round trips exact" % (directed, len(words) - directed, args.seed, stats["sweep_illegal"],
                                         stats["sweep_override"], len(roundtrip)))

    # Fetch state and faults
    faults = 0
    for vector in vectors:
        vector["pc"] = rng.getrandbits(40) << 1
        vector["pred_taken"] = rng.getrandbits(1)
        vector["pred_target"] = rng.getrandbits(40) << 1
        vector["bpq"] = rng.getrandbits(K["BPQ_IDX_W"])
        vector["exc"] = int(rng.random() * 100 < args.fetch_fault_percent)
        vector["cause"] = rng.choice([K["CAUSE_INSN_ACCESS"], K["CAUSE_INSN_PAGE"]]) if vector["exc"] else 0
        faults += vector["exc"]

    vector_path = os.path.join(args.out, "decode_vectors.hex")
    name_path = os.path.join(args.out, "decode_vectors.names")
    with open(vector_path, "w") as out, open(name_path, "w") as names:
        out.write("%x\n" % len(vectors))
        for index, vector in enumerate(vectors):
            legal = vector["fields"] is not None
            fields = vector["fields"] if legal and not vector["exc"] else illegal_fields()
            insn = vector["enc"]
            if vector["exc"]:
                exc, cause = 1, vector["cause"]
            elif legal:
                exc, cause = 0, 0
            else:
                exc, cause = 1, K["CAUSE_ILLEGAL"]
            row = [index, vector["kind"] == 16, vector["enc"], vector["expand"], vector["cill"],
                   vector["pc"], vector["exc"], vector["cause"], vector["pred_taken"],
                   vector["pred_target"], vector["bpq"], rng.getrandbits(16)]
            row += [fields[name] for name in FIELD_ORDER]
            row += [insn, exc, cause]
            out.write(" ".join("%x" % int(value) for value in row) + "\n")
            names.write("%d %s\n" % (index, vector["name"]))
    say("%d vectors, %d with a fetch fault, written to %s" % (len(vectors), faults, vector_path))


if __name__ == "__main__":
    main()
