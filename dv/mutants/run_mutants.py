#!/usr/bin/env python3
"""Run the mutants of dv/mutants/mutants.tsv: each is a deliberate test bug, planted in a copy.

For each row of the table: copy rtl/, dv/, lint/ and sw/ to build/mutants/<n>/, replace the old
text by the new text in that copy's file (the old text must occur exactly once, else the mutant
cannot be run), run the row's killing test there with dv/run_tests.py (-k /dev/null, its build
folder build/mutants/<n>/build) and judge the result from the runner's line and the test's run
log:

  KILLED    the test failed by its own check: an assertion, a mismatch or watchdog message
            ('%Error', '%Fatal', 'TEST FAILED', 'Assertion failed') printed by the simulation
  SURVIVED  the test passed (WAIVED when the table gives a reason; at most two waivers)
  NO KILL   the test failed without a check of its own: the runner's wall-clock time-out, or an
            exit status or last line without a failure message
  ERROR     the mutant could not be run: old text not found exactly once, unknown test, or the
            build of the mutated copy failed (a build error is no kill)

One line is printed per mutant, then the counts and the wall time. The exit status is non-zero
when any mutant survives without a waiver, is not killed, cannot be run, when the table holds
more than two waivers, or when it does not hold 30 rows, half of them control logic.
--baseline first runs every killing test on an unmutated copy (build/mutants/0/) and requires it
to pass; --src copies another tree (a clean export of a commit) instead of the working tree.
Standard library only; run from the repository root.
"""

import argparse
import concurrent.futures
import os
import queue
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.dont_write_bytecode = True  # no __pycache__ in the source tree
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402  (the runner's machine figures and scheduler)
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COPY_DIRS = ("rtl", "dv", "lint", "sw")
ROWS = 30
MAX_WAIVERS = 2
CHECK = re.compile(r"%Error|%Fatal|TEST FAILED|Assertion failed|[Aa]ssertion error")
BUILD_MSG = re.compile(r"TEST FAILED \S+: build|build failed|is missing|make(\[\d+\])?: \*\*\*")
CANNOT_RUN = ("build failed", "build timeout", "no file list", "no design file list", "ERROR")


class Mutant:
    """One row of the table."""

    def __init__(self, lineno, fields):
        self.lineno = lineno
        self.num, self.path, self.cls, self.old, self.new, self.test, self.waiver = fields
        self.waiver = "" if self.waiver == "-" else self.waiver


def read_table(path):
    """Return the rows of the table; raise ValueError on a malformed line."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for lineno, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 7:
                raise ValueError(f"{path}:{lineno}: expected 7 tab-separated fields")
            row = Mutant(lineno, fields)
            if row.cls not in ("control", "datapath"):
                raise ValueError(f"{path}:{lineno}: class '{row.cls}'")
            if any(r.num == row.num for r in rows):
                raise ValueError(f"{path}:{lineno}: mutant {row.num} listed twice")
            rows.append(row)
    return rows


def list_tests(src):
    """Kinds of the tests of the tree's dv/tests.list, by name."""
    kinds = {}
    with open(os.path.join(src, "dv", "tests.list"), encoding="utf-8") as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                fields = line.split()
                whole = fields[1] == "top" or (fields[1] == "sv" and fields[2] != "none")
                kinds[fields[0]] = "whole" if whole else "unit"
    return kinds


def make_copy(src, dest):
    """Copy the sources of the tree src to dest (replacing an earlier copy)."""
    shutil.rmtree(dest, ignore_errors=True)
    os.makedirs(dest)
    ignore = shutil.ignore_patterns("build", "__pycache__", "*.pyc")
    for sub in COPY_DIRS:
        shutil.copytree(os.path.join(src, sub), os.path.join(dest, sub), ignore=ignore)


def apply(row, dest):
    """Plant the fault in the copy; return None, or the reason it cannot be planted."""
    target = os.path.join(dest, row.path)
    if not os.path.isfile(target):
        return f"no file {row.path}"
    with open(target, encoding="utf-8") as handle:
        text = handle.read()
    count = text.count(row.old)
    if count != 1:
        return f"old text found {count} times in {row.path}"
    with open(target, "w", encoding="utf-8") as handle:
        handle.write(text.replace(row.old, row.new))
    return None


def run_test(test, dest, opts, cores=1):
    """Run one test of the copy's list; return (runner's PASS/FAIL line, run log text)."""
    build = os.path.join(dest, "build", "tests")
    # No line and branch points (the judgement needs none); the reference model library is
    # built once for every copy (its sources are not mutated).
    env = dict(os.environ, FV_BUILD_ROOT=build, TMPDIR=os.environ.get("TMPDIR", "/tmp"),
               FV_COVERAGE_LINE="0", FV_MODEL_BUILD=os.path.join(opts.out, "_model"),
               CCACHE_DIR=os.environ.get("CCACHE_DIR", os.path.join(ROOT, "build", "ccache")))
    env.pop("CCACHE_BASEDIR", None)  # the copy's runner hashes paths relative to the copy
    if opts.opt:
        env["FV_OPT"] = opts.opt
    # One test: -j bounds the cores (threads) the copy's runner uses, not a test count.
    cmd = [sys.executable, os.path.join(dest, "dv", "run_tests.py"), "-j", str(cores),
           "--cores", str(cores), "--build-jobs", str(cores), "-k",
           "/dev/null", "-t", test, "--build-timeout", str(opts.build_timeout),
           "--run-timeout", str(opts.run_timeout)]
    runner_log = os.path.join(dest, f"runner_{test}.log")
    with open(runner_log, "w", encoding="utf-8") as log:
        subprocess.run(cmd, cwd=dest, env=env, stdout=log, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL, check=False)
    with open(runner_log, encoding="utf-8", errors="replace") as log:
        lines = log.read().splitlines()
    verdict = next((l for l in lines if l.split()[:2] in (["PASS", test], ["FAIL", test])),
                   "ERROR: " + (lines[-2] if len(lines) > 1 else "no runner output"))
    run_log = os.path.join(build, test, "run.log")
    text = ""
    if os.path.exists(run_log):
        with open(run_log, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
    return verdict, text


def clean(dest):
    """Delete the generated C++, objects and model library of a finished copy (logs stay)."""
    for base, dirs, _ in os.walk(os.path.join(dest, "build")):
        for sub in list(dirs):
            if sub in ("obj", "model"):
                shutil.rmtree(os.path.join(base, sub), ignore_errors=True)
                dirs.remove(sub)


def judge(row, verdict, text):
    """Return (status, detail) of a mutant run."""
    if verdict.startswith("PASS"):
        return ("WAIVED", row.waiver) if row.waiver else ("SURVIVED", "the test passed")
    reason = verdict.split(": ", 1)[1] if ": " in verdict else verdict
    if reason.startswith(CANNOT_RUN) or verdict.startswith("ERROR"):
        return "ERROR", reason
    if reason.startswith("timeout after"):
        return "NO KILL", "runner wall-clock time-out: " + reason
    lines = text.splitlines()[1:]
    if any(BUILD_MSG.search(l) for l in lines):
        return "ERROR", "build of the mutated copy failed: " + reason
    checks = [l.strip() for l in lines if CHECK.search(l)]
    if checks:
        return "KILLED", checks[0][:110]
    return "NO KILL", "no failure message of the test: " + reason


def run_mutant(row, opts, known, cores=1):
    """Copy, plant, run and judge one mutant; return (row, status, detail, seconds)."""
    start = time.monotonic()
    if row.test not in known:
        return row, "ERROR", f"{row.test} is not in dv/tests.list", 0.0
    dest = os.path.join(opts.out, row.num)
    make_copy(opts.src, dest)
    reason = apply(row, dest)
    if reason:
        return row, "ERROR", reason, time.monotonic() - start
    verdict, text = run_test(row.test, dest, opts, cores)
    status, detail = judge(row, verdict, text)
    if not opts.keep:
        clean(dest)
    return row, status, detail, time.monotonic() - start


def run_baseline(rows, opts):
    """Run every killing test once on an unmutated copy; return the number that failed."""
    dest = os.path.join(opts.out, "0")
    make_copy(opts.src, dest)
    failed = 0
    tests = sorted({r.test for r in rows})
    jobs = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        for test in tests:
            jobs.append(pool.submit(run_test, test, dest, opts))
    for test, job in zip(tests, jobs):
        verdict, _ = job.result()
        ok = verdict.startswith("PASS")
        failed += 0 if ok else 1
        print(f"BASELINE {'PASS' if ok else 'FAIL'} {test}: {verdict}", flush=True)
    if not opts.keep:
        clean(dest)
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n", 1)[0])
    parser.add_argument("-j", "--jobs", type=int, default=0,
                        help="mutants run at once (default: as dv/run_tests.py, the cores "
                        "bounded by memory)")
    parser.add_argument("--opt", default="",
                        help="C++ optimization of the unit-test builds (e.g. -O0)")
    parser.add_argument("-m", "--mutant", action="append", default=[],
                        help="run only this mutant number (repeatable)")
    parser.add_argument("--baseline", action="store_true",
                        help="first run every killing test on an unmutated copy")
    parser.add_argument("--keep", action="store_true", help="keep generated C++ and objects")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"),
                        help="folder of the copies")
    parser.add_argument("--src", default=ROOT,
                        help="tree copied (default: this repository's working tree)")
    parser.add_argument("--build-timeout", type=int, default=900, help="seconds per build")
    parser.add_argument("--run-timeout", type=int, default=1200, help="seconds per run")
    opts = parser.parse_args()
    opts.out = os.path.abspath(opts.out)
    opts.src = os.path.abspath(opts.src)
    start = time.monotonic()

    try:
        rows = read_table(TABLE)
    except (OSError, ValueError) as err:
        print(f"ERROR: {err}")
        return 1
    problems = []
    if len(rows) != ROWS or sum(r.cls == "control" for r in rows) != ROWS // 2:
        problems.append(f"the table must hold {ROWS} rows, {ROWS // 2} of them control logic")
    if sum(1 for r in rows if r.waiver) > MAX_WAIVERS:
        problems.append(f"more than {MAX_WAIVERS} waivers")
    selected = [r for r in rows if not opts.mutant or r.num in opts.mutant]
    if opts.mutant and len(selected) != len(set(opts.mutant)):
        problems.append("unknown mutant number in -m")

    cores, avail = run_tests.machine()
    if opts.jobs <= 0:
        need = max(run_tests.WHOLE_BUILD_MB, run_tests.WHOLE_RUN_MB)
        opts.jobs = cores if avail is None else max(1, min(cores, avail // need))
    print(f"run_mutants: {len(selected)} mutants, {opts.jobs} at once on {cores} cores"
          + (f", C++ at {opts.opt}" if opts.opt else ""), flush=True)
    failed_base = run_baseline(selected, opts) if opts.baseline else 0
    known = list_tests(opts.src)
    counts = {}
    results = queue.Queue()
    # A mutant whose killing test runs on the whole encoder holds two cores for its build and
    # starts first; the unit-test mutants follow in table order, one core each.
    sched = run_tests.Scheduler(max(1, opts.jobs), max(1, min(cores, opts.jobs)))
    for row in selected:
        whole = known.get(row.test) == "whole"
        slots = min(2, cores) if whole else 1

        def job(row=row, slots=slots):
            try:
                results.put(run_mutant(row, opts, known, slots))
            except Exception as err:  # a runner fault is an error, never a hang
                results.put((row, "ERROR", f"runner error: {err!r}", 0.0))

        sched.add(("mutant", row.num), 0 if whole else 1, slots, job)
    sched.start()
    for _ in selected:
        row, status, detail, seconds = results.get()
        counts[status] = counts.get(status, 0) + 1
        print(f"{status:8} {row.num:>2} {row.cls:8} {row.test} ({seconds:.0f} s) "
              f"{row.path}: {detail}", flush=True)
    for problem in problems:
        print(f"ERROR: {problem}")
    if failed_base:
        print(f"ERROR: {failed_base} killing tests fail unmutated")
    print(", ".join(f"{counts.get(s, 0)} {s.lower()}" for s in
                    ("KILLED", "WAIVED", "SURVIVED", "NO KILL", "ERROR")) +
          f" of {len(selected)} mutants; wall time {time.monotonic() - start:.0f} s")
    bad = sum(counts.get(s, 0) for s in ("SURVIVED", "NO KILL", "ERROR"))
    return 1 if bad or problems or failed_base else 0


if __name__ == "__main__":
    sys.exit(main())
