#!/usr/bin/env python3
"""Writes dv/tests/fixtures/fpu/softfloat_vectors.txt from Berkeley SoftFloat (softfloatpy).

One vector per line: operation, format, rounding mode, three operands, result and flags, all
hexadecimal. Tininess is detected after rounding, as RISC-V requires. The fred_ lines are for
the reduction port: a is in the result format, b is FP32 for the widening forms (fred_w*),
and min and max follow the RISC-V minimumNumber and maximumNumber rules. The file is
generated; run this script again to refresh it.
"""

import pathlib
import random
import sys

import softfloatpy as sf

SEED = 20261220
PER_GROUP = 40
RED_SEED = 20261221
RED_PER_GROUP = {"add": 160, "min": 40, "max": 40}
NV = 0x10

MODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
         sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]

FORMATS = {
    32: (8, 23, sf.Float32),
    64: (11, 52, sf.Float64),
}


def edges(width):
    exp_bits, frac_bits, _ = FORMATS[width]
    emax = (1 << exp_bits) - 1
    fmask = (1 << frac_bits) - 1
    values = [
        0, 1, fmask, 1 << frac_bits, ((emax - 1) << frac_bits) | fmask,
        emax << frac_bits, (emax << frac_bits) | (1 << (frac_bits - 1)),
        (emax << frac_bits) | (1 << (frac_bits - 1)) | 0x55,
        (emax << frac_bits) | 1, (emax << frac_bits) | (fmask >> 1),
        (emax >> 1) << frac_bits, ((emax >> 1) << frac_bits) | fmask,
        ((emax >> 1) + 1) << frac_bits, ((emax - 1) << frac_bits), 2 << frac_bits,
        fmask >> 1, 1 << (frac_bits - 1),
    ]
    sign = 1 << (width - 1)
    return values + [v | sign for v in values]


def operand(rng, width):
    exp_bits, frac_bits, _ = FORMATS[width]
    choice = rng.randrange(6)
    if choice < 2:
        return rng.choice(edges(width))
    if choice == 2:
        exp = rng.choice([1, 2, (1 << exp_bits) - 2, (1 << exp_bits) - 3, (1 << (exp_bits - 1)) - 1])
        return (rng.getrandbits(1) << (width - 1)) | (exp << frac_bits) | rng.getrandbits(frac_bits)
    return rng.getrandbits(width)


def value(width, bits):
    return FORMATS[width][2].from_bytes(bits.to_bytes(width // 8, "big"))


def bits_of(result, width):
    return int.from_bytes(result.to_bytes(), "big") & ((1 << width) - 1)


def run(op, width, mode, a, b, c):
    sf.set_exception_flags(0)
    sf.set_rounding_mode(mode)
    pre = "f32" if width == 32 else "f64"
    fa, fb, fc = value(width, a), value(width, b), value(width, c)
    if op == "add":
        r = bits_of(getattr(sf, pre + "_add")(fa, fb), width)
    elif op == "sub":
        r = bits_of(getattr(sf, pre + "_sub")(fa, fb), width)
    elif op == "mul":
        r = bits_of(getattr(sf, pre + "_mul")(fa, fb), width)
    elif op == "fma":
        r = bits_of(getattr(sf, pre + "_mul_add")(fa, fb, fc), width)
    elif op == "div":
        r = bits_of(getattr(sf, pre + "_div")(fa, fb), width)
    elif op == "sqrt":
        r = bits_of(getattr(sf, pre + "_sqrt")(fa), width)
    elif op == "eq":
        r = int(getattr(sf, pre + "_eq")(fa, fb))
    elif op == "lt":
        r = int(getattr(sf, pre + "_lt")(fa, fb))
    elif op == "le":
        r = int(getattr(sf, pre + "_le")(fa, fb))
    elif op in ("to_i", "to_u"):
        fn = getattr(sf, pre + ("_to_i" if op == "to_i" else "_to_ui") + str(width))
        r = fn(fa, mode, True).to_int() & ((1 << width) - 1)
    elif op in ("from_i", "from_u"):
        kind = ("Int" if op == "from_i" else "UInt") + str(width)
        fn = getattr(sf, ("i" if op == "from_i" else "ui") + str(width) + "_to_" + pre)
        integer = a - (1 << width) if op == "from_i" and a >> (width - 1) else a
        r = bits_of(fn(getattr(sf, kind).from_int(integer)), width)
    elif op == "widen":
        r = bits_of(sf.f32_to_f64(value(32, a & 0xffffffff)), 64)
    elif op == "narrow":
        r = bits_of(sf.f64_to_f32(value(64, a)), 32)
    else:
        raise ValueError(op)
    return r, int(sf.get_exception_flags())


def is_nan(width, bits):
    exp_bits, frac_bits, _ = FORMATS[width]
    emax = (1 << exp_bits) - 1
    return (bits >> frac_bits) & emax == emax and bits & ((1 << frac_bits) - 1) != 0


def is_snan(width, bits):
    _, frac_bits, _ = FORMATS[width]
    return is_nan(width, bits) and not (bits >> (frac_bits - 1)) & 1


def min_max(width, a, b, want_max):
    """RISC-V fmin and fmax: a lone NaN gives the other operand, -0.0 is below +0.0."""
    flags = NV if is_snan(width, a) or is_snan(width, b) else 0
    canonical = 0x7FC00000 if width == 32 else 0x7FF8000000000000
    if is_nan(width, a) and is_nan(width, b):
        return canonical, flags
    if is_nan(width, a):
        return b, flags
    if is_nan(width, b):
        return a, flags
    pre = "f32" if width == 32 else "f64"
    sf.set_exception_flags(0)
    less = getattr(sf, pre + "_lt_quiet")(value(width, a), value(width, b))
    greater = getattr(sf, pre + "_lt_quiet")(value(width, b), value(width, a))
    if not less and not greater:
        a_negative = a >> (width - 1)
        if want_max:
            return (b if a_negative else a), flags
        return (a if a_negative else b), flags
    if want_max:
        return (a if greater else b), flags
    return (a if less else b), flags


def red_pair(rng, width, wide):
    """Operands of one reduction step, biased to cancellation, overflow and subnormal sums."""
    b_width = 32 if wide else width
    a = operand(rng, width)
    b = operand(rng, b_width)
    choice = rng.randrange(8)
    if choice == 0 and not wide:
        # near cancellation, a few units apart
        b = (a ^ (1 << (width - 1))) + rng.randrange(-3, 4)
        b &= (1 << width) - 1
    elif choice == 1:
        # both near the largest finite value, same sign
        exp_bits, frac_bits, _ = FORMATS[width]
        sign = rng.getrandbits(1) << (width - 1)
        a = sign | (((1 << exp_bits) - 2) << frac_bits) | rng.getrandbits(frac_bits)
        if not wide:
            b = sign | (((1 << exp_bits) - 2 - rng.randrange(3)) << frac_bits) | rng.getrandbits(frac_bits)
        else:
            b = (sign >> 32) | (0xFE << 23) | rng.getrandbits(23)
    elif choice == 2:
        # subnormal and tiny normal operands
        _, frac_bits, _ = FORMATS[width]
        a = (rng.getrandbits(1) << (width - 1)) | (rng.getrandbits(frac_bits + 1) >> rng.randrange(frac_bits))
        if wide:
            b = (rng.getrandbits(1) << 31) | (rng.getrandbits(24) >> rng.randrange(23))
        else:
            b = (rng.getrandbits(1) << (width - 1)) | (rng.getrandbits(frac_bits + 1) >> rng.randrange(frac_bits))
    elif choice == 3:
        # signed zeros
        if rng.getrandbits(1):
            a = rng.getrandbits(1) << (width - 1)
        b = (rng.getrandbits(1) << (b_width - 1)) | (b if rng.getrandbits(1) else 0)
        b &= (1 << b_width) - 1
    return a, b


def run_red(func, width, wide, mode, a, b):
    sf.set_exception_flags(0)
    sf.set_rounding_mode(mode)
    flags = 0
    if wide:
        b = bits_of(sf.f32_to_f64(value(32, b)), 64)
        flags = int(sf.get_exception_flags())
    if func == "add":
        sf.set_exception_flags(0)
        pre = "f32" if width == 32 else "f64"
        r = bits_of(getattr(sf, pre + "_add")(value(width, a), value(width, b)), width)
        return r, flags | int(sf.get_exception_flags())
    r, more = min_max(width, a, b, func == "max")
    return r, flags | more


def red_lines():
    rng = random.Random(RED_SEED)
    lines = []
    for width, wide in ((32, False), (64, False), (64, True)):
        for func in ("add", "min", "max"):
            name = "fred_" + ("w" if wide else "") + func
            for mode in MODES:
                for _ in range(RED_PER_GROUP[func]):
                    a, b = red_pair(rng, width, wide)
                    r, flags = run_red(func, width, wide, mode, a, b)
                    lines.append(f"{name} {width} {int(mode)} {a:x} {b:x} 0 {r:x} {flags:x}")
    return lines


def main():
    out = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else
                       "dv/tests/fixtures/fpu/softfloat_vectors.txt")
    rng = random.Random(SEED)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    lines = ["# generated by dv/unit/fpu/gen_fixtures.py from Berkeley SoftFloat (softfloatpy)",
             "# op width rm a b c result fflags"]
    ops = ["add", "sub", "mul", "fma", "div", "sqrt", "eq", "lt", "le",
           "to_i", "to_u", "from_i", "from_u"]
    for width in (32, 64):
        for op in ops + (["widen"] if width == 32 else ["narrow"]):
            for mode in MODES:
                for _ in range(PER_GROUP):
                    if op in ("from_i", "from_u"):
                        a = rng.getrandbits(width) >> rng.randrange(width)
                    elif op == "widen":
                        a = operand(rng, 32)
                    else:
                        a = operand(rng, width)
                    b = operand(rng, width)
                    c = operand(rng, width)
                    r, flags = run(op, width, mode, a, b, c)
                    lines.append(f"{op} {width} {int(mode)} {a:x} {b:x} {c:x} {r:x} {flags:x}")
    lines += red_lines()
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
