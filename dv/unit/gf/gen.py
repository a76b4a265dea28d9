#!/usr/bin/env python3
"""Field tables for the GF(2^8) testbench."""
import argparse
import pathlib

import galois
import numpy as np

FIELD_POLY = 0x11D
ALPHA = 0x02


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    # Build the field from its polynomial and generator
    field = galois.GF(2**8, irreducible_poly=galois.Poly.Int(FIELD_POLY), primitive_element=ALPHA)
    alpha = field(ALPHA)
    order = field.order - 1

    # Antilog table, with index 255 wrapping to 1
    antilog = [int(alpha**power) for power in range(order)] + [1]

    # Log table, with the log of 0 written as 0
    log = [0] * field.order
    for value in range(1, field.order):
        log[value] = int(np.log(field(value)))

    for name, table in (("exp.hex", antilog), ("log.hex", log)):
        path = args.out / name
        path.write_text("".join(f"{entry:02x}\n" for entry in table))
        print(f"gen.py: wrote {path} ({len(table)} entries)")


if __name__ == "__main__":
    main()
