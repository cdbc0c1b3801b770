#!/usr/bin/env python3
"""Pick one module out of a gate netlist, write its ports as a black box, or list its clocks and resets."""

import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\\\S+|[\w$]+)\s*[(;]")
INPUT = re.compile(r"^\s*input\s+(?:\[[^\]]*\]\s*)?(\\\S+|[\w$]+)\s*;")

CLOCKS = ("clk", "tck")
RESETS = ("rst_n", "trst_n")


def modules(text):
    """Split a netlist into its modules, by name."""
    found = {}
    name = None
    lines = []
    for line in text.splitlines(keepends=True):
        if name is None:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                lines = [line]
            continue
        lines.append(line)
        if line.strip().startswith("endmodule"):
            if name in found:
                raise ValueError(f"module {name} is written twice")
            found[name] = "".join(lines)
            name = None
    if name is not None:
        raise ValueError(f"module {name} has no endmodule")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("module", help="module to pick")
    parser.add_argument("--output", type=Path, help="file that gets the module alone")
    parser.add_argument("--ports", type=Path, help="file that gets the module's ports alone, as a black box")
    parser.add_argument("--controls", action="store_true",
                        help="print the clock and reset inputs of the module, one word each")
    args = parser.parse_args()

    try:
        found = modules(args.netlist.read_text())
    except (OSError, ValueError) as error:
        print(f"netlist: {error}", file=sys.stderr)
        return 1
    if args.module not in found:
        print(f"netlist: no module {args.module} in {args.netlist}", file=sys.stderr)
        return 1
    text = found[args.module]

    if args.output:
        args.output.write_text(text)
        cells = sum(1 for line in text.splitlines() if re.match(r"^\s+[\w$\\]\S*\s+(\\\S+|[\w$]+)\s*\(", line))
        print(f"netlist: {args.module} written to {args.output.name}, {cells} instances")
    if args.ports:
        lines = text.splitlines(keepends=True)
        end = next(number for number, line in enumerate(lines) if line.rstrip().endswith(";"))
        declarations = [line for line in lines[end + 1:] if re.match(r"^\s*(input|output|inout)\b", line)]
        # Mark the stub, because the checker refuses an empty module that is not marked as a box
        args.ports.write_text("(* blackbox *)\n" + "".join(lines[:end + 1]) + "".join(declarations) + "endmodule\n")
        print(f"netlist: ports of {args.module} written to {args.ports.name}, {len(declarations)} declarations")
    if args.controls:
        inputs = {match.group(1) for match in map(INPUT.match, text.splitlines()) if match}
        print(" ".join(name for name in CLOCKS + RESETS if name in inputs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
