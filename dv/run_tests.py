#!/usr/bin/env python3
# ============================================================================
# run_tests.py : test runner for the list in dv/tests.txt
# ============================================================================

import argparse
import concurrent.futures
import fnmatch
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
NAME_RE = re.compile(r"^[A-Za-z0-9_.+-]+$")
_procs = set()
_procs_lock = threading.Lock()


class ListError(Exception):
    pass


def read_lines(path):
    with open(path) as f:
        for num, raw in enumerate(f, 1):
            line = raw.strip()
            if line and not line.startswith("#"):
                yield num, line


def parse_tests(path, default_timeout):
    tests = {}
    for num, line in read_lines(path):
        parts = line.split(None, 1)
        name = parts[0]
        rest = parts[1].strip() if len(parts) > 1 else ""
        timeout = default_timeout
        m = re.match(r"timeout=(\S+)\s*(.*)$", rest)
        if m:
            try:
                timeout = float(m.group(1))
            except ValueError:
                raise ListError(f"{path}:{num}: bad timeout '{m.group(1)}'")
            if timeout <= 0:
                raise ListError(f"{path}:{num}: timeout must be > 0")
            rest = m.group(2).strip()
        if not NAME_RE.match(name):
            raise ListError(f"{path}:{num}: bad test name '{name}'")
        if not rest:
            raise ListError(f"{path}:{num}: test '{name}' has no command")
        if name in tests:
            raise ListError(f"{path}:{num}: duplicate test name '{name}'")
        tests[name] = (rest, timeout)
    return tests


def parse_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    for num, line in read_lines(path):
        parts = line.split(None, 1)
        name = parts[0]
        if name in known:
            raise ListError(f"{path}:{num}: duplicate entry '{name}'")
        known[name] = parts[1].strip() if len(parts) > 1 else "(no reason given)"
    return known


def kill_group(proc):
    try:
        os.killpg(proc.pid, signal.SIGKILL)
    except (ProcessLookupError, PermissionError):
        pass


def coverage_env(name, cov_dir):
    """Environment of a test whose Verilator models count coverage."""
    env = dict(os.environ)
    env["PATH"] = os.path.join(ROOT, "dv", "coverage", "bin") + os.pathsep + env.get("PATH", "")
    env["CFY_COVERAGE_DIR"] = cov_dir
    env["CFY_TEST_NAME"] = name
    return env


def clear_coverage(name, cov_dir):
    for entry in os.listdir(cov_dir):
        if entry.startswith(name + ".") and entry.endswith(".dat"):
            os.remove(os.path.join(cov_dir, entry))


def count_coverage(name, cov_dir):
    return sum(1 for e in os.listdir(cov_dir) if e.startswith(name + ".") and e.endswith(".dat"))


def run_one(name, command, timeout, logdir, cov_dir=None):
    log = os.path.join(logdir, name + ".log")
    start = time.monotonic()
    env = None
    if cov_dir:
        clear_coverage(name, cov_dir)
        env = coverage_env(name, cov_dir)
    with open(log, "w") as f:
        f.write(f"# test: {name}\n# command: {command}\n# timeout: {timeout:g} s\n")
        f.flush()
        proc = subprocess.Popen(
            ["bash", "-c", command],
            cwd=ROOT,
            env=env,
            stdin=subprocess.DEVNULL,
            stdout=f,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        with _procs_lock:
            _procs.add(proc)
        timed_out = False
        try:
            rc = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            timed_out = True
            kill_group(proc)
            rc = proc.wait()
        finally:
            with _procs_lock:
                _procs.discard(proc)
        # Reap anything the test left running in its process group.
        kill_group(proc)
        secs = time.monotonic() - start
        f.write(f"\n# exit: {rc}{' (time-out)' if timed_out else ''}, {secs:.1f} s\n")
    return rc, timed_out, secs, log


def seed_of(log):
    try:
        with open(log, errors="replace") as f:
            for line in f:
                m = re.search(r"\bSEED=(\d+)", line)
                if m:
                    return m.group(1)
    except OSError:
        pass
    return None


def main():
    ap = argparse.ArgumentParser(
        description="Runs the tests of dv/tests.txt, each logged to build/logs/NAME.log. A test in "
                    "dv/known_failures.txt that fails is XFAIL, one that passes is XPASS and fails "
                    "the run. The run ends with the line 'N passed, N failed'.")
    ap.add_argument("-j", "--jobs", type=int, default=min(os.cpu_count() or 1, 4))
    ap.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.txt"))
    ap.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    ap.add_argument("--logdir", default=os.path.join(ROOT, "build", "logs"))
    ap.add_argument("--timeout", type=float, default=900.0, help="default per-test wall limit, seconds")
    ap.add_argument("--coverage", metavar="DIR",
                    help="build models with coverage counts and write them to DIR (see dv/coverage)")
    ap.add_argument("select", nargs="*", help="test names or globs to run (default: all)")
    args = ap.parse_args()

    try:
        tests = parse_tests(args.list, args.timeout)
        known = parse_known(args.known)
    except (ListError, OSError) as e:
        print(f"ERROR: {e}")
        print("0 passed, 1 failed")
        return 1

    errors = []
    for name in known:
        if name not in tests:
            errors.append(f"{os.path.relpath(args.known, ROOT)} lists '{name}', which is not in "
                          f"{os.path.relpath(args.list, ROOT)}")
    names = list(tests)
    if args.select:
        names = [n for n in names if any(fnmatch.fnmatchcase(n, pat) for pat in args.select)]
        for pat in args.select:
            if not any(fnmatch.fnmatchcase(n, pat) for n in tests):
                errors.append(f"no test matches '{pat}'")
    for e in errors:
        print(f"ERROR: {e}")
    if not names:
        print("ERROR: no test to run")
        print("0 passed, 0 failed")
        return 1

    os.makedirs(args.logdir, exist_ok=True)
    cov_dir = None
    runs = {}
    if args.coverage:
        cov_dir = os.path.abspath(args.coverage)
        os.makedirs(cov_dir, exist_ok=True)
        runs_path = os.path.join(cov_dir, "runs.json")
        if os.path.exists(runs_path):
            with open(runs_path) as f:
                runs = json.load(f)
    jobs = max(1, args.jobs)
    passed = failed = xfailed = 0
    width = max(len(n) for n in names)

    def report(name, result):
        nonlocal passed, failed, xfailed
        rc, timed_out, secs, log = result
        rel = os.path.relpath(log, ROOT)
        ok = rc == 0 and not timed_out
        if cov_dir:
            runs[name] = {"command": tests[name][0], "passed": ok, "seconds": round(secs, 1),
                          "files": count_coverage(name, cov_dir), "finished": time.time()}
            with open(os.path.join(cov_dir, "runs.json"), "w") as f:
                json.dump(runs, f, indent=1, sort_keys=True)
        if name in known and not timed_out:
            if ok:
                status, note = "XPASS", f"listed in known_failures but passed: remove it ({rel})"
                failed += 1
            else:
                status, note = "XFAIL", known[name]
                xfailed += 1
        elif ok:
            status, note = "PASS", ""
            passed += 1
        else:
            failed += 1
            status = "FAIL"
            if timed_out:
                note = "time-out"
            elif rc < 0:
                note = f"killed by signal {-rc}"
            else:
                note = f"exit {rc}"
            seed = seed_of(log)
            note += (f", SEED={seed}" if seed else "") + f", log {rel}"
        print(f"{status:<5}  {name:<{width}}  {secs:7.1f} s" + (f"  ({note})" if note else ""), flush=True)

    pool = concurrent.futures.ThreadPoolExecutor(max_workers=jobs)
    try:
        futs = {pool.submit(run_one, n, tests[n][0], tests[n][1], args.logdir, cov_dir): n
                for n in names}
        for fut in concurrent.futures.as_completed(futs):
            report(futs[fut], fut.result())
    except KeyboardInterrupt:
        with _procs_lock:
            for p in list(_procs):
                kill_group(p)
        pool.shutdown(wait=False, cancel_futures=True)
        print("interrupted")
        print(f"{passed} passed, {failed + 1} failed")
        return 130
    pool.shutdown()

    if xfailed:
        print(f"({xfailed} known failure{'s' if xfailed != 1 else ''} listed in "
              f"{os.path.relpath(args.known, ROOT)})")
    if errors:
        print(f"{len(errors)} error{'s' if len(errors) != 1 else ''} in the test lists (see above)")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and not errors else 1


if __name__ == "__main__":
    sys.exit(main())
