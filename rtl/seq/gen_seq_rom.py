#!/usr/bin/env python3
"""Writes rtl/seq/hb_seq_rom.v, the element table of the built-in march algorithms."""

import os

HERE = os.path.dirname(os.path.abspath(__file__))
OUT = os.path.join(HERE, "hb_seq_rom.v")

# Element fields (doc/interface.rst, "Element format")
OPS_LSB = 0
NOPS_LSB = 24
DIR_BIT = 27
ORDER_BIT = 28
AMODE_LSB = 29
END_BIT = 31
BG_LSB = 32
ISEL_BIT = 36
LOOP_BIT = 37
LVL_BIT = 38
LSTART_LSB = 39
LCOUNT_LSB = 45
PAUSE_LSB = 49
HAMMER_LSB = 53
PROW_LSB = 57
PCOL_BIT = 59
PPOL_BIT = 60
SPOL_BIT = 61
PARITY_BIT = 63

OP_CODES = {"w0": 0, "w1": 1, "r0": 2, "r1": 3}
# Read-then-write-complement, used by the transparent test
OP_CODES.update({"rwc0": 4, "rwc1": 5})
# Pairs of form 0 (read here, write the partner) and form 1 (write here, read the partner)
OP_CODES.update({"p0": 6, "p1": 7})
DIR_CODES = {"U": 0, "D": 1, "A": 0}
DIR_SYMBOLS = {"U": "up", "D": "down", "A": "any"}
AMODE_CODES = {"ALL": 0, "WL": 1, "NBR": 2}
LCOUNT_ROWS = 14
BG_CHECKER = 1
BG_NPSF_A = 5
BG_NPSF_B = 6

# Built-in algorithms: (ALG, name, elements). An element is (direction, address mode,
# operations, extra fields). Direction A is "either order", which runs up.
ALGORITHMS = [
    (0, "MATS", [("A", "ALL", "w0"), ("A", "ALL", "r0,w1"), ("A", "ALL", "r1")]),
    (1, "MATS+", [("A", "ALL", "w0"), ("U", "ALL", "r0,w1"), ("D", "ALL", "r1,w0")]),
    (2, "MATS++", [("A", "ALL", "w0"), ("U", "ALL", "r0,w1"), ("D", "ALL", "r1,w0,r0")]),
    (
        3,
        "March X",
        [("A", "ALL", "w0"), ("U", "ALL", "r0,w1"), ("D", "ALL", "r1,w0"), ("A", "ALL", "r0")],
    ),
    (
        4,
        "March C-",
        [
            ("A", "ALL", "w0"),
            ("U", "ALL", "r0,w1"),
            ("U", "ALL", "r1,w0"),
            ("D", "ALL", "r0,w1"),
            ("D", "ALL", "r1,w0"),
            ("A", "ALL", "r0"),
        ],
    ),
    (
        5,
        "March C",
        [
            ("A", "ALL", "w0"),
            ("U", "ALL", "r0,w1"),
            ("U", "ALL", "r1,w0"),
            ("A", "ALL", "r0"),
            ("D", "ALL", "r0,w1"),
            ("D", "ALL", "r1,w0"),
            ("A", "ALL", "r0"),
        ],
    ),
    (
        6,
        "March A",
        [
            ("A", "ALL", "w0"),
            ("U", "ALL", "r0,w1,w0,w1"),
            ("U", "ALL", "r1,w0,w1"),
            ("D", "ALL", "r1,w0,w1,w0"),
            ("D", "ALL", "r0,w1,w0"),
        ],
    ),
    (
        7,
        "March B",
        [
            ("A", "ALL", "w0"),
            ("U", "ALL", "r0,w1,r1,w0,r0,w1"),
            ("U", "ALL", "r1,w0,w1"),
            ("D", "ALL", "r1,w0,w1,w0"),
            ("D", "ALL", "r0,w1,w0"),
        ],
    ),
    (
        8,
        "Procedure I",
        [
            ("U", "ALL", "w0"),
            ("U", "ALL", "r0,w1"),
            ("U", "ALL", "r1,w0"),
            ("U", "ALL", "r0,w1"),
            ("U", "ALL", "r1,w0"),
            ("U", "ALL", "r0"),
            ("U", "ALL", "r0,w1,w0"),
            ("U", "ALL", "r0"),
            ("U", "ALL", "w1"),
            ("U", "ALL", "r1,w0,w1"),
            ("U", "ALL", "r1"),
        ],
    ),
    # Each loop runs its two elements once per pattern step, PARAM[1] (16) times, on the
    # neighborhood background of set A and then of set B.
    (
        9,
        "Procedure II",
        [
            ("U", "ALL", "w0"),
            ("U", "ALL", "w0", {"bg": BG_NPSF_A}),
            ("U", "ALL", "r0,w1,r1,w0,r0", {"bg": BG_NPSF_A, "loop": 1, "lstart": 1, "lcount": 1}),
            ("U", "ALL", "w0", {"bg": BG_NPSF_B}),
            ("U", "ALL", "r0,w1,r1,w0,r0", {"bg": BG_NPSF_B, "loop": 1, "lstart": 3, "lcount": 1}),
        ],
    ),
    # Elements 2 to 5 run once per wordline t of the largest memory in the session.
    # Element 3 takes its hammer count from parameter entry 2.
    (
        10,
        "wordline disturb",
        [
            ("A", "ALL", "w1"),
            ("A", "ALL", "r1"),
            ("A", "WL", "w0"),
            ("A", "WL", "r0", {"hammer": 2}),
            ("A", "WL", "w1"),
            ("A", "NBR", "r1", {"loop": 1, "lstart": 2, "lcount": LCOUNT_ROWS}),
            ("A", "ALL", "r1"),
        ],
    ),
    # Transparent March C- for the in-field test. The reads of elements 2 and 4 expect the
    # complement, and the in-field manager inverts their words before the signature.
    (
        11,
        "transparent March C-",
        [
            ("U", "ALL", "r0"),
            ("U", "ALL", "rwc0"),
            ("U", "ALL", "rwc1"),
            ("D", "ALL", "rwc0"),
            ("D", "ALL", "rwc1"),
            ("U", "ALL", "r0"),
        ],
    ),
    # March C- on the checkerboard, with pairs on the row neighbor position, the word one
    # row up and the word two rows up in elements 0 to 2
    (
        12,
        "two-port March",
        [
            ("U", "ALL", "w0,p0,p1", {"bg": BG_CHECKER, "pcol": 1}),
            ("U", "ALL", "r0,p1,p0,w1", {"bg": BG_CHECKER, "prow": 1}),
            ("U", "ALL", "r1,p1,p0,w0", {"bg": BG_CHECKER, "prow": 2, "ppol": 1, "spol": 1}),
            ("D", "ALL", "r0,w1", {"bg": BG_CHECKER}),
            ("D", "ALL", "r1,w0", {"bg": BG_CHECKER}),
            ("A", "ALL", "r0", {"bg": BG_CHECKER}),
        ],
    ),
]

# An unbuilt or unknown ALG fetches this word, whose parity is odd, so the run ends with
# a program error at its first element.
BAD_ELEMENT = 1 << PARITY_BIT


def encode(direction, amode, ops, extra, last):
    """Returns the 64-bit element word with its parity bit."""
    op_list = ops.split(",")
    word = 0
    for index, op in enumerate(op_list):
        word |= OP_CODES[op] << (OPS_LSB + 3 * index)
    word |= (len(op_list) - 1) << NOPS_LSB
    word |= DIR_CODES[direction] << DIR_BIT
    word |= AMODE_CODES[amode] << AMODE_LSB
    word |= int(last) << END_BIT
    word |= extra.get("bg", 0) << BG_LSB
    word |= extra.get("loop", 0) << LOOP_BIT
    word |= extra.get("lstart", 0) << LSTART_LSB
    word |= extra.get("lcount", 0) << LCOUNT_LSB
    word |= extra.get("hammer", 0) << HAMMER_LSB
    word |= extra.get("prow", 0) << PROW_LSB
    word |= extra.get("pcol", 0) << PCOL_BIT
    word |= extra.get("ppol", 0) << PPOL_BIT
    word |= extra.get("spol", 0) << SPOL_BIT
    parity = bin(word).count("1") & 1
    return word | (parity << PARITY_BIT)


def notation(direction, amode, ops, extra):
    text = "%s %s(%s)" % (DIR_SYMBOLS[direction], amode, ops)
    if "bg" in extra:
        text += " BG %d" % extra["bg"]
    if "hammer" in extra:
        text += " hammer PARAM[%d]" % extra["hammer"]
    for key in ("prow", "pcol", "ppol", "spol"):
        if extra.get(key):
            text += " %s %d" % (key.upper(), extra[key])
    if extra.get("loop"):
        if extra["lcount"] == LCOUNT_ROWS:
            text += " loop to %d over rows" % extra["lstart"]
        else:
            text += " loop to %d, PARAM[%d] times" % (extra["lstart"], extra["lcount"])
    return text


def main():
    lines = [
        "// Built-in march algorithms, generated by rtl/seq/gen_seq_rom.py; do not edit.",
        "module hb_seq_rom (",
        "    rom_alg,",
        "    rom_index,",
        "    rom_elem",
        ");",
        '  `include "hb_defs.vh"',
        "",
        "  input wire [HB_RUN_ALG_W-1:0] rom_alg;",
        "  input wire [HB_PROG_AW-1:0] rom_index;",
        "  output reg [HB_EL_W-1:0] rom_elem;",
        "",
        "  always @(*) begin",
        "    case (rom_alg)",
    ]
    for alg, name, elements in ALGORITHMS:
        lines.append("      // %s" % name)
        lines.append("      5'd%d:" % alg)
        lines.append("      case (rom_index)")
        for index, element in enumerate(elements):
            direction, amode, ops = element[:3]
            extra = element[3] if len(element) > 3 else {}
            word = encode(direction, amode, ops, extra, index == len(elements) - 1)
            lines.append("        // %s" % notation(direction, amode, ops, extra))
            lines.append("        6'd%d: rom_elem = 64'h%016X;" % (index, word))
        lines.append("        default: rom_elem = 64'h%016X;" % BAD_ELEMENT)
        lines.append("      endcase")
    lines += [
        "      default: rom_elem = 64'h%016X;" % BAD_ELEMENT,
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    with open(OUT, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
