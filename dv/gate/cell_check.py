#!/usr/bin/env python3
# ============================================================================
# cell_check.py : liberty cell logic against the ASAP7 Verilog models
# ============================================================================

import argparse
import os
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

# ----------------------------------------------------------------------------
# Setup
# ----------------------------------------------------------------------------

CELL = re.compile(r"^\s*([A-Za-z0-9_]+_ASAP7_75t_R)\s+\S+\s*\(", re.MULTILINE)
MODULE = re.compile(r"^module\s+(\w+)\s*\(([^)]*)\)\s*;(.*?)^endmodule", re.MULTILINE | re.DOTALL)
DECLARATION = re.compile(r"^\s*(input|output)\s+([^;]+);", re.MULTILINE)
CLOCKS = ("CLK",)
ASYNC = ("RESETN", "SETN")
CYCLES = 400
PERIOD_NS = 10


def cells_of(netlists):
    cells = set()
    for netlist in netlists:
        cells |= set(CELL.findall(netlist.read_text()))
    return sorted(cells)


def verilog_ports(models):
    """Returns {cell: (inputs, outputs)} from the ASAP7 Verilog models."""
    ports = {}
    for path in models:
        for name, _, body in MODULE.findall(path.read_text(errors="replace")):
            inputs, outputs = [], []
            for direction, names in DECLARATION.findall(body):
                listed = [n.strip() for n in names.split(",") if n.strip()]
                (inputs if direction == "input" else outputs).extend(listed)
            ports[name] = (inputs, outputs)
    return ports


# ----------------------------------------------------------------------------
# Liberty logic
# ----------------------------------------------------------------------------


def liberty_models(cells, libs, work):
    """Writes the cells as logic from their liberty views, renamed NAME_lib."""
    script = "".join(f"read_liberty -ignore_miss_func {lib}; " for lib in libs)
    script += "select " + " ".join(cells) + "; "
    script += f"write_verilog -noattr -selected {work / 'liberty_raw.v'}"
    run = subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"), "-p", script],
                         capture_output=True, text=True)
    if run.returncode != 0:
        print(run.stderr[-3000:], file=sys.stderr)
        sys.exit(f"cell_check: FAIL yosys exited with {run.returncode}")
    text = (work / "liberty_raw.v").read_text()
    found = set(re.findall(r"^module\s+(\w+)\s*\(", text, re.MULTILINE))
    missing = [cell for cell in cells if cell not in found]
    if missing:
        sys.exit("cell_check: FAIL no liberty view of " + ", ".join(missing))
    text = re.sub(r"^module\s+(\w+)\s*\(", r"module \1_lib(", text, flags=re.MULTILINE)
    path = work / "liberty_models.v"
    path.write_text(text)
    return path


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

# Inputs change on the falling clock edge and outputs are compared just
# before the next one. An asynchronous control is asserted one cycle in
# eight, and never together with the other, which no netlist here does.
def testbench(cells, ports, seed):
    rng = random.Random(seed)
    lines = ["`timescale 1ns/10ps", "module cfy_cell_check_tb;", "",
             "  reg clk = 1'b0;", "  integer cycle;", "  integer errors = 0;", "  integer unknown = 0;", ""]
    checks = []
    drives = []
    for index, cell in enumerate(cells):
        inputs, outputs = ports[cell]
        data = [name for name in inputs if name not in CLOCKS]
        for name in data:
            lines.append(f"  reg in{index}_{name} = 1'b0;")
        for name in outputs:
            lines.append(f"  wire gold{index}_{name};")
            lines.append(f"  wire test{index}_{name};")
        for suffix, prefix in (("", "gold"), ("_lib", "test")):
            pins = [f".{name}({'clk' if name in CLOCKS else f'in{index}_{name}'})" for name in inputs]
            pins += [f".{name}({prefix}{index}_{name})" for name in outputs]
            lines.append(f"  {cell}{suffix} u_{prefix}{index} ({', '.join(pins)});")
        lines.append("")
        for name in outputs:
            checks.append(
                f"      if (gold{index}_{name} === 1'bx) unknown = unknown + 1;\n"
                f"      else if (gold{index}_{name} !== test{index}_{name}) begin\n"
                f"        errors = errors + 1;\n"
                f"        $display(\"MISMATCH {cell} {name} cycle %0d verilog %b liberty %b\", cycle,"
                f" gold{index}_{name}, test{index}_{name});\n"
                f"      end")
        asynchronous = [name for name in data if name in ASYNC]
        plain = [name for name in data if name not in ASYNC]
        drive = [f"      in{index}_{name} = $random(seed);" for name in plain]
        if asynchronous:
            drive += [f"      in{index}_{name} = 1'b1;" for name in asynchronous]
            drive.append(f"      pick = $random(seed) & 15;")
            for position, name in enumerate(asynchronous):
                drive.append(f"      if (pick == {position}) in{index}_{name} = 1'b0;")
        drives.append("\n".join(drive))
    lines += [
        f"  integer seed = {rng.randrange(1 << 30)};",
        "  integer pick;",
        f"  always #{PERIOD_NS // 2} clk = ~clk;",
        "",
        "  initial begin",
        f"    for (cycle = 0; cycle < {CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge clk);",
        "      if (cycle > 1) begin",
    ]
    lines += ["  " + line for check in checks for line in check.splitlines()]
    lines += ["      end"]
    lines += drives
    lines += [
        "    end",
        "    $display(\"UNKNOWN %0d\", unknown);",
        "    $display(\"ERRORS %0d\", errors);",
        "    $display(\"DONE\");",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description="liberty cell logic against the Verilog models")
    parser.add_argument("netlists", type=Path, nargs="+")
    parser.add_argument("--libs", type=Path, nargs="+", required=True)
    parser.add_argument("--work", type=Path, required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    for tool in ("yosys", "iverilog", "vvp"):
        if shutil.which(tool) is None:
            sys.exit(f"cell_check: FAIL {tool} not found")
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        sys.exit("cell_check: FAIL FLOW_HOME is not set")
    stdcell = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(stdcell.glob("*RVT*.v")) + [stdcell / "empty.v"]
    for path in args.netlists + args.libs + models:
        if not path.is_file():
            sys.exit(f"cell_check: FAIL {path} not found")

    ports = verilog_ports(models)
    cells = cells_of(args.netlists)
    if not cells:
        sys.exit("cell_check: FAIL no ASAP7 cells in the netlists")
    unknown = [cell for cell in cells if cell not in ports]
    if unknown:
        sys.exit("cell_check: FAIL no Verilog model of " + ", ".join(unknown))

    # Cells without outputs (taps, fillers, decaps) carry no logic
    logic = [cell for cell in cells if ports[cell][1]]
    args.work.mkdir(parents=True, exist_ok=True)
    library = liberty_models(logic, args.libs, args.work)
    bench = args.work / "cfy_cell_check_tb.v"
    bench.write_text(testbench(logic, ports, args.seed))

    image = args.work / "cfy_cell_check_tb.vvp"
    build = subprocess.run(["iverilog", "-g2012", "-o", str(image), "-s", "cfy_cell_check_tb", str(bench),
                            str(library)] + [str(m) for m in models], capture_output=True, text=True)
    (args.work / "iverilog.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        print(build.stderr[-3000:], file=sys.stderr)
        sys.exit(f"cell_check: FAIL iverilog exited with {build.returncode}")
    run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True, timeout=600)
    (args.work / "vvp.log").write_text(run.stdout + run.stderr)
    lines = run.stdout.splitlines()
    totals = {line.split()[0]: int(line.split()[1]) for line in lines
              if re.match(r"^(UNKNOWN|ERRORS) \d+$", line)}
    if run.returncode != 0 or "DONE" not in lines or len(totals) != 2:
        sys.exit(f"cell_check: FAIL simulation did not finish (vvp exit {run.returncode})")
    for line in [line for line in lines if line.startswith("MISMATCH")][:20]:
        print("  " + line)
    compares = (CYCLES - 2) * sum(len(ports[cell][1]) for cell in logic)
    if totals["ERRORS"] or totals["UNKNOWN"]:
        sys.exit(f"cell_check: FAIL {totals['ERRORS']} mismatches and {totals['UNKNOWN']} unknown outputs"
                 f" in {compares} compares of {len(logic)} cells")
    print(f"cell_check: {len(logic)} cell types with logic (of {len(cells)} used) agree over {compares} compares")
    return 0


if __name__ == "__main__":
    sys.exit(main())
