#!/usr/bin/env python3
"""Turn the parity-check columns of a generated ECC package into a C++ table.

Usage: ecc_columns.py PACKAGE.sv OUT.inc
"""

import re
import sys


def main():
    source, target = sys.argv[1], sys.argv[2]
    text = open(source).read()
    block = re.search(r"ECC_H_COLS\s*=\s*\{(.*?)\};", text, re.S)
    if not block:
        print(f"{source}: no ECC_H_COLS table")
        return 1
    columns = {}
    for value, index in re.findall(r"8'h([0-9a-fA-F]+),?\s*//\s*(\d+)", block.group(1)):
        columns[int(index)] = int(value, 16)
    if sorted(columns) != list(range(40)):
        print(f"{source}: ECC_H_COLS does not list bits 0 to 39")
        return 1
    body = ", ".join(f"0x{columns[i]:02x}" for i in range(40))
    with open(target, "w") as out:
        out.write(f"// Parity-check columns read from {source.split('/')[-1]}\n")
        out.write(f"static const uint8_t kEccColumns[40] = {{{body}}};\n")
    print(f"wrote {target}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
