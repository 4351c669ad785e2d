#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import sys

import numpy as np
import scipy.optimize
import scipy.signal

# SPECIFICATION
PERIOD = 9
PASS_EDGE = 0.045                      # radians / pi
STOP_EDGE = 0.05
PASS_RIPPLE = 1e-3
STOP_RIPPLE = 1e-4

# RIPPLE SPLIT
# The passband deviations of the two filters add in the cascade, so each gets just under half.
# In the stopband one of the two is always in its own stopband while the other stays below
# 1 + its passband ripple, so each filter can take almost the whole stopband ripple.
PASS_BUDGET = 0.49 * PASS_RIPPLE
STOP_BUDGET = 0.99 * STOP_RIPPLE

# COEFFICIENT SCALING
# With Q1.15 the model filter missed its stopband budget at every length searched, because one
# LSB moves its response by up to 6e-5. Each filter therefore gets as many fraction bits as its
# peak tap allows in int16: G peaks near 0.43 and gets 16, F near 0.11 and gets 18.
MODEL_SHIFT = 16
MASK_SHIFT = 18

GRID_DENSITY = 8                       # LP frequencies per coefficient
SEARCH_SPAN = 80                       # extra taps tried beyond the float bound


def filter_edges(name):
    if name == "model":
        return PERIOD * PASS_EDGE, PERIOD * STOP_EDGE
    return PASS_EDGE, 2.0 / PERIOD - STOP_EDGE


def remez_design(length, pass_edge, stop_edge):
    return scipy.signal.remez(length, [0, pass_edge / 2, stop_edge / 2, 0.5], [1, 0],
                              weight=[1 / PASS_BUDGET, 1 / STOP_BUDGET], fs=1.0)


def measure(taps, pass_edge, stop_edge):
    points = 1 << 17
    response = np.abs(np.fft.rfft(taps, 2 * points))
    freq = np.arange(len(response)) / points
    edges = np.pi * np.array([pass_edge, stop_edge])
    at_edges = np.abs(np.exp(-1j * np.outer(edges, np.arange(len(taps)))) @ taps)
    pass_dev = max(np.max(np.abs(response[freq <= pass_edge] - 1)), abs(at_edges[0] - 1))
    stop_peak = max(np.max(response[freq >= stop_edge]), at_edges[1])
    return pass_dev, stop_peak


def meets(pass_dev, stop_peak):
    return pass_dev <= PASS_BUDGET and stop_peak <= STOP_BUDGET


def float_bound(pass_edge, stop_edge):
    length = 11
    while not meets(*measure(remez_design(length, pass_edge, stop_edge), pass_edge, stop_edge)):
        length += 2
    return length


def quantize(length, pass_edge, stop_edge, shift):
    half = (length - 1) // 2
    scale = 2.0 ** shift

    # LP grid
    grid = np.linspace(0, np.pi, GRID_DENSITY * (half + 1))
    pass_freq = np.append(grid[grid < pass_edge * np.pi], pass_edge * np.pi)
    stop_freq = np.insert(grid[grid > stop_edge * np.pi], 0, stop_edge * np.pi)

    def cosine_basis(freq):
        basis = 2 * np.cos(np.outer(freq, np.arange(half + 1)))
        basis[:, 0] = 1
        return basis / scale

    # Rows hold |A - D| / budget <= delta, with A the zero-phase amplitude.
    pass_rows = cosine_basis(pass_freq) / PASS_BUDGET
    stop_rows = cosine_basis(stop_freq) / STOP_BUDGET
    rows = np.vstack([pass_rows, -pass_rows, stop_rows, -stop_rows])
    bound = np.concatenate([np.full(len(pass_freq), 1 / PASS_BUDGET),
                            np.full(len(pass_freq), -1 / PASS_BUDGET),
                            np.zeros(2 * len(stop_freq))])

    def solve(fixed_index, fixed_value):
        free = np.setdiff1d(np.arange(half + 1), fixed_index)
        rhs = bound - rows[:, fixed_index] @ fixed_value
        matrix = np.hstack([rows[:, free], -np.ones((rows.shape[0], 1))])
        cost = np.zeros(len(free) + 1)
        cost[-1] = 1
        result = scipy.optimize.linprog(cost, A_ub=matrix, b_ub=rhs,
                                        bounds=[(None, None)] * len(cost), method="highs")
        if result.status != 0:
            sys.exit(f"design_frm: LP failed at length {length}: {result.message}")
        coeffs = np.zeros(half + 1)
        coeffs[fixed_index] = fixed_value
        coeffs[free] = result.x[:-1]
        return result.x[-1], coeffs

    # Fix coefficients from the tail inward, trying both neighbouring integers and
    # re-optimizing the free ones after each choice.
    coeffs = remez_design(length, pass_edge, stop_edge)[half:] * scale
    fixed_index = np.zeros(0, dtype=int)
    fixed_value = np.zeros(0)
    for index in range(half, -1, -1):
        trial_index = np.append(fixed_index, index)
        best = None
        for value in (np.floor(coeffs[index]), np.ceil(coeffs[index])):
            trial_value = np.append(fixed_value, value)
            if index > 0:
                delta, trial_coeffs = solve(trial_index, trial_value)
            else:
                trial_coeffs = coeffs.copy()
                trial_coeffs[0] = value
                delta = np.max(rows @ trial_coeffs - bound)
            if best is None or delta < best[0]:
                best = (delta, trial_coeffs, value)
        fixed_index = trial_index
        fixed_value = np.append(fixed_value, best[2])
        coeffs = best[1]

    half_taps = np.rint(coeffs).astype(np.int64)
    if np.max(np.abs(half_taps)) > 32767:
        sys.exit(f"design_frm: coefficient overflows int16 at length {length}")
    return np.concatenate([half_taps[:0:-1], half_taps])


def design(name, shift, log):
    pass_edge, stop_edge = filter_edges(name)
    first = float_bound(pass_edge, stop_edge)
    log(f"{name}: float remez meets the budgets from length {first}")

    # Lengths are tried a batch at a time in parallel. Every length is quantized on its own,
    # so the smallest passing one does not depend on the batch size.
    lengths = list(range(first, first + SEARCH_SPAN + 1, 2))
    workers = os.cpu_count() or 1
    with concurrent.futures.ProcessPoolExecutor(workers) as pool:
        for start in range(0, len(lengths), workers):
            batch = lengths[start:start + workers]
            jobs = [pool.submit(quantize, length, pass_edge, stop_edge, shift) for length in batch]
            for length, job in zip(batch, jobs):
                taps = job.result()
                pass_dev, stop_peak = measure(taps / 2.0 ** shift, pass_edge, stop_edge)
                log(f"{name}: length {length} quantized passband {pass_dev:.3e} "
                    f"stopband {stop_peak:.3e}")
                if meets(pass_dev, stop_peak):
                    return taps
    sys.exit(f"design_frm: {name} filter misses the budgets up to length {lengths[-1]}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("output")
    parser.add_argument("--model-shift", type=int, default=MODEL_SHIFT)
    parser.add_argument("--mask-shift", type=int, default=MASK_SHIFT)
    args = parser.parse_args()

    def log(text):
        print(text, flush=True)

    model = design("model", args.model_shift, log)
    mask = design("mask", args.mask_shift, log)

    with open(args.output, "w") as table:
        table.write("# Generated by design_frm.py, do not edit.\n")
        table.write(f"period {PERIOD}\n")
        for name, shift, taps in (("model", args.model_shift, model),
                                  ("mask", args.mask_shift, mask)):
            table.write(f"{name} {len(taps)} {shift}\n")
            table.writelines(f"{tap}\n" for tap in taps)


if __name__ == "__main__":
    main()
