#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw, apply and run one-line RTL faults
# ============================================================================
"""Deliberate test bugs.

draw:   add rows to mutants.tsv from lines drawn with shuf across the units
        (--files and --count draw a further set from the named files only)
follow: find each row's old text again after edits, and with --write move
        the row to its new line or take out a row whose text is gone
run:    apply each row to a copy of the tree, run its test there and count
        the outcomes
"""
import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test", "waiver"]
TOTAL = 30
MAX_WAIVERS = 2
# A survivor whose note starts so is listed as a known issue, not waived.
KNOWN = "known issue:"
# A survivor whose note starts so must be proved equal to the original by eqy,
# with the configuration dv/mutants/equiv/MODULE.eqy.
EQUIVALENT = "equivalent:"
EQUIV = os.path.join(ROOT, "dv", "mutants", "equiv")

# Fixed list of operators: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state\w*|\w*_valid\w*|\w*_ready\w*|\w*valid|\w*ready|\w*done\w*|"
    r"\w*start\w*|\w*count\w*|\w*ptr\w*|\w*stall\w*|\w*busy\w*|\w*last\w*)\b")
SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule|input\b|output\b|inout\b|wire\b|reg\b|"
    r"localparam\b|parameter\b|integer\b|genvar\b|function\b|endfunction|"
    r"for\s*\(|begin\s*$|end\b|else\s*(begin)?\s*$|default\s*:|\)|$)")

# Units with a testbench of their own; the rest wait for the top-level tests.
UNIT_TESTS = [
    ("rtl/common/", "common"),
    ("rtl/top/lv_l2", "l2"),
    ("rtl/re/pixel/lv_rc_decomp", "rc_decomp"),
    ("rtl/re/pixel/lv_rc_", "rc"),
    ("rtl/re/motion/lv_mvd_dsf", "mvd_dsf"),
    ("rtl/re/motion/lv_ref_lane", "ref_fetch"),
    ("rtl/re/motion/lv_ref_l1", "ref_fetch"),
    ("rtl/re/motion/lv_ref_ids", "ref_fetch"),
    ("rtl/re/motion/lv_ref_asm", "ref_fetch"),
    ("rtl/re/motion/lv_mvd_", "top_bframes"),
    ("rtl/ed/cabac/", "cabac"),
    ("rtl/ed/cavlc/", "cavlc"),
    ("rtl/re/motion/lv_inter", "inter"),
    ("rtl/re/pixel/lv_deblock", "deblock"),
    ("rtl/ed/", "top_i_cabac"),
    ("rtl/re/", "top_p_cabac"),
    ("rtl/top/", "top_multi_ctx"),
]
TOP_TEST = "top_p_cabac"


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                row = dict(zip(COLUMNS, fields))
                row.setdefault("waiver", "")
                rows.append(row)
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is applied to a copy of the tree by\n")
        handle.write("# dv/mutants/mutants.py and never to the product. Drawn lines only add rows.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def test_for(path):
    for prefix, test in UNIT_TESTS:
        if path.startswith(prefix):
            return test
    return TOP_TEST


def shuffled(items, seed):
    # The draw itself is made by shuf, fed a fixed pseudo-random byte stream.
    source = os.path.join(ROOT, "build", "mutants", "random-source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    stream = random.Random(seed)
    with open(source, "wb") as handle:
        handle.write(bytes(stream.getrandbits(8) for _ in range(1 << 16)))
    result = subprocess.run(["shuf", "--random-source=" + source],
                            input="\n".join(items) + "\n", capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.split("\n") if line]


def outside_brackets(code, pattern):
    """A match of the operator that is not inside an index or a replication."""
    for match in re.finditer(pattern, code):
        before = code[:match.start()]
        if before.count("[") == before.count("]") and before.count("{") == before.count("}"):
            return match
    return None


def candidates(prefixes=None):
    found = []
    for base, _, files in os.walk(os.path.join(ROOT, "rtl")):
        for name in sorted(files):
            if not name.endswith(".v"):
                continue
            path = os.path.relpath(os.path.join(base, name), ROOT)
            if prefixes and not any(path.startswith(p) for p in prefixes):
                continue
            with open(os.path.join(ROOT, path)) as handle:
                lines = handle.read().split("\n")
            if any("generated" in line.lower() for line in lines[:4]):
                continue
            for number, text in enumerate(lines, 1):
                code = text.split("//")[0]
                if SKIP_LINE.match(code) or not code.strip():
                    continue
                if any(outside_brackets(code, p) for _, p, _ in OPERATORS):
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    found.append("%s:%d:%s" % (path, number, kind))
    return found


def draw(seed, prefixes=None, count=None):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    if prefixes:
        need = {"control": count // 2, "data": count - count // 2}
    else:
        need = {"control": TOTAL // 2 - sum(r["class"] == "control" for r in rows),
                "data": TOTAL - TOTAL // 2 - sum(r["class"] == "data" for r in rows)}
    next_id = 1 + max([int(r["id"]) for r in rows] or [0])
    for entry in shuffled(candidates(prefixes), seed):
        path, number, kind = entry.rsplit(":", 2)
        if need[kind] <= 0 or (path, number) in taken:
            continue
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().split("\n")[int(number) - 1]
        code = text.split("//")[0]
        usable = [op for op in OPERATORS if outside_brackets(code, op[1])]
        name, pattern, replacement = usable[int(shuffled(
            [str(i) for i in range(len(usable))], seed + next_id)[0])]
        match = outside_brackets(code, pattern)
        new_code = code[:match.start()] + replacement + code[match.end():]
        rows.append({"id": next_id, "file": path, "line": number, "class": kind,
                     "operator": name, "old": code.strip(), "new": new_code.strip(),
                     "test": test_for(path), "waiver": ""})
        next_id += 1
        need[kind] -= 1
        taken.add((path, number))
    write_table(rows)
    print("table holds %d rows" % len(rows))


def active_tests():
    active = set()
    for name in os.listdir(os.path.join(ROOT, "dv", "tb")):
        folder = os.path.join(ROOT, "dv", "tb", name)
        if os.path.exists(os.path.join(folder, "files.f")) and \
                not os.path.exists(os.path.join(folder, "KNOWN_ISSUE")):
            active.add(name)
    return active


def locate(lines, row):
    """Index of the drawn line, following it if edits above have moved it."""
    index = int(row["line"]) - 1
    if index < len(lines) and row["old"] in lines[index]:
        return index
    matches = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def follow(write):
    """Rows whose old text left its line: moved to the line that holds it
    now, or gone when no line does."""
    rows = read_table()
    kept = []
    changed = 0
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        lines = []
        if os.path.exists(path):
            with open(path) as handle:
                lines = handle.read().split("\n")
        index = locate(lines, row)
        note = ""
        if index is None:
            # Several lines may now hold the same text: the nearest is taken,
            # and the report asks for a check by hand.
            matches = [i for i, text in enumerate(lines)
                       if text.split("//")[0].strip() == row["old"]]
            if matches:
                index = min(matches, key=lambda i: abs(i + 1 - int(row["line"])))
                note = ", the nearest of %d lines with its text" % len(matches)
        if index is None:
            print("%3s %s:%s gone" % (row["id"], row["file"], row["line"]))
            changed += 1
            continue
        if index + 1 != int(row["line"]):
            print("%3s %s:%s moved to line %d%s" % (row["id"], row["file"], row["line"],
                                                    index + 1, note))
            row["line"] = index + 1
            changed += 1
        kept.append(row)
    print("%d rows, %d moved or gone" % (len(rows), changed))
    if write:
        write_table(kept)
    return 0


def prove(row, copy):
    """Equivalence of the mutated module with the original, for each parameter set."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    template = os.path.join(EQUIV, module + ".eqy")
    if not os.path.exists(template):
        return "equivalence not proved: no %s" % os.path.relpath(template, ROOT)
    with open(template) as handle:
        text = handle.read()
    found = re.search(r"^# sets:(.*)$", text, re.M)
    sets = [part.split() for part in found.group(1).split("|")] if found else [[]]
    names = []
    for number, assignments in enumerate(sets):
        config = text.replace("@INCLUDE@", os.path.join(ROOT, "rtl", "include"))
        config = config.replace("@ROOT@", ROOT)
        config = config.replace("@GOLD@", os.path.join(ROOT, row["file"]))
        config = config.replace("@GATE@", os.path.join(copy, row["file"]))
        for assignment in assignments:
            name, value = assignment.split("=")
            config = config.replace("@%s@" % name, value)
        path = os.path.join(copy, "equiv%d.eqy" % number)
        with open(path, "w") as handle:
            handle.write(config)
        proc = subprocess.run(["eqy", "-f", "-d", os.path.join(copy, "equiv%d" % number), path],
                              capture_output=True, text=True)
        log = proc.stdout + proc.stderr
        if proc.returncode != 0 or "Successfully proved designs equivalent" not in log:
            return "equivalence not proved for %s (see %s)" % (
                " ".join(assignments) or "defaults", os.path.join(copy, "equiv%d" % number))
        names.append(" ".join(assignments) or "defaults")
    return "proved equivalent by eqy (%s)" % ", ".join(names)


def run_row(row, work):
    copy = os.path.join(work, "m%s" % row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    for part in ("rtl", "dv", "tools", "Makefile"):
        source = os.path.join(ROOT, part)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(copy, part),
                            ignore=shutil.ignore_patterns("build", "__pycache__"))
        else:
            shutil.copy(source, copy)
    target = os.path.join(copy, row["file"])
    if not os.path.exists(target):
        return "line gone"
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return "line gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    if row.get("waiver", "").startswith(EQUIVALENT):
        proof = prove(row, copy)
        if not proof.startswith("proved"):
            return proof
    env = dict(os.environ, BUILD=os.path.join(copy, "build"), JOBS="1")
    if os.environ.get("SIM_MUTANT"):
        env["SIM"] = os.environ["SIM_MUTANT"]
    proc = subprocess.run(["bash", os.path.join(copy, "dv", "run_tests.sh"), row["test"]],
                          env=env, capture_output=True, text=True)
    log = proc.stdout + proc.stderr
    if proc.returncode == 0 and row.get("waiver", "").startswith(EQUIVALENT):
        return "survived, " + proof
    if proc.returncode == 0:
        return "SURVIVED"
    if "did not build" in log:
        return "does not build"
    if "timed out" in log:
        return "wall-clock time-out (not a kill)"
    # Only a seed that ran and failed is a kill. A missing simulator, test or
    # input is a run that could not be made.
    if re.search(r"^FAIL \S+ seed \d+ \(exit", log, re.M):
        return "killed"
    reason = [text for text in log.split("\n") if text.startswith("FAIL")] or log.strip().split("\n")[-1:]
    return "could not run: " + (reason[0] if reason else "no output")


def run(selected):
    rows = read_table()
    active = active_tests()
    work = os.path.join(ROOT, "build", "mutants")
    todo = [r for r in rows if not selected or r["id"] in selected]
    missing = sorted(set(selected) - {r["id"] for r in rows}, key=int)
    outcomes = {}
    seconds = {}
    runnable = []
    for row in todo:
        if row["test"] not in active:
            outcomes[row["id"]] = "could not run: %s is not an active test" % row["test"]
        else:
            runnable.append(row)

    def timed(row):
        begin = time.monotonic()
        outcome = run_row(row, work)
        seconds[row["id"]] = time.monotonic() - begin
        return outcome

    # Rows on the longest tests start first, in the order of dv/long_tests, and
    # those of the unit tests, which are short, last
    names = []
    listed = os.path.join(ROOT, "dv", "long_tests")
    if os.path.exists(listed):
        with open(listed) as handle:
            names = [text.split()[0] for text in handle if text.strip() and not text.startswith("#")]

    def unit(test):
        with open(os.path.join(ROOT, "dv", "tb", test, "files.f")) as handle:
            return not re.search(r"lv_vdec_(full|edge)\.f", handle.read())

    runnable.sort(key=lambda row: (names.index(row["test"]) if row["test"] in names else len(names),
                                   unit(row["test"])))

    begin = time.monotonic()
    jobs = int(os.environ.get("JOBS", os.cpu_count() or 2))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, outcome in zip(runnable, pool.map(timed, runnable)):
            outcomes[row["id"]] = outcome

    # Outcome of each row
    counts = dict.fromkeys(["killed", "equivalent", "waived", "known", "failed"], 0)
    waivers = [r for r in rows if r.get("waiver") and not r["waiver"].startswith(KNOWN)
               and not r["waiver"].startswith(EQUIVALENT)]
    for row in todo:
        outcome = outcomes[row["id"]]
        note = row.get("waiver", "")
        if outcome == "killed":
            counts["killed"] += 1
        elif outcome == "SURVIVED" and note.startswith(KNOWN):
            outcome = "survived, " + note
            counts["known"] += 1
        elif outcome == "SURVIVED" and note:
            outcome = "survived, waived: " + note
            counts["waived"] += 1
        elif outcome.startswith("survived, proved equivalent"):
            counts["equivalent"] += 1
        else:
            counts["failed"] += 1
        print("%3s %-44s %-17s %5.0f s  %s" % (
            row["id"], "%s:%s" % (row["file"], row["line"]), row["test"],
            seconds.get(row["id"], 0), outcome))
    for name in missing:
        print("%3s not in the table" % name)
        counts["failed"] += 1
    if len(waivers) > MAX_WAIVERS:
        print("%d waivers in the table, at most %d allowed" % (len(waivers), MAX_WAIVERS))
        counts["failed"] += 1

    # Totals
    print("rows %d, killed %d, proved equivalent %d, waived %d, listed survivors %d, "
          "failures %d, %.0f s with %d jobs" % (
              len(todo), counts["killed"], counts["equivalent"], counts["waived"],
              counts["known"], counts["failed"], time.monotonic() - begin, jobs))
    print("known issues: %d" % counts["known"])
    print("%d passed, %d failed" % (counts["killed"] + counts["equivalent"] + counts["waived"],
                                    counts["failed"]))
    return 1 if counts["failed"] else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--seed", type=int, default=20261220)
    draw_cmd.add_argument("--files", nargs="*", default=[],
                          help="draw only from files whose path starts with one of these")
    draw_cmd.add_argument("--count", type=int, default=0,
                          help="rows to add from --files, half of them control")
    follow_cmd = sub.add_parser("follow")
    follow_cmd.add_argument("--write", action="store_true",
                            help="update the table, not only report")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        if bool(args.files) != bool(args.count):
            parser.error("--files and --count go together")
        draw(args.seed, args.files, args.count)
        return 0
    if args.command == "follow":
        return follow(args.write)
    return run(args.ids)


if __name__ == "__main__":
    sys.exit(main())
