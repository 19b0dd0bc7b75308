# ============================================================================
# h264_parse.py : slice data of the I slices of an Annex B stream
# ============================================================================
"""Splits an Annex B stream into NAL units, removes emulation prevention and
parses the parameter sets and I-slice headers (H.264 clause 7.3.2 and 7.3.3)
far enough to find where the slice data starts. Only the features of the
project's test streams are handled; anything else raises ValueError."""

HIGH_PROFILES = (100, 110, 122, 244, 44, 83, 86, 118, 128, 138, 139, 134, 135)


class BitReader:
    def __init__(self, data):
        self.data = data
        self.pos = 0

    def u(self, n):
        v = 0
        for _ in range(n):
            byte = self.data[self.pos >> 3] if (self.pos >> 3) < len(self.data) else 0
            v = (v << 1) | ((byte >> (7 - (self.pos & 7))) & 1)
            self.pos += 1
        return v

    def ue(self, limit=32):
        zeros = 0
        while self.u(1) == 0:
            zeros += 1
            if zeros > limit:
                raise ValueError("bad Exp-Golomb code")
        return (1 << zeros) - 1 + self.u(zeros)

    def se(self):
        k = self.ue()
        return (k + 1) // 2 if k & 1 else -(k // 2)


def nal_units(stream):
    out = []
    i = 0
    starts = []
    while True:
        i = stream.find(b"\x00\x00\x01", i)
        if i < 0:
            break
        starts.append(i + 3)
        i += 3
    for k, s in enumerate(starts):
        end = starts[k + 1] - 3 if k + 1 < len(starts) else len(stream)
        body = stream[s:end].rstrip(b"\x00")
        rbsp = bytearray()
        zeros = 0
        for b in body[1:]:
            if zeros >= 2 and b == 3:
                zeros = 0
                continue
            rbsp.append(b)
            zeros = zeros + 1 if b == 0 else 0
        out.append((body[0] & 0x1F, (body[0] >> 5) & 3, bytes(rbsp)))
    return out


def parse_sps(r):
    sps = {"profile": r.u(8)}
    r.u(16)
    r.ue()
    if sps["profile"] in HIGH_PROFILES:
        if r.ue() != 1:
            raise ValueError("only 4:2:0")
        r.ue()
        r.ue()
        r.u(1)
        if r.u(1):
            raise ValueError("sequence scaling matrices")
    sps["log2_fn"] = r.ue() + 4
    sps["poc_type"] = r.ue()
    if sps["poc_type"] == 0:
        sps["log2_poc"] = r.ue() + 4
    elif sps["poc_type"] == 1:
        raise ValueError("POC type 1")
    r.ue()
    r.u(1)
    sps["width"] = r.ue() + 1
    sps["height"] = r.ue() + 1
    if not r.u(1):
        raise ValueError("field coding")
    sps["d8x8"] = r.u(1)
    return sps


def parse_pps(r, size_bits):
    pps = {}
    r.ue()
    r.ue()
    pps["cabac"] = r.u(1)
    pps["bottom_poc"] = r.u(1)
    if r.ue() != 0:
        raise ValueError("slice groups")
    r.ue()
    r.ue()
    r.u(3)
    pps["init_qp"] = 26 + r.se()
    r.se()
    r.se()
    pps["dbk_ctrl"] = r.u(1)
    pps["cip"] = r.u(1)
    pps["redundant"] = r.u(1)
    pps["t8x8"] = 0
    if size_bits - r.pos > 8:
        pps["t8x8"] = r.u(1)
    return pps


def i_slices(stream):
    """Yield (params, slice data bytes) of each I slice (slice_type 2 or 7)."""
    sps = pps = None
    for nal_type, ref_idc, rbsp in nal_units(stream):
        r = BitReader(rbsp)
        if nal_type == 7:
            sps = parse_sps(r)
        elif nal_type == 8:
            pps = parse_pps(r, len(rbsp) * 8)
        elif nal_type in (1, 5):
            first = r.ue()
            stype = r.ue() % 5
            if stype != 2:
                continue
            r.ue()
            r.u(sps["log2_fn"])
            if nal_type == 5:
                r.ue()
            if sps["poc_type"] == 0:
                r.u(sps["log2_poc"])
                if pps["bottom_poc"]:
                    r.se()
            if pps["redundant"]:
                r.ue()
            if ref_idc:
                if nal_type == 5:
                    r.u(2)
                elif r.u(1):
                    while True:
                        op = r.ue()
                        if op == 0:
                            break
                        if op in (1, 3):
                            r.ue()
                        if op in (2, 3, 6):
                            r.ue()
                        if op == 4:
                            r.ue()
            qp = pps["init_qp"] + r.se()
            if pps["dbk_ctrl"] and r.ue() != 1:
                r.se()
                r.se()
            if pps["cabac"]:
                while r.pos & 7:
                    r.u(1)
            params = {"type": 2, "first": first, "qp": qp, "w": sps["width"], "h": sps["height"],
                      "t8x8": pps["t8x8"], "d8x8": sps["d8x8"], "cip": pps["cip"],
                      "cabac": pps["cabac"], "start_bit": r.pos}
            yield params, rbsp
