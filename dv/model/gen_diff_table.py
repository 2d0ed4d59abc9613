#!/usr/bin/env python3
"""Generate the skew differentiator table: rtl/elb_diff_pkg.sv and doc/diff_table.rst."""

import argparse
import re
from pathlib import Path

import numpy as np

BAND_LO = 0.1 * np.pi
BAND_HI = 0.9 * np.pi
DESIGN_GRID = np.linspace(BAND_LO, BAND_HI, 4001)
CHECK_GRID = np.linspace(BAND_LO, BAND_HI, 40001)
MAX_DIGITS = 3
SKEW_REF = 0.01
SPUR_TARGET_DBC = -66.0
SPUR_MARGIN_DB = 3.0
TAPS_HALF_CHOICES = (11, 13)
FRAC_CHOICES = (12, 13, 14)

REPO = Path(__file__).resolve().parents[2]


def basis(taps_half, grid):
    m = np.arange(1, taps_half + 1)
    return 2.0 * np.sin(np.outer(grid, m))


def max_error(h, grid=CHECK_GRID):
    return float(np.max(np.abs(basis(len(h), grid) @ h - grid)))


def spur_dbc(err):
    return 20.0 * np.log10(SKEW_REF * err)


def minimax(taps_half, fixed=None, iters=1500):
    """Lawson iteration on the free taps, with some taps held at given values."""
    fixed = fixed or {}
    a = basis(taps_half, DESIGN_GRID)
    held = np.zeros(taps_half)
    for m, value in fixed.items():
        held[m - 1] = value
    free = [i for i in range(taps_half) if (i + 1) not in fixed]
    h = held.copy()
    if not free:
        return h
    target = DESIGN_GRID - a @ held
    a_free = a[:, free]
    weight = np.full(len(DESIGN_GRID), 1.0 / len(DESIGN_GRID))
    best_err, best_x = np.inf, None
    for _ in range(iters):
        root = np.sqrt(weight)
        x, *_ = np.linalg.lstsq(a_free * root[:, None], target * root, rcond=None)
        err = np.abs(a_free @ x - target)
        if err.max() < best_err:
            best_err, best_x = err.max(), x
        weight = weight * err
        weight /= weight.sum()
    h[free] = best_x
    return h


def spt_values(frac):
    """Integers up to 2^(frac+1) with at most MAX_DIGITS signed power-of-two terms."""
    powers = [s * (1 << p) for p in range(frac + 2) for s in (1, -1)]
    values = {0}
    for _ in range(MAX_DIGITS):
        values |= {v + p for v in values for p in powers}
    return np.array(sorted(v for v in values if abs(v) <= (1 << (frac + 1))))


def near(values, x, count):
    i = int(np.searchsorted(values, x))
    return values[max(0, i - count):i + count]


def quantize(taps_half, frac):
    """Successive quantization with re-optimization, then a local search."""
    values = spt_values(frac)
    scale = float(1 << frac)
    h = minimax(taps_half)
    fixed = {}
    for idx in np.argsort(-np.abs(h)):
        m = int(idx) + 1
        best = None
        for cand in near(values, h[idx] * scale, 2):
            trial = dict(fixed)
            trial[m] = cand / scale
            h_trial = minimax(taps_half, trial, iters=300)
            err = max_error(h_trial, DESIGN_GRID)
            if best is None or err < best[0]:
                best = (err, cand, h_trial)
        fixed[m] = best[1] / scale
        h = best[2]
    coef = np.array([int(round(fixed[m] * scale)) for m in range(1, taps_half + 1)])

    a = basis(taps_half, DESIGN_GRID) / scale

    def cost(c):
        return float(np.max(np.abs(a @ c - DESIGN_GRID)))

    current = cost(coef)
    improved = True
    while improved:
        improved = False
        for i in range(taps_half):
            for cand in near(values, coef[i], 3):
                trial = coef.copy()
                trial[i] = cand
                err = cost(trial)
                if err < current - 1e-12:
                    coef, current, improved = trial, err, True
        if improved:
            continue
        for i in range(taps_half):
            for j in range(i + 1, taps_half):
                for ci in near(values, coef[i], 2):
                    for cj in near(values, coef[j], 2):
                        trial = coef.copy()
                        trial[i] = ci
                        trial[j] = cj
                        err = cost(trial)
                        if err < current - 1e-12:
                            coef, current, improved = trial, err, True
    return coef


def csd_digits(value):
    """Non-adjacent form as (shift, sign) pairs, least significant first."""
    digits = []
    shift = 0
    while value != 0:
        if value & 1:
            digit = 2 - (value & 3)
            digits.append((shift, digit))
            value -= digit
        value >>= 1
        shift += 1
    return digits


def pkg_int(text, name):
    match = re.search(r"localparam\s+int\s+unsigned\s+" + name + r"\s*=\s*(\d+)\s*;", text)
    if not match:
        raise SystemExit(f"{name} not found in elb_pkg.sv")
    return int(match.group(1))


def signed_width(magnitude):
    """Two's-complement width holding every value in [-magnitude, magnitude]."""
    width = 1
    while (1 << (width - 1)) - 1 < magnitude:
        width += 1
    return width


def sv_list(items):
    return "'{" + ", ".join(str(i) for i in items) + "}"


def write_pkg(path, taps_half, frac, coef, digits, widths):
    shifts = [[d[0] for d in dl] + [0] * (MAX_DIGITS - len(dl)) for dl in digits]
    signs = [[d[1] for d in dl] + [0] * (MAX_DIGITS - len(dl)) for dl in digits]
    lines = [
        "// Generated by dv/model/gen_diff_table.py, do not edit",
        "package elb_diff_pkg;",
        "",
        "  // Differentiator D[j] = sum over m of DIFF_COEF[m-1] * (v[j+m] - v[j-m])",
        f"  localparam int unsigned DIFF_TAPS_HALF = {taps_half};",
        f"  localparam int unsigned DIFF_FRAC = {frac};",
        f"  localparam int unsigned DIFF_DIGITS = {MAX_DIGITS};",
        "",
        "  // Tap values, m = 1 first",
        "  localparam int DIFF_COEF[DIFF_TAPS_HALF] = '{",
    ]
    lines += [f"      {c}{',' if i < taps_half - 1 else ''}" for i, c in enumerate(coef)]
    lines += [
        "  };",
        "",
        "  // Signed power-of-two digits per tap, unused digits have sign 0",
        "  localparam int DIFF_DIGIT_SHIFT[DIFF_TAPS_HALF][DIFF_DIGITS] = '{",
    ]
    lines += [f"      {sv_list(s)}{',' if i < taps_half - 1 else ''}" for i, s in enumerate(shifts)]
    lines += ["  };", "  localparam int DIFF_DIGIT_SIGN[DIFF_TAPS_HALF][DIFF_DIGITS] = '{"]
    lines += [f"      {sv_list(s)}{',' if i < taps_half - 1 else ''}" for i, s in enumerate(signs)]
    lines += [
        "  };",
        "",
        "  // Widths that hold every value of their operand types",
        f"  localparam int unsigned DIFF_COEF_ABS_SUM = {widths['abs_sum']};",
        f"  localparam int unsigned DIFF_PAIR_W = {widths['pair']};",
        f"  localparam int unsigned DIFF_SUM_W = {widths['sum']};",
        f"  localparam int unsigned DIFF_OUT_W = {widths['out']};",
        f"  localparam int unsigned SKEW_PROD_W = {widths['prod']};",
        f"  localparam int unsigned SKEW_CORR_W = {widths['corr']};",
        f"  localparam int unsigned SKEW_SUM_W = {widths['ysum']};",
        "",
        "endpackage",
        "",
    ]
    path.write_text("\n".join(lines))


def rst_table(header, rows):
    cols = list(zip(header, *rows))
    size = [max(len(str(c)) for c in col) for col in cols]
    rule = "  ".join("=" * s for s in size)
    out = [rule, "  ".join(str(h).ljust(s) for h, s in zip(header, size)).rstrip(), rule]
    out += ["  ".join(str(c).ljust(s) for c, s in zip(r, size)).rstrip() for r in rows]
    out.append(rule)
    return out


def digit_text(dl):
    parts = []
    for shift, sign in reversed(dl):
        parts.append(("+" if sign > 0 else "-") + f"2^{shift}")
    return " ".join(parts)


def write_rst(path, choice, frac, coef, digits, figures, widths):
    taps_half = len(coef)
    lines = [
        ".. Generated by dv/model/gen_diff_table.py, do not edit",
        "",
        "The skew stage estimates the derivative of the gain and offset corrected",
        f"samples with an antisymmetric filter of {2 * taps_half + 1} taps,",
        "",
        ".. math::",
        "",
        f"   D[j] = \\sum_{{m=1}}^{{{taps_half}}} H_m \\, (v[j+m] - v[j-m]), \\qquad",
        f"   d[j] = (D[j] + 2^{{{frac - 1}}}) \\gg {frac}",
        "",
        f"so the tap weights are h_m = H_m / 2^{frac}. Every H_m has at most three",
        "nonzero signed power-of-two digits, so the filter needs adders only. The",
        "filter approximates the ideal derivative, whose response is",
        "2 sum h_m sin(m w) = w, over 0.1 pi to 0.9 pi rad/sample (0.05 to 0.45 fs).",
        "",
    ]
    lines += rst_table(
        ["m", "H_m", f"h_m = H_m / 2^{frac}", "digits"],
        [[m + 1, coef[m], f"{coef[m] / (1 << frac):.6f}", digit_text(digits[m])]
         for m in range(taps_half)],
    )
    lines += [
        "",
        "Derivative error",
        "^^^^^^^^^^^^^^^^",
        "",
        "The error is the largest value of \\|2 sum h_m sin(m w) - w\\| over the band,",
        "in rad/sample. A skew of s (in sample periods) moves a tone of frequency w",
        "by s times its derivative, so after correction the residue of a full-scale",
        "tone is at most s times the derivative error. We take the image spur as",
        "",
        ".. math::",
        "",
        "   P_{spur} \\approx 20 \\log_{10}(s \\, e_{max}) \\; \\mathrm{dBc}",
        "",
        f"with s = {SKEW_REF} (1% skew). This counts the whole residue in one image,",
        "so it is an upper estimate for the derivative error alone. The second-order",
        "term of the skew (s^2 w^2 / 2) is not included.",
        "",
    ]
    rows = []
    for k, f, cont, quant in figures:
        rows.append([2 * k + 1, f, f"{cont:.4f}", f"{spur_dbc(cont):.1f}",
                     f"{quant:.4f}", f"{spur_dbc(quant):.1f}"])
    lines += rst_table(
        ["taps", "F", "continuous e_max", "dBc", "quantized e_max", "dBc"], rows)
    lines += [
        "",
        f"The table must reach {SPUR_TARGET_DBC - SPUR_MARGIN_DB:.0f} dBc by this estimate",
        f"(the {SPUR_TARGET_DBC:.0f} dBc target with {SPUR_MARGIN_DB:.0f} dB of margin).",
        f"The shortest length that does is used, here {2 * choice + 1} taps with",
        f"F = {frac}.",
        "",
        "Widths",
        "^^^^^^",
        "",
        "The widths hold every value of the 17-bit v sample and of the 12-bit",
        "datapath skew, so nothing wraps for any input or coefficient.",
        "",
    ]
    lines += rst_table(
        ["quantity", "bits (signed)"],
        [["v[j+m] - v[j-m]", widths["pair"]],
         ["D[j]", widths["sum"]],
         ["d[j]", widths["out"]],
         ["s_k d[j]", widths["prod"]],
         ["c[j]", widths["corr"]],
         ["v[j] + c[j]", widths["ysum"]]],
    )
    lines.append("")
    path.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pkg", default=str(REPO / "rtl" / "elb_diff_pkg.sv"))
    parser.add_argument("--rst", default=str(REPO / "doc" / "diff_table.rst"))
    args = parser.parse_args()

    pkg_text = (REPO / "rtl" / "elb_pkg.sv").read_text()
    v_w = pkg_int(pkg_text, "V_W")
    skew_dp_w = pkg_int(pkg_text, "SKEW_DP_W")

    limit = SPUR_TARGET_DBC - SPUR_MARGIN_DB
    figures = []
    chosen = None
    for taps_half in TAPS_HALF_CHOICES:
        cont = max_error(minimax(taps_half))
        best = None
        for frac in FRAC_CHOICES:
            coef = quantize(taps_half, frac)
            err = max_error(coef / float(1 << frac))
            # Keep the smallest F unless a larger one gains more than 0.1 dB
            if best is None or spur_dbc(err) < spur_dbc(best[2]) - 0.1:
                best = (frac, coef, err)
        figures.append((taps_half, best[0], cont, best[2]))
        print(f"K={taps_half} F={best[0]} continuous {cont:.5f} quantized {best[2]:.5f} "
              f"({spur_dbc(best[2]):.2f} dBc)")
        if chosen is None and spur_dbc(best[2]) <= limit:
            chosen = (taps_half, best[0], best[1])
    if chosen is None:
        raise SystemExit("no table length meets the spur estimate")
    taps_half, frac, coef = chosen
    digits = [csd_digits(int(c)) for c in coef]
    assert all(len(d) <= MAX_DIGITS for d in digits)
    assert all(sum(s << p for p, s in d) == c for d, c in zip(digits, coef))

    # Widths for any v of V_W bits and any skew of SKEW_DP_W bits
    v_max = 1 << (v_w - 1)
    abs_sum = int(np.sum(np.abs(coef)))
    pair_max = 2 * v_max - 1
    sum_max = abs_sum * pair_max + (1 << (frac - 1))
    out_max = sum_max >> frac
    prod_max = (1 << (skew_dp_w - 1)) * out_max
    corr_max = (prod_max + (1 << 15)) >> 16
    widths = {
        "abs_sum": abs_sum,
        "pair": signed_width(pair_max),
        "sum": signed_width(sum_max),
        "out": signed_width(out_max),
        "prod": signed_width(prod_max),
        "corr": signed_width(corr_max),
        "ysum": signed_width(v_max + corr_max),
    }
    write_pkg(Path(args.pkg), taps_half, frac, [int(c) for c in coef], digits, widths)
    write_rst(Path(args.rst), taps_half, frac, [int(c) for c in coef], digits,
              figures, widths)
    print(f"chose K={taps_half} F={frac} H={[int(c) for c in coef]} widths={widths}")


if __name__ == "__main__":
    main()
