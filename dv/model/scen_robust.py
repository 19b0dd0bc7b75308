#!/usr/bin/env python3
# ============================================================================
# scen_robust.py : hostile contexts against intact ones
# ============================================================================
"""Top-level scenarios in which a hostile context holds the engines while an
intact context must still decode. Expected status entries come from the
transaction-level model and pictures from ffmpeg.

python3 dv/model/scen_robust.py --scenario NAME --out DIR
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import host        # noqa: E402
import scenarios   # noqa: E402

D = host.D
errf = scenarios.errf
prepare = scenarios.prepare

# Watchdog limits in cycles per MB, sampled at each admission. The hostile
# pictures (QP 1 noise, CABAC) need several thousand ED cycles per MB, so
# they run out at their limit. The intact pictures (QP 1 noise, CAVLC) need
# far fewer, so their own work stays inside a budget that is shorter than
# the time for which the hostile pictures hold both engines.
HOSTILE_LIMIT = 3000
INTACT_LIMIT = 2000
RING_BYTES = 4096


def hostile_hold(bench):
    # Two hostile QP 1 I pictures are admitted first and take both REs,
    # which wait on their EDs' records until the ED watchdogs expire. The
    # two intact pictures are admitted next, on the other two EDs. Each
    # carries over 7 KB of slice data, so its records do not fit a 4,096-byte
    # ring, and no RE takes it before a hostile picture ends. Each intact ED
    # therefore stops on a full ring for longer than its own budget. The
    # intact pictures must decode without a watchdog flag and match ffmpeg.
    hostile = bench.add_job("iqp1", 0)
    intact = bench.add_job("iqp1_cavlc", 1)
    prepare(hostile)
    prepare(intact)
    expired = errf("WD_ED")
    for pic in hostile.pictures:
        hostile.outcomes[pic.number] = {"result": D["RESULT_TIMEOUT"], "flags": expired,
                                        "flags_mask": expired}
        pic.check = "written"
    bench.place()
    bench.global_setup(wd_limit=HOSTILE_LIMIT, ring_bytes=RING_BYTES)
    bench.produce(hostile)
    bench.poll(host.ctx_reg(hostile.ctx, "DESC_CONS"), len(hostile.pictures), 0xFFFF, 20000)
    # the limit is sampled once the descriptor has passed its checks
    bench.commands.append("IDLE 200")
    bench.write(D["R_WD_LIMIT"], INTACT_LIMIT)
    bench.produce(intact)
    bench.wait(hostile)
    bench.wait(intact)
    bench.counters()
    # every ring, of which the two intact EDs' must stay full for longer than
    # the intact budget before their first read
    budget = INTACT_LIMIT * intact.pictures[0].mbs
    bench.extra_files = {"rings.txt": ["2"] + [
        "%d %x %x %d" % (ed, base, RING_BYTES, budget) for ed, base in enumerate(bench.ring_bases)]}
    bench.notes.append("hostile limit %d, intact limit %d, rings of %d bytes" % (
        HOSTILE_LIMIT, INTACT_LIMIT, RING_BYTES))


SCENARIOS = {
    "hostile_hold": hostile_hold,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    bench = host.Bench()
    SCENARIOS[args.scenario](bench)
    bench.save(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
