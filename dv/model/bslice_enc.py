#!/usr/bin/env python3
# ============================================================================
# bslice_enc.py : CAVLC writer of weighted and far-vector test streams
# ============================================================================
"""Writes small CAVLC streams that libx264 does not produce: B slices with
explicit weight tables, and P and B vectors far outside the picture. The
reference pictures are I_PCM copies of frames that ffmpeg decoded, and the
P and B pictures carry inter MBs without residual. The writer does not
decode: expected pictures come from ffmpeg's decoding of the stream.

python3 dv/model/bslice_enc.py KIND SEED WIDTH HEIGHT SOURCE.yuv OUT.264
"""

import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

# ----------------------------------------------------------------------------
# Syntax constants
# ----------------------------------------------------------------------------
NAL_SLICE, NAL_IDR, NAL_SPS, NAL_PPS = 1, 5, 7, 8
SLICE_P, SLICE_B, SLICE_I = 0, 1, 2
POC_BITS = 8
FRAME_NUM_BITS = 4
# output delay declared in the VUI, so ffmpeg outputs in POC order from the start
REORDER = 5

# Table 7-14: B MB types 4 to 21, prediction of the two partitions
B_PAIRS = [("L0", "L0"), ("L1", "L1"), ("L0", "L1"), ("L1", "L0"), ("L0", "Bi"),
           ("L1", "Bi"), ("Bi", "L0"), ("Bi", "L1"), ("Bi", "Bi")]
B_16X16 = {"L0": 1, "L1": 2, "Bi": 3}
B_8X8 = 22
B_I_PCM = 23 + 25
P_I_PCM = 5 + 25
I_PCM = 25
# Table 7-18: B sub-MB types as (prediction, partitions); 0 is direct
B_SUB = [("Direct", 4), ("L0", 1), ("L1", 1), ("Bi", 1), ("L0", 2), ("L0", 2), ("L1", 2),
         ("L1", 2), ("Bi", 2), ("Bi", 2), ("L0", 4), ("L1", 4), ("Bi", 4)]
P_SUB_PARTS = [1, 2, 2, 4]


# ----------------------------------------------------------------------------
# Bit writer
# ----------------------------------------------------------------------------
class Bits:
    def __init__(self):
        self.bits = []

    def u(self, count, value):
        for shift in range(count - 1, -1, -1):
            self.bits.append((value >> shift) & 1)

    def ue(self, value):
        code = value + 1
        length = code.bit_length()
        self.u(length - 1, 0)
        self.u(length, code)

    def se(self, value):
        self.ue(2 * value - 1 if value > 0 else -2 * value)

    def te(self, value, limit):
        if limit == 1:
            self.u(1, 1 - value)
        elif limit > 1:
            self.ue(value)

    def align_zero(self):
        while len(self.bits) % 8:
            self.bits.append(0)

    def trailing(self):
        self.bits.append(1)
        self.align_zero()

    def data(self):
        out = bytearray()
        for index in range(0, len(self.bits), 8):
            byte = 0
            for bit in self.bits[index:index + 8]:
                byte = byte << 1 | bit
            out.append(byte)
        return bytes(out)


def nal(ref_idc, nal_type, rbsp):
    out = bytearray(b"\x00\x00\x00\x01")
    out.append(ref_idc << 5 | nal_type)
    zeros = 0
    for byte in rbsp:
        if zeros >= 2 and byte <= 3:
            out.append(3)
            zeros = 0
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(out)


# ----------------------------------------------------------------------------
# Parameter sets
# ----------------------------------------------------------------------------
def sps(width_mbs, height_mbs, num_ref_frames):
    b = Bits()
    b.u(8, 100)                 # profile_idc, High
    b.u(8, 0)
    b.u(8, 40)                  # level_idc
    b.ue(0)                     # seq_parameter_set_id
    b.ue(1)                     # chroma_format_idc
    b.ue(0)                     # bit_depth_luma_minus8
    b.ue(0)                     # bit_depth_chroma_minus8
    b.u(1, 0)                   # qpprime_y_zero_transform_bypass_flag
    b.u(1, 0)                   # seq_scaling_matrix_present_flag
    b.ue(FRAME_NUM_BITS - 4)
    b.ue(0)                     # pic_order_cnt_type
    b.ue(POC_BITS - 4)
    b.ue(num_ref_frames)
    b.u(1, 0)                   # gaps_in_frame_num_value_allowed_flag
    b.ue(width_mbs - 1)
    b.ue(height_mbs - 1)
    b.u(1, 1)                   # frame_mbs_only_flag
    b.u(1, 1)                   # direct_8x8_inference_flag
    b.u(1, 0)                   # frame_cropping_flag
    b.u(1, 1)                   # vui_parameters_present_flag
    b.u(1, 0)                   # aspect_ratio_info_present_flag
    b.u(1, 0)                   # overscan_info_present_flag
    b.u(1, 0)                   # video_signal_type_present_flag
    b.u(1, 0)                   # chroma_loc_info_present_flag
    b.u(1, 0)                   # timing_info_present_flag
    b.u(1, 0)                   # nal_hrd_parameters_present_flag
    b.u(1, 0)                   # vcl_hrd_parameters_present_flag
    b.u(1, 0)                   # pic_struct_present_flag
    b.u(1, 1)                   # bitstream_restriction_flag
    b.u(1, 1)                   # motion_vectors_over_pic_boundaries_flag
    b.ue(0)                     # max_bytes_per_pic_denom
    b.ue(0)                     # max_bits_per_mb_denom
    b.ue(16)                    # log2_max_mv_length_horizontal
    b.ue(16)                    # log2_max_mv_length_vertical
    b.ue(REORDER)               # max_num_reorder_frames
    b.ue(REORDER + 1)           # max_dec_frame_buffering
    b.trailing()
    return nal(3, NAL_SPS, b.data())


def pps(weighted_pred, weighted_bipred, redundant=0):
    b = Bits()
    b.ue(0)                     # pic_parameter_set_id
    b.ue(0)                     # seq_parameter_set_id
    b.u(1, 0)                   # entropy_coding_mode_flag, CAVLC
    b.u(1, 0)                   # bottom_field_pic_order_in_frame_present_flag
    b.ue(0)                     # num_slice_groups_minus1
    b.ue(0)                     # num_ref_idx_l0_default_active_minus1
    b.ue(0)                     # num_ref_idx_l1_default_active_minus1
    b.u(1, weighted_pred)
    b.u(2, weighted_bipred)
    b.se(0)                     # pic_init_qp_minus26
    b.se(0)                     # pic_init_qs_minus26
    b.se(0)                     # chroma_qp_index_offset
    b.u(1, 1)                   # deblocking_filter_control_present_flag
    b.u(1, 0)                   # constrained_intra_pred_flag
    b.u(1, redundant)           # redundant_pic_cnt_present_flag
    b.trailing()
    return nal(3, NAL_PPS, b.data())


# ----------------------------------------------------------------------------
# Weight tables
# ----------------------------------------------------------------------------
def weight_entry(rng, denom):
    """(flag, weight, offset) of one component, often negative."""
    if rng.random() < 0.2:
        return (0, 1 << denom, 0)
    draw = rng.random()
    if draw < 0.3:
        weight = rng.randint(-128, 127)
    elif draw < 0.6:
        weight = (1 << denom) + rng.randint(-8, 8)
    else:
        weight = rng.randint(-(1 << denom), min(127, 2 << denom))
    weight = max(-128, min(127, weight))
    offset = rng.choice([rng.randint(-128, 127), rng.randint(-10, 10), -128, 127])
    return (1, weight, offset)


def explicit_entry(rng, denom):
    """A coded entry: 2^denom itself cannot be coded when denom is 7."""
    while True:
        entry = weight_entry(rng, denom)
        if entry[0]:
            return entry


def bounded_entry(rng, denom, low, high, coded):
    """An entry whose weight lies in low to high, or None if there is none."""
    low, high = max(low, -128), min(high, 128 if not coded else 127)
    if low > high:
        return None
    for _ in range(50):
        entry = explicit_entry(rng, denom) if coded else weight_entry(rng, denom)
        if low <= entry[1] <= high:
            return entry
    return (1, rng.randint(low, min(high, 127)), rng.randint(-128, 127))


def component_entries(rng, luma_denom, chroma_denom, count, bounds=None):
    """count entries of (luma, chroma flag, [Cb, Cr]); bounds holds the
    allowed weight range of each component, or None for any."""
    entries = []
    for _ in range(count):
        if bounds is None:
            luma = weight_entry(rng, luma_denom)
        else:
            luma = bounded_entry(rng, luma_denom, bounds[0][0], bounds[0][1], False)
        inferred = (0, 1 << chroma_denom, 0)
        fits = bounds is None or all(bounds[k][0] <= inferred[1] <= bounds[k][1] for k in (1, 2))
        if rng.random() < 0.25 and fits:
            chroma_flag, chroma = 0, [inferred] * 2
        elif bounds is None:
            chroma_flag, chroma = 1, [explicit_entry(rng, chroma_denom) for _ in range(2)]
        else:
            chroma_flag = 1
            chroma = [bounded_entry(rng, chroma_denom, bounds[k][0], bounds[k][1], True)
                      for k in (1, 2)]
        if luma is None or None in chroma:
            return None
        entries.append((luma, chroma_flag, chroma))
    return entries


def weight_table(rng, counts):
    """Random pred_weight_table for lists of the given sizes. Every pair of a
    list 0 and a list 1 entry keeps the sum of its derived weights, an
    inferred 2^denom included, within the limit of clause 8.4.3."""
    luma_denom = 7 if rng.random() < 0.5 else rng.randint(0, 7)
    chroma_denom = 7 if rng.random() < 0.4 else rng.randint(0, 7)
    for _ in range(1000):
        first = component_entries(rng, luma_denom, chroma_denom, counts[0])
        if len(counts) == 1:
            return luma_denom, chroma_denom, [first]
        bounds = []
        for component, denom in ((0, luma_denom), (1, chroma_denom), (2, chroma_denom)):
            weights = [e[0][1] if component == 0 else e[2][component - 1][1] for e in first]
            limit = 127 if denom == 7 else 128
            bounds.append((-128 - min(weights), limit - max(weights)))
        second = component_entries(rng, luma_denom, chroma_denom, counts[1], bounds)
        if second is not None:
            return luma_denom, chroma_denom, [first, second]
    raise RuntimeError("no weight table within the sum limit")


def write_weight_table(b, table):
    luma_denom, chroma_denom, lists = table
    b.ue(luma_denom)
    b.ue(chroma_denom)
    for entries in lists:
        for luma, chroma_flag, chroma in entries:
            b.u(1, luma[0])
            if luma[0]:
                b.se(luma[1])
                b.se(luma[2])
            b.u(1, chroma_flag)
            if chroma_flag:
                for _, weight, offset in chroma:
                    b.se(weight)
                    b.se(offset)


# ----------------------------------------------------------------------------
# Slices
# ----------------------------------------------------------------------------
class Slice:
    """Header choices of one slice."""

    def __init__(self, kind, first_mb, frame_num, poc, idr=False, ref_idc=0):
        self.kind = kind
        self.first_mb = first_mb
        self.frame_num = frame_num
        self.poc = poc
        self.idr = idr
        self.ref_idc = ref_idc
        self.direct_spatial = 1
        self.nref = [1, 1]
        self.modification = [[], []]
        self.weights = None
        self.deblock = 1
        self.mmco = []
        # written only when the PPS has redundant_pic_cnt_present_flag set
        self.redundant = None


def write_header(b, slc):
    b.ue(slc.first_mb)
    b.ue(slc.kind + 5)
    b.ue(0)                     # pic_parameter_set_id
    b.u(FRAME_NUM_BITS, slc.frame_num)
    if slc.idr:
        b.ue(0)                 # idr_pic_id
    b.u(POC_BITS, slc.poc % (1 << POC_BITS))
    if slc.redundant is not None:
        b.ue(slc.redundant)
    if slc.kind == SLICE_B:
        b.u(1, slc.direct_spatial)
    if slc.kind in (SLICE_P, SLICE_B):
        b.u(1, 1)               # num_ref_idx_active_override_flag
        b.ue(slc.nref[0] - 1)
        if slc.kind == SLICE_B:
            b.ue(slc.nref[1] - 1)
        for lst in range(2 if slc.kind == SLICE_B else 1):
            ops = slc.modification[lst]
            b.u(1, 1 if ops else 0)
            if ops:
                for idc, value in ops:
                    b.ue(idc)
                    b.ue(value)
                b.ue(3)
    if slc.weights is not None:
        write_weight_table(b, slc.weights)
    if slc.ref_idc:
        if slc.idr:
            b.u(1, 0)           # no_output_of_prior_pics_flag
            b.u(1, 0)           # long_term_reference_flag
        else:
            b.u(1, 1 if slc.mmco else 0)    # adaptive_ref_pic_marking_mode_flag
            for op, values in slc.mmco:
                b.ue(op)
                for value in values:
                    b.ue(value)
            if slc.mmco:
                b.ue(0)
    b.se(0)                     # slice_qp_delta
    b.ue(slc.deblock)           # disable_deblocking_filter_idc
    if slc.deblock != 1:
        b.se(0)
        b.se(0)


def modification_ops(pic_nums, current):
    """Operations that place the given PicNums at the head of a list."""
    ops = []
    predicted = current
    for pic_num in pic_nums:
        diff = pic_num - predicted
        ops.append((0, -diff - 1) if diff < 0 else (1, diff - 1))
        predicted = pic_num
    return ops


# ----------------------------------------------------------------------------
# MB layer
# ----------------------------------------------------------------------------
def pcm_mb(b, mb_type, frame, width, mb_x, mb_y):
    b.ue(mb_type)
    b.align_zero()
    luma, cb, cr = frame
    for row in range(16):
        for col in range(16):
            b.u(8, luma[(16 * mb_y + row) * width + 16 * mb_x + col])
    for plane in (cb, cr):
        for row in range(8):
            for col in range(8):
                b.u(8, plane[(8 * mb_y + row) * (width // 2) + 8 * mb_x + col])


def mvd(b, vector):
    b.se(vector[0])
    b.se(vector[1])


def inter_b_mb(b, rng, slc, mb_type, draw_mvd):
    """mb_type, prediction and a zero coded_block_pattern of a B MB."""
    b.ue(mb_type)
    nref = slc.nref
    if mb_type == B_8X8:
        subs = [rng.randrange(len(B_SUB)) for _ in range(4)]
        for sub in subs:
            b.ue(sub)
        for lst, skip in ((0, "L1"), (1, "L0")):
            for sub in subs:
                pred = B_SUB[sub][0]
                if pred not in ("Direct", skip):
                    b.te(rng.randrange(nref[lst]), nref[lst] - 1)
        for lst, skip in ((0, "L1"), (1, "L0")):
            for sub in subs:
                pred, parts = B_SUB[sub]
                if pred not in ("Direct", skip):
                    for _ in range(parts):
                        mvd(b, draw_mvd())
    elif mb_type != 0:
        if mb_type in (1, 2, 3):
            preds = [["L0", "L1", "Bi"][mb_type - 1]]
        else:
            preds = list(B_PAIRS[(mb_type - 4) // 2])
        for lst, skip in ((0, "L1"), (1, "L0")):
            for pred in preds:
                if pred != skip:
                    b.te(rng.randrange(nref[lst]), nref[lst] - 1)
        for lst, skip in ((0, "L1"), (1, "L0")):
            for pred in preds:
                if pred != skip:
                    mvd(b, draw_mvd())
    b.ue(0)                     # coded_block_pattern 0


def inter_p_mb(b, rng, slc, mb_type, draw_mvd):
    b.ue(mb_type)
    nref = slc.nref[0]
    if mb_type == 3:
        subs = [rng.randrange(4) for _ in range(4)]
        for sub in subs:
            b.ue(sub)
        for _ in subs:
            b.te(rng.randrange(nref), nref - 1)
        for sub in subs:
            for _ in range(P_SUB_PARTS[sub]):
                mvd(b, draw_mvd())
    else:
        parts = 1 if mb_type == 0 else 2
        for _ in range(parts):
            b.te(rng.randrange(nref), nref - 1)
        for _ in range(parts):
            mvd(b, draw_mvd())
    b.ue(0)


# ----------------------------------------------------------------------------
# Pictures
# ----------------------------------------------------------------------------
def read_frames(path, width, height):
    size = width * height * 3 // 2
    with open(path, "rb") as handle:
        raw = handle.read()
    frames = []
    for start in range(0, len(raw) - size + 1, size):
        frame = raw[start:start + size]
        luma = frame[:width * height]
        cb = frame[width * height:width * height * 5 // 4]
        cr = frame[width * height * 5 // 4:]
        frames.append((luma, cb, cr))
    return frames


def pcm_picture(frame, width_mbs, height_mbs, frame_num, poc, idr, mmco=()):
    b = Bits()
    slc = Slice(SLICE_I, 0, frame_num, poc, idr=idr, ref_idc=3)
    slc.mmco = list(mmco)
    write_header(b, slc)
    for mb in range(width_mbs * height_mbs):
        pcm_mb(b, I_PCM, frame, 16 * width_mbs, mb % width_mbs, mb // width_mbs)
    b.trailing()
    return nal(3, NAL_IDR if idr else NAL_SLICE, b.data())


def slice_runs(rng, total, width_mbs):
    """First MBs of the slices of a picture: one MB, one row or random runs."""
    style = rng.choice(["mb", "row", "random"])
    if style == "mb":
        return list(range(total))
    if style == "row":
        return list(range(0, total, width_mbs))
    starts = [0]
    while starts[-1] < total:
        starts.append(starts[-1] + rng.randint(1, 2 * width_mbs))
    return starts[:-1]


def inter_picture(rng, kind, width_mbs, height_mbs, frame_num, poc, ref_idc, refs, source,
                  options):
    """One P or B picture of inter MBs without residual. refs holds the
    PicNums of the reference pictures; options tune the MB mix."""
    total = width_mbs * height_mbs
    starts = options.get("starts") or slice_runs(rng, total, width_mbs)
    ends = starts[1:] + [total]
    deblock = options.get("deblock", rng.choice([0, 1, 1]))
    units = []
    lists_of_picture = None
    for first, end in zip(starts, ends):
        slc = Slice(kind, first, frame_num, poc, ref_idc=ref_idc)
        slc.deblock = deblock
        slc.direct_spatial = options.get("direct_spatial", rng.randint(0, 1))
        lists = 2 if kind == SLICE_B else 1
        slc.nref = [options.get("nref", rng.randint(1, len(refs))) for _ in range(lists)]
        # temporal direct needs every reference of the co-located picture in
        # list 0, so those slices keep the whole initial list 0
        temporal = kind == SLICE_B and not slc.direct_spatial
        if temporal:
            slc.nref[0] = options.get("nref", len(refs))
        for lst in range(lists):
            if temporal and lst == 0:
                continue
            if options.get("modify", True) and rng.random() < 0.4:
                order = [rng.choice(refs) for _ in range(slc.nref[lst])]
                order = [n for i, n in enumerate(order) if i == 0 or n != order[i - 1]]
                slc.modification[lst] = modification_ops(order, frame_num)
        # ffmpeg maps a co-located reference through the lists of the last
        # slice of the co-located picture, not those of the slice holding the
        # co-located MB, so every slice of a reference picture repeats the
        # lists of its first slice to keep ffmpeg's frames right
        if ref_idc:
            if lists_of_picture is None:
                lists_of_picture = (slc.direct_spatial, list(slc.nref), slc.modification)
            slc.direct_spatial, slc.nref, slc.modification = lists_of_picture
            slc.nref = list(slc.nref)
        if options.get("weights", True):
            slc.weights = weight_table(rng, slc.nref[:lists])
        b = Bits()
        write_header(b, slc)
        skip_run = 0
        for mb in range(first, end):
            mb_x, mb_y = mb % width_mbs, mb // width_mbs
            choice = options["mb"](rng, kind, mb_x, mb_y)
            if choice == "skip":
                skip_run += 1
                continue
            b.ue(skip_run)
            skip_run = 0
            draw = options.get("mvd") or (lambda: (rng.randint(-40, 40), rng.randint(-40, 40)))
            if choice == "pcm":
                pcm_mb(b, B_I_PCM if kind == SLICE_B else P_I_PCM, source,
                       16 * width_mbs, mb_x, mb_y)
            elif kind == SLICE_B:
                inter_b_mb(b, rng, slc, choice, draw)
            else:
                inter_p_mb(b, rng, slc, choice, draw)
        if skip_run:
            b.ue(skip_run)
        b.trailing()
        units.append(nal(ref_idc, NAL_SLICE, b.data()))
    return b"".join(units)


def explicit_mb(rng, kind, mb_x, mb_y):
    draw = rng.random()
    if draw < 0.06:
        return "pcm"
    if draw < 0.16:
        return "skip"
    if kind == SLICE_P:
        return rng.choice([0, 0, 1, 2, 3])
    if draw < 0.26:
        return 0
    if draw < 0.6:
        return rng.choice([1, 2, 3, 3])
    if draw < 0.85:
        return rng.randint(4, 21)
    return B_8X8


# ----------------------------------------------------------------------------
# Streams
# ----------------------------------------------------------------------------
def explicit_stream(seed, width, height, source_path):
    """I_PCM pictures at POC 0 and 16 and a weighted P picture at POC 32, then
    weighted B pictures between them; every B picture is a non-reference
    picture with random weight tables in every slice."""
    rng = random.Random(seed)
    width_mbs, height_mbs = width // 16, height // 16
    frames = read_frames(source_path, width, height)
    out = sps(width_mbs, height_mbs, 3) + pps(1, 1)
    out += pcm_picture(frames[0], width_mbs, height_mbs, 0, 0, True)
    out += pcm_picture(frames[1], width_mbs, height_mbs, 1, 16, False)
    options = {"mb": explicit_mb}
    out += inter_picture(rng, SLICE_P, width_mbs, height_mbs, 2, 32, 2, [0, 1], frames[2],
                         options)
    for poc in (8, 24, 4, 28, 12):
        out += inter_picture(rng, SLICE_B, width_mbs, height_mbs, 3, poc, 0, [0, 1, 2],
                             frames[3], options)
    return out


def explicit_ref_stream(seed, width, height, source_path):
    """As explicit_stream, with a reference B picture at POC 48 between the P
    picture at 64 and the I_PCM picture at 32, so later B pictures refer to
    it and take it as the co-located picture of temporal direct."""
    rng = random.Random(seed)
    width_mbs, height_mbs = width // 16, height // 16
    frames = read_frames(source_path, width, height)
    out = sps(width_mbs, height_mbs, 4) + pps(1, 1)
    out += pcm_picture(frames[0], width_mbs, height_mbs, 0, 0, True)
    out += pcm_picture(frames[1], width_mbs, height_mbs, 1, 32, False)
    options = {"mb": explicit_mb}
    out += inter_picture(rng, SLICE_P, width_mbs, height_mbs, 2, 64, 2, [0, 1], frames[2],
                         options)
    out += inter_picture(rng, SLICE_B, width_mbs, height_mbs, 3, 48, 1, [0, 1, 2], frames[3],
                         options)
    for poc in (40, 56, 16, 36, 60):
        out += inter_picture(rng, SLICE_B, width_mbs, height_mbs, 4, poc, 0, [0, 1, 2, 3],
                             frames[3], options)
    return out


def long_term_stream(seed, width, height, source_path, explicit):
    """The second I_PCM picture is marked long-term (operations 4 and 6), so
    the P and B pictures list it after their short-term references. Temporal
    direct from it uses the co-located vector unscaled, and implicit weights
    with it fall back to 32 and 32."""
    rng = random.Random(seed)
    width_mbs, height_mbs = width // 16, height // 16
    frames = read_frames(source_path, width, height)
    out = sps(width_mbs, height_mbs, 3) + pps(1 if explicit else 0, 1 if explicit else 2)
    out += pcm_picture(frames[0], width_mbs, height_mbs, 0, 0, True)
    out += pcm_picture(frames[1], width_mbs, height_mbs, 1, 32, False,
                       mmco=[(4, [1]), (6, [0])])
    options = {"mb": explicit_mb, "modify": False, "weights": explicit}
    out += inter_picture(rng, SLICE_P, width_mbs, height_mbs, 2, 64, 2, [0, 1], frames[2],
                         options)
    for poc in (48, 16, 40, 8, 56):
        out += inter_picture(rng, SLICE_B, width_mbs, height_mbs, 3, poc, 0, [0, 1, 2],
                             frames[3], options)
    return out


def far_mb(rng, kind, mb_x, mb_y):
    if kind == SLICE_P:
        return 0
    return [B_16X16["Bi"], B_16X16["L1"], "skip"][(mb_x + mb_y) % 3]


def far_stream(seed, width, height, source_path):
    """Vectors far below and to the right of the picture: one MB per slice,
    so every predictor is zero and each vector is exactly its difference.
    Each P picture refers to the one before it, and the B picture at POC 12
    has the second P picture as list 1 entry 0 and temporal direct MBs, so
    under frame-parallel decoding its reads wait on that picture's rows."""
    rng = random.Random(seed)
    width_mbs, height_mbs = width // 16, height // 16
    total = width_mbs * height_mbs
    frames = read_frames(source_path, width, height)
    corner = [(4 * (width + 24), 4 * (height + 40)), (32767, 32767), (4 * width + 3, 4 * height + 1),
              (8191, 8190), (4 * 2 * width + 2, 4 * 3 * height + 3)]

    # far below at any column, far right at any row, or beyond the corner, so
    # the two lists of a B MB read different edge samples
    def draw():
        kind = rng.random()
        if kind < 0.3:
            return corner[rng.randrange(len(corner))]
        if kind < 0.65:
            return (rng.randint(-4 * width, 4 * width),
                    rng.choice([4 * (height + 40) + rng.randint(0, 3), 32767, 8190]))
        return (rng.choice([4 * (width + 24) + rng.randint(0, 3), 32767]),
                rng.randint(-4 * height, 4 * height))

    out = sps(width_mbs, height_mbs, 2) + pps(0, 0)
    out += pcm_picture(frames[0], width_mbs, height_mbs, 0, 0, True)
    options = {"mb": far_mb, "starts": list(range(total)), "weights": False, "modify": False,
               "mvd": draw, "nref": 1, "deblock": 1, "direct_spatial": 0}
    out += inter_picture(rng, SLICE_P, width_mbs, height_mbs, 1, 8, 2, [0], frames[1], options)
    out += inter_picture(rng, SLICE_P, width_mbs, height_mbs, 2, 16, 2, [1], frames[1], options)
    out += inter_picture(rng, SLICE_B, width_mbs, height_mbs, 3, 12, 0, [1, 2], frames[2],
                         options)
    return out


def fence_mb(rng, kind, mb_x, mb_y):
    return 3 if kind == SLICE_P else "skip"


def colfence_stream(seed, width, height, source_path):
    """A P picture of P_8x8 MBs with small vectors, then two B pictures of
    B_Skip MBs only, temporal then spatial direct, whose list 1 entry 0 is
    that P picture. Under frame-parallel decoding the B pictures read its
    motion records and rows while it is still being decoded."""
    rng = random.Random(seed)
    width_mbs, height_mbs = width // 16, height // 16
    frames = read_frames(source_path, width, height)
    out = sps(width_mbs, height_mbs, 2) + pps(0, 0)
    out += pcm_picture(frames[0], width_mbs, height_mbs, 0, 0, True)
    options = {"mb": fence_mb, "starts": list(range(0, width_mbs * height_mbs, width_mbs)),
               "weights": False, "modify": False, "nref": 1, "deblock": 0,
               "mvd": lambda: (rng.randint(-6, 6), rng.randint(-6, 6))}
    out += inter_picture(rng, SLICE_P, width_mbs, height_mbs, 1, 8, 2, [0], frames[1], options)
    for poc, spatial in ((4, 0), (6, 1)):
        options["direct_spatial"] = spatial
        out += inter_picture(rng, SLICE_B, width_mbs, height_mbs, 2, poc, 0, [0, 1], frames[2],
                             options)
    return out


def pcm_copy_slice(sps_fields, pps_fields, header, frame):
    """An I slice of I_PCM MBs holding a frame, in place of a picture whose
    slices are lost: same NAL header, frame_num and POC, marking by the
    sliding window and the deblocking filter off."""
    if header["mmco"] is not None or header["idr"]:
        raise ValueError("the replaced picture must be a non-IDR sliding-window picture")
    if sps_fields["poc_type"] != 0:
        raise ValueError("the replaced picture must use POC type 0")
    width_mbs, height_mbs = sps_fields["width_mbs"], sps_fields["height_mbs"]
    b = Bits()
    b.ue(0)                     # first_mb_in_slice
    b.ue(SLICE_I + 5)
    b.ue(pps_fields["pps_id"])
    b.u(sps_fields["log2_max_frame_num"], header["frame_num"])
    b.u(sps_fields["log2_max_poc_lsb"], header["poc_lsb"])
    if pps_fields["bottom_field_poc_present"]:
        b.se(header["delta_poc_bottom"])
    if pps_fields["redundant_pic_cnt_present"]:
        b.ue(0)
    if header["nal_ref_idc"]:
        b.u(1, 0)               # adaptive_ref_pic_marking_mode_flag
    b.se(0)                     # slice_qp_delta
    if pps_fields["deblocking_control_present"]:
        b.ue(1)
    for mb in range(width_mbs * height_mbs):
        pcm_mb(b, I_PCM, frame, 16 * width_mbs, mb % width_mbs, mb // width_mbs)
    b.trailing()
    return nal(header["nal_ref_idc"], NAL_SLICE, b.data())


def repair_stream(number, width, height, source_path):
    """The source case's stream with picture number replaced by an I_PCM copy
    of the picture displayed first, which is the latest short-term reference
    of that picture when it is the first after an IDR picture. This is what a
    decoder that conceals the lost picture by copying that reference decodes,
    with intra motion for later co-located reads."""
    import h264
    import host
    with open(source_path[:-len(".yuv")] + ".264", "rb") as handle:
        data = handle.read()
    pictures = host.read_stream(data)
    target = pictures[number]
    if number != 1 or not pictures[0].slices[0]["idr"]:
        raise ValueError("the replaced picture must follow the IDR picture")
    frames = read_frames(source_path, width, height)
    replacement = pcm_copy_slice(target.sps, target.pps, target.slices[0], frames[0])
    lost = set(s["nal"] for s in target.slices)
    out = bytearray()
    placed = False
    for _, _, payload in h264.split_annexb(data):
        unit = b"\x00\x00\x00\x01" + payload
        if unit in lost:
            if not placed:
                out += replacement
                placed = True
            continue
        out += unit
    return bytes(out)


# ----------------------------------------------------------------------------
# Syntax cases: fixed MB types and redundant slices
# ----------------------------------------------------------------------------
def p_mb(b, mb_type, refs, vectors, nref):
    """A P MB of the given partitions, each with its ref_idx and difference."""
    b.ue(mb_type)
    for ref in refs:
        b.te(ref, nref - 1)
    for vector in vectors:
        mvd(b, vector)
    b.ue(0)


def b8x8_mb(b, subs, vectors):
    """B_8x8 of direct and B_L0_8x8 sub-MBs with a one-entry list 0 and
    list 1, so no ref_idx is written; one difference per L0 sub-MB."""
    b.ue(B_8X8)
    for sub in subs:
        b.ue(sub)
    for vector in vectors:
        mvd(b, vector)
    b.ue(0)


def one_mb_slice(slc, write_mb, ref_idc, nal_type=NAL_SLICE):
    b = Bits()
    write_header(b, slc)
    b.ue(0)                     # mb_skip_run
    write_mb(b)
    b.trailing()
    return nal(ref_idc, nal_type, b.data())


# 16x8 P MB of the co-located picture, top half from list 0 entry 1 and
# bottom half from entry 0; the bottom vector is scaled to whole samples
COL_TOP = (6, 2)
COL_BOTTOM = (8, -16)
B_L0_8X8 = 1
B_DIRECT_8X8 = 0


def colocated_stream(frames, direct, b_reference):
    """One-MB pictures I0 (POC 0), P1 (POC 2) from I0, P2 (POC 4) with a
    16x8 MB from I0 over P1, and a temporal direct B picture at POC 3 whose
    B_8x8 MB has direct sub-MBs at the quadrants listed in direct and
    B_L0_8x8 elsewhere. Two reference frames, so the sliding window drops
    I0 before the B picture and its list 0 is [P1]. A reference B picture
    is followed by a P picture that reads it."""
    out = sps(1, 1, 2) + pps(0, 0)
    out += pcm_picture(frames[0], 1, 1, 0, 0, True)
    first = Slice(SLICE_P, 0, 1, 2, ref_idc=2)
    out += one_mb_slice(first, lambda b: p_mb(b, 0, [0], [(5, -7)], 1), 2)
    second = Slice(SLICE_P, 0, 2, 4, ref_idc=2)
    second.nref = [2]
    out += one_mb_slice(second, lambda b: p_mb(b, 1, [1, 0], [COL_TOP, COL_BOTTOM], 2), 2)
    ref_idc = 1 if b_reference else 0
    bipred = Slice(SLICE_B, 0, 3, 3, ref_idc=ref_idc)
    bipred.direct_spatial = 0
    subs = [B_DIRECT_8X8 if quadrant in direct else B_L0_8X8 for quadrant in range(4)]
    vectors = [(3, -5), (-6, 2), (1, 7), (-2, -3)]
    vectors = [v for quadrant, v in enumerate(vectors) if quadrant not in direct]
    out += one_mb_slice(bipred, lambda b: b8x8_mb(b, subs, vectors), ref_idc)
    if b_reference:
        last = Slice(SLICE_P, 0, 4, 6, ref_idc=2)
        out += one_mb_slice(last, lambda b: p_mb(b, 0, [0], [(3, 2)], 1), 2)
    return out


def pcm_slice(frame, width_mbs, first, count, frame_num, poc, idr, redundant, nal_type=None):
    b = Bits()
    slc = Slice(SLICE_I, first, frame_num, poc, idr=idr, ref_idc=3)
    slc.redundant = redundant
    write_header(b, slc)
    for mb in range(first, first + count):
        pcm_mb(b, I_PCM, frame, 16 * width_mbs, mb % width_mbs, mb // width_mbs)
    b.trailing()
    if nal_type is None:
        nal_type = NAL_IDR if idr else NAL_SLICE
    return nal(3, nal_type, b.data())


def p_copy_slice(first, count, frame_num, poc, redundant, vector=(0, 0)):
    """P_L0_16x16 MBs from list 0 entry 0, the first with the given
    difference and the rest with none."""
    b = Bits()
    slc = Slice(SLICE_P, first, frame_num, poc, ref_idc=2)
    slc.redundant = redundant
    write_header(b, slc)
    for index in range(count):
        b.ue(0)
        p_mb(b, 0, [0], [vector if index == 0 else (0, 0)], 1)
    b.trailing()
    return nal(2, NAL_SLICE, b.data())


def redundant_units(frames):
    """Pictures of two MBs as lists of (redundant_pic_cnt, NAL unit), in
    stream order. Every redundant slice holds other samples or vectors than
    the primary slices, and several would fail a header check as a primary
    slice."""
    pictures = []
    # IDR with a redundant copy of its one slice
    pictures.append([(0, pcm_slice(frames[0], 2, 0, 2, 0, 0, True, 0)),
                     (1, pcm_slice(frames[3], 2, 0, 2, 0, 0, True, 1))])
    # two slices with a redundant slice between them
    pictures.append([(0, pcm_slice(frames[1], 2, 0, 1, 1, 2, False, 0)),
                     (1, pcm_slice(frames[3], 2, 0, 2, 1, 2, False, 1)),
                     (0, pcm_slice(frames[1], 2, 1, 1, 1, 2, False, 0))])
    # a P picture, then redundant slices starting past the picture, at an MB
    # already decoded and at the last MB
    pictures.append([(0, p_copy_slice(0, 2, 2, 4, 0, (5, -3))),
                     (1, p_copy_slice(7, 1, 2, 4, 1, (-9, 4))),
                     (2, p_copy_slice(0, 1, 2, 4, 2, (12, 1))),
                     (1, p_copy_slice(1, 1, 2, 4, 1, (-2, 8)))])
    # a redundant slice ahead of the primary one, and one naming MB 70000
    pictures.append([(1, p_copy_slice(0, 2, 3, 6, 1, (4, 4))),
                     (0, p_copy_slice(0, 2, 3, 6, 0, (-3, 6))),
                     (1, p_copy_slice(70000, 1, 3, 6, 1, (0, 0)))])
    return pictures


def redundant_stream(frames, keep_redundant=True):
    out = sps(2, 1, 2) + pps(0, 0, redundant=1)
    for units in redundant_units(frames):
        out += b"".join(data for count, data in units if keep_redundant or count == 0)
    return out


KINDS = {"explicit": explicit_stream, "explicit_ref": explicit_ref_stream,
         "long_term_explicit": lambda *a: long_term_stream(*a, explicit=True),
         "long_term_implicit": lambda *a: long_term_stream(*a, explicit=False), "far": far_stream, "colfence": colfence_stream,
         "repair": repair_stream}


def main():
    kind, seed, width, height, source, path = sys.argv[1:7]
    data = KINDS[kind](int(seed), int(width), int(height), source)
    with open(path, "wb") as handle:
        handle.write(data)
    return 0


if __name__ == "__main__":
    sys.exit(main())
