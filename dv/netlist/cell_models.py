#!/usr/bin/env python3
"""Cell models for Verilator"""

import re
import sys
from pathlib import Path

SPECIFY = re.compile(r"^\s*specify\b.*?^\s*endspecify\b", re.S | re.M)
DELAYED = re.compile(r"^\s*wire\s+([^;]*\bdelayed_[^;]*);", re.M)
INSTANCE = re.compile(r"^(\s*)(ihp_\w+)\s*\(", re.M)
COMBINATIONAL = re.compile(r"^primitive (ihp_mux\w*).*?^endprimitive", re.S | re.M)

# Verilator does not give sequential UDPs the timing of nonblocking assignments,
# and the link netlist then advanced a counter twice on one edge. These modules
# replace the sequential UDPs that the cells use with nonblocking registers. Set
# wins over reset, as in the tables they replace.
SEQUENTIAL = """
module ihp_dff_r (output reg q, input v, input clk, input d, input r, input xcr);
  always @(posedge clk or posedge r) begin
    if (r) q <= 1'b0;
    else q <= d;
  end
endmodule

module ihp_dff_sr_1 (output reg q, input v, input clk, input d, input s, input r, input xcr);
  always @(posedge clk or posedge s or posedge r) begin
    if (s) q <= 1'b1;
    else if (r) q <= 1'b0;
    else q <= d;
  end
endmodule

module ihp_latch (output reg q, input v, input clk, input d);
  always_latch begin
    if (clk) q = d;
  end
endmodule

module ihp_latch_r (output reg q, input v, input clk, input d, input r);
  always_latch begin
    if (r) q = 1'b0;
    else if (clk) q = d;
  end
endmodule
"""
REPLACED = {"ihp_dff_r", "ihp_dff_sr_1", "ihp_latch", "ihp_latch_r"}


def patch_module(text):
    # Verilator drops specify blocks, which leaves the timing-check copies of
    # the inputs undriven. Tie each delayed_X wire to its pin instead.
    names = []
    for declaration in DELAYED.findall(text):
        names += [name.strip() for name in declaration.split(",") if name.strip().startswith("delayed_")]
    ties = "".join(f"\tassign {name} = {name[len('delayed_'):]};\n" for name in names)
    text = SPECIFY.sub(ties.rstrip("\n"), text)

    # Name the primitive instances, which a module instance needs
    count = iter(range(1000))
    return INSTANCE.sub(lambda match: f"{match.group(1)}{match.group(2)} u_{match.group(2)}_{next(count)} (", text)


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: cell_models.py SG13G2_STDCELL_V SG13G2_UDP_V OUTPUT_V")
    cells, udps, target = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
    print(f"cell_models: reading {cells} and {udps}")
    modules = re.split(r"(?=^module\b)", cells.read_text(), flags=re.M)
    output = "".join(patch_module(module) for module in modules)
    if "specify" in output:
        sys.exit("cell_models: a specify block is left")

    # Keep the combinational UDPs and check that every other one is replaced
    udp_text = udps.read_text()
    used = set(re.findall(r"^\s*(ihp_\w+)\s+u_", output, re.M))
    combinational = {match.group(1): match.group(0) for match in COMBINATIONAL.finditer(udp_text)}
    missing = used - REPLACED - set(combinational)
    if missing:
        sys.exit(f"cell_models: no model for {', '.join(sorted(missing))}")
    output += "\n" + "\n\n".join(combinational[name] for name in sorted(used & set(combinational)))
    output += "\n" + SEQUENTIAL
    target.write_text(output)
    print(f"cell_models: wrote {len(modules) - 1} cells to {target}, {len(used & REPLACED)} sequential UDPs replaced")


if __name__ == "__main__":
    main()
