#!/usr/bin/env python3
# ============================================================================
# perf_report.py : performance table from the simulation logs
# ============================================================================
"""Reads BUILD/perf/CASE/sim.log and pictures.txt of every case named and
prints the performance table. Exits 1 when a log is missing, a run did not
finish or a figure cannot be parsed."""

import os
import re
import sys

# Targets of the specification (Performance targets) and the stage budgets of
# the architecture (Reconstruction engine)
RE_TARGET = 96.0
BINS_TARGET = 0.9
# Lead of the motion path in MBs, L of the unit interfaces (reconstruction
# engine)
LEAD_TARGET = 8
STAGES = ["rec_rd", "mvd", "ref_fetch", "inter", "iqit", "intra", "deblock", "writeback"]
BUDGET = {
    "mvd": "32",
    "inter": "48 (bi 16x16)",
    "iqit": "48 (fully coded)",
    "intra": "96 (I4x4 MB)",
    "deblock": "64",
}

STATUS = re.compile(r"ctx (\d+) status (\d+): result (\d+) .* mbs (\d+)\+(\d+) cycles (\d+),(\d+)")
COUNTERS = re.compile(r"^PERF counters: re_busy=(\d+) mbs=(\d+) pics=(\d+) bins=(\d+)")
ELAPSED = re.compile(r"^PERF cycles=(\d+) mbs=(\d+)")
ENGINE = re.compile(r"^PERF_ENGINE engine=(\d+) run=(\d+) wait=(\d+) mbs=(\d+)")
STAGE = re.compile(r"^PERF_STAGE engine=(\d+) stage=(\w+) busy=(\d+) held=(\d+) stall=(\d+) "
                   r"idle=(\d+)")
CLASS = re.compile(r"^PERF_CLASS engine=(\d+) class=(\w+) mbs=(\d+) cycles=(\d+) wait=(\d+)")
INTRA = re.compile(r"^PERF_INTRA engine=(\d+) class=(\w+) mbs=(\d+) own=(\d+) wait=(\d+)")
STALLS = re.compile(r"^PERF_STALLS rec=(\d+) fence=(\d+) rws=(\d+) write=(\d+) read=(\d+) "
                    r"busy=(\d+)")
FETCH = re.compile(r"^PERF_FETCH engine=(\d+) lane=(\d+) tiles=(\d+) misses=(\d+) fence=(\d+) "
                   r"window=(\d+) slot=(\d+) limit=(\d+) port=(\d+) queue=(\d+) read=(\d+) "
                   r"outstanding=(\d+)")
LEAD = re.compile(r"^PERF_LEAD engine=(\d+) mbs=([0-9.]+)")
TYPES = re.compile(r"^ctx 0 \S+ (\d+) types=(\S+) .* mbs=(\d+)")


class Missing(Exception):
    pass


def parse(folder):
    base = os.path.basename(folder)
    engines = [0] if "_one" in base or "_edge" in base else [0, 1]
    log_path = os.path.join(folder, "sim.log")
    if not os.path.exists(log_path):
        raise Missing("no simulation log")
    run = {"status": {}, "stage": {}, "class": {}, "intra": {}, "engines": {}, "fetch": {},
           "lead": {}, "verdict": None, "exit": None}
    with open(log_path) as handle:
        for line in handle:
            line = line.strip()
            m = STATUS.search(line)
            if m and line.startswith("["):
                ctx, seq, result, dec, conc, ed, re_ = map(int, m.groups())
                run["status"][seq] = (result, dec, conc, ed, re_)
                continue
            for pattern, key in ((COUNTERS, "counters"), (ELAPSED, "elapsed"),
                                 (STALLS, "stalls")):
                m = pattern.match(line)
                if m:
                    run[key] = tuple(map(int, m.groups()))
            m = ENGINE.match(line)
            if m:
                run["engines"][int(m.group(1))] = tuple(map(int, m.groups()[1:]))
            m = STAGE.match(line)
            if m:
                total = run["stage"].setdefault(m.group(2), [0, 0, 0, 0])
                for i, value in enumerate(m.groups()[2:]):
                    total[i] += int(value)
            m = CLASS.match(line)
            if m:
                total = run["class"].setdefault(m.group(2), [0, 0, 0])
                for i, value in enumerate(m.groups()[2:]):
                    total[i] += int(value)
            m = FETCH.match(line)
            if m:
                total = run["fetch"].setdefault(int(m.group(2)), [0] * 10)
                for i, value in enumerate(m.groups()[2:]):
                    total[i] += int(value)
            m = LEAD.match(line)
            if m:
                run["lead"][int(m.group(1))] = float(m.group(2))
            m = INTRA.match(line)
            if m:
                total = run["intra"].setdefault(m.group(2), [0, 0, 0])
                for i, value in enumerate(m.groups()[2:]):
                    total[i] += int(value)
            if line.startswith("TEST PASSED"):
                run["verdict"] = "pass"
            elif line.startswith("TEST FAILED"):
                run["verdict"] = "fail"
            elif line.startswith("PERF_EXIT"):
                run["exit"] = int(line.split()[1])
            elif line.startswith("PERF_ERROR"):
                raise Missing(line)
    run["types"] = {}
    with open(os.path.join(folder, "pictures.txt")) as handle:
        for line in handle:
            m = TYPES.match(line)
            if m:
                run["types"][int(m.group(1))] = m.group(2)
    for key in ("counters", "elapsed", "stalls"):
        if key not in run:
            raise Missing("no %s line" % key)
    if run["verdict"] is None:
        raise Missing("no test verdict (exit %s)" % run["exit"])
    if sorted(run["engines"]) != engines or sorted(run["stage"]) != sorted(STAGES):
        raise Missing("probe lines incomplete")
    if not run["intra"]:
        raise Missing("no intra probe lines")
    if sorted(run["fetch"]) != [0, 1]:
        raise Missing("no fetch probe lines")
    if sorted(run["lead"]) != engines:
        raise Missing("no lead probe lines")
    if len(run["status"]) != len(run["types"]):
        raise Missing("%d status entries for %d pictures" % (len(run["status"]),
                                                            len(run["types"])))
    return run


def manifest_cases():
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases",
                        "PERF_MANIFEST")
    with open(path) as handle:
        return sorted({line.split()[0] for line in handle
                       if line.strip() and not line.startswith("#")})


CASES = manifest_cases()


def per_type(run, kind):
    mbs = cycles = 0
    for seq, (result, dec, conc, ed, re_) in run["status"].items():
        if run["types"][seq] == kind:
            mbs += dec + conc
            cycles += re_
    return "%.1f" % (cycles / mbs) if mbs else "-"


def table(title, header, rows):
    widths = [max(len(str(r[i])) for r in [header] + rows) for i in range(len(header))]
    print()
    print(title)
    line = "  ".join("%-*s" % (w, h) for w, h in zip(widths, header))
    print(line)
    print("-" * len(line))
    for row in rows:
        print("  ".join("%-*s" % (w, str(c)) for w, c in zip(widths, row)))


def main():
    if len(sys.argv) < 3:
        raise SystemExit("usage: perf_report.py BUILD_PERF CASE ...")
    folder, cases = sys.argv[1], sys.argv[2:]
    runs, errors = {}, []
    for name in cases:
        try:
            runs[name] = parse(os.path.join(folder, name))
        except (Missing, OSError) as error:
            errors.append("%s: %s" % (name, error))

    rows = []
    for name, run in runs.items():
        busy, mbs, pics, bins = run["counters"]
        counted = sum(s[4] for s in run["status"].values())
        rec, fence = run["stalls"][0], run["stalls"][1]
        spec = busy / mbs
        rows.append([name, pics, mbs, "%.1f" % spec, "%.1f" % (counted / mbs),
                     per_type(run, "I"), per_type(run, "P"), per_type(run, "B"),
                     "%.0f%%" % (100.0 * rec / busy),
                     "%.0f%%" % (100.0 * fence / busy), "%.0f" % RE_TARGET,
                     "within" if spec <= RE_TARGET else "above", run["verdict"]])
    table("RE cycles per MB (200-cycle read latency, 80% ready, make perf)",
          ["case", "pics", "MBs", "busy/MB", "counted/MB", "I counted/MB", "P counted/MB",
           "B counted/MB", "record wait", "fence wait", "target", "", "test"], rows)
    print("busy/MB is R_PERF_RE_BUSY over R_PERF_MBS, every wait included. counted/MB is the")
    print("RE cycles of the status entries over their MBs, which leave out record and fence")
    print("waits. The target is for IBBP streams (perf_ibbp_long, and its first nine pictures")
    print("perf_ibbp_cabac). Runs named _one have one engine, _edge the edge build, and _bypass")
    print("the L2 and recompression bypassed.")

    rows = []
    for name, run in runs.items():
        for engine, lead in sorted(run["lead"].items()):
            rows.append([name, engine, "%.2f" % lead, LEAD_TARGET,
                         "meets" if lead >= LEAD_TARGET else "misses"])
    table("Lead of the tag check over the MB leaving intra prediction, mean in MBs over the\n"
          "cycles in which it leads within a picture",
          ["case", "engine", "lead", "target L", ""], rows)

    rows = []
    for name, run in runs.items():
        if "_one" in name or "_edge" in name:
            continue
        base = max((c for c in CASES if name.startswith(c)), key=len, default=None)
        if base is None:
            continue
        single = base + "_one" + name[len(base):]
        if single not in runs:
            continue
        two_cycles = run["elapsed"][0]
        one_cycles = runs[single]["elapsed"][0]
        gain = one_cycles / two_cycles
        rows.append([name, one_cycles, two_cycles, "%.2f" % gain, "1.8",
                     "meets" if gain >= 1.8 else "misses"])
    if rows:
        table("Two engines against one on the IBBP stream, elapsed cycles of the whole run",
              ["case", "one engine", "two engines", "gain", "target", ""], rows)

    rows = []
    for name, run in runs.items():
        mbs = run["counters"][1]
        ed = sum(s[3] for s in run["status"].values())
        bins = run["counters"][3]
        rows.append([name, "%.1f" % (ed / mbs), "%.1f" % (bins / mbs) if bins else "-",
                     "%.1f" % (ed / mbs / 4), "48"])
    table("Entropy decoder cycles per MB; four EDs feed two engines at 96 if under 48",
          ["case", "ED cycles/MB", "bins/MB", "four EDs/MB", "needed"], rows)

    for name, run in runs.items():
        mbs = sum(e[2] for e in run["engines"].values())
        rows = []
        for stage in STAGES:
            busy, held, stall, idle = run["stage"][stage]
            rows.append([stage, "%.1f" % (busy / mbs), "%.1f" % (held / mbs),
                         "%.1f" % (stall / mbs), "%.1f" % (idle / mbs),
                         "%.1f" % ((busy + held) / mbs), BUDGET.get(stage, "-")])
        table("Stage cycles per MB, %s (%d MBs over both REs)" % (name, mbs),
              ["stage", "in busy", "in held", "out stall", "idle", "busy+held", "budget"], rows)

    rows = []
    for name, run in runs.items():
        for cls, (mbs, cycles, wait) in sorted(run["class"].items()):
            rows.append([name, cls, mbs, "%.1f" % (cycles / mbs),
                         "%.1f" % ((cycles - wait) / mbs)])
    table("Cycles per MB by MB class, charged at reconstruction",
          ["case", "class", "MBs", "cycles/MB", "less waits"], rows)

    rows = []
    for name, run in runs.items():
        mbs = sum(e[2] for e in run["engines"].values())
        for lane, counts in sorted(run["fetch"].items()):
            tiles, misses, fence, window, slot, limit, port, queue, read, outstanding = counts
            rows.append([name, lane] + ["%.1f" % (v / mbs) for v in
                                        (tiles, misses, fence, window, slot, limit, port, queue,
                                         read)] +
                        ["%.0f" % (outstanding / misses) if misses else "-"])
    table("Reference fetch lanes per MB: tiles checked, misses, and the cycles in which the\n"
          "walk waits on a fence or a full window queue, the tag check waits for a held slot,\n"
          "the miss limit, the read port or a full read queue, and a read waits for its fill",
          ["case", "lane", "tiles", "misses", "fence", "window", "slot", "limit", "port",
           "queue", "read", "fill cycles"], rows)
    print("fill cycles is the mean time from a miss to its fill, misses outstanding over misses.")

    rows = []
    for name, run in runs.items():
        for cls, (mbs, own, wait) in sorted(run["intra"].items()):
            rows.append([name, cls, mbs, "%.1f" % (own / mbs), "%.1f" % (wait / mbs),
                         "%.1f" % (own / mbs / 24)])
    table("Intra prediction own cycles per MB, without waits for residual, output or inter",
          ["case", "class", "MBs", "own/MB", "waits/MB", "own/block"], rows)

    rows = []
    for name, run in runs.items():
        if not all(t == "I" for t in run["types"].values()):
            continue
        bins = run["counters"][3]
        ed = sum(s[3] for s in run["status"].values())
        if bins == 0:
            continue
        rows.append([name, bins, ed, "%.3f" % (bins / ed), "%.1f" % BINS_TARGET,
                     "meets" if bins / ed >= BINS_TARGET else "misses", run["verdict"]])
    table("CABAC bins per ED cycle on I pictures (make perf)",
          ["case", "bins", "ED cycles", "bins/cycle", "target", "", "test"], rows)

    if errors:
        print()
        for error in errors:
            print("ERROR " + error)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
