#!/usr/bin/env python3
import random
import sys
from fractions import Fraction

import softfloatpy as sf

HALF = (5, 10)
SINGLE = (8, 23)
FLAG_MAP = ((1, 1), (2, 2), (4, 4), (16, 8))
INVALID = 8
VM_BYTES = 256 * 1024


# BIT-LEVEL HELPERS
def width(fmt):
    return 1 + sum(fmt)


def canonical_nan(fmt):
    return 0x7E00 if fmt == HALF else 0x7FC00000


def fields(fmt, x):
    exp_bits, frac_bits = fmt
    sign = x >> (exp_bits + frac_bits) & 1
    exponent = x >> frac_bits & ((1 << exp_bits) - 1)
    fraction = x & ((1 << frac_bits) - 1)
    return sign, exponent, fraction


def is_nan(fmt, x):
    _, e, f = fields(fmt, x)
    return e == (1 << fmt[0]) - 1 and f != 0


def is_snan(fmt, x):
    return is_nan(fmt, x) and not (x >> (fmt[1] - 1) & 1)


# Exact value with the sign of a zero kept apart, so that -0 orders below +0
# where asked. Infinities are taken far beyond any finite value.
def value(fmt, x):
    exp_bits, frac_bits = fmt
    sign, e, f = fields(fmt, x)
    bias = (1 << (exp_bits - 1)) - 1
    if e == (1 << exp_bits) - 1:
        magnitude = Fraction(2) ** 400
    elif e == 0:
        magnitude = Fraction(f, 1 << frac_bits) * Fraction(2) ** (1 - bias)
    else:
        magnitude = Fraction((1 << frac_bits) + f, 1 << frac_bits) * Fraction(2) ** (e - bias)
    return -magnitude if sign else magnitude


def order_key(fmt, x):
    v = value(fmt, x)
    return (v, -1 if v == 0 and x >> sum(fmt) & 1 else 0)


# IEEE 754-2019 minimumNumber and maximumNumber: a NaN operand gives the other
# operand, a signalling NaN raises invalid, and -0 orders below +0.
def min_max_number(fmt, a, b, maximum):
    flags = INVALID if is_snan(fmt, a) or is_snan(fmt, b) else 0
    if is_nan(fmt, a) and is_nan(fmt, b):
        return canonical_nan(fmt), flags
    if is_nan(fmt, a):
        return b, flags
    if is_nan(fmt, b):
        return a, flags
    ka, kb = order_key(fmt, a), order_key(fmt, b)
    if maximum:
        return (a if ka >= kb else b), flags
    return (a if ka <= kb else b), flags


def compare(fmt, a, b, cond):
    unordered = is_nan(fmt, a) or is_nan(fmt, b)
    signalling = is_snan(fmt, a) or is_snan(fmt, b) or (cond in (2, 3) and unordered)
    flags = INVALID if signalling else 0
    if cond == 4:
        return unordered, flags
    if unordered:
        return cond == 1, flags
    va, vb = value(fmt, a), value(fmt, b)
    return {0: va == vb, 1: va != vb, 2: va < vb, 3: va <= vb}[cond], flags


# SOFTFLOAT WRAPPERS
def status():
    raw = int(sf.get_exception_flags())
    return sum(bit for sf_bit, bit in FLAG_MAP if raw & sf_bit)


def make(fmt, x):
    cls = sf.Float16 if fmt == HALF else sf.Float32
    return cls.from_bytes(x.to_bytes(width(fmt) // 8, "big"))


def bits_of(x):
    return int.from_bytes(x.to_bytes(), "big")


def sf_result(fmt, result):
    return canonical_nan(fmt) if result.is_nan() else bits_of(result)


def sf_mode(rm):
    return sf.RoundingMode(rm if rm <= 4 else 0)


def fp_add(fmt, a, b, rm):
    sf.set_rounding_mode(sf_mode(rm))
    sf.set_exception_flags(0)
    prefix = "f16" if fmt == HALF else "f32"
    r = getattr(sf, prefix + "_add")(make(fmt, a), make(fmt, b))
    return sf_result(fmt, r), status()


def to_int(fmt, a, rm):
    bits = 16 if fmt == HALF else 32
    most, least = (1 << (bits - 1)) - 1, -(1 << (bits - 1))
    prefix = "f16" if fmt == HALF else "f32"
    sf.set_exception_flags(0)
    r = getattr(sf, prefix + "_to_i32")(make(fmt, a), sf_mode(rm), True).to_int()
    flags = status()
    if is_nan(fmt, a):
        return most & ((1 << bits) - 1), INVALID
    if flags & INVALID or r > most or r < least:
        return (least if a >> sum(fmt) & 1 else most) & ((1 << bits) - 1), INVALID
    return r & ((1 << bits) - 1), flags


def from_int(fmt, x, rm):
    bits = 16 if fmt == HALF else 32
    signed = x - (1 << bits) if x >> (bits - 1) else x
    sf.set_rounding_mode(sf_mode(rm))
    sf.set_exception_flags(0)
    prefix = "f16" if fmt == HALF else "f32"
    r = getattr(sf, "i32_to_" + prefix)(sf.Int32.from_int(signed))
    return bits_of(r), status()


def widen(x):
    sf.set_exception_flags(0)
    return sf_result(SINGLE, sf.f16_to_f32(make(HALF, x))), status()


def narrow(x, rm):
    sf.set_rounding_mode(sf_mode(rm))
    sf.set_exception_flags(0)
    return sf_result(HALF, sf.f32_to_f16(make(SINGLE, x))), status()


# OPERANDS
def special(fmt, rng):
    exp_bits, frac_bits = fmt
    sign = rng.getrandbits(1) << (exp_bits + frac_bits)
    top = (1 << exp_bits) - 1
    frac = rng.getrandbits(frac_bits)
    bias = (1 << (exp_bits - 1)) - 1
    kind = rng.randrange(12)
    if kind == 0:
        return sign
    if kind == 1:
        return sign | (frac or 1)
    if kind == 2:
        return sign | top << frac_bits
    if kind == 3:
        return sign | top << frac_bits | (frac | 1)
    if kind == 4:
        return sign | (top - 1) << frac_bits | frac
    if kind == 5:
        return sign | 1 << frac_bits | frac
    if kind == 6:
        # halfway and near-halfway values around small integers
        e = bias + rng.randrange(0, 6)
        return sign | e << frac_bits | (frac & ~((1 << (frac_bits - 6)) - 1))
    if kind == 7:
        # at the edge of the int16 or int32 range
        e = bias + (14 if fmt == HALF else 30) + rng.randrange(0, 2)
        return sign | e << frac_bits | (frac if rng.random() < 0.5 else 0)
    if kind == 8 and fmt == SINGLE:
        # around the fp16 overflow and subnormal thresholds
        e = bias + rng.choice((15, 16, -14, -15, -24, -25))
        return sign | e << frac_bits | frac
    e = bias + rng.randrange(-6, 7)
    return sign | e << frac_bits | frac


def operand(fmt, rng):
    if rng.random() < 0.6:
        return special(fmt, rng)
    return rng.getrandbits(width(fmt))


def integer(bits, rng):
    choice = rng.randrange(6)
    if choice == 0:
        return rng.choice((0, 1, (1 << bits) - 1, 1 << (bits - 1), (1 << (bits - 1)) - 1))
    if choice == 1:
        # large magnitudes that do not fit the fp16 or fp32 significand
        return rng.getrandbits(bits) | 1 << (bits - 2)
    return rng.getrandbits(bits)


# VECTORS
def pack16(lanes):
    return sum((x & 0xFFFF) << (16 * i) for i, x in enumerate(lanes))


def pack32(elements):
    return sum((x & 0xFFFFFFFF) << (32 * j) for j, x in enumerate(elements))


def lanes16(v):
    return [v >> (16 * i) & 0xFFFF for i in range(32)]


def elements32(v):
    return [v >> (32 * j) & 0xFFFFFFFF for j in range(16)]


def hexv(v):
    return f"{v:0128x}"


def random_pred(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return 0xFFFFFFFF
    if kind == 1:
        return rng.getrandbits(32)
    if kind == 2:
        return 0
    return rng.getrandbits(32) & rng.getrandbits(32)


def fp_vector(fmt, rng):
    if fmt == HALF:
        return pack16([operand(HALF, rng) for _ in range(32)])
    return pack32([operand(SINGLE, rng) for _ in range(16)])


# Writes only enabled lanes: lane i of a 16-bit op, element j (lanes 2j, 2j+1)
# of a 32-bit op.
def merge(old, new, enables, wide):
    out = old
    if wide:
        for j in range(16):
            if enables >> j & 1:
                mask = 0xFFFFFFFF << (32 * j)
                out = (out & ~mask) | (new & mask)
    else:
        for i in range(32):
            if enables >> i & 1:
                mask = 0xFFFF << (16 * i)
                out = (out & ~mask) | (new & mask)
    return out


# ALU SHUFFLES
def shuffle(op, imm, va, vb, vd):
    a, b, d = lanes16(va), lanes16(vb), lanes16(vd)
    out = []
    for i in range(32):
        if op == 0x28:
            out.append(a[b[i] % 32])
        elif op == 0x29:
            out.append(a[imm])
        elif op == 0x2A:
            out.append(a[(i + imm) % 32])
        elif op == 0x2B:
            out.append(a[i + imm] if i + imm < 32 else d[i + imm - 32])
        elif op in (0x2C, 0x2D):
            h = 16 if op == 0x2D else 0
            out.append(b[i // 2 + h] if i % 2 else a[i // 2 + h])
        else:
            odd = 1 if op == 0x2F else 0
            source = a if i < 16 else b
            out.append(source[2 * (i % 16) + odd])
    return pack16(out)


def shuffle_cases(rng, lines):
    for op in range(0x28, 0x30):
        for _ in range(120):
            va, vb, vd = (rng.getrandbits(512) for _ in range(3))
            imm = rng.randrange(32) if op in (0x29, 0x2A, 0x2B) else 0
            if op in (0x29, 0x2A, 0x2B):
                vb = 0
            pred = random_pred(rng)
            result = merge(vd, shuffle(op, imm, va, vb, vd), pred, False)
            lines.append(f"alu {op:x} 0 {imm:x} 0 {pred:x} {hexv(va)} {hexv(vb)} {hexv(vd)} {hexv(result)} 0")


# CONVERSIONS
def convert(kind, va, rm):
    lanes, elements = lanes16(va), elements32(va)
    out, flags_by_unit = [], []
    if kind in (0, 1):
        for j in range(16):
            r, f = widen(lanes[j + 16 * kind])
            out.append(r)
            flags_by_unit.append(f)
        return pack32(out), flags_by_unit, True
    if kind == 2:
        for j in range(16):
            r, f = narrow(elements[j], rm)
            out.append(r)
            flags_by_unit.append(f)
        return pack16(out + [0] * 16), flags_by_unit, False
    if kind in (3, 4):
        for i in range(32):
            r, f = to_int(HALF, lanes[i], rm) if kind == 3 else from_int(HALF, lanes[i], rm)
            out.append(r)
            flags_by_unit.append(f)
        return pack16(out), flags_by_unit, False
    for j in range(16):
        r, f = to_int(SINGLE, elements[j], rm) if kind == 5 else from_int(SINGLE, elements[j], rm)
        out.append(r)
        flags_by_unit.append(f)
    return pack32(out), flags_by_unit, True


def convert_cases(rng, lines, count):
    for kind in range(7):
        for rm in range(8):
            for _ in range(count if rm <= 4 else 3):
                if kind in (0, 1, 3):
                    va = fp_vector(HALF, rng)
                elif kind in (2, 5):
                    va = fp_vector(SINGLE, rng)
                elif kind == 4:
                    va = pack16([integer(16, rng) for _ in range(32)])
                else:
                    va = pack32([integer(32, rng) for _ in range(16)])
                vd = rng.getrandbits(512)
                pred = random_pred(rng)
                result, unit_flags, wide = convert(kind, va, rm)
                # kind 2 writes lanes 0 to 15 only
                enables = pred & 0xFFFF if kind in (0, 1, 2, 5, 6) else pred
                flags = 0
                for k, f in enumerate(unit_flags):
                    if enables >> k & 1:
                        flags |= f
                result = merge(vd, result, enables, wide)
                lines.append(f"alu 22 {kind} 0 {rm} {pred:x} {hexv(va)} 0 {hexv(vd)} {hexv(result)} {flags:x}")


# MIN, MAX, ABS, NEG AND COMPARES
def minmax_cases(rng, lines, count):
    for wide in (0, 1):
        fmt = SINGLE if wide else HALF
        units = 16 if wide else 32
        split = elements32 if wide else lanes16
        pack = pack32 if wide else pack16
        for op in (0x1C, 0x1D, 0x20, 0x21):
            for _ in range(count if op <= 0x1D else count // 4):
                va, vb, vd = fp_vector(fmt, rng), fp_vector(fmt, rng), rng.getrandbits(512)
                # equal magnitudes and opposite zeros are the cases of interest
                a, b = split(va), split(vb)
                for k in range(units):
                    if rng.random() < 0.2:
                        b[k] = a[k] ^ (rng.getrandbits(1) << sum(fmt))
                va, vb = pack(a), pack(b)
                pred = random_pred(rng)
                out, flags = [], 0
                for k in range(units):
                    if op <= 0x1D:
                        r, f = min_max_number(fmt, a[k], b[k], op == 0x1D)
                    else:
                        sign = 1 << sum(fmt)
                        r, f = (a[k] & ~sign if op == 0x20 else a[k] ^ sign), 0
                    out.append(r)
                    if pred >> k & 1:
                        flags |= f
                if op >= 0x20:
                    vb = 0
                result = merge(vd, pack(out), pred, wide)
                lines.append(f"alu {op:x} {wide} 0 0 {pred:x} {hexv(va)} {hexv(vb)} {hexv(vd)} {hexv(result)} {flags:x}")


def compare_cases(rng, lines, count):
    for op, fmt in ((0x18, HALF), (0x19, SINGLE)):
        units = 32 if fmt == HALF else 16
        split = lanes16 if fmt == HALF else elements32
        pack = pack16 if fmt == HALF else pack32
        for cond in range(5):
            for _ in range(count):
                a, b = split(fp_vector(fmt, rng)), split(fp_vector(fmt, rng))
                for k in range(units):
                    if rng.random() < 0.25:
                        b[k] = a[k] ^ (rng.getrandbits(1) << sum(fmt))
                pred = random_pred(rng)
                old = rng.getrandbits(32)
                pd, flags = old, 0
                for k in range(units):
                    if not pred >> k & 1:
                        continue
                    t, f = compare(fmt, a[k], b[k], cond)
                    pd = (pd & ~(1 << k)) | (int(t) << k)
                    flags |= f
                lines.append(f"cmp {op:x} {cond} 0 {pred:x} {hexv(pack(a))} {hexv(pack(b))} {old:x} {pd:x} {flags:x}")


# SEGMENTED REDUCTIONS
# Empty partial values and disabled lanes are None, and a None operand takes no
# part. A value travels with the flags of the combinations that formed it.
def segment(op, seg_type, rm, pred, ends, va, carry):
    wide = seg_type in (1, 3)
    fp = seg_type >= 2
    fmt = SINGLE if wide else HALF
    units = 16 if wide else 32
    bits = 32 if wide else 16

    def combine(lo, hi):
        if lo is None:
            return hi
        if hi is None:
            return lo
        (x, fx), (y, fy) = lo, hi
        if fp:
            if op == 0x30:
                r, f = fp_add(fmt, x, y, rm)
            else:
                r, f = min_max_number(fmt, x, y, op == 0x32)
            return r, fx | fy | f
        mask = (1 << bits) - 1
        if op == 0x30:
            return (x + y) & mask, 0
        signed = lambda v: v - (1 << bits) if v >> (bits - 1) else v
        pick = min if op == 0x31 else max
        return pick(signed(x), signed(y)) & mask, 0

    units_in = elements32(va) if wide else lanes16(va)
    closed = {}

    # (has end, head, tail) of lanes lo..lo+size-1
    def node(lo, size):
        if size == 1:
            leaf = (units_in[lo], 0) if pred >> lo & 1 else None
            return (True, leaf, None) if ends >> lo & 1 else (False, None, leaf)
        half = size // 2
        lo_end, lo_head, lo_tail = node(lo, half)
        hi_end, hi_head, hi_tail = node(lo + half, half)
        x = combine(lo_tail, hi_head if hi_end else hi_tail)
        if lo_end and hi_end:
            first = next(k for k in range(lo + half, lo + size) if ends >> k & 1)
            closed[first] = x
        head = lo_head if lo_end else (x if hi_end else None)
        tail = hi_tail if hi_end else x
        return lo_end or hi_end, head, tail

    has_end, head, tail = node(0, units)
    first_value, second_value = carry
    flags = 0
    if has_end:
        first = next(k for k in range(units) if ends >> k & 1)
        closed[first] = combine(combine(first_value, head), second_value)
        carry_out = (tail, None)
        flags |= tail[1] if tail else 0
    else:
        joined = combine(first_value, tail)
        carry_out = (second_value, joined)
        flags |= joined[1] if joined else 0
    # the flags of carry values were raised by the op that made them
    carry_out = tuple(None if c is None else (c[0], 0) for c in carry_out)

    written = 0
    out = [0] * units
    for k in range(units):
        if ends >> k & 1 and pred >> k & 1:
            written |= 1 << k
            out[k], f = closed[k]
            flags |= f
    result = pack32(out) if wide else pack16(out)
    return result, written, carry_out, flags


def seg_cases(rng, lines, count):
    for op in (0x30, 0x31, 0x32):
        for seg_type in range(4):
            for _ in range(count):
                rm = rng.randrange(5)
                vectors = 1 + rng.randrange(6)
                carry, flags, parts = (None, None), 0, []
                wide = seg_type in (1, 3)
                units = 16 if wide else 32
                for _ in range(vectors):
                    if seg_type >= 2:
                        fmt = SINGLE if wide else HALF
                        if rng.random() < 0.5:
                            # ordinary magnitudes, where the scan order decides the rounding
                            va = (pack32 if wide else pack16)(
                                [special(fmt, rng) if rng.random() < 0.1 else
                                 (rng.getrandbits(1) << sum(fmt)) |
                                 ((1 << (fmt[0] - 1)) - 1 + rng.randrange(-3, 4)) << fmt[1] |
                                 rng.getrandbits(fmt[1]) for _ in range(units)])
                        else:
                            va = fp_vector(fmt, rng)
                    else:
                        va = rng.getrandbits(512)
                    ends = rng.getrandbits(units) & rng.getrandbits(units)
                    if rng.random() < 0.35:
                        ends = 0
                    if rng.random() < 0.2:
                        ends |= 1 << (units - 1)
                    pred = random_pred(rng) if rng.random() < 0.4 else 0xFFFFFFFF
                    pred &= (1 << units) - 1 if wide else 0xFFFFFFFF
                    vd = rng.getrandbits(512)
                    result, written, carry, f = segment(op, seg_type, rm, pred, ends, va, carry)
                    flags |= f
                    parts.append(f"{pred:x} {ends:x} {hexv(va)} {hexv(vd)} {hexv(merge(vd, result, written, wide))}")
                lines.append(f"seg {op:x} {seg_type} {rm} {vectors} " + " ".join(parts) + f" {flags:x}")


# ACCUMULATORS
def wrap40(x):
    x &= (1 << 40) - 1
    return x - (1 << 40) if x >> 39 else x


def signed16(x):
    x &= 0xFFFF
    return x - 0x10000 if x >> 15 else x


def readout(acc, shift, bits):
    v = acc + ((1 << (shift - 1)) if shift else 0)
    v >>= shift
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, v))


def acc_text(lanes):
    return "".join(f"{x & ((1 << 40) - 1):010x}" for x in reversed(lanes))


def int16_vector(rng):
    extremes = (-32768, 32767, -1, 0, 1, -32767)
    return pack16([rng.choice(extremes) if rng.random() < 0.3 else rng.getrandbits(16) for _ in range(32)])


def acc_cases(rng, lines, count, length):
    for _ in range(count):
        accs = [[0] * 32, [0] * 32]
        steps = []
        for _ in range(length):
            op = rng.choice((0x18, 0x19, 0x19, 0x1A, 0x1B, 0x1B, 0x1B, 0x1C, 0x1D, 0x1E, 0x1F))
            number = rng.randrange(2)
            half = rng.randrange(2)
            shift = rng.randrange(32) if rng.random() < 0.7 else rng.choice((0, 1, 15, 16, 31))
            pred = random_pred(rng) if rng.random() < 0.5 else 0xFFFFFFFF
            va, vb = int16_vector(rng), int16_vector(rng)
            coef = rng.choice((0x8000, 0x7FFF, 0xFFFF)) if rng.random() < 0.3 else rng.getrandbits(32)
            a, b = [signed16(x) for x in lanes16(va)], [signed16(x) for x in lanes16(vb)]
            c = signed16(coef)
            acc = accs[number]
            result = "-"
            if op <= 0x1C or op == 0x1F:
                for i in range(32):
                    if not pred >> i & 1:
                        continue
                    if op == 0x18:
                        acc[i] = wrap40(a[i] * b[i])
                    elif op == 0x19:
                        acc[i] = wrap40(acc[i] + a[i] * b[i])
                    elif op == 0x1A:
                        acc[i] = wrap40(acc[i] - a[i] * b[i])
                    elif op == 0x1B:
                        acc[i] = wrap40(acc[i] + (a[i] + b[i]) * c)
                    elif op == 0x1C:
                        acc[i] = wrap40(a[i] * c)
                    else:
                        acc[i] = 0
            else:
                vd = rng.getrandbits(512)
                if op == 0x1D:
                    new = pack16([readout(acc[i], shift, 16) for i in range(32)])
                    result = hexv(merge(vd, new, pred, False))
                else:
                    new = pack32([readout(acc[j + 16 * half], shift, 32) for j in range(16)])
                    result = hexv(merge(vd, new, pred & 0xFFFF, True))
                steps.append(f"{op:x} {number | half << 1} {shift:x} {pred:x} {hexv(vd)} 0 {coef:x} {result} {acc_text(acc)}")
                continue
            steps.append(f"{op:x} {number | half << 1} {shift:x} {pred:x} {hexv(va)} {hexv(vb)} {coef:x} {result} {acc_text(acc)}")
        lines.append(f"acc {len(steps):x} " + " ".join(steps))


# STREAMS
class Stream:
    def __init__(self):
        self.fields = [0] * 11
        self.restart()

    def restart(self):
        self.index = [0, 0, 0]
        length = self.fields[8] & 0xFFFF
        step = self.fields[9]
        while length and step >= length:
            step -= length
        self.step = step
        self.pointer = self.fields[10]

    def write(self, field, value):
        self.fields[field] = value
        self.restart()

    def address(self):
        if self.fields[0] & 1:
            return (self.fields[1] + 2 * self.pointer) % VM_BYTES
        total = self.fields[1]
        for k in range(3):
            stride = self.fields[3 + 2 * k]
            stride = stride - (1 << 32) if stride >> 31 else stride
            total += self.index[k] * stride
        return total % VM_BYTES

    def advance(self):
        if self.fields[0] & 1:
            self.pointer += self.step
            if self.pointer >= self.fields[8]:
                self.pointer -= self.fields[8]
            return
        for k in range(3):
            count = self.fields[2 + 2 * k] or 1
            self.index[k] += 1
            if self.index[k] < count:
                return
            self.index[k] = 0

    def lanes(self):
        length = self.fields[8]
        return [(self.pointer + i * self.fields[9]) % length for i in range(32)]


# Vector memory is filled with the element index of each 16-bit word.
def memory_word(address):
    return (address % VM_BYTES) // 2 & 0xFFFF


def stream_cases(rng, lines, count):
    for case in range(count):
        number = rng.randrange(4)
        s = Stream()
        events = []

        def cfg(field, value):
            s.write(field, value)
            events.append(f"cfg:{field:x}:{value:x}")

        circular = case % 2 == 1
        if circular:
            length = rng.choice((1, 2, 7, 8, 10, 16, 33, 100, 1000, 65535)) if rng.random() < 0.5 else 1 + rng.randrange(300)
            kind = rng.randrange(4)
            if kind == 0:
                step = rng.randrange(length)                       # below B
            elif kind == 1:
                step = length * rng.randrange(1, 4) + rng.randrange(length)   # above B
            elif kind == 2:
                divisors = [d for d in range(1, length + 1) if length % d == 0]
                step = rng.choice(divisors)                        # divides B
            else:
                step = length * rng.randrange(0, 3)                # a multiple of B
            cfg(0, 1)
            cfg(1, rng.randrange(0, VM_BYTES, 2))
            cfg(8, length)
            cfg(9, step)
            cfg(10, rng.randrange(length))
        else:
            dims = rng.randrange(1, 4)
            cfg(0, 0)
            cfg(1, rng.randrange(0, VM_BYTES, 2))
            for k in range(3):
                if k < dims:
                    cfg(2 + 2 * k, rng.choice((0, 1, 2, 3, 5)))
                    stride = rng.choice((64, -64, 2, 128 * rng.randrange(-40, 40), rng.randrange(-0x1000, 0x1000)))
                    cfg(3 + 2 * k, stride & 0xFFFFFFFF)
        for _ in range(24):
            roll = rng.random()
            if roll < 0.05:
                # any field write restarts the stream from the pointer field
                field = 1 if rng.random() < 0.5 else 10
                if field == 10 and circular:
                    cfg(10, rng.randrange(s.fields[8]))
                elif field == 1:
                    cfg(1, rng.randrange(0, VM_BYTES, 2))
                continue
            if circular and roll < 0.45:
                lanes = [memory_word(s.fields[1] + 2 * e) for e in s.lanes()]
                events.append(f"ldc:{pack16(lanes):x}:{s.address():x}")
                s.advance()
                events.append(f"ptr:{s.pointer:x}")
            elif roll < 0.8:
                address = s.address()
                lanes = [memory_word(address + 2 * i) for i in range(32)]
                events.append(f"ld:{pack16(lanes):x}:{address:x}")
                s.advance()
                if circular:
                    events.append(f"ptr:{s.pointer:x}")
            else:
                events.append(f"st:{s.address() & ~1:x}")
                s.advance()
        lines.append(f"stream {number} " + " ".join(events))


def main():
    path = sys.argv[1]
    scale = int(sys.argv[2]) if len(sys.argv) > 2 else 40
    rng = random.Random(20250317)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    lines = []
    shuffle_cases(rng, lines)
    convert_cases(rng, lines, scale)
    minmax_cases(rng, lines, 4 * scale)
    compare_cases(rng, lines, scale)
    seg_cases(rng, lines, scale)
    acc_cases(rng, lines, scale // 2, 40)
    stream_cases(rng, lines, 2 * scale)
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
