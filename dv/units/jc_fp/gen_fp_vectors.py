#!/usr/bin/env python3
"""jc_fp test vectors with expected results from softfloatpy (Berkeley SoftFloat).

SoftFloat is set to round as each vector asks and to detect tininess after rounding.
The RISC-V rules are then applied explicitly on top of it, and every place where the
rule changed what SoftFloat returned is counted and printed:

* a single operand that is not NaN-boxed is the canonical NaN;
* every NaN result is the canonical NaN, and single results are NaN-boxed;
* FMA raises NV for infinity times zero even when the addend is a quiet NaN;
* conversions to integers saturate as the RISC-V unprivileged specification's table
  says, with NV and without NX; FCVT.W and FCVT.WU results are sign-extended;
* FMIN, FMAX, FSGNJ, FCLASS and FMV are computed here from the specification,
  because SoftFloat has no such operations.

Conversions to integers are also computed exactly here with fractions from the
specification's rules, and that result is the one kept; a difference is counted.
Only the shared constants of rtl/include are read.
"""

import argparse
import os
import random
import re
import sys
from fractions import Fraction

import softfloatpy as sf

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))


def say(text):
    print("gen_fp_vectors: " + text, flush=True)


def fail(text):
    print("gen_fp_vectors: error: " + text, file=sys.stderr, flush=True)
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
FU_FPU = K["FU_FPU"]
FU_FDIV = K["FU_FDIV"]
OPS = {name[6:]: value for name, value in K.items() if name.startswith("OP_FP_")}
DIV_OPS = {name[8:]: value for name, value in K.items() if name.startswith("OP_FDIV_")}
CVT = {name[4:]: K[name] for name in ("CVT_W", "CVT_WU", "CVT_L", "CVT_LU")}
RM_DYN = K["RM_DYN"]

MASK64 = (1 << 64) - 1
BOX = 0xFFFFFFFF00000000
CANON_S = BOX | 0x7FC00000
CANON_D = 0x7FF8000000000000
NV, DZ, OF, UF, NX = 16, 8, 4, 2, 1
INT_DEST = ("EQ", "LT", "LE", "CLASS", "MV_X_F", "CVT_I_F")

# Categories for the testbench's counts, in this order
CATEGORIES = ["MADD", "MSUB", "NMSUB", "NMADD", "ADD", "SUB", "MUL", "SGNJ", "SGNJN", "SGNJX",
              "MIN", "MAX", "EQ", "LT", "LE", "CLASS", "MV_X_F", "MV_F_X", "CVT_F_F",
              "CVT_I_F", "CVT_F_I", "DIV", "SQRT", "ILLEGAL_RM"]

ROUNDING = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
            sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]

RULES = ("unboxed single operand read as the canonical NaN",
         "NaN result replaced by the canonical NaN",
         "FMA infinity times zero raises NV",
         "conversion to integer result or flags set from the specification")
OVERRIDES = {rule: 0 for rule in RULES}


def count_override(rule):
    OVERRIDES[rule] += 1


class Fmt:
    def __init__(self, dbl):
        self.dbl = dbl
        self.exp_w = 11 if dbl else 8
        self.frac_w = 52 if dbl else 23
        self.width = 64 if dbl else 32
        self.bias = (1 << (self.exp_w - 1)) - 1
        self.exp_max = (1 << self.exp_w) - 1
        self.canon = CANON_D if dbl else CANON_S
        self.canon_raw = 0x7FF8000000000000 if dbl else 0x7FC00000

    def pack(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | frac

    def fields(self, raw):
        return (raw >> (self.width - 1)) & 1, (raw >> self.frac_w) & self.exp_max, \
            raw & ((1 << self.frac_w) - 1)

    def box(self, raw):
        return raw if self.dbl else BOX | raw

    def unbox(self, reg):
        """RISC-V: a single that is not NaN-boxed reads as the canonical NaN."""
        if self.dbl:
            return reg
        if (reg >> 32) != 0xFFFFFFFF:
            count_override("unboxed single operand read as the canonical NaN")
            return self.canon_raw
        return reg & 0xFFFFFFFF

    def sf(self, raw):
        if self.dbl:
            return sf.Float64.from_bytes(raw.to_bytes(8, "big"))
        return sf.Float32.from_bytes(raw.to_bytes(4, "big"))

    def is_nan(self, raw):
        _, exp, frac = self.fields(raw)
        return exp == self.exp_max and frac != 0

    def is_snan(self, raw):
        return self.is_nan(raw) and not (raw >> (self.frac_w - 1)) & 1

    def is_inf(self, raw):
        _, exp, frac = self.fields(raw)
        return exp == self.exp_max and frac == 0

    def is_zero(self, raw):
        return (raw & ((1 << (self.width - 1)) - 1)) == 0

    def value(self, raw):
        sign, exp, frac = self.fields(raw)
        if exp == 0:
            mag = Fraction(frac, 1 << self.frac_w) * Fraction(2) ** (1 - self.bias)
        else:
            mag = Fraction((1 << self.frac_w) | frac, 1 << self.frac_w) * \
                Fraction(2) ** (exp - self.bias)
        return -mag if sign else mag


D = Fmt(True)
S = Fmt(False)


def bits_of(obj):
    return int.from_bytes(obj.to_bytes(), "big")


def call(fn, rm):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    result = fn()
    return result, int(sf.get_exception_flags())


def fp_result(fmt, obj):
    """RISC-V: NaN results are canonical; single results are NaN-boxed."""
    raw = bits_of(obj)
    if fmt.is_nan(raw) and raw != fmt.canon_raw:
        count_override("NaN result replaced by the canonical NaN")
        raw = fmt.canon_raw
    return fmt.box(raw)


# Operand generation, biased to special values
def rand_operand(rng, fmt):
    f_w, e_max, bias = fmt.frac_w, fmt.exp_max, fmt.bias
    sign = rng.getrandbits(1)
    kind = rng.randrange(22)
    frac_any = rng.getrandbits(f_w)
    if kind == 0:
        return fmt.pack(sign, 0, 0)
    if kind == 1:
        return fmt.pack(sign, 0, rng.choice([1, (1 << f_w) - 1, 1 << (f_w - 1)]))
    if kind == 2:
        return fmt.pack(sign, 0, max(1, frac_any >> rng.randrange(f_w)))
    if kind == 3:
        return fmt.pack(sign, rng.choice([1, 2]), rng.choice([0, frac_any, (1 << f_w) - 1]))
    if kind == 4:
        return fmt.pack(sign, e_max - 1, rng.choice([(1 << f_w) - 1, frac_any]))
    if kind == 5:
        return fmt.pack(sign, e_max, 0)
    if kind == 6:
        return fmt.pack(rng.getrandbits(1), e_max, (1 << (f_w - 1)) | rng.choice([0, frac_any >> 1]))
    if kind == 7:
        return fmt.pack(sign, e_max, max(1, frac_any >> 1))
    if kind == 8:
        return fmt.pack(sign, bias, rng.choice([0, 1, frac_any]))
    if kind in (9, 10):
        return fmt.pack(sign, rng.randrange(e_max - 8, e_max), frac_any)
    if kind in (11, 12):
        return fmt.pack(sign, rng.randrange(1, 10), frac_any)
    if kind == 13:
        low = rng.randrange(f_w)
        return fmt.pack(sign, rng.randrange(1, e_max), (frac_any >> low) << low)
    if kind == 14:
        return rng.getrandbits(fmt.width)
    return fmt.pack(sign, rng.randrange(bias - 40, bias + 40), frac_any)


def reg_of(rng, fmt, raw, unboxed_rate):
    """Register value of an operand; sometimes a single is not NaN-boxed."""
    if not fmt.dbl and rng.random() < unboxed_rate:
        upper = rng.getrandbits(32)
        if upper == 0xFFFFFFFF:
            upper = 0
        return (upper << 32) | raw
    return fmt.box(raw)


class Vector:
    def __init__(self, fu, op, dbl, rm, cvt, frm, rs1, rs2, rs3, result, flags, int_dest,
                 illegal, category):
        self.fields = (fu, op, int(dbl), rm, cvt, frm, rs1, rs2, rs3, result, flags,
                       int(int_dest), int(illegal), category)

    def line(self):
        fu, op, dbl, rm, cvt, frm, rs1, rs2, rs3, result, flags, int_dest, illegal, cat = \
            self.fields
        return "%x %x %x %x %x %x %016x %016x %016x %016x %02x %x %x %x" % (
            fu, op, dbl, rm, cvt, frm, rs1 & MASK64, rs2 & MASK64, rs3 & MASK64,
            result & MASK64, flags, int_dest, illegal, cat)


def pick_rm(rng):
    """Static mode, or dynamic with frm; returns (rm field, frm, effective mode)."""
    mode = rng.randrange(5)
    if rng.random() < 0.15:
        return RM_DYN, mode, mode
    return mode, rng.randrange(8), mode


# Fused multiply-add group
def fma_expected(name, fmt, a, b, c, rm):
    fa, fb, fc = fmt.sf(a), fmt.sf(b), fmt.sf(c)
    prefix = "f64_" if fmt.dbl else "f32_"
    neg = getattr(sf, prefix + "neg")
    mul_add = getattr(sf, prefix + "mul_add")
    if name == "MADD":
        fn = lambda: mul_add(fa, fb, fc)
    elif name == "MSUB":
        fn = lambda: mul_add(fa, fb, neg(fc))
    elif name == "NMSUB":
        fn = lambda: mul_add(neg(fa), fb, fc)
    elif name == "NMADD":
        fn = lambda: mul_add(neg(fa), fb, neg(fc))
    elif name == "ADD":
        fn = lambda: getattr(sf, prefix + "add")(fa, fb)
    elif name == "SUB":
        fn = lambda: getattr(sf, prefix + "sub")(fa, fb)
    else:
        fn = lambda: getattr(sf, prefix + "mul")(fa, fb)
    obj, flags = call(fn, rm)
    if name in ("MADD", "MSUB", "NMSUB", "NMADD"):
        inf_zero = (fmt.is_inf(a) and fmt.is_zero(b)) or (fmt.is_zero(a) and fmt.is_inf(b))
        if inf_zero and not flags & NV:
            count_override("FMA infinity times zero raises NV")
            flags |= NV
    return fp_result(fmt, obj), flags


def gen_fma(rng, name, fmt):
    a = rand_operand(rng, fmt)
    b = rand_operand(rng, fmt)
    c = rand_operand(rng, fmt)
    style = rng.randrange(12)
    if style == 0 and name in ("MADD", "MSUB", "NMSUB", "NMADD"):
        # Exact or near cancellation of the product
        prod, _ = call(lambda: getattr(sf, "f64_mul" if fmt.dbl else "f32_mul")(
            fmt.sf(a), fmt.sf(b)), rng.randrange(5))
        c = bits_of(prod)
        if name in ("MADD", "NMADD"):
            c ^= 1 << (fmt.width - 1)
        c = (c + rng.choice([0, 0, 1, -1, 2])) & ((1 << fmt.width) - 1)
    elif style == 1 and name in ("ADD", "SUB"):
        # Half an ulp, or a few bits below it, for ties and sticky bits
        sign, exp, frac = fmt.fields(a)
        exp = min(max(exp, fmt.frac_w + 3), fmt.exp_max - 2)
        a = fmt.pack(sign, exp, frac)
        b = fmt.pack(rng.getrandbits(1), exp - fmt.frac_w - rng.choice([1, 1, 2, 3]),
                     rng.choice([0, 0, rng.getrandbits(fmt.frac_w)]))
    elif style == 2:
        # Product near the underflow threshold
        sign, _, frac = fmt.fields(a)
        exp_a = rng.randrange(1, fmt.bias)
        target = rng.randrange(-fmt.frac_w - 3, 4)
        exp_b = target + fmt.bias - exp_a + fmt.bias
        exp_b = min(max(exp_b, 1), fmt.exp_max - 1)
        a = fmt.pack(sign, exp_a, frac)
        b = fmt.pack(rng.getrandbits(1), exp_b, rng.getrandbits(fmt.frac_w))
        if rng.random() < 0.5:
            c = fmt.pack(rng.getrandbits(1), rng.choice([0, 1]), rng.getrandbits(fmt.frac_w))
    elif style == 3:
        # Product near the overflow threshold
        exp_a = rng.randrange(fmt.bias, fmt.exp_max - 1)
        exp_b = min(fmt.exp_max - 1, fmt.bias + (fmt.exp_max - 1 - exp_a) + rng.randrange(-2, 3))
        a = fmt.pack(rng.getrandbits(1), exp_a, rng.getrandbits(fmt.frac_w))
        b = fmt.pack(rng.getrandbits(1), exp_b, rng.getrandbits(fmt.frac_w))
    elif style == 4:
        # Subnormal multiplicand with few bits, addend partly or fully below the product
        a = fmt.pack(rng.getrandbits(1), 0, max(1, rng.getrandbits(rng.randrange(1, 9))))
        b = fmt.pack(rng.getrandbits(1), min(fmt.exp_max - 1, fmt.bias + rng.randrange(
            fmt.frac_w - 12, fmt.bias)), rng.getrandbits(fmt.frac_w))
        c = fmt.pack(rng.getrandbits(1), rng.randrange(0, 3), max(1, rng.getrandbits(fmt.frac_w)))
        if rng.getrandbits(1):
            a, b = b, a
    elif style == 5:
        # Product within a few ulps below the smallest normal, for tininess after rounding
        exp_a = rng.randrange(fmt.bias - 30, fmt.bias)
        a = fmt.pack(rng.getrandbits(1), exp_a, (1 << fmt.frac_w) - 1 - rng.randrange(4))
        b = fmt.pack(rng.getrandbits(1), fmt.bias - exp_a, rng.randrange(4))
        c = fmt.pack(rng.getrandbits(1), 0, rng.choice([0, 0, 1, rng.getrandbits(3)]))
    rs1 = reg_of(rng, fmt, a, 0.02)
    rs2 = reg_of(rng, fmt, b, 0.02)
    rs3 = reg_of(rng, fmt, c, 0.02) if name in ("MADD", "MSUB", "NMSUB", "NMADD") else \
        rng.getrandbits(64)
    return rs1, rs2, rs3


# Conversions to integers, exactly, from the specification
INT_RANGE = {"W": (-(1 << 31), (1 << 31) - 1), "WU": (0, (1 << 32) - 1),
             "L": (-(1 << 63), (1 << 63) - 1), "LU": (0, (1 << 64) - 1)}


def round_int(value, rm):
    floor = value.numerator // value.denominator
    frac = value - floor
    if frac == 0:
        return floor
    if rm == 1:
        return floor if value > 0 else floor + 1
    if rm == 2:
        return floor
    if rm == 3:
        return floor + 1
    half = Fraction(1, 2)
    if frac > half:
        return floor + 1
    if frac < half:
        return floor
    if rm == 4:
        return floor + 1 if value > 0 else floor
    return floor if floor % 2 == 0 else floor + 1


def f2i_spec(fmt, raw, kind, rm):
    low, high = INT_RANGE[kind]
    if fmt.is_nan(raw):
        return high, NV
    if fmt.is_inf(raw):
        return (low if raw >> (fmt.width - 1) else high), NV
    value = fmt.value(raw)
    rounded = round_int(value, rm)
    if rounded < low or rounded > high:
        return (low if value < 0 else high), NV
    return rounded, (NX if rounded != value else 0)


def f2i_expected(fmt, raw, kind, rm):
    prefix = "f64_to_" if fmt.dbl else "f32_to_"
    name = {"W": "i32", "WU": "ui32", "L": "i64", "LU": "ui64"}[kind]
    obj, flags = call(lambda: getattr(sf, prefix + name)(fmt.sf(raw), ROUNDING[rm], True), rm)
    value = obj.to_int()
    spec_value, spec_flags = f2i_spec(fmt, raw, kind, rm)
    if (value, flags) != (spec_value, spec_flags):
        count_override("conversion to integer result or flags set from the specification")
    value, flags = spec_value, spec_flags
    if kind in ("W", "WU"):
        value &= 0xFFFFFFFF
        if value >> 31:
            value |= BOX
    return value & MASK64, flags


def i2f_expected(fmt, reg, kind, rm):
    if kind == "W":
        value = reg & 0xFFFFFFFF
        value = value - (1 << 32) if value >> 31 else value
        src = sf.Int32.from_int(value)
    elif kind == "WU":
        src = sf.UInt32.from_int(reg & 0xFFFFFFFF)
    elif kind == "L":
        value = reg & MASK64
        value = value - (1 << 64) if value >> 63 else value
        src = sf.Int64.from_int(value)
    else:
        src = sf.UInt64.from_int(reg & MASK64)
    name = {"W": "i32", "WU": "ui32", "L": "i64", "LU": "ui64"}[kind]
    obj, flags = call(lambda: getattr(sf, name + ("_to_f64" if fmt.dbl else "_to_f32"))(src), rm)
    return fp_result(fmt, obj), flags


def rand_int(rng):
    kind = rng.randrange(8)
    if kind == 0:
        return rng.choice([0, 1, MASK64, 1 << 63, (1 << 63) - 1, 1 << 31, (1 << 31) - 1,
                           0xFFFFFFFF, 0xFFFFFFFF80000000])
    if kind == 1:
        return rng.getrandbits(rng.randrange(1, 65))
    if kind == 2:
        return (-rng.getrandbits(rng.randrange(1, 64))) & MASK64
    if kind == 3:
        return ((1 << rng.randrange(64)) | rng.getrandbits(3)) & MASK64
    return rng.getrandbits(64)


def f2i_operand(rng, fmt):
    if rng.random() < 0.6:
        exp = fmt.bias + rng.randrange(-3, 66)
        exp = min(max(exp, 0), fmt.exp_max)
        frac = rng.getrandbits(fmt.frac_w)
        if rng.random() < 0.3:
            low = rng.randrange(fmt.frac_w)
            frac = (frac >> low) << low
        return fmt.pack(rng.getrandbits(1), exp, frac)
    return rand_operand(rng, fmt)


# Specification-only operations
def classify(fmt, raw):
    sign, exp, frac = fmt.fields(raw)
    if exp == fmt.exp_max:
        if frac == 0:
            return 1 << (0 if sign else 7)
        return 1 << (9 if frac >> (fmt.frac_w - 1) else 8)
    if exp == 0:
        if frac == 0:
            return 1 << (3 if sign else 4)
        return 1 << (2 if sign else 5)
    return 1 << (1 if sign else 6)


def fp_less(fmt, a, b):
    """Total order of non-NaN values with -0 below +0."""
    va, vb = fmt.value(a), fmt.value(b)
    if va != vb:
        return va < vb
    return (a >> (fmt.width - 1)) > (b >> (fmt.width - 1))


def misc_expected(name, fmt, rs1, rs2):
    a = fmt.unbox(rs1) if name not in ("MV_X_F", "MV_F_X") else None
    b = fmt.unbox(rs2) if name not in ("MV_X_F", "MV_F_X", "CLASS") else None
    top = 1 << (fmt.width - 1)
    if name in ("SGNJ", "SGNJN", "SGNJX"):
        sign_b = b & top
        sign = {"SGNJ": sign_b, "SGNJN": sign_b ^ top, "SGNJX": (a & top) ^ sign_b}[name]
        return fmt.box((a & (top - 1)) | sign), 0
    if name in ("MIN", "MAX"):
        flags = NV if fmt.is_snan(a) or fmt.is_snan(b) else 0
        if fmt.is_nan(a) and fmt.is_nan(b):
            return fmt.canon, flags
        if fmt.is_nan(a):
            return fmt.box(b), flags
        if fmt.is_nan(b):
            return fmt.box(a), flags
        a_less = fp_less(fmt, a, b)
        if name == "MIN":
            return fmt.box(a if a_less else b), flags
        return fmt.box(b if a_less else a), flags
    if name in ("EQ", "LT", "LE"):
        prefix = "f64_" if fmt.dbl else "f32_"
        fn = {"EQ": "eq", "LT": "lt", "LE": "le"}[name]
        obj, flags = call(lambda: getattr(sf, prefix + fn)(fmt.sf(a), fmt.sf(b)), 0)
        return int(bool(obj)), flags
    if name == "CLASS":
        return classify(fmt, a), 0
    if name == "MV_X_F":
        if fmt.dbl:
            return rs1, 0
        low = rs1 & 0xFFFFFFFF
        return (BOX | low) if low >> 31 else low, 0
    return (rs1 if fmt.dbl else BOX | (rs1 & 0xFFFFFFFF)), 0


def misc_operand(rng, fmt, other):
    if other is not None and rng.random() < 0.25:
        # Equal, negated or next-to values for the compares
        sign_flip = rng.choice([0, 1 << (fmt.width - 1)])
        return (other ^ sign_flip) + rng.choice([0, 0, 1, -1]) & ((1 << fmt.width) - 1)
    return rand_operand(rng, fmt)


def build(rng, counts):
    vectors = []
    rounds = ("MADD", "MSUB", "NMSUB", "NMADD", "ADD", "SUB", "MUL")

    def add(fu, op_name, fmt, rm, cvt, frm, rs1, rs2, rs3, result, flags, illegal=False):
        if fu == FU_FDIV:
            op = DIV_OPS[op_name]
        else:
            op = OPS[op_name]
        category = "ILLEGAL_RM" if illegal else op_name
        vectors.append(Vector(fu, op, fmt.dbl, rm, cvt, frm, rs1, rs2, rs3, result, flags,
                              op_name in INT_DEST and fu == FU_FPU, illegal,
                              CATEGORIES.index(category)))

    # Fused multiply-add, add, subtract and multiply
    for index in range(counts["fma"]):
        name = rounds[index % len(rounds)]
        fmt = D if rng.getrandbits(1) else S
        rs1, rs2, rs3 = gen_fma(rng, name, fmt)
        rm, frm, mode = pick_rm(rng)
        result, flags = fma_expected(name, fmt, fmt.unbox(rs1), fmt.unbox(rs2),
                                     fmt.unbox(rs3) if name in rounds[:4] else 0, mode)
        add(FU_FPU, name, fmt, rm, 0, frm, rs1, rs2, rs3, result, flags)

    # Divide and square root
    for index in range(counts["div"]):
        name = "DIV" if index % 2 == 0 else "SQRT"
        fmt = D if rng.getrandbits(1) else S
        a = rand_operand(rng, fmt)
        b = rand_operand(rng, fmt)
        if name == "SQRT" and rng.random() < 0.7:
            a &= ~(1 << (fmt.width - 1))
        if name == "DIV" and rng.random() < 0.15:
            # Quotients near the subnormal range
            b = fmt.pack(rng.getrandbits(1), rng.randrange(fmt.exp_max - 40, fmt.exp_max),
                         rng.getrandbits(fmt.frac_w))
            a = fmt.pack(rng.getrandbits(1), rng.randrange(0, 30), rng.getrandbits(fmt.frac_w))
        rs1, rs2 = reg_of(rng, fmt, a, 0.02), reg_of(rng, fmt, b, 0.02)
        rm, frm, mode = pick_rm(rng)
        prefix = "f64_" if fmt.dbl else "f32_"
        ua, ub = fmt.sf(fmt.unbox(rs1)), fmt.sf(fmt.unbox(rs2))
        if name == "DIV":
            obj, flags = call(lambda: getattr(sf, prefix + "div")(ua, ub), mode)
        else:
            obj, flags = call(lambda: getattr(sf, prefix + "sqrt")(ua), mode)
        add(FU_FDIV, name, fmt, rm, 0, frm, rs1, rs2, rng.getrandbits(64), fp_result(fmt, obj),
            flags)

    # Conversions
    for index in range(counts["cvt"]):
        kind = ("CVT_F_F", "CVT_I_F", "CVT_I_F", "CVT_F_I")[index % 4]
        fmt = D if rng.getrandbits(1) else S
        rm, frm, mode = pick_rm(rng)
        cvt_name = rng.choice(list(CVT))
        if kind == "CVT_F_F":
            src = S if fmt.dbl else D
            raw = rand_operand(rng, src)
            if not fmt.dbl and rng.random() < 0.4:
                # Doubles in and around the single range
                raw = D.pack(rng.getrandbits(1), rng.randrange(1023 - 160, 1023 + 130),
                             rng.getrandbits(52))
            rs1 = reg_of(rng, src, raw, 0.03)
            name = "f32_to_f64" if fmt.dbl else "f64_to_f32"
            obj, flags = call(lambda: getattr(sf, name)(src.sf(src.unbox(rs1))), mode)
            add(FU_FPU, kind, fmt, rm, 0, frm, rs1, rng.getrandbits(64), rng.getrandbits(64),
                fp_result(fmt, obj), flags)
        elif kind == "CVT_I_F":
            raw = f2i_operand(rng, fmt)
            rs1 = reg_of(rng, fmt, raw, 0.02)
            result, flags = f2i_expected(fmt, fmt.unbox(rs1), cvt_name, mode)
            add(FU_FPU, kind, fmt, rm, CVT[cvt_name], frm, rs1, rng.getrandbits(64),
                rng.getrandbits(64), result, flags)
        else:
            rs1 = rand_int(rng)
            result, flags = i2f_expected(fmt, rs1, cvt_name, mode)
            add(FU_FPU, kind, fmt, rm, CVT[cvt_name], frm, rs1, rng.getrandbits(64),
                rng.getrandbits(64), result, flags)

    # Sign injection, min and max, compares, classify, moves
    misc = ("SGNJ", "SGNJN", "SGNJX", "MIN", "MAX", "EQ", "LT", "LE", "CLASS", "MV_X_F",
            "MV_F_X")
    for index in range(counts["misc"]):
        name = misc[index % len(misc)]
        fmt = D if rng.getrandbits(1) else S
        a = rand_operand(rng, fmt)
        b = misc_operand(rng, fmt, a)
        if name in ("MV_X_F", "MV_F_X"):
            rs1 = rng.getrandbits(64) if rng.random() < 0.5 else reg_of(rng, fmt, a, 0.3)
        else:
            rs1 = reg_of(rng, fmt, a, 0.05)
        rs2 = reg_of(rng, fmt, b, 0.05)
        result, flags = misc_expected(name, fmt, rs1, rs2)
        add(FU_FPU, name, fmt, rng.randrange(8), 0, rng.randrange(8), rs1, rs2,
            rng.getrandbits(64), result, flags)

    # Conversion corner cases in every rounding mode
    corners = [(D, 0xBFE0000000000000, "WU"), (D, 0xBFE0000000000000, "LU"),
               (S, 0xBF000000, "WU"), (S, 0xBF000000, "LU"), (D, 0x43E0000000000000, "L"),
               (D, 0xC3E0000000000000, "L"), (D, 0x43F0000000000000, "LU"),
               (S, 0x5F000000, "L"), (S, 0xDF000000, "L"), (D, 0x7FF8000000000000, "W"),
               (D, 0xFFF8000000000001, "W"), (S, 0x7FC00000, "W"), (S, 0xFF800001, "WU"),
               (D, 0x7FF0000000000000, "W"), (D, 0xFFF0000000000000, "WU"),
               (D, 0x41DFFFFFFFE00000, "W"), (D, 0xC1E0000000100000, "W"),
               (D, 0x41EFFFFFFFF00000, "WU"), (D, 0xBFEFFFFFFFFFFFFF, "WU"),
               (D, 0x8000000000000000, "LU"), (D, 0x3FE0000000000000, "L")]
    for fmt, raw, cvt_name in corners:
        for mode in range(5):
            result, flags = f2i_expected(fmt, raw, cvt_name, mode)
            add(FU_FPU, "CVT_I_F", fmt, mode, CVT[cvt_name], 0, fmt.box(raw), 0, 0, result,
                flags)

    # Reserved rounding modes: static 5 and 6, dynamic with frm 5 to 7
    for index in range(counts["illegal"]):
        name = rng.choice(list(rounds) + ["CVT_F_F", "CVT_I_F", "CVT_F_I", "DIV", "SQRT"])
        fmt = D if rng.getrandbits(1) else S
        if rng.getrandbits(1):
            rm, frm = rng.choice([5, 6]), rng.randrange(8)
        else:
            rm, frm = RM_DYN, rng.choice([5, 6, 7])
        fu = FU_FDIV if name in ("DIV", "SQRT") else FU_FPU
        add(fu, name, fmt, rm, CVT[rng.choice(list(CVT))], frm, reg_of(rng, fmt, rand_operand(
            rng, fmt), 0.0), reg_of(rng, fmt, rand_operand(rng, fmt), 0.0), rng.getrandbits(64),
            0, 0, illegal=True)

    return vectors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--fma", type=int, default=20000)
    parser.add_argument("--div", type=int, default=2000)
    parser.add_argument("--cvt", type=int, default=4000)
    parser.add_argument("--misc", type=int, default=3300)
    parser.add_argument("--illegal", type=int, default=100)
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    if sf.get_tininess_mode() != sf.TininessMode.AFTER_ROUNDING:
        fail("softfloatpy did not take tininess after rounding")
    rng = random.Random(args.seed)
    counts = {"fma": args.fma, "div": args.div, "cvt": args.cvt, "misc": args.misc,
              "illegal": args.illegal}
    vectors = build(rng, counts)
    rng.shuffle(vectors)

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "jc_fp_vectors.txt")
    with open(path, "w") as handle:
        for vector in vectors:
            handle.write(vector.line() + "\n")
    with open(os.path.join(args.out, "jc_fp_categories.txt"), "w") as handle:
        handle.write(" ".join(CATEGORIES) + "\n")

    per_cat = {}
    for vector in vectors:
        per_cat[CATEGORIES[vector.fields[-1]]] = per_cat.get(CATEGORIES[vector.fields[-1]], 0) + 1
    say("%d vectors, seed %d, tininess after rounding, to %s" % (len(vectors), args.seed, path))
    say("per operation: " + ", ".join("%s %d" % (name, per_cat.get(name, 0))
                                      for name in CATEGORIES))
    for rule in RULES:
        say("RISC-V rule applied over softfloatpy: %s: %d times" % (rule, OVERRIDES[rule]))


if __name__ == "__main__":
    main()
