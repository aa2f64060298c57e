#!/usr/bin/env python3
"""Cell models for Verilator"""

import re
import sys
from pathlib import Path

SPECIFY = re.compile(r"^\s*specify\b.*?^\s*endspecify\b", re.S | re.M)
DELAYED = re.compile(r"^\s*wire\s+([^;]*\bdelayed_[^;]*);", re.M)


def patch_module(text):
    # Verilator drops specify blocks, which leaves the timing-check copies of the
    # inputs undriven. Tie each delayed_X wire to its pin instead.
    names = []
    for declaration in DELAYED.findall(text):
        names += [name.strip() for name in declaration.split(",") if name.strip().startswith("delayed_")]
    ties = "".join(f"\tassign {name} = {name[len('delayed_'):]};\n" for name in names)
    return SPECIFY.sub(ties.rstrip("\n"), text)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: cell_models.py SG13G2_STDCELL_V OUTPUT_V")
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    print(f"cell_models: reading {source}")
    modules = re.split(r"(?=^module\b)", source.read_text(), flags=re.M)
    patched = [patch_module(module) for module in modules]
    output = "".join(patched)
    if "specify" in output:
        sys.exit("cell_models: a specify block is left")
    target.write_text(output)
    print(f"cell_models: wrote {len(modules) - 1} cells to {target}")


if __name__ == "__main__":
    main()
