#!/usr/bin/env python3
# ============================================================================
# extract_tables.py : entropy code tables for the entropy models
# ============================================================================
"""Writes dv/tests/fixtures/h264_entropy_tables.json.

The CABAC m,n initialization values (H.264 Tables 9-12 to 9-33) and the CAVLC
coeff_token and total_zeros codes (Tables 9-5, 9-7 to 9-9) are read from the
read-only data of the installed libavcodec, found by the first entries that the
standard gives. The tables typed into this file from the standard (run_before, chroma DC total_zeros,
the coded_block_pattern mapping and the 8x8 significance offsets) are searched
for in the same data as a cross-check. Every VLC table is checked to be
prefix-free.

Usage: extract_tables.py [--check]   (--check compares with the fixture)
"""

import ctypes.util
import glob
import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
FIXTURE = os.path.join(HERE, "..", "..", "tests", "fixtures", "h264_entropy_tables.json")

# ----------------------------------------------------------------------------
# Tables typed from the standard
# ----------------------------------------------------------------------------
RUN_LEN = [
    [1, 1],
    [1, 2, 2],
    [2, 2, 2, 2],
    [2, 2, 2, 3, 3],
    [2, 2, 3, 3, 3, 3],
    [2, 3, 3, 3, 3, 3, 3],
    [3, 3, 3, 3, 3, 3, 3, 4, 5, 6, 7, 8, 9, 10, 11],
]
RUN_BITS = [
    [1, 0],
    [1, 1, 0],
    [3, 2, 1, 0],
    [3, 2, 1, 1, 0],
    [3, 2, 3, 2, 1, 0],
    [3, 0, 1, 3, 2, 5, 4],
    [7, 6, 5, 4, 3, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1],
]
CDC_TZ_LEN = [[1, 2, 3, 3], [1, 2, 2], [1, 1]]
CDC_TZ_BITS = [[1, 1, 1, 0], [1, 1, 0], [1, 0]]
# codeNum to coded_block_pattern, Intra_4x4/Intra_8x8 and Inter columns
CBP_INTRA = [47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46,
             16, 3, 5, 10, 12, 19, 21, 26, 28, 35, 37, 42, 44, 1, 2, 4,
             8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34, 36, 40, 38, 41]
CBP_INTER = [0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13,
             14, 6, 9, 31, 35, 37, 42, 44, 33, 34, 36, 40, 39, 43, 45, 46,
             17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41]
# Table 9-43, frame coded blocks
SIG8X8 = [0, 1, 2, 3, 4, 5, 5, 4, 4, 3, 3, 4, 4, 4, 5, 5,
          4, 4, 4, 4, 3, 3, 6, 7, 7, 7, 8, 9, 10, 9, 8, 7,
          7, 6, 11, 12, 13, 11, 6, 7, 8, 9, 14, 10, 9, 8, 6, 11,
          12, 13, 11, 6, 9, 14, 10, 9, 11, 12, 13, 11, 14, 10, 12]
LAST8X8 = [0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1,
           2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2,
           3, 3, 3, 3, 3, 3, 3, 3, 4, 4, 4, 4, 4, 4, 4, 4,
           5, 5, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8]


def library_data():
    name = ctypes.util.find_library("avcodec")
    paths = []
    for d in glob.glob("/usr/lib/*-linux-gnu") + ["/usr/lib", "/usr/local/lib"]:
        paths += glob.glob(os.path.join(d, "libavcodec.so*"))
    if name:
        paths = [p for p in paths if os.path.basename(p).startswith(name)] or paths
    if not paths:
        sys.exit("libavcodec not found")
    with open(sorted(paths)[-1], "rb") as f:
        return f.read()


def find_unique(data, prefix, what):
    pat = bytes(v & 0xFF for v in prefix)
    at = data.find(pat)
    if at < 0 or data.find(pat, at + 1) >= 0:
        sys.exit("%s: anchor not found exactly once" % what)
    return at


def find_all(data, prefix):
    pat = bytes(v & 0xFF for v in prefix)
    out, at = [], data.find(pat)
    while at >= 0:
        out.append(at)
        at = data.find(pat, at + 1)
    return out


def signed(b):
    return b - 256 if b > 127 else b


def check_prefix_free(codes, what):
    words = ["{:0{}b}".format(c, n) for c, n in codes if n > 0]
    for i, a in enumerate(words):
        for j, b in enumerate(words):
            if i != j and b.startswith(a):
                sys.exit("%s: code %s is a prefix of %s" % (what, a, b))


# ----------------------------------------------------------------------------
# Extraction
# ----------------------------------------------------------------------------
def extract():
    data = library_data()

    # CABAC: four 1,024-entry tables, told apart by context 11 (Table 9-13)
    first = [20, -15, 2, 54, 3, 74, 20, -15, 2, 54, 3, 74, -28, 127, -23, 104]
    starts = find_all(data, first)
    mn = {}
    for at in starts:
        tab = [[signed(data[at + 2 * i]), signed(data[at + 2 * i + 1])] for i in range(1024)]
        key = {(0, 0): "I", (23, 33): "0", (22, 25): "1", (29, 16): "2"}.get(tuple(tab[11]))
        if key is None or key in mn:
            sys.exit("unexpected CABAC table at %d" % at)
        mn[key] = tab
    if sorted(mn) != ["0", "1", "2", "I"]:
        sys.exit("CABAC tables incomplete")

    # CAVLC coeff_token, four nC ranges of 17 x 4 entries
    at_len = find_unique(data, [1, 0, 0, 0, 6, 2, 0, 0, 8, 6, 3, 0, 9, 8, 7, 5], "coeff_token_len")
    at_bits = find_unique(data, [1, 0, 0, 0, 5, 1, 0, 0, 7, 4, 1, 0, 7, 6, 5, 3], "coeff_token_bits")
    ct_len = [[list(data[at_len + 68 * t + 4 * n: at_len + 68 * t + 4 * n + 4]) for n in range(17)]
              for t in range(4)]
    ct_bits = [[list(data[at_bits + 68 * t + 4 * n: at_bits + 68 * t + 4 * n + 4]) for n in range(17)]
               for t in range(4)]
    at_len = find_unique(data, [2, 0, 0, 0, 6, 1, 0, 0, 6, 6, 3, 0, 6, 7, 7, 6, 6, 8, 8, 7], "cdc_len")
    at_bits = find_unique(data, [1, 0, 0, 0, 7, 1, 0, 0, 4, 6, 1, 0, 3, 3, 2, 5, 2, 3, 2, 0], "cdc_bits")
    cdc_len = [list(data[at_len + 4 * n: at_len + 4 * n + 4]) for n in range(5)]
    cdc_bits = [list(data[at_bits + 4 * n: at_bits + 4 * n + 4]) for n in range(5)]

    # total_zeros, tzVlcIndex 1 to 15, and the chroma DC version
    at_len = find_unique(data, [1, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 9], "tz_len")
    at_bits = find_unique(data, [1, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 1], "tz_bits")
    tz_len = [list(data[at_len + 16 * i: at_len + 16 * i + 17 - (i + 1)]) for i in range(15)]
    tz_bits = [list(data[at_bits + 16 * i: at_bits + 16 * i + 17 - (i + 1)]) for i in range(15)]
    cdc_tz_len = CDC_TZ_LEN
    cdc_tz_bits = CDC_TZ_BITS

    # cross-check of the typed tables
    for name, tab in (("cbp_intra", CBP_INTRA), ("cbp_inter", CBP_INTER),
                      ("sig8x8", SIG8X8), ("last8x8", LAST8X8)):
        if not find_all(data, tab):
            sys.exit("%s not found in libavcodec" % name)
    if not all(find_all(data, sum((r + [0] * (4 - len(r)) for r in tab), []))
               for tab in (CDC_TZ_LEN, CDC_TZ_BITS)):
        sys.exit("chroma DC total_zeros tables not found in libavcodec")
    flat_len = sum((row + [0] * (16 - len(row)) for row in RUN_LEN), [])
    flat_bits = sum((row + [0] * (16 - len(row)) for row in RUN_BITS), [])
    if not find_all(data, flat_len) or not find_all(data, flat_bits):
        sys.exit("run_before tables not found in libavcodec")

    # every code set must be prefix-free
    for t in range(4):
        codes = [(ct_bits[t][n][o], ct_len[t][n][o]) for n in range(17) for o in range(4)
                 if o <= n and ct_len[t][n][o] > 0]
        if len(codes) != 62:
            sys.exit("coeff_token table %d has %d codes" % (t, len(codes)))
        check_prefix_free(codes, "coeff_token %d" % t)
    check_prefix_free([(cdc_bits[n][o], cdc_len[n][o]) for n in range(5) for o in range(4)
                       if o <= n and cdc_len[n][o] > 0], "chroma DC coeff_token")
    for i in range(15):
        check_prefix_free(list(zip(tz_bits[i], tz_len[i])), "total_zeros %d" % (i + 1))
    for i in range(3):
        check_prefix_free(list(zip(cdc_tz_bits[i], cdc_tz_len[i])), "chroma DC total_zeros")
    for i in range(7):
        check_prefix_free(list(zip(RUN_BITS[i], RUN_LEN[i])), "run_before %d" % (i + 1))

    return {
        "note": "Generated by dv/tb/entropy_common/extract_tables.py from the data of the "
                "installed libavcodec; H.264 Tables 9-5, 9-7 to 9-10, 9-12 to 9-33 and 9-43.",
        "cabac_mn": mn,
        "coeff_token_len": ct_len, "coeff_token_bits": ct_bits,
        "cdc_coeff_token_len": cdc_len, "cdc_coeff_token_bits": cdc_bits,
        "total_zeros_len": tz_len, "total_zeros_bits": tz_bits,
        "cdc_total_zeros_len": cdc_tz_len, "cdc_total_zeros_bits": cdc_tz_bits,
        "run_len": RUN_LEN, "run_bits": RUN_BITS,
        "cbp_intra": CBP_INTRA, "cbp_inter": CBP_INTER,
        "sig8x8": SIG8X8, "last8x8": LAST8X8,
    }


def main():
    tables = extract()
    text = json.dumps(tables, separators=(",", ":")) + "\n"
    if "--check" in sys.argv:
        with open(FIXTURE) as f:
            same = json.load(f) == json.loads(text)
        print("fixture matches" if same else "fixture differs")
        return 0 if same else 1
    with open(FIXTURE, "w") as f:
        f.write(text)
    print("wrote", os.path.relpath(FIXTURE))
    return 0


if __name__ == "__main__":
    sys.exit(main())
