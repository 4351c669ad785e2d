#!/usr/bin/env python3
"""Writes the pds_jacc testbench program, CSR rows and expected readouts from an exact model."""

import argparse
import copy
import functools
import os
import random
from fractions import Fraction

import softfloatpy as sf

COLS = 9
ENTRIES = 10
ENTRY_R = 9
MAX_ROWS = 65536
LSB = Fraction(1, 1 << 48)
QNAN32 = 0x7FC00000
FP16_MAX = 0x7BFF
FP16_MIN_SUB = 0x0001

# Program kinds, as in the testbench
(K_ROW, K_SWAP, K_RD, K_SHAPE, K_STATUS_WR, K_STATUS_CHK, K_WALK, K_WAIT_WALK,
 K_RESET, K_CHECK_HOLD, K_MARK_START, K_MARK_END, K_CHECK_OPEN, K_CTX) = range(1, 15)
K_HOLD = 0
RD_POINT = 5  # bundles from a jacc.rd to the issue at which its no-block bit is set
CTX_SAVE, CTX_CLEAR, CTX_RESTORE, CTX_FLUSH, CTX_SWITCH = range(5)
FEED_ANY, FEED_HELD, FEED_AT_ONCE = range(3)  # part of a jacc.row or jacc.swap record
WALK_START, WALK_STOP = range(2)              # part of a walk record
K_END = 0xF

PROG_FIELDS = [("kind", 4), ("gap", 8), ("part", 4), ("rmode", 4), ("elem", 16), ("group", 16),
               ("expect", 20), ("count", 20), ("data", 160)]
CSR_FIELDS = [("gap", 8), ("end", 4), ("row", 160)]
EXPECT_FIELDS = [("no_block", 4), ("skip", 4), ("lane_en", 32), ("flags", 4), ("data", 512)]

# fflags_t bit positions
NX, NV = 0, 3

# ACCUMULATORS AND LAYOUTS
PAIRS = [(i, j) for i in range(COLS) for j in range(i, COLS)] + [(i, ENTRY_R) for i in range(COLS)]
INDEX = {pair: k for k, pair in enumerate(PAIRS)}


def layout(cols):
    order = [INDEX[(i, j)] for i in cols for j in cols if j >= i]
    return order + [INDEX[(i, ENTRY_R)] for i in cols]


LAYOUTS = {0: layout(range(9)), 1: layout(range(6)), 2: layout(range(6, 9))}
LAST_PART = {0: 3, 1: 1, 2: 0}
MIN_BLOCK = {0: 4, 1: 2, 2: 1}
SHAPE_ENTRIES = {0: set(range(ENTRIES)), 1: set(range(6)) | {ENTRY_R}, 2: {6, 7, 8, ENTRY_R}}


def canonical(shape):
    return 0 if shape == 3 else shape


def pack(fields, values):
    word = 0
    total = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
        total += width
    return format(word, "0%dx" % (total // 4))


# FP16 VALUES
@functools.lru_cache(maxsize=None)
def fp16_value(bits):
    """Exact value of an fp16 pattern, or None for infinities and NaNs."""
    exp = (bits >> 10) & 0x1F
    frac = bits & 0x3FF
    sign = -1 if bits >> 15 else 1
    if exp == 0x1F:
        return None
    if exp == 0:
        return sign * Fraction(frac, 1 << 24)
    return sign * Fraction(1024 + frac, 1 << 10) * Fraction(2) ** (exp - 15)


# ROUNDING TO FP32
def round_fp32(count, rmode):
    """fp32 pattern and inexact flag of count * 2^-48, rounded once."""
    if count == 0:
        return 0, False
    sign = count < 0
    mag = -count if sign else count
    top = mag.bit_length() - 1
    if top > 23:
        kept, rest = divmod(mag, 1 << (top - 23))
        half = 1 << (top - 24)
    else:
        kept, rest, half = mag << (23 - top), 0, 1
    if rest == 0:
        up = False
    elif rmode == 1:
        up = False
    elif rmode == 2:
        up = sign
    elif rmode == 3:
        up = not sign
    elif rmode == 4:
        up = rest >= half
    else:
        up = rest > half or (rest == half and kept & 1)
    if up:
        kept += 1
        if kept == 1 << 24:
            kept >>= 1
            top += 1
    biased = top - 48 + 127
    assert 0 < biased < 255
    return (sign << 31) | (biased << 23) | (kept - (1 << 23)), rest != 0


def round_fp32_softfloat(count, rmode):
    """The same rounding through softfloat's binary128, which holds every sum exactly."""
    sign = count < 0
    mag = -count if sign else count
    high, low = mag >> 48, mag & ((1 << 48) - 1)
    scale = sf.f64_to_f128(sf.Float64.from_float(2.0 ** -48))
    value = sf.f128_add(sf.i64_to_f128(sf.Int64.from_int(high)),
                        sf.f128_mul(sf.i64_to_f128(sf.Int64.from_int(low)), scale))
    if sign:
        value = sf.f128_neg(value)
    sf.set_rounding_mode(sf.RoundingMode(rmode))
    sf.set_exception_flags(0)
    result = sf.f128_to_f32(value)
    inexact = (sf.get_exception_flags() & 1) != 0
    bits = int.from_bytes(result.to_bytes(), "big")
    if count == 0:
        bits = 0
    return bits, inexact


# MODEL
class Block:
    def __init__(self):
        self.sums = [0] * len(PAIRS)
        self.nonfinite = set()
        self.rows = 0
        self.over = False
        self.walk = False


class Model:
    """Blocks in program order: the open block, then the closed blocks not yet read out."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.open = Block()
        self.closed = []
        self.shape = 0
        self.no_block = False
        self.overflow = False
        self.rounding_checks = 0

    def row(self, entries):
        block = self.open
        if block.rows == MAX_ROWS:
            self.overflow = True
            block.over = True
        else:
            block.rows += 1
        values = []
        for entry, bits in enumerate(entries):
            value = fp16_value(bits)
            if value is None:
                block.nonfinite.add(entry)
                value = Fraction(0)
            values.append(value)
        for k, (a, b) in enumerate(PAIRS):
            count = values[a] * values[b] / LSB
            assert count.denominator == 1
            block.sums[k] += int(count)

    def end(self):
        self.closed.append(self.open)
        self.open = Block()

    def read(self, part, rmode, elem):
        lane_en = 0
        for e in range(16):
            if elem >> e & 1:
                lane_en |= 3 << (2 * e)
        if not self.closed:
            self.no_block = True
            return {"no_block": 1, "lane_en": lane_en}
        block = self.closed[0]
        shape = canonical(self.shape)
        order = LAYOUTS[shape]
        nan = bool(block.nonfinite & SHAPE_ENTRIES[shape])
        data = flags = 0
        for e in range(16):
            v = 16 * part + e
            if v >= len(order):
                continue
            enabled = elem >> e & 1
            if nan:
                word = QNAN32
                if enabled:
                    flags |= 1 << NV
            else:
                count = block.sums[order[v]]
                word, inexact = round_fp32(count, rmode)
                if abs(count) < 1 << 96:
                    assert (word, inexact) == round_fp32_softfloat(count, rmode), (count, rmode)
                    self.rounding_checks += 1
                if inexact and enabled:
                    flags |= 1 << NX
            data |= word << (32 * e)
        if part == LAST_PART[shape]:
            self.closed.pop(0)
        return {"skip": int(block.over), "lane_en": lane_en, "flags": flags, "data": data}


# PROGRAM
class Program:
    def __init__(self, rng):
        self.rng = rng
        self.model = Model()
        self.ops = []
        self.csr = []
        self.expects = []
        self.groups = 0
        self.walk_rows = 0
        self.images = {}

    def op(self, kind, **fields):
        fields["kind"] = kind
        self.ops.append(fields)

    def row(self, entries, gap=0):
        self.model.row(entries)
        self.op(K_ROW, gap=gap, data=pack_row(entries))

    def swap(self, gap=0):
        self.model.end()
        self.op(K_SWAP, gap=gap)

    def feed_held(self, kind, entries=None):
        """A jacc.row or jacc.swap of a fourth block, which decode must hold. A switch stops
        the kernel before it, so it never reaches the model."""
        assert len(self.model.closed) >= 3
        self.op(kind, part=FEED_HELD, data=pack_row(entries) if entries else 0)

    def block(self, rows, gap=0):
        for entries in rows:
            self.row(entries, gap=gap)
        self.swap(gap=gap)

    def rd(self, part, rmode=None, elem=None, group=0, gap=0):
        rmode = self.rng.randrange(5) if rmode is None else rmode
        elem = self.rng.getrandbits(16) if elem is None else elem
        expect = self.model.read(part, rmode, elem)
        self.op(K_RD, gap=gap, part=part, rmode=rmode, elem=elem, group=group, expect=len(self.expects))
        self.expects.append(expect)

    def read_block(self, rmode=None, elem=None, group=0, gap=0, extra=True):
        last = LAST_PART[canonical(self.model.shape)]
        parts = list(range(last))
        if extra and self.rng.random() < 0.3:
            parts.append(self.rng.choice([part for part in range(4) if part != last]))
        self.rng.shuffle(parts)
        for part in parts + [last]:
            self.rd(part, rmode=rmode, elem=elem, group=group, gap=gap)

    def shape(self, shape):
        assert not self.model.closed
        self.model.shape = shape
        self.op(K_SHAPE, data=shape)

    def walk(self, blocks, gap_choice=lambda: 0, stop_early=False):
        """One CSR walk; with stop_early its last block is cut before its block end."""
        count = 0
        for b, rows in enumerate(blocks):
            for r, entries in enumerate(rows):
                end = r == len(rows) - 1 and not (stop_early and b == len(blocks) - 1)
                self.model.row(entries)
                self.model.open.walk = True
                if end:
                    self.model.end()
                self.csr.append({"gap": gap_choice(), "end": int(end), "row": pack_row(entries)})
                count += 1
        self.op(K_WALK, count=count)
        self.walk_rows += count

    def walk_stopped(self, blocks, dropped):
        """A walk whose rows of the last block wait for a closed bank when a mode write stops
        it. JACC drops them, so only the earlier blocks reach the model."""
        assert len(self.model.closed) + len(blocks) >= 3
        count = 0
        for rows in blocks:
            for r, entries in enumerate(rows):
                self.model.row(entries)
                self.model.open.walk = True
                if r == len(rows) - 1:
                    self.model.end()
                self.csr.append({"end": int(r == len(rows) - 1), "row": pack_row(entries)})
                count += 1
        for r, entries in enumerate(dropped):
            self.csr.append({"end": int(r == len(dropped) - 1), "row": pack_row(entries)})
            count += 1
        self.op(K_WALK, count=count)
        self.walk_rows += count

    def stop_walk(self):
        self.op(K_WALK, part=WALK_STOP)

    def walk_repeated(self, entries, count):
        """One CSR walk of one block that repeats a row, summed once in the model."""
        self.model.row(entries)
        block = self.model.open
        single = list(block.sums)
        block.sums = [total * count for total in single]
        if count > MAX_ROWS:
            self.model.overflow = True
            block.over = True
        block.rows = min(count, MAX_ROWS)
        self.model.end()
        for r in range(count):
            self.csr.append({"end": int(r == count - 1), "row": pack_row(entries)})
        self.op(K_WALK, count=count)
        self.walk_rows += count

    def check_status(self):
        self.op(K_STATUS_CHK, data=(int(self.model.overflow) << 1) | int(self.model.no_block))

    def write_status(self, value):
        self.model.no_block = bool(value & 1)
        self.model.overflow = bool(value & 2)
        self.op(K_STATUS_WR, data=value)

    def reset(self, shape=None):
        """A reset, and with a shape a shape write taken at the first edge after it."""
        self.model.reset()
        if shape is None:
            self.op(K_RESET)
        else:
            self.model.shape = shape
            self.op(K_RESET, part=1, data=shape)

    # A switch leaves the architectural state alone: a save keeps a copy of the model, a
    # clear starts a fresh kernel and a restore brings the saved kernel back.
    def ctx_save(self, image, part=CTX_SAVE):
        self.images[image] = copy.deepcopy(self.model)
        control = self.model.shape | int(self.model.no_block) << 2 | int(self.model.overflow) << 3
        self.op(K_CTX, part=part, group=image, count=self.model.open.rows, data=control)

    # The save of a switch, which drops the walk rows held in the row pipeline. The walk
    # sends them again after the restore, so the model keeps them.
    def ctx_switch_save(self, image):
        self.ctx_save(image, CTX_SWITCH)

    def ctx_clear(self):
        checks = self.model.rounding_checks
        self.model = Model()
        self.model.rounding_checks = checks
        self.op(K_CTX, part=CTX_CLEAR)

    def ctx_restore(self, image):
        checks = self.model.rounding_checks
        self.model = copy.deepcopy(self.images[image])
        self.model.rounding_checks = checks
        self.op(K_CTX, part=CTX_RESTORE, group=image)

    # A launch drops what the ended kernel left in JACC, then clears or restores it.
    def launch(self, image=None):
        self.op(K_CTX, part=CTX_FLUSH)
        if image is None:
            self.ctx_clear()
        else:
            self.ctx_restore(image)

    def check_open_walk(self):
        self.op(K_CHECK_OPEN, gap=8, data=int(self.model.open.walk))

    def write(self, out):
        self.op(K_END)
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "prog.hex"), "w") as f:
            for op in self.ops:
                f.write(pack(PROG_FIELDS, op) + "\n")
        with open(os.path.join(out, "csr.hex"), "w") as f:
            for row in self.csr or [{}]:
                f.write(pack(CSR_FIELDS, row) + "\n")
        with open(os.path.join(out, "expect.hex"), "w") as f:
            for expect in self.expects or [{}]:
                f.write(pack(EXPECT_FIELDS, expect) + "\n")


def pack_row(entries):
    word = 0
    for i, bits in enumerate(entries):
        word |= bits << (16 * i)
    return word


# ROW VALUES
def random_fp16(rng, kind=None):
    kind = kind or rng.choices(["normal", "wide", "sub", "zero", "one"], [6, 3, 1, 1, 1])[0]
    sign = rng.getrandbits(1) << 15
    if kind == "normal":
        return sign | (rng.randrange(8, 23) << 10) | rng.getrandbits(10)
    if kind == "wide":
        return sign | (rng.randrange(1, 31) << 10) | rng.getrandbits(10)
    if kind == "sub":
        return sign | rng.randrange(1, 1024)
    if kind == "zero":
        return sign
    if kind == "one":
        return sign | (15 << 10)
    if kind == "inf":
        return sign | 0x7C00
    return sign | 0x7C00 | rng.randrange(1, 1024)    # NaN, quiet or signalling


def random_row(rng):
    return [random_fp16(rng) for _ in range(ENTRIES)]


def random_rows(rng, count):
    return [random_row(rng) for _ in range(count)]


# SCENARIOS
def scenario_no_block(p):
    p.rd(0)
    p.check_status()
    p.write_status(0)
    p.check_status()


def scenario_no_block_holds(p):
    """A jacc.rd that finds no block, then a status write a few bundles later, with cycles
    of no issue before or after the write. The bit is set at the issue of bundle rd + 5,
    after a write in that bundle, so a write up to there keeps it and a later one replaces it."""
    for hold in (1, 3, 6):
        for write_gap in range(RD_POINT + 1):
            for hold_first in (True, False):
                found_none = not p.model.closed
                p.rd(0)
                if hold_first:
                    p.op(K_HOLD, count=hold)
                value = p.rng.randrange(4)
                p.op(K_STATUS_WR, gap=write_gap, data=value)
                if not hold_first:
                    p.op(K_HOLD, count=hold)
                kept = found_none and 1 + write_gap <= RD_POINT
                p.model.no_block = bool(value & 1) or kept
                p.model.overflow = bool(value & 2)
                p.op(K_STATUS_CHK, gap=RD_POINT + 1,
                     data=(int(p.model.overflow) << 1) | int(p.model.no_block))
                p.write_status(0)


def scenario_extremes(p):
    rng = p.rng
    biggest = [FP16_MAX] * ENTRIES
    smallest = [FP16_MIN_SUB] * ENTRIES
    mixed = [FP16_MAX | 0x8000 if i % 2 else FP16_MAX for i in range(ENTRIES)]
    p.block([biggest, smallest, mixed])
    p.read_block(rmode=0)
    # a huge and a tiny product in one sum, so the sticky bits decide the rounding
    for rmode in range(5):
        p.block([biggest, smallest, [0x8000 | FP16_MIN_SUB] * ENTRIES])
        p.read_block(rmode=rmode, elem=0xFFFF)
    # cancellation to exact zero
    rows = random_rows(rng, 6)
    negated = [[bits ^ 0x8000 if i % 2 else bits for i, bits in enumerate(r)] for r in rows]
    p.block(rows + negated)
    p.read_block(rmode=2)
    # subnormals only
    p.block([[random_fp16(rng, "sub") for _ in range(ENTRIES)] for _ in range(5)])
    p.read_block()


def scenario_nonfinite(p):
    rng = p.rng
    for shape in (0, 1, 2):
        p.shape(shape)
        for entry in range(ENTRIES):
            rows = random_rows(rng, rng.randrange(1, 4))
            rows[rng.randrange(len(rows))][entry] = random_fp16(rng, rng.choice(["inf", "nan"]))
            p.block(rows)
            p.read_block()
    p.shape(0)


def scenario_random_alu(p, blocks):
    rng = p.rng
    unread = 0
    for _ in range(blocks):
        if unread == 0 and rng.random() < 0.15:
            p.shape(rng.randrange(4) % 3 if rng.random() < 0.9 else 3)
        length = rng.choice([0, 1, 1, 2, 3, 4, 5, 8, 13])
        p.block(random_rows(rng, length), gap=rng.choice([0, 0, 0, 1]))
        unread += 1
        # read now, or let up to three closed blocks wait
        while unread and (unread == 3 or rng.random() < 0.5):
            p.read_block(gap=rng.choice([0, 0, 2]))
            unread -= 1
    while unread:
        p.read_block()
        unread -= 1
    p.shape(0)


def scenario_short_blocks(p):
    """Minimum-length blocks of each shape, three ahead of the reads: from jacc.row, then from
    a walk whose reads start late, so that the walk's rows wait for the readout register."""
    rng = p.rng
    for shape in (0, 1, 2):
        p.shape(shape)
        for _ in range(3):
            p.block(random_rows(rng, MIN_BLOCK[shape]))
        for _ in range(6):
            p.read_block(extra=False)
            p.block(random_rows(rng, MIN_BLOCK[shape]))
        for _ in range(3):
            p.read_block(extra=False)
        blocks = [random_rows(rng, MIN_BLOCK[shape]) for _ in range(16)]
        p.walk(blocks)
        for b in range(len(blocks)):
            p.read_block(extra=False, gap=12 if b in (0, 7) else 0)
        p.op(K_WAIT_WALK)
        p.op(K_CHECK_HOLD)
    p.shape(0)


def scenario_walks(p):
    rng = p.rng
    for shape in (0, 1, 2):
        p.shape(shape)
        blocks = [random_rows(rng, rng.choice([MIN_BLOCK[shape], MIN_BLOCK[shape], 1, 5, 9]))
                  for _ in range(12)]
        p.walk(blocks, gap_choice=lambda: rng.choice([0, 0, 0, 0, 1, 3]))
        for _ in blocks:
            p.read_block(gap=rng.choice([0, 0, 0, 5, 20]))
        p.op(K_WAIT_WALK)
    p.op(K_CHECK_HOLD)
    # a walk stopped inside a block: the rows stay in the open bank and no block can close
    p.shape(0)
    p.walk([random_rows(rng, 3), random_rows(rng, 2)], stop_early=True)
    p.read_block()
    p.op(K_WAIT_WALK)
    p.check_open_walk()
    p.rd(rng.randrange(4))
    p.check_status()
    p.write_status(0)
    p.block(random_rows(rng, 2))
    p.check_open_walk()
    p.read_block()
    p.check_status()


def scenario_order(p, groups):
    """The same rows in several random orders read out identically."""
    rng = p.rng
    for _ in range(groups):
        p.groups += 1
        rows = random_rows(rng, rng.randrange(8, 40))
        for row in rows:
            for i in range(ENTRIES):
                if rng.random() < 0.3:
                    row[i] = random_fp16(rng, "wide")
        rmode = rng.randrange(5)
        for _ in range(4):
            rng.shuffle(rows)
            p.block([list(r) for r in rows])
            p.read_block(rmode=rmode, elem=0xFFFF, group=p.groups, extra=False)


def scenario_reset(p):
    rng = p.rng
    p.shape(1)
    p.block(random_rows(rng, 3))
    for entries in random_rows(rng, 4):
        p.row(entries)
    p.reset()
    p.check_status()
    p.block(random_rows(rng, 3))
    p.read_block()
    for entries in random_rows(rng, 2):
        p.row(entries)
    p.reset()
    p.rd(0)
    p.check_status()
    p.reset()


def scenario_reset_shape(p):
    """A shape written at the first edge after reset holds for the blocks that follow."""
    rng = p.rng
    for shape in (1, 2):
        p.reset(shape=shape)
        p.check_status()
        for _ in range(2):
            p.block(random_rows(rng, rng.randrange(1, 5)))
            p.read_block()
    p.write_status(0)
    p.shape(0)


def other_kernel(p, image, rows_ok=True):
    """Work of a second kernel between a save and a restore of the first. It reads only the
    blocks it closes, and it may leave rows in its open bank and closed blocks unread, with
    their shape and status, in its own saved image."""
    rng = p.rng
    if image in p.images:
        p.ctx_restore(image)
    while p.model.closed:
        p.read_block()
    if rng.random() < 0.5:
        p.shape(rng.randrange(3))
    if rows_ok:
        p.block(random_rows(rng, rng.randrange(1, 6)))
        p.read_block()
        for _ in range(rng.randrange(0, 3)):
            p.block(random_rows(rng, rng.randrange(0, 5)))
        # rows of a third unread block would wait for the readout register
        for entries in random_rows(rng, rng.randrange(0, 4)):
            p.row(entries)
    p.write_status(rng.randrange(4))
    p.ctx_save(image)


def switch(p, image, other, clear_first=True):
    """Save kernel image, run the other kernel, and come back to the first one."""
    rng = p.rng
    p.ctx_save(image)
    if clear_first or other not in p.images:
        p.ctx_clear()
    if other not in p.images and rng.random() < 0.5:
        # a fresh kernel sees no block and a reset configuration group
        p.check_status()
        p.rd(rng.randrange(4))
        p.check_status()
    other_kernel(p, other)
    if rng.random() < 0.5:
        p.ctx_clear()
    p.ctx_restore(image)
    if rng.random() < 0.5:
        # saved again at once, so the restored control state is read back
        p.ctx_save(image)
        p.ctx_clear()
        p.ctx_restore(image)


def scenario_context(p, rounds):
    """Switches mid-block, with the readout register full and partly read, with a walk in
    flight and after non-finite rows and status events, each followed by more rows and every
    readout of the restored kernel."""
    rng = p.rng
    for _ in range(rounds):
        shape = rng.randrange(3)
        p.shape(shape)
        # mid-block, with a non-finite entry in the open block and in a closed one
        p.block(random_rows(rng, rng.randrange(1, 6)))
        rows = random_rows(rng, rng.randrange(1, 5))
        if rng.random() < 0.4:
            rows[0][rng.randrange(ENTRIES)] = random_fp16(rng, rng.choice(["inf", "nan"]))
        for entries in rows:
            p.row(entries)
        switch(p, 0, 1, clear_first=rng.random() < 0.7)
        for entries in random_rows(rng, rng.randrange(0, 4)):
            p.row(entries)
        p.swap()
        p.read_block()
        p.read_block()
        p.check_status()

        # the readout register full and partly read, with both banks closed or with rows in
        # the open bank (rows of a fourth block would wait for the readout register)
        closed = rng.choice([1, 2, 3])
        for _ in range(closed):
            p.block(random_rows(rng, rng.randrange(0, 7)))
        last = LAST_PART[canonical(p.model.shape)]
        parts = rng.sample(range(last), rng.randrange(0, last + 1)) if last else []
        for part in parts:
            p.rd(part)
        if closed < 3:
            for entries in random_rows(rng, rng.randrange(0, 3)):
                p.row(entries)
        switch(p, 0, 1, clear_first=rng.random() < 0.7)
        for part in range(last + 1):
            if part not in parts:
                p.rd(part)
        while p.model.closed:
            p.read_block()
        p.swap()
        p.read_block()
        p.check_status()

        # a walk in flight, its rows held at the switch and sent after it
        blocks = [random_rows(rng, rng.choice([MIN_BLOCK[shape], 3, 6, 10])) for _ in range(6)]
        p.walk(blocks, gap_choice=lambda: rng.choice([0, 0, 1, 4]))
        p.read_block()
        p.ctx_save(0)
        p.ctx_clear()
        p.ctx_restore(0)
        for _ in blocks[1:]:
            p.read_block(gap=rng.choice([0, 0, 10]))
        p.op(K_WAIT_WALK)

        # status events and an empty readout register kept over a switch
        p.rd(rng.randrange(4))
        p.check_status()
        switch(p, 0, 1)
        p.check_status()
        p.write_status(0)
        p.check_status()
    p.shape(0)


def scenario_fresh_after_save(p):
    """A fresh start right after a save. The saved kernel leaves a block in the readout
    register and rows in its open bank, the cleared state is saved once, and the fresh
    kernel closes an empty block and then one with rows, one in each bank."""
    rng = p.rng
    for shape in (0, 1, 2, 3):
        for closed in (1, 2):
            p.shape(shape)
            for _ in range(closed):
                p.block(random_rows(rng, rng.randrange(1, 4)))
            for entries in random_rows(rng, 2 if closed == 1 else rng.randrange(0, 3)):
                p.row(entries)
            p.ctx_save(2)
            p.ctx_clear()
            p.ctx_save(3)
            p.check_status()
            p.rd(0)
            p.swap()
            p.read_block(extra=False)
            p.block(random_rows(rng, rng.randrange(1, 4)))
            p.read_block(extra=False)
            p.rd(rng.randrange(4))
            p.check_status()
            p.ctx_restore(2)
            while p.model.closed:
                p.read_block()
            p.swap()
            p.read_block()
            p.write_status(0)
    p.shape(0)


def scenario_launch_flush(p):
    """Launches after a kernel that ended with its walk held at the row input, none of its
    blocks read, and in some rounds jacc.row ops queued behind the held rows. The kernel
    runs from a restored empty image, because a save holds the row source until a restore.
    The fresh kernel must find both banks and the readout register empty, and the resumed
    one its saved blocks."""
    rng = p.rng
    for rounds in range(8):
        p.shape(rng.randrange(4))
        p.block(random_rows(rng, rng.randrange(1, 4)))
        for entries in random_rows(rng, rng.randrange(0, 3)):
            p.row(entries)
        p.ctx_save(2)
        p.ctx_clear()
        p.ctx_save(3)
        p.ctx_restore(3)
        p.walk([random_rows(rng, rng.randrange(1, 9)) for _ in range(rng.randrange(4, 9))])
        if rounds % 4 >= 2:
            for entries in random_rows(rng, 2):
                p.row(entries)
        p.op(K_CHECK_HOLD, gap=80)
        if rounds % 2 == 0:
            p.launch()
            p.check_status()
            p.rd(rng.randrange(4))
            p.swap()
            p.read_block(extra=False)
            p.block(random_rows(rng, rng.randrange(1, 4)))
            p.read_block(extra=False)
        else:
            p.launch(2)
            while p.model.closed:
                p.read_block()
            p.swap()
            p.read_block()
        p.check_status()
        p.write_status(0)
    p.shape(0)


def scenario_switch_rewind(p):
    """Switches while a walk runs ahead of its readout. The readout register and both banks
    hold blocks, and walk rows wait in the row pipeline for a closed bank. The save drops
    them and the walk sends them again after the restore, so every block must read as in a
    run without the switch."""
    rng = p.rng
    for rounds in range(8):
        p.shape(rng.randrange(4))
        if rounds % 2:
            p.block(random_rows(rng, rng.randrange(1, 4)))
        blocks = [random_rows(rng, rng.randrange(1, 9)) for _ in range(3)]
        blocks += [random_rows(rng, rng.randrange(2, 9)) for _ in range(rng.randrange(2, 6))]
        p.walk(blocks)
        p.op(K_CHECK_HOLD, gap=80)
        p.ctx_switch_save(2)
        p.ctx_clear()
        # the other kernel runs without a walk, as the row source stays held until the restore
        p.block(random_rows(rng, rng.randrange(1, 6)))
        p.read_block()
        p.ctx_restore(2)
        if rounds % 4 == 3:
            p.op(K_CHECK_HOLD, gap=80)
            p.ctx_switch_save(2)
            p.ctx_clear()
            p.ctx_restore(2)
        while p.model.closed:
            p.read_block()
        p.check_status()
        p.write_status(0)
    p.shape(0)


def scenario_feed_hold(p):
    """jacc.row and jacc.swap of a fourth block wait in decode while three closed blocks
    fill the readout register and both banks, so a switch finds JACC idle. The swap of
    the third block is still on its way to JACC when the held op comes, and a readout of
    a last part issued just before lets the op go at once."""
    rng = p.rng
    for rounds in range(6):
        p.shape(rng.randrange(3))
        for _ in range(3):
            p.block(random_rows(rng, rng.randrange(0, 6)))
        if rounds % 2:
            p.feed_held(K_ROW, random_rows(rng, 1)[0])
        else:
            p.feed_held(K_SWAP)
        p.ctx_save(3)
        p.ctx_clear()
        p.block(random_rows(rng, rng.randrange(1, 4)))
        p.read_block()
        p.ctx_restore(3)
        p.read_block(extra=False)
        entries = random_rows(rng, rng.randrange(1, 4))
        p.model.row(entries[0])
        p.op(K_ROW, part=FEED_AT_ONCE, data=pack_row(entries[0]))
        for row in entries[1:]:
            p.row(row)
        p.swap()
        while p.model.closed:
            p.read_block()
    p.shape(0)


def scenario_stop_walk(p):
    """A mode write stops a walk whose last block waits for a closed bank. Its rows are
    dropped, so the next block holds only what comes after the stop, and a switch drop
    after the stop takes only rows of the walk that runs then."""
    rng = p.rng
    for rounds in range(6):
        p.shape(0)
        blocks = [random_rows(rng, rng.randrange(1, 6)) for _ in range(3)]
        p.walk_stopped(blocks, random_rows(rng, rng.randrange(4, 8)))
        p.op(K_CHECK_HOLD, gap=60)
        p.stop_walk()
        p.check_open_walk()
        if rounds % 2:
            p.read_block()
            p.block(random_rows(rng, rng.randrange(1, 4)))
        else:
            # a new walk waits behind the three closed blocks and is dropped by the switch
            p.walk([random_rows(rng, rng.randrange(4, 7))] + [random_rows(rng, rng.randrange(1, 6))][:rng.randrange(2)])
            p.op(K_CHECK_HOLD, gap=60)
            p.ctx_switch_save(2)
            p.ctx_clear()
            p.ctx_restore(2)
        while p.model.closed:
            p.read_block()
        p.op(K_WAIT_WALK)
        p.check_status()
        p.write_status(0)
    p.shape(0)


def scenario_long(p):
    """A full 65536-row block of the largest products, then one row too many."""
    biggest = [FP16_MAX] * ENTRIES
    mixed = [FP16_MAX | 0x8000 if i % 2 else FP16_MAX for i in range(ENTRIES)]
    p.walk_repeated(biggest, MAX_ROWS)
    p.read_block(rmode=0, elem=0xFFFF, extra=False)
    p.op(K_WAIT_WALK)
    p.walk_repeated(mixed, MAX_ROWS)
    p.read_block(rmode=3, elem=0xFFFF, extra=False)
    p.op(K_WAIT_WALK)
    p.check_status()
    p.walk_repeated(biggest, MAX_ROWS + 1)
    p.read_block(extra=False)
    p.op(K_WAIT_WALK)
    p.check_status()
    p.write_status(0)


def scenario_rate(p, rows_per_shape):
    """Walks of each shape with the shape's minimum block length and longer blocks, read as
    soon as decode allows."""
    rng = p.rng
    for shape in (0, 1, 2):
        for mix in ("minimum", "mixed"):
            p.shape(shape)
            blocks = []
            total = 0
            while total < rows_per_shape:
                length = MIN_BLOCK[shape]
                if mix == "mixed" and rng.random() < 0.5:
                    length = rng.randrange(MIN_BLOCK[shape], 4 * MIN_BLOCK[shape] + 8)
                length = min(length, rows_per_shape - total)
                if length < MIN_BLOCK[shape] and blocks:
                    blocks[-1].extend(random_rows(rng, length))
                else:
                    blocks.append(random_rows(rng, length))
                total += length
            p.op(K_MARK_START)
            p.walk(blocks)
            for _ in blocks:
                p.read_block(extra=False)
            p.op(K_MARK_END, count=total, part=shape, rmode=int(mix == "mixed"))
            p.op(K_WAIT_WALK)
    p.shape(0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--suite", choices=["unit", "long", "rate"], default="unit")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    p = Program(rng)
    if args.suite == "unit":
        scenario_no_block(p)
        scenario_no_block_holds(p)
        scenario_extremes(p)
        scenario_nonfinite(p)
        scenario_random_alu(p, 60)
        scenario_short_blocks(p)
        scenario_walks(p)
        scenario_order(p, 4)
        scenario_reset(p)
        scenario_context(p, 4)
        scenario_fresh_after_save(p)
        scenario_launch_flush(p)
        scenario_switch_rewind(p)
        scenario_feed_hold(p)
        scenario_stop_walk(p)
        scenario_random_alu(p, 30)
        p.check_status()
        scenario_reset_shape(p)
        p.check_status()
    elif args.suite == "long":
        scenario_long(p)
    else:
        scenario_rate(p, 4096)
    p.write(args.out)
    print("gen: seed %d suite %s, %d ops, %d CSR rows, %d readouts, %d roundings checked against softfloat"
          % (args.seed, args.suite, len(p.ops), len(p.csr), len(p.expects), p.model.rounding_checks))


if __name__ == "__main__":
    main()
