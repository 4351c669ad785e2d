"""Reference model of the ALU slot, following the interface specification.

Floating-point arithmetic comes from softfloatpy (Berkeley SoftFloat).
"""

import softfloatpy as sf

LANES16 = 32
LANES32 = 16
MASK16 = 0xFFFF
MASK32 = 0xFFFFFFFF

# opcodes
A_AND, A_OR, A_XOR, A_ANDN = 0x01, 0x02, 0x03, 0x04
A_ADD, A_SUB = 0x05, 0x06
A_SLL, A_SRL, A_SRA, A_SLLI, A_SRLI, A_SRAI = 0x07, 0x08, 0x09, 0x0A, 0x0B, 0x0C
A_MOV, A_BCAST, A_EXTRACT = 0x0D, 0x0E, 0x0F
A_PAND, A_POR, A_PXOR, A_PANDN, A_PFROMS, A_PTOS = 0x10, 0x11, 0x12, 0x13, 0x14, 0x15
A_FCMP_H, A_FCMP_S, A_ICMP_H, A_ICMP_S = 0x18, 0x19, 0x1A, 0x1B
A_FMIN, A_FMAX, A_IMIN, A_IMAX, A_FABS, A_FNEG = 0x1C, 0x1D, 0x1E, 0x1F, 0x20, 0x21
A_CVT = 0x22
A_PERM, A_BLANE, A_ROT, A_SLIDE = 0x28, 0x29, 0x2A, 0x2B
A_ZIPLO, A_ZIPHI, A_UNZIPE, A_UNZIPO = 0x2C, 0x2D, 0x2E, 0x2F
A_SEGSUM, A_SEGMIN, A_SEGMAX, A_SEGCLR = 0x30, 0x31, 0x32, 0x33

SEG_OPS = (A_SEGSUM, A_SEGMIN, A_SEGMAX)

# fflags_t packs {nv, of, uf, nx} from bit 3 down to bit 0
NV, OF, UF, NX = 8, 4, 2, 1

QNAN16 = 0x7E00
QNAN32 = 0x7FC00000

ROUNDING = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
            sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]


# Fewest bundles from a segmented op to the next one that reads a carry it left non-empty
CARRY_LATENCY = 3


def latency(code, sub):
    """Latency class of an op in bundles, from the specification's latency table."""
    if code in SEG_OPS:
        return 16
    if code == A_CVT:
        return 4
    if code in (A_EXTRACT,) or 0x18 <= code <= 0x21 or 0x28 <= code <= 0x2F:
        return 3
    return 2


def lane(v, i, width):
    return (v >> (width * i)) & ((1 << width) - 1)


def pack(values, width):
    out = 0
    for i, x in enumerate(values):
        out |= (x & ((1 << width) - 1)) << (width * i)
    return out


def signed(x, width):
    return x - (1 << width) if x >> (width - 1) else x


def element_lanes(bits):
    out = 0
    for j in range(LANES32):
        if bits >> j & 1:
            out |= 3 << (2 * j)
    return out


# FLOATING POINT THROUGH SOFTFLOAT

def rounding(rmode):
    return ROUNDING[rmode] if rmode < 5 else ROUNDING[0]


def start(rmode):
    sf.set_rounding_mode(rounding(rmode))
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    sf.set_exception_flags(0)


def flags():
    raw = int(sf.get_exception_flags())
    out = 0
    if raw & int(sf.ExceptionFlag.INVALID):
        out |= NV
    if raw & int(sf.ExceptionFlag.OVERFLOW):
        out |= OF
    if raw & int(sf.ExceptionFlag.UNDERFLOW):
        out |= UF
    if raw & int(sf.ExceptionFlag.INEXACT):
        out |= NX
    return out


def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, 'big'))


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, 'big'))


def bits_of(x):
    return int.from_bytes(x.to_bytes(), 'big')


def is_nan(bits, width):
    e, m = (5, 10) if width == 16 else (8, 23)
    return (bits >> m) & ((1 << e) - 1) == (1 << e) - 1 and bits & ((1 << m) - 1) != 0


def is_snan(bits, width):
    m = 10 if width == 16 else 23
    return is_nan(bits, width) and not (bits >> (m - 1)) & 1


def canonical(bits, width):
    if is_nan(bits, width):
        return QNAN16 if width == 16 else QNAN32
    return bits


def fp_add(x, y, width, rmode):
    """One rounded add with its flags."""
    start(rmode)
    if width == 16:
        r = bits_of(sf.f16_add(f16(x), f16(y)))
    else:
        r = bits_of(sf.f32_add(f32(x), f32(y)))
    return canonical(r, width), flags()


def fp_less_total(x, y, width):
    """x below y for non-NaN values, with -0 below +0."""
    sx, sy = x >> (width - 1), y >> (width - 1)
    if sx != sy:
        return sx == 1
    start(0)
    lt = sf.f16_lt_quiet(f16(x), f16(y)) if width == 16 else sf.f32_lt_quiet(f32(x), f32(y))
    return bool(lt)


def fp_minmax(x, y, width, want_max):
    """IEEE 754-2019 minimumNumber or maximumNumber with its invalid flag."""
    nv = NV if (is_snan(x, width) or is_snan(y, width)) else 0
    xn, yn = is_nan(x, width), is_nan(y, width)
    if xn and yn:
        return (QNAN16 if width == 16 else QNAN32), nv
    if xn:
        return y, nv
    if yn:
        return x, nv
    if fp_less_total(x, y, width):
        lower, upper = x, y
    else:
        lower, upper = y, x
    return (upper if want_max else lower), nv


def fp_compare(x, y, width, cond):
    """Compare result bit and flags, eq/ne/unordered quiet and lt/le signalling."""
    start(0)
    fx, fy = (f16(x), f16(y)) if width == 16 else (f32(x), f32(y))
    mod = sf
    pre = 'f16_' if width == 16 else 'f32_'
    if cond == 0:
        r = getattr(mod, pre + 'eq')(fx, fy)
    elif cond == 1:
        r = not getattr(mod, pre + 'eq')(fx, fy)
    elif cond == 2:
        r = getattr(mod, pre + 'lt')(fx, fy)
    elif cond == 3:
        r = getattr(mod, pre + 'le')(fx, fy)
    else:
        r = is_nan(x, width) or is_nan(y, width)
        if is_snan(x, width) or is_snan(y, width):
            return int(r), NV
        return int(r), 0
    return int(bool(r)), flags()


def f_to_int(x, width, int_w, rmode):
    if is_nan(x, width):
        return (1 << (int_w - 1)) - 1, NV
    start(rmode)
    fx = f16(x) if width == 16 else f32(x)
    value = int(fx.to_i64(rounding(rmode), True).to_int())
    fl = flags()
    low, high = -(1 << (int_w - 1)), (1 << (int_w - 1)) - 1
    if fl & NV or value < low or value > high:
        return (low if x >> (width - 1) else high) & ((1 << int_w) - 1), NV
    return value & ((1 << int_w) - 1), fl


def int_to_f(x, int_w, width, rmode):
    start(rmode)
    v = sf.Int32.from_int(signed(x, int_w))
    r = sf.i32_to_f16(v) if width == 16 else sf.i32_to_f32(v)
    return bits_of(r), flags()


def f16_to_f32(x):
    start(0)
    r = bits_of(sf.f16_to_f32(f16(x)))
    return canonical(r, 32), flags()


def f32_to_f16(x, rmode):
    start(rmode)
    r = bits_of(sf.f32_to_f16(f32(x)))
    return canonical(r, 16), flags()


# SEGMENTED REDUCTIONS

class Carry:
    """The two carry values, first and second, each None when empty."""

    def __init__(self):
        self.first = None
        self.second = None

    def empty(self):
        return self.first is None and self.second is None


def segmented(code, typ, data, enable, ends, rmode, carry):
    """Returns (vector, lane enables, flags) and updates the carry.

    A partial value is None (empty) or a pair of value and the flags of the
    combinations that formed it. The flags reported are those of the values
    reaching a written lane or a carry value that the op leaves.
    """
    wide = typ & 1
    is_fp = typ >> 1
    width = 32 if wide else 16
    n = LANES32 if wide else LANES16
    end = [(ends >> i) & 1 for i in range(n)]

    def combine(lo, hi):
        if lo is None:
            return hi
        if hi is None:
            return lo
        (x, fx), (y, fy) = lo, hi
        if is_fp:
            if code == A_SEGSUM:
                r, f = fp_add(x, y, width, rmode)
            else:
                r, f = fp_minmax(x, y, width, code == A_SEGMAX)
        else:
            sx, sy = signed(x, width), signed(y, width)
            f = 0
            if code == A_SEGSUM:
                r = (x + y) & ((1 << width) - 1)
            elif code == A_SEGMIN:
                r = x if sx < sy else y
            else:
                r = y if sx < sy else x
        return r, fx | fy | f

    # one entry a node: [first end lane or None, head, tail]
    nodes = []
    for i in range(n):
        leaf = (lane(data, i, width), 0) if (enable >> i) & 1 else None
        nodes.append([i if end[i] else None, leaf if end[i] else None, None if end[i] else leaf])
    results = {}
    while len(nodes) > 1:
        upper_level = []
        for lo, hi in zip(nodes[0::2], nodes[1::2]):
            x = combine(lo[2], hi[1] if hi[0] is not None else hi[2])
            if lo[0] is not None and hi[0] is not None:
                results[hi[0]] = x
                upper_level.append([lo[0], lo[1], hi[2]])
            elif hi[0] is not None:
                upper_level.append([hi[0], x, hi[2]])
            elif lo[0] is not None:
                upper_level.append([lo[0], lo[1], x])
            else:
                upper_level.append([None, None, x])
        nodes = upper_level
    first_end, head, tail = nodes[0]

    # carry values keep no flags, they were reported by the op that made them
    def bare(v):
        return None if v is None else (v[0], 0)

    total = 0
    old_first = bare(carry.first)
    old_second = bare(carry.second)
    if first_end is not None:
        results[first_end] = combine(combine(old_first, head), old_second)
        carry.first, carry.second = tail, None
        total |= tail[1] if tail is not None else 0
    else:
        joined = combine(old_first, tail)
        carry.first, carry.second = old_second, joined
        total |= joined[1] if joined is not None else 0

    out = 0
    lanes = 0
    for i in range(n):
        if end[i] and (enable >> i) & 1:
            value, f = results[i]
            out |= value << (width * i)
            lanes |= (3 if wide else 1) << ((2 if wide else 1) * i)
            total |= f
    return out, lanes, total


# WHOLE OPS

def reduce_flags(lane_flags, enables):
    """The op's flags: the OR of the flags of its enabled lanes, lane i under enable bit i."""
    out = 0
    for i, f in enumerate(lane_flags):
        if enables >> i & 1:
            out |= f
    return out


def execute(op, carry):
    """Expected port writes of one op: a dict with any of vrf, preg, sreg, flags.

    Ops that raise flags lane by lane also give lane_flags, the flags of every
    lane whether enabled or not, and flags is reduced from them.
    """
    code, sub = op['code'], op['sub']
    a, b, c = op['a'], op['b'], op['c']
    mask, pa, pb, scalar = op['mask'], op['pa'], op['pb'], op['scalar']
    rmode, vb = op['rmode'], op['vb']
    wide = sub & 1
    width = 32 if wide else 16
    n = LANES32 if wide else LANES16
    lanes = element_lanes(mask) if wide else mask
    res = {}

    def each(fn):
        return pack([fn(lane(a, i, width), lane(b, i, width), i) for i in range(n)], width)

    if code in (A_AND, A_OR, A_XOR, A_ANDN):
        v = {A_AND: a & b, A_OR: a | b, A_XOR: a ^ b,
             A_ANDN: a & ~b & ((1 << 512) - 1)}[code]
        res['vrf'] = (v, lanes)
    elif code in (A_ADD, A_SUB):
        res['vrf'] = (each(lambda x, y, i: x + y if code == A_ADD else x - y), lanes)
    elif A_SLL <= code <= A_SRAI:
        amount = (scalar if code <= A_SRA else vb) % width
        kind = (code - A_SLL) % 3

        def shift(x, y, i):
            if kind == 0:
                return x << amount
            if kind == 1:
                return x >> amount
            return signed(x, width) >> amount
        res['vrf'] = (each(shift), lanes)
    elif code == A_MOV:
        res['vrf'] = (a, lanes)
    elif code == A_BCAST:
        res['vrf'] = (pack([scalar] * n, width), lanes)
    elif code == A_EXTRACT:
        if mask & 1:
            res['sreg'] = lane(a, vb % n, width)
    elif A_PAND <= code <= A_PANDN:
        v = {A_PAND: pa & pb, A_POR: pa | pb, A_PXOR: pa ^ pb, A_PANDN: pa & ~pb & MASK32}[code]
        res['preg'] = (v, mask)
    elif code == A_PFROMS:
        res['preg'] = (scalar, mask)
    elif code == A_PTOS:
        if mask & 1:
            res['sreg'] = pa
    elif code in (A_FCMP_H, A_FCMP_S):
        w = 32 if code == A_FCMP_S else 16
        m = LANES32 if code == A_FCMP_S else LANES16
        v, lane_flags = 0, []
        for i in range(m):
            r, f = fp_compare(lane(a, i, w), lane(b, i, w), w, sub)
            v |= r << i
            lane_flags.append(f)
        res['preg'] = (v, mask & ((1 << m) - 1))
        res['lane_flags'] = lane_flags
    elif code in (A_ICMP_H, A_ICMP_S):
        w = 32 if code == A_ICMP_S else 16
        m = LANES32 if code == A_ICMP_S else LANES16
        v = 0
        for i in range(m):
            x, y = signed(lane(a, i, w), w), signed(lane(b, i, w), w)
            r = [x == y, x != y, x < y, x <= y][sub]
            v |= int(r) << i
        res['preg'] = (v, mask & ((1 << m) - 1))
    elif code in (A_FMIN, A_FMAX):
        out, lane_flags = [], []
        for i in range(n):
            r, f = fp_minmax(lane(a, i, width), lane(b, i, width), width, code == A_FMAX)
            out.append(r)
            lane_flags.append(f)
        res['vrf'] = (pack(out, width), lanes)
        res['lane_flags'] = lane_flags
    elif code in (A_IMIN, A_IMAX):
        def pick(x, y, i):
            below = signed(x, width) < signed(y, width)
            if code == A_IMAX:
                return y if below else x
            return x if below else y
        res['vrf'] = (each(pick), lanes)
    elif code in (A_FABS, A_FNEG):
        top = 1 << (width - 1)
        res['vrf'] = (each(lambda x, y, i: x & ~top if code == A_FABS else x ^ top), lanes)
    elif code == A_CVT:
        out, lane_flags = [], []
        if sub in (0, 1):
            for j in range(LANES32):
                r, f = f16_to_f32(lane(a, j + 16 * sub, 16))
                out.append(r)
                lane_flags.append(f)
            res['vrf'] = (pack(out, 32), element_lanes(mask))
        elif sub == 2:
            for j in range(LANES32):
                r, f = f32_to_f16(lane(a, j, 32), rmode)
                out.append(r)
                lane_flags.append(f)
            res['vrf'] = (pack(out, 16), mask & 0xFFFF)
        elif sub in (3, 4):
            for i in range(LANES16):
                x = lane(a, i, 16)
                r, f = f_to_int(x, 16, 16, rmode) if sub == 3 else int_to_f(x, 16, 16, rmode)
                out.append(r)
                lane_flags.append(f)
            res['vrf'] = (pack(out, 16), mask)
        else:
            for j in range(LANES32):
                x = lane(a, j, 32)
                r, f = f_to_int(x, 32, 32, rmode) if sub == 5 else int_to_f(x, 32, 32, rmode)
                out.append(r)
                lane_flags.append(f)
            res['vrf'] = (pack(out, 32), element_lanes(mask))
        res['lane_flags'] = lane_flags
    elif A_PERM <= code <= A_UNZIPO:
        va = [lane(a, i, 16) for i in range(32)]
        vbv = [lane(b, i, 16) for i in range(32)]
        vc = [lane(c, i, 16) for i in range(32)]
        out = []
        for i in range(32):
            if code == A_PERM:
                out.append(va[vbv[i] % 32])
            elif code == A_BLANE:
                out.append(va[vb])
            elif code == A_ROT:
                out.append(va[(i + vb) % 32])
            elif code == A_SLIDE:
                out.append(va[i + vb] if i + vb < 32 else vc[i + vb - 32])
            elif code in (A_ZIPLO, A_ZIPHI):
                h = 16 if code == A_ZIPHI else 0
                out.append((vbv if i % 2 else va)[i // 2 + h])
            else:
                odd = 1 if code == A_UNZIPO else 0
                evens = va[odd::2] + vbv[odd::2]
                out.append(evens[i])
        res['vrf'] = (pack(out, 16), mask)
    elif code in SEG_OPS:
        typ = sub & 3
        v, ln, fl = segmented(code, typ, a, mask, pb, rmode, carry)
        res['vrf'] = (v, ln)
        if typ >> 1:
            res['flags'] = fl
    elif code == A_SEGCLR:
        carry.first = carry.second = None
    if 'lane_flags' in res:
        res['flags'] = reduce_flags(res['lane_flags'], mask)
    return res
