#!/usr/bin/env python3
# ============================================================================
# test_run_tests.py : self-test of the test runner on made-up lists
# ============================================================================

import os
import subprocess
import sys
import tempfile
import unittest

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
RUNNER = os.path.join(ROOT, "dv", "run_tests.py")


class RunnerTest(unittest.TestCase):
    def run_lists(self, tests, known="", *args):
        with tempfile.TemporaryDirectory() as d:
            tl = os.path.join(d, "tests.txt")
            kl = os.path.join(d, "known.txt")
            with open(tl, "w") as f:
                f.write(tests)
            with open(kl, "w") as f:
                f.write(known)
            p = subprocess.run(
                [sys.executable, RUNNER, "--list", tl, "--known", kl, "--logdir", os.path.join(d, "logs"), *args],
                capture_output=True, text=True, timeout=120)
            logs = sorted(os.listdir(os.path.join(d, "logs"))) if os.path.isdir(os.path.join(d, "logs")) else []
        lines = p.stdout.strip().splitlines()
        return p.returncode, lines, logs

    def status(self, lines, name):
        for ln in lines:
            parts = ln.split()
            if len(parts) > 1 and parts[1] == name:
                return parts[0]
        return None

    def test_mix(self):
        rc, lines, logs = self.run_lists(
            "# comment\n\n"
            "ok1   true\n"
            "ok2   timeout=30 echo SEED=7; exit 0\n"
            "bad   echo SEED=42; exit 3\n"
            "xf    false\n"
            "xp    true\n"
            "slow  timeout=1 sleep 20\n"
            "sig   kill -SEGV $$\n",
            "xf  known bug #1\nxp  fixed already\n")
        self.assertEqual(rc, 1)
        self.assertEqual(lines[-1], "2 passed, 4 failed")
        self.assertEqual(self.status(lines, "ok1"), "PASS")
        self.assertEqual(self.status(lines, "ok2"), "PASS")
        self.assertEqual(self.status(lines, "bad"), "FAIL")
        self.assertEqual(self.status(lines, "xf"), "XFAIL")
        self.assertEqual(self.status(lines, "xp"), "XPASS")
        self.assertEqual(self.status(lines, "slow"), "FAIL")
        self.assertEqual(self.status(lines, "sig"), "FAIL")
        self.assertTrue(any("SEED=42" in ln and "bad" in ln for ln in lines))
        self.assertTrue(any("known bug #1" in ln for ln in lines))
        self.assertTrue(any("time-out" in ln for ln in lines))
        self.assertEqual(len(logs), 7)

    def test_xfail_only_passes(self):
        rc, lines, _ = self.run_lists("a true\nb exit 1\n", "b  reason\n")
        self.assertEqual(rc, 0)
        self.assertEqual(lines[-1], "1 passed, 0 failed")

    def test_known_timeout_is_failure(self):
        rc, lines, _ = self.run_lists("a timeout=1 sleep 20\n", "a  hangs\n")
        self.assertEqual(rc, 1)
        self.assertEqual(lines[-1], "0 passed, 1 failed")

    def test_known_absent_is_error(self):
        rc, lines, _ = self.run_lists("a true\n", "gone  old entry\n")
        self.assertEqual(rc, 1)
        self.assertTrue(any("gone" in ln and ln.startswith("ERROR") for ln in lines))
        self.assertEqual(lines[-1], "1 passed, 0 failed")

    def test_no_tests_is_error(self):
        rc, lines, _ = self.run_lists("# nothing\n")
        self.assertEqual(rc, 1)
        self.assertRegex(lines[-1], r"^\d+ passed, \d+ failed$")

    def test_duplicate_and_bad_lines(self):
        rc, _, _ = self.run_lists("a true\na true\n")
        self.assertEqual(rc, 1)
        rc, _, _ = self.run_lists("a timeout=x true\n")
        self.assertEqual(rc, 1)
        rc, _, _ = self.run_lists("a\n")
        self.assertEqual(rc, 1)

    def test_select(self):
        rc, lines, logs = self.run_lists("a1 true\na2 true\nb false\n", "", "a*")
        self.assertEqual(rc, 0)
        self.assertEqual(lines[-1], "2 passed, 0 failed")
        self.assertEqual(len(logs), 2)
        rc, lines, _ = self.run_lists("a1 true\n", "", "zz")
        self.assertEqual(rc, 1)

    def test_runs_from_repo_root(self):
        rc, _, _ = self.run_lists("here test -f dv/run_tests.py\n")
        self.assertEqual(rc, 0)


if __name__ == "__main__":
    unittest.main(verbosity=2)
