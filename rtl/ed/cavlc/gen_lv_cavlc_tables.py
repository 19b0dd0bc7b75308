#!/usr/bin/env python3
# ============================================================================
# gen_lv_cavlc_tables.py : writes the CAVLC code tables as Verilog functions
# ============================================================================
"""Writes lv_cavlc_tables.vh from the code tables of H.264 clause 9.2.

Each table is given as code lengths and code values, indexed as in the
standard (total_coeff * 4 + trailing_ones for coeff_token).
Run: python3 gen_lv_cavlc_tables.py > lv_cavlc_tables.vh
"""
import sys

# ----------------------------------------------------------------------------
# Table 9-5 coeff_token, four nC ranges, index total_coeff * 4 + trailing_ones
# ----------------------------------------------------------------------------
COEFF_TOKEN_LEN = [
    [1, 0, 0, 0,
     6, 2, 0, 0, 8, 6, 3, 0, 9, 8, 7, 5, 10, 9, 8, 6,
     11, 10, 9, 7, 13, 11, 10, 8, 13, 13, 11, 9, 13, 13, 13, 10,
     14, 14, 13, 11, 14, 14, 14, 13, 15, 15, 14, 14, 15, 15, 15, 14,
     16, 15, 15, 15, 16, 16, 16, 15, 16, 16, 16, 16, 16, 16, 16, 16],
    [2, 0, 0, 0,
     6, 2, 0, 0, 6, 5, 3, 0, 7, 6, 6, 4, 8, 6, 6, 4,
     8, 7, 7, 5, 9, 8, 8, 6, 11, 9, 9, 6, 11, 11, 11, 7,
     12, 11, 11, 9, 12, 12, 12, 11, 12, 12, 12, 11, 13, 13, 13, 12,
     13, 13, 13, 13, 13, 14, 13, 13, 14, 14, 14, 13, 14, 14, 14, 14],
    [4, 0, 0, 0,
     6, 4, 0, 0, 6, 5, 4, 0, 6, 5, 5, 4, 7, 5, 5, 4,
     7, 5, 5, 4, 7, 6, 6, 4, 7, 6, 6, 4, 8, 7, 7, 5,
     8, 8, 7, 6, 9, 8, 8, 7, 9, 9, 8, 8, 9, 9, 9, 8,
     10, 9, 9, 9, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10],
]
COEFF_TOKEN_CODE = [
    [1, 0, 0, 0,
     5, 1, 0, 0, 7, 4, 1, 0, 7, 6, 5, 3, 7, 6, 5, 3,
     7, 6, 5, 4, 15, 6, 5, 4, 11, 14, 5, 4, 8, 10, 13, 4,
     15, 14, 9, 4, 11, 10, 13, 12, 15, 14, 9, 12, 11, 10, 13, 8,
     15, 1, 9, 12, 11, 14, 13, 8, 7, 10, 9, 12, 4, 6, 5, 8],
    [3, 0, 0, 0,
     11, 2, 0, 0, 7, 7, 3, 0, 7, 10, 9, 5, 7, 6, 5, 4,
     4, 6, 5, 6, 7, 6, 5, 8, 15, 6, 5, 4, 11, 14, 13, 4,
     15, 10, 9, 4, 11, 14, 13, 12, 8, 10, 9, 8, 15, 14, 13, 12,
     11, 10, 9, 12, 7, 11, 6, 8, 9, 8, 10, 1, 7, 6, 5, 4],
    [15, 0, 0, 0,
     15, 14, 0, 0, 11, 15, 13, 0, 8, 12, 14, 12, 15, 10, 11, 11,
     11, 8, 9, 10, 9, 14, 13, 9, 8, 10, 9, 8, 15, 14, 13, 13,
     11, 14, 10, 12, 15, 10, 13, 12, 11, 14, 9, 12, 8, 10, 13, 8,
     13, 7, 9, 12, 9, 12, 11, 10, 5, 8, 7, 6, 1, 4, 3, 2],
]
# nC = -1 (chroma DC, 4:2:0), index total_coeff * 4 + trailing_ones
CHROMA_DC_LEN = [2, 0, 0, 0, 6, 1, 0, 0, 6, 6, 3, 0, 6, 7, 7, 6, 6, 8, 8, 7]
CHROMA_DC_CODE = [1, 0, 0, 0, 7, 1, 0, 0, 4, 6, 1, 0, 3, 3, 2, 5, 2, 3, 2, 0]

# ----------------------------------------------------------------------------
# Tables 9-7 and 9-8 total_zeros for 4x4 blocks, row total_coeff - 1
# ----------------------------------------------------------------------------
TOTAL_ZEROS_LEN = [
    [1, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 9],
    [3, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 6, 6, 6, 6],
    [4, 3, 3, 3, 4, 4, 3, 3, 4, 5, 5, 6, 5, 6],
    [5, 3, 4, 4, 3, 3, 3, 4, 3, 4, 5, 5, 5],
    [4, 4, 4, 3, 3, 3, 3, 3, 4, 5, 4, 5],
    [6, 5, 3, 3, 3, 3, 3, 3, 4, 3, 6],
    [6, 5, 3, 3, 3, 2, 3, 4, 3, 6],
    [6, 4, 5, 3, 2, 2, 3, 3, 6],
    [6, 6, 4, 2, 2, 3, 2, 5],
    [5, 5, 3, 2, 2, 2, 4],
    [4, 4, 3, 3, 1, 3],
    [4, 4, 2, 1, 3],
    [3, 3, 1, 2],
    [2, 2, 1],
    [1, 1],
]
TOTAL_ZEROS_CODE = [
    [1, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 1],
    [7, 6, 5, 4, 3, 5, 4, 3, 2, 3, 2, 3, 2, 1, 0],
    [5, 7, 6, 5, 4, 3, 4, 3, 2, 3, 2, 1, 1, 0],
    [3, 7, 5, 4, 6, 5, 4, 3, 3, 2, 2, 1, 0],
    [5, 4, 3, 7, 6, 5, 4, 3, 2, 1, 1, 0],
    [1, 1, 7, 6, 5, 4, 3, 2, 1, 1, 0],
    [1, 1, 5, 4, 3, 3, 2, 1, 1, 0],
    [1, 1, 1, 3, 3, 2, 2, 1, 0],
    [1, 0, 1, 3, 2, 1, 1, 1],
    [1, 0, 1, 3, 2, 1, 1],
    [0, 1, 1, 2, 1, 3],
    [0, 1, 1, 1, 1],
    [0, 1, 1, 1],
    [0, 1, 1],
    [0, 1],
]
# Table 9-9 (a) total_zeros for chroma DC 2x2, row total_coeff - 1
CHROMA_DC_TZ_LEN = [[1, 2, 3, 3], [1, 2, 2], [1, 1]]
CHROMA_DC_TZ_CODE = [[1, 1, 1, 0], [1, 1, 0], [1, 0]]

# ----------------------------------------------------------------------------
# Table 9-10 run_before, row min(zerosLeft, 7) - 1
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
RUN_CODE = [
    [1, 0],
    [1, 1, 0],
    [3, 2, 1, 0],
    [3, 2, 1, 1, 0],
    [3, 2, 3, 2, 1, 0],
    [3, 0, 1, 3, 2, 5, 4],
    [7, 6, 5, 4, 3, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1],
]

# ----------------------------------------------------------------------------
# Table 9-4 coded_block_pattern mapping (ChromaArrayType 1), codeNum 0 to 47
# ----------------------------------------------------------------------------
CBP_INTRA = [47, 31, 15, 0, 23, 27, 29, 30, 7, 11, 13, 14, 39, 43, 45, 46,
             16, 3, 5, 10, 12, 19, 21, 26, 28, 35, 37, 42, 44, 1, 2, 4,
             8, 17, 18, 20, 24, 6, 9, 22, 25, 32, 33, 34, 36, 40, 38, 41]
CBP_INTER = [0, 16, 1, 2, 4, 8, 32, 3, 5, 10, 12, 15, 47, 7, 11, 13,
             14, 6, 9, 31, 35, 37, 42, 44, 33, 34, 36, 40, 39, 43, 45, 46,
             17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41]


def coeff_token_codes(table):
    """(code string, total_coeff, trailing_ones) of one coeff_token table."""
    codes = []
    if table == 3:
        # 6-bit fixed length: xxxxyy = (total_coeff - 1, trailing_ones)
        codes.append(("000011", 0, 0))
        for tc in range(1, 17):
            for t1 in range(min(tc, 3) + 1):
                codes.append((format(((tc - 1) << 2) | t1, "06b"), tc, t1))
        return codes
    if table == 4:
        lens, vals, count = CHROMA_DC_LEN, CHROMA_DC_CODE, 5
    else:
        lens, vals, count = COEFF_TOKEN_LEN[table], COEFF_TOKEN_CODE[table], 17
    for tc in range(count):
        for t1 in range(min(tc, 3) + 1):
            n = lens[tc * 4 + t1]
            codes.append((format(vals[tc * 4 + t1], "0%db" % n), tc, t1))
    return codes


def check_prefix_free(codes, name):
    strings = [c[0] for c in codes]
    for a in strings:
        for b in strings:
            if a is not b and b.startswith(a):
                raise SystemExit("%s: %s is a prefix of %s" % (name, a, b))


def pattern(code, width):
    return "%d'b%s" % (width, code + "?" * (width - len(code)))


def emit_function(out, name, sel_w, sel_name, bits_w, tables, result_w, fmt):
    out.append("function [%d:0] %s;" % (result_w - 1, name))
    out.append("    input [%d:0] %s;" % (sel_w - 1, sel_name))
    out.append("    input [%d:0] code;" % (bits_w - 1))
    out.append("    begin")
    out.append("        %s = %d'd0;" % (name, result_w))
    out.append("        case (%s)" % sel_name)
    for sel, codes in tables:
        out.append("            %d'd%d: begin" % (sel_w, sel))
        out.append("                casez (code)")
        for entry in codes:
            code = entry[0]
            out.append("                    %s: %s = %s;" %
                       (pattern(code, bits_w), name, fmt(len(code), *entry[1:])))
        out.append("                    default: %s = %d'd0;" % (name, result_w))
        out.append("                endcase")
        out.append("            end")
    out.append("            default: %s = %d'd0;" % (name, result_w))
    out.append("        endcase")
    out.append("    end")
    out.append("endfunction")
    out.append("")


def main():
    out = []
    out.append("// " + "=" * 76)
    out.append("// lv_cavlc_tables.vh : CAVLC code tables, generated by gen_lv_cavlc_tables.py")
    out.append("// " + "=" * 76)
    out.append("// Generated file, do not edit. Regenerate with")
    out.append("// python3 gen_lv_cavlc_tables.py > lv_cavlc_tables.vh")
    out.append("")

    # coeff_token: {valid, length[4:0], trailing_ones[1:0], total_coeff[4:0]}
    tables = []
    for t in range(5):
        codes = coeff_token_codes(t)
        check_prefix_free(codes, "coeff_token %d" % t)
        tables.append((t, codes))
    emit_function(out, "coeff_token_lookup", 3, "table_sel", 16, tables, 13,
                  lambda n, tc, t1: "{1'b1, 5'd%d, 2'd%d, 5'd%d}" % (n, t1, tc))

    # total_zeros: {valid, length[3:0], total_zeros[3:0]}, sel 1..15 luma,
    # 17..19 chroma DC
    tables = []
    for tc in range(1, 16):
        row = TOTAL_ZEROS_LEN[tc - 1]
        codes = [(format(TOTAL_ZEROS_CODE[tc - 1][tz], "0%db" % row[tz]), tz)
                 for tz in range(len(row))]
        check_prefix_free(codes, "total_zeros %d" % tc)
        tables.append((tc, codes))
    for tc in range(1, 4):
        row = CHROMA_DC_TZ_LEN[tc - 1]
        codes = [(format(CHROMA_DC_TZ_CODE[tc - 1][tz], "0%db" % row[tz]), tz)
                 for tz in range(len(row))]
        check_prefix_free(codes, "chroma DC total_zeros %d" % tc)
        tables.append((16 + tc, codes))
    emit_function(out, "total_zeros_lookup", 5, "table_sel", 9, tables, 9,
                  lambda n, tz: "{1'b1, 4'd%d, 4'd%d}" % (n, tz))

    # run_before: {valid, length[3:0], run_before[3:0]}, sel min(zerosLeft, 7)
    tables = []
    for zl in range(1, 8):
        row = RUN_LEN[zl - 1]
        codes = [(format(RUN_CODE[zl - 1][r], "0%db" % row[r]), r) for r in range(len(row))]
        check_prefix_free(codes, "run_before %d" % zl)
        tables.append((zl, codes))
    emit_function(out, "run_before_lookup", 3, "table_sel", 11, tables, 9,
                  lambda n, r: "{1'b1, 4'd%d, 4'd%d}" % (n, r))

    # coded_block_pattern: {chroma[1:0], luma[3:0]}
    for name, table in (("cbp_intra_map", CBP_INTRA), ("cbp_inter_map", CBP_INTER)):
        out.append("function [5:0] %s;" % name)
        out.append("    input [5:0] code_index;")
        out.append("    begin")
        out.append("        case (code_index)")
        for k, v in enumerate(table):
            out.append("            6'd%d: %s = 6'd%d;" % (k, name, v))
        out.append("            default: %s = 6'd0;" % name)
        out.append("        endcase")
        out.append("    end")
        out.append("endfunction")
        out.append("")
    sys.stdout.write("\n".join(out))


if __name__ == "__main__":
    main()
