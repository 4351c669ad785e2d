#!/usr/bin/env python3
import argparse
import sys

import numpy as np
import scipy.signal

from frm_model import ACC_BITS, INT16_MAX, INT16_MIN, cascade, fir, load_table

# SPECIFICATION
PASS_EDGE = 0.045                      # radians / pi
STOP_EDGE = 0.05
PASS_RIPPLE = 1e-3
STOP_RIPPLE = 1e-4

FFT_POINTS = 1 << 19
SIGNAL_LENGTH = 20000
SEED = 1


def upsample(taps, period):
    sparse = np.zeros((len(taps) - 1) * period + 1, dtype=taps.dtype)
    sparse[::period] = taps
    return sparse


def cascade_response(table):
    model_taps, model_shift = table["model"]
    mask_taps, mask_shift = table["mask"]
    impulse = np.convolve(upsample(model_taps, table["period"]) / 2.0 ** model_shift,
                          mask_taps / 2.0 ** mask_shift)
    response = np.abs(np.fft.rfft(impulse, FFT_POINTS))
    freq = np.arange(len(response)) * 2.0 / FFT_POINTS
    edges = np.pi * np.array([PASS_EDGE, STOP_EDGE])
    at_edges = np.abs(np.exp(-1j * np.outer(edges, np.arange(len(impulse)))) @ impulse)
    pass_dev = max(np.max(np.abs(response[freq <= PASS_EDGE] - 1)), abs(at_edges[0] - 1))
    stop_peak = max(np.max(response[freq >= STOP_EDGE]), at_edges[1])
    return pass_dev, stop_peak


def direct_stage(samples, taps, shift, period):
    acc = np.convolve(samples.astype(np.int64), upsample(taps, period))[:len(samples)]
    if np.max(np.abs(acc)) >= 1 << (ACC_BITS - 1):
        raise ValueError("accumulator range exceeded, direct form no longer matches")
    return np.clip((acc + (1 << (shift - 1))) >> shift, INT16_MIN, INT16_MAX), acc


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    args = parser.parse_args()
    try:
        table = load_table(args.table)
    except (OSError, ValueError) as error:
        print(f"FAIL table: {error}")
        return 1
    period = table["period"]
    model_taps, model_shift = table["model"]
    mask_taps, mask_shift = table["mask"]
    failures = []

    def verdict(name, ok, text):
        print(f"{'PASS' if ok else 'FAIL'} {name}: {text}")
        if not ok:
            failures.append(name)

    print(f"model filter {len(model_taps)} taps, shift {model_shift}, period {period}")
    print(f"mask filter {len(mask_taps)} taps, shift {mask_shift}")

    # CASCADE RESPONSE
    pass_dev, stop_peak = cascade_response(table)
    verdict("passband", pass_dev <= PASS_RIPPLE,
            f"deviation {pass_dev:.4e} (limit {PASS_RIPPLE:.0e}) up to {PASS_EDGE} pi")
    verdict("stopband", stop_peak <= STOP_RIPPLE,
            f"peak {stop_peak:.4e} ({20 * np.log10(stop_peak):.1f} dB, limit {STOP_RIPPLE:.0e}) "
            f"from {STOP_EDGE} pi")

    rng = np.random.default_rng(SEED)

    # STAGES AGAINST DIRECT CONVOLUTION
    # Full-scale noise, then a stretch matched to the taps' signs to force saturation.
    for name, taps, shift, spacing in (("model stage", model_taps, model_shift, period),
                                       ("mask stage", mask_taps, mask_shift, 1)):
        worst = np.where(upsample(taps, spacing)[::-1] >= 0, INT16_MAX, INT16_MIN)
        samples = np.concatenate([rng.integers(INT16_MIN, INT16_MAX + 1, SIGNAL_LENGTH), worst])
        expected, acc = direct_stage(samples, taps, shift, spacing)
        got = fir(samples, taps, shift, spacing)
        saturated = int(np.sum(np.abs(acc) >= (INT16_MAX + 1) << shift))
        verdict(name, np.array_equal(got, expected) and saturated > 0,
                f"{int(np.sum(got != expected))} mismatches in {len(samples)} outputs, "
                f"{saturated} saturated")

    # CASCADE AGAINST FLOAT
    # The amplitude keeps both stages out of saturation, so the error is only the two roundings.
    model_gain = np.sum(np.abs(model_taps)) / 2.0 ** model_shift
    mask_gain = np.sum(np.abs(mask_taps)) / 2.0 ** mask_shift
    amplitude = int((INT16_MAX - 1) / (model_gain * max(mask_gain, 1.0)))
    samples = rng.integers(-amplitude, amplitude + 1, SIGNAL_LENGTH)
    reference = scipy.signal.lfilter(upsample(model_taps, period) / 2.0 ** model_shift, 1.0,
                                     samples.astype(float))
    reference = scipy.signal.lfilter(mask_taps / 2.0 ** mask_shift, 1.0, reference)
    error = cascade(samples, table) - reference
    bound = 0.5 * mask_gain + 0.5 + 1e-6
    expected_rms = np.sqrt((np.sum((mask_taps / 2.0 ** mask_shift) ** 2) + 1) / 12)
    rms = np.sqrt(np.mean(error ** 2))
    verdict("cascade peak error", np.max(np.abs(error)) <= bound,
            f"{np.max(np.abs(error)):.3f} LSB (bound {bound:.3f}), amplitude {amplitude}")
    verdict("cascade rms error", abs(rms / expected_rms - 1) <= 0.2,
            f"{rms:.4f} LSB (expected {expected_rms:.4f})")

    if failures:
        print(f"FAIL {len(failures)} checks")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
