#!/usr/bin/env python3
# ============================================================================
# report.py : synthesis, layout and timing summary by unit
# ============================================================================

import json
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
PATH_LINE = re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+[\^v]\s+(\S+)\s+\((\S+)\)\s*$")
LATCH_CELL = re.compile(r"^(DHL|DLL)x\d+_ASAP7")
FLOP_CELL = re.compile(r"^DFF\w*_ASAP7")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    return path.read_text().splitlines()


# ----------------------------------------------------------------------------
# Yosys cell statistics
# ----------------------------------------------------------------------------


def parse_stat(path):
    cells = None
    area = None
    types = {}
    for line in read_lines(path):
        match = re.match(r"^\s*(\d+)\s+(?:" + NUMBER + r"\s+)?cells\s*$", line)
        if match and cells is None:
            cells = int(match.group(1))
            continue
        match = re.match(r"^\s*Number of cells:\s+(\d+)\s*$", line)
        if match and cells is None:
            cells = int(match.group(1))
            continue
        match = re.match(r"^\s*Chip area for (?:top )?module '\\?(\S+)':\s+(" + NUMBER + r")\s*$", line)
        if match:
            area = float(match.group(2))
            continue
        match = re.match(r"^\s*(\d+)\s+(?:" + NUMBER + r"\s+)?(\w+_ASAP7_\w+|fake\w+)\s*$", line)
        if match:
            types[match.group(2)] = types.get(match.group(2), 0) + int(match.group(1))
    if cells is None or area is None:
        raise ReportError(f"{path}: cell count or chip area not found")
    return cells, area, types


def parse_check(path):
    for line in read_lines(path):
        match = re.match(r"^\s*Found and reported (\d+) problems?\.\s*$", line)
        if match:
            return int(match.group(1))
    raise ReportError(f"{path}: problem count not found")


# ----------------------------------------------------------------------------
# Timing report
# ----------------------------------------------------------------------------


def instance_of(pin):
    return pin.rsplit("/", 1)[0] if "/" in pin else pin


def parse_path(block, where):
    path = {"start": None, "end": None, "group": None, "type": None, "slack": None, "stages": []}
    arrival = True
    for line in block:
        if line.startswith("Startpoint:"):
            path["start"] = line.split()[1]
        elif line.startswith("Endpoint:"):
            path["end"] = line.split()[1]
        elif line.startswith("Path Group:"):
            path["group"] = line.split(":", 1)[1].strip()
        elif line.startswith("Path Type:"):
            path["type"] = line.split(":", 1)[1].strip()
        elif line.startswith("Corner:") or not line.strip():
            continue
        elif re.match(r"^\s*Delay\s+Time\s+Description", line) or re.match(r"^-+$", line.strip()):
            continue
        elif "data arrival time" in line:
            arrival = False
        elif re.match(rf"^\s*({NUMBER})\s+slack \((MET|VIOLATED)\)\s*$", line):
            path["slack"] = float(line.split()[0])
        elif arrival:
            match = PATH_LINE.match(line)
            if match:
                path["stages"].append((match.group(3), match.group(4)))
            elif not re.match(rf"^\s*{NUMBER}\s+{NUMBER}\s+(?:[\^v]\s+)?(clock |input external delay)", line):
                raise ReportError(f"{where}: unparsed path line: {line.strip()}")
        elif not re.match(rf"^\s*(?:{NUMBER}\s+)?{NUMBER}\s+[\^v]?\s*\S", line):
            raise ReportError(f"{where}: unparsed path line: {line.strip()}")
    if None in (path["start"], path["end"], path["group"], path["type"], path["slack"]) or not path["stages"]:
        raise ReportError(f"{where}: incomplete path report")
    if path["type"] not in ("max", "min"):
        raise ReportError(f"{where}: unknown path type {path['type']}")

    # Clock tree cells come before the launching register once clocks are
    # propagated, so the data path starts at the start point.
    starts = [i for i, (pin, _) in enumerate(path["stages"]) if instance_of(pin) == path["start"]]
    if not starts:
        raise ReportError(f"{where}: start point {path['start']} not on the path")
    path["stages"] = path["stages"][starts[0]:]
    ends = {instance_of(path["stages"][0][0]), instance_of(path["stages"][-1][0])}
    cells = []
    for pin, cell in path["stages"]:
        inst = instance_of(pin)
        if inst not in ends and cell not in ("in", "out") and inst not in cells:
            cells.append(inst)
    path["depth"] = len(cells)
    return path


def parse_timing(path):
    lines = read_lines(path)
    if not lines or not lines[0].startswith("design "):
        raise ReportError(f"{path}: design line missing")
    if lines[-1].strip() != "end":
        raise ReportError(f"{path}: report is truncated")
    design = lines[0].split()[1]
    header = {}
    corners = {}
    corner = None
    block = []

    def close_block(number):
        if block:
            corners[corner]["paths"].append(parse_path(block, f"{path}:{number}"))
            block.clear()

    for number, line in enumerate(lines[1:-1], start=2):
        if line.startswith("corner "):
            close_block(number)
            corner = line.split()[1]
            corners[corner] = {"setup": None, "hold": None, "tns": None, "paths": []}
            continue
        match = re.match(rf"^(period|unrouted) ({NUMBER})\s*$", line)
        if match and corner is None:
            header[match.group(1)] = float(match.group(2))
            continue
        if corner is None:
            raise ReportError(f"{path}:{number}: line before the first corner")
        match = re.match(rf"^worst (setup|hold) ({NUMBER}|-?INF)\s*$", line, re.IGNORECASE)
        if match:
            corners[corner][match.group(1)] = float(match.group(2))
            continue
        match = re.match(rf"^tns ({NUMBER})\s*$", line)
        if match:
            corners[corner]["tns"] = float(match.group(1))
            continue
        if line.startswith("Startpoint:"):
            close_block(number)
        if line.strip() == "No paths found.":
            continue
        if block or line.startswith("Startpoint:"):
            block.append(line)
        elif line.strip():
            raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
    close_block(len(lines))
    if not corners:
        raise ReportError(f"{path}: no corner sections")
    for name, data in corners.items():
        if None in (data["setup"], data["hold"], data["tns"]):
            raise ReportError(f"{path}: corner {name} lacks worst setup, worst hold or TNS")
    return design, header, corners


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------


def unit_of(design, group):
    if design != "cfy_top":
        return design if group == "clk" else f"{design}/{group}"
    if group == "clk":
        return "cfy_top"
    return "cfy_" + group[2:] if group.startswith("u_") else group


def print_paths(design, corners, kinds):
    """Prints the worst path of each unit per corner and check; returns True on a failure."""
    failed = False
    for name, data in corners.items():
        for kind, check in kinds:
            units = {}
            for path in data["paths"]:
                if path["type"] == kind:
                    units.setdefault(unit_of(design, path["group"]), []).append(path)
            order = sorted(units, key=lambda u: min(p["slack"] for p in units[u]))
            failing = [u for u in order if min(p["slack"] for p in units[u]) < 0]
            if failing:
                print(f"\nfailing {check} paths at {name} (slack ps, logic depth, start -> end)")
            for unit in failing:
                for path in sorted(units[unit], key=lambda p: p["slack"]):
                    if path["slack"] < 0:
                        print(f"  {unit:20} {path['slack']:8.1f} {path['depth']:4}  "
                              f"{path['start']} -> {path['end']}")
            passing = [u for u in order if u not in failing]
            if passing:
                print(f"\npassing {check} at {name} (worst slack ps, logic depth)")
                for unit in passing:
                    path = min(units[unit], key=lambda p: p["slack"])
                    print(f"  {unit:20} {path['slack']:8.1f} {path['depth']:4}  "
                          f"{path['start']} -> {path['end']}")
            if data[check] < 0:
                failed = True
    return failed


def print_corners(corners):
    for name, data in corners.items():
        print(f"corner {name:3}  worst setup {data['setup']:9.1f} ps  TNS {data['tns']:11.1f} ps"
              f"  worst hold {data['hold']:8.1f} ps")


def synth_main(folder):
    try:
        cells, area, types = parse_stat(folder / "synth_stat.txt")
        problems = parse_check(folder / "synth_check.txt")
        design, _, corners = parse_timing(folder / "cfy_timing.rpt")
    except ReportError as error:
        print(f"report.py: FAIL {error}", file=sys.stderr)
        return 1

    macros = {name: count for name, count in types.items() if name.startswith("fake")}
    latches = sum(count for name, count in types.items() if LATCH_CELL.match(name))
    flops = sum(count for name, count in types.items() if FLOP_CELL.match(name))
    print(f"design   {design}")
    print(f"cells    {cells}")
    print(f"area     {area:.1f} um2")
    print(f"macros   {sum(macros.values())}" + "".join(f"  {n} x{c}" for n, c in sorted(macros.items())))
    print(f"flops    {flops}")
    print(f"latches  {latches}")
    print(f"problems {problems} (yosys check)")
    print_corners(corners)

    failed = latches > 0 or problems > 0
    failed |= print_paths(design, corners, [("max", "setup")])
    if failed:
        print("\nreport.py: FAIL negative setup slack, latches or check problems", file=sys.stderr)
        return 2
    return 0


# ----------------------------------------------------------------------------
# Layout summary
# ----------------------------------------------------------------------------

# ASAP7 at 450 MHz, in ps
CLOCK_PERIOD = 2222.0
CORNERS = ("WC", "BC")
DRC_LINE = re.compile(r"^\s*(violation type:|srcs:|bbox\s*=|comment:|layer:|type:)")
STEP_LOG = re.compile(r"^\d_\d+_\w+\.log$|^\d_\w+\.log$")
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+)(?:\.\d+)?\[h:\]min:sec\..*Peak memory: (\d+)KB\.")


def parse_drc(path):
    count = 0
    for number, line in enumerate(read_lines(path), start=1):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line.strip()}")
        if line.lstrip().startswith("violation type:"):
            count += 1
    return count


def parse_metrics(path):
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    keys = {
        "instances": "finish__design__instance__count__stdcell",
        "taps": "finish__design__instance__count__class:tap_cell",
        "area": "finish__design__instance__area",
        "utilization": "finish__design__instance__utilization",
        "macros": "finish__design__instance__count__macros",
    }
    values = {}
    for name, key in keys.items():
        if key not in metrics:
            raise ReportError(f"{path}: {key} not found")
        values[name] = float(metrics[key])
    return values


def parse_logs(folder):
    """Sums the run time of the flow steps and takes their peak memory."""
    seconds = 0
    peak_kb = 0
    logs = sorted(p for p in folder.glob("*.log") if STEP_LOG.match(p.name))
    if not logs:
        raise ReportError(f"{folder}: no step logs")
    for log in logs:
        found = None
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.search(line)
            if match:
                found = match
        if found is None:
            raise ReportError(f"{log}: elapsed time line not found")
        hours, minutes, secs, kb = found.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + int(secs)
        peak_kb = max(peak_kb, int(kb))
    return seconds, peak_kb


def pnr_main(reports, logs):
    try:
        cells, _, _ = parse_stat(reports / "synth_stat.txt")
        design, header, corners = parse_timing(reports / "cfy_pnr.rpt")
        drc = parse_drc(reports / "5_route_drc.rpt")
        metrics = parse_metrics(logs / "6_report.json")
        seconds, peak_kb = parse_logs(logs)
        for key in ("period", "unrouted"):
            if key not in header:
                raise ReportError(f"{reports / 'cfy_pnr.rpt'}: {key} line missing")
        for corner in CORNERS:
            if corner not in corners:
                raise ReportError(f"{reports / 'cfy_pnr.rpt'}: corner {corner} missing")
    except ReportError as error:
        print(f"report.py: FAIL {error}", file=sys.stderr)
        return 1

    unrouted = int(header["unrouted"])
    print(f"design      {design}")
    print(f"cells       {cells} after synthesis, {int(metrics['instances'])} after routing"
          f" ({int(metrics['taps'])} tap cells)")
    print(f"macros      {int(metrics['macros'])}")
    print(f"area        {metrics['area']:.1f} um2, utilization {100 * metrics['utilization']:.1f}%")
    print(f"period      {header['period']:.1f} ps")
    print(f"unrouted    {unrouted}")
    print(f"drc         {drc}")
    print(f"run time    {seconds // 3600}:{seconds // 60 % 60:02}:{seconds % 60:02}"
          f"  peak memory {peak_kb / 1024:.0f} MB")
    print_corners(corners)

    failed = print_paths(design, corners, [("max", "setup"), ("min", "hold")])
    problems = []
    if header["period"] != CLOCK_PERIOD:
        problems.append(f"clock period {header['period']} ps, not {CLOCK_PERIOD} ps")
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if drc:
        problems.append(f"{drc} router DRC violations")
    if failed:
        problems.append("negative setup or hold slack")
    if problems:
        print(f"\nreport.py: FAIL {design}: " + ", ".join(problems), file=sys.stderr)
        return 2
    return 0


def main():
    args = sys.argv[1:]
    if len(args) == 1:
        return synth_main(Path(args[0]))
    if len(args) == 3 and args[0] == "--pnr":
        return pnr_main(Path(args[1]), Path(args[2]))
    print("usage: report.py REPORTS_DIR | report.py --pnr REPORTS_DIR LOGS_DIR", file=sys.stderr)
    return 1


if __name__ == "__main__":
    sys.exit(main())
