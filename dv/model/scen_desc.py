#!/usr/bin/env python3
# ============================================================================
# scen_desc.py : descriptor ring reuse and address limit scenarios
# ============================================================================
"""Top-level scenarios on the descriptor ring and on the 2^40 address limit.
Descriptors beyond the ring's first pass are written by the testbench's
REFILL command into the entry that RC_DESC_CONS has just released. Expected
status entries come from the transaction-level model and pictures from
ffmpeg.

python3 dv/model/scen_desc.py --scenario NAME --out DIR
"""

import copy
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import host        # noqa: E402
import scenarios   # noqa: E402

D = host.D
prepare = scenarios.prepare
set_word = scenarios.set_word
TOP = 1 << 40
RECORD_RING = 4096


# ----------------------------------------------------------------------------
# Placement and queueing
# ----------------------------------------------------------------------------
def place(bench, job, desc_base=None, stat_base=None):
    """Bitstreams and descriptors of the job, with rings at the given bases
    or allocated. Descriptors past the ring's size go to refill.hex."""
    memory = bench.memory
    ring = job.ring_entries
    for index, pic in enumerate(job.pictures):
        if not hasattr(pic, "bs_addr"):
            pic.bs_addr = memory.alloc(max(len(pic.bitstream), 1), host.BS_ALIGN)
            memory.write(pic.bs_addr, pic.bitstream)
        pic.descriptor = bytearray(host.build_descriptor(pic))
        if getattr(pic, "patch", None):
            pic.patch(pic)
        pic.desc_index = index
    if desc_base is None:
        desc_base = memory.alloc(ring * D["DESC_BYTES"], ring * D["DESC_BYTES"])
    if stat_base is None:
        size = job.stat_entries * D["STATUS_BYTES"]
        stat_base = memory.alloc(size, size)
    job.desc_base = desc_base
    job.stat_base = stat_base
    job.refill = {}
    for index, pic in enumerate(job.pictures):
        pic.desc_addr = desc_base + (index % ring) * D["DESC_BYTES"]
        if index < ring and not getattr(job, "late", False):
            memory.write(pic.desc_addr, pic.descriptor)
        else:
            job.refill[index] = pic
    bench.jobs.append(job)
    bench.model.configure(job.ctx, enable=True, sync=job.sync, entries=ring)


def refill_lines(bench):
    lines = []
    for job in bench.jobs:
        for index, pic in sorted(job.refill.items()):
            for offset in range(0, D["DESC_BYTES"], host.MEM_WORD):
                data = bytes(pic.descriptor[offset:offset + host.MEM_WORD])
                lines.append("%d %d %010x %s" % (job.ctx, index, pic.desc_addr + offset,
                                                  data[::-1].hex()))
    return lines


def queue(bench, job, index):
    pic = job.pictures[index]
    bench.model.queue(job.ctx, host.tlm.Descriptor.from_bytes(pic.descriptor),
                      job.outcomes.get(pic.number))
    bench.produced[job.ctx] = index + 1


def refill(bench, job, index):
    """Queue descriptor index through the REFILL command."""
    queue(bench, job, index)
    bench.commands.append("REFILL %d %d" % (job.ctx, index))


def produce(bench, job, count):
    for index in range(bench.produced[job.ctx], count):
        queue(bench, job, index)
    bench.write(host.ctx_reg(job.ctx, "DESC_PROD"), count)


def ctrl_value(bench):
    value = 1 << D["CTRL_ENABLE"]
    if not bench.edge:
        value |= (1 << D["CTRL_L2_EN"]) | (1 << D["CTRL_RC_EN"])
    return value


def record_rings(bench, bases, ring_bytes=host.RING_BYTES):
    bench.ring_bytes = ring_bytes
    bench.ring_bases = list(bases)
    for ring, base in enumerate(bases):
        offset = D["R_RING0_BASE_LO"] + ring * D["R_RING_STRIDE"]
        bench.write(offset, base)
        bench.write(offset + 4, base >> 32)
        bench.write(offset + 8, ring_bytes)


def context_setup(bench, job):
    ctrl = (1 << D["CC_ENABLE"]) | ((1 << D["CC_SYNC"]) if job.sync else 0)
    bench.write(host.ctx_reg(job.ctx, "DESC_BASE_LO"), job.desc_base)
    bench.write(host.ctx_reg(job.ctx, "DESC_BASE_HI"), job.desc_base >> 32)
    bench.write(host.ctx_reg(job.ctx, "DESC_SIZE"), job.ring_entries)
    bench.write(host.ctx_reg(job.ctx, "STAT_BASE_LO"), job.stat_base)
    bench.write(host.ctx_reg(job.ctx, "STAT_BASE_HI"), job.stat_base >> 32)
    bench.write(host.ctx_reg(job.ctx, "STAT_SIZE"), job.stat_entries)
    bench.write(host.ctx_reg(job.ctx, "CTRL"), ctrl)


def new_job(bench, case, ctx, count=None, ring=2, stat=16, sync=False):
    job = bench.add_job(case, ctx, sync=sync)
    bench.jobs.remove(job)
    prepare(job)
    if count is not None:
        job.pictures = job.pictures[:count]
    job.ring_entries = ring
    job.stat_entries = stat
    return job


def finish(bench):
    bench.extra_files = {"refill.hex": refill_lines(bench)}


# ----------------------------------------------------------------------------
# Descriptor reuse
# ----------------------------------------------------------------------------
def desc_reuse(bench):
    # A two-entry ring: every descriptor after the first two is written into
    # the entry that the previous one left, as soon as RC_DESC_CONS shows it
    # released, so an entry read after its release finds the next picture.
    job = new_job(bench, "intra_2x2", 0)
    place(bench, job)
    record_rings(bench, [bench.memory.alloc(host.RING_BYTES, host.RING_BYTES)
                         for _ in range(bench.num_ed)])
    context_setup(bench, job)
    bench.write(D["R_CTRL"], ctrl_value(bench))
    produce(bench, job, 2)
    for index in range(2, len(job.pictures)):
        refill(bench, job, index)
    bench.wait(job)
    bench.counters()
    finish(bench)


def desc_flush(bench):
    # Context 0: a two-entry status ring holds admission after two pictures,
    # while two more are refilled behind them and then flushed. After the
    # flush the entries are reused for two new descriptors of the flushed
    # pictures. Context 1: synchronous pairs through a two-entry ring.
    flushed = new_job(bench, "intra_2x2", 0, count=4, stat=2)
    for pic in flushed.pictures[2:4]:
        again = copy.copy(pic)
        flushed.pictures.append(again)
    paired = new_job(bench, "intra_1x1", 1, sync=True)
    place(bench, flushed)
    place(bench, paired)
    record_rings(bench, [bench.memory.alloc(host.RING_BYTES, host.RING_BYTES)
                         for _ in range(bench.num_ed)])
    context_setup(bench, flushed)
    context_setup(bench, paired)
    bench.write(D["R_CTRL"], ctrl_value(bench))

    produce(bench, flushed, 2)
    bench.model.run()
    produce(bench, paired, 2)
    refill(bench, flushed, 2)
    refill(bench, paired, 2)
    refill(bench, flushed, 3)
    refill(bench, paired, 3)
    bench.model.flush(0)

    bench.commands.append("IDLE 2000")
    bench.read(host.ctx_reg(0, "DESC_CONS"), 2, 0xFFFF)
    ctrl = (1 << D["CC_ENABLE"]) | (1 << D["CC_FLUSH"])
    bench.write(host.ctx_reg(0, "CTRL"), ctrl)
    bench.read(host.ctx_reg(0, "STATE"), 1 << D["CS_FLUSHING"], 1 << D["CS_FLUSHING"])
    bench.wait(flushed)
    bench.poll(host.ctx_reg(0, "CTRL"), 0, ctrl)
    bench.read(host.ctx_reg(0, "DESC_CONS"), 4, 0xFFFF)

    # the flushed entries are free again, so the context is enabled anew
    bench.write(host.ctx_reg(0, "CTRL"), 1 << D["CC_ENABLE"])
    refill(bench, flushed, 4)
    refill(bench, paired, 4)
    refill(bench, flushed, 5)
    refill(bench, paired, 5)
    bench.wait(flushed)
    bench.wait(paired)
    bench.counters()
    finish(bench)


# ----------------------------------------------------------------------------
# Address limit
# ----------------------------------------------------------------------------
def addr_limit(bench):
    # Context 0, one 1x1 MB picture at a time: an output buffer that ends at
    # 2^40, one that passes it by the smallest aligned step (4,096 bytes), a
    # bitstream that ends at 2^40 and one that passes it by one byte.
    # A rejected picture makes no access, so only its descriptor carries the
    # address beyond the limit, and its own attributes keep ordinary ones for
    # the testbench's regions.
    size = host.picbuf.buffer_size(1, 1)
    limit = new_job(bench, "intra_1x1", 0, count=4, ring=8)
    buffer_end, buffer_over, stream_end, stream_over = limit.pictures
    buffer_end.base = TOP - size
    for pic in (buffer_over, stream_end, stream_over):
        pic.base = bench.memory.alloc(size, D["BUF_BASE_ALIGN"])
    stream_over.bs_addr = bench.memory.alloc(len(stream_over.bitstream), host.BS_ALIGN)
    set_word(buffer_over, D["D_OUT_BASE_LO"], TOP - size + D["BUF_BASE_ALIGN"])
    set_word(buffer_over, D["D_OUT_BASE_HI"], (TOP - size) >> 32)
    over = TOP - len(stream_over.bitstream) + 1
    set_word(stream_over, D["D_BS_ADDR_LO"], over)
    set_word(stream_over, D["D_BS_ADDR_HI"], over >> 32)
    # The bitstream that ends at 2^40 lies in the unused tail of the first
    # picture's motion section, which that picture has finished with.
    stream_end.bs_addr = TOP - len(stream_end.bitstream)
    bench.memory.write(stream_end.bs_addr, stream_end.bitstream)
    limit.late = True
    place(bench, limit)

    # Context 1 runs while record ring 0 ends at 2^40, context 2 with its
    # descriptor ring ending there and context 3 with its status ring. Each
    # part has the top of memory to itself, and its descriptors are written
    # by REFILL once the part before it is done with that memory.
    rings_top = new_job(bench, "intra_1x1", 1, count=4, ring=4)
    place(bench, rings_top)
    desc_top = new_job(bench, "intra_1x1", 2, count=2, ring=2)
    desc_top.late = True
    place(bench, desc_top, desc_base=TOP - 2 * D["DESC_BYTES"])
    stat_top = new_job(bench, "intra_1x1", 3, count=2, ring=2, stat=2)
    stat_top.late = True
    place(bench, stat_top, stat_base=TOP - 2 * D["STATUS_BYTES"])

    normal_rings = [bench.memory.alloc(RECORD_RING, RECORD_RING) for _ in range(bench.num_ed)]
    top_rings = [TOP - (ring + 1) * RECORD_RING for ring in range(bench.num_ed)]
    record_rings(bench, normal_rings, RECORD_RING)
    context_setup(bench, limit)
    bench.write(D["R_CTRL"], ctrl_value(bench))
    for index in range(len(limit.pictures)):
        refill(bench, limit, index)
        bench.wait(limit)

    # A record ring is aligned to its size, so none can pass the limit
    next_part(bench, rings_top, top_rings)
    produce(bench, rings_top, len(rings_top.pictures))
    bench.wait(rings_top)

    for job in (desc_top, stat_top):
        next_part(bench, job, normal_rings)
        for index in range(len(job.pictures)):
            refill(bench, job, index)
        bench.wait(job)
    bench.counters()
    bench.ring_bases = normal_rings + top_rings
    finish(bench)


def next_part(bench, job, rings):
    """Stop admission once idle, place the record rings and start job."""
    idle = 1 << D["GS_IDLE"]
    bench.poll(D["R_STATUS"], idle, idle)
    bench.write(D["R_CTRL"], 0)
    record_rings(bench, rings, RECORD_RING)
    context_setup(bench, job)
    bench.write(D["R_CTRL"], ctrl_value(bench))


SCENARIOS = {
    "desc_reuse": desc_reuse,
    "desc_flush": desc_flush,
    "addr_limit": addr_limit,
}


def main():
    return scenarios.scenario_main(__doc__, SCENARIOS)


if __name__ == "__main__":
    sys.exit(main())
