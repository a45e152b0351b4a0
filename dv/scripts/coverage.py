#!/usr/bin/env python3
import argparse
import concurrent.futures
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

BUILD = "plain"

# Verilator gives each arm of an if or case its own point; other points mark a block entered
BRANCH_COMMENTS = ("if", "else", "elsif", "case")

ASSERTION_MARKER = re.compile(r"^\s*//\s*ASSERTIONS\s*$")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


# RUNS
def build_of(test):
    if "--build" in test.command:
        return test.command[test.command.index("--build") + 1]
    return ""


def coverage_runs(args):
    listing = argparse.Namespace(out=args.out, regress_list=args.regress_list, directed_list=args.directed_list)
    binaries = {"harness": args.harness, "directed": args.directed}
    runs = []
    for test in run_tests.regress_tests(listing) + run_tests.directed_tests(listing):
        if test.kind == "list":
            runs.append(test)
            continue
        if build_of(test) != BUILD:
            continue
        test.binary = binaries[test.kind]
        test.command[0] = test.binary
        test.command.append(f"+verilator+coverage+file+{data_file(args, test)}")
        runs.append(test)
    return runs


def data_file(args, test):
    return Path(args.cov) / "data" / f"{test.kind}.{test.label}.dat"


def run_all(args, runs):
    (Path(args.cov) / "data").mkdir(parents=True, exist_ok=True)
    for run in runs:
        if run.kind != "list":
            data_file(args, run).unlink(missing_ok=True)
    where = argparse.Namespace(out=args.cov, timeout=args.timeout)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_tests.run_one, run, where): run for run in runs}
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            run = futures[future]
            reason = result.reason
            if result.passed and not data_file(args, run).is_file():
                reason = "no coverage data written"
            passed = result.passed and not reason
            print(f"{'PASS' if passed else 'FAIL'}  {run.label}  ({result.seconds:.1f} s)"
                  f"{'' if passed else '  ' + reason}", flush=True)
            if not passed:
                failed.append((run.label, reason))
    return failed


# MERGE
def merge(args, runs):
    data = [str(data_file(args, run)) for run in runs if run.kind != "list" and data_file(args, run).is_file()]
    if not data:
        print("error: no coverage data to merge")
        return False
    merged = Path(args.cov) / "merged.dat"
    annotated = Path(args.cov) / "annotated"
    for command in (["verilator_coverage", "--write", str(merged)] + data,
                    ["verilator_coverage", "--annotate", str(annotated), str(merged)]):
        done = subprocess.run(command, capture_output=True, text=True)
        if done.returncode != 0:
            print(done.stdout + done.stderr)
            print(f"error: {' '.join(command[:3])} failed")
            return False
    return True


# SUMMARY
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT_LINE.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def assertion_start(path):
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if ASSERTION_MARKER.match(line):
                return number
    return None


def span(point):
    text = point.get("S", "")
    if not text:
        return [int(point["l"])]
    numbers = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        numbers += range(int(low), int(high or low) + 1)
    return numbers


def figure(hit, total):
    if not total:
        return f"{'no point':>18}"
    return f"{hit:5}/{total:<5} {100.0 * hit / total:5.1f}%"


def instance(point):
    # The harness and the directed bench name the top differently
    return point.get("h", "").partition(".")[2]


def summarize(args):
    rtl = sorted(Path(args.rtl).glob("*.sv"))
    starts = {path.name: assertion_start(path) for path in rtl}
    lines = defaultdict(dict)      # file, line: hit
    branches = defaultdict(dict)   # file, (line, column, comment): hit
    reached = defaultdict(dict)    # file, (line, column, comment): instance: hit
    excluded = defaultdict(int)
    for point in read_points(Path(args.cov) / "merged.dat"):
        path = Path(point.get("f", ""))
        name = path.name
        if name not in starts or path.parent.name != Path(args.rtl).name:
            continue
        line = int(point["l"])
        if starts[name] is not None and line >= starts[name]:
            excluded[name] += 1
            continue
        hit = point["count"] > 0
        key = (line, int(point.get("n", 0)), point.get("o", ""))
        for number in span(point):
            lines[name][number] = lines[name].get(number, False) or hit
        if point.get("t") == "branch" or point.get("o") in BRANCH_COMMENTS:
            branches[name][key] = branches[name].get(key, False) or hit
        seen = reached[name].setdefault(key, {})
        seen[instance(point)] = seen.get(instance(point), False) or hit

    # Points count once per source location, hit if any instance hit them
    report = [f"{'File':22} {'Lines':>18}   {'Branches':>18}   {'Excluded points':>15}"]
    totals = [0, 0, 0, 0]
    for path in rtl:
        name = path.name
        counts = [sum(lines[name].values()), len(lines[name]), sum(branches[name].values()), len(branches[name])]
        totals = [total + count for total, count in zip(totals, counts)]
        report.append(f"{name:22} {figure(counts[0], counts[1])}   {figure(counts[2], counts[3])}   "
                      f"{excluded[name]:15}")
    report.append(f"{'all':22} {figure(totals[0], totals[1])}   {figure(totals[2], totals[3])}")
    if not totals[1] or not totals[3]:
        print("error: the merged data holds no line or no branch point of the RTL")
        return False
    met = totals[0] >= args.target / 100 * totals[1] and totals[2] >= args.target / 100 * totals[3]
    report += [
        "",
        "Points in the assertion section that ends each unit are excluded, because that",
        "section holds checks only and Verilator still counts the blocks around them.",
        f"Target {args.target:g}% of lines and of branches: {'met' if met else 'not met'}.",
    ]

    missed = ["# Not reached in any instance"]
    for path in rtl:
        name = path.name
        missed += [f"{args.rtl}/{name}:{number} line" for number, hit in sorted(lines[name].items()) if not hit]
        missed += [f"{args.rtl}/{name}:{key[0]} {key[2]} (column {key[1]})"
                   for key, hit in sorted(branches[name].items()) if not hit]
    missed.append("# Reached in some instances only")
    for path in rtl:
        for key, seen in sorted(reached[path.name].items()):
            if any(seen.values()) and not all(seen.values()):
                others = ", ".join(sorted(where for where, hit in seen.items() if not hit))
                missed.append(f"{args.rtl}/{path.name}:{key[0]} {key[2]} (column {key[1]}) not in {others}")

    (Path(args.cov) / "summary.txt").write_text("\n".join(report) + "\n", encoding="utf-8")
    (Path(args.cov) / "unreached.txt").write_text("\n".join(missed) + "\n", encoding="utf-8")
    print("\n".join(report))
    print(f"Points not reached: {args.cov}/unreached.txt. Annotated sources: {args.cov}/annotated")
    return True


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL over the plain-build tests.")
    parser.add_argument("--out", default="build")
    parser.add_argument("--directed", required=True, help="directed executable built with coverage")
    parser.add_argument("--harness", required=True, help="harness executable built with coverage")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one run, in seconds")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--regress-list", default="dv/tests/regress.list")
    parser.add_argument("--directed-list", default="dv/tests/directed.list")
    args = parser.parse_args()
    args.cov = f"{args.out}/coverage"

    runs = coverage_runs(args)
    if not runs:
        print("error: no plain-build line in the test lists")
        return 1
    failed = run_all(args, runs)
    merged = merge(args, runs)
    try:
        summarized = merged and summarize(args)
    except (OSError, ValueError, KeyError) as error:
        print(f"error: {error}")
        summarized = False
    if failed:
        print("\nFailed runs:")
        for label, reason in failed:
            print(f"  {label}: {reason}")
    print(f"\n{len(runs) - len(failed)} of {len(runs)} runs passed")
    return 0 if summarized and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
