#!/usr/bin/env python3
import random
import sys

import softfloatpy as sf

HALF = (5, 10)
SINGLE = (8, 23)

# SoftFloat flag bits to the FP status bits (inexact, underflow, overflow, invalid)
FLAG_MAP = ((1, 1), (2, 2), (4, 4), (16, 8))


def status():
    raw = int(sf.get_exception_flags())
    return sum(bit for sf_bit, bit in FLAG_MAP if raw & sf_bit)


def special(fmt, rng):
    exp_bits, frac_bits = fmt
    sign = rng.getrandbits(1) << (exp_bits + frac_bits)
    top = (1 << exp_bits) - 1
    frac = rng.getrandbits(frac_bits)
    kind = rng.randrange(10)
    if kind == 0:
        return sign
    if kind == 1:
        return sign | frac or sign | 1                                  # subnormal
    if kind == 2:
        return sign | top << frac_bits                                  # infinity
    if kind == 3:
        return sign | top << frac_bits | (frac | 1)                     # NaN
    if kind == 4:
        return sign | (top - 1) << frac_bits | frac                     # near overflow
    if kind == 5:
        return sign | 1 << frac_bits | frac                             # smallest normals
    if kind == 6:
        return sign | (1 << frac_bits) - 1 - rng.randrange(4)           # largest subnormals
    bias = (1 << (exp_bits - 1)) - 1
    e = bias + rng.randrange(-6, 7)
    return sign | e << frac_bits | frac


def operand(fmt, rng):
    exp_bits, frac_bits = fmt
    if rng.random() < 0.5:
        return special(fmt, rng)
    return rng.getrandbits(exp_bits + frac_bits + 1)


def make(fmt, bits_value):
    width = (1 + sum(fmt)) // 8
    cls = sf.Float16 if fmt == HALF else sf.Float32
    return cls.from_bytes(bits_value.to_bytes(width, "big"))


def value(x):
    return int.from_bytes(x.to_bytes(), "big")


# SoftFloat propagates NaN payloads, the core returns the canonical NaN
def canonical(fmt, x, result):
    if x.is_nan():
        return 0x7E00 if fmt == HALF else 0x7FC00000
    return result


def negate(fmt, bits_value):
    return bits_value ^ (1 << sum(fmt))


def main():
    path = sys.argv[1]
    count = int(sys.argv[2]) if len(sys.argv) > 2 else 2000
    rng = random.Random(20250101)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    lines = []
    for fmt, tag in ((HALF, "h"), (SINGLE, "s")):
        prefix = "f16" if fmt == HALF else "f32"
        for rm in range(5):
            sf.set_rounding_mode(sf.RoundingMode(rm))
            for _ in range(count):
                a, b, c = (operand(fmt, rng) for _ in range(3))
                for op in ("fma", "fms", "fnma", "fnms"):
                    x, y, z = a, b, c
                    if op in ("fnma", "fnms"):
                        x = negate(fmt, x)
                    if op in ("fms", "fnms"):
                        z = negate(fmt, z)
                    sf.set_exception_flags(0)
                    r = getattr(sf, prefix + "_mul_add")(make(fmt, x), make(fmt, y), make(fmt, z))
                    lines.append(f"{op}.{tag} {rm} {a:x} {b:x} {c:x} {canonical(fmt, r, value(r)):x} {status():x}")
                for op in ("add", "sub", "mul"):
                    sf.set_exception_flags(0)
                    r = getattr(sf, f"{prefix}_{op}")(make(fmt, a), make(fmt, b))
                    lines.append(f"{op}.{tag} {rm} {a:x} {b:x} 0 {canonical(fmt, r, value(r)):x} {status():x}")
                for op, fn in (("eq", "_eq"), ("lt", "_lt"), ("le", "_le")):
                    sf.set_exception_flags(0)
                    r = getattr(sf, prefix + fn)(make(fmt, a), make(fmt, b))
                    lines.append(f"{op}.{tag} {rm} {a:x} {b:x} 0 {int(bool(r)):x} {status():x}")

                # float to integer, saturating as the core does
                width = 16 if fmt == HALF else 32
                most, least = (1 << (width - 1)) - 1, -(1 << (width - 1))
                sf.set_exception_flags(0)
                x = make(fmt, a)
                r = getattr(sf, prefix + "_to_i32")(x, sf.RoundingMode(rm), True).to_int()
                flags = status()
                if x.is_nan():
                    r, flags = most, 8
                elif flags & 8 or r > most or r < least:
                    negative = a >> sum(fmt) & 1
                    r, flags = (least if negative else most), 8
                lines.append(f"toint.{tag} {rm} {a:x} 0 0 {r & ((1 << width) - 1):x} {flags:x}")

                integer = rng.getrandbits(width)
                signed = integer - (1 << width) if integer >> (width - 1) else integer
                sf.set_exception_flags(0)
                r = getattr(sf, "i32_to_" + prefix)(sf.Int32.from_int(signed))
                lines.append(f"fromint.{tag} {rm} {integer:x} 0 0 {value(r):x} {status():x}")

                if fmt == SINGLE:
                    sf.set_exception_flags(0)
                    r = sf.f32_to_f16(make(SINGLE, a))
                    lines.append(f"narrow.s {rm} {a:x} 0 0 {canonical(HALF, r, value(r)):x} {status():x}")
                else:
                    sf.set_exception_flags(0)
                    r = sf.f16_to_f32(make(HALF, a))
                    lines.append(f"widen.h {rm} {a:x} 0 0 {canonical(SINGLE, r, value(r)):x} {status():x}")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
