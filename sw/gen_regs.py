#!/usr/bin/env python3
# ============================================================================
# gen_regs.py : C register header from lv_defs.vh
# ============================================================================
"""Write sw/include/lv_vdec_regs.h from rtl/include/lv_defs.vh."""

import argparse
import os
import re
import sys
import textwrap

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DEFS = os.path.join(ROOT, "rtl", "include", "lv_defs.vh")
HEADER = os.path.join(ROOT, "sw", "include", "lv_vdec_regs.h")

# Macros that software sees, by name prefix
EXPORT = (
    "LV_ID_VALUE", "LV_VERSION_VALUE", "LV_MAX_", "LV_NUM_SLOTS",
    "LV_TILE_BYTES", "LV_TILE_ROW_ALIGN", "LV_HDR_ROW_ALIGN",
    "LV_SECTION_ALIGN", "LV_SEG_", "LV_MOTION_MB_BYTES", "LV_BUF_BASE_ALIGN",
    "LV_CMP_", "LV_RING_MIN_BYTES", "LV_RING_MAX_LOG2", "LV_ERRF_",
    "LV_STATUS_BYTES", "LV_ST_", "LV_RESULT_", "LV_REJ_", "LV_DESC_",
    "LV_D_", "LV_DF_", "LV_DG_", "LV_DS_", "LV_DP_", "LV_DQ_", "LV_DC_",
    "LV_DE_", "LV_MARK_", "LV_R_", "LV_RC_", "LV_CTRL_", "LV_CC_", "LV_CS_",
    "LV_IRQ_", "LV_GERR_", "LV_GS_", "LV_BLD_", "LV_MS_", "LV_PC_",
    "LV_RWS_THRESH_", "LV_WD_LIMIT_RESET", "LV_RING_INDEX_W",
    "LV_CTX_RING_MAX",
)

# Prefixes whose plain integers are bit positions rather than values
BIT_FIELDS = (
    "LV_ERRF_", "LV_DF_", "LV_CTRL_", "LV_CC_", "LV_CS_", "LV_IRQ_",
    "LV_GERR_", "LV_GS_", "LV_BLD_", "LV_PC_",
)

HELPERS = """\
/* Register address helpers */
#define LV_R_RING_BASE_LO(e)    (LV_R_RING0_BASE_LO + (e) * LV_R_RING_STRIDE)
#define LV_R_RING_BASE_HI(e)    (LV_R_RING0_BASE_HI + (e) * LV_R_RING_STRIDE)
#define LV_R_RING_SIZE(e)       (LV_R_RING0_SIZE + (e) * LV_R_RING_STRIDE)
#define LV_R_CTX(c, r)          (LV_R_CTX_BASE + (c) * LV_R_CTX_STRIDE + (r))
#define LV_D_DPB(i)             (LV_D_DPB0 + (i) * LV_D_DPB_STRIDE)
#define LV_ST_WORD(w)           ((w) * 4u)

/* Field access, F names a field with _MASK and _SHIFT */
#define LV_GET(v, F)            (((v) & F##_MASK) >> F##_SHIFT)
#define LV_SET(F, x)            (((uint32_t)(x) << F##_SHIFT) & F##_MASK)
"""

DEFINE_RE = re.compile(r"^`define\s+(\w+)(?:\s+(.*?))?\s*(//.*)?$")
SIZED_RE = re.compile(r"^(\d+)'([hdb])([0-9a-fA-F_]+)$")
RANGE_RE = re.compile(r"^(\d+):(\d+)$")
DEC_RE = re.compile(r"^\d+$")


class GenError(Exception):
    pass


def exported(name):
    return any(name == p or (p.endswith("_") and name.startswith(p))
               for p in EXPORT)


def literal(text):
    """Return (value, hex digits or 0 for decimal) of a Verilog literal."""
    match = SIZED_RE.match(text)
    if match:
        digits = match.group(3).replace("_", "")
        radix = {"h": 16, "d": 10, "b": 2}[match.group(2)]
        width = (int(match.group(1)) + 3) // 4 if radix != 10 else 0
        return int(digits, radix), width
    if DEC_RE.match(text):
        return int(text), 0
    return None


def c_const(value, width):
    if value >= 1 << 32:
        raise GenError("value does not fit 32 bits: %d" % value)
    if width:
        return "0x%0*Xu" % (width, value)
    return "%du" % value


def translate(name, text):
    """Return the C lines for one exported macro."""
    match = RANGE_RE.match(text)
    if match:
        high, low = int(match.group(1)), int(match.group(2))
        if high < low or high > 31:
            raise GenError("%s: bad field %s" % (name, text))
        mask = ((1 << (high - low + 1)) - 1) << low
        return [(name + "_SHIFT", "%du" % low),
                (name + "_MASK", c_const(mask, 8))]
    lit = literal(text)
    if lit is None:
        raise GenError("%s: cannot parse value '%s'" % (name, text))
    value, width = lit
    if name.startswith(BIT_FIELDS):
        if value > 31:
            raise GenError("%s: bit %d beyond 31" % (name, value))
        return [(name + "_SHIFT", "%du" % value),
                (name + "_MASK", c_const(1 << value, 8))]
    return [(name, c_const(value, width))]


def parse(lines):
    """Group exported macros under their section and group comments."""
    sections = []
    section = None
    comment = []
    ruled = False
    titled = False
    for raw in lines:
        line = raw.strip()
        if line.startswith("// ----") or line.startswith("// ===="):
            ruled = not titled
            titled = False
            comment = []
            continue
        if line.startswith("//"):
            text = line[2:].strip()
            if ruled and text:
                section = {"title": text, "groups": []}
                sections.append(section)
                titled = True
                comment = []
            elif text:
                comment.append(text)
            ruled = False
            continue
        titled = False
        ruled = False
        if not line:
            comment = []
            continue
        if not line.startswith("`define"):
            continue
        match = DEFINE_RE.match(line)
        if not match:
            raise GenError("unparsed line: %s" % line)
        name, text = match.group(1), match.group(2)
        if not text or not exported(name):
            comment = []
            continue
        if section is None:
            raise GenError("%s defined before any section" % name)
        if comment or not section["groups"] or section["groups"][-1]["closed"]:
            section["groups"].append({"comment": " ".join(comment),
                                      "macros": [], "closed": False})
        section["groups"][-1]["macros"].extend(translate(name, text))
        comment = []
    return [s for s in sections if s["groups"]]


def render(sections):
    out = []
    out.append("/* " + "=" * 74 + " */")
    out.append("/* lv_vdec_regs.h : register map, generated by gen_regs.py"
               " from lv_defs.vh" + " " * 3 + "*/")
    out.append("/* " + "=" * 74 + " */")
    out.append("#ifndef LV_VDEC_REGS_H")
    out.append("#define LV_VDEC_REGS_H")
    out.append("")
    out.append("#include <stdint.h>")
    seen = set()
    for section in sections:
        out.append("")
        out.append("/* " + "-" * 74 + " */")
        out.append("/* %-74s */" % section["title"])
        out.append("/* " + "-" * 74 + " */")
        first = True
        for group in section["groups"]:
            if group["comment"]:
                if not first:
                    out.append("")
                lines = textwrap.wrap(group["comment"], 73)
                for index, text in enumerate(lines):
                    start = "/* " if index == 0 else " * "
                    end = " */" if index == len(lines) - 1 else ""
                    out.append(start + text + end)
            first = False
            for name, value in group["macros"]:
                if name in seen:
                    raise GenError("duplicate name %s" % name)
                seen.add(name)
                out.append("#define %-31s %s" % (name, value))
    out.append("")
    out.append("/* " + "-" * 74 + " */")
    out.append("/* %-74s */" % "Helpers")
    out.append("/* " + "-" * 74 + " */")
    out.append(HELPERS.rstrip("\n"))
    out.append("")
    out.append("#endif")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="fail when the header differs from the output")
    parser.add_argument("--defs", default=DEFS)
    parser.add_argument("--out", default=HEADER)
    args = parser.parse_args()

    try:
        with open(args.defs) as handle:
            text = render(parse(handle.read().splitlines()))
    except (OSError, GenError) as error:
        print("gen_regs: %s" % error, file=sys.stderr)
        return 2

    if args.check:
        try:
            with open(args.out) as handle:
                current = handle.read()
        except OSError as error:
            print("gen_regs: %s" % error, file=sys.stderr)
            return 1
        if current != text:
            print("gen_regs: %s is out of date, run sw/gen_regs.py"
                  % os.path.relpath(args.out, ROOT), file=sys.stderr)
            return 1
        return 0

    os.makedirs(os.path.dirname(args.out), exist_ok=True)
    with open(args.out, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
