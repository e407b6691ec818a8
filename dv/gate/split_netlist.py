#!/usr/bin/env python3
"""Split the synthesized netlist into one file per unit plus the top."""

import argparse
import pathlib
import re

# Yosys names each unit like \mtoe_rx_tcp$mtoe_top.u_rx_tcp. We rename it
# to the plain unit name, which is also the name of the wrapper module that
# Verilator writes for the unit's library.
UNIT_NAME = re.compile(r"\\(mtoe_\w+)\$mtoe_top\.u_\w+\s")
MODULE = re.compile(r"^module\s+([\w$]+)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    units = []
    handle = None

    # One file per module, without the attributes between modules
    with open(args.netlist) as netlist:
        for line in netlist:
            line = UNIT_NAME.sub(lambda match: match.group(1) + " ", line)
            found = MODULE.match(line)
            if found:
                name = found.group(1)
                if name != "mtoe_top":
                    units.append(name)
                handle = open(out / f"{name}.v", "w")
            if handle:
                handle.write(line)
            if line.startswith("endmodule") and handle:
                handle.close()
                handle = None

    if not (out / "mtoe_top.v").exists():
        raise SystemExit("FAIL: no mtoe_top in the netlist")
    (out / "units.txt").write_text("".join(f"{name}\n" for name in units))


if __name__ == "__main__":
    main()
