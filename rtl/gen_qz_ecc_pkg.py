#!/usr/bin/env python3
"""Generate qz_ecc_pkg.sv, the constant tables of the (40,32) Hsiao code.

Run from anywhere: python3 rtl/gen_qz_ecc_pkg.py [--out FILE] [--check]
Without --out the package is written beside this script. With --check the
file is only compared against a fresh generation and the exit code says
whether it is up to date.
"""

import argparse
import itertools
import pathlib
import random
import sys

CHECK_BITS = 8
DATA_BITS = 32
BEAT_BITS = DATA_BITS + CHECK_BITS
DEVICE_BITS = 8
NUM_DEVICES = BEAT_BITS // DEVICE_BITS
DATA_DEVICES = DATA_BITS // DEVICE_BITS
BEATS_PER_LINE = 16
POISON_MULTIPLIER = 0x9E3779B9
ISOLATION_PATTERN = 0x03 << 32
SEARCH_SEED = 0x51DC
ROW_WEIGHT_LIMIT = 12

PACKAGE_NAME = "qz_ecc_pkg"
SCRIPT_PATH = "rtl/gen_qz_ecc_pkg.py"


def weight(value):
    return bin(value).count("1")


def gf2_rank(vectors):
    """Rank over GF(2) of integers taken as bit vectors."""
    basis = []
    for vector in vectors:
        for pivot in basis:
            vector = min(vector, vector ^ pivot)
        if vector:
            basis.append(vector)
    return len(basis)


def gf2_inverse(columns):
    """Inverse of an 8x8 GF(2) matrix given by its columns.

    Returns the inverse as a list of rows: bit j of row i is element (i, j).
    Raises ValueError when the matrix is singular.
    """
    size = len(columns)
    rows = []
    for i in range(size):
        row = 0
        for j, column in enumerate(columns):
            if (column >> i) & 1:
                row |= 1 << j
        rows.append(row)
    inverse = [1 << i for i in range(size)]
    for col in range(size):
        pivot = next((r for r in range(col, size) if (rows[r] >> col) & 1), None)
        if pivot is None:
            raise ValueError("singular device block")
        rows[col], rows[pivot] = rows[pivot], rows[col]
        inverse[col], inverse[pivot] = inverse[pivot], inverse[col]
        for r in range(size):
            if r != col and (rows[r] >> col) & 1:
                rows[r] ^= rows[col]
                inverse[r] ^= inverse[col]
    return inverse


def choose_data_columns():
    """Pick 32 weight-3 columns, eight per data device.

    The candidates are shuffled once with a fixed seed and then searched
    depth first. A device's columns must be linearly independent, and no
    row of H may exceed ROW_WEIGHT_LIMIT ones among the data columns, which
    with 96 ones over 8 rows gives every row the same weight.
    """
    candidates = [c for c in range(1 << CHECK_BITS) if weight(c) == 3]
    random.Random(SEARCH_SEED).shuffle(candidates)
    chosen = []
    row_weight = [0] * CHECK_BITS

    def fits(column):
        if column in chosen:
            return False
        if any(row_weight[r] >= ROW_WEIGHT_LIMIT for r in range(CHECK_BITS) if (column >> r) & 1):
            return False
        device_start = len(chosen) - len(chosen) % DEVICE_BITS
        device_columns = chosen[device_start:] + [column]
        return gf2_rank(device_columns) == len(device_columns)

    def search():
        if len(chosen) == DATA_BITS:
            return True
        for column in candidates:
            if not fits(column):
                continue
            chosen.append(column)
            for r in range(CHECK_BITS):
                row_weight[r] += (column >> r) & 1
            if search():
                return True
            chosen.pop()
            for r in range(CHECK_BITS):
                row_weight[r] -= (column >> r) & 1
        return False

    if not search():
        raise RuntimeError("no column set meets the constraints")
    return chosen


def build_tables():
    data_columns = choose_data_columns()
    columns = data_columns + [1 << i for i in range(CHECK_BITS)]
    rows = []
    for r in range(CHECK_BITS):
        row = 0
        for bit, column in enumerate(columns):
            if (column >> r) & 1:
                row |= 1 << bit
        rows.append(row)
    inverses = []
    for device in range(NUM_DEVICES):
        block = columns[device * DEVICE_BITS:(device + 1) * DEVICE_BITS]
        inverses.append(gf2_inverse(block))
    poison_words = [(POISON_MULTIPLIER * (k + 1)) % (1 << DATA_BITS) for k in range(BEATS_PER_LINE)]
    return {
        "columns": columns,
        "rows": rows,
        "inverses": inverses,
        "poison_words": poison_words,
    }


def encode(columns, data):
    """Check bits of one data word: XOR of the columns of its set bits."""
    check = 0
    for bit in range(DATA_BITS):
        if (data >> bit) & 1:
            check ^= columns[bit]
    return check


def hex_literal(width, value):
    digits = (width + 3) // 4
    return f"{width}'h{value:0{digits}x}"


def packed_array(name, element_type, dims, entries, indent="  "):
    """A packed localparam array; entries are listed from the highest index."""
    lines = [f"{indent}localparam {element_type} {dims} {name} = {{"]
    for index in reversed(range(len(entries))):
        separator = "," if index else ""
        lines.append(f"{indent}  {entries[index]}{separator}  // {index}")
    lines.append(f"{indent}}};")
    return lines


def render(tables):
    columns = tables["columns"]
    out = [
        "// Quezon-DMC ECC tables",
        f"// Generated by {SCRIPT_PATH}, do not edit",
        "",
        f"package {PACKAGE_NAME};",
        "",
        "  import qz_pkg::*;",
        "",
        "  // Each unit reads only some of the tables.",
        "  /* verilator lint_off UNUSEDPARAM */",
        "",
        "  // Parity-check matrix rows, syndrome bit r is the parity of beat & ECC_H_ROWS[r]",
    ]
    out += packed_array(
        "ECC_H_ROWS",
        "logic",
        "[SYNDROME_W-1:0][BEAT_BITS-1:0]",
        [hex_literal(BEAT_BITS, row) for row in tables["rows"]],
    )
    out += ["", "  // Parity-check matrix columns, one per beat bit"]
    out += packed_array(
        "ECC_H_COLS",
        "logic",
        "[BEAT_BITS-1:0][SYNDROME_W-1:0]",
        [hex_literal(CHECK_BITS, column) for column in columns],
    )
    out += [
        "",
        "  // Inverse of each device block, error bit b is the parity of syndrome & ECC_DEV_INV[d][b]",
    ]
    inverse_entries = []
    for inverse in tables["inverses"]:
        inverse_entries.append("{" + ", ".join(hex_literal(CHECK_BITS, row) for row in reversed(inverse)) + "}")
    out += packed_array(
        "ECC_DEV_INV",
        "logic",
        "[NUM_DEVICES-1:0][DEVICE_BITS-1:0][SYNDROME_W-1:0]",
        inverse_entries,
    )
    out += ["", "  // Data words of the stored-poison line, word k is 0x9E3779B9 * (k + 1)"]
    out += packed_array(
        "ECC_POISON_WORDS",
        "logic",
        "[BEATS_PER_LINE-1:0][BEAT_DATA_BITS-1:0]",
        [hex_literal(DATA_BITS, word) for word in tables["poison_words"]],
    )
    out += ["", "  // Check bits of the stored-poison line"]
    out += packed_array(
        "ECC_POISON_CHECKS",
        "logic",
        "[BEATS_PER_LINE-1:0][BEAT_CHECK_BITS-1:0]",
        [hex_literal(CHECK_BITS, encode(columns, word)) for word in tables["poison_words"]],
    )
    out += [
        "",
        "  // Beat of the first isolation pattern; the second is its complement.",
        "  // Both have a nonzero even-weight syndrome, so a line left holding",
        "  // either one reads as uncorrectable.",
        f"  localparam logic [BEAT_BITS-1:0] ECC_ISO_PATTERN = {hex_literal(BEAT_BITS, ISOLATION_PATTERN)};",
    ]
    out += ["", "  /* verilator lint_on UNUSEDPARAM */", "", "endpackage", ""]
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path(__file__).resolve().parent / f"{PACKAGE_NAME}.sv")
    parser.add_argument("--check", action="store_true", help="compare only, write nothing")
    args = parser.parse_args()

    tables = build_tables()
    text = render(tables)
    if args.check:
        current = args.out.read_text() if args.out.exists() else ""
        if current != text:
            print(f"{args.out} differs from a fresh generation")
            return 1
        print(f"{args.out} is up to date")
        return 0
    args.out.write_text(text)
    print(f"wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
