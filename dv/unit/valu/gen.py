#!/usr/bin/env python3
"""Writes a random ALU op stream and the port writes the model expects for it."""

import argparse
import random

import valu_model as m

SPECIAL16 = [0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x7D00, 0xFE01, 0x0001, 0x8001, 0x03FF,
             0x0400, 0x7BFF, 0xFBFF, 0x3C00, 0xBC00, 0x3800, 0x3E00, 0x4100, 0x7800, 0x7A00,
             0xC1FF, 0x0200]
SPECIAL32 = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FA00000,
             0xFF800001, 0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000,
             0xBF800000, 0x3F000000, 0x3FC00000, 0x4F000000, 0xCF000000, 0xCF000001, 0x4EFFFFFF,
             0x477FE000, 0x477FF000, 0x38800000, 0x33800000, 0x33000000, 0x387FC000, 0xC7000000]
INT16 = [0x0000, 0x0001, 0xFFFF, 0x7FFF, 0x8000, 0x0801, 0x0FFF, 0xF001, 0x1001, 0x7FF0]
INT32 = [0x00000000, 0x00000001, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x01000001, 0xFEFFFFFF,
         0x00FFFFFF, 0x7FFFFFC0, 0x80000001]

CLASS_A = [m.A_AND, m.A_OR, m.A_XOR, m.A_ANDN, m.A_ADD, m.A_SUB, m.A_SLL, m.A_SRL, m.A_SRA,
           m.A_SLLI, m.A_SRLI, m.A_SRAI, m.A_MOV, m.A_BCAST, m.A_PAND, m.A_POR, m.A_PXOR,
           m.A_PANDN, m.A_PFROMS, m.A_PTOS]
CLASS_B = [m.A_EXTRACT, m.A_FCMP_H, m.A_FCMP_S, m.A_ICMP_H, m.A_ICMP_S, m.A_FMIN, m.A_FMAX,
           m.A_IMIN, m.A_IMAX, m.A_FABS, m.A_FNEG, m.A_PERM, m.A_BLANE, m.A_ROT, m.A_SLIDE,
           m.A_ZIPLO, m.A_ZIPHI, m.A_UNZIPE, m.A_UNZIPO]

NO_ADDR = 0xFF


def fp_lane(rng, width, style):
    if style == 'special' or rng.random() < 0.25:
        return rng.choice(SPECIAL16 if width == 16 else SPECIAL32)
    if style == 'narrow':
        # values of similar size, so that adds round and cancel
        if width == 16:
            return rng.getrandbits(1) << 15 | rng.randint(12, 18) << 10 | rng.getrandbits(10)
        return rng.getrandbits(1) << 31 | rng.randint(120, 134) << 23 | rng.getrandbits(23)
    if style == 'tiny':
        if width == 16:
            return rng.getrandbits(1) << 15 | rng.randint(0, 2) << 10 | rng.getrandbits(10)
        return rng.getrandbits(1) << 31 | rng.randint(0, 2) << 23 | rng.getrandbits(23)
    if style == 'huge':
        if width == 16:
            return rng.getrandbits(1) << 15 | rng.randint(28, 30) << 10 | rng.getrandbits(10)
        return rng.getrandbits(1) << 31 | rng.randint(250, 254) << 23 | rng.getrandbits(23)
    if style == 'toint':
        # around the integer range and at halves
        if width == 16:
            return rng.getrandbits(1) << 15 | rng.randint(13, 30) << 10 | rng.getrandbits(10)
        return rng.getrandbits(1) << 31 | rng.randint(120, 160) << 23 | rng.getrandbits(23)
    return rng.getrandbits(width)


def vector(rng, width, style):
    n = 512 // width
    if style == 'int':
        table = INT16 if width == 16 else INT32
        return m.pack([rng.choice(table) if rng.random() < 0.3 else rng.getrandbits(width)
                       for _ in range(n)], width)
    return m.pack([fp_lane(rng, width, style) for _ in range(n)], width)


def make_op(rng, tag):
    kind = rng.random()
    if kind < 0.22:
        code = rng.choice(CLASS_A)
    elif kind < 0.50:
        code = rng.choice(CLASS_B)
    elif kind < 0.72:
        code = m.A_CVT
    else:
        code = rng.choice(m.SEG_OPS + (m.A_SEGCLR,) if rng.random() < 0.1 else m.SEG_OPS)

    sub = rng.getrandbits(3)
    if code in (m.A_FCMP_H, m.A_FCMP_S):
        sub = rng.randint(0, 4)
    elif code in (m.A_ICMP_H, m.A_ICMP_S):
        sub = rng.randint(0, 3)
    elif code == m.A_CVT:
        sub = rng.randint(0, 6)

    fp = code in (m.A_FCMP_H, m.A_FCMP_S, m.A_FMIN, m.A_FMAX, m.A_FABS, m.A_FNEG, m.A_CVT) \
        or (code in m.SEG_OPS and sub & 2)
    if code == m.A_FCMP_S or (code in (m.A_FMIN, m.A_FMAX, m.A_FABS, m.A_FNEG) and sub & 1):
        width = 32
    elif code == m.A_CVT:
        width = 32 if sub in (2, 5, 6) else 16
    elif code in m.SEG_OPS or code not in (m.A_FCMP_H,):
        width = 32 if sub & 1 else 16
    else:
        width = 16

    if code == m.A_CVT and sub in (4, 6):
        style = 'int'
    elif code == m.A_CVT and sub in (3, 5):
        style = rng.choice(['toint', 'toint', 'special', 'random'])
    elif fp:
        style = rng.choice(['special', 'narrow', 'tiny', 'huge', 'random', 'narrow'])
    else:
        style = 'int'

    if code in m.SEG_OPS:
        mask = rng.choice([0xFFFFFFFF, rng.getrandbits(32), rng.getrandbits(32) | rng.getrandbits(32)])
        ends = rng.choice([0, 1 << 31, 1 << 15, rng.getrandbits(32) & rng.getrandbits(32),
                           rng.getrandbits(32) & rng.getrandbits(32) & rng.getrandbits(32)])
    else:
        mask = rng.choice([0xFFFFFFFF, rng.getrandbits(32)])
        ends = rng.getrandbits(32)

    return {
        'code': code, 'sub': sub, 'pred': rng.randint(0, 7), 'vd': rng.getrandbits(5),
        'va': rng.getrandbits(5), 'vb': rng.getrandbits(5), 'rmode': rng.choice([0, 1, 2, 3, 4, 0, 1, 2, 3, 4, 5, 7]),
        'mask': mask, 'pa': rng.getrandbits(32), 'pb': ends,
        'scalar': rng.choice([rng.getrandbits(32), rng.getrandbits(5)]),
        'a': vector(rng, width, style), 'b': vector(rng, width, style),
        'c': rng.getrandbits(512), 'tag': tag & 0xFF,
    }


def ports(code):
    used = []
    if code in m.SEG_OPS or code in (m.A_CVT, m.A_FMIN, m.A_FMAX, m.A_IMIN, m.A_IMAX, m.A_FABS,
                                     m.A_FNEG) or m.A_AND <= code <= m.A_BCAST \
            or m.A_PERM <= code <= m.A_UNZIPO:
        used.append('vrf')
    if m.A_PAND <= code <= m.A_PFROMS or m.A_FCMP_H <= code <= m.A_ICMP_S:
        used.append('preg')
    if code in (m.A_EXTRACT, m.A_PTOS):
        used.append('sreg')
    if code in (m.A_FCMP_H, m.A_FCMP_S, m.A_FMIN, m.A_FMAX, m.A_CVT) or code in m.SEG_OPS:
        used.append('flags')
    return used


# CONTEXT ROW
# Row 38 holds the carry from bit 512: the 16-bit width's first and second
# values, then the 32-bit width's, in 32-bit slots, and the four valid flags
# in the same order at bit 640.
CTX_ROW_MISC = 38
CARRY_LSB = 512
CARRY_VALID = CARRY_LSB + 128
CTX_RD, CTX_WR, CTX_CLEAR = 0, 1, 2


def carry_image(carry, typ):
    """The carry bits of row 38 and the mask of the bits the model defines.

    Values of an empty carry and of the width not in use are left open,
    only their valid flags are defined.
    """
    wide = typ & 1
    width = 32 if wide else 16
    image = 0
    mask = 0xF << CARRY_VALID
    for k, value in enumerate((carry.first, carry.second)):
        slot = CARRY_LSB + 64 * wide + 32 * k
        if value is not None:
            image |= value[0] << slot
            image |= 1 << (CARRY_VALID + 2 * wide + k)
            mask |= ((1 << width) - 1) << slot
    return image, mask


class Stream:
    def __init__(self, rng):
        self.rng = rng
        self.carry = m.Carry()
        self.carry_type = 0
        self.busy = {}
        self.cycle = 0
        self.last_land = 0
        self.last_seg = -m.CARRY_LATENCY
        self.stim = []
        self.events = []
        self.ctx = []
        self.tag = 0

    def emit(self, op, gap):
        # Mixing element types while the carry holds a value is undefined, so empty it first.
        if op['code'] in m.SEG_OPS:
            if not self.carry.empty() and self.carry_type != op['sub'] & 3:
                op['code'] = m.A_SEGCLR
            else:
                self.carry_type = op['sub'] & 3
        lat = m.latency(op['code'], op['sub'])
        self.cycle += 1 + gap
        # An op that reads a non-empty carry waits for the carry-to-carry latency.
        if op['code'] in m.SEG_OPS:
            if not self.carry.empty():
                self.cycle = max(self.cycle, self.last_seg + m.CARRY_LATENCY)
            self.last_seg = self.cycle
        while any((p, self.cycle + lat - 1) in self.busy for p in ports(op['code'])):
            self.cycle += 1
        land = self.cycle + lat - 1
        self.last_land = max(self.last_land, land)
        for p in ports(op['code']):
            self.busy[(p, land)] = True

        res = m.execute(op, self.carry)
        code = op['code']
        seg = code in m.SEG_OPS
        pb_addr = (op['vb'] & 7) if seg else (op['vb'] >> 2)
        uses_scalar = code in (m.A_SLL, m.A_SRL, m.A_SRA, m.A_BCAST, m.A_PFROMS)
        sreg_addr = (op['vb'] if code in (m.A_SLL, m.A_SRL, m.A_SRA) else op['va']) \
            if uses_scalar else NO_ADDR
        uses_pa = m.A_PAND <= code <= m.A_PANDN or code == m.A_PTOS
        uses_pb = m.A_PAND <= code <= m.A_PANDN or seg
        self.stim.append([self.cycle, code, op['sub'], op['pred'], op['vd'], op['va'], op['vb'],
                          op['rmode'], op['mask'], op['pa'], op['pb'], op['scalar'], op['tag'],
                          (op['va'] >> 2) if uses_pa else NO_ADDR, pb_addr if uses_pb else NO_ADDR,
                          sreg_addr, op['a'], op['b'], op['c']])
        if 'vrf' in res:
            self.events.append([land, 0, op['tag'], op['vd'], res['vrf'][1], res['vrf'][0]])
        if 'preg' in res:
            self.events.append([land, 1, op['tag'], op['vd'] >> 2, res['preg'][1], res['preg'][0]])
        if 'sreg' in res:
            self.events.append([land, 2, op['tag'], op['vd'], 1, res['sreg']])
        if 'flags' in res:
            self.events.append([land, 3, op['tag'], 0, 1, res['flags']])

    def next_op(self):
        op = make_op(self.rng, self.tag)
        self.tag += 1
        return op

    def seg_op(self, typ, ends_allowed):
        op = self.next_op()
        while op['code'] not in m.SEG_OPS or op['sub'] & 3 != typ:
            op = make_op(self.rng, op['tag'])
        if not ends_allowed or self.rng.random() < 0.4:
            op['pb'] = 0
        return op

    def segclr(self):
        op = self.next_op()
        op['code'] = m.A_SEGCLR
        return op

    # CONTEXT REQUESTS
    # The core is drained before a save and the next op comes four cycles
    # after a restore.
    # A write with a source writes back the row read by request source - 1.
    def ctx_request(self, kind, data=0, mask=0, source=0):
        self.cycle = max(self.cycle, self.last_land) + 2
        self.ctx.append([self.cycle, kind, source, CTX_ROW_MISC, data, mask])
        self.cycle += 4

    def ctx_save(self):
        image, mask = carry_image(self.carry, self.carry_type)
        self.ctx_request(CTX_RD, image, mask)
        return len(self.ctx), (self.carry.first, self.carry.second, self.carry_type)

    def ctx_restore_saved(self, saved):
        source, state = saved
        self.ctx_request(CTX_WR, source=source)
        self.carry.first, self.carry.second, self.carry_type = state

    def ctx_restore_image(self, typ):
        # a carry state the unit never held, put in through the write path
        width = 32 if typ & 1 else 16
        values = [(self.rng.getrandbits(width), 0) if self.rng.random() < 0.7 else None for _ in range(2)]
        self.carry.first, self.carry.second = values
        self.carry_type = typ
        image, _ = carry_image(self.carry, typ)
        self.ctx_request(CTX_WR, image)
        self.ctx_save()

    def ctx_clear(self):
        self.ctx_request(CTX_CLEAR)
        self.carry.first = self.carry.second = None
        self.ctx_save()

    def context_rounds(self, rounds):
        for _ in range(rounds):
            typ = self.rng.randrange(4)

            # a chain broken by a switch: save, another kernel's chain, restore, go on
            self.emit(self.segclr(), 0)
            for _ in range(self.rng.randint(1, 4)):
                self.emit(self.seg_op(typ, True), 0)
            self.emit(self.seg_op(typ, False), 0)
            saved = self.ctx_save()
            other = self.rng.randrange(4)
            self.emit(self.segclr(), 0)
            for _ in range(self.rng.randint(1, 4)):
                self.emit(self.seg_op(other, True), 0)
            self.emit(self.seg_op(other, False), 0)
            self.ctx_save()
            self.ctx_restore_saved(saved)
            for _ in range(self.rng.randint(2, 5)):
                self.emit(self.seg_op(typ, True), 0)

            # a written image continued by the chain
            typ = self.rng.randrange(4)
            self.ctx_restore_image(typ)
            for _ in range(self.rng.randint(2, 5)):
                self.emit(self.seg_op(typ, True), 0)

            # a fresh start empties the carry
            self.emit(self.seg_op(typ, False), 0)
            self.ctx_clear()
            for _ in range(self.rng.randint(2, 5)):
                self.emit(self.seg_op(self.rng.randrange(4), True), 0)
            self.emit(self.segclr(), 0)


# LANE SWEEPS
# One lane raises a flag and every other lane is quiet, under a mask that
# enables that lane alone, one that enables every lane but it, and a full one.
# A flag taken from the wrong lane, or gated by the wrong enable bit, then
# changes the op's flags. The upper mask bits of 16-element ops are random,
# because they must be ignored.

ONE16, TWO16, SNAN16, QNAN16 = 0x3C00, 0x4000, 0x7D00, 0x7E00
ONE32, TWO32, SNAN32, QNAN32 = 0x3F800000, 0x40000000, 0x7FA00000, 0x7FC00000


def sweep_specs():
    """(code, sub, lanes, lane width, quiet a, quiet b, loud lane fn, operand, offset, raises)

    loud lane fn gives the loud value for lane p, operand says which of a and b
    carries it, offset moves it to another lane, and raises is False where the
    loud lane is one the op does not read.
    """
    specs = []
    for sub in range(5):
        loud16 = QNAN16 if sub in (2, 3) else SNAN16
        loud32 = QNAN32 if sub in (2, 3) else SNAN32
        specs.append((m.A_FCMP_H, sub, 32, 16, ONE16, TWO16, lambda p, v=loud16: v, 'a', 0, True))
        specs.append((m.A_FCMP_S, sub, 16, 32, ONE32, TWO32, lambda p, v=loud32: v, 'b', 0, True))
    for code in (m.A_FMIN, m.A_FMAX):
        specs.append((code, 0, 32, 16, ONE16, TWO16, lambda p: SNAN16, 'b', 0, True))
        specs.append((code, 1, 16, 32, ONE32, TWO32, lambda p: SNAN32, 'a', 0, True))
    specs.append((m.A_CVT, 0, 16, 16, ONE16, ONE16, lambda p: SNAN16, 'a', 0, True))
    specs.append((m.A_CVT, 0, 16, 16, ONE16, ONE16, lambda p: SNAN16, 'a', 16, False))
    specs.append((m.A_CVT, 1, 16, 16, ONE16, ONE16, lambda p: SNAN16, 'a', 16, True))
    specs.append((m.A_CVT, 1, 16, 16, ONE16, ONE16, lambda p: SNAN16, 'a', 0, False))
    specs.append((m.A_CVT, 2, 16, 32, ONE32, ONE32, lambda p: 0x49742400, 'a', 0, True))
    specs.append((m.A_CVT, 3, 32, 16, TWO16, TWO16, lambda p: 0x3800 if p % 2 else 0x7C00, 'a', 0, True))
    specs.append((m.A_CVT, 4, 32, 16, 3, 3, lambda p: 0x0801, 'a', 0, True))
    specs.append((m.A_CVT, 5, 16, 32, TWO32, TWO32, lambda p: 0x3FC00000 if p % 2 else QNAN32, 'a', 0, True))
    specs.append((m.A_CVT, 6, 16, 32, 5, 5, lambda p: 0x01000001, 'a', 0, True))
    return specs


def sweep_op(stream, code, sub, a, b, mask, ends=0):
    op = stream.next_op()
    op.update({'code': code, 'sub': sub, 'a': a, 'b': b, 'mask': mask, 'pb': ends, 'rmode': 0})
    return op


def lane_sweeps(stream, rng):
    full = 0xFFFFFFFF
    for code, sub, n, width, quiet_a, quiet_b, loud, operand, offset, raises in sweep_specs():
        upper = 0 if n == 32 else full ^ 0xFFFF
        for p in range(n):
            a = [quiet_a] * (512 // width)
            b = [quiet_b] * (512 // width)
            (a if operand == 'a' else b)[p + offset] = loud(p)
            only = (1 << p) | (rng.getrandbits(32) & upper)
            others = (full ^ (1 << p)) & ~upper | (rng.getrandbits(32) & upper)
            for mask in (only, others, full):
                op = sweep_op(stream, code, sub, m.pack(a, width), m.pack(b, width), mask)
                expected = m.execute(dict(op), m.Carry())['flags']
                if mask == others or not raises:
                    assert expected == 0, (code, sub, p, mask)
                else:
                    assert expected != 0, (code, sub, p, mask)
                stream.emit(op, 0)

    # segmented fp ops over one segment that ends in the last lane, so the
    # carry stays empty; the end lane is enabled in every mask
    stream.emit(stream.segclr(), 0)
    for code in m.SEG_OPS:
        for typ, n, width, one, snan in ((2, 32, 16, ONE16, SNAN16), (3, 16, 32, ONE32, SNAN32)):
            end = 1 << (n - 1)
            upper = 0 if n == 32 else full ^ 0xFFFF
            for p in range(n - 1):
                a = [one] * (512 // width)
                a[p] = snan
                only = (1 << p) | end | (rng.getrandbits(32) & upper)
                others = (full ^ (1 << p)) & ~upper | (rng.getrandbits(32) & upper)
                for mask in (only, others, full):
                    op = sweep_op(stream, code, typ, m.pack(a, width), 0, mask, end)
                    expected = m.execute(dict(op), m.Carry())['flags']
                    assert (expected == 0) == (mask == others), (code, typ, p, mask)
                    stream.emit(op, 0)
    stream.emit(stream.segclr(), 0)


# LANE REPLAYS
# Random flag-raising ops whose lanes raise different flags are issued again,
# once for each enabled lane with that lane alone enabled, so the flags of
# every such lane are checked on their own.

LANE_FLAG_OPS = (m.A_FCMP_H, m.A_FCMP_S, m.A_FMIN, m.A_FMAX, m.A_CVT)


def lane_replays(stream, rng, ops, limit):
    replayed = 0
    for op in ops:
        if replayed == limit:
            break
        res = m.execute(dict(op), m.Carry())
        lane_flags = res.get('lane_flags', [])
        enabled = [i for i in range(len(lane_flags)) if op['mask'] >> i & 1]
        if len({lane_flags[i] for i in enabled}) < 2:
            continue
        upper = 0 if len(lane_flags) == 32 else 0xFFFF0000
        for i in enabled:
            again = stream.next_op()
            tag = again['tag']
            again.update(op)
            again['tag'] = tag
            again['mask'] = 1 << i | (rng.getrandbits(32) & upper)
            assert m.execute(dict(again), m.Carry())['flags'] == lane_flags[i]
            stream.emit(again, 0)
        replayed += 1
    return replayed


# EDGE OPERANDS
# Every ordered pair of the special values through the compare, minimum,
# maximum, abs and neg ops, in both element sizes, once with every lane
# enabled and once under a random mask.

def pair_vectors(table, width):
    n = 512 // width
    pairs = [(x, y) for x in table for y in table]
    out = []
    for start in range(0, len(pairs), n):
        chunk = [pairs[(start + i) % len(pairs)] for i in range(n)]
        out.append((m.pack([x for x, _ in chunk], width), m.pack([y for _, y in chunk], width)))
    return out


def edge_pairs(stream, rng):
    fp = {16: pair_vectors(SPECIAL16, 16), 32: pair_vectors(SPECIAL32, 32)}
    ints = {16: pair_vectors(INT16, 16), 32: pair_vectors(INT32, 32)}
    for mask in (0xFFFFFFFF, rng.getrandbits(32)):
        for width in (16, 32):
            wide = int(width == 32)
            for a, b in fp[width]:
                for cond in range(5):
                    stream.emit(sweep_op(stream, m.A_FCMP_S if wide else m.A_FCMP_H, cond, a, b, mask), 0)
                for code in (m.A_FMIN, m.A_FMAX):
                    stream.emit(sweep_op(stream, code, wide, a, b, mask), 0)
            for a, b in fp[width][:2]:
                for code in (m.A_FABS, m.A_FNEG):
                    stream.emit(sweep_op(stream, code, wide, a, b, mask), 0)
            for a, b in ints[width]:
                for cond in range(4):
                    stream.emit(sweep_op(stream, m.A_ICMP_S if wide else m.A_ICMP_H, cond, a, b, mask), 0)
                for code in (m.A_IMIN, m.A_IMAX):
                    stream.emit(sweep_op(stream, code, wide, a, b, mask), 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--ops', type=int, default=3000)
    parser.add_argument('--ctx-rounds', type=int, default=24)
    parser.add_argument('--replays', type=int, default=150)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', default='.')
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stream = Stream(rng)

    burst = 0            # segmented ops still to come, chained through the carry
    flag_ops = []
    for _ in range(args.ops):
        op = stream.next_op()
        if burst:
            # a run of one element type, chained through the carry
            while op['code'] not in m.SEG_OPS or op['sub'] & 3 != stream.carry_type:
                op = make_op(rng, op['tag'])
            if rng.random() < 0.4:
                op['pb'] = 0
            burst -= 1
        elif op['code'] in m.SEG_OPS and rng.random() < 0.3:
            burst = rng.randint(2, 8)
        if op['code'] in LANE_FLAG_OPS:
            flag_ops.append(dict(op))
        stream.emit(op, (not burst and rng.random() < 0.3) * rng.randint(0, 3))
    replayed = lane_replays(stream, rng, flag_ops, args.replays)
    lane_sweeps(stream, rng)
    edge_pairs(stream, rng)
    stream.context_rounds(args.ctx_rounds)

    stream.events.sort(key=lambda e: (e[0], e[1]))
    with open(f'{args.out}/stim.hex', 'w') as f:
        for s in stream.stim:
            f.write(' '.join(f'{x:x}' for x in s) + '\n')
    with open(f'{args.out}/expect.hex', 'w') as f:
        for e in stream.events:
            f.write(' '.join(f'{x:x}' for x in e) + '\n')
    with open(f'{args.out}/ctx.hex', 'w') as f:
        for c in stream.ctx:
            f.write(' '.join(f'{x:x}' for x in c) + '\n')
    print(f'{len(stream.stim)} ops, {len(stream.events)} expected writes, '
          f'{len(stream.ctx)} context requests, {replayed} ops replayed lane by lane, last cycle {stream.cycle}')


if __name__ == '__main__':
    main()
