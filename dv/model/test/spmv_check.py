import sys
from fractions import Fraction

import numpy as np
from scipy.sparse import csr_matrix

U = 2.0 ** -11


def gamma(m):
    return m * U / (1 - m * U)


def halves(line):
    return np.array([int(t) for t in line.split()], dtype=np.uint16).view(np.float16).astype(np.float64)


def to_f32(value, mode):
    """Rounds an exact Fraction once to binary32 (normal range) in a rounding mode."""
    if value == 0:
        return 0
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    scaled = magnitude / Fraction(2) ** (exponent - 23)
    q = scaled.numerator // scaled.denominator
    rest = scaled - q
    half = Fraction(1, 2)
    if mode == 0:
        up = rest > half or (rest == half and q % 2 == 1)
    elif mode == 1:
        up = False
    elif mode == 2:
        up = sign == 1 and rest > 0
    elif mode == 3:
        up = sign == 0 and rest > 0
    else:
        up = rest >= half
    if up:
        q += 1
    if q == 1 << 24:
        q >>= 1
        exponent += 1
    assert -126 <= exponent <= 127
    return sign << 31 | (exponent + 127) << 23 | (q - (1 << 23))


def jtj_order(shape):
    low, high = (0, 8) if shape == 0 else (0, 5) if shape == 1 else (6, 8)
    order = [("JtJ", i, j) for i in range(low, high + 1) for j in range(i, high + 1)]
    return order + [("Jtr", i, None) for i in range(low, high + 1)]


def check_spmv(lines):
    rows, columns = (int(t) for t in lines[0].split())
    pointer = np.array([int(t) for t in lines[1].split()])
    column = np.array([int(t) for t in lines[2].split()])
    value = halves(lines[3])
    x = halves(lines[4])
    y = halves(lines[5])
    matrix = csr_matrix((value, column, pointer), shape=(rows, columns))
    exact = matrix @ x
    magnitude = abs(matrix) @ abs(x)
    failures = 0
    worst = 0.0
    for r in range(rows):
        begin, end = pointer[r], pointer[r + 1]
        if begin == end:
            if y[r] != 0:
                failures += 1
                print(f"FAIL spmv row {r}: empty row stored {y[r]}")
            continue
        chunks = (end - 1) // 32 - begin // 32 + 1
        bound = gamma(1 + 6 * chunks) * magnitude[r]
        error = abs(y[r] - exact[r])
        worst = max(worst, error / bound if bound else 0.0)
        if error > bound:
            failures += 1
            print(f"FAIL spmv row {r}: model {y[r]}, float64 {exact[r]}, error {error} above {bound}")
    print(f"spmv: {rows} rows, {len(column)} nonzeros, worst error {worst:.3f} of the bound, {failures} failed")
    return failures


def check_jacc(lines):
    failures = 0
    blocks = 0
    index = 0
    while index < len(lines):
        shape, mode, count = (int(t) for t in lines[index].split())
        rows = [halves(lines[index + 1 + k]) for k in range(count)]
        seen = [int(t, 16) for t in lines[index + 1 + count].split()]
        index += count + 2
        blocks += 1
        jtj = [[Fraction(0)] * 9 for _ in range(9)]
        jtr = [Fraction(0)] * 9
        for row in rows:
            entries = [Fraction(float(v)) for v in row]
            for i in range(9):
                for j in range(i, 9):
                    jtj[i][j] += entries[i] * entries[j]
                jtr[i] += entries[i] * entries[9]
        want = []
        for kind, i, j in jtj_order(shape):
            want.append(to_f32(jtj[i][j] if kind == "JtJ" else jtr[i], mode))
        want += [0] * (len(seen) - len(want))
        for position, (a, b) in enumerate(zip(want, seen)):
            if a != b:
                failures += 1
                print(f"FAIL jacc block {blocks} shape {shape} mode {mode} value {position}: exact {a:08x}, model {b:08x}")
    print(f"jacc: {blocks} blocks against exact sums, {failures} failed")
    return failures


def main():
    jacc_only = sys.argv[1] == "--jacc"
    with open(sys.argv[-1]) as handle:
        lines = handle.read().splitlines()
    if jacc_only:
        sys.exit(1 if check_jacc(lines) or not lines else 0)
    failures = check_spmv(lines[:6])
    if len(lines) > 6:
        failures += check_jacc(lines[6:])
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
