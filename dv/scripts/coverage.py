#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

# Verilator gives each arm of an if or case its own point; other points mark a block entered
BRANCH_COMMENTS = ("if", "else", "elsif", "case")

ASSERTION_MARKER = re.compile(r"^\s*//\s*ASSERTIONS\s*$")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")

EXCLUSION_NOTES = [
    "Points in the assertion section that ends each unit are excluded, because that",
    "section holds checks only and Verilator still counts the blocks around them.",
    "The simulation models of the RAM macros (rtl/macros) are excluded, because",
    "synthesis takes the macros from their libraries and they are not taped out as RTL.",
    "Every other exclusion is listed with its reason in the summary of its build.",
]


# RUNS
def build_of(test):
    if "--build" in test.command:
        return test.command[test.command.index("--build") + 1]
    return ""


def binary_of(args, build, kind):
    return str(Path(args.cov) / build / kind / f"rmr_{kind}")


def coverage_runs(args, build):
    listing = argparse.Namespace(out=args.out, regress_list=args.regress_list, directed_list=args.directed_list)
    runs = []
    for test in run_tests.regress_tests(listing) + run_tests.directed_tests(listing):
        if test.kind == "list":
            runs.append(test)
            continue
        if build_of(test) != build:
            continue
        test.binary = binary_of(args, build, test.kind)
        test.command[0] = test.binary
        test.command.append(f"+verilator+coverage+file+{data_file(args, build, test)}")
        runs.append(test)
    return runs


def data_file(args, build, test):
    return Path(args.cov) / build / "data" / f"{test.kind}.{test.label}.dat"


def run_all(args, build, runs, known):
    (Path(args.cov) / build / "data").mkdir(parents=True, exist_ok=True)
    for run in runs:
        if run.kind != "list":
            data_file(args, build, run).unlink(missing_ok=True)
    where = argparse.Namespace(out=str(Path(args.cov) / build), timeout=args.timeout)
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_tests.run_one, run, where): run for run in runs}
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            run = futures[future]
            reason = result.reason
            have_data = run.kind != "list" and data_file(args, build, run).is_file()
            if result.passed and not have_data:
                reason = "no coverage data written"
            passed = result.passed and not reason
            # A listed known failure still ran its stimulus to the end, so its data counts.
            excuse = None if passed or not have_data else known_reason(known, run.label)
            status = "PASS" if passed else "KNOWN" if excuse else "FAIL"
            print(f"{status}  {build}  {run.label}  ({result.seconds:.1f} s)"
                  f"{'' if passed else '  ' + reason}", flush=True)
            if not passed and not excuse:
                failed.append((f"{build} {run.label}", reason))
    return failed


def known_reason(known, label):
    for pattern, reason in known:
        if fnmatch.fnmatchcase(label, pattern):
            return reason
    return None


# MERGE
def merge(args, build, runs):
    data = [str(data_file(args, build, run)) for run in runs
            if run.kind != "list" and data_file(args, build, run).is_file()]
    if not data:
        print(f"error: no coverage data to merge for build {build}")
        return False
    merged = Path(args.cov) / build / "merged.dat"
    annotated = Path(args.cov) / build / "annotated"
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


# EXCLUSIONS
EXCLUSION_LINE = re.compile(r'^(?P<build>\S+)\s+(?P<file>[^:\s]+):(?P<first>\d+)(?:-(?P<last>\d+))?\s+'
                            r'(?P<kinds>\S+)\s+"(?P<anchor>[^"]+)"\s+(?P<reason>\S.*)$')


class Exclusion:
    def __init__(self, where, match):
        self.where = where
        self.file = match.group("file")
        self.first = int(match.group("first"))
        self.last = int(match.group("last") or self.first)
        kinds = match.group("kinds")
        self.kinds = None if kinds == "all" else set(kinds.split(","))
        self.anchor = match.group("anchor")
        self.reason = match.group("reason")
        self.points = 0

    def covers(self, name, line, kind):
        return (name == self.file and self.first <= line <= self.last
                and (self.kinds is None or kind in self.kinds))


# Each exclusion names a line range and the text on its first line, so one
# that no longer fits the RTL stops the run instead of hiding other lines.
def load_exclusions(args, build):
    exclusions = []
    path = Path(args.exclusions)
    if not path.is_file():
        raise ValueError(f"{path} is missing")
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION_LINE.match(text)
        where = f"{path}:{number}"
        if not match:
            raise ValueError(f"{where}: unparsed exclusion")
        if match.group("build") != build:
            continue
        exclusion = Exclusion(where, match)
        source = Path(args.rtl) / exclusion.file
        if not source.is_file():
            raise ValueError(f"{where}: no file {source}")
        source_lines = source.read_text(encoding="utf-8").splitlines()
        if exclusion.first > len(source_lines) or exclusion.anchor not in source_lines[exclusion.first - 1]:
            raise ValueError(f"{where}: line {exclusion.first} of {exclusion.file} no longer holds "
                             f"'{exclusion.anchor}'")
        exclusions.append(exclusion)
    return exclusions


def summarize(args, build):
    folder = Path(args.cov) / build
    rtl = sorted(Path(args.rtl).glob("*.sv"))
    starts = {path.name: assertion_start(path) for path in rtl}
    exclusions = load_exclusions(args, build)
    lines = defaultdict(dict)      # file, line: hit
    branches = defaultdict(dict)   # file, (line, column, comment): hit
    reached = defaultdict(dict)    # file, (line, column, comment): instance: hit
    excluded = defaultdict(int)
    raw_lines = defaultdict(dict)     # the same with the listed exclusions kept
    raw_branches = defaultdict(dict)
    for point in read_points(folder / "merged.dat"):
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
            raw_lines[name][number] = raw_lines[name].get(number, False) or hit
        if point.get("t") == "branch" or point.get("o") in BRANCH_COMMENTS:
            raw_branches[name][key] = raw_branches[name].get(key, False) or hit
        listed = [exclusion for exclusion in exclusions if exclusion.covers(name, line, point.get("o", ""))]
        if listed:
            listed[0].points += 1
            excluded[name] += 1
            continue
        for number in span(point):
            lines[name][number] = lines[name].get(number, False) or hit
        if point.get("t") == "branch" or point.get("o") in BRANCH_COMMENTS:
            branches[name][key] = branches[name].get(key, False) or hit
        seen = reached[name].setdefault(key, {})
        seen[instance(point)] = seen.get(instance(point), False) or hit

    # Points count once per source location, hit if any instance hit them
    report = [f"Build {build}", f"{'File':22} {'Lines':>18}   {'Branches':>18}   {'Excluded points':>15}"]
    totals = [0, 0, 0, 0]
    for path in rtl:
        name = path.name
        counts = [sum(lines[name].values()), len(lines[name]), sum(branches[name].values()), len(branches[name])]
        totals = [total + count for total, count in zip(totals, counts)]
        if not counts[1] and not excluded[name]:
            continue
        report.append(f"{name:22} {figure(counts[0], counts[1])}   {figure(counts[2], counts[3])}   "
                      f"{excluded[name]:15}")
    report.append(f"{'all':22} {figure(totals[0], totals[1])}   {figure(totals[2], totals[3])}")
    if not totals[1] or not totals[3]:
        print(f"error: the merged data of build {build} holds no line or no branch point of the RTL")
        return None
    met = totals[0] >= args.target / 100 * totals[1] and totals[2] >= args.target / 100 * totals[3]
    report.append(f"Target {args.target:g}% of lines and of branches: {'met' if met else 'not met'}.")
    stale = [exclusion.where for exclusion in exclusions if not exclusion.points]
    if stale:
        print(f"error: exclusions that match no coverage point of build {build}: {', '.join(stale)}")
        return None
    raw = [sum(sum(table[name].values()) for name in table) for table in (raw_lines, raw_branches)]
    raw_total = [sum(len(table[name]) for name in table) for table in (raw_lines, raw_branches)]
    report.append(f"{'without the exclusions':22} {figure(raw[0], raw_total[0])}   {figure(raw[1], raw_total[1])}")
    if exclusions:
        report.append("Excluded by the list of exclusions:")
        report += [f"  {exclusion.file}:{exclusion.first}-{exclusion.last} {exclusion.points} points: "
                   f"{exclusion.reason}" for exclusion in exclusions]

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

    (folder / "summary.txt").write_text("\n".join(report) + "\n", encoding="utf-8")
    (folder / "unreached.txt").write_text("\n".join(missed) + "\n", encoding="utf-8")
    print("\n".join(report))
    print(f"Points not reached: {folder}/unreached.txt. Annotated sources: {folder}/annotated\n")
    return (100.0 * totals[0] / totals[1], 100.0 * totals[2] / totals[3], met)


def main():
    parser = argparse.ArgumentParser(description="Line and branch coverage of the RTL over the tests of each build.")
    parser.add_argument("--out", default="build")
    parser.add_argument("--builds", default="default plain", help="builds to measure, separated by spaces")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one run, in seconds")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--regress-list", default="dv/tests/regress.list")
    parser.add_argument("--directed-list", default="dv/tests/directed.list")
    parser.add_argument("--known", default="dv/tests/known_failures.list")
    parser.add_argument("--exclusions", default="dv/tests/coverage_exclusions.list")
    parser.add_argument("--report-only", action="store_true", help="summarize the data of the last run, running nothing")
    args = parser.parse_args()
    args.cov = f"{args.out}/coverage"
    known = run_tests.known_issues(args.known)

    failed = []
    figures = {}
    for build in args.builds.split():
        runs = coverage_runs(args, build)
        if not any(run.kind != "list" for run in runs):
            print(f"error: no line of build {build} in the test lists")
            failed.append((build, "no test"))
            continue
        for kind in ("harness", "directed"):
            if (not args.report_only and any(run.kind == kind for run in runs)
                    and not Path(binary_of(args, build, kind)).is_file()):
                print(f"error: {binary_of(args, build, kind)} is missing")
        # A report alone reads the data of the last run again, for example after the exclusions change.
        if not args.report_only:
            failed += run_all(args, build, runs, known)
        summary = None
        if merge(args, build, runs):
            try:
                summary = summarize(args, build)
            except (OSError, ValueError, KeyError) as error:
                print(f"error: {error}")
        if summary is None:
            failed.append((build, "no coverage summary"))
        else:
            figures[build] = summary

    print("\n".join(EXCLUSION_NOTES))
    for build, (lines, branches, met) in figures.items():
        print(f"COVERAGE {build} lines {lines:.1f}% branches {branches:.1f}% target {args.target:g}% "
              f"{'met' if met else 'missed'}")
    if failed:
        print("\nFailed runs:")
        for label, reason in failed:
            print(f"  {label}: {reason}")
    missed = [build for build, (_, _, met) in figures.items() if not met]
    if missed:
        print(f"\nCoverage under the target in build {', '.join(missed)}")
    return 0 if not failed and not missed else 1


if __name__ == "__main__":
    sys.exit(main())
