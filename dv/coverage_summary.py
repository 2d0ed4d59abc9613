#!/usr/bin/env python3
"""Line and branch coverage of the RTL per file, and the cover points, from a merged Verilator
coverage data file. The RTL is the set of files in the given file lists. Fails if a test left no
data file, if a point lies outside the RTL (an exclusion is missing), if a line of the data file
or of verilator_coverage's summary cannot be parsed, if the totals differ from that summary, if a
constant function left out below is missing or called at run time, if the line or branch
figure is under the minimum, or if a cover point of the checker is missing or never hit."""
import argparse
import re
import sys
from pathlib import Path

TYPES = ("line", "branch")
VARIANTS = ("gos", "go")
REPORT_LINE = re.compile(r"\s*(\w+)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)")

# Functions that are called only to set localparams, so they run at elaboration and never in
# simulation, and have no hardware of their own. Their points are left out. The script fails if
# one is missing or is called anywhere but in a localparam, a genvar loop, the condition of a
# named generate block or another function listed here.
CONSTANT_FUNCTIONS = {
    "rtl/elb_skew_corr.sv": ["count_digits", "term_position", "digit_sign", "digit_shift",
                             "tree_constant", "level_terms", "level_base", "tree_levels"],
    "rtl/elb_tmr_store.sv": ["mask_width", "signed_word", "pack_bits", "next_present",
                             "next_absent"],
    "rtl/elb_lms_step.sv": ["bound_table"],
}
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*(?:cover\s+property)?\s*$")


def read_points(path):
    points = []
    for raw in Path(path).read_text(errors="replace").splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            if raw.startswith("C "):
                sys.exit(f"coverage_summary: unparsed line in {path}: {raw[:120]}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def read_report(path, errors):
    totals = {}
    lines = Path(path).read_text().splitlines()
    if not lines or lines[0].strip() != "Coverage Summary:":
        errors.append(f"{path} does not start with 'Coverage Summary:'")
    for raw in lines[1:]:
        if not raw.strip():
            continue
        match = REPORT_LINE.fullmatch(raw)
        if not match:
            errors.append(f"unparsed line in {path}: {raw.strip()[:120]}")
            continue
        totals[match.group(1)] = [int(match.group(2)), int(match.group(3))]
    return totals


def variant_of(point):
    hier = point.get("h", "")
    for variant in VARIANTS:
        if f".g_{variant}." in hier:
            return variant
    return None


def rtl_files(lists):
    files = []
    for file_list in lists.split(","):
        for line in Path(file_list).read_text().splitlines():
            line = line.split("//", 1)[0].strip()
            if line and not line.startswith(("+", "-")) and line not in files:
                files.append(line)
    return files


def constant_spans(errors):
    spans = {}
    for path, names in CONSTANT_FUNCTIONS.items():
        lines = Path(path).read_text().splitlines()
        found = {}
        for number, text in enumerate(lines, 1):
            match = re.match(r"\s*function\s+automatic\b.*?\b(\w+)\s*\(", text)
            if match and match.group(1) in names:
                last = next((n for n in range(number, len(lines) + 1)
                             if re.match(r"\s*endfunction\b", lines[n - 1])), None)
                found[match.group(1)] = (number, last or number)
        for name in names:
            if name not in found:
                errors.append(f"{path}: excluded constant function {name} not found")
        for number, text in enumerate(lines, 1):
            for name in re.findall(r"\b(\w+)\s*\(", text):
                if name not in found or re.match(r"\s*function\b", text):
                    continue
                inside = any(first <= number <= last for first, last in found.values())
                generate = re.search(r"\bbegin\s*:|\bgenvar\b", text)
                if not inside and "localparam" not in text and not generate:
                    errors.append(f"{path}:{number}: {name} is called at run time, so its "
                                  "coverage exclusion no longer holds")
        spans[path] = list(found.values())
    return spans


def pct(hit, total):
    return f"{100.0 * hit / total:5.1f}% ({hit}/{total})" if total else "   -   (0/0)"


def cover_name(point):
    # The path below the bound checker, the same in both variants
    hier = point.get("h", "")
    match = re.search(r"\.u_tiadc\.(.*)$", hier)
    return match.group(1) if match else hier


def cover_section(points, checker, errors):
    labels = []
    for raw in Path(checker).read_text().splitlines():
        match = COVER_LABEL.match(raw)
        if match:
            labels.append(match.group(1))
    if not labels:
        errors.append(f"no cover labels found in {checker}")
    counts = {}
    for p in points:
        per_variant = counts.setdefault(cover_name(p), {v: None for v in VARIANTS})
        variant = variant_of(p)
        if variant is None:
            errors.append(f"cover point {p.get('h')} belongs to no variant")
            continue
        per_variant[variant] = (per_variant[variant] or 0) + p["count"]
    seen = {re.split(r"\.|__DOT__", name)[-1] for name in counts}
    for label in labels:
        if label not in seen:
            errors.append(f"cover point {label} of {checker} is not in the coverage data")

    def show(count):
        return "-" if count is None else str(count)

    never = [name for name, c in counts.items() if not sum(v or 0 for v in c.values())]
    print(f"\nCover points: {len(counts) - len(never)} of {len(counts)} hit")
    print(f"{'cover point':60} {'gos':>9} {'go':>9}")
    for name in sorted(counts):
        flag = "  NEVER HIT" if name in never else ""
        print(f"{name:60} {show(counts[name]['gos']):>9} {show(counts[name]['go']):>9}{flag}")
    for name in never:
        errors.append(f"cover point {name} never hit")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--rtl", required=True, help="comma-separated RTL file lists")
    parser.add_argument("--report", required=True, help="verilator_coverage --report summary output")
    parser.add_argument("--run", required=True, help="test run folder with results.tsv and */*.dat")
    parser.add_argument("--min", type=float, required=True, help="minimum line and branch percent")
    parser.add_argument("--cover", required=True, help="the cover point checker")
    parser.add_argument("--worst", type=int, default=10)
    parser.add_argument("--lines", type=int, default=6)
    args = parser.parse_args()
    errors = []
    spans = constant_spans(errors)

    tests = len(Path(args.run, "results.tsv").read_text().splitlines()) - 1
    data = len(list(Path(args.run).glob("*/*.dat")))
    if tests < 1 or data != tests:
        errors.append(f"{tests} tests ran but {data} coverage data files were written")

    files = rtl_files(args.rtl)
    all_points = read_points(args.merged)
    raw_points = [p for p in all_points if p.get("t") in TYPES]
    user_points = [p for p in all_points if p.get("t") == "user"]
    points = [p for p in raw_points
              if not any(first <= int(p["l"]) <= last for first, last in spans.get(p["f"], []))]
    outside = sorted({p["f"] for p in points if p["f"] not in files})
    if outside:
        errors.append("coverage points outside the RTL (exclusion missing): " + ", ".join(outside))
    if not points:
        errors.append("no line or branch points in " + args.merged)

    stats = {f: {t: [0, 0] for t in TYPES} for f in files}
    by_variant = {v: {t: [0, 0] for t in TYPES} for v in VARIANTS}
    missed = {f: [] for f in files}
    for p in points:
        if p["f"] not in stats:
            continue
        hit = int(p["count"] > 0)
        stats[p["f"]][p["t"]][1] += 1
        stats[p["f"]][p["t"]][0] += hit
        variant = variant_of(p)
        if variant:
            by_variant[variant][p["t"]][1] += 1
            by_variant[variant][p["t"]][0] += hit
        if not hit:
            missed[p["f"]].append(p)
    total = {t: [sum(stats[f][t][i] for f in files) for i in (0, 1)] for t in TYPES}

    report = read_report(args.report, errors)
    for t in TYPES + ("user",):
        kind = [p for p in (raw_points if t in TYPES else user_points) if p["t"] == t]
        mine = [sum(1 for p in kind if p["count"] > 0), len(kind)]
        if t not in report:
            errors.append(f"no {t} figure in {args.report}")
        elif report[t] != mine:
            errors.append(f"{t} total {mine} differs from verilator_coverage's {report[t]}")

    print(f"RTL coverage from {tests} tests, {len(points)} points "
          f"({len(raw_points) - len(points)} in constant functions left out)")
    print(f"  whole RTL   line {pct(*total['line'])}   branch {pct(*total['branch'])}")
    for v in VARIANTS:
        print(f"  {v:11} line {pct(*by_variant[v]['line'])}   branch {pct(*by_variant[v]['branch'])}")
    print(f"\n{'file':32} {'line':>20} {'branch':>20}")
    for f in files:
        print(f"{f:32} {pct(*stats[f]['line']):>20} {pct(*stats[f]['branch']):>20}")

    ranked = sorted((f for f in files if stats[f]["branch"][1]),
                    key=lambda f: (stats[f]["branch"][0] / stats[f]["branch"][1],
                                   stats[f]["line"][0] / max(stats[f]["line"][1], 1), f))[:args.worst]
    print(f"\nThe {len(ranked)} files with the lowest branch coverage, first uncovered points:")
    for f in ranked:
        print(f"  {f}  branch {pct(*stats[f]['branch'])}, {len(missed[f])} points never reached")
        source = Path(f).read_text(errors="replace").splitlines()
        groups = {}
        for p in missed[f]:
            key = (int(p["l"]), p["t"], p.get("o", ""))
            groups[key] = groups.get(key, 0) + 1
        for (line, kind, what), count in sorted(groups.items())[:args.lines]:
            text = source[line - 1].strip() if 0 < line <= len(source) else ""
            print(f"    {line:5} {kind:6} {what:9} x{count:<3} {text[:72]}")

    for t in TYPES:
        hit, count = total[t]
        if count and 100.0 * hit / count < args.min:
            errors.append(f"{t} coverage {pct(hit, count).strip()} is under {args.min:g}%")

    cover_section(user_points, args.cover, errors)

    for error in errors:
        print("coverage: " + error)
    print("coverage: " + ("FAILED" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
