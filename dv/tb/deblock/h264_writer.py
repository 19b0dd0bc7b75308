# ============================================================================
# h264_writer.py : small CAVLC stream writer for the model cross-checks
# ============================================================================
# Writes just the syntax the cross-checks need: SPS and PPS of the High
# profile, I_PCM MBs, P MBs of every partition with 8x8 sub-MBs, and residual
# blocks of at most one trailing-one coefficient.


class Bits:
    def __init__(self):
        self.bits = []

    def u(self, count, value):
        for i in range(count - 1, -1, -1):
            self.bits.append((value >> i) & 1)

    def ue(self, value):
        value += 1
        length = value.bit_length()
        self.u(length - 1, 0)
        self.u(length, value)

    def se(self, value):
        self.ue(2 * value - 1 if value > 0 else -2 * value)

    def align(self):
        while len(self.bits) % 8:
            self.bits.append(0)

    def trailing(self):
        self.bits.append(1)
        self.align()

    def data(self):
        out = bytearray()
        for i in range(0, len(self.bits), 8):
            byte = 0
            for bit in self.bits[i:i + 8]:
                byte = byte << 1 | bit
            out.append(byte)
        return bytes(out)


def nal(ref_idc, nal_type, rbsp):
    """Annex B NAL unit with emulation prevention."""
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


def sps(width_mbs, height_mbs, num_ref_frames):
    b = Bits()
    b.u(8, 100)           # profile_idc
    b.u(8, 0)
    b.u(8, 51)            # level_idc
    b.ue(0)               # seq_parameter_set_id
    b.ue(1)               # chroma_format_idc
    b.ue(0)
    b.ue(0)
    b.u(1, 0)
    b.u(1, 0)             # seq_scaling_matrix_present_flag
    b.ue(0)               # log2_max_frame_num_minus4
    b.ue(2)               # pic_order_cnt_type
    b.ue(num_ref_frames)
    b.u(1, 0)
    b.ue(width_mbs - 1)
    b.ue(height_mbs - 1)
    b.u(1, 1)             # frame_mbs_only_flag
    b.u(1, 1)             # direct_8x8_inference_flag
    b.u(1, 0)             # frame_cropping_flag
    b.u(1, 0)             # vui_parameters_present_flag
    b.trailing()
    return nal(3, 7, b.data())


def pps(cqp_offset, cqp_offset2):
    b = Bits()
    b.ue(0)
    b.ue(0)
    b.u(1, 0)             # entropy_coding_mode_flag
    b.u(1, 0)
    b.ue(0)               # num_slice_groups_minus1
    b.ue(0)               # num_ref_idx_l0_default_active_minus1
    b.ue(0)
    b.u(1, 0)             # weighted_pred_flag
    b.u(2, 0)             # weighted_bipred_idc
    b.se(0)               # pic_init_qp_minus26
    b.se(0)
    b.se(cqp_offset)
    b.u(1, 1)             # deblocking_filter_control_present_flag
    b.u(1, 0)
    b.u(1, 0)
    b.u(1, 1)             # transform_8x8_mode_flag
    b.u(1, 0)
    b.se(cqp_offset2)
    b.trailing()
    return nal(3, 8, b.data())


def slice_header(b, first_mb, slice_type, frame_num, idr, qp, idc, alpha=0, beta=0,
                 num_ref=1):
    b.ue(first_mb)
    b.ue(slice_type)
    b.ue(0)
    b.u(4, frame_num)
    if idr:
        b.ue(0)
    if slice_type % 5 == 0:
        b.u(1, 1)         # num_ref_idx_active_override_flag
        b.ue(num_ref - 1)
        b.u(1, 0)         # ref_pic_list_modification_flag_l0
    if idr:
        b.u(1, 0)
        b.u(1, 0)
    else:
        b.u(1, 0)         # adaptive_ref_pic_marking_mode_flag
    b.se(qp - 26)
    b.ue(idc)
    if idc != 1:
        b.se(alpha)
        b.se(beta)


def pcm_mb(b, planes, in_p_slice):
    b.ue(30 if in_p_slice else 25)
    b.align()
    for plane in planes:
        for value in plane.reshape(-1):
            b.u(8, int(value))


# Table 9-4, coded_block_pattern of inter MBs by codeNum
INTER_CBP = [0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13, 14, 6, 9, 31, 35, 37,
             42, 44, 33, 34, 36, 40, 39, 43, 45, 46, 17, 18, 20, 24, 19, 21, 26, 28, 23, 27,
             29, 30, 22, 25, 38, 41]


def coeff_token(b, nc, total):
    """coeff_token of TotalCoeff 0, or 1 with one trailing one."""
    if nc < 2:
        b.u(1, 1) if total == 0 else b.u(2, 1)
    elif nc < 4:
        b.u(2, 3) if total == 0 else b.u(2, 2)
    elif nc < 8:
        b.u(4, 15) if total == 0 else b.u(4, 14)
    else:
        b.u(6, 3) if total == 0 else b.u(6, 1)
