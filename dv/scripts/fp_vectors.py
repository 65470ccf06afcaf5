#!/usr/bin/env python3
"""Reference model FP arithmetic against softfloatpy"""

import argparse
import itertools
import random
import subprocess
import sys

try:
    import softfloatpy as sf
except ImportError as error:
    print(f"test-fp-vectors: FAIL: softfloatpy cannot be imported: {error}")
    sys.exit(1)

ROUNDING = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN, sf.RoundingMode.MAX,
            sf.RoundingMode.NEAR_MAX_MAG]
INVALID = 16

FORMATS = {
    "s": dict(width=32, exponent=8, fraction=23, cls=sf.Float32, prefix="f32"),
    "d": dict(width=64, exponent=11, fraction=52, cls=sf.Float64, prefix="f64"),
}

INTEGERS = {
    "w": (32, True, sf.Int32),
    "wu": (32, False, sf.UInt32),
    "l": (64, True, sf.Int64),
    "lu": (64, False, sf.UInt64),
}

BINARY = ["add", "sub", "mul", "div", "min", "max", "eq", "lt", "le"]
FUSED = ["fmadd", "fmsub", "fnmsub", "fnmadd"]
UNARY = ["sqrt", "class", "cvt_f_f"] + [f"cvt_to_{name}" for name in INTEGERS]
FROM_INTEGER = [f"cvt_from_{name}" for name in INTEGERS]


def pack(fmt, sign, biased, fraction):
    f = FORMATS[fmt]
    return (sign << (f["width"] - 1)) | (biased << f["fraction"]) | fraction


def fields(fmt, bits):
    f = FORMATS[fmt]
    sign = bits >> (f["width"] - 1)
    biased = (bits >> f["fraction"]) & ((1 << f["exponent"]) - 1)
    fraction = bits & ((1 << f["fraction"]) - 1)
    return sign, biased, fraction


def canonical_nan(fmt):
    return 0x7FC00000 if fmt == "s" else 0x7FF8000000000000


def is_nan(fmt, bits):
    _, biased, fraction = fields(fmt, bits)
    return biased == (1 << FORMATS[fmt]["exponent"]) - 1 and fraction != 0


def is_signaling(fmt, bits):
    return is_nan(fmt, bits) and not (bits >> (FORMATS[fmt]["fraction"] - 1)) & 1


def special_values(fmt):
    """Both zeros, subnormals, normals at both ends, infinities, NaNs and integer boundaries."""
    f = FORMATS[fmt]
    top = (1 << f["exponent"]) - 1
    bias = top >> 1
    fraction_max = (1 << f["fraction"]) - 1
    quiet = 1 << (f["fraction"] - 1)
    values = set()
    for sign in (0, 1):
        values.update({
            pack(fmt, sign, 0, 0), pack(fmt, sign, 0, 1), pack(fmt, sign, 0, fraction_max), pack(fmt, sign, 0, quiet),
            pack(fmt, sign, 1, 0), pack(fmt, sign, 1, 1), pack(fmt, sign, top - 1, fraction_max),
            pack(fmt, sign, top - 1, 0), pack(fmt, sign, top, 0), pack(fmt, sign, bias, 0), pack(fmt, sign, bias, 1),
            pack(fmt, sign, bias, fraction_max), pack(fmt, sign, bias - 1, 0), pack(fmt, sign, bias + 1, quiet),
            pack(fmt, sign, bias - 1, quiet), pack(fmt, sign, bias + 1, quiet >> 1),
        })
        # Integer range boundaries for the conversions
        for power in (31, 32, 63, 64):
            if bias + power < top:
                values.update({pack(fmt, sign, bias + power, 0), pack(fmt, sign, bias + power - 1, fraction_max),
                               pack(fmt, sign, bias + power, 1)})
    values.update({pack(fmt, 0, top, quiet), pack(fmt, 1, top, quiet | 1), pack(fmt, 0, top, 1),
                   pack(fmt, 1, top, quiet - 1)})
    return sorted(values)


def fused_specials(fmt):
    f = FORMATS[fmt]
    top = (1 << f["exponent"]) - 1
    bias = top >> 1
    quiet = 1 << (f["fraction"] - 1)
    values = []
    for sign in (0, 1):
        values += [pack(fmt, sign, 0, 0), pack(fmt, sign, 0, 1), pack(fmt, sign, 1, 0),
                   pack(fmt, sign, top - 1, (1 << f["fraction"]) - 1), pack(fmt, sign, top, 0), pack(fmt, sign, bias, 0),
                   pack(fmt, sign, bias - 1, quiet + 1)]
    return values + [pack(fmt, 0, top, quiet), pack(fmt, 0, top, 1)]


def random_value(fmt, rng):
    """Random operands weighted toward the ends of the exponent range and short significands."""
    f = FORMATS[fmt]
    top = (1 << f["exponent"]) - 1
    bias = top >> 1
    choice = rng.random()
    if choice < 0.1:
        biased = rng.randint(0, 3)
    elif choice < 0.2:
        biased = rng.randint(top - 4, top - 1)
    elif choice < 0.3:
        biased = rng.randint(bias - (f["fraction"] + 2), bias - f["fraction"] // 2)
    else:
        biased = rng.randint(bias - 40, bias + 40)
    fraction = rng.getrandbits(f["fraction"])
    if rng.random() < 0.3:
        fraction &= ~((1 << rng.randint(0, f["fraction"])) - 1)
    return pack(fmt, rng.getrandbits(1), biased, fraction)


def random_integer(name, rng):
    width, signed, _ = INTEGERS[name]
    value = rng.getrandbits(rng.randint(1, width))
    if rng.random() < 0.2:
        value = (1 << width) - 1 - rng.getrandbits(8)
    return value


class Expect:
    """softfloatpy's answer under the RISC-V rules for NaNs and out-of-range conversions."""

    def __init__(self):
        sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)

    @staticmethod
    def make(fmt, bits):
        return FORMATS[fmt]["cls"].from_bytes(bits.to_bytes(FORMATS[fmt]["width"] // 8, "big"))

    @staticmethod
    def bits(value):
        return int.from_bytes(value.to_bytes(), "big")

    def float_result(self, fmt, value):
        bits = self.bits(value)
        return canonical_nan(fmt) if is_nan(fmt, bits) else bits

    def run(self, op, fmt, rm, a, b, c):
        sf.set_rounding_mode(ROUNDING[rm])
        sf.set_exception_flags(0)
        p = FORMATS[fmt]["prefix"]
        x, y, z = None, None, None
        if op not in FROM_INTEGER and op != "cvt_f_f":
            x = self.make(fmt, a)
        if op in BINARY or op in FUSED:
            y = self.make(fmt, b)
        if op in FUSED:
            z = self.make(fmt, c)
        if op in ("add", "sub", "mul", "div"):
            result = self.float_result(fmt, getattr(sf, f"{p}_{op}")(x, y))
        elif op == "sqrt":
            result = self.float_result(fmt, getattr(sf, f"{p}_sqrt")(x))
        elif op in FUSED:
            negate = getattr(sf, f"{p}_neg")
            if op in ("fnmsub", "fnmadd"):
                x = negate(x)
            if op in ("fmsub", "fnmadd"):
                z = negate(z)
            result = self.float_result(fmt, getattr(sf, f"{p}_mul_add")(x, y, z))
        elif op in ("eq", "lt", "le"):
            result = int(bool(getattr(sf, f"{p}_{op}")(x, y)))
        elif op in ("min", "max"):
            result = self.min_max(op, fmt, a, b)
        elif op == "class":
            result = self.classify(fmt, a)
        elif op == "cvt_f_f":
            source = "d" if fmt == "s" else "s"
            x = self.make(source, a)
            result = self.float_result(fmt, getattr(sf, f"{FORMATS[source]['prefix']}_to_{p}")(x))
        elif op.startswith("cvt_to_"):
            result = self.to_integer(op[7:], fmt, a, x)
        else:
            name = op[9:]
            width, signed, cls = INTEGERS[name]
            value = a & ((1 << width) - 1)
            if signed and value >> (width - 1):
                value -= 1 << width
            kind = ("i" if signed else "ui") + str(width)
            result = self.bits(getattr(sf, f"{kind}_to_{p}")(cls.from_int(value)))
        return result, sf.get_exception_flags()

    def min_max(self, op, fmt, a, b):
        # Operands ordered with -0 below +0; a NaN loses to a number
        if is_signaling(fmt, a) or is_signaling(fmt, b):
            sf.set_exception_flags(INVALID)
        if is_nan(fmt, a) and is_nan(fmt, b):
            return canonical_nan(fmt)
        if is_nan(fmt, a):
            return b
        if is_nan(fmt, b):
            return a
        p = FORMATS[fmt]["prefix"]
        flags = sf.get_exception_flags()
        a_below = bool(getattr(sf, f"{p}_lt_quiet")(self.make(fmt, a), self.make(fmt, b)))
        same = bool(getattr(sf, f"{p}_eq")(self.make(fmt, a), self.make(fmt, b)))
        sf.set_exception_flags(flags)
        if same:
            # Equal operands differ only in the sign of a zero
            a_negative = fields(fmt, a)[0] == 1
            return (a if a_negative else b) if op == "min" else (b if a_negative else a)
        if op == "min":
            return a if a_below else b
        return b if a_below else a

    def classify(self, fmt, a):
        sign, biased, fraction = fields(fmt, a)
        top = (1 << FORMATS[fmt]["exponent"]) - 1
        if biased == top:
            if fraction == 0:
                return 1 << (0 if sign else 7)
            return 1 << (8 if is_signaling(fmt, a) else 9)
        if biased == 0:
            if fraction == 0:
                return 1 << (3 if sign else 4)
            return 1 << (2 if sign else 5)
        return 1 << (1 if sign else 6)

    def to_integer(self, name, fmt, a, x):
        width, signed, _ = INTEGERS[name]
        kind = ("i" if signed else "ui") + str(width)
        value = getattr(sf, f"{FORMATS[fmt]['prefix']}_to_{kind}")(x, None, True).to_int()
        if sf.get_exception_flags() & INVALID:
            # NaN and positive overflow give the largest integer, negative overflow the smallest
            sign = fields(fmt, a)[0]
            if is_nan(fmt, a) or not sign:
                value = (1 << (width - 1)) - 1 if signed else (1 << width) - 1
            else:
                value = -(1 << (width - 1)) if signed else 0
        value &= (1 << width) - 1
        if width == 32 and value >> 31:
            value |= 0xFFFFFFFF00000000
        return value


def vectors(seed, random_count):
    """Yield (op, format, rm, a, b, c) for the special-operand and rounding-mode sweeps."""
    rng = random.Random(seed)
    for fmt in FORMATS:
        specials = special_values(fmt)
        other = special_values("d" if fmt == "s" else "s")
        for rm in range(5):
            for op in BINARY:
                for a, b in itertools.product(specials, specials):
                    yield op, fmt, rm, a, b, 0
            for op in FUSED:
                fused = fused_specials(fmt)
                for a, b, c in itertools.product(fused, fused, fused):
                    yield op, fmt, rm, a, b, c
            for op in UNARY:
                for a in (other if op == "cvt_f_f" else specials):
                    yield op, fmt, rm, a, 0, 0
            for op in FROM_INTEGER:
                width = INTEGERS[op[9:]][0]
                for value in (0, 1, 2, 3, (1 << (width - 1)) - 1, 1 << (width - 1), (1 << width) - 1,
                              (1 << 24) + 1, (1 << 53) + 1, (1 << width) - 3, 0x7FFFFFC0, 0xFFFFFF80):
                    yield op, fmt, rm, value & ((1 << width) - 1), 0, 0

        # Random operands, each at all five rounding modes
        for op in BINARY + FUSED + UNARY + FROM_INTEGER:
            for _ in range(random_count):
                if op in FROM_INTEGER:
                    operands = (random_integer(op[9:], rng), 0, 0)
                elif op == "cvt_f_f":
                    operands = (random_value("d" if fmt == "s" else "s", rng), 0, 0)
                else:
                    operands = [random_value(fmt, rng) for _ in range(3)]
                    if op in FUSED and rng.random() < 0.3:
                        # Addends near the product to force cancellation
                        product = Expect.bits(getattr(sf, f"{FORMATS[fmt]['prefix']}_mul")(
                            Expect.make(fmt, operands[0]), Expect.make(fmt, operands[1])))
                        operands[2] = product ^ (1 << (FORMATS[fmt]["width"] - 1)) ^ rng.getrandbits(2)
                    if op == "sqrt":
                        operands[0] &= (1 << (FORMATS[fmt]["width"] - 1)) - 1
                for rm in range(5):
                    yield (op, fmt, rm) + tuple(operands)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", required=True, help="vector runner of the reference model")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=2000, help="random operand sets per operation and format")
    options = parser.parse_args()

    cases = list(vectors(options.seed, options.random))
    print(f"test-fp-vectors: {len(cases)} vectors, running the model", flush=True)
    text = "".join(f"{op} {fmt} {rm} {a:x} {b:x} {c:x}\n" for op, fmt, rm, a, b, c in cases)
    try:
        model = subprocess.run([options.model], input=text, capture_output=True, text=True, timeout=600)
    except (OSError, subprocess.TimeoutExpired) as error:
        print(f"test-fp-vectors: FAIL: the model did not run: {error}")
        return 1
    lines = model.stdout.splitlines()
    if model.returncode != 0 or len(lines) != len(cases):
        print(f"test-fp-vectors: FAIL: the model exited with {model.returncode} after {len(lines)} results: "
              f"{model.stderr.strip()}")
        return 1

    # Compare every result and its flags
    expect = Expect()
    counts = {}
    failures = {}
    for case, line in zip(cases, lines):
        op, fmt = case[0], case[1]
        key = f"{op}.{fmt}"
        counts[key] = counts.get(key, 0) + 1
        result, flags = (int(field, 16) for field in line.split())
        wanted, wanted_flags = expect.run(*case)
        if (result, flags) != (wanted, wanted_flags):
            failures.setdefault(key, []).append((case, wanted, wanted_flags, result, flags))

    for key in sorted(counts):
        bad = failures.get(key, [])
        print(f"test-fp-vectors: {key}: {counts[key] - len(bad)} of {counts[key]} match", flush=True)
        for (op, fmt, rm, a, b, c), wanted, wanted_flags, result, flags in bad[:5]:
            print(f"test-fp-vectors:   {op}.{fmt} rm {rm} a 0x{a:x} b 0x{b:x} c 0x{c:x}: expected 0x{wanted:x} "
                  f"flags 0x{wanted_flags:02x}, seen 0x{result:x} flags 0x{flags:02x}")
    failed = sum(len(bad) for bad in failures.values())
    print(f"test-fp-vectors: {len(cases) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
