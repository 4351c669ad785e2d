import argparse

import numpy as np

ACC_BITS = 40
INT16_MIN = -32768
INT16_MAX = 32767


def load_table(path):
    table = {}
    with open(path) as source:
        lines = [line.split() for line in source if line.strip() and not line.startswith("#")]
    position = 0
    while position < len(lines):
        fields = lines[position]
        if fields[0] == "period" and len(fields) == 2:
            table["period"] = int(fields[1])
            position += 1
        elif fields[0] in ("model", "mask") and len(fields) == 3:
            length, shift = int(fields[1]), int(fields[2])
            taps = [int(line[0]) for line in lines[position + 1:position + 1 + length]
                    if len(line) == 1]
            if len(taps) != length:
                raise ValueError(f"{path}: {fields[0]} table is short")
            if length % 2 == 0 or taps != taps[::-1]:
                raise ValueError(f"{path}: {fields[0]} taps are not symmetric with odd length")
            table[fields[0]] = (np.array(taps, dtype=np.int64), shift)
            position += 1 + length
        else:
            raise ValueError(f"{path}: cannot parse {' '.join(fields)}")
    if set(table) != {"period", "model", "mask"}:
        raise ValueError(f"{path}: missing period, model or mask")
    return table


def wrap(acc):
    half = 1 << (ACC_BITS - 1)
    return ((acc + half) & ((1 << ACC_BITS) - 1)) - half


def readout(acc, shift):
    rounded = acc + (1 << (shift - 1)) if shift > 0 else acc
    return np.clip(rounded >> shift, INT16_MIN, INT16_MAX).astype(np.int64)


def fir(samples, taps, shift, spacing=1):
    samples = np.asarray(samples, dtype=np.int64)
    length = len(taps)
    middle = (length - 1) // 2
    if length % 2 == 0 or np.any(taps != taps[::-1]):
        raise ValueError("taps must be symmetric with odd length")

    # Samples before the first one are zero, as in a cleared buffer.
    history = (length - 1) * spacing
    padded = np.concatenate([np.zeros(history, dtype=np.int64), samples])
    count = len(samples)

    def delayed(tap):
        start = history - tap * spacing
        return padded[start:start + count]

    # Seed with the middle tap
    acc = wrap(delayed(middle) * taps[middle])

    # Symmetric pairs
    for tap in range(middle):
        pair = delayed(tap) + delayed(length - 1 - tap)
        acc = wrap(acc + pair * taps[tap])

    return readout(acc, shift)


def cascade(samples, table):
    model_taps, model_shift = table["model"]
    mask_taps, mask_shift = table["mask"]
    model_out = fir(samples, model_taps, model_shift, table["period"])
    return fir(model_out, mask_taps, mask_shift)


# The top-level kernel test writes its input samples, one a line, and reads back the cascade output.
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("samples")
    parser.add_argument("output")
    args = parser.parse_args()

    table = load_table(args.table)
    samples = np.loadtxt(args.samples, dtype=np.int64, ndmin=1)
    if samples.size == 0 or np.any(samples < INT16_MIN) or np.any(samples > INT16_MAX):
        raise SystemExit(f"{args.samples}: samples must be int16 and at least one")
    np.savetxt(args.output, cascade(samples, table), fmt="%d")


if __name__ == "__main__":
    main()
