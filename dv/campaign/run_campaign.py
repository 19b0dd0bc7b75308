#!/usr/bin/env python3
# ============================================================================
# run_campaign.py : seeded corruption campaign on the top-level testbench
# ============================================================================
"""Runs every seed of seeds.txt, RUN_SIZE corruptions to a simulation, and
writes a report of pictures, statuses, hangs, writes outside the buffers,
assertion failures and the match rate from the next intact IDR on.

With SIM_COMPILE set, the testbench is compiled once and every run uses that
model, with SIM_RUN_ARGS on its command line. Otherwise each run is a SIM
simulation of its own."""

import argparse
import concurrent.futures
import glob
import json
import os
import re
import shlex
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import campaign  # noqa: E402
import host  # noqa: E402

TEST = "err_campaign_sample"
MATCH_TARGET = 0.99

STATUS_RE = re.compile(r"\] ctx (\d+) status (\d+): result (\d+)")
STATUS_BAD_RE = re.compile(r"ctx (\d+) status (\d+)(?: word \d+|:)")
PICTURE_OK_RE = re.compile(r"\] picture (\d+): \d+ words match")
PICTURE_BAD_RE = re.compile(r"picture (\d+): \d+ of \d+ words differ")
CHECK_RE = re.compile(r"^check (\d+): ctx (\d+) picture (\d+)")
CASE_RE = re.compile(r"^ctx (\d+) seed (\d+) case (\S+) picture (\d+) strict_from (\d+) "
                     r"pictures (\d+) (.*)$")


def read_seeds(path):
    seeds = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                seeds.append(int(line))
    return seeds


def copy_list(bench):
    """Lines of copies.txt for tb_copy_check: status entry address, buffer
    base, width and height in MBs, context and picture of every picture."""
    lines = []
    for job in bench.jobs:
        for pic in job.pictures:
            status = job.stat_base + pic.desc_index * host.D["STATUS_BYTES"]
            lines.append("%010x %010x %d %d %d %d" % (status, pic.base, pic.width_mbs,
                                                      pic.height_mbs, job.ctx, pic.number))
    return lines


def prepare(run_dir, seeds):
    bench = host.Bench()
    campaign.scenario(bench, seeds)
    bench.__dict__.setdefault("extra_files", {})["copies.txt"] = copy_list(bench)
    bench.save(run_dir)


def compile_model(out):
    """One compiled model of the testbench; returns its program, or None."""
    command = shlex.split(os.environ.get("SIM_COMPILE", ""))
    if not command:
        return None
    folder = os.path.abspath(os.path.join(out, "model"))
    os.makedirs(folder, exist_ok=True)
    files = os.path.join(ROOT, "dv", "tb", TEST, "files.f")
    log = os.path.join(out, "model.log")
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(command + ["-F", files, "--top-module", "tb_" + TEST,
                                           "-Mdir", folder], stdout=handle,
                                stderr=subprocess.STDOUT, cwd=ROOT)
    program = os.path.join(folder, "Vtb_" + TEST)
    if result.returncode != 0 or not os.access(program, os.X_OK):
        raise SystemExit("the campaign testbench did not build (see %s)" % log)
    print("model built in %.0f s" % (time.time() - start), flush=True)
    return program


def simulate(run_dir, timeout, program):
    if program:
        command = [program] + shlex.split(os.environ.get("SIM_RUN_ARGS", ""))
    else:
        files = os.path.join(ROOT, "dv", "tb", TEST, "files.f")
        command = os.environ.get("SIM", "poppy sim").split() + [
            "-F", files, "--top", "tb_" + TEST, "--seed", "1"]
    log = os.path.join(run_dir, "sim.log")
    start = time.time()
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command + ["+out_dir=" + run_dir], stdout=handle,
                                    stderr=subprocess.STDOUT, cwd=ROOT, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, time.time() - start


def analyse(run_dir, code):
    """Per-context results of one run."""
    cases = {}
    with open(os.path.join(run_dir, "campaign.txt")) as handle:
        for line in handle:
            match = CASE_RE.match(line.strip())
            if match:
                ctx = int(match.group(1))
                cases[ctx] = {"seed": int(match.group(2)), "case": match.group(3),
                              "picture": int(match.group(4)), "strict": int(match.group(5)),
                              "pictures": int(match.group(6)), "what": match.group(7),
                              "statuses": set(), "bad_status": set(), "checks": {},
                              "bad_check": set(), "ok_check": set()}
    with open(os.path.join(run_dir, "pictures.txt")) as handle:
        for line in handle:
            match = CHECK_RE.match(line)
            if match:
                cases[int(match.group(2))]["checks"][int(match.group(1))] = int(match.group(3))
    check_ctx = {n: c for c, info in cases.items() for n in info["checks"]}
    text = open(os.path.join(run_dir, "sim.log"), errors="replace").read()
    hang = code is None or "TEST FAILED watchdog" in text
    built = "memory image:" in text
    out_of_bounds = len(re.findall(r"dram: write (?:at \S+ outside every buffer|to padding)",
                                   text))
    counted = re.search(r"(\d+) writes outside the buffers or into padding", text)
    # The write bounds monitor prints its summary at the end of a run that
    # was not stopped; a stopped run still shows each write it reported.
    bounds = re.search(r"write bounds: (\d+) beats checked, (\d+) outside", text)
    bounds_reported = len(re.findall(r"write bounds: (?!\d+ beats checked)", text))
    bounds_outside = max(int(bounds.group(2)) if bounds else 0, bounds_reported)
    bounds_checked = int(bounds.group(1)) if bounds else 0
    copies = re.search(r"copy check: (\d+) compressed copies checked, (\d+) bad", text)
    copies_reported = len(re.findall(r"compressed copy of ctx \d+ picture \d+:", text))
    copies_bad = max(int(copies.group(2)) if copies else 0, copies_reported)
    copies_checked = int(copies.group(1)) if copies else 0
    engines = re.search(r"(\d+) PIC records found, (\d+) engine beats in their own picture",
                        text)
    other = len(re.findall(r"AXI protocol errors|write beats with unknown data|"
                           r"register accesses timed out|bad descriptor or status transfers|"
                           r"not expected", text))
    # Concurrent assertions of the checkers and of the memory model; the
    # testbench's own failed checks are counted per picture instead.
    assertions = text.count("ProcAssertFail") + len(re.findall(
        r"%Error: \S+: Assertion failed in \S+\.(?!fail:|report:)\w+: ", text))
    for line in text.splitlines():
        match = STATUS_RE.search(line)
        if match:
            cases[int(match.group(1))]["statuses"].add(int(match.group(2)))
            continue
        if "ERROR" in line or "expected" in line or "decoded plus" in line:
            match = STATUS_BAD_RE.search(line)
            if match and int(match.group(1)) in cases:
                ctx, seq = int(match.group(1)), int(match.group(2))
                cases[ctx]["statuses"].add(seq)
                cases[ctx]["bad_status"].add(seq)
                continue
        match = PICTURE_OK_RE.search(line)
        if match and int(match.group(1)) in check_ctx:
            cases[check_ctx[int(match.group(1))]]["ok_check"].add(int(match.group(1)))
            continue
        match = PICTURE_BAD_RE.search(line)
        if match and int(match.group(1)) in check_ctx:
            cases[check_ctx[int(match.group(1))]]["bad_check"].add(int(match.group(1)))
    passed = "TEST PASSED" in text
    return {"cases": cases, "hang": hang, "built": built, "oob": out_of_bounds,
            "oob_total": int(counted.group(1)) if counted else out_of_bounds,
            "bounds_outside": bounds_outside, "bounds_checked": bounds_checked,
            "bounds_summary": bool(bounds), "passed": passed,
            "copies_bad": copies_bad, "copies_checked": copies_checked,
            "copies_summary": bool(copies),
            "records_found": int(engines.group(1)) if engines else 0,
            "engine_beats": int(engines.group(2)) if engines else 0,
            "assertions": assertions, "other": other}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seeds", default=os.path.join(HERE, "seeds.txt"))
    parser.add_argument("--first", type=int, default=0,
                        help="first seed index, a multiple of the run size")
    parser.add_argument("--count", type=int, default=None, help="seeds to run")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--out", default=os.path.join(os.environ.get("BUILD", "build"),
                                                      "campaign"))
    parser.add_argument("--report", action="store_true",
                        help="report on the runs already in --out, without running")
    args = parser.parse_args()
    if args.report:
        results = []
        for path in sorted(glob.glob(os.path.join(args.out, "run*", "result.json"))):
            with open(path) as handle:
                results.append(json.load(handle))
        return report(results, args.out)
    if args.first % campaign.RUN_SIZE:
        raise SystemExit("--first must be a multiple of %d" % campaign.RUN_SIZE)
    seeds = read_seeds(args.seeds)
    seeds = seeds[args.first:] if args.count is None else seeds[args.first:args.first + args.count]
    groups = [seeds[i:i + campaign.RUN_SIZE] for i in range(0, len(seeds), campaign.RUN_SIZE)]
    os.makedirs(args.out, exist_ok=True)
    program = compile_model(args.out)
    # runs are numbered from the first seed, so parts of the campaign can
    # share one output folder
    offset = args.first // campaign.RUN_SIZE

    def one(index):
        run_dir = os.path.abspath(os.path.join(args.out, "run%03d" % (offset + index)))
        prepare(run_dir, groups[index])
        code, seconds = simulate(run_dir, args.timeout, program)
        result = analyse(run_dir, code)
        result["index"] = offset + index
        result["seconds"] = seconds
        with open(os.path.join(run_dir, "result.json"), "w") as handle:
            json.dump(result, handle, default=sorted)
        print("run %03d: seeds %d-%d, %.0f s%s" % (result["index"], groups[index][0],
                                                   groups[index][-1], seconds,
                                                   ", HANG" if result["hang"] else ""),
              flush=True)
        return result

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, range(len(groups))))
    return report(results, args.out)


def normalize(result):
    """Sets and integer keys again, after a round trip through JSON."""
    cases = {}
    for ctx, info in result["cases"].items():
        for key in ("statuses", "bad_status", "bad_check", "ok_check"):
            info[key] = set(info[key])
        info["checks"] = {int(n): p for n, p in info["checks"].items()}
        cases[int(ctx)] = info
    result["cases"] = cases
    return result


def report(results, out):
    results = [normalize(json.loads(json.dumps(r, default=sorted))) for r in results]
    totals = {"pictures": 0, "statuses": 0, "strict": 0, "matched": 0, "hangs": 0, "oob": 0,
              "bounds": 0, "checked": 0, "assertions": 0, "unbuilt": 0, "corruptions": 0,
              "other": 0, "copies_bad": 0, "copies_checked": 0, "engine_beats": 0,
              "records": 0}
    misses = []
    kinds = {}
    for result in results:
        totals["hangs"] += int(result["hang"])
        totals["oob"] += result["oob_total"]
        totals["bounds"] += result.get("bounds_outside", 0)
        totals["checked"] += result.get("bounds_checked", 0)
        totals["assertions"] += result["assertions"]
        totals["unbuilt"] += int(not result["built"])
        totals["copies_bad"] += result.get("copies_bad", 0)
        totals["copies_checked"] += result.get("copies_checked", 0)
        totals["engine_beats"] += result.get("engine_beats", 0)
        totals["records"] += result.get("records_found", 0)
        run_fault = []
        if result["hang"]:
            run_fault.append("hang in its run")
        if result["oob_total"]:
            run_fault.append("%d writes outside the buffers in its run" % result["oob_total"])
        if result["assertions"]:
            run_fault.append("%d assertion failures in its run" % result["assertions"])
        if not result["built"]:
            run_fault.append("run did not build")
        if result.get("bounds_outside"):
            run_fault.append("%d writes outside the pictures in flight in its run"
                             % result["bounds_outside"])
        # a run that ended cleanly must have printed the monitor's summary
        other = result["other"]
        if result.get("passed") and not result.get("bounds_summary"):
            run_fault.append("no write bounds summary in its run")
            other += 1
        if result.get("copies_bad"):
            run_fault.append("%d bad compressed copies in its run" % result["copies_bad"])
        if result.get("passed") and not result.get("copies_summary"):
            run_fault.append("no compressed copy summary in its run")
            other += 1
        if result["other"]:
            run_fault.append("%d other testbench errors in its run" % result["other"])
        totals["other"] += other
        for ctx in sorted(result["cases"]):
            info = result["cases"][ctx]
            totals["corruptions"] += 1
            kind = info["what"].split()[0]
            kinds[kind] = kinds.get(kind, 0) + 1
            totals["pictures"] += info["pictures"]
            totals["statuses"] += len(info["statuses"])
            strict = info["pictures"] - info["strict"]
            totals["strict"] += strict
            strict_checks = [n for n, p in info["checks"].items() if p >= info["strict"]]
            bad = set(p for p in info["bad_status"] if p >= info["strict"])
            bad |= set(info["checks"][n] for n in info["bad_check"])
            bad |= set(info["checks"][n] for n in strict_checks if n not in info["ok_check"])
            missing = set(range(info["pictures"])) - info["statuses"]
            bad |= set(p for p in missing if p >= info["strict"])
            totals["matched"] += strict - len(bad)
            reasons = list(run_fault)
            if missing:
                reasons.append("no status for pictures %s" % sorted(missing))
            if bad:
                reasons.append("pictures %s after the IDR differ" % sorted(bad))
            if reasons:
                misses.append("seed %d (%s picture %d, %s): %s" % (
                    info["seed"], info["case"], info["picture"], info["what"],
                    "; ".join(reasons)))
    rate = totals["matched"] / totals["strict"] if totals["strict"] else 0.0
    lines = [
        "corruptions            %d" % totals["corruptions"],
        "runs                   %d" % len(results),
        "pictures               %d" % totals["pictures"],
        "statuses returned      %d" % totals["statuses"],
        "hangs                  %d" % totals["hangs"],
        "out-of-bounds writes   %d" % totals["oob"],
        "outside pictures       %d (of %d write beats checked)" % (totals["bounds"],
                                                                  totals["checked"]),
        "engine's own picture   %d write beats, %d PIC records followed" % (
            totals["engine_beats"], totals["records"]),
        "bad compressed copies  %d (of %d checked)" % (totals["copies_bad"],
                                                      totals["copies_checked"]),
        "assertion failures     %d" % totals["assertions"],
        "runs not built         %d" % totals["unbuilt"],
        "other testbench errors %d" % totals["other"],
        "pictures after IDR     %d" % totals["strict"],
        "matched after IDR      %d (%.2f%%)" % (totals["matched"], 100.0 * rate),
        "kinds                  %s" % ", ".join("%s %d" % kv for kv in sorted(kinds.items())),
        "misses                 %d" % len(misses),
    ] + ["miss " + m for m in misses]
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    ok = (totals["hangs"] == 0 and totals["oob"] == 0 and totals["bounds"] == 0
          and totals["copies_bad"] == 0
          and totals["assertions"] == 0
          and totals["unbuilt"] == 0 and totals["other"] == 0
          and totals["statuses"] == totals["pictures"]
          and rate >= MATCH_TARGET)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
