#!/usr/bin/env python3
"""Beat-level model of the calibration loops, used to choose the loop defaults.

A four-way converter with gain, offset and skew mismatch, noise, 12-bit
quantization and clipping digitizes a multitone. The output is corrected with
the integer arithmetic of the datapath, and the estimator follows the rules of
the specification: per-beat decisions (skew as magnitude sums), 256-beat
windows, settling beats after every step sequence, common centring of the gain
and skew sets, clamp, runaway, lock by alternation or balance block, gears on a
dwell schedule and drops on the change block. The health monitor is left out
apart from its first gate, because its gate stays down on this traffic. Skew
windows are taken to close with the others, which holds while no beat is over
range. Every seed runs side by side in numpy arrays.

After the run the coefficients are frozen and the interleaving spurs of 1,024
further output beats are measured on a 16,384-point FFT, as dv/model/spur.py
does for a dumped record.
"""

import argparse
import copy
import math
import re
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import spur  # noqa: E402

LANES = 16
SUBADCS = 4
GROUPS = LANES // SUBADCS
WINDOW_BEATS = 256
FFT_POINTS = spur.FFT_POINTS
RECORD = FFT_POINTS
FULL_SCALE = 2048.0
SAMPLE_RATE = 1.28e9

# Coefficient order: offsets 0..3, gains 0..3, skews 0..3
OFFSET, GAIN, SKEW = 0, 1, 2
TYPE_NAMES = ("offset", "gain", "skew")
COEFS = 12
COEF_TYPE = np.repeat(np.arange(3), SUBADCS)
GAIN_ONE = 1 << 20
CLAMP_LOW = np.array([-32768] * 4 + [985662] * 4 + [-20971] * 4, dtype=np.int64)
CLAMP_HIGH = np.array([32768] * 4 + [1111490] * 4 + [20971] * 4, dtype=np.int64)
IDENTITY = np.array([0] * 4 + [GAIN_ONE] * 4 + [0] * 4, dtype=np.int64)

# g_0 moves only by centring; s_0 takes its own skew decision unless pin_s0() restores the rule of
# the second design, where it moved only by centring
DECISION = np.ones(COEFS, dtype=bool)
DECISION[4] = False


def pin_s0():
    DECISION[8] = False

# Datapath stages from the port to the estimator, and the gate after reset (eight clean short
# windows of 64 beats, the first starting on the third edge, evaluated three edges later)
DATAPATH_STAGES = {"gos": 10, "go": 5}
GATE_BEATS = 2 + 8 * 64 + 3
SKEW_SUM_BITS = 28

SAMPLES_2_21 = 1 << 21
MAX_GEAR = 8

# Physical units of the error reports: LSB, ppm of gain, ppm of the sample period
UNIT_SCALE = np.array([512.0] * 4 + [GAIN_ONE / 1e6] * 4 + [GAIN_ONE / 1e6] * 4)
UNIT_NAMES = ("LSB", "ppm", "ppm Ts")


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
    """Loop words; the defaults here are the reset values the model run chose."""

    def __init__(self, acq=(12, 12, 13), track=(20, 20, 20), dwell=(16, 256, 512), n_lock=16,
                 bound=4, alternation=16, runaway=8, change_length=1024, change_bound=176,
                 deadband=(2048, 2048), alpha=((1, 1), (1, 2), (-1, 4))):
        self.acq = np.array(acq, dtype=np.int64)
        self.track = np.array(track, dtype=np.int64)
        self.dwell = np.array(dwell, dtype=np.int64)
        self.n_lock = n_lock
        self.bound = bound
        self.alternation = alternation
        self.runaway = runaway
        self.change_length = change_length
        self.change_bound = change_bound
        self.deadband = np.array(deadband, dtype=np.int64)
        self.alpha_terms = tuple(alpha)
        self.alpha = float(sum(sign * 2.0 ** -shift for sign, shift in self.alpha_terms))
        self.check()

    def check(self):
        problems = []
        if ((self.acq < 12) | (self.acq > 20) | (self.track < 12) | (self.track > 20)).any():
            problems.append("exponents must lie in 12..20")
        if ((self.dwell < 1) | (self.dwell > 1023)).any():
            problems.append("D must lie in 1..1023")
        if not 2 <= self.n_lock <= 255 or not 0 <= self.bound <= self.n_lock:
            problems.append("N_lock must lie in 2..255 and B in 0..N_lock")
        if not 2 <= self.alternation <= 255:
            problems.append("alternation count must lie in 2..255")
        if not 16 <= self.change_length <= 4095 or not 1 <= self.change_bound < self.change_length:
            problems.append("C must lie in 16..4095 and E in 1..C-1")
        if len(self.alpha_terms) > 3 or any(shift < 1 or shift > 12 for _, shift in self.alpha_terms):
            problems.append("alpha takes at most three signed powers of two 2^-1..2^-12")
        if ((self.deadband < 0) | (self.deadband > 65535)).any():
            problems.append("dead bands must lie in 0..65535")
        if problems:
            raise SystemExit("loop_model: " + ", ".join(problems))

    def registers(self):
        def per_type(values, width):
            return sum(int(v) << (width * t) for t, v in enumerate(values))

        return {
            "LOOP_ACQ": per_type(self.acq, 8),
            "LOOP_TRACK": per_type(self.track, 8),
            "LOCK_CFG": self.n_lock | self.bound << 8 | self.alternation << 24,
            "DWELL_CFG": per_type(self.dwell, 10),
            "CHANGE_CFG": self.change_length | self.change_bound << 16,
            "CENTRE_CFG": per_type(self.deadband, 16),
            "ALPHA_CFG": sum((shift | (0x40 if sign < 0 else 0) | 0x80) << (8 * t)
                             for t, (sign, shift) in enumerate(self.alpha_terms)),
        }

    def describe(self):
        words = " ".join(f"{name} 0x{value:08X}" for name, value in self.registers().items())
        fields = (f"acquisition {'/'.join(map(str, self.acq))}, "
                  f"tracking {'/'.join(map(str, self.track))}, "
                  f"D {'/'.join(map(str, self.dwell))}, N_lock {self.n_lock}, B {self.bound}, "
                  f"alternation {self.alternation}, C {self.change_length}, "
                  f"E {self.change_bound}, dead band {'/'.join(map(str, self.deadband))}, "
                  f"RUNAWAY_CFG {self.runaway}, alpha {alpha_text(self.alpha_terms)} "
                  f"= {self.alpha:.6g}")
        return words + "\n  " + fields


def alpha_text(terms):
    if not terms:
        return "0"
    return " ".join(f"{'+' if sign > 0 else '-'}2^-{shift}" for sign, shift in terms)


def parse_alpha(text):
    """Alpha as up to three signed powers of two, for example '+1-3+5' for 2^-1 - 2^-3 + 2^-5."""
    if text in ("0", ""):
        return ()
    terms = re.findall(r"([+-])(\d+)", text)
    if "".join(sign + shift for sign, shift in terms) != text or len(terms) > 3:
        raise argparse.ArgumentTypeError("alpha as up to three terms like +1-3+5 (2^-1 - 2^-3 + 2^-5)")
    return tuple((1 if sign == "+" else -1, int(shift)) for sign, shift in terms)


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
                 skew=0.01, corner=True, coherent=False, band=(0.05, 0.45)):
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
            self.tone_bins[row] = pick_tones(rng, tones, band)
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
        rotation = np.exp(2j * np.pi * self.tone_freq[:, :, None] * instant[:, None, :])
        self.rotation_real = np.ascontiguousarray(rotation.real)
        self.rotation_imag = np.ascontiguousarray(rotation.imag)
        self.length = length

    def analog(self, first_sample, length):
        self._tables(length)
        start = np.exp(1j * (2.0 * np.pi * np.mod(self.tone_freq * first_sample[:, None], 1.0)
                             + self.phases))
        wave = (np.matmul(start.real[:, None, :], self.rotation_imag)
                + np.matmul(start.imag[:, None, :], self.rotation_real))[:, 0, :]
        sub = np.arange(length) % SUBADCS
        return self.amplitude * wave * (1.0 + self.gain[:, sub]) + self.offset[:, sub]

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


def pick_tones(rng, tones, band=(0.05, 0.45)):
    """Tones on distinct bins in 0.05..0.45 fs whose images land on no tone and no offset bin."""
    low = int(np.ceil(band[0] * RECORD))
    high = int(np.floor(band[1] * RECORD))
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

        half = self.half
        source = v[:, first - half:first + count + half]
        total = np.zeros((code.shape[0], count), dtype=np.int64)
        for m, tap in enumerate(self.taps, 1):
            total += tap * (source[:, half + m:half + m + count] - source[:, half - m:half - m + count])
        d = (total + (1 << (self.shift - 1))) >> self.shift
        skew_dp = (coef[:, 8:12] + 8) >> 4
        c = (np.tile(skew_dp, reps)[:, first:first + count] * d + (1 << 15)) >> 16
        return np.clip(v[:, first:first + count] + c, -32768, 32767)


def window_sums(y, beat_over, alpha_terms=()):
    """Window sums from lane 15 of the beat before the window, its 4,096 samples and lane 0 of
    the beat after it.

    beat_over flags the over-range beats from the one before the window to the
    one after it. The skew decision of a beat is the sum of its parts (s_1, s_2:
    groups 0..3; s_0: inner groups 1..3 and boundary group 0; s_3: inner groups
    0..2 and boundary group 3), each its gap sum plus its alpha value
    sum_t sign_t ((P >> e_t) - (N >> e_t)), with P and N the part's sums of
    |y_(k+1)| and |y_(k-1)|.
    """
    seeds = y.shape[0]
    span = WINDOW_BEATS * LANES
    samples = y[:, 1:span + 1]
    gap = np.abs(np.diff(y, axis=1))
    magnitude_all = np.abs(y)
    shape = (seeds, WINDOW_BEATS, GROUPS, SUBADCS)
    gap_terms = (gap[:, 0:span] - gap[:, 1:span + 1]).reshape(shape)
    right = magnitude_all[:, 2:span + 2].reshape(shape)
    left = magnitude_all[:, 0:span].reshape(shape)

    # Parts per beat: the whole beat for s_1 and s_2, inner and boundary parts for s_0 and s_3
    inner = gap_terms.sum(axis=2)
    boundary = np.zeros((seeds, WINDOW_BEATS, 2), dtype=np.int64)
    boundary[..., 0] = gap_terms[:, :, 0, 0]
    boundary[..., 1] = gap_terms[:, :, GROUPS - 1, SUBADCS - 1]
    inner[..., 0] -= boundary[..., 0]
    inner[..., SUBADCS - 1] -= boundary[..., 1]
    if alpha_terms:
        positive = right.sum(axis=2)
        negative = left.sum(axis=2)
        edge_positive = np.stack([right[:, :, 0, 0], right[:, :, GROUPS - 1, SUBADCS - 1]], axis=2)
        edge_negative = np.stack([left[:, :, 0, 0], left[:, :, GROUPS - 1, SUBADCS - 1]], axis=2)
        positive[..., 0] -= edge_positive[..., 0]
        positive[..., SUBADCS - 1] -= edge_positive[..., 1]
        negative[..., 0] -= edge_negative[..., 0]
        negative[..., SUBADCS - 1] -= edge_negative[..., 1]
        for sign, shift in alpha_terms:
            inner += sign * ((positive >> shift) - (negative >> shift))
            boundary += sign * ((edge_positive >> shift) - (edge_negative >> shift))

    # A boundary part is dropped when the beat across the boundary is not clean: the beats on
    # either side of the window are settling, and an over-range beat is never clean
    edge = np.zeros((seeds, 1), dtype=bool)
    clean = ~beat_over[:, 1:-1]
    previous_clean = np.concatenate([edge, clean[:, :-1]], axis=1)
    next_clean = np.concatenate([clean[:, 1:], edge], axis=1)
    boundary[..., 0] *= previous_clean
    boundary[..., 1] *= next_clean
    skew = inner
    skew[..., 0] += boundary[..., 0]
    skew[..., SUBADCS - 1] += boundary[..., 1]

    if not beat_over.any():
        # Every beat counts, so the sign sums reduce per sub-converter column
        columns = samples.reshape(seeds, -1, SUBADCS)
        offset_sum = np.sign(columns).sum(axis=1)
        magnitude = np.abs(columns)
        gain_sum = np.sign(magnitude[..., :1] - magnitude[..., 1:]).sum(axis=1)
        skew_sum = skew.sum(axis=1)
    else:
        counted = clean
        skew_counted = counted & ~beat_over[:, :-2] & ~beat_over[:, 2:]
        grouped = samples.reshape(shape)
        offset = np.sign(grouped).sum(axis=2)
        magnitude = np.abs(grouped)
        gain = np.sign(magnitude[..., :1] - magnitude[..., 1:]).sum(axis=2)
        offset_sum = (offset * counted[..., None]).sum(axis=1)
        gain_sum = (gain * counted[..., None]).sum(axis=1)
        skew_sum = (skew * skew_counted[..., None]).sum(axis=1)
    limit = 1 << (SKEW_SUM_BITS - 1)
    if (np.abs(skew_sum) >= limit).any():
        raise SystemExit("loop_model: skew window sum outside its 28 bits")
    return offset_sum, gain_sum, skew_sum


class Estimator:
    def __init__(self, seeds, config, variant):
        self.cfg = config
        self.active = np.ones(COEFS, dtype=bool)
        if variant == "go":
            self.active[8:] = False
        self.slots = int((self.active & DECISION).sum()) + 4 * (2 if variant == "gos" else 1)
        self.coef = np.tile(IDENTITY, (seeds, 1))
        self.snap = self.coef.copy()
        shape = (seeds, COEFS)
        self.locked = np.zeros(shape, dtype=bool)
        self.fields = ("alt", "previous", "clamp_run", "lock_count", "lock_net", "gear", "dwell",
                       "change_count", "change_net", "drops")
        for name in self.fields:
            setattr(self, name, np.zeros(shape, dtype=np.int64))
        self.runaways = np.zeros(shape, dtype=np.int64)
        self.acq = config.acq[COEF_TYPE]
        self.track = config.track[COEF_TYPE]
        self.dwell_length = config.dwell[COEF_TYPE]

    def reset_state(self, mask):
        for name in self.fields:
            getattr(self, name)[mask] = 0
        self.locked[mask] = False

    def exponent(self):
        return np.maximum(self.acq, np.minimum(self.acq + self.gear, self.track))

    def step(self, offset_sum, gain_sum, skew_sum, running):
        """One step sequence on the sums of the windows that closed."""
        cfg = self.cfg
        exponent = self.exponent()
        gear = self.gear.copy()
        direction = np.zeros_like(self.coef)
        direction[:, 0:4] = np.sign(offset_sum)
        direction[:, 5:8] = np.sign(gain_sum)
        direction[:, 8:12] = -np.sign(skew_sum)
        direction[:, ~(self.active & DECISION)] = 0
        direction[~running] = 0
        moving = direction != 0

        # Centring inputs, registered with the close
        deviation = {GAIN: (self.coef[:, 4:8] - GAIN_ONE).sum(axis=1),
                     SKEW: self.coef[:, 8:12].sum(axis=1)}
        coarsest = {kind: np.where(DECISION[base:base + SUBADCS], exponent[:, base:base + SUBADCS],
                                   255).min(axis=1) for kind, base in ((GAIN, 4), (SKEW, 8))}

        # Decision step, clamp and runaway
        stepped = np.clip(self.coef + direction * (1 << (20 - exponent)), CLAMP_LOW, CLAMP_HIGH)
        clamped = moving & ((stepped == CLAMP_LOW) | (stepped == CLAMP_HIGH))
        clamp_run = np.where(clamped, np.minimum(self.clamp_run + 1, 255), 0)
        runaway = moving & (clamp_run == cfg.runaway)
        normal = moving & ~runaway
        self.coef = np.where(runaway, np.clip(self.snap, CLAMP_LOW, CLAMP_HIGH), self.coef)
        self.runaways += runaway
        self.last_runaway = runaway
        self.reset_state(runaway)

        self.coef = np.where(normal, stepped, self.coef)
        self.clamp_run = np.where(normal, clamp_run, self.clamp_run)
        turn = (self.alt == 0) | (direction == self.previous)
        self.alt = np.where(normal, np.where(turn, 1, np.minimum(self.alt + 1, 255)), self.alt)
        self.previous = np.where(normal, direction, self.previous)

        # Lock block
        self.lock_count = np.where(normal, self.lock_count + 1, self.lock_count)
        self.lock_net = np.where(normal, self.lock_net + direction, self.lock_net)
        lock_end = normal & (self.lock_count >= cfg.n_lock)
        passed = lock_end & (np.abs(self.lock_net) <= cfg.bound)
        self.lock_count[lock_end] = 0
        self.lock_net[lock_end] = 0

        acquiring = normal & ~self.locked
        tracking = normal & self.locked

        # Change block
        self.change_count = np.where(tracking, self.change_count + 1, self.change_count)
        self.change_net = np.where(tracking, self.change_net + direction, self.change_net)
        change_end = tracking & (self.change_count >= cfg.change_length)
        change_net = self.change_net.copy()
        drop = change_end & (np.abs(self.change_net) > cfg.change_bound)
        self.change_count[change_end] = 0
        self.change_net[change_end] = 0

        # Dwell
        top = self.acq + gear >= self.track
        complete = tracking & ~top & (self.dwell + 1 >= self.dwell_length << gear)
        self.dwell = np.where(tracking, np.where(top | complete, 0, self.dwell + 1), self.dwell)
        self.gear = np.where(complete & ~drop, gear + 1, self.gear)

        # Drop: one gear back, or back to acquisition from gear 0
        self.drops = np.where(drop, np.minimum(self.drops + 1, 15), self.drops)
        self.gear = np.where(drop & (gear > 0), gear - 1, self.gear)
        self.dwell[drop] = 0
        lost = drop & (gear == 0)
        self.locked[lost] = False
        self.alt[lost] = 0
        self.lock_count[lost] = 0
        self.lock_net[lost] = 0

        # Lock
        locking = acquiring & ((self.alt >= cfg.alternation) | passed)
        self.locked[locking] = True
        for field in (self.gear, self.dwell, self.lock_count, self.lock_net, self.change_count,
                      self.change_net):
            field[locking] = 0

        snapshot = (locking | (tracking & lock_end & ~drop)) & ~clamped
        self.snap = np.where(snapshot, self.coef, self.snap)

        # Centring slots of gain and skew
        for kind, base in ((GAIN, 4), (SKEW, 8)):
            if not self.active[base]:
                continue
            band = cfg.deadband[kind - 1]
            sense = np.where(deviation[kind] > band, -1, np.where(deviation[kind] < -band, 1, 0))
            sense = np.where(running, sense, 0)
            amount = (sense << (20 - coarsest[kind]))[:, None]
            part = slice(base, base + SUBADCS)
            self.coef[:, part] = np.clip(self.coef[:, part] + amount, CLAMP_LOW[part],
                                         CLAMP_HIGH[part])

        return {"locking": locking, "drop": drop, "snapshots": snapshot.sum(axis=1),
                "change_end": change_end, "change_net": change_net, "moving": normal}

    def type_locked(self):
        decided = self.locked | ~DECISION
        locked = decided.reshape(-1, 3, SUBADCS).all(axis=2)
        return locked & self.active.reshape(3, SUBADCS).all(axis=1)


def differential_error(coef, ideal):
    """Coefficient error in physical units, with the common mode of gain and skew removed."""
    error = (coef - ideal) / UNIT_SCALE
    for base in (4, 8):
        part = error[:, base:base + SUBADCS]
        part -= part.mean(axis=1, keepdims=True)
    return error


class Simulation:
    """One variant on every seed, advanced window by window; copied to branch off a step change."""

    def __init__(self, variant, seeds, config, tones=16, noise=0.5, mismatch=None,
                 coherent=False, band=(0.05, 0.45), peak_dbfs=-6.0, zero_gain=False):
        mismatch = dict(mismatch or {})
        if variant == "go":
            mismatch["skew"] = 0.0
        self.variant = variant
        self.seeds = list(seeds)
        self.config = config
        self.converter = Converter(seeds, tones=tones, noise_rms=noise, coherent=coherent,
                                   band=band, peak_dbfs=peak_dbfs, **mismatch)
        # Gain errors forced to zero once the gain loop has locked, to measure their leak into skew
        self.zero_gain = zero_gain
        self.datapath = Datapath(variant)
        self.estimator = Estimator(len(seeds), config, variant)
        self.settle_fixed = DATAPATH_STAGES[variant] + 4
        self.types = 3 if variant == "gos" else 2
        self.ideal = self.converter.ideal()
        count = len(seeds)
        self.position = np.full(count, GATE_BEATS, dtype=np.int64)
        self.first_lock = np.full((count, 3), -1, dtype=np.int64)
        self.lock_losses = np.zeros((count, 3), dtype=np.int64)
        self.locked_at_limit = np.zeros((count, 3), dtype=bool)
        self.was_locked = np.zeros((count, 3), dtype=bool)
        self.lock_errors = [[] for _ in range(3)]
        self.drop_samples = []
        self.late_runaways = 0
        self.windows = 0
        self.over_range = 0
        # Squared error while in each gear (last column: acquisition), per loop type
        self.gear_square = np.zeros((3, MAX_GEAR + 2))
        self.gear_windows = np.zeros((3, MAX_GEAR + 2))
        self.gear_stats = True
        # Change blocks that ended and decision steps, from quiet_from on
        self.quiet_from = None
        self.change_nets = [[] for _ in range(3)]
        self.quiet_steps = np.zeros(3)
        self.quiet_samples = 0
        self.trace_from = None
        self.trace = []

    def sample(self):
        return self.position * LANES

    def advance(self, end_sample):
        estimator = self.estimator
        end_beat = end_sample // LANES
        pad = 1
        while (self.position < end_beat).any():
            running = self.position < end_beat
            code, over = self.converter.samples(self.position - pad, WINDOW_BEATS + 2 * pad)
            self.over_range += int(over[running].sum())
            beat_over = over.reshape(len(self.seeds), -1, LANES).any(axis=2)
            y = self.datapath.correct(code, estimator.coef, pad * LANES - 1,
                                      WINDOW_BEATS * LANES + 2)
            sums = window_sums(y, beat_over, self.config.alpha_terms)
            events = estimator.step(*sums, running)
            self.windows += 1
            close = (self.position + WINDOW_BEATS) * LANES
            self.record(events, running, close)
            if self.zero_gain:
                forced = running & (self.first_lock[:, GAIN] >= 0)
                estimator.coef[forced, 4:8] = np.rint(self.ideal[forced, 4:8]).astype(np.int64)
            settle = estimator.slots + events["snapshots"] + self.settle_fixed
            self.position = np.where(running, self.position + WINDOW_BEATS + settle, self.position)

    def record(self, events, running, close):
        estimator = self.estimator
        error = differential_error(estimator.coef, self.ideal)
        live = running[:, None]

        rows, cols = np.nonzero(events["locking"] & live)
        for row, col in zip(rows, cols):
            self.lock_errors[COEF_TYPE[col]].append(abs(error[row, col]))
        rows, cols = np.nonzero(events["drop"] & live)
        for row, col in zip(rows, cols):
            self.drop_samples.append((int(close[row]), int(col)))
        late = running & (close > SAMPLES_2_21)
        self.late_runaways += int(estimator.last_runaway[late].sum())

        now_locked = estimator.type_locked()
        newly = now_locked & (self.first_lock < 0) & live
        self.first_lock[newly] = np.repeat(close[:, None], 3, axis=1)[newly]
        self.lock_losses += self.was_locked & ~now_locked & live
        self.was_locked = np.where(live, now_locked, self.was_locked)
        in_time = running & (close <= SAMPLES_2_21)
        self.locked_at_limit[in_time] = now_locked[in_time]

        decided = live & DECISION & estimator.active
        if self.gear_stats:
            slot = np.where(estimator.locked, estimator.gear, MAX_GEAR + 1)
            for kind in range(3):
                mask = decided & (COEF_TYPE == kind)
                np.add.at(self.gear_square[kind], slot[mask], error[mask] ** 2)
                np.add.at(self.gear_windows[kind], slot[mask], 1.0)

        if self.quiet_from is not None:
            quiet = running & (close > self.quiet_from)
            ended = events["change_end"] & quiet[:, None]
            for kind in range(3):
                mask = ended & (COEF_TYPE == kind)
                self.change_nets[kind].extend(events["change_net"][mask].tolist())
                self.quiet_steps[kind] += (events["moving"] & quiet[:, None]
                                           & (COEF_TYPE == kind)).sum()
            self.quiet_samples += int(((WINDOW_BEATS + estimator.slots + events["snapshots"]
                                        + self.settle_fixed) * LANES)[quiet].sum())

        if self.trace_from is not None and (close > self.trace_from).any():
            self.trace.append((close.copy(), running.copy(), error.astype(np.float32)))

    def step_change(self, subconverter, gain, skew):
        converter = self.converter
        converter.gain[:, subconverter] += gain
        if self.variant == "gos":
            converter.skew[:, subconverter] += skew
        converter.length = 0
        self.ideal = converter.ideal()

    def spurs(self):
        converter = copy.deepcopy(self.converter)
        figures, _ = frozen_spurs(converter, self.datapath, self.estimator.coef, self.position,
                                  records=1)
        return figures[:, :2]


AVERAGED_RECORDS = 16


def frozen_spurs(converter, datapath, coef, position, records=AVERAGED_RECORDS):
    """Spurs of consecutive 1,024-beat records corrected with the coefficients held.

    Returns per seed the image and offset spurs of the first record alone and of the
    coherent average of all records, and the ratio of the mean gap to twice the mean
    level of the first record (the alpha that cancels the gain leak on this signal).
    """
    beats = FFT_POINTS // LANES
    converter.set_frequencies(converter.tone_bins / RECORD)
    total = None
    first = None
    for record in range(records):
        code, _ = converter.samples(position - 1 + record * beats, beats + 2)
        y = datapath.correct(code, coef, LANES, beats * LANES).astype(np.float64)
        if first is None:
            first = y.copy()
            total = y
        else:
            total += y
    average = total / records
    figures = np.zeros((first.shape[0], 4))
    ratio = np.zeros(first.shape[0])
    for row in range(first.shape[0]):
        tones = [int(b) for b in converter.tone_bins[row]]
        single = spur.measure(first[row] / 16.0, tones)
        averaged = spur.measure(average[row] / 16.0, tones)
        if single["image"] is None or averaged["image"] is None:
            raise SystemExit("loop_model: no image bin could be measured")
        figures[row] = (single["image"][0], single["offset"][0], averaged["image"][0],
                        averaged["offset"][0])
        ratio[row] = np.abs(np.diff(first[row])).mean() / (2.0 * np.abs(first[row]).mean())
    return figures, ratio


# Modes of the four-coefficient set: the slow mode of the second design (s_1..s_3 against s_0),
# the fs/4 image mode, and the pair of half-rate modes
MODES = {
    "slow": np.array([-3.0, 1.0, 1.0, 1.0]) / math.sqrt(12.0),
    "fs/4": np.array([1.0, -1.0, 1.0, -1.0]) / 2.0,
    "pair": (np.array([1.0, 0.0, -1.0, 0.0]) / math.sqrt(2.0),
             np.array([0.0, 1.0, 0.0, -1.0]) / math.sqrt(2.0)),
}


def mode_errors(error, base):
    """RMS over seeds of the set's error in each mode."""
    part = error[:, base:base + SUBADCS]
    result = {}
    for name, vectors in MODES.items():
        vectors = vectors if isinstance(vectors, tuple) else (vectors,)
        square = sum((part @ v) ** 2 for v in vectors)
        result[name] = float(np.sqrt(np.mean(square)))
    return result


def checkpoint(sim):
    """Per-seed figures with the loops held at the current sample."""
    figures, ratio = frozen_spurs(copy.deepcopy(sim.converter), sim.datapath,
                                  sim.estimator.coef, sim.position)
    return {
        "samples": int(sim.sample().min()),
        "error": differential_error(sim.estimator.coef, sim.ideal),
        "exponent": sim.estimator.exponent(),
        "locked": sim.estimator.locked.copy(),
        "figures": figures,
        "ratio": ratio,
    }


def advance_marks(sim, until, checkpoints, result):
    """Advances to until, taking the mode errors at every power of two of samples from 2^20
    and the held figures at every checkpoint on the way."""
    reached = int(sim.sample().min())
    powers = {1 << n for n in range(20, 40)}
    marks = sorted(m for m in (powers | set(checkpoints)) if reached < m <= until)
    for mark in marks + [until]:
        sim.advance(mark)
        if mark in powers and not any(row[0] == mark for row in result["modes"]):
            error = differential_error(sim.estimator.coef, sim.ideal)
            result["modes"].append((mark, mode_errors(error, 4), mode_errors(error, 8),
                                    sim.estimator.exponent().copy()))
            row = result["modes"][-1]
            sets = (("gain", row[1]), ("skew", row[2]))[:sim.types - 1]
            print(f"  modes after {power_text(mark)} samples, rms over seeds: " + "; ".join(
                f"{name} " + ", ".join(f"{mode} {value:.0f}" for mode, value in modes.items())
                for name, modes in sets), flush=True)
        if mark in checkpoints and not any(c["mark"] == mark for c in result["checkpoints"]):
            point = checkpoint(sim)
            point["mark"] = mark
            result["checkpoints"].append(point)
            print_point(sim, point)


def run(variant, seeds, config, samples, step_at=0, step_sub=2, step_gain=0.005,
        step_skew=0.003, spurs=True, checkpoints=(), **converter_args):
    """Loops to the sample count; with step_at, a copy takes a step change at that sample.

    The copy runs only until every seed is back within twice the settled residual, in
    chunks, or to the end of the run.
    """
    sim = Simulation(variant, seeds, config, **converter_args)
    result = {"sim": sim, "samples": samples, "step_at": step_at, "step_sub": step_sub,
              "checkpoints": [], "modes": []}
    checkpoints = set(checkpoints)
    if step_at:
        sim.trace_from = step_at - step_at // 4
        advance_marks(sim, step_at, checkpoints, result)
        sim.trace_from = None
        sim.quiet_from = step_at
        branch = copy.deepcopy(sim)
        branch.gear_stats = False
        branch.trace = []
        branch.trace_from = 0
        branch.step_start = branch.sample()
        branch.step_change(step_sub, step_gain, step_skew)
        watched = [(kind, base + step_sub) for kind, base in ((GAIN, 4), (SKEW, 8))
                   if kind < sim.types]
        residual = {kind: settled_residual(sim, kind) for kind, _ in watched}
        reached = step_at
        while reached < samples:
            reached = min(samples, reached + (1 << 22))
            branch.advance(reached)
            times = {kind: recovery_times(branch, column, 2.0 * residual[kind])
                     for kind, column in watched}
            if all((t >= 0).all() for t in times.values()):
                break
        result["recovery"] = {kind: (residual[kind], times[kind]) for kind, _ in watched}
        result["step_drops"] = len(branch.drop_samples) - len(sim.drop_samples)
        result["step_samples"] = reached - step_at
        del branch
    else:
        sim.quiet_from = samples // 2
    advance_marks(sim, samples, checkpoints, result)
    if spurs:
        last = [c for c in result["checkpoints"] if c["mark"] == samples]
        if last:
            result["spurs"] = last[0]["figures"][:, 2:4]
            result["spur_records"] = AVERAGED_RECORDS
        else:
            result["spurs"] = sim.spurs()
            result["spur_records"] = 1
    return result


def settled_residual(sim, kind):
    """RMS error of a type's decision-driven coefficients over the trace before the step."""
    columns = np.nonzero(DECISION & (COEF_TYPE == kind))[0]
    values = [error[running][:, columns].ravel() for close, running, error in sim.trace]
    values = np.concatenate(values) if values else np.zeros(0)
    return float(np.sqrt(np.mean(values.astype(np.float64) ** 2))) if values.size else math.nan


def recovery_times(branch, column, limit):
    """Samples from the step until the coefficient's error is first within the limit, per seed."""
    times = np.full(len(branch.seeds), -1, dtype=np.int64)
    for close, running, error in branch.trace:
        inside = running & (times < 0) & (np.abs(error[:, column]) <= limit)
        times[inside] = close[inside] - branch.step_start[inside]
    return times


def false_drop_rate(sim, kind):
    """Gaussian estimate of false drops per hour of converter time for one loop type."""
    cfg = sim.config
    nets = np.array(sim.change_nets[kind], dtype=np.float64)
    if nets.size < 16 or sim.quiet_samples == 0:
        return math.nan, math.nan, nets.size
    sigma = float(np.sqrt(np.mean(nets ** 2)))
    # The net movement has the parity of C, so the first dropping value is E + 1 or E + 2
    first = cfg.change_bound + 1 + ((cfg.change_bound + 1 - cfg.change_length) % 2)
    probability = math.erfc((first - 1) / (sigma * math.sqrt(2.0)))
    steps_per_sample = sim.quiet_steps[kind] / sim.quiet_samples
    blocks_per_hour = steps_per_sample * SAMPLE_RATE * 3600.0 / cfg.change_length
    return sigma, probability * blocks_per_hour, nets.size


def quantiles(values):
    values = np.asarray(values, dtype=np.float64)
    if values.size == 0:
        return math.nan, math.nan
    return float(np.median(values)), float(values.max())


def print_report(result, out=sys.stdout):
    """Prints the variant's table; returns 2 when a promised figure is missing, 1 on a miss."""
    sim = result["sim"]
    samples = result["samples"]
    seeds = len(sim.seeds)
    missing = []
    miss = False

    def line(text=""):
        print(text, file=out)

    line(f"variant {sim.variant.upper()}, {seeds} seeds, {sim.windows} windows, "
         f"{samples} samples (2^{math.log2(samples):.1f}), over-range samples {sim.over_range}")
    line(f"  {'loop':7s} {'locked':>7s} {'lock median':>12s} {'lock worst':>11s} "
         f"{'err@lock med':>13s} {'err@lock worst':>14s} {'unit':>6s}")
    for kind in range(sim.types):
        times = sim.first_lock[:, kind]
        in_time = (times >= 0) & (times <= SAMPLES_2_21)
        miss |= not in_time.all()
        median, worst = quantiles(times[times >= 0])
        worst_text = f"{int(worst):>11d}" if (times >= 0).all() else f"{'never':>11s}"
        error_median, error_worst = quantiles(sim.lock_errors[kind])
        if math.isnan(error_median):
            missing.append(f"{TYPE_NAMES[kind]} error at lock")
        line(f"  {TYPE_NAMES[kind]:7s} {int(in_time.sum()):>3d}/{seeds:<3d} {median:>12.0f} "
             f"{worst_text} {error_median:>13.3g} {error_worst:>14.3g} {UNIT_NAMES[kind]:>6s}")

    line("  residual (rms) while at each gear, and acquisition")
    gears = [f"g{g}" for g in range(MAX_GEAR + 1)] + ["acq"]
    line("  " + f"{'loop':7s}" + "".join(f"{g:>9s}" for g in gears))
    for kind in range(sim.types):
        windows = sim.gear_windows[kind]
        rms = np.sqrt(sim.gear_square[kind] / np.maximum(windows, 1))
        cells = [f"{r:>9.3g}" if n else f"{'-':>9s}" for r, n in zip(rms, windows)]
        line("  " + f"{TYPE_NAMES[kind]:7s}" + "".join(cells))

    final = np.abs(differential_error(sim.estimator.coef, sim.ideal))
    exponent = sim.estimator.exponent()
    parts = []
    for kind in range(sim.types):
        mask = DECISION & (COEF_TYPE == kind)
        parts.append(f"{TYPE_NAMES[kind]} {np.median(final[:, mask]):.3g}/{final[:, mask].max():.3g} "
                     f"{UNIT_NAMES[kind]} (exponent {exponent[:, mask].min()}..{exponent[:, mask].max()})")
    line(f"  final error median/worst: {', '.join(parts)}")

    if "spurs" in result:
        spurs = result["spurs"]
        miss |= bool(spurs.max() > result.get("limit", -66.0))
        line(f"  spurs after the run, 16,384-point FFT, {result['spur_records']} record(s), dBc: "
             f"image worst {spurs[:, 0].max():.1f} "
             f"median {np.median(spurs[:, 0]):.1f}, offset worst {spurs[:, 1].max():.1f} "
             f"median {np.median(spurs[:, 1]):.1f}")
        line(f"  image per seed: {' '.join(f'{v:.1f}' for v in spurs[:, 0])}")
    else:
        missing.append("spurs")

    quiet_from = sim.quiet_from
    drops = [(s, c) for s, c in sim.drop_samples if s > quiet_from]
    runaways = int(sim.estimator.runaways.sum())
    line(f"  drops after lock {len(sim.drop_samples)}, after 2^{math.log2(quiet_from):.0f} samples "
         f"{len(drops)}; runaways {runaways} ({sim.late_runaways} after 2^21 samples)")
    for kind in range(sim.types):
        sigma, rate, blocks = false_drop_rate(sim, kind)
        if math.isnan(rate):
            missing.append(f"{TYPE_NAMES[kind]} false-drop rate")
        line(f"  {TYPE_NAMES[kind]:7s} change blocks after 2^{math.log2(quiet_from):.0f} samples {blocks}, "
             f"net sd {sigma:.1f} steps, E/sd {sim.config.change_bound / sigma:.2f}, "
             f"estimated false drops per hour {rate:.3g}")

    if "recovery" in result:
        sub = result["step_sub"]
        line(f"  step change after 2^{math.log2(result['step_at']):.0f} samples on sub-converter {sub}, "
             f"time until back within twice the settled residual, samples (ms)")
        for kind, (residual, times) in result["recovery"].items():
            done = times >= 0
            median, worst = quantiles(times[done])
            text = (f"median {median:.0f} ({median / SAMPLE_RATE * 1e3:.1f}), "
                    f"worst {worst:.0f} ({worst / SAMPLE_RATE * 1e3:.1f})" if done.all() else
                    f"{int((~done).sum())} of {seeds} seeds not back after "
                    f"{result['step_samples']} samples")
            if not done.all() or math.isnan(residual):
                missing.append(f"{TYPE_NAMES[kind]} re-convergence")
            line(f"  {TYPE_NAMES[kind]:7s} settled residual {residual:.3g} {UNIT_NAMES[kind]}, {text}")
        line(f"  drops in the step run, {result['step_samples']} samples after the step: "
             f"{result['step_drops']}")

    if missing:
        line(f"  NOT COMPUTED: {', '.join(missing)}")
        return 2
    return 1 if miss else 0


def power_text(samples):
    exponent = math.log2(samples)
    return f"2^{exponent:.0f}" if exponent == int(exponent) else str(samples)


def print_point(sim, point, out=sys.stdout):
    """Per-seed figures at one checkpoint, the held spurs single-record and averaged."""

    def line(text=""):
        print(text, file=out)

    coefficient_names = ([f"o{k}" for k in range(SUBADCS)] + [f"g{k}" for k in range(SUBADCS)]
                         + [f"s{k}" for k in range(SUBADCS)])
    shown = [c for c in range(COEFS) if COEF_TYPE[c] < sim.types]
    figures = point["figures"]
    line(f"  held after {power_text(point['mark'])} samples: spurs in dBc on one record and "
         f"averaged over {AVERAGED_RECORDS} coherent records, error per coefficient "
         f"(LSB, ppm, ppm Ts; gain and skew sets without common mode), exponent in use")
    line("  " + f"{'seed':>5s} {'img1':>6s} {'off1':>6s} {'img16':>6s} {'off16':>6s} "
         f"{'ratio':>6s} " + "".join(f"{coefficient_names[c]:>7s}" for c in shown)
         + "  exponents o/g/s  first lock o/g/s, samples")
    for row, seed in enumerate(sim.seeds):
        error = point["error"][row]
        exponents = "/".join(
            ",".join(str(int(point["exponent"][row, c]))
                     for c in range(kind * SUBADCS, (kind + 1) * SUBADCS) if DECISION[c])
            for kind in range(sim.types))
        line("  " + f"{seed:>5d} " + " ".join(f"{v:>6.1f}" for v in figures[row])
             + f" {point['ratio'][row]:>6.3f} "
             + "".join(f" {error[c]:>6.2f}" if COEF_TYPE[c] == OFFSET else f" {error[c]:>6.0f}"
                       for c in shown) + "  " + exponents + "  "
             + "/".join(f"{int(t) // 1000}k" if t >= 0 else "never"
                        for t in sim.first_lock[row, :sim.types]))
    names = ("image, one record", "offset, one record", f"image, {AVERAGED_RECORDS} records",
             f"offset, {AVERAGED_RECORDS} records")
    summary = ", ".join(f"{name} {figures[:, i].max():.1f}/{np.median(figures[:, i]):.1f}"
                        for i, name in enumerate(names))
    line(f"  worst/median after {power_text(point['mark'])}: {summary}")
    for kind in range(1, sim.types):
        mask = DECISION & (COEF_TYPE == kind)
        values = np.abs(point["error"][:, mask])
        line(f"  {TYPE_NAMES[kind]} error rms {np.sqrt(np.mean(values ** 2)):.0f}, "
             f"worst {values.max():.0f} {UNIT_NAMES[kind]}")
    out.flush()


def print_modes(result, out=sys.stdout):
    sim = result["sim"]

    def line(text=""):
        print(text, file=out)

    if result["modes"]:
        line("  rms over seeds of the set's error per mode (slow: s_1..s_3 against s_0; "
             "fs/4: alternate signs; pair: the two half-rate modes), lowest exponent in use")
        kinds = [(GAIN, 1)] + ([(SKEW, 2)] if sim.types == 3 else [])
        line("  " + f"{'samples':>8s}" + "".join(
            f"{TYPE_NAMES[kind] + ' ' + name:>13s}" for kind, _ in kinds for name in MODES)
             + "  exponent g/s")
        for mark, gain_modes, skew_modes, exponent in result["modes"]:
            sets = [gain_modes, skew_modes][:len(kinds)]
            lowest = "/".join(str(int(exponent[:, np.nonzero(DECISION & (COEF_TYPE == kind))[0]]
                                     .min())) for kind, _ in kinds)
            line("  " + f"{power_text(mark):>8s}" + "".join(
                f"{modes[name]:>13.0f}" for modes in sets for name in MODES) + "  " + lowest)


def floor_figures(variant, seeds, tones, noise, band, peak_dbfs):
    """Spurs of the unmismatched converter through the identity correction."""
    converter = Converter(seeds, tones=tones, noise_rms=noise, gain=0.0, offset=0.0, skew=0.0,
                          band=band, peak_dbfs=peak_dbfs)
    coef = np.tile(IDENTITY, (len(seeds), 1))
    figures, _ = frozen_spurs(converter, Datapath(variant), coef,
                              np.full(len(seeds), 1 << 20, dtype=np.int64))
    return figures


def parse_triple(low, high):
    def parse(text):
        values = tuple(int(word) for word in text.split("/"))
        if len(values) != 3 or any(v < low or v > high for v in values):
            raise argparse.ArgumentTypeError(f"three values {low}..{high} as offset/gain/skew")
        return values
    return parse


def parse_pair(text):
    values = tuple(int(word) for word in text.split("/"))
    if len(values) != 2 or any(v < 0 or v > 65535 for v in values):
        raise argparse.ArgumentTypeError("two dead bands 0..65535 as gain/skew")
    return values


def parse_count(text):
    return int(eval(text, {"__builtins__": {}}))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", type=int, default=8, help="seeds per variant")
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--variant", choices=("gos", "go", "both"), default="both")
    parser.add_argument("--samples", type=parse_count, default=1 << 26,
                        help="samples to run, for example 2**28")
    defaults = LoopConfig()
    parser.add_argument("--acq", type=parse_triple(12, 20), default=tuple(defaults.acq),
                        help="offset/gain/skew acquisition exponents")
    parser.add_argument("--track", type=parse_triple(12, 20), default=tuple(defaults.track))
    parser.add_argument("--dwell", type=parse_triple(1, 1023), default=tuple(defaults.dwell),
                        help="offset/gain/skew dwell D")
    parser.add_argument("--n-lock", type=int, default=defaults.n_lock)
    parser.add_argument("--bound", type=int, default=defaults.bound)
    parser.add_argument("--alternation", type=int, default=defaults.alternation)
    parser.add_argument("--runaway", type=int, default=defaults.runaway)
    parser.add_argument("--change-length", type=int, default=defaults.change_length)
    parser.add_argument("--change-bound", type=int, default=defaults.change_bound)
    parser.add_argument("--deadband", type=parse_pair, default=tuple(defaults.deadband),
                        help="gain/skew centring dead bands, raw units")
    parser.add_argument("--step-at", type=parse_count, default=0,
                        help="sample of the step change (0: none), for example 2**27")
    parser.add_argument("--step-sub", type=int, default=2, choices=range(SUBADCS))
    parser.add_argument("--step-gain", type=float, default=0.005)
    parser.add_argument("--step-skew", type=float, default=0.003, help="fraction of the period")
    parser.add_argument("--tones", type=int, default=16)
    parser.add_argument("--noise", type=float, default=0.5, help="noise in LSB rms")
    parser.add_argument("--gain", type=float, default=0.03, help="gain mismatch corner")
    parser.add_argument("--offset", type=float, default=48.0, help="offset mismatch corner, LSB")
    parser.add_argument("--skew", type=float, default=0.01, help="skew mismatch corner, Ts")
    parser.add_argument("--uniform", action="store_true",
                        help="mismatch drawn uniformly inside the corners instead of at them")
    parser.add_argument("--spur-limit", type=float, default=-66.0)
    parser.add_argument("--alpha", type=parse_alpha, default=defaults.alpha_terms,
                        help="gain leak cancellation, up to three signed powers of two as "
                             "+1+2-4 (2^-1 + 2^-2 - 2^-4); 0 for none")
    parser.add_argument("--pin-s0", action="store_true",
                        help="s_0 takes no skew decision and moves by centring only")
    parser.add_argument("--zero-gain", action="store_true",
                        help="force the gain errors to zero once the gain loop has locked")
    parser.add_argument("--coherent", action="store_true",
                        help="tones on bins of the record while the loops run")
    parser.add_argument("--band", type=float, nargs=2, default=(0.05, 0.45),
                        help="band of the tones, fractions of fs")
    parser.add_argument("--peak", type=float, default=-6.0, help="composite peak, dBFS")
    parser.add_argument("--checkpoints", type=parse_count, nargs="*", default=[],
                        help="sample counts at which the held figures are taken per seed")
    parser.add_argument("--floor", action="store_true",
                        help="only the spurs of the unmismatched converter at identity")
    args = parser.parse_args()

    config = LoopConfig(args.acq, args.track, args.dwell, args.n_lock, args.bound,
                        args.alternation, args.runaway, args.change_length, args.change_bound,
                        args.deadband, args.alpha)
    seeds = list(range(args.first_seed, args.first_seed + args.seeds))
    band = tuple(args.band)
    if args.floor:
        for variant in ("gos", "go") if args.variant == "both" else (args.variant,):
            figures = floor_figures(variant, seeds, args.tones, args.noise, band, args.peak)
            print(f"floor {variant.upper()}, no mismatch, identity coefficients, {args.tones} "
                  f"tones, {args.noise} LSB noise: worst/median dBc")
            names = ("image, one record", "offset, one record",
                     f"image, {AVERAGED_RECORDS} records", f"offset, {AVERAGED_RECORDS} records")
            for i, name in enumerate(names):
                print(f"  {name}: {figures[:, i].max():.1f}/{np.median(figures[:, i]):.1f}")
        return 0
    if args.pin_s0:
        pin_s0()
    print(f"loop_model: {config.describe()}")
    print(f"  signal: {args.tones} tones in {band[0]}..{band[1]} fs at {args.peak} dBFS composite "
          f"peak, {'on bins' if args.coherent else 'detuned'} while the loops run; "
          f"s_0 {'pinned' if args.pin_s0 else 'deciding'}"
          f"{'; gain errors forced to zero after lock' if args.zero_gain else ''}")
    variants = ("gos", "go") if args.variant == "both" else (args.variant,)
    mismatch = {"gain": args.gain, "offset": args.offset, "skew": args.skew,
                "corner": not args.uniform}
    status = 0
    for variant in variants:
        start = time.time()
        result = run(variant, seeds, config, args.samples, step_at=args.step_at,
                     step_sub=args.step_sub, step_gain=args.step_gain, step_skew=args.step_skew,
                     tones=args.tones, noise=args.noise, mismatch=mismatch,
                     checkpoints=args.checkpoints, coherent=args.coherent, band=band,
                     peak_dbfs=args.peak, zero_gain=args.zero_gain)
        result["limit"] = args.spur_limit
        if not args.step_at:
            print("  no step change run (--step-at 0)")
        status = max(status, print_report(result))
        print_modes(result)
        print(f"  {time.time() - start:.0f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
