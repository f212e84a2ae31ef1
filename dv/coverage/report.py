#!/usr/bin/env python3
# ============================================================================
# report.py : RTL line, branch and cover-point coverage report
# ============================================================================

import argparse
import fnmatch
import glob
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

TARGET = 90.0

# Cover properties are counted from the RTL and from the modules bound into
# it from this folder
PROPERTY_DIRS = ("rtl/", "dv/coverage/")

# Units by RTL file. A sub-module counts with the unit that instantiates it,
# and the common cells are one unit wherever they are placed.
UNITS = [
    ("cfy_regs", ["rtl/shell/cfy_regs.sv"]),
    ("cfy_jobq", ["rtl/shell/cfy_jobq*.sv", "rtl/shell/cfy_axi_rd.sv", "rtl/shell/cfy_axi_wr.sv"]),
    ("cfy_llrin", ["rtl/shell/cfy_llrin*.sv"]),
    ("cfy_pcms", ["rtl/shell/cfy_pcms.sv"]),
    ("cfy_mpu", ["rtl/core/cfy_mpu.sv", "rtl/core/cfy_pu.sv"]),
    ("cfy_lmem", ["rtl/core/cfy_lmem.sv", "rtl/core/cfy_l1_store.sv"]),
    ("cfy_mask", ["rtl/core/cfy_mask*.sv"]),
    ("cfy_node", ["rtl/core/cfy_node*.sv"]),
    ("cfy_lpn", ["rtl/core/cfy_lpn*.sv", "rtl/core/cfy_cmp_swap.sv"]),
    ("cfy_path", ["rtl/core/cfy_path.sv", "rtl/core/cfy_ptr.sv", "rtl/core/cfy_psum.sv",
                  "rtl/core/cfy_trace.sv"]),
    ("cfy_crc", ["rtl/core/cfy_crc.sv"]),
    ("cfy_enc", ["rtl/shell/cfy_enc*.sv"]),
    ("cfy_seq", ["rtl/core/cfy_seq*.sv"]),
    ("common", ["rtl/common/*.sv"]),
    ("cfy_top", ["rtl/shell/cfy_top.sv", "rtl/pkg/*.sv"]),
]

# ============================================================================
# Inputs
# ============================================================================


class Fail(Exception):
    pass


def unit_of(path):
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatchcase(path, p) for p in patterns):
            return unit
    return None


def parse_lines(text):
    """Source lines of a point's S field: "48", "49-51", "5-7,9"."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        lo, _, hi = part.partition("-")
        lines.update(range(int(lo), int(hi or lo) + 1))
    return lines


def read_points(path):
    """Points of a SystemC::Coverage-3 file as (key fields, count)."""
    points = []
    with open(path, errors="replace") as f:
        header = f.readline()
        if not header.startswith("# SystemC::Coverage-3"):
            raise Fail(f"{path}: not a Verilator coverage file")
        for num, raw in enumerate(f, 2):
            m = re.match(r"^C '(.*)' (\d+)$", raw.rstrip("\n"))
            if not m:
                raise Fail(f"{path}:{num}: unparsed line")
            fields = {}
            for item in m.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(m.group(2))))
    return points


def write_points(path, points):
    with open(path, "w") as f:
        f.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            text = "".join(f"\x01{k}\x02{v}" for k, v in fields.items())
            f.write(f"C '{text}' {count}\n")


def relative(path):
    full = os.path.normpath(os.path.join(ROOT, path))
    return os.path.relpath(full, ROOT) if full.startswith(ROOT + os.sep) else path


def read_exclusions(path):
    """Exclusions: FILE:LINE[-LINE] line|branch[/COMMENT] `TEXT` REASON, test NAME REASON,
    or unit NAME REASON."""
    code, tests, units = [], {}, {}
    for num, line in run_tests.read_lines(path):
        parts = line.split(None, 2)
        if parts[0] in ("test", "unit"):
            if len(parts) < 3:
                raise Fail(f"{path}:{num}: a {parts[0]} exclusion needs a name and a reason")
            (tests if parts[0] == "test" else units)[parts[1]] = parts[2]
            continue
        m = re.match(r"^(rtl/\S+):(\d+)(?:-(\d+))?$", parts[0])
        kind = parts[1] if len(parts) > 1 else ""
        kind, _, comment = kind.partition("/")
        anchor = re.match(r"^`([^`]+)`\s+(\S.*)$", parts[2]) if len(parts) > 2 else None
        if not m or kind not in ("line", "branch") or not anchor:
            raise Fail(f"{path}:{num}: expected FILE:LINE[-LINE] line|branch[/COMMENT] `TEXT` REASON")
        lo = int(m.group(2))
        hi = int(m.group(3) or lo)
        code.append({"file": m.group(1), "lines": set(range(lo, hi + 1)), "first": lo,
                     "kind": kind, "comment": comment, "text": anchor.group(1),
                     "where": f"{path}:{num}", "used": False})
    return code, tests, units


def check_anchor(ex):
    """The first excluded line still holds the text of the exclusion."""
    try:
        with open(os.path.join(ROOT, ex["file"]), errors="replace") as f:
            source = f.read().split("\n")
    except OSError:
        return f"{ex['where']}: {ex['file']} not found"
    if ex["first"] <= len(source) and ex["text"] in source[ex["first"] - 1]:
        return None
    now = [str(i + 1) for i, text in enumerate(source) if ex["text"] in text]
    return (f"{ex['where']}: {ex['file']}:{ex['first']} no longer holds `{ex['text']}`"
            + (f" (now on line {', '.join(now)})" if now else ""))


def read_cover_points(path):
    return [line for _, line in run_tests.read_lines(path)]


def read_rtl_points(path):
    """Required cover properties, one hierarchical name below cfy_top a line."""
    names = []
    for num, line in run_tests.read_lines(path):
        if len(line.split()) != 1:
            raise Fail(f"{path}:{num}: expected one hierarchical name")
        if line in names:
            raise Fail(f"{path}:{num}: duplicate name {line}")
        names.append(line)
    return names


def property_name(hier):
    """Source name of a cover property from its Verilator hierarchy, below
    cfy_top for the top level and below the bench top otherwise."""
    name = hier.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    name = name.replace("__PVT__", "")
    name = re.sub(r"__0([0-9A-Fa-f]{2})", lambda m: chr(int(m.group(1), 16)), name)
    if name.startswith("TOP."):
        name = name[len("TOP."):]
    if name.startswith("cfy_top."):
        return name[len("cfy_top."):], True
    return name, False


def test_of(path):
    """Test name of a counts file written as TEST.PID.N.dat."""
    return os.path.basename(path).rsplit(".", 3)[0]


# ============================================================================
# Report
# ============================================================================


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    ap = argparse.ArgumentParser(description="RTL coverage report of a test run")
    ap.add_argument("--data", default=os.path.join(ROOT, "build", "coverage", "data"))
    ap.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    ap.add_argument("--logs", default=os.path.join(ROOT, "build", "logs"))
    ap.add_argument("--tests", default=os.path.join(ROOT, "dv", "tests.txt"))
    ap.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    ap.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    ap.add_argument("--points", default=os.path.join(ROOT, "dv", "coverage", "cover_points.txt"))
    ap.add_argument("--rtl-points", default=os.path.join(ROOT, "dv", "coverage", "rtl_cover_points.txt"))
    args = ap.parse_args()

    errors = []
    tests = run_tests.parse_tests(args.tests, 900.0)
    known = run_tests.parse_known(args.known)
    code_excl, test_excl, unit_excl = read_exclusions(args.exclusions)
    required = read_cover_points(args.points)
    rtl_required = read_rtl_points(args.rtl_points)

    # Every test of the list ran, and every one that runs a model left counts
    runs_path = os.path.join(args.data, "runs.json")
    if not os.path.exists(runs_path):
        raise Fail(f"no coverage run in {os.path.relpath(args.data, ROOT)} (run make coverage)")
    with open(runs_path) as f:
        runs = json.load(f)
    newest = max(os.path.getmtime(p) for p in glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"),
                                                         recursive=True))
    for name, (command, _) in tests.items():
        run = runs.get(name)
        if run is None:
            errors.append(f"test {name} is not in the coverage run")
            continue
        if run["finished"] < newest:
            errors.append(f"test {name} ran before the last change to rtl/")
        if run["command"] != command:
            errors.append(f"test {name} ran another command than dv/tests.txt now gives")
        if not run["passed"] and name not in known:
            errors.append(f"test {name} failed in the coverage run")
        if name in test_excl:
            if run["files"]:
                errors.append(f"test {name} is excluded as having no model but left counts")
        elif run["passed"] and not run["files"]:
            errors.append(f"test {name} left no coverage counts (a model built without "
                          f"dv/coverage/bin on PATH is reused: make clean)")
    for name in unit_excl:
        if name not in dict(UNITS):
            errors.append(f"exclusion of unit {name}, which is not a unit of the report")
    for name in test_excl:
        if name not in tests:
            errors.append(f"exclusion of test {name}, which is not in dv/tests.txt")

    # Cover properties set aside by name. Paths of the other points made
    # relative and hierarchy dropped, then merged by verilator_coverage.
    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not files:
        raise Fail("no coverage counts")
    norm_dir = os.path.join(args.out, "normalized")
    shutil.rmtree(norm_dir, ignore_errors=True)
    os.makedirs(norm_dir)
    properties = {}   # (name, below cfy_top) -> count
    counted = set()   # tests whose data hold cover properties
    for path in files:
        points = []
        for fields, count in read_points(path):
            fields["f"] = relative(fields.get("f", ""))
            if fields.get("t") == "user":
                if not fields["f"].startswith(PROPERTY_DIRS):
                    continue
                hier = fields.get("h", "")
                if not hier or "*" in hier:
                    raise Fail(f"{os.path.relpath(path, ROOT)}: cover property {fields.get('o')} at "
                               f"{fields['f']}:{fields.get('l')} has no single hierarchy (counts not "
                               f"written per instance)")
                key = property_name(hier)
                properties[key] = properties.get(key, 0) + count
                counted.add(test_of(path))
                continue
            fields = {k: v for k, v in fields.items() if k != "h"}
            points.append((fields, count))
        write_points(os.path.join(norm_dir, os.path.basename(path)), points)
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged]
                   + sorted(glob.glob(os.path.join(norm_dir, "*.dat"))), check=True, cwd=ROOT)
    annotated = os.path.join(args.out, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate-min", "1", "--annotate", annotated, merged],
                   check=True, cwd=ROOT, stdout=subprocess.DEVNULL)

    # Lines and branches of rtl/ by file
    lines = {}     # (file, line) -> count
    branches = {}  # (file, line, column, comment) -> count
    for fields, count in read_points(merged):
        path = fields.get("f", "")
        if not path.startswith("rtl/"):
            continue
        if unit_of(path) is None:
            errors.append(f"{path} belongs to no unit of the report")
            continue
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            errors.append(f"{path}:{fields.get('l')}: point of unknown type {kind}")
            continue
        for number in parse_lines(fields.get("S", "")):
            lines[(path, number)] = lines.get((path, number), 0) + count
        if kind == "branch":
            key = (path, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count

    # Exclusions, each of which must still sit on its text and match something
    excluded_lines, excluded_branches = set(), set()
    for ex in code_excl:
        moved = check_anchor(ex)
        if moved:
            errors.append(moved)
            continue
        if ex["kind"] == "line":
            for number in ex["lines"]:
                if (ex["file"], number) in lines:
                    excluded_lines.add((ex["file"], number))
                    ex["used"] = True
        else:
            for key in branches:
                if key[0] == ex["file"] and key[1] in ex["lines"] and \
                        (not ex["comment"] or key[3] == ex["comment"]):
                    excluded_branches.add(key)
                    ex["used"] = True
        if not ex["used"]:
            errors.append(f"{ex['where']}: exclusion matches no point (stale)")

    # Totals by unit
    table = {unit: [0, 0, 0, 0] for unit, _ in UNITS}
    missed = []
    for key, count in sorted(lines.items()):
        if key in excluded_lines:
            continue
        row = table[unit_of(key[0])]
        row[1] += 1
        row[0] += count > 0
        if count == 0:
            missed.append(f"{key[0]}:{key[1]}  line")
    for key, count in sorted(branches.items()):
        if key in excluded_branches:
            continue
        row = table[unit_of(key[0])]
        row[3] += 1
        row[2] += count > 0
        if count == 0:
            missed.append(f"{key[0]}:{key[1]}  branch {key[3]} (column {key[2]})")
    with open(os.path.join(args.out, "missed.txt"), "w") as f:
        f.write("\n".join(missed) + "\n")

    print(f"{'unit':<10} {'lines':^15} {'%':>6}  {'branches':^15} {'%':>6}")
    total = [0, 0, 0, 0]
    below = []
    for unit, _ in UNITS:
        row = table[unit]
        if row[1] == 0 and row[3] == 0:
            if unit in unit_excl:
                print(f"{unit:<10} {'no points':^15} {'':>6}  {'':^15} {'':>6}  (excluded)")
            else:
                errors.append(f"unit {unit}: no coverage points")
            continue
        if unit in unit_excl:
            errors.append(f"unit {unit} is excluded as having no points but has some")
        total = [a + b for a, b in zip(total, row)]
        lp, bp = percent(row[0], row[1]), percent(row[2], row[3])
        flag = "" if lp >= TARGET and bp >= TARGET else "  below target"
        if flag:
            below.append(unit)
        print(f"{unit:<10} {row[0]:>7}/{row[1]:<7} {lp:6.1f}  {row[2]:>7}/{row[3]:<7} {bp:6.1f}{flag}")
    lp, bp = percent(total[0], total[1]), percent(total[2], total[3])
    flag = "" if lp >= TARGET and bp >= TARGET else "  below target"
    if flag:
        below.append("total")
    print(f"{'total':<10} {total[0]:>7}/{total[1]:<7} {lp:6.1f}  {total[2]:>7}/{total[3]:<7} {bp:6.1f}{flag}")
    print(f"target {TARGET:.0f}% of lines and of branches, total and by unit; "
          f"{len(excluded_lines)} lines and {len(excluded_branches)} branches excluded")
    print(f"unreached lines and branches: {os.path.relpath(args.out, ROOT)}/missed.txt, "
          f"annotated sources: {os.path.relpath(annotated, ROOT)}/")

    # Functional cover points over the top-level tests
    hits = {}
    for name, (command, _) in tests.items():
        if "dv/tb/tb.mk tb-" not in command or "tb-selftest" in command:
            continue
        log = os.path.join(args.logs, name + ".log")
        found = None
        if os.path.exists(log):
            with open(log, errors="replace") as f:
                for line in f:
                    if line.startswith("cover:"):
                        found = line
        if found is None:
            errors.append(f"test {name}: no cover line in {os.path.relpath(log, ROOT)}")
            continue
        for point, count in re.findall(r"\[([^\]]+)\] (\d+)", found):
            hits[point] = hits.get(point, 0) + int(count)
    missed_points = [p for p in required if hits.get(p, 0) == 0]
    print(f"cover points: {len(required) - len(missed_points)} of {len(required)} hit")
    for point in required:
        print(f"  {'hit   ' if hits.get(point, 0) else 'MISSED'} {point:<36} {hits.get(point, 0)}")

    # Cover properties of the RTL. Every top-level model holds some, so a
    # top-level test without them ran a model built without their counters.
    for name, (command, _) in tests.items():
        if "dv/tb/tb.mk tb-" not in command or "tb-selftest" in command:
            continue
        run = runs.get(name)
        if run and run["files"] and name not in counted:
            errors.append(f"test {name} left no cover property counts (a model built without "
                          f"--coverage-user is reused: make clean)")
    top = {name: count for (name, below_top), count in properties.items() if below_top}
    missed_rtl = [p for p in rtl_required if top.get(p, 0) == 0]
    print(f"RTL cover properties: {len(rtl_required) - len(missed_rtl)} of {len(rtl_required)} "
          f"hit ({os.path.relpath(args.rtl_points, ROOT)})")
    for point in rtl_required:
        if point not in top:
            leaf = point.rsplit(".", 1)[-1]
            near = sorted(p for p in top if p.rsplit(".", 1)[-1] == leaf)
            print(f"  MISSING {point:<52} not in the data"
                  + (f" (found as {', '.join(near)})" if near else ""))
        else:
            print(f"  {'hit    ' if top[point] else 'MISSED '} {point:<52} {top[point]}")
    others = sorted((key for key in properties if not (key[1] and key[0] in rtl_required)),
                    key=lambda key: (not key[1], key[0]))
    print(f"other RTL cover properties, not required: {len(others)}, "
          f"{sum(properties[key] > 0 for key in others)} hit")
    for name, below_top in others:
        count = properties[(name, below_top)]
        where = "" if below_top else "  (unit bench)"
        print(f"  {'hit    ' if count else 'not hit'} {name:<52} {count}{where}")

    for e in errors:
        print(f"ERROR: {e}")
    ok = not errors and not below and not missed_points and not missed_rtl
    print(f"coverage: {'PASS' if ok else 'FAIL'}"
          + (f" (below target: {', '.join(below)})" if below else "")
          + (f" ({len(missed_points)} cover points missed)" if missed_points else "")
          + (f" ({len(missed_rtl)} RTL cover properties missed)" if missed_rtl else "")
          + (f" ({len(errors)} errors)" if errors else ""))
    return 0 if ok else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Fail, run_tests.ListError, OSError, subprocess.CalledProcessError) as e:
        print(f"ERROR: {e}")
        print("coverage: FAIL")
        sys.exit(1)
