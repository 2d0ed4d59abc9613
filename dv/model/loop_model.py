#!/usr/bin/env python3
"""Beat-level model of the calibration loops, used to choose the loop defaults.

A four-way converter with gain, offset and skew mismatch, noise, 12-bit
quantization and clipping digitizes a periodic multitone. The output is
corrected with the integer arithmetic of the datapath, and the estimator
follows the rules of the specification: per-beat decisions, 256-beat windows,
settling beats after every step sequence, steps with common-mode g_0 and s_0,
clamp, runaway, lock by alternation or by balance block, gear shift and drop.
The health monitor is left out apart from its first gate, because its gate
stays down on this traffic. Every seed runs side by side in numpy arrays.

After the run the coefficients are frozen and the interleaving spurs of 1,024
further output beats are measured on a 16,384-point FFT, as dv/model/spur.py
does for a dumped record.
"""

import argparse
import re
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import spur  # noqa: E402

LANES = 16
SUBADCS = 4
WINDOW_BEATS = 256
FFT_POINTS = spur.FFT_POINTS
RECORD = FFT_POINTS
FULL_SCALE = 2048.0

# Coefficient order of the step sequence: offsets 0..3, gains 0..3, skews 0..3
OFFSET, GAIN, SKEW = 0, 1, 2
TYPE_NAMES = ("offset", "gain", "skew")
COEFS = 12
COEF_TYPE = np.repeat(np.arange(3), SUBADCS)
GAIN_ONE = 1 << 20
CLAMP_LOW = np.array([-32768] * 4 + [985662] * 4 + [-20971] * 4, dtype=np.int64)
CLAMP_HIGH = np.array([32768] * 4 + [1111490] * 4 + [20971] * 4, dtype=np.int64)
IDENTITY = np.array([0] * 4 + [GAIN_ONE] * 4 + [0] * 4, dtype=np.int64)

# Datapath stages from the port to the estimator, and the gate after reset (eight clean short
# windows of 64 beats, the first starting on the third edge, evaluated three edges later)
DATAPATH_STAGES = {"gos": 10, "go": 5}
GATE_BEATS = 2 + 8 * 64 + 3

SAMPLES_2_21 = 1 << 21


def differentiator_taps():
    """H_1..H_K from the table in the specification (doc/diff_table.rst)."""
    table = Path(__file__).resolve().parents[2] / "doc" / "diff_table.rst"
    taps = {}
    for line in table.read_text().splitlines():
        match = re.match(r"^(\d+)\s+(-?\d+)\s+-?\d+\.\d+\s+[-+]2\^", line)
        if match:
            taps[int(match.group(1))] = int(match.group(2))
    if not taps or sorted(taps) != list(range(1, len(taps) + 1)):
        raise SystemExit(f"loop_model: cannot read the tap table from {table}")
    match = re.search(r"d\[j\] = \(D\[j\] \+ 2\^\{(\d+)\}\) \\gg (\d+)", table.read_text())
    shift = int(match.group(2)) if match else 12
    return np.array([taps[m] for m in sorted(taps)], dtype=np.int64), shift


class LoopConfig:
    def __init__(self, acq=(12, 12, 12), track=(16, 16, 18), n_lock=32, bound=4, drop=12,
                 alternation=16, runaway=8, gear_blocks=1):
        self.acq = np.array(acq, dtype=np.int64)
        self.track = np.array(track, dtype=np.int64)
        self.n_lock = n_lock
        self.bound = bound
        self.drop = drop
        self.alternation = alternation
        self.runaway = runaway
        # Passing blocks in a row for one gear step. The specification has 1; larger values are
        # an experiment, not a register field.
        self.gear_blocks = gear_blocks

    def registers(self):
        acq = self.acq[0] | self.acq[1] << 8 | self.acq[2] << 16
        track = self.track[0] | self.track[1] << 8 | self.track[2] << 16
        lock = self.n_lock | self.bound << 8 | self.drop << 16 | self.alternation << 24
        return int(acq), int(track), int(lock)

    def describe(self):
        acq, track, lock = self.registers()
        return (f"LOOP_ACQ 0x{acq:08X} ({'/'.join(map(str, self.acq))}), "
                f"LOOP_TRACK 0x{track:08X} ({'/'.join(map(str, self.track))}), "
                f"LOCK_CFG 0x{lock:08X} (N_lock {self.n_lock}, B {self.bound}, "
                f"drop {self.drop}, alternation {self.alternation}), RUNAWAY_CFG {self.runaway}"
                + (f", EXPERIMENT gear step after {self.gear_blocks} passing blocks in a row"
                   if self.gear_blocks != 1 else ""))


class Converter:
    """Mismatched sub-converters on a multitone.

    While the loops run, each tone sits a random fraction of a bin away from its
    measurement bin, so the signal never repeats. With tones exactly on bins the
    record repeats every 4,096 samples of each sub-converter, the four sub-converters
    then see different amplitude distributions, and the gain and skew loops settle
    on that difference instead of the mismatch. The measurement after the run puts
    the tones back on their bins.
    """

    def __init__(self, seeds, tones=16, peak_dbfs=-6.0, noise_rms=0.5, gain=0.03, offset=48.0,
                 skew=0.01, corner=True, coherent=False):
        self.seeds = len(seeds)
        self.noise_rms = noise_rms
        self.rng = np.random.default_rng(seeds[0] * 7919 + 17)
        self.amplitude = FULL_SCALE * 10.0 ** (peak_dbfs / 20.0) / tones
        self.tone_bins = np.zeros((self.seeds, tones), dtype=np.int64)
        self.tone_freq = np.zeros((self.seeds, tones))
        self.phases = np.zeros((self.seeds, tones))
        self.gain = np.zeros((self.seeds, SUBADCS))
        self.offset = np.zeros((self.seeds, SUBADCS))
        self.skew = np.zeros((self.seeds, SUBADCS))
        for row, seed in enumerate(seeds):
            rng = np.random.default_rng(seed)
            self.tone_bins[row] = pick_tones(rng, tones)
            self.phases[row] = rng.uniform(0.0, 2.0 * np.pi, tones)
            if corner:
                self.gain[row] = gain * mixed_signs(rng)
                self.offset[row] = offset * mixed_signs(rng)
                self.skew[row] = skew * mixed_signs(rng)
            else:
                self.gain[row] = rng.uniform(-gain, gain, SUBADCS)
                self.offset[row] = rng.uniform(-offset, offset, SUBADCS)
                self.skew[row] = rng.uniform(-skew, skew, SUBADCS)
            detune = 0.0 if coherent else rng.uniform(0.1, 0.4, tones) * rng.choice([-1, 1], tones)
            self.tone_freq[row] = (self.tone_bins[row] + detune) / RECORD
        self.length = 0
        self.set_frequencies(self.tone_freq)

    def set_frequencies(self, freq):
        self.tone_freq = np.asarray(freq, dtype=np.float64)
        self.length = 0

    def _tables(self, length):
        # Per-sample rotation of every tone, with each sub-converter's sampling instant
        if self.length == length:
            return
        n = np.arange(length)
        instant = n[None, :] + self.skew[:, n % SUBADCS]
        self.rotation = np.exp(2j * np.pi * self.tone_freq[:, :, None] * instant[:, None, :])
        self.length = length

    def analog(self, first_sample, length):
        self._tables(length)
        start = np.exp(1j * (2.0 * np.pi * np.mod(self.tone_freq * first_sample[:, None], 1.0)
                             + self.phases))
        wave = self.amplitude * np.einsum("st,stn->sn", start, self.rotation).imag
        sub = np.arange(length) % SUBADCS
        return wave * (1.0 + self.gain[:, sub]) + self.offset[:, sub]

    def samples(self, first_beat, beats):
        """Codes and over-range flags of beats first_beat .. first_beat+beats-1, per seed."""
        value = self.analog(first_beat * LANES, beats * LANES)
        if self.noise_rms > 0.0:
            value = value + self.noise_rms * self.rng.standard_normal(value.shape)
        code = np.rint(value)
        over = (code > 2047) | (code < -2048)
        return np.clip(code, -2048, 2047).astype(np.int64), over

    def ideal(self):
        """Centred coefficients that cancel the mismatch, in register units."""
        inverse = 1.0 / (1.0 + self.gain)
        scale = SUBADCS / inverse.sum(axis=1, keepdims=True)
        gain = scale * inverse
        offset = gain * self.offset
        skew = -(self.skew - self.skew.mean(axis=1, keepdims=True))
        return np.concatenate([offset * 512.0, gain * GAIN_ONE, skew * GAIN_ONE], axis=1)


def mixed_signs(rng):
    while True:
        signs = rng.choice([-1.0, 1.0], SUBADCS)
        if signs.min() < 0.0 < signs.max():
            return signs


def pick_tones(rng, tones):
    """Tones on distinct bins in 0.05..0.45 fs whose images land on no tone and no offset bin."""
    low = int(np.ceil(0.05 * RECORD))
    high = int(np.floor(0.45 * RECORD))
    quarter = RECORD // SUBADCS
    chosen = []
    orbits = set()
    while len(chosen) < tones:
        tone = int(rng.integers(low, high + 1))
        residue = tone % quarter
        orbit = min(residue, quarter - residue)
        if orbit < 8 or abs(orbit - quarter // 2) < 8 or any(abs(orbit - o) < 2 for o in orbits):
            continue
        chosen.append(tone)
        orbits.add(orbit)
    return np.array(sorted(chosen), dtype=np.int64)


class Datapath:
    def __init__(self, variant):
        self.gos = variant == "gos"
        self.taps, self.shift = differentiator_taps()
        self.half = len(self.taps)

    def correct(self, code, coef, first, count):
        """Output y (12.4) of samples first .. first+count-1 of the segment."""
        reps = code.shape[1] // SUBADCS
        gain_dp = (coef[:, 4:8] + 16) >> 5
        offset = coef[:, 0:4]
        v = (code * np.tile(gain_dp, reps) - np.tile(offset, reps) * 64 + 1024) >> 11
        if not self.gos:
            return np.clip(v[:, first:first + count], -32768, 32767)
        total = np.zeros((code.shape[0], count), dtype=np.int64)
        for m, tap in enumerate(self.taps, 1):
            total += tap * (v[:, first + m:first + m + count] - v[:, first - m:first - m + count])
        d = (total + (1 << (self.shift - 1))) >> self.shift
        skew_dp = (coef[:, 8:12] + 8) >> 4
        c = (np.tile(skew_dp, reps)[:, first:first + count] * d + (1 << 15)) >> 16
        return np.clip(v[:, first:first + count] + c, -32768, 32767)


def window_sums(y):
    """Vote sums of one window (y holds its 4,096 samples and the next one)."""
    seeds = y.shape[0]
    counted = y[:, :WINDOW_BEATS * LANES].reshape(seeds, -1, SUBADCS)
    offset = np.sign(counted).sum(axis=1)
    magnitude = np.abs(counted)
    gain = np.sign(magnitude[:, :, :1] - magnitude[:, :, 1:]).sum(axis=1)
    gap = np.abs(np.diff(y[:, :WINDOW_BEATS * LANES + 1], axis=1)).reshape(seeds, -1, SUBADCS)
    skew = np.sign(gap[:, :, 0:3] - gap[:, :, 1:4]).sum(axis=1)
    return offset, gain, skew


class Estimator:
    def __init__(self, seeds, config, variant):
        self.cfg = config
        self.active = np.ones(COEFS, dtype=bool)
        if variant == "go":
            self.active[8:] = False
        self.slots = int(self.active.sum())
        self.coef = np.tile(IDENTITY, (seeds, 1))
        self.snap = self.coef.copy()
        shape = (seeds, COEFS)
        self.locked = np.zeros(shape, dtype=bool)
        self.alt = np.zeros(shape, dtype=np.int64)
        self.previous = np.zeros(shape, dtype=np.int64)
        self.clamp_run = np.zeros(shape, dtype=np.int64)
        self.count = np.zeros(shape, dtype=np.int64)
        self.net = np.zeros(shape, dtype=np.int64)
        self.gear = np.zeros(shape, dtype=np.int64)
        self.passes = np.zeros(shape, dtype=np.int64)
        self.runaways = np.zeros(shape, dtype=np.int64)
        self.acq = config.acq[COEF_TYPE]
        self.track = config.track[COEF_TYPE]

    def reset_state(self, mask):
        for field in (self.alt, self.previous, self.clamp_run, self.count, self.net, self.gear,
                      self.passes):
            field[mask] = 0
        self.locked[mask] = False

    def exponent(self):
        return np.maximum(self.acq, np.minimum(self.acq + self.gear, self.track))

    def step(self, offset_sum, gain_sum, skew_sum, running):
        """One step sequence; returns lock events and the snapshots written, per seed."""
        cfg = self.cfg
        direction = np.zeros_like(self.coef)
        direction[:, 0:4] = np.sign(offset_sum)
        direction[:, 4] = -np.sign((self.coef[:, 4:8] - GAIN_ONE).sum(axis=1))
        direction[:, 5:8] = np.sign(gain_sum)
        direction[:, 8] = -np.sign(self.coef[:, 8:12].sum(axis=1))
        direction[:, 9:12] = -np.sign(skew_sum)
        direction[:, ~self.active] = 0
        direction[~running] = 0
        moving = direction != 0

        stepped = np.clip(self.coef + direction * (1 << (20 - self.exponent())), CLAMP_LOW, CLAMP_HIGH)
        clamped = moving & ((stepped == CLAMP_LOW) | (stepped == CLAMP_HIGH))
        clamp_run = np.where(clamped, np.minimum(self.clamp_run + 1, 255), 0)
        runaway = moving & (clamp_run == cfg.runaway)
        normal = moving & ~runaway

        # Runaway: snapshot restored, state back to reset
        self.coef = np.where(runaway, np.clip(self.snap, CLAMP_LOW, CLAMP_HIGH), self.coef)
        self.runaways += runaway
        self.last_runaway = runaway
        self.reset_state(runaway)

        # Ordinary step and its state update
        self.coef = np.where(normal, stepped, self.coef)
        self.clamp_run = np.where(normal, clamp_run, self.clamp_run)
        turn = (self.alt == 0) | (direction == self.previous)
        self.alt = np.where(normal, np.where(turn, 1, np.minimum(self.alt + 1, 255)), self.alt)
        self.previous = np.where(normal, direction, self.previous)
        self.count = np.where(normal, self.count + 1, self.count)
        self.net = np.where(normal, self.net + direction, self.net)
        block_end = normal & (self.count >= cfg.n_lock)
        passed = block_end & (np.abs(self.net) <= cfg.bound)
        excessive = block_end & (np.abs(self.net) > cfg.drop)
        self.count[block_end] = 0
        self.net[block_end] = 0

        acquiring = normal & ~self.locked
        locking = acquiring & ((self.alt >= cfg.alternation) | passed)
        self.gear[locking] = 0
        self.count[locking] = 0
        self.net[locking] = 0

        tracking = normal & self.locked
        self.passes = np.where(tracking & block_end, np.where(passed, self.passes + 1, 0), self.passes)
        self.passes[locking] = 0
        gear_up = tracking & passed & (self.passes >= cfg.gear_blocks) & (self.acq + self.gear < self.track)
        self.passes[gear_up] = 0
        self.gear[gear_up] += 1
        dropping = tracking & excessive
        self.locked[dropping] = False
        self.gear[dropping] = 0
        self.alt[dropping] = 0
        self.passes[dropping] = 0
        self.locked[locking] = True

        snapshot = (locking | (tracking & passed)) & ~clamped
        self.snap = np.where(snapshot, self.coef, self.snap)
        return locking, dropping, snapshot.sum(axis=1)

    def type_locked(self):
        locked = self.locked.reshape(-1, 3, SUBADCS).all(axis=2)
        return locked & self.active.reshape(3, SUBADCS).all(axis=1)


def run(variant, seeds, config, samples, tones=16, noise=0.5, mismatch=None, spur_beats=True,
        track_errors=False, coherent=False):
    """Loops on every seed up to the given sample count; lock times, events and spurs."""
    mismatch = mismatch or {}
    converter = Converter(seeds, tones=tones, noise_rms=noise, coherent=coherent, **mismatch)
    datapath = Datapath(variant)
    estimator = Estimator(len(seeds), config, variant)
    settle_fixed = DATAPATH_STAGES[variant] + 2
    pad = 1
    types = 3 if variant == "gos" else 2
    ideal = converter.ideal()
    acq_step = (1 << (20 - config.acq))[COEF_TYPE].astype(np.float64)

    position = np.full(len(seeds), GATE_BEATS, dtype=np.int64)
    first_lock = np.full((len(seeds), 3), -1, dtype=np.int64)
    lock_losses = np.zeros((len(seeds), 3), dtype=np.int64)
    locked_at_limit = np.zeros((len(seeds), 3), dtype=bool)
    was_locked = np.zeros((len(seeds), 3), dtype=bool)
    lock_errors = []
    coef_drops = 0
    late_runaways = 0
    windows = 0
    over_range = 0
    end_beat = samples // LANES

    while position.min() < end_beat:
        running = position < end_beat
        code, over = converter.samples(position - pad, WINDOW_BEATS + 2 * pad)
        over_range += int(over.sum())
        y = datapath.correct(code, estimator.coef, pad * LANES, WINDOW_BEATS * LANES + 1)
        offset_sum, gain_sum, skew_sum = window_sums(y)
        locking, dropping, snapshots = estimator.step(offset_sum, gain_sum, skew_sum, running)
        coef_drops += int(dropping[running].sum())
        late = running & (position * LANES > SAMPLES_2_21)
        late_runaways += int(estimator.last_runaway[late].sum())
        if track_errors and locking.any():
            error = np.abs(estimator.coef - ideal) / acq_step
            rows, cols = np.nonzero(locking & running[:, None])
            lock_errors.extend(zip(cols.tolist(), error[rows, cols].tolist()))
        windows += 1

        close_sample = (position + WINDOW_BEATS) * LANES
        now_locked = estimator.type_locked()
        newly = now_locked & (first_lock < 0) & running[:, None]
        first_lock[newly] = np.repeat(close_sample[:, None], 3, axis=1)[newly]
        lock_losses += (was_locked & ~now_locked & running[:, None])
        was_locked = np.where(running[:, None], now_locked, was_locked)
        in_time = running & (close_sample <= SAMPLES_2_21)
        locked_at_limit[in_time] = now_locked[in_time]

        settle = estimator.slots + snapshots + settle_fixed
        position = np.where(running, position + WINDOW_BEATS + settle, position)

    result = {
        "variant": variant,
        "seeds": list(seeds),
        "types": types,
        "first_lock": first_lock[:, :types],
        "locked_at_limit": locked_at_limit[:, :types],
        "locked_at_end": was_locked[:, :types],
        "lock_losses": lock_losses[:, :types],
        "coef_drops": coef_drops,
        "runaways": int(estimator.runaways.sum()),
        "late_runaways": late_runaways,
        "windows": windows,
        "over_range": over_range,
        "coef": estimator.coef,
        "ideal": ideal,
        "exponent": estimator.exponent(),
        "lock_errors": np.array(lock_errors).reshape(-1, 2),
    }
    if spur_beats:
        result["spurs"] = frozen_spurs(converter, datapath, estimator.coef, position)
    return result


def frozen_spurs(converter, datapath, coef, position):
    """Spurs of 1,024 beats corrected with the final coefficients held."""
    beats = FFT_POINTS // LANES
    converter.set_frequencies(converter.tone_bins / RECORD)
    code, _ = converter.samples(position - 1, beats + 2)
    y = datapath.correct(code, coef, LANES, beats * LANES)
    figures = []
    for row in range(y.shape[0]):
        result = spur.measure(y[row] / 16.0, [int(b) for b in converter.tone_bins[row]])
        figures.append((result["image"][0], result["offset"][0]))
    return np.array(figures)


def log2(value):
    return np.log2(value) if value > 0 else float("nan")


def print_report(result, config, samples, out=sys.stdout):
    variant = result["variant"]
    seeds = len(result["seeds"])
    print(f"variant {variant.upper()}, {seeds} seeds, {result['windows']} windows, "
          f"{samples} samples (2^{log2(samples):.1f})", file=out)
    print(f"  lock time in samples (first time the loop type is locked; limit 2^21 = {SAMPLES_2_21})",
          file=out)
    print(f"  {'loop':8s} {'locked':>8s} {'median':>10s} {'worst':>10s} {'log2 worst':>10s} "
          f"{'held@2^21':>9s} {'losses':>6s}", file=out)
    for t in range(result["types"]):
        times = result["first_lock"][:, t]
        locked = times >= 0
        in_time = locked & (times <= SAMPLES_2_21)
        median = int(np.median(times[locked])) if locked.any() else -1
        worst = int(times.max()) if locked.all() else -1
        worst_text = str(worst) if worst >= 0 else "never"
        print(f"  {TYPE_NAMES[t]:8s} {int(in_time.sum()):>3d}/{seeds:<4d} {median:>10d} {worst_text:>10s} "
              f"{log2(worst) if worst > 0 else float('nan'):>10.2f} "
              f"{int(result['locked_at_limit'][:, t].sum()):>4d}/{seeds:<4d} "
              f"{int(result['lock_losses'][:, t].sum()):>6d}", file=out)
    print(f"  runaways {result['runaways']} ({result['late_runaways']} after 2^21 samples), "
          f"drops from lock {result['coef_drops']}, "
          f"over-range samples {result['over_range']}", file=out)
    error = result["coef"] - result["ideal"]
    units = np.array([512.0] * 4 + [GAIN_ONE / 1e6] * 4 + [GAIN_ONE / 1e6] * 4)
    names = ("offset LSB", "gain ppm", "skew ppm Ts")
    parts = []
    for t in range(result["types"]):
        span = np.abs(error[:, 4 * t:4 * t + 4] / units[4 * t:4 * t + 4])
        parts.append(f"{names[t]} {span.max():.3g}")
    print(f"  final error against the centred ideal (worst): {', '.join(parts)}", file=out)
    exponent = result["exponent"]
    parts = [f"{TYPE_NAMES[t]} {exponent[:, 4 * t:4 * t + 4].min()}..{exponent[:, 4 * t:4 * t + 4].max()}"
             for t in range(result["types"])]
    print(f"  exponent in use at the end: {', '.join(parts)}", file=out)
    if "spurs" in result:
        spurs = result["spurs"]
        print(f"  spurs with coefficients frozen after the run (16,384-point FFT, dBc): "
              f"worst image {spurs[:, 0].max():.1f} (median {np.median(spurs[:, 0]):.1f}), "
              f"worst offset {spurs[:, 1].max():.1f}", file=out)
    if result["lock_errors"].size:
        events = result["lock_errors"]
        for t in range(result["types"]):
            errors = events[COEF_TYPE[events[:, 0].astype(int)] == t, 1]
            if errors.size:
                print(f"  {TYPE_NAMES[t]} error at lock in acquisition steps: median "
                      f"{np.median(errors):.1f}, worst {errors.max():.1f} over {errors.size} lock events",
                      file=out)


def package_defaults():
    """Reset values of the loop words in rtl/elb_pkg.sv, as LoopConfig arguments."""
    package = (Path(__file__).resolve().parents[2] / "rtl" / "elb_pkg.sv").read_text()
    words = {}
    for name in ("LOOP_ACQ_RESET", "LOOP_TRACK_RESET", "LOCK_CFG_RESET", "RUNAWAY_CFG_RESET"):
        match = re.search(name + r"\s*=\s*32'h([0-9A-Fa-f_]+)", package)
        if match:
            words[name] = int(match.group(1).replace("_", ""), 16)
    if len(words) < 3:
        raise SystemExit("loop_model: cannot read the loop reset values from rtl/elb_pkg.sv")
    acq, track, lock = words["LOOP_ACQ_RESET"], words["LOOP_TRACK_RESET"], words["LOCK_CFG_RESET"]
    return {"acq": tuple((acq >> (8 * t)) & 0x1F for t in range(3)),
            "track": tuple((track >> (8 * t)) & 0x1F for t in range(3)),
            "n_lock": lock & 0xFF, "bound": (lock >> 8) & 0xFF, "drop": (lock >> 16) & 0xFF,
            "alternation": (lock >> 24) & 0xFF, "runaway": words.get("RUNAWAY_CFG_RESET", 8) & 0xFF}


def parse_exponents(text):
    values = tuple(int(word) for word in text.split("/"))
    if len(values) != 3 or any(v < 12 or v > 20 for v in values):
        raise argparse.ArgumentTypeError("three exponents 12..20 as offset/gain/skew")
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", type=int, default=8, help="seeds per variant")
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--variant", choices=("gos", "go", "both"), default="both")
    parser.add_argument("--samples", type=lambda s: int(eval(s, {"__builtins__": {}})),
                        default=1 << 26, help="samples to run, for example 2**26")
    defaults = package_defaults()
    parser.add_argument("--acq", type=parse_exponents, default=defaults["acq"],
                        help="offset/gain/skew acquisition exponents (default: package reset value)")
    parser.add_argument("--track", type=parse_exponents, default=defaults["track"])
    parser.add_argument("--n-lock", type=int, default=defaults["n_lock"])
    parser.add_argument("--bound", type=int, default=defaults["bound"])
    parser.add_argument("--drop", type=int, default=defaults["drop"])
    parser.add_argument("--alternation", type=int, default=defaults["alternation"])
    parser.add_argument("--runaway", type=int, default=defaults["runaway"])
    parser.add_argument("--gear-blocks", type=int, default=1,
                        help="passing blocks in a row per gear step (1 as specified; others are an experiment)")
    parser.add_argument("--tones", type=int, default=16)
    parser.add_argument("--noise", type=float, default=0.5, help="noise in LSB rms")
    parser.add_argument("--gain", type=float, default=0.03, help="gain mismatch corner")
    parser.add_argument("--offset", type=float, default=48.0, help="offset mismatch corner, LSB")
    parser.add_argument("--skew", type=float, default=0.01, help="skew mismatch corner, Ts")
    parser.add_argument("--uniform", action="store_true",
                        help="mismatch drawn uniformly inside the corners instead of at them")
    parser.add_argument("--no-spurs", action="store_true")
    parser.add_argument("--lock-errors", action="store_true",
                        help="report the error of every lock event against the centred ideal")
    parser.add_argument("--spur-limit", type=float, default=-66.0)
    args = parser.parse_args()

    config = LoopConfig(args.acq, args.track, args.n_lock, args.bound, args.drop,
                        args.alternation, args.runaway, gear_blocks=args.gear_blocks)
    print(f"loop_model: {config.describe()}")
    seeds = list(range(args.first_seed, args.first_seed + args.seeds))
    variants = ("gos", "go") if args.variant == "both" else (args.variant,)
    mismatch = {"gain": args.gain, "offset": args.offset, "skew": args.skew,
                "corner": not args.uniform}
    status = 0
    for variant in variants:
        start = time.time()
        result = run(variant, seeds, config, args.samples, tones=args.tones, noise=args.noise,
                     mismatch=mismatch, spur_beats=variant == "gos" and not args.no_spurs,
                     track_errors=args.lock_errors)
        print_report(result, config, args.samples)
        print(f"  {time.time() - start:.0f} s")
        times = result["first_lock"]
        if ((times < 0) | (times > SAMPLES_2_21)).any():
            status = 1
        if variant == "gos" and "spurs" in result and result["spurs"].max() > args.spur_limit:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
