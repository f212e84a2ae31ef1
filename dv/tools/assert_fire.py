#!/usr/bin/env python3
# ============================================================================
# assert_fire.py : plant one-line faults and see which assertions fire
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))),
                                "mutants"))
import run  # noqa: E402

ROOT = run.ROOT
WORK = os.path.join(ROOT, "build", "assert_fire")
ERROR_LIMIT = 20

# ----------------------------------------------------------------------------
# Benches
# ----------------------------------------------------------------------------

# Each bench runs its test from dv/tests.txt with the same seed, and with an
# error limit, so that every assertion failing in one cycle is printed and
# not only the first. {args} takes the plusarg of the fault. The faults of
# cfy_path and cfy_psum run at the top level, because the unit_path bench
# does not pass its arguments to Verilator and so cannot read a plusarg.
LIMIT = f"+verilator+error+limit+{ERROR_LIMIT}"
NODE_SIM = ["+nodes=10000"]
BENCHES = {
    "unit_lpn": (
        "make -s -f dv/unit/lpn/lpn.mk \"$(pwd)/build/lpn/obj/Vcfy_lpn_tb\"",
        "make -s -f dv/unit/lpn/lpn.mk lpn-test LPN_ARGS='" + LIMIT + " {args}'",
    ),
    "unit_node": (
        "CFY_BUILD_ONLY=1 dv/verilate.sh unit_node dv/unit/node/node.f tb_node_top"
        " dv/unit/node/tb_node.cpp",
        "build/unit_node/Vunit_node +verilator+rand+reset+2 +verilator+seed+{node_seed}"
        " +seed={node_seed} " + " ".join(NODE_SIM) + " " + LIMIT + " {args}",
    ),
    "unit_core_smoke": (
        "make -s -f dv/unit/core/core_smoke.mk build",
        "build/core_d1/smoke_node/Vcore_smoke_top --seed=1 --count=150 --fast-count=60"
        " +verilator+rand+reset+2 +verilator+seed+1 " + LIMIT + " {args}",
    ),
    "tb_fast_cases": (
        "make -s -f dv/tb/tb.mk tb-build TB_JOBS=2",
        "make -s -f dv/tb/tb.mk tb-fast_cases TB_JOBS=2"
        " TB_RUN='+verilator+rand+reset+2 +verilator+seed+1 +seed=1 " + LIMIT + " {args}'",
    ),
    "tb_fast_jobs": (
        "make -s -f dv/tb/tb.mk tb-build TB_JOBS=2",
        "make -s -f dv/tb/tb.mk tb-fast_jobs TB_JOBS=2"
        " TB_RUN='+verilator+rand+reset+2 +verilator+seed+1 +seed=1 " + LIMIT + " {args}'",
    ),
}

# Benches that share one copy and build
COPY = {"tb_fast_cases": "tb", "tb_fast_jobs": "tb"}


def node_seed():
    """The seed dv/verilate.sh gives unit_node in dv/tests.txt."""
    text = " ".join(["unit_node"] + NODE_SIM)
    out = subprocess.run(["cksum"], input=text.encode(), capture_output=True, check=True)
    return int(out.stdout.split()[0]) % 2147483646 + 1


# ----------------------------------------------------------------------------
# Planted faults
# ----------------------------------------------------------------------------

# id, assertions the fault is meant to show, file, old line (stripped, must
# be unique in the file), new line, bench, description
LPN = "rtl/core/cfy_lpn.sv"
NORM = "rtl/core/cfy_lpn_norm.sv"
NODE = "rtl/core/cfy_node.sv"
SUM = "rtl/core/cfy_node_sum.sv"
SEARCH = "rtl/core/cfy_node_search.sv"
PATH = "rtl/core/cfy_path.sv"
PSUM = "rtl/core/cfy_psum.sv"
SCHED = "rtl/core/cfy_seq_sched.sv"
SEQ = "rtl/core/cfy_seq.sv"

FAULTS = [
    # Copies of the release and update flags
    ("f01", ["a_release_busy_copy"], LPN,
     "release_busy_q <= |list_valid_next;",
     "release_busy_q <= merge_valid;",
     "unit_lpn", "busy copy loaded from the current release flag"),
    ("f02", ["a_key_select_copy"], LPN,
     "key_select_q[i] <= list_valid_next[LOG2_LMAX:1];",
     "key_select_q[i] <= list_valid[LOG2_LMAX:1];",
     "unit_lpn", "key select copies loaded from the current tree valids"),
    ("f03", ["a_merge_valid_lists"], LPN,
     "assign merge_valid = |list_valid;",
     "assign merge_valid = |list_valid[LOG2_LMAX:1];",
     "unit_lpn", "release flag leaves out the tree of L = 1"),
    ("f04", ["a_release_state_copy"], NORM,
     "release_state_q  <= |list_valid_next_i;",
     "release_state_q  <= |list_valid_i;",
     "unit_lpn", "list state copy loaded from the current tree valids"),
    ("f05", ["a_offset_select_copy"], NORM,
     "offset_select_q  <= list_valid_next_i[LOG2_LMAX:1];",
     "offset_select_q  <= list_valid_i[LOG2_LMAX:1];",
     "unit_lpn", "offset select copy loaded from the current tree valids"),
    ("f06", ["a_release_valid_copy"], NORM,
     "release_valid_q  <= |list_valid_next_i;",
     "release_valid_q  <= |list_valid_i;",
     "unit_lpn", "valid output copy loaded from the current tree valids"),
    ("f07", ["a_release_surv_copy"], NORM,
     "release_surv_q   <= |list_valid_next_i;",
     "release_surv_q   <= |list_valid_i;",
     "unit_lpn", "survivor output copy loaded from the current tree valids"),
    ("f08", ["a_release_info_copy"], NORM,
     "release_info_q   <= |list_valid_next_i;",
     "release_info_q   <= |list_valid_i;",
     "unit_lpn", "info output copy loaded from the current tree valids"),
    ("f09", ["a_release_pm_copy"], NORM,
     "release_pm_q     <= |list_valid_next_i;",
     "release_pm_q     <= |list_valid_i;",
     "unit_lpn", "PM output copy loaded from the current tree valids"),
    ("f10", ["a_release_offset_copy"], NORM,
     "release_offset_q <= |list_valid_next_i;",
     "release_offset_q <= |list_valid_i;",
     "unit_lpn", "offset output copy loaded from the current tree valids"),
    ("f11", ["a_release_active_copy"], NORM,
     "release_active_q <= |list_valid_next_i;",
     "release_active_q <= |list_valid_i;",
     "unit_lpn", "active output copy loaded from the current tree valids"),
    ("f12", ["a_frozen_out_copy"], NORM,
     "frozen_out_q    <= frozen_valid_i && !cand_start_i;",
     "frozen_out_q    <= frozen_valid_q;",
     "unit_lpn", "update copy of the outputs one cycle late"),
    ("f13", ["a_frozen_pm_now_copy"], NORM,
     "frozen_pm_now_q <= frozen_valid_i && !cand_start_i;",
     "frozen_pm_now_q <= frozen_valid_q;",
     "unit_lpn", "update copy of the ranking PMs one cycle late"),
    ("f14", ["a_frozen_pm_copy"], NORM,
     "frozen_pm_q     <= frozen_valid_i && !cand_start_i;",
     "frozen_pm_q     <= frozen_valid_q;",
     "unit_lpn", "update copy of the PM output one cycle late"),
    ("f15", ["a_frozen_offset_copy"], NORM,
     "frozen_offset_q <= frozen_valid_i && !cand_start_i;",
     "frozen_offset_q <= frozen_valid_q;",
     "unit_lpn", "update copy of the offset output one cycle late"),

    # Node capture, sums and searches
    ("f16", ["a_zero_sums_loaded"], NODE,
     ".lane_valid_i(cap_valid_i),",
     ".lane_valid_i(cap_valid_i && !zero_last),",
     "unit_node", "sums miss the last chunk of a short-path node"),
    ("f17", ["a_chunks_in_flight"], SUM,
     "group_valid_q <= lane_valid_i;",
     "group_valid_q <= lane_valid_i && !lane_first_i;",
     "unit_node", "sums drop the first chunk of every node"),
    ("f18", ["a_first_index"], SEARCH,
     "first_index_q[s] <= slot_index[s];",
     "first_index_q[s] <= slot_best[s].lane;",
     "unit_node", "first position kept as a lane, without the chunk's low lane"),
    ("f19", ["a_head_index"], SEARCH,
     "queue_index_q[push_at][s] <= slot_index[s];",
     "queue_index_q[push_at][s] <= slot_best[s].lane;",
     "unit_node", "queued positions kept as lanes, without the chunk's low lane"),
    ("f20", ["a_load_count"], NODE,
     "assign load_count = node_start_i ? start_search : search_count_q;",
     "assign load_count = node_start_i ? start_search : search_count_q + STEP_W'(1);",
     "unit_node", "search count off by one at a load after the start"),
    ("f21", ["a_found_slot"], SEARCH,
     "mask_q    <= load_mask_i;",
     "mask_q    <= '0;",
     "unit_node", "searches after the first see an empty lane mask"),
    ("f22", ["a_found_in_chunk"], SEARCH,
     "mask_q    <= load_mask_i;",
     "mask_q    <= '1;",
     "unit_node", "searches after the first see every lane"),
    ("f23", ["a_found_order"], SEARCH,
     "mask_left = found_valid_q ? (mask_q & ~found) : mask_q;",
     "mask_left = mask_q;",
     "unit_node", "lanes already found are not taken out of the mask"),
    ("f24", ["a_known_ctrl"], SEARCH,
     "assign first_step = load_i && (load_count_i != '0);",
     "assign first_step = load_i ? (load_count_i != '0) : 1'bx;",
     "unit_node", "first-step flag unknown outside a load"),

    # Capture inputs of cfy_node, from cfy_seq_sched
    ("f25", ["a_start_with_capture"], SCHED,
     "assign node_start_o     = cap_valid_o && cap_q[CAP_STAGES-1].first;",
     "assign node_start_o     = cap_valid_q[CAP_STAGES-2] && cap_q[CAP_STAGES-2].first;",
     "unit_core_smoke", "node start one cycle ahead of its first capture"),
    ("f26", ["a_capture_count"], SCHED,
     "cap_issue.last = last_chunk;",
     "cap_issue.last = 1'b1;",
     "unit_core_smoke", "every chunk marked as the last of its node"),
    ("f27", ["a_capture_elem"], SCHED,
     "cap_issue.elem = element;",
     "cap_issue.elem = '0;",
     "unit_core_smoke", "every chunk numbered as element 0"),
    ("f28", ["a_capture_across_start"], SEQ,
     "job_d = JOB_DRAIN;",
     "job_d = JOB_START;",
     "tb_fast_jobs", "a stopped candidate goes straight to the next start"),

    ("f41", ["a_capture_across_start"], SEQ,
     "assign run = (job_q == JOB_RUN);",
     "assign run = (job_q != JOB_IDLE);",
     "unit_core_smoke", "scheduler kept running until the job is idle"),
    ("f39", ["a_capture_across_start"], SCHED,
     "assign issue_state = (run_i && (sched_q == SCH_ISSUE)) || ahead_state;",
     "assign issue_state = (sched_q == SCH_ISSUE) || ahead_state;",
     "unit_core_smoke", "ops issued outside the run state"),
    ("f40", ["a_capture_across_start"], SCHED,
     "assign issue_state = (run_i && (sched_q == SCH_ISSUE)) || ahead_state;",
     "assign issue_state = (sched_q == SCH_ISSUE) || ahead_state;",
     "tb_fast_jobs", "ops issued outside the run state"),

    # Partial-sum bypass, from cfy_path
    ("f29", ["a_bypass_own_slot"], PATH,
     "upd_code      = node_code;",
     "upd_code      = node_code; upd_source[0] = SLOT_W'(1);",
     "tb_fast_cases", "node write takes the sums of slot 1 into slot 0"),
    ("f30", ["a_bypass_select"], PATH,
     "upd_base      = stage_i.base;",
     "upd_base      = stage_i.base; upd_write = 1'b0;",
     "tb_fast_cases", "node write leaves the update strobe low"),
    ("f31", ["a_bypass_at_start"], PATH,
     "assign node_psum_write = stage_valid_i && !node_psum_written_q && !apply_valid && !cand_start_i;",
     "assign node_psum_write = stage_valid_i && !node_psum_written_q && !apply_valid;",
     "tb_fast_jobs", "node write not held off at candidate start"),
    ("f32", ["a_bypass_terms"], PATH,
     "upd_code      = node_code;",
     "upd_code      = ~node_code;",
     "tb_fast_cases", "update select carries the inverted node codeword"),
    ("f33", ["a_bypass_n"], PSUM,
     "look_n_log2_q <= cfg_i.n_log2;",
     "look_n_log2_q <= look_n_log2_q;",
     "tb_fast_cases", "look-up N never loaded at candidate start"),

    # Capture timing at the top level
    ("f34", ["a_capture_op"], SCHED,
     "cap_valid_q <= {cap_valid_q[CAP_STAGES-2:0], do_issue && fast_here};",
     "cap_valid_q <= {cap_valid_q[CAP_STAGES-2:0], (do_issue && fast_here) || pre_issue};",
     "tb_fast_cases", "pre-decision ops captured as chunks"),
    ("f38", ["a_capture_op"], SCHED,
     "cap_valid_q <= {cap_valid_q[CAP_STAGES-2:0], do_issue && fast_here};",
     "cap_valid_q <= {cap_valid_q[CAP_STAGES-2:0], issue_slot && fast_here};",
     "tb_fast_cases", "chunk captured for an op that was held back"),
    ("f35", ["a_capture_no_select"], SCHED,
     "assign sel_valid_o     = sel_issue;",
     "assign sel_valid_o     = sel_issue || cap_valid_q[0];",
     "tb_fast_cases", "look-ahead select issued in the cycle after every fast op"),
    ("f36", ["a_capture_group"], SCHED,
     "cap_issue.lane_lo = op_group_en_o ? LANE_IDX_W'(LANE_IDX_W'(op_group_o) << L1_ROW_LOG2) : '0;",
     "cap_issue.lane_lo = '0;",
     "tb_fast_cases", "chunk taken from lane 0 whatever its lane group"),

    # Short-path pipe one stage short of the sums
    ("f37", ["a_zero_sums_loaded"], NODE,
     "zero_pipe_q   <= {zero_pipe_q[ZERO_STAGES-2:0], zero_last};",
     "zero_pipe_q   <= {zero_pipe_q[ZERO_STAGES-3:0], zero_last, zero_last};",
     "unit_node", "short-path pipe one stage shorter than the sums"),
]


# ----------------------------------------------------------------------------
# Copy with the faults
# ----------------------------------------------------------------------------

# Every fault of a bench goes into one copy, each behind a plusarg named by
# its id, so that one build serves them all. Without a plusarg the copy is
# the shipped RTL, which the baseline run shows.
def plusarg(ident):
    return f'$test$plusargs("{ident}")'


ASSIGN = re.compile(r"^assign\s+(.*?)\s*=\s*(.*);$")
PORT = re.compile(r"^\.(\w+)\s*\((.*)\)(,?)$")


def chain(pattern, name, expr, news, action):
    """The old expression behind the new one of each fault, by plusarg."""
    choice = f"({expr})"
    for ident, new in reversed(news):
        new_match = pattern.match(new)
        if not new_match or new_match.group(1) != name:
            sys.exit(f"assert_fire: {ident} must {action} {name} as the old line does")
        choice = f"{plusarg(ident)} ? ({new_match.group(2)}) : {choice}"
    return choice


def gated(old, news):
    """One line holding the old text and each (id, new) behind its plusarg."""
    match = PORT.match(old)
    if match:
        port, expr, comma = match.groups()
        return f".{port}({chain(PORT, port, expr, news, 'connect')}){comma}"
    match = ASSIGN.match(old)
    if match:
        lhs, expr = match.groups()
        return f"assign {lhs} = {chain(ASSIGN, lhs, expr, news, 'assign')};"
    text = ""
    for ident, new in news:
        text += f"if ({plusarg(ident)}) begin {new} end else "
    return text + f"begin {old} end"


def plant(copy, faults):
    by_line = {}
    for ident, _, path, old, new, _, _ in faults:
        by_line.setdefault((path, old), []).append((ident, new))
    for (path, old), news in by_line.items():
        full = os.path.join(copy, path)
        with open(full) as f:
            lines = f.read().split("\n")
        hits = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(hits) != 1:
            sys.exit(f"assert_fire: '{old}' matches {len(hits)} lines of {path}")
        text = lines[hits[0]]
        indent = text[:len(text) - len(text.lstrip())]
        lines[hits[0]] = indent + gated(old, news)
        with open(full, "w") as f:
            f.write("\n".join(lines))


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# Verilator names the failing assertion by its full scope
ASSERT_LINE = re.compile(r"%Error: (\S+\.sv):\d+: Assertion failed in (\S+?):")
# The first failure that a bench reports itself
BENCH_LINE = re.compile(r"^(FAIL|ERROR cycle)\b")
BENCH = "bench check"


def names_in(log):
    """Assertions that failed in a run, in the order first seen, with the
    source file of any that sits outside the RTL, and the bench's own first
    failure among them."""
    fired = []
    with open(log, errors="replace") as f:
        for line in f:
            match = ASSERT_LINE.search(line)
            if not match:
                if BENCH_LINE.match(line) and BENCH not in fired:
                    fired.append(BENCH)
                continue
            source = os.path.basename(match.group(1))
            name = match.group(2).split(".")[-1]
            if not source.startswith("cfy_") or source.endswith("_chk.sv"):
                name += f" ({source})"
            if name not in fired:
                fired.append(name)
    return fired


def shell(command, copy, log, timeout):
    """Exit code of a command run in the copy, or None at the time limit."""
    with open(log, "a") as f:
        f.write(f"# command: {command}\n")
        f.flush()
        proc = subprocess.Popen(["bash", "-c", command], cwd=copy, env=run.test_env(),
                                stdin=subprocess.DEVNULL, stdout=f, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            rc = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            run.kill_group(proc)
            proc.wait()
            rc = None
        run.kill_group(proc)
        f.write(f"# exit: {'time-out' if rc is None else rc}\n")
    return rc


def main():
    ap = argparse.ArgumentParser(description="Plant the faults in a copy of the RTL per bench, "
                                 "under build/assert_fire/, and report the assertions that fire.")
    ap.add_argument("ids", nargs="*", help="fault ids (default: every fault)")
    ap.add_argument("--timeout", type=float, default=2400.0, help="wall limit of a run, seconds")
    ap.add_argument("--keep", action="store_true",
                    help="reuse a copy built by an earlier run with the same faults")
    args = ap.parse_args()

    unknown = sorted(set(args.ids) - {f[0] for f in FAULTS})
    if unknown:
        print(f"assert_fire: FAIL unknown id {' '.join(unknown)}")
        return 1
    faults = [f for f in FAULTS if not args.ids or f[0] in args.ids]
    seed = node_seed()
    failed = False
    built = set()
    for bench in BENCHES:
        planted = [f for f in faults if f[5] == bench]
        if not planted:
            continue
        name = COPY.get(bench, bench)
        copy = os.path.join(WORK, name)
        log_dir = os.path.join(WORK, "logs")
        os.makedirs(log_dir, exist_ok=True)
        if name not in built:
            built.add(name)
            if not (args.keep and os.path.isdir(copy)):
                run.make_copy(copy, None)
                plant(copy, [f for f in faults if COPY.get(f[5], f[5]) == name])
        build, command = BENCHES[bench]
        log = os.path.join(log_dir, f"{bench}_build.log")
        open(log, "w").close()
        start = time.monotonic()
        if shell(build, copy, log, args.timeout) != 0:
            print(f"build    {bench:<16} FAIL  {os.path.relpath(log, ROOT)}", flush=True)
            failed = True
            continue
        print(f"build    {bench:<16} done {time.monotonic() - start:7.1f} s", flush=True)

        # Baseline, then each fault by its plusarg
        for ident, wanted, *_ in [(None, [])] + planted:
            label = ident or "base"
            log = os.path.join(log_dir, f"{bench}_{label}.log")
            open(log, "w").close()
            start = time.monotonic()
            text = command.format(args=f"+{ident}" if ident else "", node_seed=seed)
            rc = shell(text, copy, log, args.timeout)
            secs = time.monotonic() - start
            fired = names_in(log)
            exit_text = "time-out" if rc is None else f"exit {rc}"
            if ident is None:
                ok = rc == 0 and not fired
                state = "PASS" if ok else "FAIL"
            else:
                ok = all(name in fired for name in wanted)
                state = "fired" if ok else "NOT SHOWN"
                if ok and BENCH in fired and fired.index(BENCH) < max(map(fired.index, wanted)):
                    state = "bench 1st"
            failed = failed or not ok
            print(f"{label:<8} {bench:<16} {state:<9} {exit_text:<9} {secs:7.1f} s  "
                  f"{', '.join(fired) or '-'}", flush=True)
    print(f"\nassert_fire: {'FAIL' if failed else 'OK'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
