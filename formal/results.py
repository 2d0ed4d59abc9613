#!/usr/bin/env python3
"""Print one line per SymbiYosys run of make formal and fail unless every run passed."""
import argparse
import re
import sys
from pathlib import Path


def settings(sby_file, task):
    """Mode, depth and engine of one task of an .sby file."""
    found = {"mode": None, "depth": None, "engine": None}
    section = None
    for raw in Path(sby_file).read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        header = re.fullmatch(r"\[(\w+)(?:\s.*)?\]", line)
        if header:
            section = header.group(1)
            continue
        prefix = re.match(r"(~?\w+):\s*(.*)", line)
        if prefix and section in ("options", "engines"):
            if prefix.group(1) != task:
                continue
            line = prefix.group(2)
        if section == "options":
            key, _, value = line.partition(" ")
            if key in ("mode", "depth"):
                found[key] = value.strip()
        elif section == "engines" and found["engine"] is None:
            found["engine"] = line
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="folder holding one work folder per run")
    parser.add_argument("runs", nargs="+", help="runs as name=file.sby[:task]")
    args = parser.parse_args()

    failed = 0
    print(f"{'proof':<18} {'engine':<18} {'kind':<9} {'depth':>5} {'time':>6}  result")
    for run in args.runs:
        name, _, target = run.partition("=")
        sby_file, _, task = target.partition(":")
        found = settings(sby_file, task)
        mode = found["mode"] or "bmc"
        depth = found["depth"] or "20"
        kind = {"prove": "complete", "bmc": "bounded", "cover": "cover"}.get(mode, mode)
        status_file = Path(args.dir) / name / "status"
        log_file = Path(args.dir) / name / "logfile.txt"
        if status_file.exists():
            fields = status_file.read_text().split()
            result = fields[0] if fields else "EMPTY"
        else:
            result = "NO-STATUS"
        elapsed = re.search(r"Elapsed clock time .*\((\d+)\)", log_file.read_text()) \
            if log_file.exists() else None
        seconds = elapsed.group(1) if elapsed else "?"
        if result != "PASS":
            failed += 1
        print(f"{name:<18} {found['engine'] or '?':<18} {kind:<9} {depth:>5} {seconds:>5}s  {result}")

    passed = len(args.runs) - failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
