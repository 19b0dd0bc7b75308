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
