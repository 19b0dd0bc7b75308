# ============================================================================
# defs.py : shared definitions read from lv_defs.vh
# ============================================================================
"""Reads the LV_ macros of rtl/include/lv_defs.vh so the models use the same
numbers as the RTL. Values become ints, bit ranges (a:b) become (a, b)."""

import os
import re

HERE = os.path.dirname(os.path.abspath(__file__))
DEFS = os.path.join(HERE, "..", "..", "rtl", "include", "lv_defs.vh")

_LINE = re.compile(r"^\s*`define\s+LV_(\w+)\s+(.+?)\s*(//.*)?$")
_SIZED = re.compile(r"^(\d+)'([bdh])([0-9a-fA-F_]+)$")


def _value(text):
    text = text.strip()
    if ":" in text:
        high, low = text.split(":")
        return (int(high), int(low))
    match = _SIZED.match(text)
    if match:
        base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
        return int(match.group(3).replace("_", ""), base)
    return int(text)


def load(path=DEFS):
    table = {}
    with open(path) as handle:
        for line in handle:
            match = _LINE.match(line)
            if not match:
                continue
            try:
                table[match.group(1)] = _value(match.group(2))
            except ValueError:
                continue
    return table
