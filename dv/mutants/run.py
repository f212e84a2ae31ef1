#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its test
# ============================================================================

import argparse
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
PROOF_TIMEOUT = 1800.0
SBY = os.environ.get("SBY", "sby")

# Results that count as a pass of the run. A survivor passes only when waived
# or when the equivalence proof of its row passes (result "equivalent").
PASSING = {"killed", "equivalent"}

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


def executables(dest):
    """Simulator executables under the copy's build/ folder."""
    found = []
    for folder, _, files in os.walk(os.path.join(dest, "build")):
        for name in files:
            path = os.path.join(folder, name)
            if name.startswith("V") and "." not in name and os.access(path, os.X_OK):
                found.append(path)
    return found


def built(dest):
    """True when the test left a simulator executable under the copy's build/."""
    return bool(executables(dest))


# The build folder of the unmutated copy goes into the mutant copy with its
# time stamps, less its executables, so that every test links afresh.
# Dependency files name the sources by absolute path, so they are moved to
# the new copy.
def reuse_build(base, dest):
    src = os.path.join(base, "build")
    if not os.path.isdir(src):
        return
    out = os.path.join(dest, "build")
    shutil.copytree(src, out, symlinks=True, dirs_exist_ok=True)
    for path in executables(dest):
        os.remove(path)
    old = os.path.realpath(base).encode()
    new = os.path.realpath(dest).encode()
    for folder, _, files in os.walk(out):
        for name in files:
            if not name.endswith(".d"):
                continue
            path = os.path.join(folder, name)
            stat = os.stat(path)
            with open(path, "rb") as f:
                text = f.read()
            if old in text:
                with open(path, "wb") as f:
                    f.write(text.replace(old, new))
                os.utime(path, ns=(stat.st_atime_ns, stat.st_mtime_ns))


def test_env(base=None, dest=None):
    env = dict(os.environ)
    for name in ("CFY_SEED", "CFY_BUILD_ONLY", "MAKEFLAGS", "MFLAGS", "MAKELEVEL",
                 "CFY_REUSE_FROM", "CFY_REUSE_TO"):
        env.pop(name, None)
    env["TMPDIR"] = "/tmp"
    if base:
        env["MAKE"] = os.path.join(dest, "dv", "mutants", "reuse_make.sh")
        env["CFY_REUSE_FROM"] = os.path.realpath(base)
        env["CFY_REUSE_TO"] = os.path.realpath(dest)
    return env


def run_in_copy(label, row, command, timeout, keep, rev, setup=None, base=None):
    dest = os.path.join(WORK, label)
    start = time.monotonic()
    make_copy(dest, rev)
    if base:
        reuse_build(base, dest)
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
        if base:
            f.write(f"# build reused from: {os.path.relpath(base, ROOT)}\n")
        if row is not None:
            moved = f" (moved from {row['line']})" if at != int(row["line"]) else ""
            f.write(f"# {row['file']}:{at}{moved}\n# - {row['old'].strip()}\n# + {row['new'].strip()}\n")
        f.flush()
        proc = subprocess.Popen(["bash", "-c", command], cwd=dest, env=test_env(base, dest),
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
# Equivalence proofs
# ----------------------------------------------------------------------------

# A survivor may have a miter of its unit against the mutant, in
# dv/formal/mut_<unit>/<id>.sby. Every task of it must pass.
def proof_of(ident):
    found = []
    formal = os.path.join(ROOT, "dv", "formal")
    if os.path.isdir(formal):
        for folder in sorted(os.listdir(formal)):
            path = os.path.join(formal, folder, f"{ident}.sby")
            if folder.startswith("mut_") and os.path.exists(path):
                found.append(os.path.relpath(path, ROOT))
    return found[0] if len(found) == 1 else None


def run_proof(row, sby_file, rev, timeout, keep):
    """(passed, seconds, log) of every task of the row's proof on a copy."""
    label = f"proof_{row['id']}"
    dest = os.path.join(WORK, label)
    start = time.monotonic()
    make_copy(dest, rev)
    log = os.path.join(WORK, label + ".log")
    folder = os.path.join(dest, os.path.dirname(sby_file))
    name = os.path.basename(sby_file)
    passed = True
    with open(log, "w") as f:
        f.write(f"# proof: {sby_file}\n# tree: {rev or 'work tree'}\n")
        f.flush()
        listing = subprocess.run([SBY, "--dumptasks", name], cwd=folder, env=test_env(),
                                 capture_output=True, text=True)
        tasks = listing.stdout.split() if listing.returncode == 0 else None
        if not tasks:
            f.write(f"# no tasks read (exit {listing.returncode})\n{listing.stderr}")
            passed = False
        for task in tasks or []:
            work = os.path.join(dest, "sby", task)
            f.write(f"# task {task}\n")
            f.flush()
            proc = subprocess.Popen([SBY, "-f", "-d", work, name, task], cwd=folder,
                                    env=test_env(), stdin=subprocess.DEVNULL, stdout=f,
                                    stderr=subprocess.STDOUT, start_new_session=True)
            with _lock:
                _procs.add(proc)
            try:
                rc = proc.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                kill_group(proc)
                rc = proc.wait()
                f.write(f"\n# task {task}: time-out\n")
            finally:
                with _lock:
                    _procs.discard(proc)
            kill_group(proc)
            try:
                with open(os.path.join(work, "status")) as status_file:
                    status = status_file.read().split()[0]
            except (OSError, IndexError):
                status = "ERROR"
            f.write(f"\n# task {task}: exit {rc}, status {status}\n")
            if rc != 0 or status != "PASS":
                passed = False
        secs = time.monotonic() - start
        f.write(f"# proof {'PASS' if passed else 'FAIL'}, {secs:.1f} s\n")
    if not keep:
        shutil.rmtree(dest, ignore_errors=True)
    return passed, secs, os.path.relpath(log, ROOT)


# ----------------------------------------------------------------------------
# Schedule
# ----------------------------------------------------------------------------

# A test's length is its time in the last unmutated run, or else its wall
# limit, and a test with a limit of its own goes ahead of one with the default.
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
    ap.add_argument("--no-reuse", action="store_true",
                    help="build every mutant from scratch instead of from the unmutated build")
    ap.add_argument("--keep", action="store_true", help="keep the copies after the run")
    ap.add_argument("--rev", help="copy this git revision instead of the work tree")
    ap.add_argument("--setup", help="shell command run in each copy before its test")
    ap.add_argument("--update", action="store_true", help="write the results into the table")
    ap.add_argument("--proof-timeout", type=float, default=PROOF_TIMEOUT,
                    help="wall limit of each task of an equivalence proof, seconds")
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
    reuse = not args.no_baseline and not args.no_reuse
    count = {}
    for row in rows:
        count[row["test"]] = count.get(row["test"], 0) + 1

    # A test's chain is its unmutated run and then its mutants, which start
    # from that build. The longest chain goes first, and a free job takes a
    # mutant only once the unmutated run of its test has ended.
    def weight(test):
        return (durations.get(test, tests[test][1]) * (1 + count[test]), tests[test][2])

    pending = []
    if not args.no_baseline:
        for test in sorted(count):
            pending.append({"kind": "base", "key": test, "label": f"base_{test}", "row": None,
                            "test": test, "keep": reuse or args.keep})
    for row in rows:
        pending.append({"kind": "mutant", "key": row["id"], "label": row["id"], "row": row,
                        "test": row["test"], "keep": args.keep})
    pending.sort(key=lambda run: (weight(run["test"]), run["kind"] == "base"), reverse=True)

    baseline = {}
    base_done = set()
    outcome = {}
    cond = threading.Condition()
    errors = []

    proofs = {}

    def ready(run):
        return run["kind"] != "mutant" or not reuse or run["test"] in base_done

    def worker():
        while True:
            with cond:
                while True:
                    if errors or not pending:
                        return
                    run = next((r for r in pending if ready(r)), None)
                    if run is not None:
                        pending.remove(run)
                        break
                    cond.wait()
            if run["kind"] == "proof":
                try:
                    passed, secs, log = run_proof(run["row"], run["sby"], args.rev,
                                                  args.proof_timeout, args.keep)
                except Exception as exc:  # noqa: BLE001 (reported and fails the run)
                    passed, secs, log = False, 0.0, str(exc)
                with cond:
                    proofs[run["key"]] = passed
                    state = "PASS" if passed else "FAIL"
                    print(f"proof    {run['key']:<20} {state:<10} {secs:6.1f} s  {log}",
                          flush=True)
                    cond.notify_all()
                continue
            test = run["test"]
            base = None
            if run["kind"] == "mutant" and reuse:
                base = os.path.join(WORK, f"base_{test}")
            try:
                result, secs, log = run_in_copy(run["label"], run["row"], tests[test][0],
                                                limit[test], run["keep"], args.rev, args.setup,
                                                base)
            except Exception as exc:  # noqa: BLE001 (reported and fails the run)
                with cond:
                    errors.append(f"{run['label']}: {exc}")
                    cond.notify_all()
                return
            with cond:
                if run["kind"] == "base":
                    baseline[test] = result == "survived"
                    if baseline[test]:
                        durations[test] = round(secs, 1)
                    base_done.add(test)
                    state = "PASS" if baseline[test] else f"FAIL ({result})"
                    print(f"baseline {test:<20} {state:<10} {secs:6.1f} s  {log}", flush=True)
                else:
                    outcome[run["key"]] = (result, secs, log)
                    print(f"mutant   {run['key']:<20} {result:<10} {secs:6.1f} s  {log}",
                          flush=True)
                    # A survivor's equivalence proof goes ahead of the runs left
                    sby_file = proof_of(run["key"])
                    if result == "survived" and sby_file:
                        pending.insert(0, {"kind": "proof", "key": run["key"], "row": run["row"],
                                           "sby": sby_file, "test": test})
                cond.notify_all()

    threads = [threading.Thread(target=worker, daemon=True) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    try:
        for thread in threads:
            while thread.is_alive():
                thread.join(1.0)
    except KeyboardInterrupt:
        with cond:
            errors.append("interrupted")
        with _lock:
            for proc in list(_procs):
                kill_group(proc)
        raise
    if reuse and not args.keep:
        for test in count:
            shutil.rmtree(os.path.join(WORK, f"base_{test}"), ignore_errors=True)
    if errors:
        for error in errors:
            print(f"mutants: FAIL {error}")
        return 1

    # Summary table
    print()
    print(f"{'id':<5} {'class':<8} {'test':<18} {'result':<17} {'time':>7}  file:line")
    counts = {}
    failed = False
    for row in rows:
        result, secs, _ = outcome[row["id"]]
        if not args.no_baseline and not baseline.get(row["test"], False):
            result = "baseline-fail"
        if result == "survived" and proofs.get(row["id"]):
            result = "equivalent"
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
