#!/usr/bin/env python3
# ============================================================================
# picdiff.py : map of MBs that differ from the expected picture
# ============================================================================
"""Reads expect.hex, pictures.txt and the seen.hex that the testbench writes
with +dump_pictures, and prints for each compared picture a map of its MBs:
'.' equal, 'Y' luma differs, 'C' chroma differs, 'B' both, 'X' unknown data.

python3 dv/model/picdiff.py OUT_DIR [check ...]
"""

import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import picbuf  # noqa: E402


def load(path):
    words = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            number, address, data, mask = line.split()
            unknown = any(c in data for c in "xzXZ")
            raw = bytes.fromhex(re.sub("[xzXZ]", "0", data))[::-1]
            words[(int(number), int(address, 16))] = (raw, int(mask, 16), unknown)
    return words


def checks(out):
    """check number -> (base, width, height) from pictures.txt."""
    pictures = {}
    table = {}
    with open(os.path.join(out, "pictures.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "ctx":
                values = dict(f.split("=") for f in fields if "=" in f)
                width, height = map(int, values["size"].split("x"))
                pictures[(int(fields[1]), int(fields[3]))] = (int(values["base"], 16), width,
                                                              height)
            match = re.match(r"check (\d+): ctx (\d+) picture (\d+)", line)
            if match:
                table[int(match.group(1))] = pictures[(int(match.group(2)),
                                                       int(match.group(3)))]
    return table


def main():
    out = sys.argv[1]
    expect = load(os.path.join(out, "expect.hex"))
    seen = load(os.path.join(out, "seen.hex"))
    table = checks(out)
    wanted = [int(a) for a in sys.argv[2:]]
    for number in sorted(table):
        if wanted and number not in wanted:
            continue
        base, width, height = table[number]
        layout = picbuf.Layout(width, height)
        marks = {}
        count = 0
        for (check, address), (want, mask, _) in expect.items():
            if check != number or (check, address) not in seen:
                continue
            got, _, unknown = seen[(check, address)]
            for byte in range(32):
                if not (mask >> byte & 1) or (want[byte] == got[byte] and not unknown):
                    continue
                count += 1
                offset = address + byte - base
                for plane, rows_per_mb in (("luma", 4), ("chroma", 2)):
                    start = layout.offset[plane]
                    end = start + layout.pitch * rows_per_mb * height
                    if start <= offset < end:
                        key = ((offset - start) // layout.pitch // rows_per_mb,
                               (offset - start) % layout.pitch // 64)
                        mark = "X" if unknown else ("Y" if plane == "luma" else "C")
                        old = marks.get(key, mark)
                        marks[key] = mark if old == mark else ("X" if "X" in (old, mark)
                                                               else "B")
        print("check %d: %d differing bytes" % (number, count))
        if marks:
            for y in range(height):
                print("  " + "".join(marks.get((y, x), ".") for x in range(width)))
            first = min(marks)
            print("  first MB (x %d, y %d), luma expected | seen:" % (first[1], first[0]))
            for line in range(16):
                offset = layout.offset["luma"] + (first[0] * 4 + line // 4) * layout.pitch + \
                    first[1] * 64 + (line % 4) * 16
                rows = []
                for source in (expect, seen):
                    row = []
                    for byte in range(16):
                        address = base + offset + byte
                        word = source.get((number, address - address % 32))
                        row.append("%02x" % word[0][address % 32] if word else "--")
                    rows.append(" ".join(row))
                print("  %s | %s" % tuple(rows))


if __name__ == "__main__":
    main()
