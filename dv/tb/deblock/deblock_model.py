# ============================================================================
# deblock_model.py : H.264 deblocking filter model
# ============================================================================
import collections

import numpy as np

# ----------------------------------------------------------------------------
# Tables of clause 8.7.2, indexed by indexA or indexB
# ----------------------------------------------------------------------------
ALPHA = [0] * 16 + [
    4, 4, 5, 6, 7, 8, 9, 10, 12, 13, 15, 17, 20, 22, 25, 28, 32, 36,
    40, 45, 50, 56, 63, 71, 80, 90, 101, 113, 127, 144, 162, 182, 203, 226,
    255, 255]
BETA = [0] * 16 + [
    2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 6, 6, 7, 7, 8, 8, 9, 9,
    10, 10, 11, 11, 12, 12, 13, 13, 14, 14, 15, 15, 16, 16, 17, 17, 18, 18]
TC0 = [(0, 0, 0)] * 17 + [
    (0, 0, 1), (0, 0, 1), (0, 0, 1), (0, 0, 1), (0, 1, 1), (0, 1, 1), (1, 1, 1),
    (1, 1, 1), (1, 1, 1), (1, 1, 1), (1, 1, 2), (1, 1, 2), (1, 1, 2), (1, 1, 2),
    (1, 2, 3), (1, 2, 3), (2, 2, 3), (2, 2, 4), (2, 3, 4), (2, 3, 4), (3, 3, 5),
    (3, 4, 6), (3, 4, 6), (4, 5, 7), (4, 5, 8), (4, 6, 9), (5, 7, 10), (6, 8, 11),
    (6, 8, 13), (7, 10, 14), (8, 11, 16), (9, 12, 18), (10, 13, 20), (11, 15, 23),
    (13, 17, 25)]
QPC = list(range(30)) + [29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37,
                         38, 38, 38, 39, 39, 39, 39]

# Counts of boundary strengths and filter outcomes, for the stimulus report
STATS = collections.Counter()

assert len(ALPHA) == 52 and len(BETA) == 52 and len(TC0) == 52 and len(QPC) == 52

# MB kinds of lv_defs.vh
KIND_I_NXN = 0
KIND_I_16X16 = 1
KIND_I_PCM = 2
KIND_P = 3
KIND_B = 4
KIND_P_SKIP = 5
KIND_B_SKIP = 6
KIND_B_DIRECT = 7
INTRA_KINDS = (KIND_I_NXN, KIND_I_16X16, KIND_I_PCM)


def clip3(low, high, value):
    return low if value < low else high if value > high else value


def chroma_qp(qp_luma, offset):
    return QPC[clip3(0, 51, qp_luma + offset)]


def luma_block_index(x4, y4):
    """Decoding-order index of the luma 4x4 block at (x4, y4)."""
    return (y4 >> 1) * 8 + (x4 >> 1) * 4 + (y4 & 1) * 2 + (x4 & 1)


# ----------------------------------------------------------------------------
# MB description
# ----------------------------------------------------------------------------
class Mb:
    """One MB as lv_deblock sees it.

    refs[q][l] is (valid, dpb index) of list l in quadrant q, and mvs[q][k][l]
    the (x, y) vector of list l of 4x4 block k of quadrant q (raster order).
    nz is the nonzero mask, bit i for luma 4x4 block i in decoding order.
    """

    def __init__(self, **fields):
        self.__dict__.update(fields)

    def intra(self):
        return self.kind in INTRA_KINDS

    def filter_qp(self):
        return 0 if self.kind == KIND_I_PCM else self.qp

    def nonzero(self, x4, y4):
        if self.t8x8:
            base = luma_block_index(x4 & 2, y4 & 2)
            return (self.nz >> base) & 0xF != 0
        return (self.nz >> luma_block_index(x4, y4)) & 1 != 0

    def motion(self, x4, y4):
        """Reference pictures and vectors of the 4x4 block at (x4, y4)."""
        quad = (y4 >> 1) * 2 + (x4 >> 1)
        block = (y4 & 1) * 2 + (x4 & 1)
        pictures = []
        vectors = []
        for lst in range(2):
            valid, index = self.refs[quad][lst]
            if valid:
                pictures.append(index)
                vectors.append(self.mvs[quad][block][lst])
        return pictures, vectors


# ----------------------------------------------------------------------------
# Boundary strength, clause 8.7.2.1
# ----------------------------------------------------------------------------
def far(mv_p, mv_q):
    return abs(mv_p[0] - mv_q[0]) >= 4 or abs(mv_p[1] - mv_q[1]) >= 4


def motion_strength(mb_p, xp, yp, mb_q, xq, yq):
    pics_p, mvs_p = mb_p.motion(xp, yp)
    pics_q, mvs_q = mb_q.motion(xq, yq)
    result = motion_rule(pics_p, mvs_p, pics_q, mvs_q)
    STATS["bS %d, vectors %d and %d" % (result, len(pics_p), len(pics_q))] += 1
    return result


def motion_rule(pics_p, mvs_p, pics_q, mvs_q):
    if len(pics_p) != len(pics_q) or sorted(pics_p) != sorted(pics_q):
        return 1
    if len(pics_p) == 0:
        return 0
    if len(pics_p) == 1:
        return 1 if far(mvs_p[0], mvs_q[0]) else 0
    if pics_p[0] != pics_p[1]:
        # Pair the vectors that use the same picture
        if pics_p[0] == pics_q[0]:
            pairs = [(mvs_p[0], mvs_q[0]), (mvs_p[1], mvs_q[1])]
        else:
            pairs = [(mvs_p[0], mvs_q[1]), (mvs_p[1], mvs_q[0])]
        return 1 if any(far(a, b) for a, b in pairs) else 0
    straight = far(mvs_p[0], mvs_q[0]) or far(mvs_p[1], mvs_q[1])
    crossed = far(mvs_p[0], mvs_q[1]) or far(mvs_p[1], mvs_q[0])
    STATS["one picture twice, straight %s, crossed %s" % ("far" if straight else "near",
                                                          "far" if crossed else "near")] += 1
    return 1 if straight and crossed else 0


def strength(mb_p, xp, yp, mb_q, xq, yq, mb_edge):
    if mb_p.intra() or mb_q.intra():
        result = 4 if mb_edge else 3
    elif mb_p.nonzero(xp, yp) or mb_q.nonzero(xq, yq):
        result = 2
    else:
        result = motion_strength(mb_p, xp, yp, mb_q, xq, yq)
    STATS["bS %d on %s edges" % (result, "MB" if mb_edge else "internal")] += 1
    if mb_edge and mb_p.slice != mb_q.slice:
        STATS["bS %d across slices" % result] += 1
    return result


# ----------------------------------------------------------------------------
# Sample filters, clause 8.7.2.3 and 8.7.2.4
# ----------------------------------------------------------------------------
def filter_line(p, q, bs, chroma, index_a, index_b):
    """Filter one line of samples across an edge, p[i] and q[i] at distance i."""
    alpha = ALPHA[index_a]
    beta = BETA[index_b]
    p0, p1, q0, q1 = p[0], p[1], q[0], q[1]
    if not (abs(p0 - q0) < alpha and abs(p1 - p0) < beta and abs(q1 - q0) < beta):
        return
    p2, q2 = p[2], q[2]
    ap = abs(p2 - p0)
    aq = abs(q2 - q0)
    if bs < 4:
        tc0 = TC0[index_a][bs - 1]
        if chroma:
            tc = tc0 + 1
        else:
            tc = tc0 + (ap < beta) + (aq < beta)
        delta = clip3(-tc, tc, (((q0 - p0) << 2) + (p1 - q1) + 4) >> 3)
        p[0] = clip3(0, 255, p0 + delta)
        q[0] = clip3(0, 255, q0 - delta)
        if not chroma:
            if ap < beta:
                p[1] = p1 + clip3(-tc0, tc0, (p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1)
            if aq < beta:
                q[1] = q1 + clip3(-tc0, tc0, (q2 + ((p0 + q0 + 1) >> 1) - (q1 << 1)) >> 1)
        return
    strong = abs(p0 - q0) < ((alpha >> 2) + 2)
    if not chroma and ap < beta and strong:
        p3 = p[3]
        p[0] = (p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3
        p[1] = (p2 + p1 + p0 + q0 + 2) >> 2
        p[2] = (2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3
    else:
        p[0] = (2 * p1 + p0 + q1 + 2) >> 2
    if not chroma and aq < beta and strong:
        q3 = q[3]
        q[0] = (p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3
        q[1] = (p0 + q0 + q1 + q2 + 2) >> 2
        q[2] = (2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3
    else:
        q[0] = (2 * q1 + q0 + p1 + 2) >> 2


def filter_edge(plane, x, y, vertical, length, strengths, chroma, index_a, index_b):
    """Filter the edge starting at (x, y) of a plane (rows, columns).

    strengths[k] is the bS of line k along the edge.
    """
    depth = 3 if chroma else 4
    for k in range(length):
        bs = strengths[k]
        if bs == 0:
            continue
        if vertical:
            row = y + k
            p = [int(plane[row, x - 1 - i]) for i in range(depth)]
            q = [int(plane[row, x + i]) for i in range(depth)]
        else:
            col = x + k
            p = [int(plane[y - 1 - i, col]) for i in range(depth)]
            q = [int(plane[y + i, col]) for i in range(depth)]
        p.append(0)
        q.append(0)
        before = p[:3] + q[:3]
        filter_line(p, q, bs, chroma, index_a, index_b)
        outcome = "changed" if p[:3] + q[:3] != before else "unchanged"
        STATS["%s lines of bS %d %s" % ("chroma" if chroma else "luma", bs, outcome)] += 1
        for i in range(depth):
            if vertical:
                plane[row, x - 1 - i] = p[i]
                plane[row, x + i] = q[i]
            else:
                plane[y - 1 - i, col] = p[i]
                plane[y + i, col] = q[i]


# ----------------------------------------------------------------------------
# Picture, clause 8.7
# ----------------------------------------------------------------------------
def deblock_picture(mbs, width_mbs, height_mbs, luma, cb, cr):
    """Filter the planes in place. mbs is in MB address order."""
    for address, mb in enumerate(mbs):
        mb_x = address % width_mbs
        mb_y = address // width_mbs
        if mb.idc == 1:
            continue
        left = mbs[address - 1] if mb_x > 0 else None
        top = mbs[address - width_mbs] if mb_y > 0 else None
        if mb.idc == 2:
            if left is not None and left.slice != mb.slice:
                left = None
            if top is not None and top.slice != mb.slice:
                top = None
        offset_a = 2 * mb.alpha
        offset_b = 2 * mb.beta

        for vertical in (True, False):
            neighbour = left if vertical else top
            edge_strengths = {}
            for edge in range(4):
                if edge == 0 and neighbour is None:
                    continue
                if edge in (1, 3) and mb.t8x8:
                    continue
                values = []
                for k in range(16):
                    along = k >> 2
                    if vertical:
                        xq, yq = edge, along
                    else:
                        xq, yq = along, edge
                    if edge == 0:
                        mb_p = neighbour
                        xp, yp = (3, yq) if vertical else (xq, 3)
                    else:
                        mb_p = mb
                        xp, yp = (xq - 1, yq) if vertical else (xq, yq - 1)
                    values.append(strength(mb_p, xp, yp, mb, xq, yq, edge == 0))
                edge_strengths[edge] = (values, mb_p)

            # Luma
            for edge, (values, mb_p) in sorted(edge_strengths.items()):
                qp_av = (mb_p.filter_qp() + mb.filter_qp() + 1) >> 1
                index_a = clip3(0, 51, qp_av + offset_a)
                index_b = clip3(0, 51, qp_av + offset_b)
                x = 16 * mb_x + (4 * edge if vertical else 0)
                y = 16 * mb_y + (0 if vertical else 4 * edge)
                filter_edge(luma, x, y, vertical, 16, values, False, index_a, index_b)

            # Chroma edges 0 and 4 take the bS of luma edges 0 and 2
            for plane, offset in ((cb, mb.cqp_offset), (cr, mb.cqp_offset2)):
                for edge in (0, 2):
                    if edge not in edge_strengths:
                        continue
                    values, mb_p = edge_strengths[edge]
                    qp_p = chroma_qp(mb_p.filter_qp(), offset)
                    qp_q = chroma_qp(mb.filter_qp(), offset)
                    qp_av = (qp_p + qp_q + 1) >> 1
                    index_a = clip3(0, 51, qp_av + offset_a)
                    index_b = clip3(0, 51, qp_av + offset_b)
                    chroma_values = [values[2 * k] for k in range(8)]
                    x = 8 * mb_x + (2 * edge if vertical else 0)
                    y = 8 * mb_y + (0 if vertical else 2 * edge)
                    filter_edge(plane, x, y, vertical, 8, chroma_values, True, index_a,
                                index_b)
