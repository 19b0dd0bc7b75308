# ============================================================================
# scenarios.py : stimulus of each top-level test
# ============================================================================
"""One function per top-level test. Each builds its jobs on a Bench, applies
its mutations, and writes the register and wait commands. Expected status
entries come from the transaction-level model and expected pictures from
ffmpeg, or from the specification's fill value where a picture is filled."""

import argparse
import os
import random
import struct
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import host  # noqa: E402
import campaign  # noqa: E402

D = host.D
ALL = 0xFFFF_FFFF


def errf(*names):
    value = 0
    for name in names:
        value |= 1 << D["ERRF_" + name]
    return value


def set_word(pic, offset, value):
    old = pic.patch

    def patch(picture):
        if old:
            old(picture)
        struct.pack_into("<I", picture.descriptor, offset, value & ALL)
    pic.patch = patch


def patch_field(pic, offset, bits, value):
    old = pic.patch

    def patch(picture):
        if old:
            old(picture)
        word = struct.unpack_from("<I", picture.descriptor, offset)[0]
        high, low = bits
        mask = ((1 << (high - low + 1)) - 1) << low
        word = (word & ~mask) | ((value << low) & mask)
        struct.pack_into("<I", picture.descriptor, offset, word)
    pic.patch = patch


def prepare(job):
    for pic in job.pictures:
        pic.patch = None
        pic.check = None


def run_all(bench, wd_limit=None, irq=False, rc=False, counters=True, bypass=False):
    """Place, set up, queue everything and wait for every context."""
    bench.place()
    bench.global_setup(wd_limit=wd_limit, irq=irq, rc=rc, bypass=bypass)
    for job in bench.jobs:
        bench.produce(job)
    for job in bench.jobs:
        bench.wait(job)
    if counters:
        bench.counters()


def simple(*cases, irq=False, sync=False, rc=False, wd_limit=None, bypass=False):
    def scenario(bench):
        for ctx, case in enumerate(cases):
            prepare(bench.add_job(case, ctx, sync=sync))
        run_all(bench, irq=irq, rc=rc, wd_limit=wd_limit, bypass=bypass)
    return scenario


def memory(latency, ready, data, reorder, *cases):
    def scenario(bench):
        bench.commands.append("DRAM latency %d" % latency)
        bench.commands.append("DRAM wlatency %d" % latency)
        bench.commands.append("DRAM ready %d" % ready)
        bench.commands.append("DRAM data %d" % data)
        bench.commands.append("DRAM reorder %d" % reorder)
        for ctx, case in enumerate(cases):
            prepare(bench.add_job(case, ctx))
        run_all(bench)
    return scenario


def sync_modes(bench):
    # a sync context beside an async one, and a sync context with one picture
    prepare(bench.add_job("p_cabac", 0, sync=True))
    prepare(bench.add_job("p_cavlc", 1))
    single = bench.add_job("i_cavlc", 2, sync=True)
    prepare(single)
    bench.place()
    bench.global_setup()
    bench.produce(bench.jobs[0])
    bench.produce(bench.jobs[1])
    bench.produce(single, 1)
    for job in bench.jobs:
        bench.wait(job)
    bench.produce(single)
    bench.wait(single)
    bench.counters()


MULTI = ["i_cabac", "p_cavlc", "odd_48x32", "one_mb_wide", "p_cabac", "i_cavlc",
         "qp51", "odd_80x48"]


def multi_ctx(bench):
    count = 16 if bench.edge else D["MAX_CTX"]
    for ctx in range(count):
        prepare(bench.add_job(MULTI[ctx % len(MULTI)], ctx, sync=(ctx % 3 == 1)))
    run_all(bench)


def err_flush(bench):
    # a status ring of two entries holds admission after two pictures, so the
    # flush meets a known queue: three descriptors flushed without being read
    job = bench.add_job("p_cavlc", 0)
    prepare(job)
    job.stat_entries = 2
    bench.place()
    bench.global_setup()
    for pic in job.pictures[:2]:
        bench.model.queue(0, host.tlm.Descriptor.from_bytes(pic.descriptor))
    bench.model.run()
    for pic in job.pictures[2:]:
        bench.model.queue(0, host.tlm.Descriptor.from_bytes(pic.descriptor))
    bench.model.flush(0)
    bench.produced[0] = len(job.pictures)
    bench.write(host.ctx_reg(0, "DESC_PROD"), len(job.pictures))
    bench.poll(host.ctx_reg(0, "STAT_WR"), 2, 0xFFFF)
    bench.commands.append("IDLE 2000")
    bench.read(host.ctx_reg(0, "DESC_CONS"), 2, 0xFFFF)
    ctrl = (1 << D["CC_ENABLE"]) | (1 << D["CC_FLUSH"])
    bench.write(host.ctx_reg(0, "CTRL"), ctrl)
    bench.read(host.ctx_reg(0, "STATE"), 1 << D["CS_FLUSHING"], 1 << D["CS_FLUSHING"])
    bench.wait(job)
    bench.poll(host.ctx_reg(0, "CTRL"), 0, ctrl)
    bench.read(host.ctx_reg(0, "DESC_CONS"), len(job.pictures), 0xFFFF)
    bench.read(host.ctx_reg(0, "STATE"), 0)


# ----------------------------------------------------------------------------
# Error tests
# ----------------------------------------------------------------------------
REJECT_KINDS = ["magic", "geometry", "unsupported", "field_range", "out_slot", "out_align",
                "dpb_count", "ref_self", "ref_invalid", "bitstream", "conceal_ref", "axi",
                "two_checks"]


def reject_patch(bench, pic, kind):
    if kind == "magic":
        set_word(pic, D["D_MAGIC"], 0x1234_5678)
    elif kind == "geometry":
        patch_field(pic, D["D_GEOMETRY"], D["DG_WIDTH"], 0)
    elif kind == "unsupported":
        patch_field(pic, D["D_SPS"], D["DS_CHROMA_FMT"], 2)
    elif kind == "field_range":
        patch_field(pic, D["D_PPS"], D["DP_INIT_QP"], 52)
    elif kind == "out_slot":
        set_word(pic, D["D_OUT_SLOT"], pic.slot + 32)
    elif kind == "out_align":
        set_word(pic, D["D_OUT_BASE_LO"], pic.base + 0x800)
    elif kind == "dpb_count":
        set_word(pic, D["D_NUM_DPB"], 17)
    elif kind == "ref_self":
        patch_field(pic, D["D_DPB0"], D["DE_SLOT"], pic.slot)
    elif kind == "ref_invalid":
        patch_field(pic, D["D_DPB0"], D["DE_SLOT"], 30)
    elif kind == "bitstream":
        set_word(pic, D["D_BS_LEN"], 0)
    elif kind == "conceal_ref":
        set_word(pic, D["D_CONCEAL"], len(pic.dpb))
    elif kind == "two_checks":
        # geometry and output slot both wrong: the geometry check comes first
        patch_field(pic, D["D_GEOMETRY"], D["DG_HEIGHT"], 0)
        set_word(pic, D["D_OUT_SLOT"], 40)
    elif kind == "axi":
        pic.desc_axi_error = True


def err_reject(bench):
    jobs = []
    for ctx, kind in enumerate(REJECT_KINDS):
        job = bench.add_job("p_cavlc", ctx)
        prepare(job)
        reject_patch(bench, job.pictures[1], kind)
        jobs.append((job, kind))
    bench.place()
    for job, kind in jobs:
        if kind == "axi":
            pic = job.pictures[1]
            bench.commands.append("DRAMERR %010x %010x 1 0 2" % (
                pic.desc_addr, pic.desc_addr + D["DESC_BYTES"] - 1))
    bench.global_setup()
    for job, _ in jobs:
        bench.produce(job)
    for job, _ in jobs:
        bench.wait(job)
    bench.read(D["R_ERROR"], 1 << D["GERR_DESC_AXI"], 1 << D["GERR_DESC_AXI"])


def truncate_slice(pic, index, fraction):
    """Cut one slice NAL unit of the picture after the given fraction."""
    units = []
    for slc in pic.slices:
        nal = slc["nal"]
        if len(units) == index:
            nal = nal[:max(8, int(len(nal) * fraction))]
        units.append(nal)
    pic.bitstream = b"".join(units)


def err_trunc_cabac(bench):
    job = bench.add_job("idr_cabac", 0)
    prepare(job)
    truncate_slice(job.pictures[1], 0, 0.5)
    job.outcomes[1] = {"result": D["RESULT_CONCEALED"], "flags": 0,
                       "flags_mask": ALL & ~errf("OVERRUN", "ENTROPY"),
                       "anyof": errf("OVERRUN", "ENTROPY")}
    run_all(bench)


def err_missing_slice(bench):
    # the IDR conceals by DC (no reference), the P picture by copy
    for ctx, number in enumerate((0, 1)):
        job = bench.add_job("idr_slices", ctx)
        prepare(job)
        pic = job.pictures[number]
        pic.bitstream = b"".join(s["nal"] for i, s in enumerate(pic.slices) if i != 1)
        job.outcomes[number] = {"result": D["RESULT_CONCEALED"],
                                "flags": errf("MISSING_MB")}
    run_all(bench)


def err_watchdog(bench):
    job = bench.add_job("i_cabac", 0)
    prepare(job)
    skips = bench.add_job("qp51", 1)
    prepare(skips)
    bench.place()
    bench.global_setup(wd_limit=0)
    watchdog = errf("WD_ED", "WD_RE")
    # a zero limit times the picture out at once, so every MB is filled with 128
    job.outcomes[0] = {"result": D["RESULT_TIMEOUT"], "flags": 0,
                       "flags_mask": ALL & ~(watchdog | errf("MISSING_MB")),
                       "anyof": watchdog, "all_concealed": True}
    job.pictures[0].check = "gray"
    bench.produce(job, 1)
    bench.wait(job)
    # 100 cycles per MB stops the picture part way, since its entropy decoding
    # alone takes several hundred cycles per MB; the abort fill must still
    # write every byte of the buffer's raw planes
    bench.write(D["R_WD_LIMIT"], 100)
    job.outcomes[1] = {"result": D["RESULT_TIMEOUT"], "flags": 0,
                       "flags_mask": ALL & ~(watchdog | errf("MISSING_MB")),
                       "anyof": watchdog}
    job.pictures[1].check = "written"
    bench.produce(job, 1)
    bench.wait(job)
    # the RE alone runs out: the P picture is all P_Skip, so its ED writes its
    # records in about 45 counted cycles per MB while its RE counts about 150,
    # mostly reference reads; 80 cycles per MB leaves each side almost a
    # factor of two from the limit
    bench.write(D["R_WD_LIMIT"], D["WD_LIMIT_RESET"])
    bench.produce(skips, 1)
    bench.wait(skips)
    bench.write(D["R_WD_LIMIT"], 80)
    skips.outcomes[1] = {"result": D["RESULT_TIMEOUT"], "flags": errf("WD_RE"),
                         "flags_mask": ALL & ~errf("MISSING_MB")}
    skips.pictures[1].check = "written"
    bench.produce(skips, 1)
    bench.wait(skips)
    # the next pictures decode under the reset limit
    bench.write(D["R_WD_LIMIT"], D["WD_LIMIT_RESET"])
    bench.produce(job)
    bench.wait(job)
    bench.produce(skips)
    bench.wait(skips)


def err_axi(bench):
    bitstream = bench.add_job("i_cabac", 0)
    descriptor = bench.add_job("i_cavlc", 1)
    write = bench.add_job("i_cabac", 2)
    status = bench.add_job("i_cavlc", 3)
    for job in bench.jobs:
        prepare(job)

    # bitstream read error: zero data, no slice found, every MB concealed by DC
    bitstream.outcomes[1] = {"result": D["RESULT_CONCEALED"], "flags": errf("AXI"),
                             "flags_mask": ALL & ~errf("NO_SLICE", "MISSING_MB"),
                             "all_concealed": True}
    bitstream.pictures[1].check = "gray"
    descriptor.pictures[0].desc_axi_error = True
    # pixel write error: every MB still reconstructed, the flag reported
    write.outcomes[0] = {"result": D["RESULT_DECODED"], "flags": errf("AXI")}
    write.pictures[0].check = "skip"
    # status write error: the entry is lost but the index advances
    status.outcomes[0] = {"unchecked": True}
    bench.place()

    pic = bitstream.pictures[1]
    bench.commands.append("DRAMERR %010x %010x 1 0 2" % (pic.bs_addr,
                                                         pic.bs_addr + len(pic.bitstream) - 1))
    pic = descriptor.pictures[0]
    bench.commands.append("DRAMERR %010x %010x 1 0 2" % (pic.desc_addr,
                                                         pic.desc_addr + D["DESC_BYTES"] - 1))
    pic = write.pictures[0]
    bench.commands.append("DRAMERR %010x %010x 0 1 2" % (pic.base, pic.base + 4095))
    bench.commands.append("DRAMERR %010x %010x 0 1 3" % (
        status.stat_base, status.stat_base + D["STATUS_BYTES"] - 1))
    bench.global_setup()
    for job in bench.jobs:
        bench.produce(job)
    for job in bench.jobs:
        bench.wait(job)
    both = (1 << D["GERR_DESC_AXI"]) | (1 << D["GERR_STATUS_AXI"])
    bench.read(D["R_ERROR"], both, both)
    bench.write(D["R_ERROR"], both)
    bench.read(D["R_ERROR"], 0, both)


def err_rec_lost(bench):
    """Every record read fails, so no end-of-picture record and no later
    picture record is ever seen. Each picture must still end once its ED has
    finished and every record it wrote has been read."""
    job = bench.add_job("i_cavlc", 0)
    prepare(job)
    bench.place()
    bench.global_setup(wd_limit=2000)
    for base in bench.ring_bases:
        bench.commands.append("DRAMERR %010x %010x 1 0 2" % (base, base + bench.ring_bytes - 1))
    axi = errf("AXI")
    lost = errf("AXI", "WD_RE")
    # the first two end by the rule, concealed
    for pic in job.pictures[:2]:
        job.outcomes[pic.number] = {"result": D["RESULT_CONCEALED"], "flags": axi,
                                    "flags_mask": lost}
        pic.check = "written"
    bench.produce(job, 2)
    bench.wait(job)
    # the last one aborts at once, and the walk after the abort must still end
    # the walk through the records without an end of picture
    bench.write(D["R_WD_LIMIT"], 0)
    last = job.pictures[2]
    job.outcomes[last.number] = {"result": D["RESULT_TIMEOUT"], "flags": lost,
                                 "flags_mask": lost}
    last.check = "written"
    bench.produce(job)
    bench.wait(job)


def err_hostile(bench):
    intact = bench.add_job("p_cavlc", 0)
    hostile = bench.add_job("p_cabac", 1)
    prepare(intact)
    prepare(hostile)
    generator = random.Random(1234)
    for pic in hostile.pictures:
        units = []
        for slc in pic.slices:
            nal = bytearray(slc["nal"])
            # keep the start code, NAL header and first header bytes
            for index in range(9, len(nal)):
                nal[index] = generator.randrange(256)
            units.append(bytes(nal))
        pic.bitstream = b"".join(units)
        hostile.outcomes[pic.number] = {"any_result": True, "flags": 0, "flags_mask": 0,
                                        "loose": True}
    # a length far beyond the stream: the decoder reads whatever follows
    last = hostile.pictures[-1]
    old = last.patch

    def oversize(picture):
        if old:
            old(picture)
        struct.pack_into("<I", picture.descriptor, D["D_BS_LEN"], len(picture.bitstream) + 65536)
    last.patch = oversize
    run_all(bench)


CORRUPTIONS = ("flip", "truncate", "drop", "duplicate", "garbage")


def corrupt(pic, kind, generator):
    """Damage the slice NAL units of one picture; the descriptor stays valid."""
    units = [bytearray(s["nal"]) for s in pic.slices]
    target = generator.randrange(len(units))
    if kind == "flip":
        for _ in range(1 + generator.randrange(8)):
            unit = units[target]
            position = 5 + generator.randrange(len(unit) - 5)
            unit[position] ^= 1 << generator.randrange(8)
    elif kind == "truncate":
        unit = units[target]
        units[target] = unit[:6 + generator.randrange(len(unit) - 6)]
    elif kind == "drop" and len(units) > 1:
        del units[target]
    elif kind == "duplicate" or kind == "drop":
        units.insert(target, bytearray(units[target]))
    elif kind == "garbage":
        noise = bytes(generator.randrange(1, 256) for _ in range(8 + generator.randrange(64)))
        units.insert(target, bytearray(b"\x00\x00\x00\x01" + bytes([0x41]) + noise))
    pic.bitstream = b"".join(bytes(u) for u in units)


def err_corrupt(bench, contexts=5, seed=2026):
    """Seeded damage to the first group of pictures of each context; the
    pictures from the next IDR on must match ffmpeg."""
    generator = random.Random(seed)
    for ctx in range(contexts):
        job = bench.add_job("idr_small" if ctx % 2 == 0 else "idr_slices", ctx)
        prepare(job)
        kind = CORRUPTIONS[ctx % len(CORRUPTIONS)]
        number = generator.randrange(3)
        corrupt(job.pictures[number], kind, generator)
        job.outcomes[number] = {"any_result": True, "flags": 0, "flags_mask": 0, "loose": True}
        bench.notes.append("ctx %d: %s on picture %d" % (ctx, kind, number))
    run_all(bench, counters=False)


# ----------------------------------------------------------------------------
# Reset tests
# ----------------------------------------------------------------------------
def reset_mid(bench):
    job = bench.add_job("p_cabac", 0)
    prepare(job)
    bench.place()
    for cycles in (600, 4000):
        bench.global_setup()
        bench.produce_unchecked(job, len(job.pictures))
        bench.commands.append("IDLE %d" % cycles)
        bench.reset(20, 0)
    bench.global_setup()
    bench.produce(job)
    bench.wait(job)


def reset_mid_access(bench):
    # a reset in mid-traffic, then a read, and after another a write and its
    # read back, each in the first cycle after the reset ends
    job = bench.add_job("p_cavlc", 0)
    prepare(job)
    bench.place()
    for access in (1, 2):
        bench.global_setup()
        bench.produce_unchecked(job, len(job.pictures))
        bench.commands.append("IDLE %d" % (1500 * access))
        bench.reset(20, access)
    bench.global_setup()
    bench.produce(job)
    bench.wait(job)


def reset_first_access(bench):
    job = bench.add_job("i_cabac", 0)
    prepare(job)
    bench.place()
    bench.reset(20, 1)
    bench.reset(20, 2)
    bench.reset(20, 0)
    full = not bench.edge
    resets = [
        ("ID", D["ID_VALUE"]), ("VERSION", D["VERSION_VALUE"]),
        ("BUILD", 0x11002024 if full else 0x00801011),
        ("MAX_SIZE", 0x010E01E0 if full else 0x00440078),
        ("CTRL", 0), ("RWS_THRESH", D["RWS_THRESH_RESET"]), ("WD_LIMIT", D["WD_LIMIT_RESET"]),
        ("IRQ_STATUS", 0), ("IRQ_ENABLE", 0), ("CTX_PENDING", 0), ("CTX_PENDING_EN", 0),
        ("ERROR", 0), ("STATUS", 1 << D["GS_IDLE"]), ("RING0_BASE_LO", 0),
        ("RING0_SIZE", 0), ("PERF_CTRL", 1 << D["PC_ENABLE"])]
    for name, value in resets:
        bench.read(D["R_" + name], value)
    for name in ("CTRL", "STATE", "DESC_BASE_LO", "DESC_SIZE", "DESC_PROD", "DESC_CONS",
                 "STAT_SIZE", "STAT_WR", "STAT_RD"):
        bench.read(host.ctx_reg(0, name), 0)
    bench.global_setup()
    bench.produce(job)
    bench.wait(job)


# ----------------------------------------------------------------------------
# B pictures and fences
# ----------------------------------------------------------------------------
WATCH_MOTION, WATCH_PIXELS = 1, 2


def fence_watch(bench, job, numbers, need=0):
    """Lines of watch.txt for tb_fence_mon: the pixel sections (raw planes,
    compressed copy and size headers), the motion area and the status entry
    address of each picture, and which reads of it must be seen before its
    status is written (WATCH_* bits). With recompression on, the reference
    reads go to the compressed copy and its headers."""
    lines = bench.__dict__.setdefault("extra_files", {}).setdefault("watch.txt", [])
    layout = job.layout
    for number in numbers:
        pic = job.pictures[number]
        raw_low = pic.base + layout.offset["luma"]
        raw_high = pic.base + layout.offset["hdr_chroma"] + layout.chroma_rows * layout.hdr_pitch
        motion_low = pic.base + layout.offset["motion"]
        motion_high = motion_low + D["MOTION_MB_BYTES"] * pic.mbs
        status = job.stat_base + pic.desc_index * D["STATUS_BYTES"]
        lines.append("%010x %010x %010x %010x %010x %d" % (raw_low, raw_high, motion_low,
                                                          motion_high, status, need))
        bench.notes.append("watch ctx %d picture %d need %d" % (job.ctx, number, need))


def far_mv(bench, bypass=False):
    # each P picture reads the bottom right corner of the one before, and the
    # B picture that of both P pictures, the second as list 1 entry 0
    job = bench.add_job("far_mv", 0)
    prepare(job)
    bench.place()
    fence_watch(bench, job, (1, 2))
    bench.global_setup(bypass=bypass)
    bench.produce(job)
    bench.wait(job)
    bench.counters()


def p_far_mv(bench):
    # far_mv without its B picture, the last in decoding order
    job = bench.add_job("far_mv", 0)
    job.pictures = [pic for pic in job.pictures if 1 not in pic.types]
    prepare(job)
    bench.place()
    fence_watch(bench, job, (1, 2))
    bench.global_setup()
    bench.produce(job)
    bench.wait(job)
    bench.counters()


def colfence(bench, bypass=False):
    # the B pictures must read the P picture's motion records and rows while
    # it is still being decoded on the other engine
    job = bench.add_job("colfence", 0)
    prepare(job)
    bench.place()
    fence_watch(bench, job, (1,), WATCH_MOTION | WATCH_PIXELS)
    bench.global_setup(bypass=bypass)
    bench.produce(job)
    bench.wait(job)
    bench.counters()


def b_modes(bench):
    # B streams in synchronous pairs beside asynchronous contexts
    for ctx, (case, sync) in enumerate((("b_pyramid_cavlc", True), ("b_spatial_ref4_cabac", True),
                                        ("b_explicit_mandel", False), ("b_weightb_cabac", False))):
        prepare(bench.add_job(case, ctx, sync=sync))
    run_all(bench)


FILLER_NAL = b"\x00\x00\x00\x01\x0c" + b"\xff" * 8 + b"\x80"


def col_concealed(bench):
    # the first P picture is lost: the design conceals it by copying the IDR
    # picture, which the stream's own replacement picture holds, and the
    # temporal direct B pictures then read its all-intra motion records
    job = bench.add_job("col_concealed", 0)
    prepare(job)
    lost = job.pictures[1]
    lost.bitstream = FILLER_NAL
    job.outcomes[1] = {"result": D["RESULT_CONCEALED"], "flags": 0,
                       "flags_mask": ALL & ~errf("NO_SLICE", "MISSING_MB"),
                       "anyof": errf("NO_SLICE", "MISSING_MB"), "all_concealed": True}
    for pic in job.pictures:
        pic.check = "values"
    run_all(bench)


def rc_toggle(bench, toggles=120, seed=11):
    # CTRL_RC_EN changes every few hundred cycles while pictures wait between
    # admission and engine start. Each picture must still match ffmpeg, and
    # each reader of a reference must find the copy that its buffer is marked
    # with. The compressed copy is not compared, as its presence depends on
    # the timing.
    for ctx, case in enumerate(("p_cabac", "p_cavlc", "b_spatial_cabac", "slices_cavlc")):
        prepare(bench.add_job(case, ctx))
    bench.place()
    bench.global_setup()
    for job in bench.jobs:
        bench.produce(job)
    ctrl = (1 << D["CTRL_ENABLE"]) | (1 << D["CTRL_L2_EN"])
    draw = random.Random(seed)
    for step in range(toggles):
        rc_bit = (1 << D["CTRL_RC_EN"]) if step % 2 else 0
        bench.write(D["R_CTRL"], ctrl | rc_bit)
        bench.commands.append("IDLE %d" % draw.randint(150, 900))
    bench.write(D["R_CTRL"], ctrl | (1 << D["CTRL_RC_EN"]))
    for job in bench.jobs:
        bench.wait(job)
    bench.counters()


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
SCENARIOS = {
    "i_cabac": simple("i_cabac"),
    "i_cavlc": simple("i_cavlc", irq=True),
    "p_cabac": simple("p_cabac"),
    "p_cabac_bypass": simple("p_cabac", bypass=True),
    "p_cavlc": simple("p_cavlc"),
    "slices": simple("slices_cabac", "slices_cavlc"),
    "qp18": simple("qp18", "qp18_cavlc"),
    "qp_range": simple("qp10", "qp34", "qp51"),
    "wd_low_qp": simple("iqp1", "iqp5", "iqp10", "iqp1_cavlc"),
    "odd_size": simple("odd_48x32", "odd_80x48", "odd_112x80"),
    "one_mb_wide": simple("one_mb_wide"),
    "pcm": simple("pcm_cabac", "pcm_cavlc"),
    "p_cqm": simple("p_cqm_cabac"),
    "max_width": simple("max_width"),
    "bframes": simple("b_spatial_cabac", "b_temporal_cabac", "b_spatial_cavlc",
                      "b_temporal_cavlc", "b_cqm_cabac"),
    "b_cavlc": simple("b_spatial_ref4_cavlc", "b_temporal_flat_cavlc", "b_pyramid_cavlc"),
    "b_spatial": simple("b_spatial_ref4_cabac", "b_spatial_ref4_cavlc"),
    "b_temporal": simple("b_temporal_flat_cabac", "b_temporal_flat_cavlc"),
    "b_pyramid": simple("b_pyramid_cabac", "b_pyramid_cavlc"),
    "p_weightp": simple("p_weightp_cabac", "p_weightp_cavlc"),
    "b_weightb": simple("b_weightb_cabac", "b_weightb_cavlc"),
    "b_cqm8x8": simple("b_cqm8x8_cabac", "b_cqm8x8_cavlc"),
    "b_explicit": simple("b_explicit_noise", "b_explicit_mandel", "b_explicit_small"),
    "b_explicit_ref": simple("b_explicit_ref", "b_explicit_ref2"),
    "b_long_term": simple("b_long_explicit", "b_long_implicit"),
    "far_mv": far_mv,
    "p_far_mv": p_far_mv,
    "colfence": colfence,
    "col_concealed": col_concealed,
    "colfence_bypass": lambda bench: colfence(bench, bypass=True),
    "far_mv_bypass": lambda bench: far_mv(bench, bypass=True),
    "b_modes": b_modes,
    "b_edge": simple("b_pyramid_cabac", "b_explicit_noise", "b_temporal_flat_cavlc",
                     "b_weightb_cavlc"),
    "err_reject": err_reject,
    "err_trunc_cabac": err_trunc_cabac,
    "err_missing_slice": err_missing_slice,
    "err_watchdog": err_watchdog,
    "err_axi": err_axi,
    "err_rec_lost": err_rec_lost,
    "err_hostile": err_hostile,
    "reset_mid": reset_mid,
    "reset_first_access": reset_first_access,
    "reset_mid_access": reset_mid_access,
    "random_state": simple("i_cabac"),
    "rc": simple("p_cabac", "slices_cavlc", "b_spatial_cabac", rc=True),
    "rc_toggle": rc_toggle,
    "sync_modes": sync_modes,
    "multi_ctx": multi_ctx,
    "err_flush": err_flush,
    "err_corrupt": err_corrupt,
    "err_campaign_sample": lambda bench: campaign.scenario(bench, campaign.SAMPLE_SEEDS),
    "mem_slow": memory(600, 30, 50, 1, "p_cavlc", "slices_cabac"),
    "mem_fast": memory(1, 100, 100, 0, "p_cabac", "one_mb_wide"),
}


def scenario_main(doc, table):
    """Command line of a scenario file: --scenario NAME --out DIR [--edge]."""
    parser = argparse.ArgumentParser(description=doc.splitlines()[0])
    parser.add_argument("--scenario", required=True, choices=sorted(table))
    parser.add_argument("--out", required=True)
    parser.add_argument("--edge", action="store_true")
    args = parser.parse_args()
    bench = host.Bench(edge=args.edge)
    table[args.scenario](bench)
    bench.save(args.out)
    return 0
