#!/usr/bin/env python3
"""Line and branch coverage of the RTL per file, from a merged Verilator coverage data file.
The RTL is the set of files in the given file lists. Fails if a test left no data file, if a point
lies outside the RTL (an exclusion is missing) or if the totals differ from verilator_coverage's
own summary, or if a line range excluded in the .vlt file no longer spans exactly one function."""
import argparse
import re
import sys
from pathlib import Path

TYPES = ("line", "branch")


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--rtl", required=True, help="comma-separated RTL file lists")
    parser.add_argument("--report", required=True, help="verilator_coverage --report summary output")
    parser.add_argument("--run", required=True, help="test run folder with results.tsv and */cov-*.dat")
    parser.add_argument("--vlt", required=True, help="the coverage exclusions")
    parser.add_argument("--worst", type=int, default=10)
    parser.add_argument("--lines", type=int, default=6)
    args = parser.parse_args()
    errors = check_ranges(args.vlt)

    tests = len(Path(args.run, "results.tsv").read_text().splitlines()) - 1
    data = len(list(Path(args.run).glob("*/cov-*.dat")))
    if tests < 1 or data != tests:
        errors.append(f"{tests} tests ran but {data} coverage data files were written")

    files = rtl_files(args.rtl)
    points = [p for p in read_points(args.merged) if p.get("t") in TYPES]
    outside = sorted({p["f"] for p in points if p["f"] not in files})
    if outside:
        errors.append("coverage points outside the RTL (exclusion missing): " + ", ".join(outside))
    if not points:
        errors.append("no line or branch points in " + args.merged)

    stats = {f: {t: [0, 0] for t in TYPES} for f in files}
    missed = {f: [] for f in files}
    for p in points:
        if p["f"] not in stats:
            continue
        stats[p["f"]][p["t"]][1] += 1
        if p["count"] > 0:
            stats[p["f"]][p["t"]][0] += 1
        else:
            missed[p["f"]].append(p)
    total = {t: [sum(stats[f][t][i] for f in files) for i in (0, 1)] for t in TYPES}

    report = Path(args.report).read_text()
    for t in TYPES:
        match = re.search(rf"^\s*{t}\s*:\s*[\d.]+% \((\d+)/(\d+)\)", report, re.M)
        if not match:
            errors.append(f"no {t} figure in {args.report}")
        elif [int(match.group(1)), int(match.group(2))] != total[t]:
            errors.append(f"{t} total {total[t]} differs from verilator_coverage's {match.groups()}")

    print(f"RTL coverage from {tests} tests, {len(points)} points")
    print(f"  whole RTL   line {pct(*total['line'])}   branch {pct(*total['branch'])}")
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

    for error in errors:
        print("coverage: " + error)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
