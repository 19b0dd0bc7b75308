# ============================================================================
# cavlc_model.py : CAVLC slice-data encoder model
# ============================================================================
"""Slice data of H.264 clause 7.3.4 and 7.3.5 with Exp-Golomb codes (9.1) and
CAVLC residual blocks (9.2): coeff_token by nC, trailing ones, levels with
suffix length growth and escapes, total_zeros and run_before."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "entropy_common"))

from h264_bits import BitWriter  # noqa: E402
from h264_mb import (TABLES, SLICE_I, SLICE_P, KIND_P, KIND_B, KIND_B_DIRECT, KIND_I_PCM,  # noqa: E402
                     PART_8X8, P_SUB, B_SUB, PARTS, CAT_LUMA_DC, CAT_LUMA_AC, CAT_LUMA_4X4,
                     CAT_LUMA_8X8, CAT_CB_DC, CAT_CB_AC, blk_xy, uses, t8x8_present)


def coeff_token_code(nc, total, t1):
    if nc == -1:
        return TABLES["cdc_coeff_token_bits"][total][t1], TABLES["cdc_coeff_token_len"][total][t1]
    t = 0 if nc < 2 else 1 if nc < 4 else 2 if nc < 8 else 3
    return TABLES["coeff_token_bits"][t][total][t1], TABLES["coeff_token_len"][t][total][t1]


def invalid_prefix(nc):
    """A bit string that is no coeff_token code and starts none (table of nc)."""
    t = 0 if nc < 2 else 1 if nc < 4 else 2 if nc < 8 else 3
    codes = []
    for total in range(17):
        for t1 in range(4):
            n = TABLES["coeff_token_len"][t][total][t1]
            if n and t1 <= total:
                codes.append("{:0{}b}".format(TABLES["coeff_token_bits"][t][total][t1], n))
    for n in range(1, 17):
        for v in range(1 << n):
            s = "{:0{}b}".format(v, n)
            if not any(c.startswith(s) or s.startswith(c) for c in codes):
                return s
    return None


class SliceEncoder:
    def __init__(self, pic, sp, prefix):
        self.pic = pic
        self.sp = sp
        self.w = BitWriter()
        self.w.bits = list(prefix)

    def encode(self, mbs):
        w = self.w
        st = self.sp["type"]
        ends = [0] * len(mbs)
        checkpoints = []
        pending = []
        for i, cur in enumerate(mbs):
            if st != SLICE_I and cur.skip:
                pending.append(i)
                continue
            if st != SLICE_I:
                w.ue(len(pending))
                for k in pending:
                    ends[k] = len(w)
                if pending:
                    checkpoints.append(len(w))
                pending = []
            self.mb_layer(cur)
            ends[i] = len(w)
            checkpoints.append(len(w))
        if pending:
            w.ue(len(pending))
            for k in pending:
                ends[k] = len(w)
            checkpoints.append(len(w))
        w.trailing()
        return w.tobytes(), ends, checkpoints

    # macroblock layer -----------------------------------------------------
    def mb_layer(self, cur):
        w = self.w
        bad = getattr(cur, "inject", None)
        st = self.sp["type"]
        if bad == "mb_type":
            w.ue(26 if st == SLICE_I else 31 if st == SLICE_P else 49)
        else:
            w.ue(cur.mbtype)
        if cur.kind == KIND_I_PCM:
            while len(w) % 8:
                w.put(0, 1)
            for s in cur.pcm:
                w.put(s, 8)
            return
        if cur.kind in (KIND_P, KIND_B) and cur.part == PART_8X8:
            self.sub_mb_pred(cur, bad)
        else:
            if cur.inxn and self.sp["t8x8"]:
                w.put(cur.t8x8, 1)
            if cur.intra:
                if cur.inxn:
                    for i in range(4 if cur.t8x8 else 16):
                        prev, rem = cur.ipred[i]
                        w.put(prev, 1)
                        if not prev:
                            w.put(rem, 3)
                w.ue(4 + (cur.addr & 3) if bad == "chroma_mode" else cur.cmode)
            elif cur.kind != KIND_B_DIRECT:
                nref = [self.sp["nref0"], self.sp["nref1"]]
                for lst in range(2):
                    for p, _ in enumerate(PARTS[cur.part]):
                        if uses(cur.preds[p], lst) and nref[lst] > 0:
                            w.te(cur.refs[lst][p], nref[lst])
                for (lst, x, y, bw, bh, mx, my) in cur.mvds:
                    w.se(mx)
                    w.se(my)
        if not cur.i16:
            table = TABLES["cbp_intra"] if cur.inxn else TABLES["cbp_inter"]
            code = table.index(cur.cbp_l | (cur.cbp_c << 4))
            w.ue(48 + (cur.addr & 7) if bad == "cbp" else code)
            if t8x8_present(cur, self.sp):
                w.put(cur.t8x8, 1)
        if cur.has_qpd():
            w.se(cur.qpd)
            self.residual(cur, bad)

    def sub_mb_pred(self, cur, bad):
        w = self.w
        table = P_SUB if cur.kind == KIND_P else B_SUB
        for s in range(4):
            if bad == "sub_mb_type" and s == 0:
                w.ue(len(table) + (cur.addr & 3))
            else:
                w.ue(cur.sub[s])
        nref = [self.sp["nref0"], self.sp["nref1"]]
        ref0 = cur.kind == KIND_P and cur.mbtype == 4
        for lst in range(2):
            for s in range(4):
                shape, pred = table[cur.sub[s]]
                if uses(pred, lst) and nref[lst] > 0 and not ref0:
                    w.te(cur.refs[lst][s], nref[lst])
        for (lst, x, y, bw, bh, mx, my) in cur.mvds:
            w.se(mx)
            w.se(my)

    # residual -------------------------------------------------------------
    def nc_luma(self, cur, blk):
        x, y = blk_xy(blk)
        vals = []
        for dx, dy in ((-1, 0), (0, -1)):
            n, nb = self.pic.luma_nb(cur, x + dx, y + dy)
            if n is None:
                continue
            vals.append(0 if n.skip else 16 if n.pcm_mb else n.tc_l[nb])
        return (vals[0] + vals[1] + 1) >> 1 if len(vals) == 2 else vals[0] if vals else 0

    def nc_chroma(self, cur, c, blk):
        x, y = (blk & 1) * 4, (blk >> 1) * 4
        vals = []
        for dx, dy in ((-1, 0), (0, -1)):
            n, nb = self.pic.chroma_nb(cur, x + dx, y + dy)
            if n is None:
                continue
            vals.append(0 if n.skip else 16 if n.pcm_mb else n.tc_c[c][nb])
        return (vals[0] + vals[1] + 1) >> 1 if len(vals) == 2 else vals[0] if vals else 0

    def residual(self, cur, bad):
        self.bad_block = bad if bad in ("coeff_token", "ac_count", "tz_over", "run_over") else None
        if cur.i16:
            self.block(cur.blocks[(CAT_LUMA_DC, 0)], self.nc_luma(cur, 0), 16)
        for b8 in range(4):
            if not (cur.cbp_l >> b8) & 1:
                continue
            for k in range(4):
                blk = b8 * 4 + k
                nc = self.nc_luma(cur, blk)
                if cur.i16:
                    self.block(cur.blocks[(CAT_LUMA_AC, blk)], nc, 15)
                elif cur.t8x8:
                    self.block(cur.blocks[(CAT_LUMA_8X8, b8)][k::4], nc, 16)
                else:
                    self.block(cur.blocks[(CAT_LUMA_4X4, blk)], nc, 16)
        if cur.cbp_c:
            for c in range(2):
                self.block(cur.blocks[(CAT_CB_DC + c, 0)], -1, 4)
        if cur.cbp_c == 2:
            for c in range(2):
                for k in range(4):
                    self.block(cur.blocks[(CAT_CB_AC + c, k)], self.nc_chroma(cur, c, k), 15)

    def block(self, levels, nc, maxnum):
        w = self.w
        nz = [(i, v) for i, v in enumerate(levels) if v]
        tc = len(nz)
        t1 = 0
        for i, v in reversed(nz):
            if abs(v) == 1 and t1 < 3:
                t1 += 1
            else:
                break
        if (self.bad_block == "coeff_token" and nc >= 0) or \
                (self.bad_block == "ac_count" and maxnum == 15):
            if self.bad_block == "ac_count":
                # TotalCoeff 16 in a 15-coefficient block
                bits, n = coeff_token_code(nc, 16, 0)
                w.put(bits, n)
            else:
                for ch in invalid_prefix(nc):
                    w.put(int(ch), 1)
            self.bad_block = None
            w.put(0, 16)
            return
        bits, n = coeff_token_code(nc, tc, t1)
        w.put(bits, n)
        if tc == 0:
            return
        suffix = 1 if tc > 10 and t1 < 3 else 0
        rev = [v for _, v in reversed(nz)]
        for k, v in enumerate(rev):
            if k < t1:
                w.put(int(v < 0), 1)
                continue
            code = 2 * v - 2 if v > 0 else -2 * v - 1
            if k == t1 and t1 < 3:
                code -= 2
            self.level(code, suffix)
            if suffix == 0:
                suffix = 1
            if abs(v) > (3 << (suffix - 1)) and suffix < 6:
                suffix += 1
        last = nz[-1][0]
        tz = last + 1 - tc
        if self.bad_block == "tz_over" and maxnum == 15 and tc == 1 and tz == 14:
            # total_zeros 15 after one coefficient does not fit a 15-coefficient block
            self.bad_block = None
            tz = 15
        if tc < maxnum:
            if maxnum == 4:
                w.put(TABLES["cdc_total_zeros_bits"][tc - 1][tz], TABLES["cdc_total_zeros_len"][tc - 1][tz])
            else:
                w.put(TABLES["total_zeros_bits"][tc - 1][tz], TABLES["total_zeros_len"][tc - 1][tz])
        left = tz
        pos = [i for i, _ in reversed(nz)]
        for k in range(tc - 1):
            if left <= 0:
                break
            run = pos[k] - pos[k + 1] - 1
            t = min(left, 7) - 1
            if self.bad_block == "run_over" and tc == 2 and left == 7 and run == 7:
                # run_before 8 with seven zeros left
                self.bad_block = None
                run = 8
            w.put(TABLES["run_bits"][t][run], TABLES["run_len"][t][run])
            left -= run

    def level(self, code, suffix):
        w = self.w
        if suffix == 0 and code < 14:
            prefix, sfx, size = code, 0, 0
        elif suffix == 0 and code < 30:
            prefix, sfx, size = 14, code - 14, 4
        elif suffix > 0 and (code >> suffix) < 15:
            prefix, sfx, size = code >> suffix, code & ((1 << suffix) - 1), suffix
        else:
            rest = code - (30 if suffix == 0 else 15 << suffix)
            if rest < 4096:
                prefix, sfx, size = 15, rest, 12
            else:
                prefix = 16
                while not 0 <= rest - (1 << (prefix - 3)) + 4096 < (1 << (prefix - 3)):
                    prefix += 1
                sfx, size = rest - (1 << (prefix - 3)) + 4096, prefix - 3
        w.put(0, prefix)
        w.put(1, 1)
        if size:
            w.put(sfx, size)


def encode_slice(pic, sp, mbs, prefix=()):
    pic.start_slice(sp["first"])
    enc = SliceEncoder(pic, sp, prefix)
    data, ends, checkpoints = enc.encode(mbs)
    return data, ends, checkpoints, len(prefix)
