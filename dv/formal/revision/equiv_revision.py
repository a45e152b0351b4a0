#!/usr/bin/env python3
import argparse
import importlib.util
import shutil
import subprocess
import sys
import tarfile
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
BUILDS = {"default": 0, "plain": 1, "movelim": 2, "membyp": 3, "formal": 4}


def load_equiv(root):
    spec = importlib.util.spec_from_file_location("equiv", root / "dv" / "formal" / "mutants" / "equiv.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def extract(root, revision, folder):
    folder.mkdir(parents=True)
    archive = folder.with_suffix(".tar")
    with open(archive, "wb") as handle:
        subprocess.run(["git", "-C", str(root), "archive", revision, "rtl"], stdout=handle, check=True)
    with tarfile.open(archive) as tar:
        tar.extractall(folder)


# The earlier RTL comes from git, the later one from git or the work tree.
def prepare(root, revision, gate_revision, work):
    if work.exists():
        shutil.rmtree(work)
    extract(root, revision, work / "gold")
    if gate_revision:
        extract(root, gate_revision, work / "gate")
    else:
        shutil.copytree(root / "rtl", work / "gate" / "rtl")
    return {"gold": work / "gold", "gate": work / "gate"}


def main():
    parser = argparse.ArgumentParser(description="Prove the RTL of the work tree equal to that of an earlier revision.")
    parser.add_argument("--rev", required=True, help="git revision of the earlier RTL")
    parser.add_argument("--gate-rev", default="", help="git revision of the later RTL, the work tree by default")
    parser.add_argument("--template", default=str(HERE / "rename_pipe.eqy"))
    parser.add_argument("--builds", default="default plain movelim membyp formal")
    parser.add_argument("--root", default=".")
    parser.add_argument("--out", default="build")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one proof, in seconds")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    equiv = load_equiv(root)
    work = Path(args.out).resolve() / "equiv_revision"
    trees = prepare(root, args.rev, args.gate_rev, work)
    for tree in trees.values():
        equiv.rewrite_onehot(tree)

    proof = {"template": args.template}
    failed = 0
    start = time.monotonic()
    for build in args.builds.split():
        if build not in BUILDS:
            print(f"error: unknown build {build}")
            return 1
        begin = time.monotonic()
        seen, detail = equiv.prove(proof, build, trees, work, args.jobs, args.timeout)
        met = seen == "equal"
        failed += not met
        print(f"{'PASS' if met else 'FAIL'}  {build}  {seen}: {detail}  ({time.monotonic() - begin:.0f} s)", flush=True)
    print(f"\n{len(args.builds.split()) - failed} of {len(args.builds.split())} builds proved equal to {args.rev}, "
          f"in {time.monotonic() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
