#!/usr/bin/env python3
"""Stimulus and expected values for the FFT and post stage unit bench.

The expected values follow the arithmetic of the channelizer specification directly: the
32-point decimation-in-frequency loop, the real split of every channel with its own mirror
bin, the orientation, the commutator sign and the gain, all on Python integers. The tables
are read from the RTL package, which is the specification's table."""
import argparse
import math
import random
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TABLE_PKG = ROOT / "rtl" / "chan" / "elb_chan_table_pkg.sv"

POINTS = 32
HALF_POINTS = 16
CHANNELS = 32
FRAMES_PER_GROUP = 8
DATA_W = 24
SPLIT_W = 25
OUT_W = 16
GAIN_ONE = 0x1000
GAIN_MAX = 0xFFFF
INPUT_CODE_MAX = 1 << 15
BRANCH_SHIFT = 14
TWIDDLE_FRAC = 16
OUT_SHIFT = 20
# Completions of frame 0 are kept this many cycles apart, so that the bench's change of the
# gains after each group's first set always lands between two shadow loads
FRAME0_SPACING = 24


def read_tables():
    text = TABLE_PKG.read_text()
    tables = {}
    for match in re.finditer(r"localparam[^\n]*?\b(\w+)\[(\d+)\]\s*=\s*'\{(.*?)\};", text, re.S):
        name, size, body = match.group(1), int(match.group(2)), match.group(3)
        values = [int(v.replace("18'sd", "").replace(" ", "")) for v in body.replace("\n", "").split(",")]
        assert len(values) == size, name
        tables[name] = values
    return tables


TABLES = read_tables()


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def twmul(point, cos, sin):
    a, b = point
    return (rnd(a * cos - b * sin, TWIDDLE_FRAC), rnd(a * sin + b * cos, TWIDDLE_FRAC))


def bitrev5(k):
    return int(f"{k:05b}"[::-1], 2)


def fft32(z):
    v = list(z)
    span = 16
    while span >= 1:
        for block in range(0, POINTS, 2 * span):
            for n in range(span):
                p, q = v[block + n], v[block + n + span]
                e = n * 16 // span
                v[block + n] = (p[0] + q[0], p[1] + q[1])
                v[block + n + span] = twmul((p[0] - q[0], p[1] - q[1]), TABLES["W32_COS"][e], TABLES["W32_SIN"][e])
                for value in v[block + n] + v[block + n + span]:
                    assert fits(value, DATA_W), "FFT value outside the data width"
        span //= 2
    return [v[bitrev5(k)] for k in range(POINTS)]


def sat16(value):
    top = (1 << (OUT_W - 1)) - 1
    if value > top:
        return top, True
    if value < -top - 1:
        return -top - 1, True
    return value, False


def post(bins, frame, gains, mask, history_ok):
    samples, count = [], 0
    for c in range(CHANNELS):
        a = bins[c]
        mirror = bins[(CHANNELS - c) % CHANNELS]
        b = (mirror[0], -mirror[1])
        e = (a[0] + b[0], a[1] + b[1])
        d = (a[0] - b[0], a[1] - b[1])
        t = twmul(d, TABLES["W64_COS"][c], TABLES["W64_SIN"][c])
        x2 = (e[0] + t[1], e[1] - t[0])
        for value in e + d + t + x2:
            assert fits(value, SPLIT_W), "split value outside its width"
        i0, q0 = x2[0], -x2[1]
        if c % 2 == 1 and frame % 2 == 1:
            i0, q0 = -i0, -q0
        i, sat_i = sat16(rnd(i0 * gains[c], OUT_SHIFT))
        q, sat_q = sat16(rnd(q0 * gains[c], OUT_SHIFT))
        samples.append((i, q))
        if history_ok and (mask >> c) & 1 and (sat_i or sat_q):
            count += 1
    return samples, count


def branch_limits():
    """Largest |y_p| the filter can give: full-scale codes with the signs of the taps."""
    h = TABLES["PROTO_COEF"]
    return [rnd(INPUT_CODE_MAX * sum(abs(h[p + 64 * k]) for k in range(4)), BRANCH_SHIFT) for p in range(64)]


LIMITS = branch_limits()


def frame_points(y):
    """z[n] = y[2n] + j y[2n+1]; half 0 carries z[16..31], half 1 carries z[0..15]."""
    z = [(y[2 * n], y[2 * n + 1]) for n in range(POINTS)]
    return z[HALF_POINTS:], z[:HALF_POINTS]


def random_frame(rng, style):
    if style == "small":
        return [rng.randint(-1000, 1000) for _ in range(64)]
    if style == "full":
        return [rng.choice((-1, 1)) * LIMITS[p] for p in range(64)]
    return [rng.randint(-LIMITS[p], LIMITS[p]) for p in range(64)]


def worst_case_frames():
    """Sign patterns that drive one output of the FFT or of the split to its largest size."""
    frames = []
    for k in range(POINTS):
        for part in (0, 1):
            y = []
            for n in range(POINTS):
                angle = -2 * math.pi * n * k / POINTS
                # Re Z = sum y2n cos + y2n+1 (-sin); Im Z = sum y2n sin + y2n+1 cos
                weights = (math.cos(angle), -math.sin(angle)) if part == 0 else (math.sin(angle), math.cos(angle))
                y += [LIMITS[2 * n] if weights[0] >= 0 else -LIMITS[2 * n],
                      LIMITS[2 * n + 1] if weights[1] >= 0 else -LIMITS[2 * n + 1]]
            frames.append(y)
    for c in range(CHANNELS):
        for part in (0, 1):
            y = []
            for p in range(64):
                angle = -2 * math.pi * p * c / 64
                weight = math.cos(angle) if part == 0 else math.sin(angle)
                y.append(LIMITS[p] if weight >= 0 else -LIMITS[p])
            frames.append(y)
            frames.append([-value for value in y])
    frames.append(list(LIMITS))
    frames.append([-value for value in LIMITS])
    return frames


def tie_bins(rng):
    """Bins of one frame where the split's twiddle sums of many channels fall exactly half
    way between two outputs, so that the rounding of both signs is seen."""
    bins = [(rng.randint(-(1 << 20), 1 << 20), rng.randint(-(1 << 20), 1 << 20)) for _ in range(POINTS)]
    for c in range(1, HALF_POINTS):
        if rng.random() < 0.3:
            continue
        cos, sin = TABLES["W64_COS"][c], TABLES["W64_SIN"][c]
        target = rng.choice(("im", "re"))
        # Solve dr s + di c (or dr c - di s) = 2^15 modulo 2^16 for di
        modulus = 1 << TWIDDLE_FRAC
        found = None
        for _ in range(64):
            dr = rng.randint(-(1 << 20), 1 << 20)
            fixed, factor = (dr * sin, cos) if target == "im" else (dr * cos, -sin)
            rest = ((1 << (TWIDDLE_FRAC - 1)) - fixed) % modulus
            common = math.gcd(factor % modulus, modulus)
            if rest % common == 0:
                step = modulus // common
                base = (rest // common) * pow((factor // common) % step, -1, step) % step if step > 1 else 0
                found = (dr, base + step * rng.randint(-((1 << 20) // step), (1 << 20) // step))
                break
        if found is None:
            continue
        dr, di = found
        a = bins[c]
        bins[POINTS - c] = (a[0] - dr, di - a[1])
    return bins


def post_stream(rng, frames_wanted):
    """Bins straight into the post stage: part 0 and part 1 in consecutive cycles."""
    stream = Stream()
    frame = 0
    history_ok = 1
    for _ in range(frames_wanted):
        bins = tie_bins(rng)
        stream.cycles.append(("bins", frame, history_ok, bins))
        stream.idle(rng.choice((0, 0, 0, 1, 4)))
        frame = (frame + 1) % FRAMES_PER_GROUP
        if frame == 0:
            history_ok = 1 if rng.random() < 0.8 else 0
    stream.idle(4)
    return stream


def random_config(rng, style):
    gains = []
    for _ in range(CHANNELS):
        pick = rng.random()
        if style == "saturate" and pick < 0.5:
            gains.append(GAIN_MAX)
        elif pick < 0.2:
            gains.append(GAIN_ONE)
        elif pick < 0.3:
            gains.append(GAIN_MAX)
        elif pick < 0.35:
            gains.append(0)
        else:
            gains.append(rng.randint(0, GAIN_MAX))
    mask = rng.getrandbits(CHANNELS) if rng.random() < 0.7 else (1 << CHANNELS) - 1
    return mask, gains


class Stream:
    """Cycles of the filter's output: None for an idle cycle, or (half, frame, history_ok, points)."""

    def __init__(self):
        self.cycles = []

    def idle(self, count):
        self.cycles += [None] * count

    def half(self, half, frame, history_ok, points):
        self.cycles.append((half, frame, history_ok, points))


def build_stream(rng, case, frames_wanted):
    stream = Stream()
    stream.idle(rng.randint(0, 3))
    worst = worst_case_frames() if case == "full_scale" else []
    frame = 0
    history_ok = 1
    made = 0
    while made < frames_wanted:
        if case == "full_scale":
            y = worst[made % len(worst)] if made < len(worst) else random_frame(rng, "full")
        elif case == "saturate":
            y = random_frame(rng, rng.choice(("full", "uniform")))
        else:
            y = random_frame(rng, rng.choice(("uniform", "uniform", "small", "full")))
        high, low = frame_points(y)
        first, second = (0, high), (1, low)
        if case == "order_gaps" and rng.random() < 0.3:
            first, second = second, first
        # An abandoned half of a frame that never completes, taken over by the next arrival
        if case == "order_gaps" and rng.random() < 0.1:
            stream.half(first[0], rng.randrange(FRAMES_PER_GROUP), rng.randint(0, 1),
                        frame_points(random_frame(rng, "uniform"))[first[0] ^ 1])
            stream.idle(rng.choice((0, 0, 1, 5)))
        stream.half(first[0], frame, history_ok, first[1])
        if case == "order_gaps":
            stream.idle(rng.choice((0, 0, 1, 2, 3, 7, 20)))
        elif case == "random":
            stream.idle(rng.choice((0, 0, 0, 1, 2)))
        stream.half(second[0], frame, history_ok, second[1])
        if case == "order_gaps":
            stream.idle(rng.choice((0, 0, 1, 2, 9)))
        elif case == "random":
            stream.idle(rng.choice((0, 0, 0, 1, 3)))
        made += 1
        frame = (frame + 1) % FRAMES_PER_GROUP
        if frame == 0:
            history_ok = 1 if rng.random() < 0.8 else 0
        # A new anchor now and then: the frame numbers restart
        if case in ("random", "order_gaps") and rng.random() < 0.03:
            frame = 0
            history_ok = 0
    stream.idle(4)
    return stream


def space_frame0(stream):
    """Pairs the halves as the FFT does, and spaces the completions of frame 0."""
    spaced = []
    pending = None
    last_frame0 = None
    for event in stream.cycles:
        if event is not None:
            half, frame, history_ok, _ = event
            completes = (pending is not None and pending[0] != half and pending[1] == frame
                         and pending[2] == history_ok)
            if completes and frame == 0:
                if last_frame0 is not None and len(spaced) - last_frame0 < FRAME0_SPACING:
                    spaced += [None] * (FRAME0_SPACING - (len(spaced) - last_frame0))
                last_frame0 = len(spaced)
            pending = None if completes else event
        spaced.append(event)
    stream.cycles = spaced


def expected(stream, configs):
    fft_lines, post_lines, saturation_lines = [], [], []
    pending = None
    shadow = ((1 << CHANNELS) - 1, [GAIN_ONE] * CHANNELS)
    frame0_seen = 0
    for event in stream.cycles:
        if event is None:
            continue
        half, frame, history_ok, points = event
        if half == "bins":
            bins = points
            if frame == 0:
                shadow = configs[frame0_seen]
                frame0_seen += 1
            mask, gains = shadow
            samples, count = post(bins, frame, gains, mask, history_ok)
            saturation_lines.append([count])
            for set_index in (0, 1):
                line = [set_index, frame, history_ok, mask & 0xFFFF, mask >> 16]
                for port in (0, 1):
                    for j in range(8):
                        line += samples[16 * port + 8 * set_index + j]
                post_lines.append(line)
            continue
        if not (pending is not None and pending[0] != half and pending[1] == frame and pending[2] == history_ok):
            pending = event
            continue
        low = points if half == 1 else pending[3]
        high = points if half == 0 else pending[3]
        pending = None
        bins = fft32(low + high)
        for part in (0, 1):
            values = [value for k in range(part, POINTS, 2) for value in bins[k]]
            fft_lines.append([part, frame, history_ok] + values)
        if frame == 0:
            shadow = configs[frame0_seen]
            frame0_seen += 1
        mask, gains = shadow
        samples, count = post(bins, frame, gains, mask, history_ok)
        saturation_lines.append([count])
        for set_index in (0, 1):
            line = [set_index, frame, history_ok, mask & 0xFFFF, mask >> 16]
            for port in (0, 1):
                for j in range(8):
                    line += samples[16 * port + 8 * set_index + j]
            post_lines.append(line)
    return fft_lines, post_lines, saturation_lines, frame0_seen


def write(path, lines):
    path.write_text("".join(" ".join(str(v) for v in line) + "\n" for line in lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=("random", "full_scale", "order_gaps", "saturate", "post_ties"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=400)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    rng = random.Random(f"{args.case}-{args.seed}")
    args.out.mkdir(parents=True, exist_ok=True)

    if args.case == "post_ties":
        stream = post_stream(rng, args.frames)
    else:
        stream = build_stream(rng, args.case, args.frames)
        space_frame0(stream)
    configs = [random_config(rng, args.case) for _ in range(args.frames + 2)]
    if args.case == "full_scale":
        configs = [((1 << CHANNELS) - 1, [GAIN_ONE if n % 2 == 0 else GAIN_MAX] * CHANNELS) for n in range(len(configs))]
    fft_lines, post_lines, saturation_lines, used = expected(stream, configs)

    stimulus = []
    for event in stream.cycles:
        if event is None:
            stimulus.append([0])
        elif event[0] == "bins":
            # Straight into the post stage: part 0, then part 1 in the next cycle
            _, frame, history_ok, bins = event
            for part in (0, 1):
                stimulus.append([2, part, frame, history_ok] + [v for k in range(part, POINTS, 2) for v in bins[k]])
        else:
            half, frame, history_ok, points = event
            stimulus.append([1, half, frame, history_ok] + [value for point in points for value in point])
    write(args.out / "stimulus.txt", stimulus)
    write(args.out / "config.txt", [[mask] + gains for mask, gains in configs[:used + 1]])
    write(args.out / "fft_expected.txt", fft_lines)
    write(args.out / "post_expected.txt", post_lines)
    write(args.out / "saturation_expected.txt", saturation_lines)
    saturated = sum(line[0] for line in saturation_lines)
    print(f"{args.case} seed {args.seed}: {len(stream.cycles)} cycles, {len(fft_lines) // 2} frames, "
          f"{used} groups, {saturated} counted saturations")


if __name__ == "__main__":
    main()
