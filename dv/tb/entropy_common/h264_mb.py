# ============================================================================
# h264_mb.py : random legal macroblocks and their expected records
# ============================================================================
"""Macroblock syntax generation shared by the CABAC and CAVLC models.

A picture is a W x H grid of MBs cut into slices. Each MB is drawn at random
but legally for its slice, with the neighbour state that a decoder keeps, and
is turned into the MB record of the interface specification (section 7.5 and
7.6). Syntax element values follow H.264 clause 7.3.5 and 7.4.5.
"""

import json
import os

HERE = os.path.dirname(os.path.abspath(__file__))
TABLES_PATH = os.path.join(HERE, "..", "..", "tests", "fixtures", "h264_entropy_tables.json")
with open(TABLES_PATH) as _f:
    TABLES = json.load(_f)

# ----------------------------------------------------------------------------
# Codes of the record format (lv_defs.vh)
# ----------------------------------------------------------------------------
SLICE_P, SLICE_B, SLICE_I = 0, 1, 2
KIND_I_NXN, KIND_I_16X16, KIND_I_PCM, KIND_P, KIND_B = 0, 1, 2, 3, 4
KIND_P_SKIP, KIND_B_SKIP, KIND_B_DIRECT = 5, 6, 7
PART_16X16, PART_16X8, PART_8X16, PART_8X8 = 0, 1, 2, 3
PRED_DIRECT, PRED_L0, PRED_L1, PRED_BI = 0, 1, 2, 3
SHAPE_8X8, SHAPE_8X4, SHAPE_4X8, SHAPE_4X4 = 0, 1, 2, 3
CAT_LUMA_DC, CAT_LUMA_AC, CAT_LUMA_4X4, CAT_LUMA_8X8 = 0, 1, 2, 3
CAT_CB_DC, CAT_CR_DC, CAT_CB_AC, CAT_CR_AC = 4, 5, 6, 7
REC_MB, REC_ERR = 3, 4
ERRF_ENTROPY, ERRF_OVERRUN = 1, 2

# Word codes written next to expected words, for the testbench's messages
W_HDR, W_REFS, W_INTRA, W_MVD, W_BLK, W_COEF, W_PCM = 0, 1, 2, 3, 4, 5, 6

# ----------------------------------------------------------------------------
# MB type tables (Tables 7-11, 7-13, 7-14, 7-17, 7-18)
# ----------------------------------------------------------------------------
P_TYPES = [(PART_16X16, PRED_L0, 0), (PART_16X8, PRED_L0, PRED_L0),
           (PART_8X16, PRED_L0, PRED_L0), (PART_8X8, 0, 0), (PART_8X8, 0, 0)]
B_TYPES = [None,
           (PART_16X16, PRED_L0, 0), (PART_16X16, PRED_L1, 0), (PART_16X16, PRED_BI, 0),
           (PART_16X8, PRED_L0, PRED_L0), (PART_8X16, PRED_L0, PRED_L0),
           (PART_16X8, PRED_L1, PRED_L1), (PART_8X16, PRED_L1, PRED_L1),
           (PART_16X8, PRED_L0, PRED_L1), (PART_8X16, PRED_L0, PRED_L1),
           (PART_16X8, PRED_L1, PRED_L0), (PART_8X16, PRED_L1, PRED_L0),
           (PART_16X8, PRED_L0, PRED_BI), (PART_8X16, PRED_L0, PRED_BI),
           (PART_16X8, PRED_L1, PRED_BI), (PART_8X16, PRED_L1, PRED_BI),
           (PART_16X8, PRED_BI, PRED_L0), (PART_8X16, PRED_BI, PRED_L0),
           (PART_16X8, PRED_BI, PRED_L1), (PART_8X16, PRED_BI, PRED_L1),
           (PART_16X8, PRED_BI, PRED_BI), (PART_8X16, PRED_BI, PRED_BI),
           (PART_8X8, 0, 0)]
P_SUB = [(SHAPE_8X8, PRED_L0), (SHAPE_8X4, PRED_L0), (SHAPE_4X8, PRED_L0), (SHAPE_4X4, PRED_L0)]
B_SUB = [(SHAPE_8X8, PRED_DIRECT), (SHAPE_8X8, PRED_L0), (SHAPE_8X8, PRED_L1),
         (SHAPE_8X8, PRED_BI), (SHAPE_8X4, PRED_L0), (SHAPE_4X8, PRED_L0),
         (SHAPE_8X4, PRED_L1), (SHAPE_4X8, PRED_L1), (SHAPE_8X4, PRED_BI),
         (SHAPE_4X8, PRED_BI), (SHAPE_4X4, PRED_L0), (SHAPE_4X4, PRED_L1),
         (SHAPE_4X4, PRED_BI)]
PARTS = {PART_16X16: [(0, 0, 16, 16)], PART_16X8: [(0, 0, 16, 8), (0, 8, 16, 8)],
         PART_8X16: [(0, 0, 8, 16), (8, 0, 8, 16)]}
SUBPARTS = {SHAPE_8X8: [(0, 0, 8, 8)], SHAPE_8X4: [(0, 0, 8, 4), (0, 4, 8, 4)],
            SHAPE_4X8: [(0, 0, 4, 8), (4, 0, 4, 8)],
            SHAPE_4X4: [(0, 0, 4, 4), (4, 0, 4, 4), (0, 4, 4, 4), (4, 4, 4, 4)]}


def uses(pred, lst):
    return pred == PRED_BI or pred == (PRED_L0 if lst == 0 else PRED_L1)


def blk_xy(b):
    b8, s = b >> 2, b & 3
    return (b8 & 1) * 8 + (s & 1) * 4, (b8 >> 1) * 8 + (s >> 1) * 4


def blk_at(x, y):
    return ((y >> 3) * 2 + (x >> 3)) * 4 + ((y & 7) >> 2) * 2 + ((x & 7) >> 2)


def cblk_at(x, y):
    return (y >> 2) * 2 + (x >> 2)


# ----------------------------------------------------------------------------
# Macroblock
# ----------------------------------------------------------------------------
class MB:
    def __init__(self, addr, stype):
        self.addr = addr
        self.stype = stype
        self.skip = False
        self.mbtype = 0          # number within the slice type's table
        self.kind = KIND_I_NXN
        self.part = PART_16X16
        self.preds = [0, 0]
        self.sub = [0, 0, 0, 0]  # sub_mb_type numbers
        self.t8x8 = 0
        self.cbp_l = 0
        self.cbp_c = 0
        self.qpd = None
        self.qp = 0
        self.i16mode = 0
        self.cmode = 0
        self.ipred = [(1, 0)] * 16
        self.modes4 = [2] * 16
        self.refs = [[0] * 4, [0] * 4]
        self.mvds = []           # (list, x, y, width, height, mvx, mvy) in syntax order
        self.ref4 = [[-1] * 16, [-1] * 16]
        self.mvd4 = [[(0, 0)] * 16, [(0, 0)] * 16]
        self.direct4 = [False] * 16
        self.blocks = {}         # (cat, idx) -> levels in scan order
        self.pcm = []
        self.cbf_ldc = 0
        self.cbf_l = [0] * 16
        self.cbf_cdc = [0, 0]
        self.cbf_cac = [[0] * 4, [0] * 4]
        self.tc_l = [0] * 16
        self.tc_c = [[0] * 4, [0] * 4]

    # type queries
    @property
    def intra(self):
        return self.kind in (KIND_I_NXN, KIND_I_16X16, KIND_I_PCM)

    @property
    def pcm_mb(self):
        return self.kind == KIND_I_PCM

    @property
    def i16(self):
        return self.kind == KIND_I_16X16

    @property
    def inxn(self):
        return self.kind == KIND_I_NXN

    def intra_code(self):
        """mb_type value within Table 7-11."""
        if self.kind == KIND_I_NXN:
            return 0
        if self.kind == KIND_I_PCM:
            return 25
        return 1 + self.i16mode + 4 * self.cbp_c + (12 if self.cbp_l else 0)

    def has_qpd(self):
        return not self.skip and not self.pcm_mb and (self.i16 or self.cbp_l or self.cbp_c)


# ----------------------------------------------------------------------------
# Picture geometry and availability
# ----------------------------------------------------------------------------
class Picture:
    def __init__(self, width, height, cip=0):
        self.w = width
        self.h = height
        self.cip = cip
        self.mbs = {}
        self.slice_first = 0

    def start_slice(self, first):
        self.slice_first = first

    def mb_nb(self, cur, dx, dy):
        x, y = cur.addr % self.w + dx, cur.addr // self.w + dy
        if x < 0 or x >= self.w or y < 0:
            return None
        a = y * self.w + x
        if a < self.slice_first or a >= cur.addr:
            return None
        return self.mbs.get(a)

    def luma_nb(self, cur, x, y):
        if 0 <= x < 16 and 0 <= y < 16:
            return cur, blk_at(x, y)
        if x > 15:
            return None, 0
        n = self.mb_nb(cur, -1 if x < 0 else 0, -1 if y < 0 else 0)
        return n, blk_at(x & 15, y & 15)

    def chroma_nb(self, cur, x, y):
        if 0 <= x < 8 and 0 <= y < 8:
            return cur, cblk_at(x, y)
        n = self.mb_nb(cur, -1 if x < 0 else 0, -1 if y < 0 else 0)
        return n, cblk_at(x & 7, y & 7)

    def intra_avail(self, n):
        return n is not None and (not self.cip or n.intra)


# ----------------------------------------------------------------------------
# Random generation
# ----------------------------------------------------------------------------
class Gen:
    """Draws MBs. profile: 'normal', 'dense' (QP 18 like intra content),
    'gentle' (small vectors and levels, for the ffmpeg cross-check), 'skips'
    (mostly skipped MBs), 'direct_subs' (B_8x8 of whole 8x8 sub-MBs with a
    direct one) or 'pcm' (many I_PCM MBs in I slices, small vectors, levels
    and QPs from 10 to 30, which keep the inverse transform within its range)."""

    def __init__(self, rng, entropy, profile="normal"):
        self.rng = rng
        self.cabac = entropy == "cabac"
        self.profile = profile

    def level(self, pos_weight=1.0):
        r = self.rng.random()
        if self.profile == "pcm":
            mag = 1 if r < 0.8 else self.rng.randint(2, 3)
        elif self.profile == "gentle":
            mag = 1 if r < 0.6 else self.rng.randint(2, 6) if r < 0.95 else self.rng.randint(7, 300)
        elif self.profile == "dense":
            top = max(2, int(40 * pos_weight))
            mag = 1 if r < 0.35 else self.rng.randint(1, top)
        else:
            if r < 0.55:
                mag = 1
            elif r < 0.8:
                mag = self.rng.randint(2, 3)
            elif r < 0.93:
                mag = self.rng.randint(4, 20)
            elif r < 0.985:
                mag = self.rng.randint(21, 3000)
            else:
                mag = self.rng.randint(3001, 32767)
        return mag if self.rng.random() < 0.5 else -mag

    def block(self, n, force=False, fill=None):
        """Levels of one block of n coefficients, in scan order."""
        rng = self.rng
        if fill is None:
            fill = 0.9 if self.profile == "dense" else 0.6
        if not force and rng.random() > fill:
            return [0] * n
        if self.profile == "dense":
            k = rng.randint(max(1, n // 2), n)
        else:
            r = rng.random()
            k = 1 if r < 0.3 else rng.randint(1, min(n, 4)) if r < 0.8 else rng.randint(1, n)
        pos = sorted(rng.sample(range(n), k))
        out = [0] * n
        for p in pos:
            out[p] = self.level(1.0 - p / n)
        return out

    def mvd(self):
        r = self.rng.random()
        if self.profile in ("gentle", "pcm"):
            return self.rng.randint(-40, 40) if r < 0.9 else 0
        if r < 0.3:
            return 0
        if r < 0.7:
            return self.rng.randint(-8, 8)
        if r < 0.93:
            return self.rng.randint(-300, 300)
        if r < 0.98:
            return self.rng.randint(-8192, 8191)
        return self.rng.choice([-32768, 32767, -20001, 16383])


def choose_mb(g, pic, cur, sp, prev_qp):
    """Fill MB cur legally for slice parameters sp (dict)."""
    rng = g.rng
    st = sp["type"]
    dense = g.profile == "dense"

    # mb type
    if st == SLICE_I:
        r = rng.random()
        pcm = 0.3 if g.profile == "pcm" else 0.03
        kind = KIND_I_PCM if r < pcm else KIND_I_16X16 if r < (0.25 if dense else 0.45) else KIND_I_NXN
    else:
        r = rng.random()
        if r < (0.9 if g.profile == "skips" else 0.22):
            kind = KIND_P_SKIP if st == SLICE_P else KIND_B_SKIP
        elif r < 0.3:
            kind = rng.choice([KIND_I_NXN, KIND_I_16X16, KIND_I_16X16, KIND_I_PCM, KIND_I_NXN])
        elif st == SLICE_B and r < 0.38:
            kind = KIND_B_DIRECT
        else:
            kind = KIND_P if st == SLICE_P else KIND_B
    cur.kind = kind
    cur.skip = kind in (KIND_P_SKIP, KIND_B_SKIP)

    if kind == KIND_I_PCM:
        cur.pcm = [rng.randint(1, 255) for _ in range(384)]
        cur.qp = prev_qp
        cur.cbf_ldc = 1
        cur.cbf_l = [1] * 16
        cur.cbf_cdc = [1, 1]
        cur.cbf_cac = [[1] * 4, [1] * 4]
        cur.tc_l = [16] * 16
        cur.tc_c = [[16] * 4, [16] * 4]
        cur.mbtype = cur.intra_code() + (5 if st == SLICE_P else 23 if st == SLICE_B else 0)
        return
    if cur.skip:
        cur.qp = prev_qp
        if kind == KIND_P_SKIP:
            cur.mbtype = -1
        return

    if cur.intra:
        if kind == KIND_I_NXN:
            cur.t8x8 = 1 if sp["t8x8"] and rng.random() < 0.5 else 0
            choose_intra_nxn(g, pic, cur)
        else:
            cur.i16mode = rng.choice(intra_modes_16(pic, cur))
        cur.cmode = rng.choice(chroma_modes(pic, cur))
    elif kind == KIND_B_DIRECT:
        for b in range(16):
            cur.direct4[b] = True
    else:
        if kind == KIND_P:
            cur.mbtype = rng.choice([0, 1, 2, 3, 3] + ([] if g.cabac else [4]))
            cur.part, cur.preds[0], cur.preds[1] = P_TYPES[cur.mbtype]
        else:
            cur.mbtype = 22 if rng.random() < (0.8 if g.profile == "direct_subs" else 0.25) \
                else rng.randint(1, 21)
            cur.part, cur.preds[0], cur.preds[1] = B_TYPES[cur.mbtype]
        nref = [sp["nref0"], sp["nref1"]]
        if cur.part == PART_8X8:
            table = P_SUB if kind == KIND_P else B_SUB
            for s in range(4):
                cur.sub[s] = rng.randrange(len(table))
            # whole 8x8 sub-MBs, at least one of them direct
            if g.profile == "direct_subs" and kind == KIND_B:
                cur.sub = [rng.randrange(4) for _ in range(4)]
                if 0 not in cur.sub:
                    cur.sub[rng.randrange(4)] = 0
            for s in range(4):
                shape, pred = table[cur.sub[s]]
                if pred == PRED_DIRECT:
                    sx, sy = (s & 1) * 8, (s >> 1) * 8
                    for b in range(16):
                        x, y = blk_xy(b)
                        if sx <= x < sx + 8 and sy <= y < sy + 8:
                            cur.direct4[b] = True
            for lst in range(2):
                for s in range(4):
                    shape, pred = table[cur.sub[s]]
                    if uses(pred, lst) and not (kind == KIND_P and cur.mbtype == 4):
                        cur.refs[lst][s] = rng.randint(0, nref[lst])
            for lst in range(2):
                for s in range(4):
                    shape, pred = table[cur.sub[s]]
                    if not uses(pred, lst):
                        continue
                    sx, sy = (s & 1) * 8, (s >> 1) * 8
                    for (x, y, w, h) in SUBPARTS[shape]:
                        cur.mvds.append((lst, sx + x, sy + y, w, h, g.mvd(), g.mvd()))
            for lst in range(2):
                for s in range(4):
                    shape, pred = table[cur.sub[s]]
                    if uses(pred, lst):
                        fill_area(cur.ref4[lst], (s & 1) * 8, (s >> 1) * 8, 8, 8, cur.refs[lst][s])
        else:
            for lst in range(2):
                for p, (x, y, w, h) in enumerate(PARTS[cur.part]):
                    if uses(cur.preds[p], lst):
                        cur.refs[lst][p] = rng.randint(0, nref[lst])
                        fill_area(cur.ref4[lst], x, y, w, h, cur.refs[lst][p])
            for lst in range(2):
                for p, (x, y, w, h) in enumerate(PARTS[cur.part]):
                    if uses(cur.preds[p], lst):
                        cur.mvds.append((lst, x, y, w, h, g.mvd(), g.mvd()))
        for (lst, x, y, w, h, mx, my) in cur.mvds:
            fill_area(cur.mvd4[lst], x, y, w, h, (mx, my))

    if cur.intra:
        cur.mbtype = cur.intra_code() + (5 if st == SLICE_P else 23 if st == SLICE_B else 0)
    elif kind == KIND_B_DIRECT:
        cur.mbtype = 0

    # coded block pattern and transform size
    if cur.i16:
        cur.cbp_l = 15 if rng.random() < (0.7 if dense else 0.5) else 0
        cur.cbp_c = rng.choice([0, 1, 2, 2]) if not dense else 2
        cur.mbtype = cur.intra_code() + (5 if st == SLICE_P else 23 if st == SLICE_B else 0)
    else:
        if dense:
            cur.cbp_l = 15 if rng.random() < 0.8 else rng.randint(0, 15)
            cur.cbp_c = 2
        else:
            cur.cbp_l = rng.randint(0, 15) if rng.random() < 0.8 else 0
            cur.cbp_c = rng.choice([0, 0, 1, 2])
        if t8x8_present(cur, sp):
            cur.t8x8 = 1 if rng.random() < 0.5 else 0

    # QP
    if cur.has_qpd():
        r = rng.random()
        if g.profile == "pcm":
            cur.qpd = 0 if r < 0.5 else max(10 - prev_qp, min(30 - prev_qp, rng.randint(-3, 3)))
        else:
            cur.qpd = 0 if r < 0.5 else rng.randint(-3, 3) if r < 0.85 else rng.randint(-26, 25)
        cur.qp = (prev_qp + cur.qpd + 52) % 52
    else:
        cur.qp = prev_qp

    # residual
    if cur.i16:
        cur.blocks[(CAT_LUMA_DC, 0)] = g.block(16)
        if cur.cbp_l:
            for b in range(16):
                cur.blocks[(CAT_LUMA_AC, b)] = g.block(15)
    elif cur.t8x8:
        for b8 in range(4):
            if cur.cbp_l >> b8 & 1:
                cur.blocks[(CAT_LUMA_8X8, b8)] = g.block(64, force=True)
    else:
        for b in range(16):
            if cur.cbp_l >> (b >> 2) & 1:
                cur.blocks[(CAT_LUMA_4X4, b)] = g.block(16)
    if cur.cbp_c:
        for c in range(2):
            cur.blocks[(CAT_CB_DC + c, 0)] = g.block(4)
    if cur.cbp_c == 2:
        for c in range(2):
            for b in range(4):
                cur.blocks[(CAT_CB_AC + c, b)] = g.block(15)

    # flags that neighbours read
    dc = cur.blocks.get((CAT_LUMA_DC, 0))
    cur.cbf_ldc = int(bool(dc and any(dc)))
    for (cat, idx), lv in cur.blocks.items():
        nz = sum(1 for v in lv if v)
        if cat in (CAT_LUMA_AC, CAT_LUMA_4X4):
            cur.cbf_l[idx] = int(nz > 0)
            cur.tc_l[idx] = nz
        elif cat == CAT_LUMA_8X8:
            for k in range(4):
                cur.cbf_l[idx * 4 + k] = 1
                cur.tc_l[idx * 4 + k] = sum(1 for v in lv[k::4] if v)
        elif cat in (CAT_CB_DC, CAT_CR_DC):
            cur.cbf_cdc[cat - CAT_CB_DC] = int(nz > 0)
        elif cat in (CAT_CB_AC, CAT_CR_AC):
            cur.cbf_cac[cat - CAT_CB_AC][idx] = int(nz > 0)
            cur.tc_c[cat - CAT_CB_AC][idx] = nz


def no_sub8(cur, d8x8):
    """noSubMbPartSizeLessThan8x8Flag of 7.3.5."""
    if cur.kind == KIND_B_DIRECT:
        return bool(d8x8)
    if cur.kind not in (KIND_P, KIND_B) or cur.part != PART_8X8:
        return True
    table = P_SUB if cur.kind == KIND_P else B_SUB
    for s in range(4):
        shape, pred = table[cur.sub[s]]
        if pred == PRED_DIRECT:
            if not d8x8:
                return False
        elif shape != SHAPE_8X8:
            return False
    return True


def t8x8_present(cur, sp):
    """transform_size_8x8_flag is coded after coded_block_pattern."""
    return (not cur.intra and not cur.skip and cur.cbp_l > 0 and bool(sp["t8x8"])
            and no_sub8(cur, sp["d8x8"]))


def fill_area(arr, x0, y0, w, h, val):
    for b in range(16):
        x, y = blk_xy(b)
        if x0 <= x < x0 + w and y0 <= y < y0 + h:
            arr[b] = val


# ----------------------------------------------------------------------------
# Intra modes (8.3.1.1, 8.3.2.1), drawn among the modes whose samples exist
# ----------------------------------------------------------------------------
def pred_mode(pic, cur, x, y, is8):
    modes = []
    for dx, dy, n in ((-1, 0, 1), (0, -1, 2)):
        nb, nblk = pic.luma_nb(cur, x + dx, y + dy)
        if not pic.intra_avail(nb):
            return 2
        if not nb.inxn:
            modes.append(2)
        elif is8 and not nb.t8x8:
            modes.append(nb.modes4[(nblk >> 2) * 4 + n])
        else:
            modes.append(nb.modes4[nblk])
    return min(modes)


def choose_intra_nxn(g, pic, cur):
    count = 4 if cur.t8x8 else 16
    for i in range(count):
        b = i * 4 if cur.t8x8 else i
        x, y = blk_xy(b)
        a = pic.intra_avail(pic.luma_nb(cur, x - 1, y)[0])
        t = pic.intra_avail(pic.luma_nb(cur, x, y - 1)[0])
        d = pic.intra_avail(pic.luma_nb(cur, x - 1, y - 1)[0])
        legal = [2] + ([0, 3, 7] if t else []) + ([1, 8] if a else []) + \
            ([4, 5, 6] if a and t and d else [])
        mode = g.rng.choice(legal)
        pred = pred_mode(pic, cur, x, y, cur.t8x8)
        entry = (1, 0) if mode == pred else (0, mode if mode < pred else mode - 1)
        if cur.t8x8:
            cur.ipred[i] = entry
            for k in range(4):
                cur.modes4[b + k] = mode
        else:
            cur.ipred[i] = entry
            cur.modes4[b] = mode


def mb_avail3(pic, cur):
    a = pic.intra_avail(pic.mb_nb(cur, -1, 0))
    b = pic.intra_avail(pic.mb_nb(cur, 0, -1))
    d = pic.intra_avail(pic.mb_nb(cur, -1, -1))
    return a, b, d


def intra_modes_16(pic, cur):
    a, b, d = mb_avail3(pic, cur)
    return [2] + ([0] if b else []) + ([1] if a else []) + ([3] if a and b and d else [])


def chroma_modes(pic, cur):
    a, b, d = mb_avail3(pic, cur)
    return [0] + ([1] if a else []) + ([2] if b else []) + ([3] if a and b and d else [])


# ----------------------------------------------------------------------------
# Expected record (interface specification 7.5, 7.6)
# ----------------------------------------------------------------------------
def s16(v):
    return v & 0xFFFF


def mb_record(cur):
    """List of (word, code) of the MB record, length field zero."""
    w0 = REC_MB << 60
    w0 |= cur.addr << 34
    w0 |= cur.kind << 30
    if cur.kind in (KIND_P, KIND_B):
        w0 |= cur.part << 28
        if cur.part != PART_8X8:
            w0 |= cur.preds[0] << 26
            w0 |= cur.preds[1] << 24
    w0 |= cur.t8x8 << 23
    w0 |= cur.cbp_c << 21
    w0 |= cur.cbp_l << 17
    w0 |= cur.qp << 11
    if cur.i16:
        w0 |= cur.i16mode << 9
    if cur.intra and not cur.pcm_mb:
        w0 |= cur.cmode << 7
    w0 |= len(cur.mvds) << 1

    w1 = 0
    if cur.kind in (KIND_P, KIND_B):
        for lst in range(2):
            for k in range(4):
                w1 |= cur.refs[lst][k] << (5 * k + 20 * lst)
        if cur.part == PART_8X8:
            table = P_SUB if cur.kind == KIND_P else B_SUB
            for k in range(4):
                shape, pred = table[cur.sub[k]]
                w1 |= ((shape << 2) | pred) << (48 + 4 * k)
    w2 = 0
    if cur.inxn:
        for i in range(4 if cur.t8x8 else 16):
            prev, rem = cur.ipred[i]
            w2 |= ((prev << 3) | rem) << (4 * i)
    out = [(w0, W_HDR), (w1, W_REFS), (w2, W_INTRA)]

    if cur.pcm_mb:
        for i in range(48):
            w = 0
            for j in range(8):
                w |= cur.pcm[8 * i + j] << (8 * j)
            out.append((w, W_PCM))
        return out

    halves = [(s16(my) << 16) | s16(mx) for (_, _, _, _, _, mx, my) in cur.mvds]
    for i in range(0, len(halves), 2):
        w = halves[i] | ((halves[i + 1] << 32) if i + 1 < len(halves) else 0)
        out.append((w, W_MVD))

    order = [(CAT_LUMA_DC, 0)] + [(c, i) for c in (CAT_LUMA_AC, CAT_LUMA_4X4) for i in range(16)] + \
        [(CAT_LUMA_8X8, i) for i in range(4)] + [(CAT_CB_DC, 0), (CAT_CR_DC, 0)] + \
        [(c, i) for c in (CAT_CB_AC, CAT_CR_AC) for i in range(4)]
    for key in order:
        lv = cur.blocks.get(key)
        if not lv or not any(lv):
            continue
        cat, idx = key
        first = 1 if cat in (CAT_LUMA_AC, CAT_CB_AC, CAT_CR_AC) else 0
        ent = [((v & 0xFFFF) << 6) | (p + first) for p, v in enumerate(lv) if v]
        out.append(((cat << 60) | (idx << 56) | (len(ent) << 49), W_BLK))
        for i in range(0, len(ent), 2):
            w = ent[i] | ((ent[i + 1] << 32) if i + 1 < len(ent) else 0)
            out.append((w, W_COEF))
    return out


# ----------------------------------------------------------------------------
# Slice generation
# ----------------------------------------------------------------------------
def gen_slice_mbs(g, pic, sp, count):
    """Draw count MBs from sp['first']; returns the MB list."""
    pic.start_slice(sp["first"])
    mbs = []
    qp = sp["qp"]
    for i in range(count):
        cur = MB(sp["first"] + i, sp["type"])
        choose_mb(g, pic, cur, sp, qp)
        qp = cur.qp
        pic.mbs[cur.addr] = cur
        mbs.append(cur)
    return mbs


def write_stimulus(path, slices):
    """slices: list of dicts with the slice parameters, data bytes, expected
    words and result. The testbench reads this format with $fscanf."""
    with open(path, "w") as f:
        f.write("%d\n" % len(slices))
        for s in slices:
            f.write("SLICE %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
                s["type"], s["first"], s["qp"], s["idc"], s["nref0"], s["nref1"],
                s["dspatial"], s["w"], s["h"], s["t8x8"], s["d8x8"], s["cip"],
                s["start_bit"], len(s["data"]), len(s["words"]), s["trunc"],
                s["min_mbs"], s["nmbs"], s["bins"], s["measure"], s["id"]))
            d = s["data"]
            for i in range(0, len(d), 32):
                f.write(" ".join("%02x" % b for b in d[i:i + 32]) + "\n")
            for (w, code, mbi) in s["words"]:
                f.write("%016x %d %d\n" % (w, code, mbi))
