#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================

import argparse
import concurrent.futures
import json
import os
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import draw  # noqa: E402

ROOT = draw.ROOT
WORK = os.path.join(ROOT, "build", "mutants")
DURATIONS = os.path.join(WORK, "durations.json")
TESTS = os.path.join(ROOT, "dv", "tests.txt")
COPIED = ["rtl", "dv", "include", "syn", "mk", "Makefile"]
MAX_PARALLEL = 3
DEFAULT_TIMEOUT = 900.0

# Results that count as a pass of the run. A survivor passes only when waived.
PASSING = {"killed"}

_procs = set()
_lock = threading.Lock()


# ----------------------------------------------------------------------------
# Test list
# ----------------------------------------------------------------------------

def read_tests():
    tests = {}
    with open(TESTS) as f:
        for raw in f:
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            name, rest = (line.split(None, 1) + [""])[:2]
            timeout = DEFAULT_TIMEOUT
            explicit = rest.startswith("timeout=")
            if explicit:
                value, rest = (rest.split(None, 1) + [""])[:2]
                timeout = float(value.split("=", 1)[1])
            tests[name] = (rest.strip(), timeout, explicit)
    return tests


# ----------------------------------------------------------------------------
# One run in a copy
# ----------------------------------------------------------------------------

def make_copy(dest, rev):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    if rev:
        # a committed tree, read with git archive (the work tree is not touched)
        names = [n for n in COPIED if subprocess.run(
            ["git", "-C", ROOT, "cat-file", "-e", f"{rev}:{n}"], capture_output=True).returncode == 0]
        archive = subprocess.Popen(["git", "-C", ROOT, "archive", "--format=tar", rev] + names,
                                   stdout=subprocess.PIPE)
        subprocess.run(["tar", "-x", "-C", dest], stdin=archive.stdout, check=True)
        if archive.wait() != 0:
            raise RuntimeError(f"git archive {rev} failed")
        return
    for name in COPIED:
        src = os.path.join(ROOT, name)
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(dest, name), symlinks=True,
                            ignore=shutil.ignore_patterns("build"))
        elif os.path.exists(src):
            shutil.copy2(src, os.path.join(dest, name))


def apply_mutant(dest, row):
    """Line number the fault went to, or None when the old text is gone."""
    path = os.path.join(dest, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as f:
        lines = f.read().split("\n")
    index = draw.locate(lines, row)
    if index is None:
        return None
    lines[index] = row["new"]
    with open(path, "w") as f:
        f.write("\n".join(lines))
    return index + 1


def built(dest):
    """True when the test left a simulator executable under the copy's build/."""
    for folder, _, files in os.walk(os.path.join(dest, "build")):
        for name in files:
            path = os.path.join(folder, name)
            if name.startswith("V") and "." not in name and os.access(path, os.X_OK):
                return True
    return False


def test_env():
    env = dict(os.environ)
    for name in ("CFY_SEED", "CFY_BUILD_ONLY", "MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        env.pop(name, None)
    env["TMPDIR"] = "/tmp"
    return env


def run_in_copy(label, row, command, timeout, keep, rev, setup=None):
    dest = os.path.join(WORK, label)
    start = time.monotonic()
    make_copy(dest, rev)
    log = os.path.join(WORK, label + ".log")
    at = None
    if row is not None:
        at = apply_mutant(dest, row)
        if at is None:
            shutil.rmtree(dest, ignore_errors=True)
            return "line-gone", 0.0, None
    if setup:
        command = f"{setup} && {command}"
    with open(log, "w") as f:
        f.write(f"# command: {command}\n# timeout: {timeout:g} s\n# tree: {rev or 'work tree'}\n")
        if row is not None:
            moved = f" (moved from {row['line']})" if at != int(row["line"]) else ""
            f.write(f"# {row['file']}:{at}{moved}\n# - {row['old'].strip()}\n# + {row['new'].strip()}\n")
        f.flush()
        proc = subprocess.Popen(["bash", "-c", command], cwd=dest, env=test_env(),
                                stdin=subprocess.DEVNULL, stdout=f, stderr=subprocess.STDOUT,
                                start_new_session=True)
        with _lock:
            _procs.add(proc)
        timed_out = False
        try:
            rc = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            timed_out = True
            kill_group(proc)
            rc = proc.wait()
        finally:
            with _lock:
                _procs.discard(proc)
        kill_group(proc)
        secs = time.monotonic() - start
        f.write(f"\n# exit: {rc}{' (time-out)' if timed_out else ''}, {secs:.1f} s\n")
    if timed_out:
        result = "timeout"
    elif rc == 0:
        result = "survived"
    elif not built(dest):
        result = "no-build"
    else:
        result = "killed"
    if not keep:
        shutil.rmtree(dest, ignore_errors=True)
    return result, secs, os.path.relpath(log, ROOT)


def kill_group(proc):
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except (ProcessLookupError, PermissionError):
        pass


# ----------------------------------------------------------------------------
# Schedule
# ----------------------------------------------------------------------------

# Runs start longest first, so that no long build is left for the end. A
# test's length is its time in the last run, or else its wall limit, and a
# test with a limit of its own goes ahead of one with the default.
def read_durations():
    try:
        with open(DURATIONS) as f:
            return json.load(f)
    except (OSError, ValueError):
        return {}


def write_durations(durations):
    with open(DURATIONS, "w") as f:
        json.dump(durations, f, indent=1, sort_keys=True)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    ap = argparse.ArgumentParser(description="Run mutants from dv/mutants/mutants.tsv, each on "
                                 "its own copy under build/mutants/<id>/.")
    ap.add_argument("ids", nargs="*", help="mutant ids (default: every row)")
    ap.add_argument("-j", "--jobs", type=int, default=MAX_PARALLEL)
    ap.add_argument("--timeout", type=float, help="wall limit for every run, seconds "
                    "(default: the test's own limit in dv/tests.txt)")
    ap.add_argument("--no-baseline", action="store_true",
                    help="skip the unmutated run of each test")
    ap.add_argument("--keep", action="store_true", help="keep the copies after the run")
    ap.add_argument("--rev", help="copy this git revision instead of the work tree")
    ap.add_argument("--setup", help="shell command run in each copy before its test")
    ap.add_argument("--update", action="store_true", help="write the results into the table")
    args = ap.parse_args()

    rows = draw.read_table(draw.TABLE)
    if not rows:
        print("mutants: FAIL the table has no rows")
        return 1
    if args.ids:
        unknown = sorted(set(args.ids) - {r["id"] for r in rows})
        if unknown:
            print(f"mutants: FAIL unknown id {' '.join(unknown)}")
            return 1
        rows = [r for r in rows if r["id"] in args.ids]
    tests = read_tests()
    missing = sorted({r["test"] for r in rows} - set(tests))
    if missing:
        print(f"mutants: FAIL tests not in dv/tests.txt: {' '.join(missing)}")
        return 1
    waivers = [r for r in draw.read_table(draw.TABLE) if r["waiver"]]
    if len(waivers) > 2:
        print(f"mutants: FAIL {len(waivers)} waivers, at most two are allowed")
        return 1

    os.makedirs(WORK, exist_ok=True)
    jobs = max(1, min(args.jobs, MAX_PARALLEL))
    limit = {name: args.timeout or timeout for name, (_, timeout, _) in tests.items()}
    started = time.monotonic()

    durations = read_durations()
    runs = []
    if not args.no_baseline:
        for test in sorted({r["test"] for r in rows}):
            runs.append(("base", test, f"base_{test}", None, False))
    for row in rows:
        runs.append(("mutant", row["id"], row["id"], row, args.keep))

    def length(run):
        test = run[1] if run[0] == "base" else run[3]["test"]
        return (durations.get(test, tests[test][1]), tests[test][2])

    runs.sort(key=length, reverse=True)

    baseline = {}
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {}
        for kind, key, label, row, keep in runs:
            test = key if kind == "base" else row["test"]
            fut = pool.submit(run_in_copy, label, row, tests[test][0], limit[test], keep,
                              args.rev, args.setup)
            futures[fut] = (kind, key)
        try:
            for fut in concurrent.futures.as_completed(futures):
                kind, key = futures[fut]
                result, secs, log = fut.result()
                if kind == "base":
                    baseline[key] = result == "survived"
                    if baseline[key]:
                        durations[key] = round(secs, 1)
                    state = "PASS" if baseline[key] else f"FAIL ({result})"
                    print(f"baseline {key:<20} {state:<10} {secs:6.1f} s  {log}", flush=True)
                else:
                    outcome[key] = (result, secs, log)
                    print(f"mutant   {key:<20} {result:<10} {secs:6.1f} s  {log}", flush=True)
        except KeyboardInterrupt:
            with _lock:
                for proc in list(_procs):
                    kill_group(proc)
            raise

    # Summary table
    print()
    print(f"{'id':<5} {'class':<8} {'test':<18} {'result':<17} {'time':>7}  file:line")
    counts = {}
    failed = False
    for row in rows:
        result, secs, _ = outcome[row["id"]]
        if not args.no_baseline and not baseline.get(row["test"], False):
            result = "baseline-fail"
        shown = result
        if result == "survived" and row["waiver"]:
            shown = "survived (waived)"
        elif result not in PASSING:
            failed = True
        counts[shown] = counts.get(shown, 0) + 1
        row["_result"] = result
        print(f"{row['id']:<5} {row['class']:<8} {row['test']:<18} {shown:<17} {secs:6.1f}s  "
              f"{row['file']}:{row['line']}")
    total = time.monotonic() - started
    write_durations(durations)
    summary = ", ".join(f"{n} {k}" for k, n in sorted(counts.items()))
    print(f"\nmutants: {'FAIL' if failed else 'OK'} {len(rows)} run ({summary}) in {total:.0f} s")

    if args.update:
        table = draw.read_table(draw.TABLE)
        for row in table:
            for done in rows:
                if done["id"] == row["id"]:
                    row["result"] = done["_result"]
        draw.write_table(draw.TABLE, table)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
