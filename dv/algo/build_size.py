"""Build sizes from the package."""

import pathlib
import re

PACKAGE = pathlib.Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "bth_pkg.sv"
SIZES = ("full", "reduced")

# The package sets the sizes once, in one `ifdef BTH_REDUCED ... `else ... `endif block
BLOCK = re.compile(r"`ifdef BTH_REDUCED\n(.*?)`else\n(.*?)`endif", re.S)
PARAM = re.compile(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;")


def build_size(size, names=("CHK_MAX", "LANES", "STREAM_SLOTS")):
    """Values of the named size parameters in the full or reduced build."""
    if size not in SIZES:
        raise SystemExit(f"FAIL: build size {size} is neither full nor reduced")
    match = BLOCK.search(PACKAGE.read_text())
    if match is None:
        raise SystemExit(f"FAIL: no BTH_REDUCED block in {PACKAGE}")
    reduced, full = ({name: int(value) for name, value in PARAM.findall(part)} for part in match.groups())
    values = full if size == "full" else reduced
    missing = [name for name in names if name not in values]
    if missing:
        raise SystemExit(f"FAIL: {', '.join(missing)} not set for the {size} build in {PACKAGE}")
    return {name: values[name] for name in names}


def sized(size, full, reduced):
    """A directed value for the full or reduced build."""
    if size not in SIZES:
        raise SystemExit(f"FAIL: build size {size} is neither full nor reduced")
    return full if size == "full" else reduced


def size_line(size):
    """First line of every unit vector file, which the testbench checks against its own build."""
    values = build_size(size)
    return f"size {size} {values['CHK_MAX']} {values['STREAM_SLOTS']}"
