#!/usr/bin/env python3
"""Worst and median of the spur figures of make spurs, from the seed rows on stdin."""

import statistics
import sys

COLUMNS = ("image1", "offs1", "image16", "offs16")
POINTS = ("checkpoint", "end")


def main():
    variant = sys.argv[1]
    values = {(point, column): [] for point in POINTS for column in COLUMNS}
    seeds = 0
    for line in sys.stdin:
        fields = line.rstrip("\n").split("\t")
        if len(fields) < 15:
            continue
        seeds += 1
        for p, point in enumerate(POINTS):
            for c, column in enumerate(COLUMNS):
                text = fields[5 + 4 * p + c]
                if text != "-":
                    values[(point, column)].append(float(text))
    if not seeds:
        print(f"spurs: {variant}: no seed finished")
        return 1
    parts = []
    for point in POINTS:
        cells = []
        for column in COLUMNS:
            found = values[(point, column)]
            if found:
                cells.append(f"{column} {max(found):.1f}/{statistics.median(found):.1f}")
            else:
                cells.append(f"{column} -")
        parts.append(f"{point} " + ", ".join(cells))
    print(f"spurs: {variant} worst/median of {seeds} seeds: " + "; ".join(parts))
    return 0


if __name__ == "__main__":
    sys.exit(main())
