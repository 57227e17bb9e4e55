#!/usr/bin/env python3
"""Compare the Liberty function of every cell a netlist uses with the cell's Verilog model.

The Liberty side is the Verilog that Yosys writes after read_liberty. Each combinational cell
is driven through every input vector and each sequential cell through random clocked
sequences, in Icarus Verilog, and the outputs of the two models must agree exactly.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

CELL = re.compile(r"^\s*([A-Za-z0-9_]+_ASAP7_75t_[RLS]+)\s+\S+\s*\(", re.M)
MODULE = re.compile(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", re.M | re.S)
PORT = re.compile(r"^\s*(input|output)\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;", re.M)
SEQUENCE_STEPS = 256


def liberty_modules(path):
    modules = {}
    for name, _, body in MODULE.findall(Path(path).read_text()):
        ports = PORT.findall(body)
        modules[name] = ([p for d, p in ports if d == "input"], [p for d, p in ports if d == "output"])
    return modules


def bench(cells, modules):
    lines = ["`timescale 1ns/10ps", "module tb_cell_check;", "  integer errors = 0;", "  integer vectors = 0;",
             "  integer step;"]
    body = []
    for index, cell in enumerate(cells):
        inputs, outputs = modules[cell]
        prefix = f"c{index}_"
        for port in inputs:
            lines.append(f"  reg {prefix}{port};")
        for port in outputs:
            lines.append(f"  wire {prefix}lib_{port}, {prefix}model_{port};")
        lib_pins = ", ".join([f".{p}({prefix}{p})" for p in inputs] + [f".{p}({prefix}lib_{p})" for p in outputs])
        model_pins = ", ".join([f".{p}({prefix}{p})" for p in inputs] + [f".{p}({prefix}model_{p})" for p in outputs])
        lines.append(f"  lib_{cell} {prefix}lib ({lib_pins});")
        lines.append(f"  {cell} {prefix}model ({model_pins});")
        compare = " ".join(
            f"if ({prefix}lib_{p} !== {prefix}model_{p}) begin errors = errors + 1; "
            f"$display(\"MISMATCH {cell} {p}: liberty %b model %b\", {prefix}lib_{p}, {prefix}model_{p}); end"
            for p in outputs)
        if "CLK" in inputs:
            data = [p for p in inputs if p != "CLK"]
            body.append(f"    {prefix}CLK = 0;")
            body.append(f"    for (step = 0; step < {SEQUENCE_STEPS}; step = step + 1) begin")
            for port in data:
                body.append(f"      {prefix}{port} = $random;")
            body.append(f"      #1 {prefix}CLK = 1;")
            body.append(f"      #1 {compare}")
            body.append(f"      {prefix}CLK = 0;")
            body.append(f"      #1 {compare}")
            body.append("      vectors = vectors + 1;")
            body.append("    end")
        elif not inputs:
            body.append(f"    #1 {compare}")
            body.append("    vectors = vectors + 1;")
        else:
            width = len(inputs)
            concat = "{" + ", ".join(prefix + p for p in inputs) + "}"
            body.append(f"    for (step = 0; step < {1 << width}; step = step + 1) begin")
            body.append(f"      {concat} = step;")
            body.append(f"      #1 {compare}")
            body.append("      vectors = vectors + 1;")
            body.append("    end")
    lines.append("  initial begin")
    lines.extend(body)
    lines.append(f"    $display(\"cell check: {len(cells)} cells, %0d vectors, %0d mismatches\", vectors, errors);")
    lines.append("    if (errors == 0) $display(\"PASS cell_check\");")
    lines.append("    else $display(\"FAIL cell_check\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--liberty", required=True, help="Verilog written by Yosys from the Liberty files")
    parser.add_argument("--models", required=True, nargs="+", help="Verilog models of the cells")
    parser.add_argument("--netlist", required=True, nargs="+", help="netlists whose cells are checked")
    parser.add_argument("--work", required=True, help="folder for the bench and its simulation")
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    used = set()
    for netlist in args.netlist:
        used.update(CELL.findall(Path(netlist).read_text()))
    modules = liberty_modules(args.liberty)
    missing = sorted(cell for cell in used if cell not in modules)
    if missing:
        print("FAIL cell_check: no Liberty function for " + " ".join(missing))
        return 1
    cells = sorted(used)

    # the Liberty models under their own names, beside the platform's models
    renamed = re.sub(r"^module\s+(\w+)", r"module lib_\1", Path(args.liberty).read_text(), flags=re.M)
    (work / "liberty_cells.v").write_text(renamed)
    (work / "tb_cell_check.v").write_text(bench(cells, modules))
    build = ["iverilog", "-g2012", "-o", str(work / "cell_check.vvp"), str(work / "tb_cell_check.v"),
             str(work / "liberty_cells.v")] + args.models
    result = subprocess.run(build, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print("FAIL cell_check: the bench did not build")
        return 1
    result = subprocess.run(["vvp", "-n", str(work / "cell_check.vvp")], capture_output=True, text=True)
    print(result.stdout, end="")
    print("cells: " + " ".join(cells))
    return 0 if result.returncode == 0 and "PASS cell_check" in result.stdout else 1


if __name__ == "__main__":
    sys.exit(main())
