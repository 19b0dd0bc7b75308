# ============================================================================
# h264_bits.py : bit writer, parameter sets and slice headers
# ============================================================================
"""Bit writing with Exp-Golomb codes (H.264 clause 9.1) and the few parameter
set and slice header fields needed to wrap model slice data into a stream
that ffmpeg decodes (clause 7.3.2 and 7.3.3)."""


class BitWriter:
    def __init__(self):
        self.bits = []

    def put(self, value, n):
        for k in range(n - 1, -1, -1):
            self.bits.append((value >> k) & 1)

    def ue(self, v):
        n = (v + 1).bit_length()
        self.put(0, n - 1)
        self.put(v + 1, n)

    def se(self, v):
        self.ue(2 * v - 1 if v > 0 else -2 * v)

    def te(self, v, rng):
        if rng == 1:
            self.put(1 - v, 1)
        else:
            self.ue(v)

    def trailing(self):
        self.bits.append(1)
        while len(self.bits) % 8:
            self.bits.append(0)

    def align_ones(self):
        while len(self.bits) % 8:
            self.bits.append(1)

    def tobytes(self):
        out = bytearray()
        for i in range(0, len(self.bits), 8):
            v = 0
            for b in self.bits[i:i + 8]:
                v = (v << 1) | b
            v <<= 8 - len(self.bits[i:i + 8])
            out.append(v)
        return bytes(out)

    def __len__(self):
        return len(self.bits)


def nal(nal_type, ref_idc, rbsp):
    out = bytearray(b"\x00\x00\x00\x01")
    out.append((ref_idc << 5) | nal_type)
    zeros = 0
    for b in rbsp:
        if zeros >= 2 and b <= 3:
            out.append(3)
            zeros = 0
        out.append(b)
        zeros = zeros + 1 if b == 0 else 0
    return bytes(out)


def sps(width, height, d8x8, num_ref_frames=4):
    w = BitWriter()
    w.put(100, 8)        # profile_idc High
    w.put(0, 8)
    w.put(40, 8)         # level_idc
    w.ue(0)              # seq_parameter_set_id
    w.ue(1)              # chroma_format_idc
    w.ue(0)
    w.ue(0)
    w.put(0, 1)          # qpprime_y_zero_transform_bypass_flag
    w.put(0, 1)          # seq_scaling_matrix_present_flag
    w.ue(0)              # log2_max_frame_num_minus4
    w.ue(0)              # pic_order_cnt_type
    w.ue(4)              # log2_max_pic_order_cnt_lsb_minus4
    w.ue(num_ref_frames)
    w.put(0, 1)
    w.ue(width - 1)
    w.ue(height - 1)
    w.put(1, 1)          # frame_mbs_only_flag
    w.put(d8x8, 1)
    w.put(0, 1)          # frame_cropping_flag
    w.put(0, 1)          # vui_parameters_present_flag
    w.trailing()
    return nal(7, 3, w.tobytes())


def pps(cabac, t8x8, cip):
    w = BitWriter()
    w.ue(0)
    w.ue(0)
    w.put(cabac, 1)
    w.put(0, 1)
    w.ue(0)              # num_slice_groups_minus1
    w.ue(0)
    w.ue(0)
    w.put(0, 1)          # weighted_pred_flag
    w.put(0, 2)          # weighted_bipred_idc
    w.se(0)              # pic_init_qp_minus26
    w.se(0)
    w.se(0)              # chroma_qp_index_offset
    w.put(1, 1)          # deblocking_filter_control_present_flag
    w.put(cip, 1)
    w.put(0, 1)          # redundant_pic_cnt_present_flag
    w.put(t8x8, 1)
    w.put(0, 1)          # pic_scaling_matrix_present_flag
    w.se(0)
    w.trailing()
    return nal(8, 3, w.tobytes())


def slice_header(sp, frame_num, poc_lsb, idr, ref_idc, cabac):
    """Returns a BitWriter holding the slice header (and, for CABAC, the
    cabac_alignment_one_bits)."""
    w = BitWriter()
    w.ue(sp["first"])
    w.ue({0: 0, 1: 1, 2: 2}[sp["type"]])
    w.ue(0)
    w.put(frame_num, 4)
    if idr:
        w.ue(0)
    w.put(poc_lsb, 8)
    if sp["type"] == 1:
        w.put(sp["dspatial"], 1)
    if sp["type"] != 2:
        w.put(1, 1)      # num_ref_idx_active_override_flag
        w.ue(sp["nref0"])
        if sp["type"] == 1:
            w.ue(sp["nref1"])
        w.put(0, 1)      # ref_pic_list_modification_flag_l0
        if sp["type"] == 1:
            w.put(0, 1)
    if ref_idc:
        if idr:
            w.put(0, 1)
            w.put(0, 1)
        else:
            w.put(0, 1)  # adaptive_ref_pic_marking_mode_flag
    if cabac and sp["type"] != 2:
        w.ue(sp["idc"])
    w.se(sp["qp"] - 26)
    w.ue(1)              # disable_deblocking_filter_idc
    if cabac:
        w.align_ones()
    return w
