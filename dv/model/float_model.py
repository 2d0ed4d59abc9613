#!/usr/bin/env python3
"""Floating-point bound on the corrected output of a dumped datapath run.

The dump holds the variant, the held coefficients and, per beat, the 16 input
samples and the 16 output samples seen on the stream. We recompute the ideal
correction in floating point and fail when any output sample differs from it by
more than the bound (1 LSB by default).

GO:  y = g x - o
GOS: y = v + s dv/dn, v = g x - o, with the derivative taken ideally, in the
     frequency domain, over a contiguous record. The run must keep v inside the
     band the differentiator is specified for (the testbench inverts the
     converter gain and offset for this), and its tones must be periodic in
     the record.
"""

import argparse
import sys

import numpy as np

LANES = 16
SUBADCS = 4
OUT_MAX = 32767 / 16.0
OUT_MIN = -32768 / 16.0


def read_dump(path):
    variant = None
    coef = {}
    beats = {}
    with open(path, encoding="ascii") as dump:
        for number, line in enumerate(dump, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "variant" and len(words) == 2:
                variant = words[1]
            elif words[0] == "coef" and len(words) == 5:
                coef[int(words[1])] = tuple(int(w) for w in words[2:])
            elif words[0] == "beat" and len(words) == 2 + 2 * LANES:
                values = [int(w) for w in words[2:]]
                beats[int(words[1])] = (values[:LANES], values[LANES:])
            else:
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
    if variant not in ("gos", "go"):
        raise ValueError(f"{path}: no variant line")
    if sorted(coef) != list(range(SUBADCS)):
        raise ValueError(f"{path}: coefficients of sub-converters {sorted(coef)}")
    if not beats:
        raise ValueError(f"{path}: no beats")
    return variant, coef, beats


def longest_run(beats):
    numbers = sorted(beats)
    best = (numbers[0], 1)
    start = numbers[0]
    length = 1
    for previous, current in zip(numbers, numbers[1:]):
        if current == previous + 1:
            length += 1
        else:
            start, length = current, 1
        if length > best[1]:
            best = (start, length)
    return best


def ideal_derivative(v):
    """Derivative per sample of a periodic record, by the FFT."""
    n = len(v)
    spectrum = np.fft.rfft(v)
    w = 2.0 * np.pi * np.arange(len(spectrum)) / n
    derivative = 1j * w * spectrum
    if n % 2 == 0:
        derivative[-1] = 0.0
    return np.fft.irfft(derivative, n)


def check(path, bound, record, edge):
    variant, coef, beats = read_dump(path)
    gain = np.array([coef[k][0] / 2.0**20 for k in range(SUBADCS)])
    offset = np.array([coef[k][1] / 2.0**9 for k in range(SUBADCS)])
    skew = np.array([coef[k][2] / 2.0**20 for k in range(SUBADCS)])

    first, length = longest_run(beats)
    if variant == "gos":
        if length * LANES < record:
            print(f"FAIL: longest contiguous run is {length} beats, the record needs {record // LANES}")
            return 1
        length = record // LANES
    numbers = range(first, first + length)
    x = np.array([beats[n][0] for n in numbers], dtype=float).reshape(-1)
    y = np.array([beats[n][1] for n in numbers], dtype=float).reshape(-1) / 16.0
    subadc = np.arange(len(x)) % SUBADCS

    v = gain[subadc] * x - offset[subadc]
    if variant == "gos":
        ideal = v + skew[subadc] * ideal_derivative(v)
        keep = slice(edge, len(x) - edge)
    else:
        ideal = v
        keep = slice(0, len(x))
    ideal = np.clip(ideal, OUT_MIN, OUT_MAX)

    error = (y - ideal)[keep]
    worst = int(np.argmax(np.abs(error)))
    print(
        f"{variant}: {error.size} samples from beat {first}, error max {np.max(np.abs(error)):.4f} LSB "
        f"at sample {worst + keep.start}, rms {np.sqrt(np.mean(error**2)):.4f} LSB, mean {np.mean(error):+.4f} LSB"
    )
    print(f"gain {gain}, offset {offset} LSB, skew {skew} Ts")
    if not np.all(np.isfinite(error)) or np.max(np.abs(error)) > bound:
        print(f"FAIL: error above {bound} LSB")
        return 1
    print("PASS")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump")
    parser.add_argument("--bound", type=float, default=1.0, help="LSB")
    parser.add_argument("--record", type=int, default=16384, help="samples, GOS only")
    parser.add_argument("--edge", type=int, default=32, help="samples left out at each end, GOS only")
    args = parser.parse_args()
    try:
        return check(args.dump, args.bound, args.record, args.edge)
    except (OSError, ValueError) as error:
        print(f"FAIL: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
