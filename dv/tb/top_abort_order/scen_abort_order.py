#!/usr/bin/env python3
# ============================================================================
# scen_abort_order.py : RE aborts inside a partly written MB record
# ============================================================================
"""Host model inputs of top_abort_order. Expected status entries come from the
transaction-level model and expected pictures from ffmpeg.

python3 dv/tb/top_abort_order/scen_abort_order.py --out DIR
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import host        # noqa: E402
import scenarios   # noqa: E402

D = host.D

# Read latency, write latency and watchdog limit of each aborted picture. At
# a read latency of 2,000 cycles or more the RE counts far more cycles per MB
# than the ED, so a limit of 1,200 expires the RE part way through a picture.
# The records of the QP 18 P pictures overfill the smallest ring, so the ED
# writes an MB record in pieces as the RE frees space, and the engine can
# flush while the record reader still waits inside a record it stored before
# the abort. The testbench fails unless one abort reaches that order.
ABORTS = ((2000, 200, 1200), (3000, 200, 1200))


def abort_order(bench):
    bigs = [bench.add_job("qp18_cavlc", ctx) for ctx in range(len(ABORTS))]
    after = [bench.add_job(case, 2 + index)
             for index, case in enumerate(("p_cavlc", "i_cavlc"))]
    for job in bench.jobs:
        scenarios.prepare(job)
    bench.place()
    bench.global_setup(ring_bytes=D["RING_MIN_BYTES"])

    for big in bigs:
        bench.produce(big, 2)
        bench.wait(big)

    # Each abort is followed by a clean picture on the same engine.
    for big, clean, (latency, wlatency, limit) in zip(bigs, after, ABORTS):
        bench.commands.append("DRAM latency %d" % latency)
        bench.commands.append("DRAM wlatency %d" % wlatency)
        bench.write(D["R_WD_LIMIT"], limit)
        big.outcomes[2] = {"result": D["RESULT_TIMEOUT"], "flags": 0,
                           "flags_mask": scenarios.ALL & ~scenarios.errf("WD_RE", "MISSING_MB"),
                           "anyof": scenarios.errf("WD_RE")}
        big.pictures[2].check = "written"
        bench.produce(big)
        bench.wait(big)

        bench.commands.append("DRAM latency 200")
        bench.commands.append("DRAM wlatency 200")
        bench.write(D["R_WD_LIMIT"], D["WD_LIMIT_RESET"])
        bench.produce(clean)
        bench.wait(clean)
    bench.counters()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    bench = host.Bench(edge=True)
    abort_order(bench)
    bench.save(args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
