#!/usr/bin/env python3
"""Writes the pds_vfma testbench vectors, one stimulus and one expected record a cycle."""

import argparse
import os
import random
from fractions import Fraction

import softfloatpy as sf

LANES16 = 32
LANES32 = 16
LATENCY_GAP = 6        # an accumulator read must issue this many cycles after a write
VPORT_NONE = 7

# FMA opcodes
F_FMA_H, F_FMS_H, F_FNMA_H, F_FNMS_H, F_MUL_H, F_ADD_H, F_SUB_H = range(0x01, 0x08)
F_FMA_S, F_FMS_S, F_FNMA_S, F_FNMS_S, F_MUL_S, F_ADD_S, F_SUB_S = range(0x09, 0x10)
F_WIDEN = 0x10
F_IMUL, F_IMAC, F_IMSU, F_FIR, F_FIRSEED, F_ACCRD16, F_ACCRD32, F_ACCCLR = range(0x18, 0x20)

FP16_OPS = [F_FMA_H, F_FMS_H, F_FNMA_H, F_FNMS_H, F_MUL_H, F_ADD_H, F_SUB_H]
FP32_OPS = [F_FMA_S, F_FMS_S, F_FNMA_S, F_FNMS_S, F_MUL_S, F_ADD_S, F_SUB_S]
OP_NAMES = {F_FMA_H: "fma.h", F_FMS_H: "fms.h", F_FNMA_H: "fnma.h", F_FNMS_H: "fnms.h",
            F_MUL_H: "fmul.h", F_ADD_H: "fadd.h", F_SUB_H: "fsub.h",
            F_FMA_S: "fma.s", F_FMS_S: "fms.s", F_FNMA_S: "fnma.s", F_FNMS_S: "fnms.s",
            F_MUL_S: "fmul.s", F_ADD_S: "fadd.s", F_SUB_S: "fsub.s", F_WIDEN: "fwiden"}

ROUNDING_MODES = range(5)   # RNE, RTZ, RDN, RUP, RMM, numbered as in softfloat

# RECORD LAYOUT, most significant field first, widths in bits
STIM_FIELDS = [("kind", 4), ("op", 8), ("pred", 4), ("vd", 8), ("vb", 8), ("sub", 4),
               ("rmode", 4), ("port_a", 4), ("port_b", 4), ("port_c", 4), ("tag", 8),
               ("mask", 32), ("coef", 32), ("va", 512), ("vbdata", 512), ("vcdata", 512)]
EXPECT_FIELDS = [("wr_en", 4), ("lane_en", 32), ("data", 512), ("ff_en", 4), ("flags", 4),
                 ("acc_we", 4), ("acc_idx", 4), ("acc_lane_en", 32), ("acc_data", 1280)]
KIND_BUBBLE, KIND_OP, KIND_CTX_RD, KIND_CTX_WR, KIND_CTX_CLEAR, KIND_END = 0, 1, 2, 3, 4, 0xF

# CONTEXT ROWS
# Lane l of accumulator a is entry 32a + l, and row 32 + entry // 25 holds it
# at bit 40 * (entry % 25).
CTX_ROW_ACC = 32
CTX_ROWS_ACC = 3
ROW_ENTRIES = 1024 // 40


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    digits = sum(width for _, width in fields) // 4
    return format(word, "0%dx" % digits)


# FLOATING-POINT FORMATS
class Fmt:
    def __init__(self, exp_w, frac_w):
        self.exp_w = exp_w
        self.frac_w = frac_w
        self.width = 1 + exp_w + frac_w
        self.bias = (1 << (exp_w - 1)) - 1
        self.exp_max = (1 << exp_w) - 1
        self.qnan = (self.exp_max << frac_w) | (1 << (frac_w - 1))
        self.cls = sf.Float16 if self.width == 16 else sf.Float32

    def make(self, sign, exp, frac):
        return (sign << (self.width - 1)) | (exp << self.frac_w) | frac

    def to_sf(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.width // 8, "big"))

    def from_sf(self, value):
        return int.from_bytes(value.to_bytes(), "big")

    def is_nan(self, bits):
        return ((bits >> self.frac_w) & self.exp_max) == self.exp_max and bits & ((1 << self.frac_w) - 1)

    def value(self, bits):
        sign = -1 if bits >> (self.width - 1) else 1
        exp = (bits >> self.frac_w) & self.exp_max
        frac = bits & ((1 << self.frac_w) - 1)
        if exp == 0:
            return sign * Fraction(frac, 1 << self.frac_w) * Fraction(2) ** (1 - self.bias)
        return sign * Fraction((1 << self.frac_w) | frac, 1 << self.frac_w) * Fraction(2) ** (exp - self.bias)

    def nearest_below(self, value):
        """Largest positive finite encoding not above value (value > 0)."""
        lo, hi = 0, self.make(0, self.exp_max, 0) - 1
        while lo < hi:
            mid = (lo + hi + 1) // 2
            if self.value(mid) <= value:
                lo = mid
            else:
                hi = mid - 1
        return lo


FP16 = Fmt(5, 10)
FP32 = Fmt(8, 23)


def specials(fmt):
    m = fmt.frac_w
    top = fmt.exp_max
    values = [
        fmt.make(0, 0, 0),                          # zero
        fmt.make(0, 0, 1),                          # smallest subnormal
        fmt.make(0, 0, (1 << m) - 1),               # largest subnormal
        fmt.make(0, 0, 1 << (m - 1)),
        fmt.make(0, 1, 0),                          # smallest normal
        fmt.make(0, 1, 1),
        fmt.make(0, fmt.bias, 0),                   # one
        fmt.make(0, fmt.bias, 1),
        fmt.make(0, fmt.bias - 1, (1 << m) - 1),    # one minus an ulp
        fmt.make(0, fmt.bias, 1 << (m - 1)),        # 1.5
        fmt.make(0, fmt.bias + 1, 0),               # two
        fmt.make(0, top - 1, (1 << m) - 1),         # largest finite
        fmt.make(0, top - 1, 0),
        fmt.make(0, top, 0),                        # infinity
        fmt.make(0, top, 1 << (m - 1)),             # quiet NaN
        fmt.make(0, top, (1 << (m - 1)) | 5),       # quiet NaN with payload
        fmt.make(0, top, 1),                        # signalling NaNs
        fmt.make(0, top, 1 << (m - 2)),
    ]
    return values + [v | (1 << (fmt.width - 1)) for v in values]


def random_operand(fmt, rng):
    pick = rng.random()
    sign = rng.getrandbits(1)
    frac = rng.getrandbits(fmt.frac_w)
    if pick < 0.55:
        exp = rng.randint(1, fmt.exp_max - 1)
    elif pick < 0.75:
        exp = rng.randint(max(1, fmt.bias - 6), fmt.bias + 6)
    elif pick < 0.85:
        exp = 0
    elif pick < 0.95:
        exp = rng.choice([1, 2, fmt.exp_max - 1, fmt.exp_max - 2])
    else:
        return rng.choice(specials(fmt))
    return fmt.make(sign, exp, frac)


def tiny_product_pair(fmt, rng):
    """Operands whose exact product lies within an ulp below the smallest normal."""
    emin_value = Fraction(2) ** (1 - fmt.bias)
    ulp = emin_value / (1 << (fmt.frac_w + 1))
    while True:
        target = emin_value - ulp * Fraction(rng.randint(1, 1 << 12), 1 << 12)
        a = fmt.make(0, fmt.bias, rng.getrandbits(fmt.frac_w))
        b = fmt.nearest_below(target / fmt.value(a))
        for cand in (b, b + 1):
            product = fmt.value(a) * fmt.value(cand)
            if emin_value - ulp <= product < emin_value:
                sign = rng.getrandbits(2)
                return a | ((sign & 1) << (fmt.width - 1)), cand | ((sign >> 1) << (fmt.width - 1))


def directed_triples(fmt, rng):
    spec = specials(fmt)
    triples = []

    # classes against each other
    for a in spec:
        for b in spec[::3]:
            triples.append((a, b, rng.choice(spec)))

    # zero sums and signs of zero
    one = fmt.make(0, fmt.bias, 0)
    neg = 1 << (fmt.width - 1)
    for x in (fmt.make(0, fmt.bias + 3, 0x15), fmt.make(0, 0, 7), fmt.make(0, 1, 3)):
        triples += [(x, one, x ^ neg), (x ^ neg, one, x), (x, one, x), (x ^ neg, one, x ^ neg)]
    for za in (0, neg):
        for zc in (0, neg):
            triples.append((za, one, zc))
            triples.append((one, za, zc))

    # tininess before and after rounding
    for _ in range(24):
        a, b = tiny_product_pair(fmt, rng)
        triples.append((a, b, 0 if rng.random() < 0.5 else neg))

    # overflow at and around the largest finite value
    big = fmt.make(0, fmt.exp_max - 1, (1 << fmt.frac_w) - 1)
    two = fmt.make(0, fmt.bias + 1, 0)
    half_ulp_up = fmt.make(0, fmt.bias, 1)
    for sign in (0, neg):
        triples += [(big ^ sign, two, 0), (big ^ sign, half_ulp_up, 0), (big ^ sign, one, big ^ sign),
                    (big ^ sign, one, fmt.make(0, fmt.exp_max - 1 - fmt.frac_w, 0) ^ sign)]

    # cancellation: c is the rounded product, leaving the rounding error
    for _ in range(24):
        a = random_operand(fmt, rng) & ~(fmt.exp_max << fmt.frac_w) | (rng.randint(fmt.bias - 4, fmt.bias + 4) << fmt.frac_w)
        b = random_operand(fmt, rng) & ~(fmt.exp_max << fmt.frac_w) | (rng.randint(fmt.bias - 4, fmt.bias + 4) << fmt.frac_w)
        sf.set_rounding_mode(sf.RoundingMode(rng.randrange(5)))
        product = fmt.from_sf(fmt.to_sf(a) * fmt.to_sf(b))
        triples.append((a, b, product ^ neg))

    # addend far above and far below the product
    for _ in range(16):
        small = fmt.make(rng.getrandbits(1), rng.randint(1, 4), rng.getrandbits(fmt.frac_w))
        large = fmt.make(rng.getrandbits(1), rng.randint(fmt.exp_max - 5, fmt.exp_max - 1), rng.getrandbits(fmt.frac_w))
        triples.append((small, small, large))
        triples.append((large, one, small))
        triples.append((small, rng.choice(spec[:6]), fmt.make(0, 0, rng.getrandbits(fmt.frac_w))))
    return triples


def fp_reference(op, fmt, a, b, c, rmode):
    sf.set_rounding_mode(sf.RoundingMode(rmode))
    sf.set_exception_flags(0)
    if op == F_WIDEN:
        result = FP32.from_sf(FP16.to_sf(a).to_f32())
        out_fmt = FP32
    else:
        x, y, z = fmt.to_sf(a), fmt.to_sf(b), fmt.to_sf(c)
        base = op if op < F_FMA_S else op - 8
        mul_add = sf.f16_mul_add if fmt is FP16 else sf.f32_mul_add
        if base == F_FMA_H:
            r = mul_add(x, y, z)
        elif base == F_FMS_H:
            r = mul_add(x, y, -z)
        elif base == F_FNMA_H:
            r = mul_add(-x, y, z)
        elif base == F_FNMS_H:
            r = mul_add(-x, y, -z)
        elif base == F_MUL_H:
            r = fmt.cls.mul(x, y)
        elif base == F_ADD_H:
            r = fmt.cls.add(x, y)
        else:
            r = fmt.cls.sub(x, y)
        result = fmt.from_sf(r)
        out_fmt = fmt
    raised = sf.get_exception_flags()
    if out_fmt.is_nan(result):
        result = out_fmt.qnan
    flags = (((raised & 16) != 0) << 3) | (((raised & 4) != 0) << 2) \
        | (((raised & 2) != 0) << 1) | ((raised & 1) != 0)
    return result, flags


# INT16 MODEL
def sext(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap40(value):
    return sext(value, 40)


def saturate(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift else value


def lanes(vector, width, count):
    return [(vector >> (width * i)) & ((1 << width) - 1) for i in range(count)]


def join(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * i)
    return word


class Generator:
    def __init__(self, rng):
        self.rng = rng
        self.stim = []
        self.expect = []
        self.acc = [[0] * LANES16 for _ in range(2)]
        self.plant = None
        self.last_acc_write = [-100, -100]
        self.summary = {}

    def ports(self, used):
        chosen = self.rng.sample(range(5), used)
        return chosen + [VPORT_NONE] * (3 - used)

    def pred_mask(self, dense):
        if dense or self.rng.random() < 0.25:
            return 0, (1 << LANES16) - 1
        pred = self.rng.randint(1, 7)
        return pred, self.rng.getrandbits(LANES16)

    def emit(self, stim, expect):
        stim["kind"] = KIND_OP
        stim["tag"] = len(self.stim) & 0xFF
        self.stim.append(stim)
        self.expect.append(expect)

    def bubble(self):
        self.stim.append({"kind": KIND_BUBBLE})
        self.expect.append({})

    def count(self, name):
        self.summary[name] = self.summary.get(name, 0) + 1

    # FLOATING POINT
    def fp_op(self, op, rmode, operands, pred, mask):
        fmt = FP16 if op in FP16_OPS else FP32
        count = LANES16 if fmt is FP16 else LANES32
        width = fmt.width
        fused = (op & 7) in (1, 2, 3, 4)
        two_operand = (op & 7) in (5, 6, 7)
        va = vb = vc = 0
        results = []
        per_lane = []
        flags = 0
        for lane, (a, b, c) in enumerate(operands):
            if op == F_WIDEN:
                b = c = 0
            elif two_operand:
                c = 0
            va |= a << (width * lane if op != F_WIDEN else 16 * lane)
            vb |= b << (width * lane)
            vc |= c << (width * lane)
            result, lane_flags = fp_reference(op, fmt, a, b, c, rmode)
            results.append(result)
            per_lane.append(lane_flags)
            if mask >> lane & 1:
                flags |= lane_flags
        sub = 0
        if op == F_WIDEN:
            sub = self.rng.getrandbits(1)
            va = va << 256 if sub else va
            va |= self.rng.getrandbits(256) << (0 if sub else 256)
            count = LANES32
        used = 3 if fused else 2 if two_operand else 1
        wide = op == F_WIDEN or fmt is FP32
        data = join(results, 32 if wide else 16)

        def lanes_of(lane_mask):
            if wide:
                return join([0b11 if lane_mask >> j & 1 else 0 for j in range(LANES32)], 2)
            return lane_mask

        def issue(pred, lane_mask, lane_flags):
            port_a, port_b, port_c = self.ports(used)
            self.emit({"op": op, "pred": pred, "vd": self.rng.randrange(32), "vb": self.rng.randrange(32),
                       "sub": sub, "rmode": rmode, "port_a": port_a, "port_b": port_b, "port_c": port_c,
                       "mask": lane_mask, "coef": self.rng.getrandbits(32), "va": va, "vbdata": vb, "vcdata": vc},
                      {"wr_en": 1, "lane_en": lanes_of(lane_mask), "data": data, "ff_en": 1, "flags": lane_flags})

        issue(pred, mask, flags)
        self.count(OP_NAMES[op])

        # The unit reports one flag set an op, the OR over its enabled lanes.
        # Each enabled lane of a wider op is issued again alone, so a wrong
        # flag in one lane cannot hide behind another lane's.
        enabled = [lane for lane in range(count) if mask >> lane & 1]
        if len(enabled) > 1:
            for lane in enabled:
                lane_flags = flags if self.plant == "ored-flags" else per_lane[lane]
                issue(self.rng.randint(1, 7), 1 << lane, lane_flags)
                self.count("lane flags")

    def fp_tests(self, random_ops):
        jobs = []
        for op in FP16_OPS + FP32_OPS + [F_WIDEN]:
            fmt = FP16 if op in FP16_OPS or op == F_WIDEN else FP32
            count = LANES16 if op in FP16_OPS else LANES32
            triples = directed_triples(fmt, self.rng)
            for rmode in ROUNDING_MODES:
                # dense: every lane enabled and checked
                for start in range(0, len(triples), count):
                    chunk = triples[start:start + count]
                    chunk += [(random_operand(fmt, self.rng), random_operand(fmt, self.rng),
                               random_operand(fmt, self.rng)) for _ in range(count - len(chunk))]
                    jobs.append((op, rmode, chunk, True))
                for _ in range(random_ops):
                    chunk = [(random_operand(fmt, self.rng), random_operand(fmt, self.rng),
                              random_operand(fmt, self.rng)) for _ in range(count)]
                    jobs.append((op, rmode, chunk, False))
            # one enabled lane, so the flags belong to a single case
            for index, triple in enumerate(triples):
                chunk = [(random_operand(fmt, self.rng), random_operand(fmt, self.rng),
                          random_operand(fmt, self.rng)) for _ in range(count)]
                lane = self.rng.randrange(count)
                chunk[lane] = triple
                jobs.append((op, index % 5, chunk, lane))
        self.rng.shuffle(jobs)
        for op, rmode, chunk, mode in jobs:
            if mode is True:
                pred, mask = 0, (1 << LANES16) - 1
            elif mode is False:
                pred, mask = self.pred_mask(False)
            else:
                pred, mask = self.rng.randint(1, 7), 1 << mode
            self.fp_op(op, rmode, chunk, pred, mask)
            if self.rng.random() < 0.05:
                self.bubble()

    # INT16
    def acc_op(self, op, acc_idx, pred, mask, a, b, coef):
        cycle = len(self.stim)
        coef16 = sext(coef, 16)
        acc = self.acc[acc_idx]
        for lane in range(LANES16):
            if not mask >> lane & 1:
                continue
            x, y = sext(a[lane], 16), sext(b[lane], 16)
            if op == F_IMUL:
                acc[lane] = wrap40(x * y)
            elif op == F_IMAC:
                acc[lane] = wrap40(acc[lane] + x * y)
            elif op == F_IMSU:
                acc[lane] = wrap40(acc[lane] - x * y)
            elif op == F_FIR:
                acc[lane] = wrap40(acc[lane] + (x + y) * coef16)
            elif op == F_FIRSEED:
                acc[lane] = wrap40(x * coef16)
            else:
                acc[lane] = 0
        used = {F_IMUL: 2, F_IMAC: 2, F_IMSU: 2, F_FIR: 2, F_FIRSEED: 1, F_ACCCLR: 0}[op]
        port_a, port_b, port_c = self.ports(used)
        self.emit({"op": op, "pred": pred, "vd": self.rng.randrange(32), "vb": self.rng.randrange(32),
                   "sub": (self.rng.getrandbits(2) << 1) | acc_idx, "rmode": self.rng.randrange(5),
                   "port_a": port_a, "port_b": port_b, "port_c": port_c, "mask": mask, "coef": coef,
                   "va": join(a, 16), "vbdata": join(b, 16), "vcdata": self.rng.getrandbits(512)},
                  {"acc_we": 1, "acc_idx": acc_idx, "acc_lane_en": mask,
                   "acc_data": join([v & ((1 << 40) - 1) for v in acc], 40)})
        self.last_acc_write[acc_idx] = cycle
        self.count({F_IMUL: "imul", F_IMAC: "imac", F_IMSU: "imsu", F_FIR: "fir",
                    F_FIRSEED: "firseed", F_ACCCLR: "accclr"}[op])

    def acc_read(self, op, acc_idx, half, shift, pred, mask):
        while len(self.stim) - self.last_acc_write[acc_idx] < LATENCY_GAP:
            self.bubble()
        acc = self.acc[acc_idx]
        if op == F_ACCRD16:
            data = join([saturate(round_shift(v, shift), 16) for v in acc], 16)
            lane_en = mask
        else:
            data = join([saturate(round_shift(acc[j + 16 * half], shift), 32) for j in range(LANES32)], 32)
            lane_en = join([0b11 if mask >> j & 1 else 0 for j in range(LANES32)], 2)
        self.emit({"op": op, "pred": pred, "vd": self.rng.randrange(32), "vb": shift,
                   "sub": (half << 1) | acc_idx | (self.rng.getrandbits(1) << 2),
                   "rmode": self.rng.randrange(5), "port_a": VPORT_NONE, "port_b": VPORT_NONE,
                   "port_c": VPORT_NONE, "mask": mask, "coef": self.rng.getrandbits(32),
                   "va": self.rng.getrandbits(512), "vbdata": self.rng.getrandbits(512),
                   "vcdata": self.rng.getrandbits(512)},
                  {"wr_en": 1, "lane_en": lane_en, "data": data})
        self.count("accrd16" if op == F_ACCRD16 else "accrd32")

    def int_lanes(self, kind):
        if kind == "random":
            return [self.rng.getrandbits(16) for _ in range(LANES16)]
        if kind == "extreme":
            return [self.rng.choice([0x8000, 0x7FFF, 0xFFFF, 0x0001, 0x0000]) for _ in range(LANES16)]
        return [0x8000] * LANES16

    def reset_tests(self):
        full = (1 << LANES16) - 1

        # Shift 0 only, because a rounding shift of a reset value of all ones
        # would read as zero too.
        for acc_idx in (0, 1):
            self.acc_read(F_ACCRD16, acc_idx, 0, 0, 0, full)
            for half in (0, 1):
                self.acc_read(F_ACCRD32, acc_idx, half, 0, 0, full)

        # partial imac into the reset value
        for acc_idx in (0, 1):
            mask = 0
            while mask in (0, full):
                mask = self.rng.getrandbits(LANES16)
            self.acc_op(F_IMAC, acc_idx, self.rng.randint(1, 7), mask, self.int_lanes("random"),
                        self.int_lanes("random"), 0)
        for acc_idx in (0, 1):
            for half in (0, 1):
                self.acc_read(F_ACCRD32, acc_idx, half, 0, 0, full)

    def int_tests(self, random_ops):
        full = (1 << LANES16) - 1
        for acc_idx in (0, 1):
            self.acc_op(F_IMUL, acc_idx, 0, full, self.int_lanes("random"), self.int_lanes("random"), 0)

        # back-to-back accumulation into one accumulator
        for _ in range(12):
            self.acc_op(F_IMAC, 0, 0, full, self.int_lanes("random"), self.int_lanes("random"), 0)
        for shift in range(32):
            self.acc_read(F_ACCRD16 if shift % 2 else F_ACCRD32, 0, shift % 4 >> 1, shift, 0, full)

        # saturation and the 40-bit wrap: (-65536) * (-32768) added 600 times
        self.acc_op(F_ACCCLR, 1, 0, full, [0] * LANES16, [0] * LANES16, 0)
        for step in range(600):
            self.acc_op(F_FIR, 1, 0, full, self.int_lanes("min"), self.int_lanes("min"), 0x8000)
            if step % 50 == 49:
                for shift in (0, 1, 8, 16, 31):
                    self.acc_read(F_ACCRD32, 1, step % 2, shift, 0, full)
                    self.acc_read(F_ACCRD16, 1, 0, shift, 0, full)

        # random mix on both accumulators with partial masks
        ops = [F_IMUL, F_IMAC, F_IMSU, F_FIR, F_FIRSEED, F_ACCCLR]
        weights = [2, 6, 4, 5, 2, 1]
        for _ in range(random_ops):
            if self.rng.random() < 0.12:
                acc_idx = self.rng.getrandbits(1)
                pred, mask = self.pred_mask(False)
                self.acc_read(self.rng.choice([F_ACCRD16, F_ACCRD32]), acc_idx, self.rng.getrandbits(1),
                              self.rng.randrange(32), pred, mask)
                continue
            op = self.rng.choices(ops, weights)[0]
            kind = self.rng.choice(["random", "random", "extreme"])
            pred, mask = self.pred_mask(False)
            self.acc_op(op, self.rng.getrandbits(1), pred, mask, self.int_lanes(kind),
                        self.int_lanes(kind), self.rng.getrandbits(32))
            if self.rng.random() < 0.05:
                self.bubble()
        for acc_idx in (0, 1):
            for shift in (0, 3, 15):
                self.acc_read(F_ACCRD16, acc_idx, 0, shift, 0, full)
                self.acc_read(F_ACCRD32, acc_idx, 0, shift, 0, full)
                self.acc_read(F_ACCRD32, acc_idx, 1, shift, 0, full)

    # CONTEXT PORT
    def ctx_rows(self, acc):
        rows = [0] * CTX_ROWS_ACC
        for a in (0, 1):
            for lane in range(LANES16):
                entry = LANES16 * a + lane
                rows[entry // ROW_ENTRIES] |= (acc[a][lane] & ((1 << 40) - 1)) << (40 * (entry % ROW_ENTRIES))
        return rows

    def ctx_drain(self):
        while len(self.stim) - max(self.last_acc_write) < LATENCY_GAP:
            self.bubble()

    def ctx_save(self):
        self.ctx_drain()
        rows = self.ctx_rows(self.acc)
        for k in range(CTX_ROWS_ACC):
            self.stim.append({"kind": KIND_CTX_RD, "vd": CTX_ROW_ACC + k})
            self.expect.append({"acc_data": rows[k]})
            self.count("ctx_rd")
        return rows

    def ctx_restore(self, rows):
        self.ctx_drain()
        for k in range(CTX_ROWS_ACC):
            self.stim.append({"kind": KIND_CTX_WR, "vd": CTX_ROW_ACC + k,
                              "va": rows[k] & ((1 << 512) - 1), "vbdata": rows[k] >> 512})
            self.expect.append({})
            self.count("ctx_wr")
        for a in (0, 1):
            for lane in range(LANES16):
                entry = LANES16 * a + lane
                self.acc[a][lane] = sext(rows[entry // ROW_ENTRIES] >> (40 * (entry % ROW_ENTRIES)), 40)
        for _ in range(4):
            self.bubble()

    def ctx_clear(self):
        self.ctx_drain()
        self.stim.append({"kind": KIND_CTX_CLEAR})
        self.expect.append({})
        self.count("ctx_clear")
        self.acc = [[0] * LANES16 for _ in range(2)]
        for _ in range(4):
            self.bubble()

    def ctx_check_reads(self):
        full = (1 << LANES16) - 1
        for acc_idx in (0, 1):
            self.acc_read(F_ACCRD16, acc_idx, 0, 0, 0, full)
            for half in (0, 1):
                self.acc_read(F_ACCRD32, acc_idx, half, 0, 0, full)
                self.acc_read(F_ACCRD32, acc_idx, half, 9, 0, full)

    def ctx_tests(self, rounds):
        full = (1 << LANES16) - 1
        for _ in range(rounds):
            # save, disturb both accumulators, restore and carry on from the saved state
            saved = self.ctx_save()
            for _ in range(6):
                pred, mask = self.pred_mask(False)
                self.acc_op(self.rng.choice([F_IMUL, F_IMAC, F_FIR, F_ACCCLR]), self.rng.getrandbits(1),
                            pred, mask, self.int_lanes("random"), self.int_lanes("random"),
                            self.rng.getrandbits(32))
            self.ctx_restore(saved)
            self.ctx_check_reads()
            for acc_idx in (0, 1):
                self.acc_op(F_IMAC, acc_idx, 0, full, self.int_lanes("random"), self.int_lanes("random"), 0)
            self.ctx_save()

            # a restored image that was never saved, read back both ways
            image = [self.rng.getrandbits(40 * ROW_ENTRIES) for _ in range(CTX_ROWS_ACC - 1)]
            image.append(self.rng.getrandbits(40 * (2 * LANES16 - (CTX_ROWS_ACC - 1) * ROW_ENTRIES)))
            self.ctx_restore(image)
            self.ctx_save()
            self.ctx_check_reads()

            # a fresh start clears both accumulators
            self.ctx_clear()
            self.ctx_save()
            self.ctx_check_reads()
            for acc_idx in (0, 1):
                pred, mask = self.pred_mask(False)
                self.acc_op(F_IMAC, acc_idx, pred, mask, self.int_lanes("extreme"), self.int_lanes("random"), 0)
            self.ctx_check_reads()

    def write(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, "stim.hex"), "w") as stim_file:
            for record in self.stim:
                stim_file.write(pack(STIM_FIELDS, record) + "\n")
            stim_file.write(pack(STIM_FIELDS, {"kind": KIND_END}) + "\n")
        with open(os.path.join(out_dir, "expect.hex"), "w") as expect_file:
            for record in self.expect:
                expect_file.write(pack(EXPECT_FIELDS, record) + "\n")
            expect_file.write(pack(EXPECT_FIELDS, {}) + "\n")
        with open(os.path.join(out_dir, "summary.txt"), "w") as summary_file:
            for name in sorted(self.summary):
                summary_file.write("%-8s %d\n" % (name, self.summary[name]))
            summary_file.write("cycles   %d\n" % len(self.stim))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--fp-random", type=int, default=6, help="random ops per op, format and mode")
    parser.add_argument("--int-random", type=int, default=1500)
    parser.add_argument("--ctx-rounds", type=int, default=4)
    parser.add_argument("--plant", choices=["ored-flags"],
                        help="deliberate test bug: expect the lanes' OR in each single-lane flag check")
    args = parser.parse_args()

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    gen = Generator(random.Random(args.seed))
    gen.plant = args.plant
    gen.reset_tests()
    gen.int_tests(args.int_random)
    gen.ctx_tests(args.ctx_rounds)
    gen.fp_tests(args.fp_random)
    gen.write(args.out)
    print("wrote %d cycles to %s" % (len(gen.stim), args.out))


if __name__ == "__main__":
    main()
