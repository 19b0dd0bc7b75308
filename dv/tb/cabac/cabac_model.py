# ============================================================================
# cabac_model.py : CABAC slice-data encoder model
# ============================================================================
"""Arithmetic encoder of H.264 clause 9.3: context initialization, the
encoding engine (9.3.4), binarizations (9.3.2) and context index selection
(9.3.3.1) of every syntax element of 4:2:0 frame slice data."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "entropy_common"))

from h264_mb import (TABLES, SLICE_I, SLICE_P, SLICE_B, KIND_P, KIND_B, KIND_B_DIRECT,  # noqa: E402
                     KIND_I_PCM, PART_8X8, P_SUB, B_SUB, PARTS, CAT_LUMA_DC,
                     CAT_LUMA_AC, CAT_LUMA_4X4, CAT_LUMA_8X8, CAT_CB_DC, CAT_CB_AC,
                     blk_xy, uses, t8x8_present)

# ----------------------------------------------------------------------------
# Engine tables (Tables 9-44 and 9-45)
# ----------------------------------------------------------------------------
RANGE_LPS = [
    [128, 176, 208, 240], [128, 167, 197, 227], [128, 158, 187, 216], [123, 150, 178, 205],
    [116, 142, 169, 195], [111, 135, 160, 185], [105, 128, 152, 175], [100, 122, 144, 166],
    [95, 116, 137, 158], [90, 110, 130, 150], [85, 104, 123, 142], [81, 99, 117, 135],
    [77, 94, 111, 128], [73, 89, 105, 122], [69, 85, 100, 116], [66, 80, 95, 110],
    [62, 76, 90, 104], [59, 72, 86, 99], [56, 69, 81, 94], [53, 65, 77, 89],
    [51, 62, 73, 85], [48, 59, 69, 80], [46, 56, 66, 76], [43, 53, 63, 72],
    [41, 50, 59, 69], [39, 48, 56, 65], [37, 45, 54, 62], [35, 43, 51, 59],
    [33, 41, 48, 56], [32, 39, 46, 53], [30, 37, 43, 50], [29, 35, 41, 48],
    [27, 33, 39, 45], [26, 31, 37, 43], [24, 30, 35, 41], [23, 28, 33, 39],
    [22, 27, 32, 37], [21, 26, 30, 35], [20, 24, 29, 33], [19, 23, 27, 31],
    [18, 22, 26, 30], [17, 21, 25, 28], [16, 20, 23, 27], [15, 19, 22, 25],
    [14, 18, 21, 24], [14, 17, 20, 23], [13, 16, 19, 22], [12, 15, 18, 21],
    [12, 14, 17, 20], [11, 14, 16, 19], [11, 13, 15, 18], [10, 12, 15, 17],
    [10, 12, 14, 16], [9, 11, 13, 15], [9, 11, 12, 14], [8, 10, 12, 14],
    [8, 9, 11, 13], [7, 9, 11, 12], [7, 9, 10, 12], [7, 8, 10, 11],
    [6, 8, 9, 11], [6, 7, 9, 10], [6, 7, 8, 9], [2, 2, 2, 2],
]
TRANS_LPS = [0, 0, 1, 2, 2, 4, 4, 5, 6, 7, 8, 9, 9, 11, 11, 12,
             13, 13, 15, 15, 16, 16, 18, 18, 19, 19, 21, 21, 22, 22, 23, 24,
             24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30, 31, 32, 32, 33,
             33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63]

# ctxBlockCat of each record category, and the offsets of Table 9-40
STD_CAT = {CAT_LUMA_DC: 0, CAT_LUMA_AC: 1, CAT_LUMA_4X4: 2, CAT_LUMA_8X8: 5,
           CAT_CB_DC: 3, CAT_CB_DC + 1: 3, CAT_CB_AC: 4, CAT_CB_AC + 1: 4}
CBF_BASE = [85, 89, 93, 97, 101]
SIG_BASE = [105, 120, 134, 149, 152, 402]
LAST_BASE = [166, 181, 195, 210, 213, 417]
ABS_BASE = [227, 237, 247, 257, 266, 426]


class Engine:
    def __init__(self, stype, idc, qp):
        tab = TABLES["cabac_mn"]["I" if stype == SLICE_I else str(idc)]
        qpc = min(max(qp, 0), 51)
        self.state = []
        for m, n in tab:
            pre = min(max(((m * qpc) >> 4) + n, 1), 126)
            self.state.append([63 - pre, 0] if pre <= 63 else [pre - 64, 1])
        self.bits = []
        self.bins = 0
        self.reset()

    def reset(self):
        self.low = 0
        self.range = 510
        self.first = True
        self.outstanding = 0

    def put_bit(self, b):
        if self.first:
            self.first = False
        else:
            self.bits.append(b)
        while self.outstanding:
            self.bits.append(1 - b)
            self.outstanding -= 1

    def renorm(self):
        while self.range < 256:
            if self.low < 256:
                self.put_bit(0)
            elif self.low >= 512:
                self.low -= 512
                self.put_bit(1)
            else:
                self.low -= 256
                self.outstanding += 1
            self.range <<= 1
            self.low <<= 1

    def dec(self, ctx, b):
        self.bins += 1
        st = self.state[ctx]
        lps = RANGE_LPS[st[0]][(self.range >> 6) & 3]
        self.range -= lps
        if b != st[1]:
            self.low += self.range
            self.range = lps
            if st[0] == 0:
                st[1] = 1 - st[1]
            st[0] = TRANS_LPS[st[0]]
        else:
            st[0] = min(st[0] + 1, 62)
        self.renorm()

    def byp(self, b):
        self.bins += 1
        self.low <<= 1
        if b:
            self.low += self.range
        if self.low >= 1024:
            self.put_bit(1)
            self.low -= 1024
        elif self.low < 512:
            self.put_bit(0)
        else:
            self.low -= 512
            self.outstanding += 1

    def term(self, b):
        self.bins += 1
        self.range -= 2
        if b:
            self.low += self.range
            self.range = 2
            self.renorm()
            self.put_bit((self.low >> 9) & 1)
            v = ((self.low >> 7) & 3) | 1
            self.bits.append(v >> 1)
            self.bits.append(v & 1)
        else:
            self.renorm()

    def egk(self, v, k):
        while v >= (1 << k):
            self.byp(1)
            v -= 1 << k
            k += 1
        self.byp(0)
        while k:
            k -= 1
            self.byp((v >> k) & 1)

    def committed(self):
        return len(self.bits) + self.outstanding + 10


# ----------------------------------------------------------------------------
# Slice data encoder
# ----------------------------------------------------------------------------
class SliceEncoder:
    def __init__(self, pic, sp):
        self.pic = pic
        self.sp = sp
        self.e = Engine(sp["type"], sp["idc"], sp["qp"])
        self.prev = None

    # neighbour helpers ---------------------------------------------------
    def ab(self, cur):
        return self.pic.mb_nb(cur, -1, 0), self.pic.mb_nb(cur, 0, -1)

    def encode(self, mbs):
        """Encode all MBs; returns (bytes, end estimates per MB)."""
        ends = []
        st = self.sp["type"]
        for i, cur in enumerate(mbs):
            if st != SLICE_I:
                a, b = self.ab(cur)
                inc = int(a is not None and not a.skip) + int(b is not None and not b.skip)
                self.e.dec((11 if st == SLICE_P else 24) + inc, int(cur.skip))
            if not cur.skip:
                self.mb_layer(cur)
            self.prev = cur
            self.e.term(int(i == len(mbs) - 1))
            ends.append(self.e.committed())
        bits = self.e.bits
        while len(bits) % 8:
            bits.append(0)
        return bits_to_bytes(bits), ends

    def mb_layer(self, cur):
        e = self.e
        st = self.sp["type"]
        if st == SLICE_I:
            a, b = self.ab(cur)
            inc = sum(int(n is not None and not n.inxn) for n in (a, b))
            self.mb_type_i(cur, 3, inc, prefix=True)
        elif st == SLICE_P:
            if cur.intra:
                e.dec(14, 1)
                self.mb_type_i(cur, 17, 0, prefix=False)
            else:
                bins = {0: (0, 0, 0), 1: (0, 1, 1), 2: (0, 1, 0), 3: (0, 0, 1)}[cur.mbtype]
                e.dec(14, bins[0])
                e.dec(15, bins[1])
                e.dec(17 if bins[1] else 16, bins[2])
        else:
            a, b = self.ab(cur)
            inc = sum(int(n is not None and not n.skip and n.kind != KIND_B_DIRECT) for n in (a, b))
            if cur.kind == KIND_B_DIRECT:
                e.dec(27 + inc, 0)
            elif cur.intra:
                for k, bit in enumerate((1, 1, 1, 1, 0, 1)):
                    e.dec(27 + (inc if k == 0 else 3 if k == 1 else 4 if k == 2 else 5), bit)
                self.mb_type_i(cur, 32, 0, prefix=False)
            else:
                t = cur.mbtype
                e.dec(27 + inc, 1)
                if t <= 2:
                    e.dec(30, 0)
                    e.dec(32, t - 1)
                else:
                    e.dec(30, 1)
                    if t <= 10:
                        v, n = t - 3, 4
                    elif t == 11:
                        v, n = 14, 4
                    elif t == 22:
                        v, n = 15, 4
                    else:
                        v, n = t + 4, 5
                    for k in range(n):
                        e.dec(31 if k == 0 else 32, (v >> (n - 1 - k)) & 1)

        if cur.kind == KIND_I_PCM:
            bits = e.bits
            while len(bits) % 8:
                bits.append(0)
            for s in cur.pcm:
                for k in range(7, -1, -1):
                    bits.append((s >> k) & 1)
            e.reset()
            return

        if cur.kind in (KIND_P, KIND_B) and cur.part == PART_8X8:
            self.sub_mb_pred(cur)
        else:
            if cur.inxn and self.sp["t8x8"]:
                self.t8x8_flag(cur)
            if cur.intra:
                self.intra_pred(cur)
            elif cur.kind != KIND_B_DIRECT:
                self.inter_pred(cur)
        if not cur.i16:
            self.cbp(cur)
            if t8x8_present(cur, self.sp):
                self.t8x8_flag(cur)
        if cur.has_qpd():
            self.qp_delta(cur)
            self.residual(cur)

    def mb_type_i(self, cur, off, inc, prefix):
        e = self.e
        if cur.inxn:
            e.dec(off + inc, 0)
            return
        e.dec(off + inc, 1)
        if cur.kind == KIND_I_PCM:
            e.term(1)
            return
        e.term(0)
        if prefix:
            c_luma, c_chroma, c_chroma2, c_hi, c_lo = off + 3, off + 4, off + 5, off + 6, off + 7
        else:
            c_luma, c_chroma, c_chroma2, c_hi, c_lo = off + 1, off + 2, off + 2, off + 3, off + 3
        e.dec(c_luma, int(cur.cbp_l != 0))
        e.dec(c_chroma, int(cur.cbp_c != 0))
        if cur.cbp_c:
            e.dec(c_chroma2, int(cur.cbp_c == 2))
        e.dec(c_hi, cur.i16mode >> 1)
        e.dec(c_lo, cur.i16mode & 1)

    def t8x8_flag(self, cur):
        a, b = self.ab(cur)
        inc = sum(int(n is not None and n.t8x8 == 1) for n in (a, b))
        self.e.dec(399 + inc, cur.t8x8)

    def intra_pred(self, cur):
        e = self.e
        if cur.inxn:
            for i in range(4 if cur.t8x8 else 16):
                prev, rem = cur.ipred[i]
                e.dec(68, prev)
                if not prev:
                    for k in range(3):
                        e.dec(69, (rem >> k) & 1)
        a, b = self.ab(cur)
        inc = sum(int(n is not None and n.intra and not n.pcm_mb and n.cmode != 0) for n in (a, b))
        for k in range(cur.cmode):
            e.dec(64 + (inc if k == 0 else 3), 1)
        if cur.cmode < 3:
            e.dec(64 + (inc if cur.cmode == 0 else 3), 0)

    # inter prediction ----------------------------------------------------
    def ref_idx(self, cur, lst, x, y, val):
        inc = 0
        for w, (dx, dy) in ((1, (-1, 0)), (2, (0, -1))):
            n, nb = self.pic.luma_nb(cur, x + dx, y + dy)
            if (n is None or n.skip or n.intra or n.direct4[nb] or n.ref4[lst][nb] <= 0):
                continue
            inc += w
        e = self.e
        for k in range(val):
            e.dec(54 + (inc if k == 0 else 4 if k == 1 else 5), 1)
        e.dec(54 + (inc if val == 0 else 4 if val == 1 else 5), 0)

    def mvd(self, cur, lst, x, y, mx, my):
        for comp, v in ((0, mx), (1, my)):
            total = 0
            for dx, dy in ((-1, 0), (0, -1)):
                n, nb = self.pic.luma_nb(cur, x + dx, y + dy)
                if n is not None:
                    total += abs(n.mvd4[lst][nb][comp])
            inc = 0 if total < 3 else 1 if total <= 32 else 2
            base = 40 if comp == 0 else 47
            a = abs(v)
            e = self.e
            for k in range(min(a, 9)):
                e.dec(base + (inc if k == 0 else min(k + 2, 6)), 1)
            if a < 9:
                e.dec(base + (inc if a == 0 else min(a + 2, 6)), 0)
            else:
                e.egk(a - 9, 3)
            if a:
                e.byp(int(v < 0))

    def mvd_all(self, cur):
        for (lst, x, y, w, h, mx, my) in cur.mvds:
            self.mvd(cur, lst, x, y, mx, my)

    def inter_pred(self, cur):
        nref = [self.sp["nref0"], self.sp["nref1"]]
        for lst in range(2):
            for p, (x, y, w, h) in enumerate(PARTS[cur.part]):
                if uses(cur.preds[p], lst) and nref[lst] > 0:
                    self.ref_idx(cur, lst, x, y, cur.refs[lst][p])
        self.mvd_all(cur)

    def sub_mb_pred(self, cur):
        e = self.e
        for s in range(4):
            t = cur.sub[s]
            if cur.kind == KIND_P:
                bins = {0: [(21, 1)], 1: [(21, 0), (22, 0)], 2: [(21, 0), (22, 1), (23, 1)],
                        3: [(21, 0), (22, 1), (23, 0)]}[t]
            else:
                if t == 0:
                    bins = [(36, 0)]
                elif t <= 2:
                    bins = [(36, 1), (37, 0), (39, t - 1)]
                elif t in (11, 12):
                    bins = [(36, 1), (37, 1), (38, 1), (39, 1), (39, t - 11)]
                elif t <= 6:
                    v = t - 3
                    bins = [(36, 1), (37, 1), (38, 0), (39, v >> 1), (39, v & 1)]
                else:
                    v = t - 7
                    bins = [(36, 1), (37, 1), (38, 1), (39, 0), (39, v >> 1), (39, v & 1)]
            for ctx, bit in bins:
                e.dec(ctx, bit)
        table = P_SUB if cur.kind == KIND_P else B_SUB
        nref = [self.sp["nref0"], self.sp["nref1"]]
        for lst in range(2):
            for s in range(4):
                shape, pred = table[cur.sub[s]]
                if uses(pred, lst) and nref[lst] > 0:
                    self.ref_idx(cur, lst, (s & 1) * 8, (s >> 1) * 8, cur.refs[lst][s])
        self.mvd_all(cur)

    # coded block pattern and QP -----------------------------------------
    def cbp(self, cur):
        e = self.e
        for b8 in range(4):
            x, y = (b8 & 1) * 8, (b8 >> 1) * 8
            inc = 0
            for w, (dx, dy) in ((1, (-1, 0)), (2, (0, -1))):
                n, nb = self.pic.luma_nb(cur, x + dx, y + dy)
                if n is None or n.pcm_mb:
                    cond = 0
                elif not n.skip and (n.cbp_l >> (nb >> 2)) & 1:
                    cond = 0
                else:
                    cond = 1
                inc += w * cond
            e.dec(73 + inc, (cur.cbp_l >> b8) & 1)
        a, b = self.ab(cur)

        def cond(n, level):
            if n is None or n.skip:
                return 0
            if n.pcm_mb:
                return 1
            return int(n.cbp_c >= level)
        e.dec(77 + cond(a, 1) + 2 * cond(b, 1), int(cur.cbp_c != 0))
        if cur.cbp_c:
            e.dec(81 + cond(a, 2) + 2 * cond(b, 2), int(cur.cbp_c == 2))

    def qp_delta(self, cur):
        p = self.prev
        inc = int(p is not None and p.has_qpd() and p.qpd != 0)
        v = cur.qpd
        m = 2 * v - 1 if v > 0 else -2 * v
        for k in range(m):
            self.e.dec(60 + (inc if k == 0 else 2 if k == 1 else 3), 1)
        self.e.dec(60 + (inc if m == 0 else 2 if m == 1 else 3), 0)

    # residual -------------------------------------------------------------
    def cbf_cond(self, cur, n, avail_fn):
        if n is None:
            return int(cur.intra)
        if n.pcm_mb:
            return 1
        if n.skip:
            return 0
        return avail_fn(n)

    def residual(self, cur):
        pic = self.pic
        if cur.i16:
            a, b = self.ab(cur)
            inc = sum(w * self.cbf_cond(cur, n, lambda m: m.cbf_ldc if m.i16 else 0)
                      for w, n in ((1, a), (2, b)))
            self.block(CAT_LUMA_DC, cur.blocks[(CAT_LUMA_DC, 0)], inc)
        for b8 in range(4):
            if not (cur.cbp_l >> b8) & 1:
                continue
            if cur.t8x8:
                self.block(CAT_LUMA_8X8, cur.blocks[(CAT_LUMA_8X8, b8)], None)
                continue
            for k in range(4):
                blk = b8 * 4 + k
                x, y = blk_xy(blk)
                inc = 0
                for w, (dx, dy) in ((1, (-1, 0)), (2, (0, -1))):
                    n, nb = pic.luma_nb(cur, x + dx, y + dy)
                    inc += w * self.cbf_cond(cur, n, lambda m, nb=nb:
                                             m.cbf_l[nb] if (m.cbp_l >> (nb >> 2)) & 1 else 0)
                cat = CAT_LUMA_AC if cur.i16 else CAT_LUMA_4X4
                self.block(cat, cur.blocks[(cat, blk)], inc)
        if cur.cbp_c:
            a, b = self.ab(cur)
            for c in range(2):
                inc = sum(w * self.cbf_cond(cur, n, lambda m, c=c: m.cbf_cdc[c] if m.cbp_c else 0)
                          for w, n in ((1, a), (2, b)))
                self.block(CAT_CB_DC + c, cur.blocks[(CAT_CB_DC + c, 0)], inc)
        if cur.cbp_c == 2:
            for c in range(2):
                for k in range(4):
                    x, y = (k & 1) * 4, (k >> 1) * 4
                    inc = 0
                    for w, (dx, dy) in ((1, (-1, 0)), (2, (0, -1))):
                        n, nb = pic.chroma_nb(cur, x + dx, y + dy)
                        inc += w * self.cbf_cond(cur, n, lambda m, nb=nb, c=c:
                                                 m.cbf_cac[c][nb] if m.cbp_c == 2 else 0)
                    self.block(CAT_CB_AC + c, cur.blocks[(CAT_CB_AC + c, k)], inc)

    def block(self, cat, levels, cbf_inc):
        e = self.e
        sc = STD_CAT[cat]
        coded = any(levels)
        if sc != 5:
            e.dec(CBF_BASE[sc] + cbf_inc, int(coded))
            if not coded:
                return
        n = len(levels)
        last = max(i for i, v in enumerate(levels) if v)
        sig8 = TABLES["sig8x8"]
        last8 = TABLES["last8x8"]
        for i in range(n - 1):
            sig = int(levels[i] != 0)
            if sc == 5:
                si, li = sig8[i], last8[i]
            elif sc == 3:
                si = li = min(i, 2)
            else:
                si = li = i
            e.dec(SIG_BASE[sc] + si, sig)
            if sig:
                e.dec(LAST_BASE[sc] + li, int(i == last))
                if i == last:
                    break
        gt1 = eq1 = 0
        for v in reversed([v for v in levels if v]):
            a = abs(v) - 1
            e.dec(ABS_BASE[sc] + (0 if gt1 else min(4, 1 + eq1)), int(a > 0))
            if a > 0:
                ctx = ABS_BASE[sc] + 5 + min(4 - (1 if sc == 3 else 0), gt1)
                for k in range(1, min(a, 14)):
                    e.dec(ctx, 1)
                if a < 14:
                    e.dec(ctx, 0)
                else:
                    e.egk(a - 14, 0)
                gt1 += 1
            else:
                eq1 += 1
            e.byp(int(v < 0))


def bits_to_bytes(bits):
    out = bytearray()
    for i in range(0, len(bits), 8):
        v = 0
        for b in bits[i:i + 8]:
            v = (v << 1) | b
        out.append(v << (8 - len(bits[i:i + 8])))
    return bytes(out)


def encode_slice(pic, sp, mbs):
    pic.start_slice(sp["first"])
    enc = SliceEncoder(pic, sp)
    data, ends = enc.encode(mbs)
    return data, ends, enc.e.bins
