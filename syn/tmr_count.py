#!/usr/bin/env python3
"""Counts the flops of each TMR copy in a synthesized netlist and fails unless every
triplicated register survived as three copies of equal, non-zero width."""
import argparse
import re
import sys
from collections import defaultdict

INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\]]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0", "supply1"}


def parse(path):
    modules, current = {}, None
    for line in open(path):
        header = re.match(r"^\s*module\s+(\\\S+|[\w$]+)", line)
        if header:
            current = header.group(1)
            modules[current] = []
        elif re.match(r"^\s*endmodule", line):
            current = None
        elif current:
            match = INSTANCE.match(line)
            if match and match.group(1) not in KEYWORDS:
                modules[current].append((match.group(1), match.group(2).lstrip("\\")))
    return modules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--copy-module", default="elb_tmr_flop")
    parser.add_argument("--flop-re", default=r"^sg13g2_(s?df|dl)")
    args = parser.parse_args()
    modules = parse(args.netlist)
    if args.top not in modules:
        print(f"tmr_count: top {args.top} not in {args.netlist}")
        return 2
    flop_re = re.compile(args.flop_re)

    def flops(module):
        return sum(1 if flop_re.search(kind) else flops(kind) if kind in modules else 0
                   for kind, _ in modules[module])

    copies = []

    def walk(module, path):
        for kind, name in modules[module]:
            if kind.startswith(args.copy_module):
                copies.append((path + name, flops(kind)))
            elif kind in modules:
                walk(kind, path + name + ".")

    walk(args.top, "")
    groups = defaultdict(list)
    for path, count in copies:
        groups[re.sub(r"\.?u_copy_[abc]$", "", path)].append(count)

    bad = [(g, c) for g, c in groups.items() if len(c) != 3 or len(set(c)) != 1 or c[0] == 0]
    total = flops(args.top)
    in_copies = sum(count for _, count in copies)
    print(f"flops in design: {total}")
    print(f"TMR registers: {len(groups)}, copies: {len(copies)}, flops in copies: {in_copies}")
    for group, counts in sorted(bad):
        print(f"  BROKEN {group}: copies of {counts} flops")
    if not copies:
        print("no TMR copies found")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
