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
    path = {"start": None, "end": None, "check": None, "group": None, "type": None, "slack": None,
            "stages": [], "times": []}
    arrival = True
    for line in block:
        if line.startswith("Startpoint:"):
            path["start"] = line.split()[1]
        elif line.startswith("Endpoint:"):
            path["end"] = line.split()[1]
            match = re.search(r"\((recovery|removal) check", line)
            path["check"] = match.group(1) if match else "data"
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
                path["times"].append(float(match.group(2)))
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
    path["times"] = path["times"][starts[0]:]
    ends = {instance_of(path["stages"][0][0]), instance_of(path["stages"][-1][0])}
    cells = []
    for pin, cell in path["stages"]:
        inst = instance_of(pin)
        if inst not in ends and cell not in ("in", "out") and inst not in cells:
            cells.append(inst)
    path["depth"] = len(cells)
    return path


def parse_timing(path):
    """Returns the design, header, corners and cross sections of a timing report."""
    lines = read_lines(path)
    if not lines or not lines[0].startswith("design "):
        raise ReportError(f"{path}: design line missing")
    if lines[-1].strip() != "end":
        raise ReportError(f"{path}: report is truncated")
    design = lines[0].split()[1]
    header = {"instances": {}, "reset": {}}
    corners = {}
    cross = {}
    corner = None
    target = None
    block = []

    def close_block(number):
        if block:
            target.append(parse_path(block, f"{path}:{number}"))
            block.clear()

    for number, line in enumerate(lines[1:-1], start=2):
        if line.startswith("corner "):
            close_block(number)
            corner = line.split()[1]
            corners[corner] = {"setup": None, "hold": None, "tns": None, "paths": []}
            target = corners[corner]["paths"]
            continue
        match = re.match(r"^cross (\w+) (max|min) (\S+)\s*$", line)
        if match:
            close_block(number)
            target = cross.setdefault(match.groups(), [])
            corner = None
            continue
        match = re.match(r"^reset (\w+) (max|min)\s*$", line)
        if match:
            close_block(number)
            target = header["reset"].setdefault(match.groups(), [])
            corner = None
            continue
        match = re.match(rf"^(period|unrouted) ({NUMBER})\s*$", line)
        if match and target is None:
            header[match.group(1)] = float(match.group(2))
            continue
        if line.startswith("stamp ") and target is None:
            header["stamp"] = line[len("stamp "):].strip()
            continue
        match = re.match(r"^instance (\S+) (\S+)\s*$", line)
        if match and target is None:
            header["instances"][match.group(1)] = match.group(2)
            continue
        if target is None:
            raise ReportError(f"{path}:{number}: line before the first corner")
        match = re.match(rf"^worst (setup|hold) ({NUMBER}|-?INF)\s*$", line, re.IGNORECASE)
        if match and corner is not None:
            corners[corner][match.group(1)] = float(match.group(2))
            continue
        match = re.match(rf"^tns ({NUMBER})\s*$", line)
        if match and corner is not None:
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
    return design, header, corners, cross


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
        design, _, corners, _ = parse_timing(folder / "cfy_timing.rpt")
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
# Bottom-up summary
# ----------------------------------------------------------------------------

PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(-?\d+):(-?\d+)\]\s+)?\\?(\S+?)\s*;\s*$")
MODULE_LINE = re.compile(r"^module\s+\\?([^\s(]+)\s*\(")
UNIT_CHECKS = (("WC", "max", "WC setup"), ("BC", "max", "BC setup"), ("BC", "min", "BC hold"))


def read_stamp(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    with path.open() as text:
        first = text.readline()
    return first[3:].strip() if first.startswith("// ") else first.strip()


def module_ports(path):
    """Returns {module: {port: (direction, width)}} of a Yosys netlist."""
    modules = {}
    ports = None
    with path.open() as netlist:
        for line in netlist:
            match = MODULE_LINE.match(line)
            if match:
                ports = modules.setdefault(match.group(1), {})
                continue
            if line.startswith("endmodule"):
                ports = None
                continue
            match = PORT_DECL.match(line) if ports is not None else None
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports[name] = (direction, width)
    return modules


def check_ports(unit, netlist, expected):
    """Compares the ports of a unit netlist with the black box seen from cfy_top."""
    modules = module_ports(netlist)
    if unit not in modules:
        raise ReportError(f"{netlist}: module {unit} not found")
    found = modules[unit]
    for name in sorted(set(expected) | set(found)):
        if name not in found:
            raise ReportError(f"{netlist}: port {name} of the cfy_top instance is missing")
        if name not in expected:
            raise ReportError(f"{netlist}: port {name} is not on the cfy_top instance")
        if found[name] != expected[name]:
            raise ReportError(f"{netlist}: port {name} is {found[name][0]} [{found[name][1]}], "
                              f"the cfy_top instance has {expected[name][0]} [{expected[name][1]}]")


def parse_record(path, stamp, exclude):
    """Reads the stamped synthesis record of a unit: cells, area, flops, macros, time and memory."""
    if read_stamp(path) != stamp:
        raise ReportError(f"{path}: stamp {read_stamp(path)!r} is not of this snapshot")
    cells, area, types = parse_stat(path)
    problems = parse_check(path)
    for line in read_lines(path):
        match = re.match(rf"^\s*(\d+)\s+(?:-|{NUMBER})\s+(\w+)\s*$", line)
        if match and match.group(2) in exclude:
            cells -= int(match.group(1))
    seconds = 0
    peak_kb = 0
    steps = 0
    for line in read_lines(path):
        match = ELAPSED.search(line)
        if match:
            hours, minutes, secs, kb = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + int(secs)
            peak_kb = max(peak_kb, int(kb))
            steps += 1
    if steps != 2:
        raise ReportError(f"{path}: {steps} elapsed time lines, not 2")
    return {
        "cells": cells,
        "area": area,
        "flops": sum(count for name, count in types.items() if FLOP_CELL.match(name)),
        "latches": sum(count for name, count in types.items() if LATCH_CELL.match(name)),
        "macros": sum(count for name, count in types.items() if name.startswith("fake")),
        "problems": problems,
        "seconds": seconds,
        "peak_kb": peak_kb,
    }


def group_of(pin, instances):
    head = pin.split("/", 1)[0] if "/" in pin else None
    return head if head in instances else None


def units_along(path, instances):
    """Returns [(unit instance, ps spent in it)] along a path, in order."""
    along = []
    last = path["times"][0]
    for (pin, _), time in zip(path["stages"], path["times"]):
        group = group_of(pin, instances)
        if group is None:
            continue
        if not along or along[-1][0] != group:
            along.append([group, 0.0])
        along[-1][1] += time - last
        last = time
    return along


def top_main(results, reports):
    try:
        stamp = read_stamp(results / "snapshot.txt")
        commit = read_lines(results / "snapshot.txt")[1:2]
        if not commit or not commit[0].startswith("commit "):
            raise ReportError(f"{results / 'snapshot.txt'}: commit line missing")
        ports = results / "unit_ports.v"
        if read_stamp(ports) != stamp:
            raise ReportError(f"{ports}: stamp is not of this snapshot")
        expected = module_ports(ports)
        if not expected:
            raise ReportError(f"{ports}: no unit found")
        design, header, corners, cross = parse_timing(reports / "cfy_timing.rpt")
        instances = header["instances"]
        if header.get("stamp") != stamp:
            raise ReportError(f"{reports / 'cfy_timing.rpt'}: timed netlist stamp {header.get('stamp')!r} "
                              "is not of this snapshot")
        if sorted(instances.values()) != sorted(expected):
            raise ReportError(f"{reports / 'cfy_timing.rpt'}: instances {sorted(instances.values())} "
                              f"are not the units {sorted(expected)}")

        unit_stamps = {}
        for line in read_lines(results / "snapshot.txt")[2:]:
            fields = line.split()
            if len(fields) != 3 or fields[0] != "unit":
                raise ReportError(f"{results / 'snapshot.txt'}: unparsed line {line!r}")
            unit_stamps[fields[1]] = fields[2]

        records = {}
        for unit in expected:
            netlist = results / "units" / f"{unit}.v"
            if not netlist.is_file():
                raise ReportError(f"{netlist}: unit netlist missing")
            if unit not in unit_stamps:
                raise ReportError(f"{results / 'snapshot.txt'}: no stamp for unit {unit}")
            if read_stamp(netlist) != unit_stamps[unit]:
                raise ReportError(f"{netlist}: stamp {read_stamp(netlist)!r} is not of this snapshot")
            check_ports(unit, netlist, expected[unit])
            records[unit] = parse_record(results / "units" / f"{unit}.txt", unit_stamps[unit], ())
            alone_path = results / "units" / f"{unit}.alone.rpt"
            _, alone_header, alone_corners, _ = parse_timing(alone_path)
            if alone_header.get("stamp") != unit_stamps[unit]:
                raise ReportError(f"{alone_path}: stamp {alone_header.get('stamp')!r} is not of this snapshot")
            if "WC" not in alone_corners:
                raise ReportError(f"{alone_path}: corner WC missing")
            records[unit]["alone"] = alone_corners["WC"]["setup"]
        if read_stamp(results / "units" / "cfy_top.v") != stamp:
            raise ReportError(f"{results / 'units' / 'cfy_top.v'}: stamp is not of this snapshot")
        records["cfy_top"] = parse_record(results / "units" / "cfy_top.txt", stamp, set(expected))

        groups = {name: {} for name in list(instances) + ["cfy_top"]}
        for corner, delay, check in UNIT_CHECKS:
            if corner not in corners:
                raise ReportError(f"{reports / 'cfy_timing.rpt'}: corner {corner} missing")
            for path in corners[corner]["paths"]:
                if path["type"] == delay and path["group"] in groups:
                    worst = groups[path["group"]].get(check)
                    if worst is None or path["slack"] < worst["slack"]:
                        groups[path["group"]][check] = path
            for name, found in groups.items():
                if check not in found:
                    raise ReportError(f"{reports / 'cfy_timing.rpt'}: no {check} path in group {name}")
        crossing = {}
        for corner, delay, _ in (UNIT_CHECKS[0], UNIT_CHECKS[2]):
            for name in instances:
                if (corner, delay, name) not in cross:
                    raise ReportError(f"{reports / 'cfy_timing.rpt'}: cross section {corner} {delay} {name} missing")
                for path in cross[(corner, delay, name)]:
                    start = group_of(path["start"], instances)
                    end = group_of(path["end"], instances)
                    if start and end and start != end:
                        crossing.setdefault((corner, delay), []).append(path)
    except ReportError as error:
        print(f"report.py: FAIL {error}", file=sys.stderr)
        return 1

    print(f"design   {design}, bottom up")
    print(f"{stamp}, {commit[0]}")
    rows = [(instances[name], name) for name in instances] + [("cfy_top", "cfy_top")]
    rows.sort(key=lambda row: records[row[0]]["cells"])
    print(f"\n{'unit':10} {'instance':9} {'cells':>9} {'area um2':>11} {'flops':>7} {'macros':>6}"
          f" {'WC setup':>9} {'BC setup':>9} {'BC hold':>8} {'depth':>5} {'alone':>9} {'synth':>8} {'peak MB':>7}")
    for unit, name in rows:
        record = records[unit]
        found = groups[name]
        seconds = record["seconds"]
        print(f"{unit:10} {name if name != unit else '(own)':9} {record['cells']:9,} {record['area']:11.1f}"
              f" {record['flops']:7,} {record['macros']:6}"
              f" {found['WC setup']['slack']:9.1f} {found['BC setup']['slack']:9.1f}"
              f" {found['BC hold']['slack']:8.1f} {found['WC setup']['depth']:5}"
              f" {format(record['alone'], '9.1f') if 'alone' in record else '-':>9}"
              f" {seconds // 3600}:{seconds // 60 % 60:02}:{seconds % 60:02} {record['peak_kb'] / 1024:7.0f}")
    total = {key: sum(record[key] for record in records.values())
             for key in ("cells", "area", "flops", "macros", "latches", "problems")}
    print(f"{'total':20} {total['cells']:9,} {total['area']:11.1f} {total['flops']:7,} {total['macros']:6}"
          f" {corners['WC']['setup']:9.1f} {corners['BC']['setup']:9.1f} {corners['BC']['hold']:8.1f}")
    print(f"latches {total['latches']}, yosys check problems {total['problems']}")
    print_corners(corners)

    for (corner, delay, check) in (UNIT_CHECKS[0], UNIT_CHECKS[2]):
        paths = sorted(crossing.get((corner, delay), []), key=lambda path: path["slack"])
        print(f"\nworst {check} across units, one per pair"
              " (slack ps, logic depth, units along with ps spent in each, start -> end)")
        for path in paths:
            along = " > ".join(f"{instances[name]} {spent:.0f}" for name, spent in units_along(path, instances))
            print(f"  {path['slack']:8.1f} {path['depth']:4}  {along}\n"
                  f"                 {path['start']} -> {path['end']}")

    if corners["WC"]["setup"] < 0 or total["latches"] or total["problems"]:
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


def print_reset(sections):
    """Prints the worst path from rst_ni of each check kind; returns True on a failure."""
    if sections:
        print("\npaths from rst_ni (worst slack ps, logic depth, end)")
    failed = False
    for (corner, delay), paths in sections.items():
        for check in ("recovery", "removal", "data"):
            kind = [p for p in paths if p["check"] == check]
            if kind:
                path = min(kind, key=lambda p: p["slack"])
                print(f"  {corner} {delay} {check:9} {path['slack']:8.1f} {path['depth']:4}  {path['end']}")
                failed |= path["slack"] < 0
    return failed


def pnr_main(reports, logs):
    try:
        cells, _, _ = parse_stat(reports / "synth_stat.txt")
        design, header, corners, _ = parse_timing(reports / "cfy_pnr.rpt")
        drc = parse_drc(reports / "5_route_drc.rpt")
        metrics = parse_metrics(logs / "6_report.json")
        seconds, peak_kb = parse_logs(logs)
        for key in ("period", "unrouted"):
            if key not in header:
                raise ReportError(f"{reports / 'cfy_pnr.rpt'}: {key} line missing")
        for corner in CORNERS:
            if corner not in corners:
                raise ReportError(f"{reports / 'cfy_pnr.rpt'}: corner {corner} missing")
            for delay in ("max", "min"):
                if design != "cfy_top" and not header["reset"].get((corner, delay)):
                    raise ReportError(f"{reports / 'cfy_pnr.rpt'}: no {delay} paths from rst_ni at {corner}")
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
    failed |= print_reset(header["reset"])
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
    if len(args) == 3 and args[0] == "--top":
        return top_main(Path(args[1]), Path(args[2]))
    print("usage: report.py REPORTS_DIR | report.py --pnr REPORTS_DIR LOGS_DIR"
          " | report.py --top RESULTS_DIR REPORTS_DIR", file=sys.stderr)
    return 1


if __name__ == "__main__":
    sys.exit(main())
