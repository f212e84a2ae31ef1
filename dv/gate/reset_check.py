#!/usr/bin/env python3
# ============================================================================
# reset_check.py : gate-level reset check of a netlist in Icarus
# ============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

# ----------------------------------------------------------------------------
# Designs
# ----------------------------------------------------------------------------

# Control inputs are held idle (low) through and after reset. Every other
# input except the clock and reset is driven X, so that a control output
# that depends on data is caught as well.
DESIGNS = {
    "cfy_top": {
        "idle": ["psel_i", "penable_i", "m_axi_awready_i", "m_axi_wready_i", "m_axi_bvalid_i",
                 "m_axi_arready_i", "m_axi_rvalid_i", "s_llr_tvalid_i", "s_enc_tvalid_i",
                 "m_enc_tready_i"],
        "check": ["pready_o", "pslverr_o", "m_axi_awvalid_o", "m_axi_wvalid_o", "m_axi_bready_o",
                  "m_axi_arvalid_o", "m_axi_rready_o", "s_llr_tready_o", "s_enc_tready_o",
                  "m_enc_tvalid_o", "irq_o"],
    },
    "cfy_regs": {
        "idle": ["psel_i", "penable_i", "events_i", "dec_busy_i", "enc_busy_i"],
        "check": ["pready_o", "pslverr_o", "abort_valid_o", "irq_o"],
    },
    "cfy_pcms": {
        "idle": ["start_i"],
        "check": ["done_o", "bank_rd_valid_o", "bank_release_o", "l1_wr_valid_o"],
    },
    "cfy_crc": {
        "idle": ["cand_start_i", "surv_valid_i", "stage_valid_i"],
        "check": ["early_term_o", "sel_valid_o"],
    },
    "cfy_enc": {
        "idle": ["s_enc_tvalid_i", "m_enc_tready_i", "ftab_wr_valid_i", "job_valid_i", "done_ready_i"],
        "check": ["s_enc_tready_o", "m_enc_tvalid_o", "job_ready_o", "done_valid_o"],
    },
    "cfy_mask": {
        "idle": ["cand_start_i", "ftab_wr_valid_i", "sym_req_valid_i", "cost_valid_i"],
        "check": ["scr_valid_o"],
    },
    "cfy_mpu": {
        "idle": ["op_valid_i"],
        "check": ["cost_valid_o"],
    },
    "cfy_seq": {
        "idle": ["bank_valid_i", "table_valid_i", "abort_valid_i", "pcms_done_i", "path_ready_i",
                 "surv_valid_i", "early_term_i"],
        "check": ["bank_ready_o", "table_ready_o", "table_release_o", "pcms_start_o", "cand_start_o",
                  "sym_req_valid_o", "psum_req_valid_o", "psum_l1_req_valid_o", "level_written_o",
                  "frozen_valid_o", "end_valid_o", "op_valid_o"],
    },
}

CLOCK = "clk_i"
RESET = "rst_ni"
PERIOD_NS = 2.222
RESET_CYCLES = 4
CHECK_CYCLES = 32

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_]\w*)\s*;")


def read_ports(netlist, top):
    """Returns [(direction, name, width)] of module top in netlist."""
    ports = []
    inside = False
    for line in netlist.read_text().splitlines():
        if re.match(rf"^\s*module\s+{re.escape(top)}\s*\(", line):
            inside = True
            continue
        if inside and re.match(r"^\s*endmodule\b", line):
            break
        if inside:
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    if not inside:
        sys.exit(f"reset_check: FAIL module {top} not found in {netlist}")
    if not ports:
        sys.exit(f"reset_check: FAIL no ports of {top} found in {netlist}")
    return ports


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------


def testbench(top, ports, idle, check):
    lines = ["`timescale 1ns/10ps", "module cfy_gate_reset_tb;", ""]
    connections = []
    for direction, name, width in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "inout":
            sys.exit(f"reset_check: FAIL inout port {name} is not handled")
        if direction == "output":
            lines.append(f"  wire {vector}{name};")
        elif name == CLOCK:
            lines.append(f"  reg {name} = 1'b0;")
        elif name == RESET:
            lines.append(f"  reg {name} = 1'b0;")
        elif name in idle:
            lines.append(f"  reg {vector}{name} = '0;")
        else:
            lines.append(f"  reg {vector}{name} = 'x;")
        connections.append(f"      .{name}({name})")
    lines += ["", f"  {top} u_dut (", ",\n".join(connections), "  );", ""]

    # A lone flop shows whether the cell models clock at all in this
    # simulator, so that a netlist whose flops never load cannot pass.
    lines += [
        "  reg probe_d = 1'b0;",
        "  reg probe_expect = 1'b1;",
        "  wire probe_qn;",
        f"  DFFHQNx1_ASAP7_75t_R u_probe (.QN(probe_qn), .D(probe_d), .CLK({CLOCK}));",
        "",
        f"  always #{PERIOD_NS / 2:.3f} {CLOCK} = ~{CLOCK};",
        "",
        "  integer cycle;",
        "  integer probe_errors = 0;",
        "  initial begin",
        f"    repeat ({RESET_CYCLES}) @(posedge {CLOCK});",
        f"    #{PERIOD_NS / 4:.3f} {RESET} = 1'b1;",
        f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
        f"      @(negedge {CLOCK});",
    ]
    for name in check:
        lines.append(f"      if (^{name} === 1'bx) $display(\"XOUT %0d {name} %b\", cycle, {name});")
    lines += [
        "      if (cycle > 0 && probe_qn !== probe_expect) probe_errors = probe_errors + 1;",
        "      probe_expect = probe_d;",
        "      probe_d = ~probe_d;",
        "    end",
        "    $display(\"PROBE %0d\", probe_errors);",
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
    parser = argparse.ArgumentParser(description="gate-level reset check")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", required=True, choices=sorted(DESIGNS))
    parser.add_argument("--work", type=Path, required=True, help="output folder")
    parser.add_argument("--models", type=Path, nargs="*", default=[],
                        help="extra simulation models, for example of memory macros")
    args = parser.parse_args()

    for tool in ("iverilog", "vvp"):
        if shutil.which(tool) is None:
            sys.exit(f"reset_check: FAIL {tool} not found")
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        sys.exit("reset_check: FAIL FLOW_HOME is not set")
    cells = Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    for path in [args.netlist] + models + args.models:
        if not path.is_file():
            sys.exit(f"reset_check: FAIL {path} not found")

    design = DESIGNS[args.top]
    ports = read_ports(args.netlist, args.top)
    names = {name for _, name, _ in ports}
    for name in design["idle"] + design["check"] + [CLOCK, RESET]:
        if name not in names:
            sys.exit(f"reset_check: FAIL port {name} not in {args.top}")

    args.work.mkdir(parents=True, exist_ok=True)
    bench = args.work / "cfy_gate_reset_tb.v"
    bench.write_text(testbench(args.top, ports, design["idle"], design["check"]))
    image = args.work / "cfy_gate_reset_tb.vvp"
    build = subprocess.run(
        ["iverilog", "-g2012", "-o", str(image), "-s", "cfy_gate_reset_tb", str(bench), str(args.netlist)]
        + [str(m) for m in models + args.models],
        capture_output=True, text=True)
    (args.work / "iverilog.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        print(build.stderr[-3000:], file=sys.stderr)
        sys.exit(f"reset_check: FAIL iverilog exited with {build.returncode}")

    run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True, timeout=3600)
    (args.work / "vvp.log").write_text(run.stdout + run.stderr)
    lines = run.stdout.splitlines()
    unknown = [line for line in lines if line.startswith("XOUT ")]
    probe = [line for line in lines if line.startswith("PROBE ")]
    if run.returncode != 0 or "DONE" not in lines or len(probe) != 1:
        sys.exit(f"reset_check: FAIL simulation did not finish (vvp exit {run.returncode})")
    if probe[0] != "PROBE 0":
        sys.exit("reset_check: FAIL the flop model does not clock in this simulator")

    first = {}
    for line in unknown:
        _, cycle, name, value = line.split()
        first.setdefault(name, (int(cycle), value))
    for name in design["check"]:
        state = f"X from cycle {first[name][0]} ({first[name][1]})" if name in first else "known"
        print(f"  {name:20} {state}")
    if first:
        sys.exit(f"reset_check: FAIL {args.top}: {len(first)} of {len(design['check'])} control outputs"
                 f" unknown within {CHECK_CYCLES} cycles of reset release")
    print(f"reset_check: {args.top}: {len(design['check'])} control outputs known for {CHECK_CYCLES}"
          f" cycles after reset release")
    return 0


if __name__ == "__main__":
    sys.exit(main())
