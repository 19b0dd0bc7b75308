# ============================================================================
# h264.py : Annex B, parameter set and slice header parsing
# ============================================================================
"""Syntax parsing of the host side of H.264: NAL units, SPS, PPS and slice
headers, as far as the host driver needs them (frame coding only)."""

# ----------------------------------------------------------------------------
# Default scaling lists, zigzag order
# ----------------------------------------------------------------------------
DEFAULT_4X4_INTRA = [6, 13, 13, 20, 20, 20, 28, 28, 28, 28, 32, 32, 32, 37, 37, 42]
DEFAULT_4X4_INTER = [10, 14, 14, 20, 20, 20, 24, 24, 24, 24, 27, 27, 27, 30, 30, 34]
DEFAULT_8X8_INTRA = [
    6, 10, 10, 13, 11, 13, 16, 16, 16, 16, 18, 18, 18, 18, 18, 23,
    23, 23, 23, 23, 23, 25, 25, 25, 25, 25, 25, 25, 27, 27, 27, 27,
    27, 27, 27, 27, 29, 29, 29, 29, 29, 29, 29, 31, 31, 31, 31, 31,
    31, 33, 33, 33, 33, 33, 36, 36, 36, 36, 38, 38, 38, 40, 40, 42]
DEFAULT_8X8_INTER = [
    9, 13, 13, 15, 13, 15, 17, 17, 17, 17, 19, 19, 19, 19, 19, 21,
    21, 21, 21, 21, 21, 22, 22, 22, 22, 22, 22, 22, 24, 24, 24, 24,
    24, 24, 24, 24, 25, 25, 25, 25, 25, 25, 25, 27, 27, 27, 27, 27,
    27, 28, 28, 28, 28, 28, 30, 30, 30, 30, 32, 32, 32, 33, 33, 35]
FLAT_4X4 = [16] * 16
FLAT_8X8 = [16] * 64

SLICE_P, SLICE_B, SLICE_I, SLICE_SP, SLICE_SI = 0, 1, 2, 3, 4
HIGH_PROFILES = (100, 110, 122, 244, 44, 83, 86, 118, 128, 138, 139, 134, 135)


class SyntaxError_(Exception):
    """A stream that the parser cannot follow."""


# ----------------------------------------------------------------------------
# NAL units
# ----------------------------------------------------------------------------
def split_annexb(data):
    """NAL units of an Annex B stream as (start code offset, end offset, payload).

    The payload is the NAL unit without its start code, with trailing zero
    bytes removed."""
    positions = []
    index = 0
    length = len(data)
    while True:
        index = data.find(b"\x00\x00\x01", index)
        if index < 0:
            break
        start = index - 1 if index > 0 and data[index - 1] == 0 else index
        positions.append((start, index + 3))
        index += 3
    units = []
    for number, (start, body) in enumerate(positions):
        end = positions[number + 1][0] if number + 1 < len(positions) else length
        payload = data[body:end]
        while payload.endswith(b"\x00"):
            payload = payload[:-1]
        units.append((start, end, payload))
    return units


def unescape(payload):
    """RBSP of a NAL unit payload, emulation prevention bytes removed."""
    out = bytearray()
    zeros = 0
    for byte in payload:
        if zeros >= 2 and byte == 3:
            zeros = 0
            continue
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(out)


def escape(rbsp):
    """NAL payload from an RBSP, emulation prevention bytes inserted."""
    out = bytearray()
    zeros = 0
    for byte in rbsp:
        if zeros >= 2 and byte <= 3:
            out.append(3)
            zeros = 0
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(out)


# ----------------------------------------------------------------------------
# Bit reader
# ----------------------------------------------------------------------------
class BitReader:
    def __init__(self, rbsp):
        self.data = rbsp
        self.pos = 0
        self.bits = len(rbsp) * 8

    def u(self, count):
        value = 0
        for _ in range(count):
            if self.pos >= self.bits:
                raise SyntaxError_("read past the end of the RBSP")
            byte = self.data[self.pos >> 3]
            value = (value << 1) | ((byte >> (7 - (self.pos & 7))) & 1)
            self.pos += 1
        return value

    def ue(self):
        zeros = 0
        while self.u(1) == 0:
            zeros += 1
            if zeros > 31:
                raise SyntaxError_("Exp-Golomb code longer than 32 bits")
        return (1 << zeros) - 1 + self.u(zeros)

    def se(self):
        code = self.ue()
        return (code + 1) >> 1 if code & 1 else -(code >> 1)

    def more_rbsp_data(self):
        # the last set bit of the RBSP is the stop bit
        last = self.bits - 1
        while last >= 0 and not (self.data[last >> 3] >> (7 - (last & 7))) & 1:
            last -= 1
        return self.pos < last


def bit_writer():
    """Small writer for building test headers: returns (put, ue, se, finish)."""
    bits = []

    def put(value, count):
        for shift in range(count - 1, -1, -1):
            bits.append((value >> shift) & 1)

    def ue(value):
        code = value + 1
        length = code.bit_length()
        put(0, length - 1)
        put(code, length)

    def se(value):
        ue(2 * value - 1 if value > 0 else -2 * value)

    def finish():
        out = bits + [1]
        while len(out) % 8:
            out.append(0)
        return bytes(int("".join(map(str, out[i:i + 8])), 2) for i in range(0, len(out), 8))

    return put, ue, se, finish


# ----------------------------------------------------------------------------
# Scaling lists
# ----------------------------------------------------------------------------
def read_scaling_list(reader, size):
    """(list, use_default) in zigzag order."""
    values = []
    last = 8
    next_scale = 8
    use_default = False
    for index in range(size):
        if next_scale != 0:
            delta = reader.se()
            next_scale = (last + delta + 256) % 256
            use_default = index == 0 and next_scale == 0
        values.append(last if next_scale == 0 else next_scale)
        last = values[-1]
    return values, use_default


def default_list(index):
    return [DEFAULT_4X4_INTRA, DEFAULT_4X4_INTRA, DEFAULT_4X4_INTRA,
            DEFAULT_4X4_INTER, DEFAULT_4X4_INTER, DEFAULT_4X4_INTER,
            DEFAULT_8X8_INTRA, DEFAULT_8X8_INTER][index]


def read_matrix(reader, count, fallback):
    """Eight lists with fall-back rule applied; fallback(i) gives the list
    used when list i (0, 3, 6 or 7) is absent."""
    lists = [None] * 8
    for index in range(8):
        present = reader.u(1) if index < count else 0
        if present:
            values, use_default = read_scaling_list(reader, 16 if index < 6 else 64)
            lists[index] = list(default_list(index)) if use_default else values
        elif index in (0, 3, 6, 7):
            lists[index] = list(fallback(index))
        else:
            lists[index] = list(lists[index - 1])
    return lists


# ----------------------------------------------------------------------------
# Parameter sets
# ----------------------------------------------------------------------------
def parse_sps(rbsp):
    reader = BitReader(rbsp)
    sps = {"profile_idc": reader.u(8), "constraints": reader.u(8), "level_idc": reader.u(8)}
    sps["sps_id"] = reader.ue()
    sps["chroma_format_idc"] = 1
    sps["bit_depth_luma"] = 8
    sps["bit_depth_chroma"] = 8
    sps["scaling_present"] = 0
    sps["scaling"] = [list(FLAT_4X4)] * 6 + [list(FLAT_8X8)] * 2
    if sps["profile_idc"] in HIGH_PROFILES:
        sps["chroma_format_idc"] = reader.ue()
        if sps["chroma_format_idc"] == 3:
            sps["separate_colour_plane"] = reader.u(1)
        sps["bit_depth_luma"] = reader.ue() + 8
        sps["bit_depth_chroma"] = reader.ue() + 8
        sps["transform_bypass"] = reader.u(1)
        sps["scaling_present"] = reader.u(1)
        if sps["scaling_present"]:
            count = 8 if sps["chroma_format_idc"] != 3 else 12
            sps["scaling"] = read_matrix(reader, min(count, 8), default_list)
    sps["log2_max_frame_num"] = reader.ue() + 4
    sps["poc_type"] = reader.ue()
    sps["log2_max_poc_lsb"] = 0
    sps["delta_pic_order_always_zero"] = 0
    sps["offset_for_non_ref_pic"] = 0
    sps["offset_for_top_to_bottom_field"] = 0
    sps["offset_for_ref_frame"] = []
    if sps["poc_type"] == 0:
        sps["log2_max_poc_lsb"] = reader.ue() + 4
    elif sps["poc_type"] == 1:
        sps["delta_pic_order_always_zero"] = reader.u(1)
        sps["offset_for_non_ref_pic"] = reader.se()
        sps["offset_for_top_to_bottom_field"] = reader.se()
        cycle = reader.ue()
        sps["offset_for_ref_frame"] = [reader.se() for _ in range(cycle)]
    sps["max_num_ref_frames"] = reader.ue()
    sps["gaps_allowed"] = reader.u(1)
    sps["width_mbs"] = reader.ue() + 1
    sps["height_map_units"] = reader.ue() + 1
    sps["frame_mbs_only"] = reader.u(1)
    sps["mbaff"] = 0 if sps["frame_mbs_only"] else reader.u(1)
    sps["height_mbs"] = sps["height_map_units"] * (2 - sps["frame_mbs_only"])
    sps["direct_8x8_inference"] = reader.u(1)
    sps["cropping"] = reader.u(1)
    sps["crop"] = [reader.ue() for _ in range(4)] if sps["cropping"] else [0, 0, 0, 0]
    return sps


def parse_pps(rbsp, sps_table):
    reader = BitReader(rbsp)
    pps = {"pps_id": reader.ue(), "sps_id": reader.ue()}
    sps = sps_table[pps["sps_id"]]
    pps["cabac"] = reader.u(1)
    pps["bottom_field_poc_present"] = reader.u(1)
    pps["num_slice_groups"] = reader.ue() + 1
    if pps["num_slice_groups"] > 1:
        raise SyntaxError_("slice groups are not a High Profile feature")
    pps["nref0_default"] = reader.ue()
    pps["nref1_default"] = reader.ue()
    pps["weighted_pred"] = reader.u(1)
    pps["weighted_bipred_idc"] = reader.u(2)
    pps["init_qp"] = 26 + reader.se()
    pps["init_qs"] = 26 + reader.se()
    pps["chroma_qp_offset"] = reader.se()
    pps["deblocking_control_present"] = reader.u(1)
    pps["constrained_intra_pred"] = reader.u(1)
    pps["redundant_pic_cnt_present"] = reader.u(1)
    pps["transform_8x8_mode"] = 0
    pps["scaling_present"] = 0
    pps["second_chroma_qp_offset"] = pps["chroma_qp_offset"]
    if reader.more_rbsp_data():
        pps["transform_8x8_mode"] = reader.u(1)
        pps["scaling_present"] = reader.u(1)
        if pps["scaling_present"]:
            count = 6 + (2 if sps["chroma_format_idc"] != 3 else 6) * pps["transform_8x8_mode"]
            if sps["scaling_present"]:
                fallback = lambda index: sps["scaling"][index]      # rule B
            else:
                fallback = default_list                             # rule A
            pps["scaling"] = read_matrix(reader, min(count, 8), fallback)
        pps["second_chroma_qp_offset"] = reader.se()
    return pps


def final_scaling(sps, pps):
    """Six 4x4 and two 8x8 lists in force for a picture, zigzag order."""
    if pps["scaling_present"]:
        return pps["scaling"]
    return sps["scaling"]


# ----------------------------------------------------------------------------
# Slice header
# ----------------------------------------------------------------------------
def parse_slice_header(payload, sps_table, pps_table):
    header = payload[0]
    rbsp = unescape(payload[1:])
    reader = BitReader(rbsp)
    slc = {"nal_ref_idc": (header >> 5) & 3, "nal_type": header & 31}
    slc["idr"] = slc["nal_type"] == 5
    slc["first_mb"] = reader.ue()
    slc["slice_type_raw"] = reader.ue()
    slc["slice_type"] = slc["slice_type_raw"] % 5
    slc["pps_id"] = reader.ue()
    pps = pps_table[slc["pps_id"]]
    sps = sps_table[pps["sps_id"]]
    slc["frame_num"] = reader.u(sps["log2_max_frame_num"])
    if not sps["frame_mbs_only"]:
        if reader.u(1):
            raise SyntaxError_("field pictures are not supported")
    slc["idr_pic_id"] = reader.ue() if slc["idr"] else 0
    slc["poc_lsb"] = 0
    slc["delta_poc_bottom"] = 0
    slc["delta_poc"] = [0, 0]
    if sps["poc_type"] == 0:
        slc["poc_lsb"] = reader.u(sps["log2_max_poc_lsb"])
        if pps["bottom_field_poc_present"]:
            slc["delta_poc_bottom"] = reader.se()
    elif sps["poc_type"] == 1 and not sps["delta_pic_order_always_zero"]:
        slc["delta_poc"][0] = reader.se()
        if pps["bottom_field_poc_present"]:
            slc["delta_poc"][1] = reader.se()
    slc["redundant_pic_cnt"] = reader.ue() if pps["redundant_pic_cnt_present"] else 0
    stype = slc["slice_type"]
    slc["direct_spatial"] = reader.u(1) if stype == SLICE_B else 0
    slc["nref0"] = pps["nref0_default"]
    slc["nref1"] = pps["nref1_default"]
    if stype in (SLICE_P, SLICE_SP, SLICE_B):
        if reader.u(1):
            slc["nref0"] = reader.ue()
            if stype == SLICE_B:
                slc["nref1"] = reader.ue()

    # reference list modification
    slc["modification"] = [[], []]
    for lst in (0, 1):
        if (lst == 0 and stype in (SLICE_I, SLICE_SI)) or (lst == 1 and stype != SLICE_B):
            continue
        if reader.u(1):
            while True:
                idc = reader.ue()
                if idc == 3:
                    break
                if idc > 3:
                    raise SyntaxError_("modification_of_pic_nums_idc out of range")
                slc["modification"][lst].append((idc, reader.ue()))

    # prediction weight table
    slc["weights"] = None
    if (pps["weighted_pred"] and stype in (SLICE_P, SLICE_SP)) or \
            (pps["weighted_bipred_idc"] == 1 and stype == SLICE_B):
        table = {"luma_denom": reader.ue(), "chroma_denom": 0, "lists": [[], []]}
        if sps["chroma_format_idc"] != 0:
            table["chroma_denom"] = reader.ue()
        for lst, count in ((0, slc["nref0"] + 1), (1, slc["nref1"] + 1)):
            if lst == 1 and stype != SLICE_B:
                break
            for _ in range(count):
                entry = [1 << table["luma_denom"], 0,
                         1 << table["chroma_denom"], 0, 1 << table["chroma_denom"], 0]
                if reader.u(1):
                    entry[0] = reader.se()
                    entry[1] = reader.se()
                if sps["chroma_format_idc"] != 0 and reader.u(1):
                    entry[2:6] = [reader.se() for _ in range(4)]
                table["lists"][lst].append(entry)
        slc["weights"] = table

    # reference picture marking
    slc["no_output_prior"] = 0
    slc["long_term_reference"] = 0
    slc["mmco"] = None
    if slc["nal_ref_idc"]:
        if slc["idr"]:
            slc["no_output_prior"] = reader.u(1)
            slc["long_term_reference"] = reader.u(1)
        elif reader.u(1):
            ops = []
            while True:
                op = reader.ue()
                if op == 0:
                    break
                if op > 6:
                    raise SyntaxError_("memory_management_control_operation out of range")
                args = {}
                if op in (1, 3):
                    args["diff"] = reader.ue() + 1
                if op == 2:
                    args["long_term_pic_num"] = reader.ue()
                if op in (3, 6):
                    args["long_term_frame_idx"] = reader.ue()
                if op == 4:
                    args["max_long_term_frame_idx_plus1"] = reader.ue()
                ops.append((op, args))
            slc["mmco"] = ops

    slc["cabac_init_idc"] = reader.ue() if pps["cabac"] and stype not in (SLICE_I, SLICE_SI) else 0
    slc["qp"] = pps["init_qp"] + reader.se()
    if stype in (SLICE_SP, SLICE_SI):
        raise SyntaxError_("SP and SI slices are not High Profile")
    slc["disable_deblocking"] = 0
    slc["alpha_offset"] = 0
    slc["beta_offset"] = 0
    if pps["deblocking_control_present"]:
        slc["disable_deblocking"] = reader.ue()
        if slc["disable_deblocking"] != 1:
            slc["alpha_offset"] = reader.se() * 2
            slc["beta_offset"] = reader.se() * 2
    slc["header_bits"] = reader.pos + 8
    return slc
