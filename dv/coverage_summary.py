#!/usr/bin/env python3
"""Line and branch coverage of the RTL per file, and the cover points, from a merged Verilator
coverage data file. The RTL is the set of files in the given file lists. Fails if a test left no
data file, if a point lies outside the RTL (an exclusion is missing), if a line of the data file
or of verilator_coverage's summary cannot be parsed, if the totals differ from that summary, if a
line range excluded in the .vlt file no longer spans exactly one function, if the line or branch
figure is under the minimum, or if a cover point of the checker is missing or never hit."""
import argparse
import re
import sys
from pathlib import Path

TYPES = ("line", "branch")
VARIANTS = ("gos", "go")
REPORT_LINE = re.compile(r"\s*(\w+)\s*:\s*[\d.]+% \((\d+)/(\d+)\)")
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


def check_ranges(vlt):
    errors = []
    for raw in Path(vlt).read_text().splitlines():
        match = re.match(r'\s*coverage_off\s+-file\s+"\*?([^"]+)"\s+-lines\s+(\d+)-(\d+)', raw)
        if not match:
            continue
        first, last = int(match.group(2)), int(match.group(3))
        body = Path(match.group(1)).read_text().splitlines()[first - 1:last]
        if (len(body) != last - first + 1 or not re.match(r"\s*function\b", body[0])
                or not re.match(r"\s*endfunction\b", body[-1])
                or sum(1 for line in body if re.search(r"\bendfunction\b", line)) != 1):
            errors.append(f"{vlt}: {match.group(1)} lines {first}-{last} are not one whole function")
    return errors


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
    seen = {name.rsplit(".", 1)[-1] for name in counts}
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
    parser.add_argument("--vlt", required=True, help="the coverage exclusions")
    parser.add_argument("--min", type=float, required=True, help="minimum line and branch percent")
    parser.add_argument("--cover", required=True, help="the cover point checker")
    parser.add_argument("--worst", type=int, default=10)
    parser.add_argument("--lines", type=int, default=6)
    args = parser.parse_args()
    errors = check_ranges(args.vlt)

    tests = len(Path(args.run, "results.tsv").read_text().splitlines()) - 1
    data = len(list(Path(args.run).glob("*/*.dat")))
    if tests < 1 or data != tests:
        errors.append(f"{tests} tests ran but {data} coverage data files were written")

    files = rtl_files(args.rtl)
    all_points = read_points(args.merged)
    points = [p for p in all_points if p.get("t") in TYPES]
    user_points = [p for p in all_points if p.get("t") == "user"]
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
        mine = total[t] if t in TYPES else [sum(1 for p in user_points if p["count"] > 0),
                                            len(user_points)]
        if t not in report:
            errors.append(f"no {t} figure in {args.report}")
        elif report[t] != mine:
            errors.append(f"{t} total {mine} differs from verilator_coverage's {report[t]}")

    print(f"RTL coverage from {tests} tests, {len(points)} points")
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
