#!/usr/bin/env python3
"""Make a Verilator root whose wide-signal toggle counter stays inside each word."""
import argparse
import pathlib
import shutil
import subprocess
import sys

# The counter of signals over 64 bits runs its bit loop to the end of the signal for every
# 32-bit word, so each word's changes are also counted on the bits of the words above it.
LOOP = "for (int j = 0; j < width - i * VL_EDATASIZE; ++j) {"
FIXED = "for (int j = 0; j < VL_EDATASIZE && j < width - i * VL_EDATASIZE; ++j) {"
LOOPS_EXPECTED = 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", type=pathlib.Path, help="folder to create")
    args = parser.parse_args()

    source = pathlib.Path(subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], check=True,
                                         capture_output=True, text=True).stdout.strip())
    header = source / "include" / "verilated_cov.h"
    if not header.is_file():
        sys.exit(f"toggle_root: {header} not found")
    text = header.read_text()
    found = text.count(LOOP)
    if found != LOOPS_EXPECTED:
        sys.exit(f"toggle_root: {header} has {found} wide toggle loops, expected {LOOPS_EXPECTED}")

    print(f"toggle_root: copying {source}/include to {args.root} with the wide toggle loop bounded")
    if args.root.exists():
        shutil.rmtree(args.root)
    args.root.mkdir(parents=True)
    shutil.copytree(source / "include", args.root / "include")
    (args.root / "bin").symlink_to(source / "bin")
    (args.root / "include" / "verilated_cov.h").write_text(text.replace(LOOP, FIXED))


if __name__ == "__main__":
    main()
