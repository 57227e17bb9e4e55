#!/usr/bin/env python3
"""Write every module of a Verilog netlist to a file of its own name, for Verilator's -y search.

Verilator's hierarchical build then reads, for each module, only the files that the module
needs instead of the whole netlist.
"""

import argparse
import sys
from pathlib import Path


def module_name(line):
    rest = line[len("module"):].lstrip()
    if rest.startswith("\\"):
        return rest[1:].split()[0]
    return rest.split("(")[0].split()[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("folder")
    parser.add_argument("--rename", nargs=2, metavar=("OLD", "NEW"), help="rename one module")
    args = parser.parse_args()

    folder = Path(args.folder)
    folder.mkdir(parents=True, exist_ok=True)
    pending = []
    current = None
    name = None
    count = 0
    with open(args.netlist) as netlist:
        for line in netlist:
            if current is None:
                if line.startswith("module "):
                    name = module_name(line)
                    if args.rename and name == args.rename[0]:
                        name = args.rename[1]
                        line = line.replace("module " + args.rename[0], "module " + name, 1)
                    current = open(folder / (name + ".v"), "w")
                    current.writelines(pending)
                    current.write(line)
                    pending = []
                elif line.startswith("(*"):
                    pending.append(line)
                else:
                    pending = []
            else:
                current.write(line)
                if line.startswith("endmodule"):
                    current.close()
                    current = None
                    count += 1
    if current is not None or count == 0:
        print(f"split_netlist: {args.netlist} holds no complete module", file=sys.stderr)
        return 1
    print(f"split_netlist: {count} modules into {folder}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
