#!/usr/bin/env python3
# ============================================================================
# run_faults.py : reference path test bugs, each on a copy of the tree
# ============================================================================
"""Applies each row of faults.tsv to its own copy of the tree and runs the
row's test there with its first seed. A row is caught when the test fails
with a line matching the row's expect pattern. A build error or a time-out
does not count."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
TABLE = os.path.join(HERE, "faults.tsv")


def read_table():
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def copy_tree(target):
    if os.path.exists(target):
        shutil.rmtree(target)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, check=True, capture_output=True,
                           text=True).stdout.split("\n")
    for name in files:
        if not name or not os.path.isfile(os.path.join(ROOT, name)):
            continue
        os.makedirs(os.path.dirname(os.path.join(target, name)), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), os.path.join(target, name))


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        text = handle.read()
    if text.count(row["old"]) != 1:
        raise SystemExit("%s: %r found %d times in %s" % (row["name"], row["old"],
                                                          text.count(row["old"]), row["file"]))
    with open(path, "w") as handle:
        handle.write(text.replace(row["old"], row["new"]))
    test_dir = os.path.join(tree, "dv", "tb", row["test"])
    if row["add"]:
        with open(os.path.join(test_dir, "files.f"), "a") as handle:
            handle.write("../../mutants/refpath/%s\n" % row["add"])
    with open(os.path.join(test_dir, "seeds")) as handle:
        first = [s for s in handle.read().split() if not s.startswith("#")][0]
    with open(os.path.join(test_dir, "seeds"), "w") as handle:
        handle.write(first + "\n")
    known = os.path.join(test_dir, "KNOWN_ISSUE")
    if os.path.exists(known):
        os.remove(known)


def run(row, build):
    tree = os.path.join(build, "faults", row["name"])
    copy_tree(tree)
    apply(row, tree)
    subprocess.run(["make", "-s", "test-" + row["test"], "JOBS=1", "BUILD=build"], cwd=tree,
                   capture_output=True, text=True)
    out = os.path.join(tree, "build", "test-" + row["test"])
    result = open(os.path.join(out, "result")).read() if os.path.exists(
        os.path.join(out, "result")) else ""
    if "RESULT fail" not in result:
        return "survived", result.strip().splitlines()[0] if result else "no result"
    if re.search(r"did not build|timed out|preparation failed", result):
        return "no kill", result.strip().splitlines()[0]
    pattern = re.compile(row["expect"])
    for name in sorted(os.listdir(out)):
        if name.startswith("seed") and name.endswith(".log"):
            for line in open(os.path.join(out, name), errors="replace"):
                if pattern.search(line):
                    return "caught", line.strip()[:160]
    return "failed otherwise", result.strip().splitlines()[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("names", nargs="*")
    parser.add_argument("--build", default=os.path.join(ROOT, os.environ.get("BUILD", "build")))
    args = parser.parse_args()
    rows = [r for r in read_table() if not args.names or r["name"] in args.names]
    missed = 0
    for row in rows:
        verdict, line = run(row, os.path.abspath(args.build))
        missed += verdict != "caught"
        print("%-12s %-18s %-16s %s" % (row["name"], row["test"], verdict, line), flush=True)
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
