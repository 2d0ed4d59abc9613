#!/usr/bin/env python3
"""Runs test lists in parallel and judges each log. `run` builds each bench once per variant,
runs every listed test under a wall-clock limit and writes results.tsv; a test passes only on exit
code 0 with a TEST PASSED line and no TEST FAILED or error line. A run that a known-issue line
names, by its list line and simulator, is reported without failing. `summary` adds up the results
of one or more runs."""
import argparse
import concurrent.futures as futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

# Variant word of a list line and the VARIANT parameter it gives the bench; chan is the
# channelizer, which has one build
VARIANTS = {"gos": 1, "go": 0, "chan": 2}
# Halves of make test, as --simulator names them and known-issue lines name them
SIMULATORS = ("sim", "verilator")
FIELDS = ["bench", "name", "variant", "seed", "simulator", "verdict", "known", "seconds", "reason", "log"]


class ListError(Exception):
    pass


def strip_comment(line):
    return line.split("#", 1)[0].strip()


def parse_list(path):
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = strip_comment(raw)
        if not line:
            continue
        usage = f"expected '<test> <{'|'.join(VARIANTS)}> <seed >= 1> [+plusargs]'"
        tests.append(parse_run(line.split(), f"{path}:{number}", usage, raw))
    return tests


def parse_run(words, where, usage, raw):
    """One run as a list line names it: test, variant, seed and plusargs."""
    if len(words) < 3 or words[1] not in VARIANTS or not words[2].isdigit() or int(words[2]) < 1:
        raise ListError(f"{where}: {usage}: {raw}")
    if any(not word.startswith("+") for word in words[3:]):
        raise ListError(f"{where}: plusargs must start with '+': {raw}")
    return {"name": words[0], "variant": words[1], "seed": int(words[2]), "plusargs": words[3:]}


def line_key(test):
    return (test["name"], test["variant"], test["seed"], tuple(test["plusargs"]))


def describe(name, variant, seed, simulator="", plusargs=()):
    text = " ".join([name, variant, "seed", str(seed)] + list(plusargs))
    return text + (f" in {simulator}" if simulator else "")


def parse_known(paths):
    entries = []
    for path in paths or []:
        if Path(path).exists():
            entries += parse_known_file(path)
    seen = {}
    for entry in entries:
        for simulator in entry["simulators"]:
            key = (entry["key"], simulator)
            if key in seen:
                name, variant, seed, plusargs = entry["key"]
                raise ListError(f"{entry['where']}: waives {describe(name, variant, seed, simulator, plusargs)}"
                                f" again, first at {seen[key]}")
            seen[key] = entry["where"]
    return entries


def parse_known_file(path):
    usage = f"expected '<test> <{'|'.join(VARIANTS)}> <seed> [+plusargs] <{'|'.join(SIMULATORS)}>[,...] # reason'"
    entries = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.strip().startswith("#"):
            continue
        body, _, reason = raw.partition("#")
        words = body.split()
        where = f"{path}:{number}"
        if len(words) < 4 or not reason.strip():
            raise ListError(f"{where}: {usage}: {raw}")
        run = parse_run(words[:-1], where, usage, raw)
        simulators = words[-1].split(",")
        if any(s not in SIMULATORS for s in simulators) or len(set(simulators)) != len(simulators):
            raise ListError(f"{where}: {usage}: {raw}")
        entries.append({"key": line_key(run), "simulators": simulators, "reason": reason.strip(),
                        "where": where})
    return entries


def waivers_for(entries, simulator, groups):
    """Waivers of this simulator's runs. Every one must name a line of the lists given."""
    waived = {}
    lines = {line_key(test) for group in groups.values() for test in group["tests"]}
    stale = []
    for entry in entries:
        if simulator not in entry["simulators"]:
            continue
        if entry["key"] not in lines:
            name, variant, seed, plusargs = entry["key"]
            stale.append(f"{entry['where']}: waives {describe(name, variant, seed, simulator, plusargs)},"
                         f" which no list given runs")
        waived[entry["key"]] = entry["reason"]
    if stale:
        raise ListError("\n".join(stale))
    return waived


def benches_from_args(args):
    benches = []
    for spec in args.bench or []:
        name, top, files, *lists = spec.split(",")
        benches.append({"bench": name, "top": top, "files": files, "lists": lists})
    return benches


def run_shell(command, log, timeout):
    start = time.time()
    with open(log, "w") as out:
        out.write(f"$ {command}\n")
        out.flush()
        process = subprocess.Popen(command, shell=True, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.time() - start


def judge(code, log, fail_re):
    if code is None:
        return "FAIL", "timeout"
    text = Path(log).read_text(errors="replace").splitlines()[1:]
    error = next((line for line in text if fail_re.search(line)), None)
    if error:
        return "FAIL", "error: " + error.strip()[:160]
    if any("TEST FAILED" in line for line in text):
        return "FAIL", "TEST FAILED"
    if code != 0:
        return "FAIL", f"exit code {code}"
    if not any("TEST PASSED" in line for line in text):
        return "FAIL", "no TEST PASSED line"
    return "PASS", ""


def test_tag(index, test):
    return f"{index:03d}_{test['name']}_s{test['seed']}"


def command_for(template, bench, test, group_dir, tag=""):
    return template.format(
        top=bench["top"], files=bench["files"], variant=VARIANTS[test["variant"]],
        seed=test["seed"], plusargs=" ".join(shlex.quote(p) for p in
                                             [f"+TEST={test['name']}"] + test["plusargs"]),
        build=group_dir, tag=tag)


def do_run(args):
    out = Path(args.out)
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    fail_re = re.compile(args.fail_re)
    entries = parse_known(args.known)
    if entries and not args.simulator:
        raise ListError("known-issue lines name a simulator, so --simulator must be given with --known")
    benches = benches_from_args(args)

    groups = {}
    for bench in benches:
        for list_path in bench["lists"]:
            for test in parse_list(list_path):
                key = (bench["bench"], test["variant"])
                groups.setdefault(key, {"bench": bench, "tests": []})["tests"].append(test)
    if not groups:
        raise ListError("no test lines found in " + ", ".join(l for b in benches for l in b["lists"]))
    waived = waivers_for(entries, args.simulator, groups)

    total = sum(len(group["tests"]) for group in groups.values())
    print(f"{total} tests in {len(groups)} builds, logs in {out}", flush=True)
    results = []

    def finish(bench, test, verdict, reason, seconds, log):
        is_known = line_key(test) in waived
        row = {"bench": bench["bench"], "name": test["name"], "variant": test["variant"],
               "seed": test["seed"], "simulator": args.simulator or "", "verdict": verdict,
               "known": int(is_known), "seconds": f"{seconds:.1f}", "reason": reason, "log": str(log)}
        results.append(row)
        tag = verdict + (" (known issue)" if is_known else "")
        run = describe(test["name"], test["variant"], test["seed"], row["simulator"], test["plusargs"])
        print(f"{tag:20} {bench['bench']:14} {run}  {seconds:.1f}s {reason}", flush=True)

    def run_one(key, index, test):
        group = groups[key]
        group_dir = out / f"{key[0]}-{key[1]}"
        tag = test_tag(index, test)
        log = group_dir / f"{tag}.log"
        if group.get("broken"):
            finish(group["bench"], test, "FAIL", group["broken"], 0.0, log)
            return
        command = command_for(args.run_cmd, group["bench"], test, group_dir, tag)
        code, seconds = run_shell(command, log, args.timeout)
        verdict, reason = judge(code, log, fail_re)
        finish(group["bench"], test, verdict, reason, seconds, log)

    def build_one(key):
        group = groups[key]
        group_dir = out / f"{key[0]}-{key[1]}"
        group_dir.mkdir(parents=True, exist_ok=True)
        if args.build_cmd:
            command = command_for(args.build_cmd, group["bench"], group["tests"][0], group_dir)
            code, seconds = run_shell(command, group_dir / "build.log", args.build_timeout)
            print(f"built {key[0]} {key[1]} in {seconds:.1f}s, exit {code}", flush=True)
            if code != 0:
                group["broken"] = f"build failed, see {group_dir / 'build.log'}"

    with futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(build_one, groups))
        pending = [(key, index, test) for key in groups for index, test in enumerate(groups[key]["tests"])]
        if args.warm:
            # The first test of each bench and variant compiles the image that the rest reuse
            first = [item for item in pending if item[1] == 0]
            list(pool.map(lambda item: run_one(*item), first))
            pending = [item for item in pending if item[1] != 0]
        list(pool.map(lambda item: run_one(*item), pending))

    with open(out / "results.tsv", "w") as table:
        table.write("\t".join(FIELDS) + "\n")
        for row in sorted(results, key=lambda r: (r["bench"], r["variant"], r["name"], r["seed"])):
            table.write("\t".join(str(row[f]) for f in FIELDS) + "\n")
    return 0 if all(r["verdict"] == "PASS" or r["known"] for r in results) else 1


def describe_row(row):
    return describe(row["name"], row["variant"], row["seed"], row["simulator"])


def do_summary(args):
    rows, missing = [], []
    for directory in args.dirs:
        table = Path(directory) / "results.tsv"
        if not table.exists():
            missing.append(str(table))
            continue
        lines = table.read_text().splitlines()
        rows += [dict(zip(FIELDS, line.split("\t")), suite=directory) for line in lines[1:]]
    passed = [r for r in rows if r["verdict"] == "PASS" and r["known"] == "0"]
    failed = [r for r in rows if r["verdict"] != "PASS" and r["known"] == "0"]
    known = [r for r in rows if r["known"] == "1"]
    print("\nSummary")
    for row in failed:
        print(f"  FAILED {row['suite']} {row['bench']} {describe_row(row)}: {row['reason']} ({row['log']})")
    for row in known:
        state = "now passes" if row["verdict"] == "PASS" else "still fails: " + row["reason"]
        print(f"  KNOWN ISSUE {row['suite']} {row['bench']} {describe_row(row)}: {state}")
    for table in missing:
        print(f"  MISSING results {table}: that run did not complete")
    now_passing = sum(1 for r in known if r["verdict"] == "PASS")
    print(f"{len(known)} known issues ({len(known) - now_passing} failing, {now_passing} now passing)")
    print(f"{len(passed)} passed, {len(failed) + len(missing)} failed")
    return 1 if failed or missing or not rows else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("run")
    run.add_argument("--out", required=True)
    run.add_argument("--bench", action="append", help="name,top,files.f,list[,list...]")
    run.add_argument("--known", action="append", help="known-issue list, may be given again")
    run.add_argument("--simulator", choices=SIMULATORS, help="the half of make test that runs")
    run.add_argument("--run-cmd", required=True)
    run.add_argument("--build-cmd")
    run.add_argument("--warm", action="store_true", help="first test of each group runs alone first")
    run.add_argument("--fail-re", required=True)
    run.add_argument("--jobs", type=int, default=os.cpu_count())
    run.add_argument("--timeout", type=float, default=300)
    run.add_argument("--build-timeout", type=float, default=900)
    summary = commands.add_parser("summary")
    summary.add_argument("dirs", nargs="+")
    args = parser.parse_args()
    try:
        return do_run(args) if args.command == "run" else do_summary(args)
    except (ListError, OSError) as error:
        print(f"run_tests: {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
