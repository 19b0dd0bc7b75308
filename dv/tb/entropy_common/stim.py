# ============================================================================
# stim.py : slice cases for the slice-data parser testbenches
# ============================================================================
"""Builds slice cases (parameters, RBSP bytes, expected record words) from an
entropy model and writes them in the format that tb_sd_check.svh reads."""

import h264_mb as m

FIELD_DEFAULTS = {"idc": 0, "nref0": 0, "nref1": 0, "dspatial": 0, "t8x8": 1, "d8x8": 1, "cip": 0}


def expected_words(mbs):
    words = []
    for i, mb in enumerate(mbs):
        for w, code in m.mb_record(mb):
            words.append((w, code, i))
    return words


def picture(rng, encode, entropy, width, height, types, profile="normal", slices=2,
            qp=None, mutate=None, **fixed):
    """Draw one picture of the given slice types (one per slice, cycled) and
    encode its slices. encode(pic, sp, mbs) returns a dict with data,
    start_bit, ends, bins and checkpoints."""
    gen = m.Gen(rng, entropy, profile)
    pic = m.Picture(width, height, fixed.get("cip", 0))
    total = width * height
    slices = max(1, min(slices, total))
    cuts = sorted(rng.sample(range(1, total), slices - 1))
    bounds = [0] + cuts + [total]
    out = []
    for s in range(slices):
        sp = dict(FIELD_DEFAULTS)
        sp.update({"type": types[s % len(types)], "first": bounds[s],
                   "qp": qp if qp is not None else rng.randint(0, 51),
                   "idc": rng.randint(0, 2), "nref0": rng.choice([0, 0, 1, 2, 3, 15]),
                   "nref1": rng.choice([0, 0, 1, 3, 15]), "dspatial": rng.randint(0, 1),
                   "t8x8": rng.randint(0, 1), "d8x8": rng.randint(0, 1),
                   "cip": fixed.get("cip", 0)})
        sp.update(fixed)
        sp["w"], sp["h"] = width, height
        mbs = m.gen_slice_mbs(gen, pic, sp, bounds[s + 1] - bounds[s])
        bad = mutate(rng, mbs, sp) if mutate else None
        if mutate and bad is None:
            return None
        enc = encode(pic, sp, mbs)
        case = dict(sp)
        case.update({"data": enc["data"], "start_bit": enc["start_bit"], "ends": enc["ends"],
                     "checkpoints": enc.get("checkpoints", []), "bins": enc.get("bins", 0),
                     "words": expected_words(mbs), "trunc": 0, "min_mbs": len(mbs),
                     "nmbs": len(mbs), "measure": 0, "mbs": mbs})
        if bad is not None:
            # the slice must end in ERRF_ENTROPY at the MB holding the bad value
            case.update({"trunc": 2, "min_mbs": bad, "nmbs": bad,
                         "words": [w for w in case["words"] if w[2] < bad]})
        out.append(case)
    return out


def error_case(rng, encode, entropy, width, height, types, mutate, tries=50, **fixed):
    """One slice with a value out of its range; mutate picks the MB."""
    for _ in range(tries):
        got = picture(rng, encode, entropy, width, height, types, slices=1, mutate=mutate, **fixed)
        if got:
            return got
    raise RuntimeError("no MB fits the error case")


def past_end(rng, encode, entropy, width, height, types, **fixed):
    """One slice that goes on past the last MB of the picture. It is encoded
    for a picture one row taller and parsed with the true height, so the
    parser must write every MB of the picture and then one ERR record
    (code 3) naming the MB after the last."""
    out = []
    for case in picture(rng, encode, entropy, width, height + 1, types, slices=2, **fixed):
        inside = width * height - case["first"]
        if inside <= 0 or len(case["mbs"]) <= inside:
            continue
        case.update({"h": height, "trunc": 3, "min_mbs": inside, "nmbs": inside,
                     "words": [w for w in case["words"] if w[2] < inside]})
        out.append(case)
    return out


def stop_bit(data):
    for i in range(len(data) * 8 - 1, -1, -1):
        if (data[i >> 3] >> (7 - (i & 7))) & 1:
            return i
    return -1


def truncate(rng, case, exact):
    """Cut the slice inside one MB. exact: the parser reads no bit ahead of
    the element it parses (CAVLC), so the MBs written are known exactly;
    otherwise (CABAC) the MBs whose data ends well before the cut must be
    written and later ones may be. Returns False when no cut fits."""
    ends = case["ends"]
    n = len(ends)
    if n < 2:
        return False
    for _ in range(200):
        k = rng.randrange(0, n - 1)
        lo = ends[k - 1] if k else case["start_bit"]
        hi = ends[k]
        if hi - lo < 2:
            continue
        b = rng.randrange(lo + 1, hi)
        cut = (b + 7) // 8
        data = case["data"]
        while cut > (case["start_bit"] + 8) // 8 and data[cut - 1] == 0:
            cut -= 1
        if cut >= len(data) or cut * 8 <= case["start_bit"] + 8:
            continue
        short = data[:cut]
        s = stop_bit(short)
        nal_bits = cut * 8
        if exact:
            if any(s <= c <= nal_bits for c in case["checkpoints"]):
                continue
            written = sum(1 for e in ends if e < s)
            lo_mbs = hi_mbs = written
        else:
            lo_mbs = sum(1 for e in ends if e + 24 <= nal_bits)
            hi_mbs = n - 1
        if lo_mbs >= n:
            continue
        case["data"] = short
        case["trunc"] = 1
        case["min_mbs"] = lo_mbs
        case["nmbs"] = hi_mbs
        keep = [w for w in case["words"] if w[2] < hi_mbs]
        case["words"] = keep
        return True
    return False


def write(path, cases):
    rows = []
    for i, c in enumerate(cases):
        c = dict(c)
        c["id"] = i
        rows.append(c)
    m.write_stimulus(path, rows)


def summary(cases):
    kinds = {}
    for c in cases:
        for mb in c["mbs"]:
            kinds[mb.kind] = kinds.get(mb.kind, 0) + 1
    names = ["I_NxN", "I_16x16", "I_PCM", "P", "B", "P_Skip", "B_Skip", "B_Direct"]
    return ", ".join("%s %d" % (names[k], v) for k, v in sorted(kinds.items()))


# ----------------------------------------------------------------------------
# Values out of range (interface specification 7.8)
# ----------------------------------------------------------------------------
def _pick(rng, mbs, test):
    hits = [i for i, mb in enumerate(mbs) if i >= 1 and test(mb)]
    return rng.choice(hits) if hits else None


def bad_qp_delta(rng, mbs, sp):
    j = _pick(rng, mbs, lambda mb: mb.has_qpd())
    if j is not None:
        mbs[j].qpd = rng.choice([26, -27, 31])
    return j


def bad_ref_idx(rng, mbs, sp):
    if not 1 <= sp["nref0"] <= 30:
        return None
    j = _pick(rng, mbs, lambda mb: mb.kind == m.KIND_P and mb.mbtype <= 3)
    if j is None:
        return None
    mb = mbs[j]
    mb.refs[0][0] = sp["nref0"] + 1
    x, y, w, h = (0, 0, 8, 8) if mb.part == m.PART_8X8 else m.PARTS[mb.part][0]
    m.fill_area(mb.ref4[0], x, y, w, h, mb.refs[0][0])
    return j


def bad_mvd(rng, mbs, sp):
    j = _pick(rng, mbs, lambda mb: len(mb.mvds) > 0)
    if j is None:
        return None
    mb = mbs[j]
    lst, x, y, w, h, mx, my = mb.mvds[0]
    mx = rng.choice([32768, -32769, 40000])
    mb.mvds[0] = (lst, x, y, w, h, mx, my)
    m.fill_area(mb.mvd4[lst], x, y, w, h, (mx, my))
    return j


def bad_level(rng, mbs, sp):
    j = _pick(rng, mbs, lambda mb: any(any(v) for v in mb.blocks.values()))
    if j is None:
        return None
    keys = [k for k, v in sorted(mbs[j].blocks.items()) if any(v)]
    lv = mbs[j].blocks[rng.choice(keys)]
    i = rng.choice([i for i, v in enumerate(lv) if v])
    lv[i] = rng.choice([32768, -32769, 50000])
    return j


def describe(mb):
    """One line of an MB's syntax, for reading failures."""
    names = ["I_NxN", "I_16x16", "I_PCM", "P", "B", "P_Skip", "B_Skip", "B_Direct"]
    text = "MB %d %s mb_type %d" % (mb.addr, names[mb.kind], mb.mbtype)
    if mb.kind in (m.KIND_P, m.KIND_B):
        text += " part %d preds %s sub %s refs %s mvds %d" % (
            mb.part, mb.preds, mb.sub, mb.refs, len(mb.mvds))
    text += " t8x8 %d cbp %d/%d qpd %s qp %d" % (mb.t8x8, mb.cbp_l, mb.cbp_c, mb.qpd, mb.qp)
    if mb.i16:
        text += " i16mode %d" % mb.i16mode
    blocks = ["%d.%d:%d" % (c, i, sum(1 for v in lv if v)) for (c, i), lv in sorted(mb.blocks.items())
              if any(lv)]
    if blocks:
        text += " blocks " + " ".join(blocks)
    if getattr(mb, "inject", None):
        text += " INJECT " + mb.inject
    return text


def dump(path, cases):
    with open(path, "w") as f:
        for i, c in enumerate(cases):
            f.write("slice %d type %d first %d qp %d nref %d/%d t8x8 %d d8x8 %d start_bit %d "
                    "bytes %d trunc %d\n" % (i, c["type"], c["first"], c["qp"], c["nref0"],
                                             c["nref1"], c["t8x8"], c["d8x8"], c["start_bit"],
                                             len(c["data"]), c["trunc"]))
            for mb in c["mbs"]:
                f.write("  " + describe(mb) + "\n")


# ----------------------------------------------------------------------------
# Directed single-MB slices at the edges of the record ranges
# ----------------------------------------------------------------------------
def edge_mb(encode, levels=(1,), mvd=(0, 0), width=1):
    pic = m.Picture(width, 1)
    sp = dict(FIELD_DEFAULTS)
    sp.update({"type": m.SLICE_P, "first": 0, "qp": 26, "w": width, "h": 1, "t8x8": 0, "d8x8": 1})
    mb = m.MB(0, m.SLICE_P)
    mb.kind = m.KIND_P
    mb.mbtype = 0
    mb.part, mb.preds[0], mb.preds[1] = m.P_TYPES[0]
    mb.mvds.append((0, 0, 0, 16, 16, mvd[0], mvd[1]))
    m.fill_area(mb.mvd4[0], 0, 0, 16, 16, mvd)
    m.fill_area(mb.ref4[0], 0, 0, 16, 16, 0)
    mb.cbp_l = 1
    mb.qpd = 0
    mb.qp = 26
    mb.blocks[(m.CAT_LUMA_4X4, 0)] = list(levels) + [0] * (16 - len(levels))
    for k in range(1, 4):
        mb.blocks[(m.CAT_LUMA_4X4, k)] = [0] * 16
    mb.tc_l[0] = sum(1 for v in levels if v)
    mb.cbf_l[0] = int(mb.tc_l[0] > 0)
    pic.mbs[0] = mb
    enc = encode(pic, sp, [mb])
    case = dict(sp)
    case.update({"data": enc["data"], "start_bit": enc["start_bit"], "ends": enc["ends"],
                 "checkpoints": enc.get("checkpoints", []), "bins": enc.get("bins", 0),
                 "words": expected_words([mb]), "trunc": 0, "min_mbs": 1, "nmbs": 1,
                 "measure": 0, "mbs": [mb]})
    return case


def edge_cases(encode):
    out = []
    for v in (16000, 32767, -32767, -32768):
        out.append(edge_mb(encode, levels=(v,)))
        out.append(edge_mb(encode, levels=(5, 0, v)))
    for mv in ((-32768, 0), (0, -32768), (32767, -32767)):
        out.append(edge_mb(encode, mvd=mv))
    return out


def with_resets(rng, cases, count):
    """Insert copies of random slices that the testbench interrupts with a
    reset (mode 2); the slice after each one must decode normally."""
    out = list(cases)
    normal = [c for c in cases if c["trunc"] == 0 and c["measure"] == 0 and len(c["data"]) > 200]
    for _ in range(count):
        c = dict(rng.choice(normal))
        c["measure"] = 2
        at = rng.randrange(1, len(out))
        out.insert(at, c)
    return out


def coverage(cases):
    """Syntax kinds present in the cases, and the expected kinds missing."""
    seen = set()
    for c in cases:
        seen.add(("slice type", c["type"]))
        seen.add(("cabac_init_idc", c["idc"]))
        for mb in c["mbs"]:
            st = mb.stype
            seen.add(("kind in slice", mb.kind, st))
            if mb.kind == m.KIND_B:
                seen.add(("B mb_type", mb.mbtype))
            if mb.kind == m.KIND_P:
                seen.add(("P mb_type", mb.mbtype))
            if mb.kind in (m.KIND_P, m.KIND_B) and mb.part == m.PART_8X8:
                for s in mb.sub:
                    seen.add(("P sub" if mb.kind == m.KIND_P else "B sub", s))
                if (mb.kind == m.KIND_B and 0 in mb.sub and max(mb.sub) < 4 and mb.cbp_l
                        and c["t8x8"]):
                    seen.add(("whole direct subs, d8x8", c["d8x8"]))
            if mb.i16:
                seen.add(("I16 mode/cbp", mb.i16mode, mb.cbp_c, mb.cbp_l))
            if mb.intra and not mb.pcm_mb:
                seen.add(("chroma mode", mb.cmode))
            if mb.inxn:
                seen.add(("I_NxN t8x8", mb.t8x8))
                for prev, rem in mb.ipred[:4 if mb.t8x8 else 16]:
                    seen.add(("rem", rem) if not prev else ("prev", 1))
            if mb.t8x8 and not mb.intra:
                seen.add(("inter t8x8", mb.kind))
            if mb.qpd is not None:
                seen.add(("qpd", "min" if mb.qpd == -26 else "max" if mb.qpd == 25 else "mid"))
            for (lst, x, y, w, h, mx, my) in mb.mvds:
                seen.add(("mvd list", lst))
                seen.add(("mvd >= 9", abs(mx) >= 9 or abs(my) >= 9))
            for (cat, idx), lv in mb.blocks.items():
                nz = [v for v in lv if v]
                if nz:
                    seen.add(("block cat", cat))
                    seen.add(("level >= 15", cat, max(abs(v) for v in nz) >= 15))
                    if len(nz) == len(lv):
                        seen.add(("full block", cat))
    want = [("slice type", t) for t in range(3)] + [("cabac_init_idc", i) for i in range(3)]
    want += [("B mb_type", t) for t in range(1, 23)] + [("P mb_type", t) for t in range(4)]
    want += [("P sub", s) for s in range(4)] + [("B sub", s) for s in range(13)]
    want += [("I16 mode/cbp", a, b, c) for a in range(4) for b in range(3) for c in (0, 15)]
    want += [("chroma mode", k) for k in range(4)] + [("rem", r) for r in range(8)] + [("prev", 1)]
    want += [("kind in slice", k, st) for st in (0, 1) for k in range(3)]
    want += [("kind in slice", k, 2) for k in range(3)]
    want += [("block cat", c) for c in range(8)] + [("level >= 15", c, True) for c in range(8)]
    want += [("mvd >= 9", True), ("mvd list", 1), ("inter t8x8", m.KIND_P), ("inter t8x8", m.KIND_B),
             ("inter t8x8", m.KIND_B_DIRECT), ("I_NxN t8x8", 1)]
    want += [("whole direct subs, d8x8", d) for d in (0, 1)]
    missing = [w for w in want if w not in seen]
    return len(seen), missing


# Values far out of range, which a counter or field of the parser's own width
# would wrap back into range (5-bit reference, 16-bit level and difference)
def far_qp_delta(rng, mbs, sp):
    j = _pick(rng, mbs, lambda mb: mb.has_qpd())
    if j is not None:
        mbs[j].qpd = rng.choice([200, -300])
    return j


def far_ref_idx(rng, mbs, sp):
    j = bad_ref_idx(rng, mbs, sp)
    if j is not None:
        mb = mbs[j]
        mb.refs[0][0] = sp["nref0"] + 33
        x, y, w, h = (0, 0, 8, 8) if mb.part == m.PART_8X8 else m.PARTS[mb.part][0]
        m.fill_area(mb.ref4[0], x, y, w, h, mb.refs[0][0])
    return j


def far_mvd(rng, mbs, sp):
    j = bad_mvd(rng, mbs, sp)
    if j is not None:
        mb = mbs[j]
        lst, x, y, w, h, mx, my = mb.mvds[0]
        mx = rng.choice([65536 + 5, -65536 - 7, 1 << 20])
        mb.mvds[0] = (lst, x, y, w, h, mx, my)
        m.fill_area(mb.mvd4[lst], x, y, w, h, (mx, my))
    return j


def far_level(rng, mbs, sp):
    j = bad_level(rng, mbs, sp)
    if j is not None:
        for lv in mbs[j].blocks.values():
            for i, v in enumerate(lv):
                if abs(v) > 32767:
                    lv[i] = rng.choice([65537, -65537, (1 << 20) + 3])
    return j
