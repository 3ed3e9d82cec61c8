#!/usr/bin/env python3
"""Writes the per-build memory tables: rtl/cfg/<build>/hb_cfg.vh and dv/tb/hb_cfg_<build>.h."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

# depth, width, cmux, rlat, stages, ce_pol, we_pol, mask_pol, layout, twist, group, weight, scramble
# Polarity 1 means active high. Scramble codes are expanded by scramble_bits() below.
LARGE = [
    (64, 8, 1, 1, 0, 1, 1, 1, 0, 0, 0, 1, 0),
    (8192, 72, 16, 2, 2, 1, 1, 1, 0, 1, 0, 8, 1),
    (1000, 16, 8, 2, 1, 0, 1, 1, 1, 0, 0, 2, 3),
    (256, 32, 4, 1, 2, 1, 0, 0, 0, 2, 0, 2, 2),
    (2048, 64, 8, 2, 2, 1, 1, 0, 1, 1, 0, 4, 1),
    (96, 12, 2, 1, 1, 0, 0, 1, 0, 0, 0, 1, 3),
    (512, 39, 4, 2, 0, 1, 1, 1, 0, 1, 0, 2, 0),
    (4096, 24, 16, 1, 1, 1, 1, 1, 1, 2, 0, 3, 2),
    (128, 72, 2, 2, 2, 0, 1, 0, 0, 0, 1, 2, 1),
    (64, 16, 16, 1, 0, 1, 1, 1, 0, 1, 1, 1, 3),
    (1536, 32, 4, 2, 1, 1, 0, 1, 0, 0, 1, 3, 3),
    (768, 8, 8, 1, 2, 1, 1, 1, 1, 1, 1, 1, 1),
    (2048, 40, 4, 1, 0, 0, 0, 0, 0, 2, 1, 3, 2),
    (300, 20, 4, 2, 2, 1, 1, 1, 1, 0, 1, 1, 3),
    (1024, 48, 8, 2, 1, 1, 1, 0, 0, 1, 1, 3, 1),
    (640, 64, 2, 1, 1, 1, 0, 1, 1, 0, 1, 3, 0),
    (4096, 16, 8, 2, 2, 1, 1, 1, 0, 0, 2, 2, 1),
    (100, 8, 1, 2, 0, 1, 1, 1, 0, 1, 2, 1, 2),
    (512, 72, 4, 1, 1, 0, 1, 1, 1, 2, 2, 4, 1),
    (200, 36, 2, 2, 2, 1, 1, 0, 0, 0, 2, 2, 3),
    (1024, 24, 16, 1, 2, 1, 0, 0, 1, 1, 2, 2, 2),
    (256, 56, 8, 2, 0, 1, 1, 1, 0, 2, 2, 2, 1),
    (3072, 32, 8, 1, 1, 0, 1, 1, 0, 1, 2, 4, 3),
    (64, 64, 2, 2, 1, 1, 1, 1, 1, 0, 2, 2, 2),
    (2048, 32, 16, 2, 2, 1, 1, 1, 0, 1, 3, 3, 1),
    (512, 16, 4, 1, 0, 1, 1, 0, 1, 0, 3, 1, 2),
    (1280, 8, 4, 2, 1, 0, 0, 1, 0, 2, 3, 1, 3),
    (128, 40, 1, 1, 2, 1, 1, 1, 0, 0, 3, 2, 0),
    (4096, 72, 16, 2, 1, 1, 1, 0, 1, 1, 3, 6, 1),
    (160, 24, 2, 1, 1, 1, 0, 1, 0, 1, 3, 1, 3),
    (1024, 8, 2, 2, 0, 0, 1, 0, 1, 2, 3, 1, 2),
    (256, 32, 16, 1, 2, 1, 1, 1, 0, 0, 3, 2, 1),
]

SMALL = [
    (8192, 32, 16, 2, 2, 1, 1, 1, 0, 1, 0, 4, 1),
    (64, 8, 1, 1, 0, 1, 1, 1, 0, 0, 0, 1, 0),
    (1000, 16, 8, 2, 1, 0, 1, 1, 1, 0, 0, 2, 3),
    (256, 72, 4, 1, 2, 1, 0, 0, 0, 2, 0, 3, 2),
    (512, 24, 4, 2, 0, 1, 1, 0, 1, 1, 0, 2, 1),
    (100, 8, 1, 1, 1, 0, 0, 1, 0, 0, 0, 1, 2),
    (2048, 16, 8, 2, 2, 1, 1, 1, 0, 2, 0, 2, 1),
    (96, 12, 2, 1, 1, 1, 0, 1, 1, 1, 0, 1, 3),
]

# Large build cut to eight memory ports for layout, keeping four power groups.
LARGE8 = [row[:10] + (i // 2,) + row[11:] for i, row in enumerate(LARGE[:8])]

# Two-port register files (one read port, one write port), by memory index
LARGE_TWO_PORT = (3, 6, 13, 17, 27)
SMALL_TWO_PORT = (4, 5)
LARGE8_TWO_PORT = (3, 6)

BUILDS = {
    "large": dict(mems=LARGE, two_port=LARGE_TWO_PORT, ngrp=4, srows=2, scols=2, log=32,
                  fuse_words=256, build_id=1),
    "small": dict(mems=SMALL, two_port=SMALL_TWO_PORT, ngrp=1, srows=1, scols=0, log=8,
                  fuse_words=32, build_id=2),
    "large8": dict(mems=LARGE8, two_port=LARGE8_TWO_PORT, ngrp=4, srows=2, scols=2, log=32,
                   fuse_words=64, build_id=3),
}


def clog2(value):
    bits = 0
    while (1 << bits) < value:
        bits += 1
    return bits


def scramble_bits(code, rows, cmux):
    """Returns (perm, inv): pin bit k is physical bit perm[k] xor inv[k]."""
    raw = clog2(rows)
    caw = clog2(cmux)
    col = list(range(caw))
    row = list(range(caw, caw + raw))
    cinv = [0] * caw
    rinv = [0] * raw
    rows_pow2 = (1 << raw) == rows
    if code == 1:
        if raw >= 2 and rows_pow2:
            row[0], row[1] = row[1], row[0]
        if caw >= 1:
            cinv[0] = 1
    elif code == 2:
        if rows_pow2:
            row = row[::-1]
            rinv[0] = 1
        if caw >= 2:
            col = col[1:] + col[:1]
    elif code == 3:
        if caw >= 1:
            cinv[caw - 1] = 1
        if raw >= 3 and rows_pow2:
            row[1], row[2] = row[2], row[1]
    return col + row, cinv + rinv


def check_scramble(perm, inv, depth):
    seen = set()
    for phys in range(depth):
        pin = 0
        for k, src in enumerate(perm):
            pin |= (((phys >> src) & 1) ^ inv[k]) << k
        if pin >= depth or pin in seen:
            return False
        seen.add(pin)
    return True


def expand(build):
    mems = []
    aoff = 0
    doff = 0
    waoff = 0
    for index, row in enumerate(build["mems"]):
        (depth, width, cmux, rlat, stages, ce_pol, we_pol, mask_pol, layout, twist, group, weight,
         scr) = row
        rows = depth // cmux
        assert rows * cmux == depth, index
        assert 64 <= depth <= 8192 and 8 <= width <= 72, index
        assert cmux in (1, 2, 4, 8, 16) and rlat in (1, 2) and stages in (0, 1, 2), index
        assert group < build["ngrp"] and 1 <= weight <= 255, index
        perm, inv = scramble_bits(scr, rows, cmux)
        assert check_scramble(perm, inv, depth), index
        aw = clog2(depth)
        assert aw == len(perm), index
        mems.append(dict(depth=depth, width=width, cmux=cmux, rows=rows, rlat=rlat, stages=stages,
                         ce_pol=ce_pol, we_pol=we_pol, mask_pol=mask_pol, layout=layout,
                         twist=twist, group=group, weight=weight, aw=aw, raw=clog2(rows),
                         caw=clog2(cmux), bw=clog2(width), wbg=clog2(width) + 1, perm=perm,
                         inv=inv, aoff=aoff, doff=doff))
        two_port = index in build["two_port"]
        mems[-1].update(ports=2 if two_port else 1, waoff=waoff if two_port else 0)
        aoff += aw
        doff += width
        if two_port:
            waoff += aw
    assert waoff > 0
    return mems, aoff, doff, waoff


def pack(values, field):
    return "".join("%d'd%d" % (field, v) + (", " if i else "")
                   for i, v in reversed(list(enumerate(values))))


SCALARS = ["depth", "width", "cmux", "rows", "rlat", "stages", "ce_pol", "we_pol", "mask_pol",
           "layout", "twist", "group", "weight", "aw", "raw", "caw", "bw", "wbg", "aoff", "doff",
           "ports", "waoff"]


def write_vh(name, build, mems, aw_sum, dw_sum, waw_sum):
    nm = len(mems)
    lines = [
        "// Memory table of the %s build, generated by rtl/cfg/gen_cfg.py; do not edit." % name,
        "// Per-memory fields are 16 bits wide, memory 0 in the low field.",
        "localparam integer HB_BUILD_ID = %d;" % build["build_id"],
        "localparam integer HB_NMEM = %d;" % nm,
        "localparam integer HB_NGRP = %d;" % build["ngrp"],
        "localparam integer HB_SPARE_ROWS = %d;" % build["srows"],
        "localparam integer HB_SPARE_COLS = %d;" % build["scols"],
        "localparam integer HB_LOG_DEPTH = %d;" % build["log"],
        "localparam integer HB_FUSE_WORDS = %d;" % build["fuse_words"],
        "localparam integer HB_FUSE_AW = %d;" % clog2(build["fuse_words"]),
        "localparam integer HB_AW_SUM = %d;" % aw_sum,
        "localparam integer HB_DW_SUM = %d;" % dw_sum,
        "localparam integer HB_WAW_SUM = %d;" % waw_sum,
        "localparam [31:0] HB_TWO_PORT_MASK = 32'h%08X;" %
        sum(1 << i for i, m in enumerate(mems) if m["ports"] == 2),
        "localparam integer HB_MAX_ROWS = %d;" % max(m["rows"] for m in mems),
        "localparam integer HB_MAX_WBG = %d;" % max(m["wbg"] for m in mems),
    ]
    for key in SCALARS:
        lines.append("localparam [%d:0] HB_MEM_%s = {%s};" %
                     (16 * nm - 1, key.upper(), pack([m[key] for m in mems], 16)))
    # Address scramble: 16 fields of 4 bits per memory (pin bit k from physical bit PERM[k]).
    perm_words = []
    inv_words = []
    for m in mems:
        perm = m["perm"] + list(range(len(m["perm"]), 16))
        word = 0
        for k, src in enumerate(perm):
            word |= src << (4 * k)
        perm_words.append(word)
        inv = 0
        for k, bit in enumerate(m["inv"]):
            inv |= bit << k
        inv_words.append(inv)
    lines.append("localparam [%d:0] HB_MEM_APERM = {%s};" %
                 (64 * nm - 1, pack(perm_words, 64)))
    lines.append("localparam [%d:0] HB_MEM_AINV = {%s};" % (16 * nm - 1, pack(inv_words, 16)))
    group_masks = []
    for g in range(build["ngrp"]):
        mask = 0
        for i, m in enumerate(mems):
            if m["group"] == g:
                mask |= 1 << i
        group_masks.append(mask)
    lines.append("localparam [%d:0] HB_GROUP_MASK = {%s};" %
                 (32 * build["ngrp"] - 1, pack(group_masks, 32)))
    path = os.path.join(HERE, name, "hb_cfg.vh")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def write_h(name, build, mems, aw_sum, dw_sum, waw_sum):
    guard = "HB_CFG_%s_H" % name.upper()
    lines = [
        "// Memory table of the %s build, generated by rtl/cfg/gen_cfg.py; do not edit." % name,
        "#ifndef %s" % guard,
        "#define %s" % guard,
        "#include \"hb_cfg_types.h\"",
        "namespace hb_cfg_%s {" % name,
        "static const hb_build_cfg build = {%d, %d, %d, %d, %d, %d, %d, %d, %d, %d};" %
        (build["build_id"], len(mems), build["ngrp"], build["srows"], build["scols"], build["log"],
         build["fuse_words"], aw_sum, dw_sum, waw_sum),
        "static const hb_mem_cfg mems[] = {",
    ]
    for m in mems:
        perm = ", ".join(str(p) for p in m["perm"] + [0] * (16 - len(m["perm"])))
        inv = ", ".join(str(p) for p in m["inv"] + [0] * (16 - len(m["inv"])))
        lines.append("  {" + ", ".join(str(m[k]) for k in SCALARS) +
                     ", {" + perm + "}, {" + inv + "}},")
    lines += ["};", "}  // namespace hb_cfg_%s" % name, "#endif", ""]
    path = os.path.join(ROOT, "dv", "tb", "hb_cfg_%s.h" % name)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as out:
        out.write("\n".join(lines))


def main():
    for name, build in BUILDS.items():
        mems, aw_sum, dw_sum, waw_sum = expand(build)
        write_vh(name, build, mems, aw_sum, dw_sum, waw_sum)
        write_h(name, build, mems, aw_sum, dw_sum, waw_sum)
    return 0


if __name__ == "__main__":
    sys.exit(main())
