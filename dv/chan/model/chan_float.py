#!/usr/bin/env python3
"""Floating-point measurements of the channelizer from the RTL's dumped output.

The script writes input beats, runs the stream harness (dv/chan/float/) through the command
given with --sim, and reads back every output beat. It measures per channel the passband
ripple over +-8 MHz, the rejection of every tone that folds onto the passband from 32 MHz
away or more, and the arithmetic noise ahead of the final rounding against a floating-point
model of the same filter. It also checks the orientation and the A/2 scaling. Each figure is
printed with its limit, and the exit code is 1 if any limit is missed."""
import argparse
import subprocess
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import chan_tables  # noqa: E402

FS_MHZ = 1280.0
CHANNEL_MHZ = 20.0
OUT_RATE_MHZ = 40.0
CHANNELS = 32
LANES = 16
GROUP_BEATS = 16
FRAMES_PER_GROUP = 8
FULL_SCALE = 2047

RIPPLE_LIMIT_DB = 0.1
REJECTION_LIMIT_DB = 70.0
NOISE_MARGIN_DB = 10.0
SCALE_TOLERANCE_DB = 0.1

PASSBAND_OFFSETS = [-8.0, -6.0, -4.0, -2.0, -1.0, 1.0, 2.0, 4.0, 6.0, 8.0]
STOPBAND_OFFSETS = [-8.0, -4.0, 0.0, 4.0, 8.0]
SKIP_GROUPS = 2
MEASURE_GROUPS = 6
# Group 0 after the anchor is never whole, so the first sample out of every channel is frame 8
FIRST_SENT_FRAME = 8


def quantize(x):
    """12-bit samples, as Elbeuf-TIADC delivers them in 12.4."""
    return np.clip(np.round(x), -FULL_SCALE - 1, FULL_SCALE)


def tone(freq_mhz, amplitude, count, phase):
    n = np.arange(count)
    return amplitude * np.cos(2 * np.pi * freq_mhz / FS_MHZ * n + phase)


def write_stimulus(path, samples):
    codes = (samples.astype(np.int64) * 16) & 0xFFFF
    with open(path, "w") as out:
        for beat in codes.reshape(-1, LANES):
            out.write("".join(f"{int(code):04x}" for code in beat[::-1]) + "\n")


def read_dump(path):
    """Returns {channel: [(group_first, samples)]} with samples as complex LSB."""
    beats = {c: [] for c in range(CHANNELS)}
    for line in Path(path).read_text().split("\n"):
        if not line.strip():
            continue
        port, dest, user, last, data = line.split()
        word = int(data, 16)
        samples = []
        for j in range(FRAMES_PER_GROUP):
            packed = (word >> (32 * j)) & 0xFFFFFFFF
            i = packed & 0xFFFF
            q = packed >> 16
            i = i - 0x10000 if i & 0x8000 else i
            q = q - 0x10000 if q & 0x8000 else q
            samples.append(complex(i, q) / 16)
        beats[int(dest)].append(np.array(samples))
    return {c: (np.concatenate(v) if v else np.zeros(0, complex)) for c, v in beats.items()}


def check_counts(out, samples, name):
    """Every group after group 0 must come out whole on every channel."""
    groups = len(samples) // (LANES * GROUP_BEATS)
    expected = (groups - 1) * FRAMES_PER_GROUP
    short = [c for c in range(CHANNELS) if len(out[c]) != expected]
    if short:
        raise RuntimeError(f"{name}: channels {short} did not get {expected} samples each")


def run_rtl(sim, work, name, samples):
    stimulus = work / f"{name}.hex"
    dump = work / f"{name}.dump"
    write_stimulus(stimulus, samples)
    command = sim.replace("{stimulus}", str(stimulus)).replace("{dump}", str(dump))
    log = work / f"{name}.log"
    with open(log, "w") as out:
        status = subprocess.run(command, shell=True, stdout=out, stderr=subprocess.STDOUT).returncode
    if status != 0 or not dump.exists():
        raise RuntimeError(f"simulation of {name} failed (exit {status}), see {log}")
    out = read_dump(dump)
    check_counts(out, samples, name)
    return out


def float_channels(samples, first_frame, frames):
    """The specification's filter, transform, orientation and sign in floating point, with the
    quantized coefficients, gain 1. Frame m counts from the first sample, which is the anchor."""
    h = chan_tables.prototype_codes() / 2**chan_tables.COEF_FRAC
    m = np.arange(first_frame, first_frame + frames)
    index = 32 * m[:, None] + 31 - np.arange(256)[None, :]
    branches = (samples[index] * h[None, :]).reshape(len(m), 4, 64).sum(axis=1)
    bins = np.fft.fft(branches, axis=1)[:, :CHANNELS]
    sign = np.where((np.arange(CHANNELS)[None, :] * m[:, None]) % 2 == 1, -1.0, 1.0)
    return sign * np.conj(bins)


def segment_frames(segment, total_frames):
    """Output frames of one stimulus segment that lie wholly inside its own history."""
    first = segment * (SKIP_GROUPS + MEASURE_GROUPS) * FRAMES_PER_GROUP + SKIP_GROUPS * FRAMES_PER_GROUP
    return first, min(MEASURE_GROUPS * FRAMES_PER_GROUP, total_frames - first)


def fit(samples, frames, offsets_mhz):
    """Least-squares amplitudes of complex exponentials at the given output offsets."""
    omega = 2 * np.pi * np.array(offsets_mhz) / OUT_RATE_MHZ
    basis = np.exp(1j * np.outer(frames, omega))
    amplitudes, *_ = np.linalg.lstsq(basis, samples, rcond=None)
    return np.abs(amplitudes)


def alias(offset_mhz):
    return (offset_mhz + OUT_RATE_MHZ / 2) % OUT_RATE_MHZ - OUT_RATE_MHZ / 2


def build_segments(plan, amplitude):
    """plan: list of tone lists (MHz). Each segment holds its tones for SKIP + MEASURE groups."""
    beats = (SKIP_GROUPS + MEASURE_GROUPS) * GROUP_BEATS
    rng = np.random.default_rng(1)
    parts = []
    for tones in plan:
        x = np.zeros(beats * LANES)
        for freq in tones:
            x += tone(freq, amplitude / len(tones), beats * LANES, rng.uniform(0, 2 * np.pi))
        parts.append(quantize(x))
    return np.concatenate(parts)


def components(freq_mhz, channel):
    """Output offsets of the positive and negative parts of a real tone in a channel."""
    centre = channel * CHANNEL_MHZ
    return [freq_mhz - centre, -freq_mhz - centre]


def measure_passband(sim, work, report):
    plan = []
    for offset in PASSBAND_OFFSETS:
        for residue in range(4):
            plan.append([c * CHANNEL_MHZ + offset for c in range(residue, CHANNELS, 4)])
    amplitude = 2000.0
    out = run_rtl(sim, work, "passband", build_segments(plan, amplitude))
    gains = {c: [] for c in range(CHANNELS)}
    for segment, tones in enumerate(plan):
        first, count = segment_frames(segment, len(out[0]) + FIRST_SENT_FRAME)
        frames = np.arange(first, first + count)
        for freq in tones:
            channel = int(round((freq - PASSBAND_OFFSETS[segment // 4]) / CHANNEL_MHZ))
            offsets = [alias(o) for o in components(freq, channel)]
            if abs(offsets[0] - offsets[1]) < 0.5:
                offsets = offsets[:1]
            level = fit(out[channel][first - FIRST_SENT_FRAME:first - FIRST_SENT_FRAME + count], frames, offsets)[0]
            gains[channel].append(level / (amplitude / len(tones) / 2))
    worst = 0.0
    worst_scale = 0.0
    for channel in range(CHANNELS):
        db = 20 * np.log10(np.array(gains[channel]))
        ripple = db.max() - db.min()
        worst = max(worst, ripple)
        worst_scale = max(worst_scale, np.abs(db).max())
        report.append(f"passband channel {channel:2d}: ripple {ripple:.3f} dB, gain {db.min():+.3f} to {db.max():+.3f} dB")
    return worst, worst_scale


def measure_stopband(sim, work, report):
    plan = []
    for centre in range(CHANNELS):
        for offset in STOPBAND_OFFSETS:
            freq = centre * CHANNEL_MHZ + offset
            if 0.5 < freq < FS_MHZ / 2 - 0.5:
                plan.append([freq])
    amplitude = 2000.0
    out = run_rtl(sim, work, "stopband", build_segments(plan, amplitude))
    worst = {c: np.inf for c in range(CHANNELS)}
    for segment, (freq,) in enumerate(plan):
        first, count = segment_frames(segment, len(out[0]) + FIRST_SENT_FRAME)
        frames = np.arange(first, first + count)
        for channel in range(CHANNELS):
            offsets = components(freq, channel)
            # Only channels that every part of the tone reaches from 32 MHz or more
            if min(abs(o) for o in offsets) < 32.0:
                continue
            folded = [alias(o) for o in offsets]
            if max(abs(o) for o in folded) > 8.0 + 1e-9:
                continue
            unique = [folded[0]] if abs(folded[0] - folded[1]) < 0.5 else folded
            level = fit(out[channel][first - FIRST_SENT_FRAME:first - FIRST_SENT_FRAME + count], frames, unique).sum()
            rejection = 20 * np.log10((amplitude / 2) / max(level, 1e-12))
            worst[channel] = min(worst[channel], rejection)
    for channel in range(CHANNELS):
        report.append(f"stopband channel {channel:2d}: worst folded tone {worst[channel]:.1f} dB below A/2")
    return min(worst.values())


def measure_noise(sim, work, report):
    rng = np.random.default_rng(7)
    groups = 72
    count = groups * GROUP_BEATS * LANES
    freqs = rng.uniform(2.0, FS_MHZ / 2 - 2.0, 31)
    x = sum(tone(f, 1.0, count, rng.uniform(0, 2 * np.pi)) for f in freqs)
    x = quantize(x * (0.95 * FULL_SCALE / np.abs(x).max()))
    out = run_rtl(sim, work, "noise", x)
    first = 2 * FRAMES_PER_GROUP
    frames = len(out[0]) + FIRST_SENT_FRAME - first
    reference = float_channels(x, first, frames)
    h = chan_tables.prototype_codes() / 2**chan_tables.COEF_FRAC
    input_noise = (h**2).sum() / 12
    worst_margin = np.inf
    rounding = []
    for channel in range(CHANNELS):
        rtl = out[channel][first - FIRST_SENT_FRAME:]
        ideal = reference[:, channel]
        rounded = (np.floor(ideal.real * 16 + 0.5) + 1j * np.floor(ideal.imag * 16 + 0.5)) / 16
        error_power = np.mean(np.abs(rtl - ideal) ** 2)
        rounding_power = np.mean(np.abs(rounded - ideal) ** 2)
        arithmetic = max(error_power - rounding_power, 1e-12)
        margin = 10 * np.log10(input_noise / arithmetic)
        worst_margin = min(worst_margin, margin)
        rounding.append(rounding_power)
        report.append(f"noise channel {channel:2d}: arithmetic {arithmetic:.2e}, final rounding "
                      f"{rounding_power:.2e} LSB^2, {margin:.1f} dB under the input's {input_noise:.2e}")
    return worst_margin, float(np.mean(rounding)), input_noise


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="harness command with {stimulus} and {dump}")
    parser.add_argument("--out", required=True, help="work folder")
    args = parser.parse_args()
    work = Path(args.out)
    work.mkdir(parents=True, exist_ok=True)

    report = []
    ripple, scale = measure_passband(args.sim, work, report)
    rejection = measure_stopband(args.sim, work, report)
    margin, rounding, input_noise = measure_noise(args.sim, work, report)
    (work / "report.txt").write_text("\n".join(report) + "\n")

    rows = [
        ("passband ripple, worst channel", f"{ripple:.3f} dB", f"<= {RIPPLE_LIMIT_DB} dB", ripple <= RIPPLE_LIMIT_DB),
        ("gain against A/2 in the passband, worst", f"{scale:.3f} dB", f"<= {SCALE_TOLERANCE_DB} dB",
         scale <= SCALE_TOLERANCE_DB),
        ("folded-tone rejection, worst channel", f"{rejection:.1f} dB", f">= {REJECTION_LIMIT_DB} dB",
         rejection >= REJECTION_LIMIT_DB),
        ("arithmetic noise under the input's, worst channel", f"{margin:.1f} dB", f">= {NOISE_MARGIN_DB} dB",
         margin >= NOISE_MARGIN_DB),
        ("final rounding at gain 1.0, mean", f"{rounding:.2e} LSB^2",
         f"reported (input quantization {input_noise:.2e})", True),
    ]
    failed = 0
    for name, value, limit, ok in rows:
        print(f"{name:52s} {value:>16s}  {limit:30s} {'pass' if ok else 'FAIL'}")
        failed += not ok
    print(f"per-channel figures in {work / 'report.txt'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
