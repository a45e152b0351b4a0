#!/usr/bin/env python3
import argparse
import importlib.util
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
BUILDS = {"default": 0, "plain": 1, "movelim": 2, "membyp": 3, "formal": 4}
OUTCOMES = ("equal", "differ")

PROVED_PARTITION = re.compile(r"Successfully proved equivalence of partition")
DIFFERENT_PARTITION = re.compile(r"Could not prove equivalence of partition .*: partitions not equivalent")


def load_mutants(root):
    spec = importlib.util.spec_from_file_location("mutants", root / "dv" / "scripts" / "mutants.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# PROOF LIST
def read_list(path):
    proofs, errors = [], []
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path.name}:{number}"
        # A waived row has its reason in the list and no proof to run.
        if len(words) >= 2 and words[1] == "waived":
            continue
        if len(words) < 4:
            errors.append(f"{where}: expected <row> <outcome> <eqy template> <builds>")
            continue
        ident, outcome, template, builds = words[0], words[1], words[2], words[3:]
        if outcome not in OUTCOMES:
            errors.append(f"{where}: outcome {outcome} is neither equal nor differ")
        if not (HERE / template).is_file():
            errors.append(f"{where}: no template {template}")
        for build in builds:
            if build not in BUILDS:
                errors.append(f"{where}: unknown build {build}")
        proofs.append({"id": ident, "outcome": outcome, "template": template, "builds": builds})
    return proofs, errors


# SOURCES
def rewrite_onehot(tree):
    # The slang front end of the proof flow has no $onehot0, which an assertion helper of
    # the design calls. Gold and gate get the same rewrite to its definition.
    for path in sorted((tree / "rtl").glob("*.sv")):
        text = path.read_text(encoding="utf-8")
        while (start := text.find("$onehot0(")) >= 0:
            open_at = start + len("$onehot0")
            depth = 0
            for close_at in range(open_at, len(text)):
                depth += {"(": 1, ")": -1}.get(text[close_at], 0)
                if depth == 0:
                    break
            argument = text[open_at + 1:close_at]
            text = text[:start] + f"($countones({argument}) <= 1)" + text[close_at + 1:]
        path.write_text(text, encoding="utf-8")


def prepare(root, mutants, row, work):
    trees = {}
    for side in ("gold", "gate"):
        tree = work / side
        if tree.exists():
            shutil.rmtree(tree)
        tree.mkdir(parents=True)
        shutil.copytree(root / "rtl", tree / "rtl")
        rewrite_onehot(tree)
        trees[side] = tree
    return trees, mutants.apply(trees["gate"], row)


def file_list(tree):
    # The builds with memory bypass also need the simulation models of the predictor's macros.
    lines = []
    for name in ("rmr_rat.f", "rmr_macros_sim.f"):
        lines += (tree / "rtl" / name).read_text(encoding="utf-8").split()
    return " ".join(str(tree / line) for line in lines)


# PROOFS
def prove(proof, build, trees, work, jobs, timeout):
    name = f"{Path(proof['template']).stem}_{build}"
    config = work / f"{name}.eqy"
    text = (HERE / proof["template"]).read_text(encoding="utf-8")
    config.write_text(text.format(gold=file_list(trees["gold"]), gate=file_list(trees["gate"]),
                                  build=BUILDS[build]), encoding="utf-8")
    log = work / f"{name}.log"
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(work / name), str(config)]
    with open(log, "w", encoding="utf-8") as handle:
        try:
            returncode = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=work,
                                        timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            return "no answer", f"time-out after {timeout} s, see {log}"
    output = log.read_text(encoding="utf-8", errors="replace")
    proved = len(PROVED_PARTITION.findall(output))
    different = len(DIFFERENT_PARTITION.findall(output))
    if returncode == 0 and "DONE (PASS" in output and "Successfully proved designs equivalent" in output and proved:
        return "equal", f"{proved} partitions proved"
    if returncode != 0 and "DONE (FAIL" in output and different:
        return "differ", f"{different} partitions not equivalent"
    last = [line for line in output.splitlines() if line.strip()][-1:] or ["no output"]
    return "no answer", f"exit {returncode}: {last[0].strip()}, see {log}"


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equal to the design, or show them different, with eqy.")
    parser.add_argument("ids", nargs="*", help="rows to prove, all of the list by default")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/tests/mutants.rst")
    parser.add_argument("--list", default=str(HERE / "equivalent.list"))
    parser.add_argument("--out", default="build")
    parser.add_argument("--jobs", type=int, default=1, help="eqy jobs")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one proof, in seconds")
    parser.add_argument("--builds", default="", help="run only these builds of each row, all of its builds by default")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    mutants = load_mutants(root)
    rows = {row["id"]: row for row in mutants.read_table(root / args.table)}
    proofs, errors = read_list(Path(args.list))
    for proof in proofs:
        if proof["id"] not in rows:
            errors.append(f"{proof['id']} is not in {args.table}")
    if args.ids:
        proofs = [proof for proof in proofs if proof["id"] in args.ids]
        errors += [f"{ident} is not in {args.list}" for ident in args.ids if ident not in {p["id"] for p in proofs}]
    if errors or not proofs:
        for error in errors or ["no proof to run"]:
            print(f"error: {error}", file=sys.stderr)
        return 1

    only_builds = args.builds.split()
    for build in only_builds:
        if build not in BUILDS:
            errors.append(f"unknown build {build}")
    if only_builds:
        for proof in proofs:
            proof["builds"] = [build for build in proof["builds"] if build in only_builds]
        proofs = [proof for proof in proofs if proof["builds"]]
    if errors or not proofs:
        for error in errors or ["no proof to run"]:
            print(f"error: {error}", file=sys.stderr)
        return 1

    start = time.monotonic()
    results = []
    for proof in proofs:
        work = Path(args.out).resolve() / "mutants_equiv" / proof["id"]
        trees, problem = prepare(root, mutants, rows[proof["id"]], work)
        for build in proof["builds"]:
            begin = time.monotonic()
            if problem:
                seen, detail = "no answer", problem
            else:
                seen, detail = prove(proof, build, trees, work, args.jobs, args.timeout)
            met = seen == proof["outcome"]
            results.append((proof, build, seen, met))
            print(f"{'PASS' if met else 'FAIL'}  {proof['id']}  {proof['template']}  {build}  expected {proof['outcome']}, "
                  f"seen {seen}: {detail}  ({time.monotonic() - begin:.0f} s)", flush=True)

    failed = sum(not met for _, _, _, met in results)
    print(f"\n{len(results) - failed} of {len(results)} proofs as expected, in {time.monotonic() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
