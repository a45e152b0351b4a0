#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

BUILDS = ("default", "plain", "movelim", "membyp", "formal")

FIGURE_LINE = re.compile(r"^FIGURE (\S+) (\S+)$")
TARGET_LINE = re.compile(r"^TARGET (\S+) (\S+) (>=|<=) (\S+) (met|missed)$")

# Closing report of a Verilator model, printed after the testbench's own last line
VERILATOR_TRAILER = re.compile(r"^- (S i m u l a t i o n|V e r i l a t i o n|Verilator:|\S+: Verilog \$finish)")


@dataclass
class Test:
    label: str
    kind: str
    command: list = field(default_factory=list)
    binary: str = ""
    expect: str = "RESULT PASS"
    targets: list = field(default_factory=list)
    error: str = ""


@dataclass
class Result:
    test: Test
    passed: bool
    reason: str
    seconds: float
    figures: list
    goals: list = field(default_factory=list)


# TEST LISTS
def list_lines(path):
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if words:
                yield number, words


def parse_seed(text):
    seed = int(text)
    # Verilator takes a seed of 0 as a request for a random one.
    if seed <= 0:
        raise ValueError("seed must be a positive integer")
    return seed


def regress_tests(args):
    tests = []
    path = Path(args.regress_list)
    if not path.is_file():
        return [Test(label=str(path), kind="list", error=f"{path} is missing")]
    for number, words in list_lines(path):
        where = f"{path}:{number}"
        if len(words) < 4:
            tests.append(Test(label=where, kind="list", error="expected <name> <build> <program> <seed> [options]"))
            continue
        name, build, program, seed_text, options = words[0], words[1], words[2], words[3], words[4:]
        if build not in BUILDS:
            tests.append(Test(label=name, kind="list", error=f"{where}: unknown build {build}"))
            continue
        try:
            seed = parse_seed(seed_text)
        except ValueError as error:
            tests.append(Test(label=name, kind="list", error=f"{where}: {error}"))
            continue
        binary = f"{args.out}/rmr_harness/{build}/rmr_harness"
        elf = f"{args.out}/programs/{program}.elf"
        log = f"{args.out}/programs/{program}.log"
        command = [binary, "--build", build, "--elf", elf, "--log", log, "--seed", str(seed)]
        command += options + ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        tests.append(Test(label=name, kind="harness", command=command, binary=binary, targets=[binary, elf, log]))
    return tests


def directed_tests(args):
    tests = []
    path = Path(args.directed_list)
    if not path.is_file():
        return [Test(label=str(path), kind="list", error=f"{path} is missing")]
    for number, words in list_lines(path):
        where = f"{path}:{number}"
        if len(words) != 3:
            tests.append(Test(label=where, kind="list", error="expected <name> <build> <seed>"))
            continue
        name, build, seed_text = words
        label = f"{name}.{build}.s{seed_text}"
        if build not in BUILDS:
            tests.append(Test(label=label, kind="list", error=f"{where}: unknown build {build}"))
            continue
        try:
            seed = parse_seed(seed_text)
        except ValueError as error:
            tests.append(Test(label=label, kind="list", error=f"{where}: {error}"))
            continue
        binary = f"{args.out}/rmr_directed/{build}/rmr_directed"
        command = [binary, "--test", name, "--build", build, "--seed", str(seed)]
        command += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        tests.append(Test(label=label, kind="directed", command=command, binary=binary, targets=[binary]))
    return tests


def unit_tests(args):
    tests = []
    for filelist in sorted(Path(args.unit_dir).glob("*/tb.f")):
        unit = filelist.parent.name
        top = f"rmr_{unit}_tb"
        binary = f"{args.out}/unit/{unit}/sim"
        for seed in args.unit_seeds.split():
            seed = parse_seed(seed)
            command = [binary, f"+seed={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
            tests.append(
                Test(label=f"unit.{unit}.vl.s{seed}", kind="unit", command=command, binary=binary,
                     expect="PASS", targets=[binary])
            )
            filled = args.unit_sim.format(filelist=filelist.as_posix(), top=top, seed=seed)
            tests.append(
                Test(label=f"unit.{unit}.sim.s{seed}", kind="unit", command=shlex.split(filled), expect="PASS")
            )
    return tests


def all_tests(args):
    tests = regress_tests(args) + directed_tests(args) + unit_tests(args)
    seen = set()
    for test in tests:
        if test.label in seen and not test.error:
            test.error = "the same test name appears twice"
        seen.add(test.label)
    return tests


def known_issues(path):
    known = []
    if Path(path).is_file():
        for _, words in list_lines(path):
            known.append((words[0], " ".join(words[1:]) or "no reason given"))
    return known


# RUNNING
def last_line(lines):
    for line in reversed(lines):
        text = line.strip()
        if text and not VERILATOR_TRAILER.match(text):
            return text
    return ""


def run_one(test, args):
    start = time.monotonic()
    log_path = Path(args.out) / "test" / f"{test.label.replace('/', '_')}.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)

    def finish(passed, reason, output="", figures=(), goals=()):
        with open(log_path, "w", encoding="utf-8", errors="replace") as handle:
            handle.write("$ " + " ".join(shlex.quote(word) for word in test.command) + "\n")
            handle.write(output)
            handle.write(f"\n# {'PASS' if passed else 'FAIL'} {reason}\n")
        return Result(test, passed, reason, time.monotonic() - start, list(figures), list(goals))

    if test.error:
        return finish(False, test.error)
    if test.binary and not os.access(test.binary, os.X_OK):
        return finish(False, f"missing binary {test.binary}")

    try:
        process = subprocess.Popen(
            test.command,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
    except OSError as error:
        return finish(False, f"cannot start: {error}")
    try:
        raw, _ = process.communicate(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        raw, _ = process.communicate()
        return finish(False, f"time-out after {args.timeout} s", raw.decode(errors="replace"))

    output = raw.decode(errors="replace")
    lines = output.splitlines()
    figures = []
    for line in lines:
        if line.startswith("FIGURE"):
            match = FIGURE_LINE.match(line.strip())
            if not match:
                return finish(False, f"unparsed figure line: {line.strip()}", output)
            figures.append((match.group(1), match.group(2)))
    goals = []
    for line in lines:
        if line.startswith("TARGET"):
            match = TARGET_LINE.match(line.strip())
            if not match:
                return finish(False, f"unparsed target line: {line.strip()}", output, figures)
            goals.append(match.groups())

    final = last_line(lines)
    if process.returncode < 0:
        return finish(False, f"crashed with signal {-process.returncode}", output, figures, goals)
    if process.returncode != 0:
        return finish(False, f"exit {process.returncode}: {final or 'no output'}", output, figures, goals)
    if final != test.expect:
        return finish(False, f"exit 0 without '{test.expect}' as the last line: {final or 'no output'}",
                      output, figures, goals)
    missed = [goal[0] for goal in goals if goal[4] != "met"]
    if missed:
        return finish(False, f"target missed: {', '.join(missed)}", output, figures, goals)
    return finish(True, "", output, figures, goals)


def run(args):
    tests = all_tests(args)
    if args.only:
        tests = [test for test in tests if test.label in args.only]
        missing = set(args.only) - {test.label for test in tests}
        for label in sorted(missing):
            tests.append(Test(label=label, kind="list", error="no such test in the lists"))
    if not tests:
        print("no test to run")
        print("0 passed, 1 failed")
        return 1

    known = known_issues(args.known)

    def known_reason(label):
        for pattern, reason in known:
            if fnmatch.fnmatchcase(label, pattern):
                return reason
        return None

    start = time.monotonic()
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, test, args) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            status = "PASS" if result.passed else "FAIL"
            detail = "" if result.passed else f"  {result.reason}"
            print(f"{status}  {result.test.label}  ({result.seconds:.1f} s){detail}", flush=True)

    results.sort(key=lambda result: tests.index(result.test))

    figures = [(result.test.label, name, value) for result in results for name, value in result.figures]
    if figures:
        print("\nFigures:")
        for label, name, value in figures:
            print(f"  {label}: FIGURE {name} {value}")

    goals = [(result.test.label, goal) for result in results for goal in result.goals]
    if goals:
        print("\nTargets:")
        for label, (name, measured, relation, limit, verdict) in goals:
            print(f"  {label}: {name} {measured}, target {relation} {limit}: {verdict}")

    known_failed = [(r, known_reason(r.test.label)) for r in results
                    if not r.passed and known_reason(r.test.label) is not None]
    known_passed = [r for r in results if r.passed and known_reason(r.test.label) is not None]
    unexpected = [r for r in results if not r.passed and known_reason(r.test.label) is None]
    unused = [pattern for pattern, _ in known
              if not any(fnmatch.fnmatchcase(r.test.label, pattern) for r in results)]

    if known_failed:
        print("\nKnown issues, failed as listed:")
        for result, reason in known_failed:
            print(f"  {result.test.label}: {reason}")
    if known_passed:
        print("\nKnown issues that now pass (take them off the list):")
        for result in known_passed:
            print(f"  {result.test.label}")
    if unused and not args.only:
        print("\nKnown-issue entries that name no test:")
        for pattern in unused:
            print(f"  {pattern}")
    if unexpected:
        print("\nFailed:")
        for result in unexpected:
            print(f"  {result.test.label}: {result.reason}")

    (Path(args.out) / "test").mkdir(parents=True, exist_ok=True)
    with open(Path(args.out) / "test" / "results.tsv", "w", encoding="utf-8") as handle:
        for result in results:
            status = "PASS" if result.passed else "FAIL"
            handle.write(f"{result.test.label}\t{status}\t{result.reason}\n")

    passed = sum(result.passed for result in results)
    failed = len(results) - passed
    print(f"\n{len(results)} tests in {time.monotonic() - start:.0f} s on {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


def targets(args):
    wanted = set()
    for test in all_tests(args):
        if not args.only or test.label in args.only:
            wanted.update(test.targets)
    print(" ".join(sorted(wanted)))
    return 0


def main():
    parser = argparse.ArgumentParser(description="Run the unit, directed and harness tests.")
    parser.add_argument("action", choices=("run", "targets", "list"))
    parser.add_argument("--out", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one test, in seconds")
    parser.add_argument("--regress-list", default="dv/tests/regress.list")
    parser.add_argument("--directed-list", default="dv/tests/directed.list")
    parser.add_argument("--known", default="dv/tests/known_failures.list")
    parser.add_argument("--unit-dir", default="dv/unit")
    parser.add_argument("--unit-seeds", default="1")
    parser.add_argument("--unit-sim", required=True, help="command of a unit run, with {filelist}, {top} and {seed}")
    parser.add_argument("--only", default="", help="labels of the tests to take, separated by spaces")
    args = parser.parse_args()
    args.only = args.only.split()

    if args.action == "run":
        return run(args)
    if args.action == "targets":
        return targets(args)
    for test in all_tests(args):
        print(test.label)
    return 0


if __name__ == "__main__":
    sys.exit(main())
