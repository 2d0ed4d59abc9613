#!/usr/bin/env python3
"""Interleaving spurs of a dumped output record on a 16,384-point FFT.

The dump holds one output beat per line, 16 signed integers in 12.4 (the raw
stream value), lane 0 first. Lines starting with # are comments, and a
"# records N" line says how many consecutive records of 1,024 beats it holds
(one if absent). Each record is 16,384 contiguous samples, so the tones must
sit on bins of the record (no window is applied). The figure is measured on
the first record alone and on the coherent average of all records, which
lowers the noise in every bin and leaves the spurs as they are; the averaged
figure is the one held to the limit.

An image spur sits at k fs/4 +- f of a tone and is measured against that
tone. An offset spur sits at fs/4 or fs/2 and is measured against the total
power of the tones. DC is reported but is not an interleaving spur.
"""

import argparse
import sys

import numpy as np

LANES = 16
SUBADCS = 4
FFT_POINTS = 16384
BEATS = FFT_POINTS // LANES
OUT_SCALE = 16.0


class DumpError(Exception):
    pass


def read_dump(path, records=None):
    """Samples of the dump as an array of records x 16,384, and the record count."""
    rows = []
    with open(path, encoding="ascii") as dump:
        for number, line in enumerate(dump, 1):
            text = line.strip()
            if not text:
                continue
            if text.startswith("#"):
                words = text[1:].split()
                if records is None and len(words) == 2 and words[0] == "records":
                    records = int(words[1])
                continue
            words = text.split()
            if len(words) != LANES:
                raise DumpError(f"{path}:{number}: expected {LANES} samples, found {len(words)}")
            try:
                values = [int(word, 10) for word in words]
            except ValueError:
                raise DumpError(f"{path}:{number}: not a decimal integer: '{text}'") from None
            if any(value < -32768 or value > 32767 for value in values):
                raise DumpError(f"{path}:{number}: sample outside 16-bit range")
            rows.append(values)
    records = records or 1
    beats = records * BEATS
    if len(rows) < beats:
        raise DumpError(f"{path}: {len(rows)} beats, {records} records need {beats}")
    samples = np.array(rows[:beats], dtype=np.float64).reshape(records, FFT_POINTS)
    return samples / OUT_SCALE


def bin_power(samples):
    """One-sided power per bin, in LSB^2, so a sine of amplitude A reads A^2/2."""
    points = samples.size
    spectrum = np.fft.rfft(samples)
    power = 2.0 * np.abs(spectrum) ** 2 / points**2
    power[0] /= 2.0
    power[-1] /= 2.0
    return power


def fold(index, points=FFT_POINTS):
    index %= points
    return points - index if index > points // 2 else index


def image_bins(tone, points=FFT_POINTS):
    quarter = points // SUBADCS
    bins = set()
    for k in range(1, SUBADCS):
        bins.add(fold(k * quarter + tone, points))
        bins.add(fold(k * quarter - tone, points))
    return sorted(bins)


def find_tones(power, below_db=20.0):
    """Bins within below_db of the strongest bin, DC and the offset bins left out."""
    points = 2 * (power.size - 1)
    quarter = points // SUBADCS
    candidates = power.copy()
    candidates[[0, quarter, 2 * quarter]] = 0.0
    floor = candidates.max() * 10.0 ** (-below_db / 10.0)
    return [int(b) for b in np.nonzero(candidates >= floor)[0]]


def measure(samples, tones=None):
    """Worst image and offset spurs in dBc, with the bins that set them."""
    if samples.size != FFT_POINTS:
        raise DumpError(f"record of {samples.size} samples, expected {FFT_POINTS}")
    power = bin_power(samples)
    quarter = FFT_POINTS // SUBADCS
    if tones is None:
        tones = find_tones(power)
    if not tones:
        raise DumpError("no tone found")
    tone_set = set(tones)
    offset_bins = {0, quarter, 2 * quarter}
    signal = sum(power[b] for b in tones)

    images = []
    skipped = []
    for tone in tones:
        for spur in image_bins(tone):
            if spur in tone_set or spur in offset_bins:
                skipped.append((tone, spur))
                continue
            images.append((10.0 * np.log10(max(power[spur], 1e-30) / power[tone]), spur, tone))
    offsets = [(10.0 * np.log10(max(power[b], 1e-30) / signal), b) for b in (quarter, 2 * quarter)]
    dc = 10.0 * np.log10(max(power[0], 1e-30) / signal)
    worst_image = max(images) if images else None
    worst_offset = max(offsets)
    return {
        "tones": tones,
        "image": worst_image,
        "offset": worst_offset,
        "dc": dc,
        "skipped": skipped,
        "signal_dbfs": 10.0 * np.log10(signal / (2048.0**2 / 2.0)),
    }


def worst(result):
    figures = [result["offset"][0]]
    if result["image"] is not None:
        figures.append(result["image"][0])
    return max(figures)


def report(result, label, out=sys.stdout):
    print(f"{label}: tones {len(result['tones'])}, signal {result['signal_dbfs']:.1f} dBFS",
          file=out)
    if result["image"] is not None:
        level, spur, tone = result["image"]
        print(f"{label}: worst image spur: {level:.1f} dBc at bin {spur} (tone at bin {tone})",
              file=out)
    level, spur = result["offset"]
    print(f"{label}: worst offset spur: {level:.1f} dBc at bin {spur}", file=out)
    print(f"{label}: dc: {result['dc']:.1f} dBc (not an interleaving spur)", file=out)
    for tone, spur in result["skipped"]:
        print(f"not measured: image bin {spur} of tone {tone} falls on a tone or offset bin",
              file=out)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="output dump, one beat of 16 raw 12.4 samples per line")
    parser.add_argument("--limit", type=float, required=True,
                        help="worst spur allowed, in dBc (for example -66)")
    parser.add_argument("--tones", help="comma-separated tone bins; found from the spectrum if left out")
    parser.add_argument("--records", type=int,
                        help="records to average; from the dump's header if left out, else 1")
    args = parser.parse_args()

    try:
        records = read_dump(args.dump, args.records)
        tones = [int(word) for word in args.tones.split(",")] if args.tones else None
        if tones and any(t <= 0 or t >= FFT_POINTS // 2 for t in tones):
            raise DumpError("tone bins must lie strictly between DC and fs/2")
        single = measure(records[0], tones)
        averaged = measure(records.mean(axis=0), tones or single["tones"])
    except (DumpError, OSError, ValueError) as error:
        print(f"spur: {error}", file=sys.stderr)
        return 2

    count = records.shape[0]
    report(single, "one record")
    report(averaged, f"average of {count}")
    if single["image"] is None or averaged["image"] is None:
        print("spur: no image bin could be measured", file=sys.stderr)
        return 2
    print(f"single-record spur: {worst(single):.1f} dBc")
    figure = worst(averaged)
    verdict = "PASS" if figure <= args.limit else "FAIL"
    print(f"worst interleaving spur: {figure:.1f} dBc over {count} records, "
          f"limit {args.limit:.1f} dBc: {verdict}")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
