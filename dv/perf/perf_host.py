#!/usr/bin/env python3
# ============================================================================
# perf_host.py : host model inputs of one performance run
# ============================================================================
"""Writes the top-level testbench inputs for one stream case of
dv/tests/cases/PERF_MANIFEST, decoded in context 0 with the default memory
settings of the testbench and record rings of RING_BYTES (default 64 KB, also
given as -). The L2 and recompression are on unless bypass is named, and l2
leaves the L2 on with recompression off. edge prepares the inputs of the
edge build.

Usage: perf_host.py CASE OUT_DIR [RING_BYTES [bypass|l2|edge]]
"""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "tests"))
import gen_streams  # noqa: E402
import host  # noqa: E402
import scenarios  # noqa: E402

# The host model looks cases up in the test manifest, which does not list the
# performance streams, so both manifests are read.
shared_manifest = gen_streams.read_manifest


def read_both(folder=gen_streams.CASES_DIR):
    cases = shared_manifest(folder)
    path = os.path.join(folder, "PERF_MANIFEST")
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            name, width, height, frames, qp, coder, fname, size, digest = line.split()
            case = cases.setdefault(name, {"width": int(width), "height": int(height),
                                           "frames": int(frames), "qp": int(qp),
                                           "coder": int(coder), "files": {}})
            case["files"][fname] = (int(size), digest)
    return cases


def main():
    if len(sys.argv) not in (3, 4, 5) or (len(sys.argv) == 5 and
                                          sys.argv[4] not in ("bypass", "l2", "edge")):
        raise SystemExit(__doc__.strip().splitlines()[-1])
    case, out = sys.argv[1], sys.argv[2]
    ring_bytes = host.RING_BYTES
    if len(sys.argv) >= 4 and sys.argv[3] != "-":
        ring_bytes = int(sys.argv[3])
    memory = sys.argv[4] if len(sys.argv) == 5 else None
    gen_streams.read_manifest = read_both
    bench = host.Bench(edge=memory == "edge")
    scenarios.prepare(bench.add_job(case, 0))

    # the steps of the scenarios' run_all, with the ring size given here
    bench.place()
    bench.global_setup(ring_bytes=ring_bytes, bypass=memory is not None, l2=memory == "l2")
    for job in bench.jobs:
        bench.produce(job)
    for job in bench.jobs:
        bench.wait(job)
    bench.counters()
    bench.save(out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
