#!/usr/bin/env python3
"""Build and run the tests of a test list; print one line per test and a closing count.

Test list format, one test per line (a line starting with '#' is a comment):

    <name> <kind> <config> <top module> <file list> <seed> [plusargs...]

kind sv:  built with Verilator and run in build/tests/<name>/ with
          +verilator+rand+reset+2 +verilator+seed+<seed> and the plusargs. When config is not
          'none', the build also reads the configuration's design file list
          rtl/fv_venc_<config>.f (before the test's own file list) and defines
          FV_CFG_<CONFIG> (upper case), so a test's file list names the testbench files only.
          Tests with the same config, top module and file list share one build (in
          build/tests/_build/), made once per run; they differ in seed and plusargs.
kind cmd: the rest of the line after the seed is a shell command, run from the repository root
          with FV_SEED, FV_CONFIG and FV_TEST_DIR in its environment; top module and file list
          are '-'.

FV_BUILD_ROOT, when set, replaces build/tests as the build folder (separate builds can then run
side by side from one tree).

Every test runs from the repository root with FV_TEST_DIR set to its build folder. A test passes
when it exits 0, prints no '%Error', '%Fatal', 'TEST FAILED' or assertion message, and the last
line of its output (apart from Verilator's own '- ' report lines) is 'TEST PASSED <name>'.
A build failure, a timeout or a missing file is a failure.

Coverage: every Verilator build is instrumented with --coverage-line (line and branch points;
dv/coverage/fv_cov.vlt keeps the testbench and Verilator's own library out), and each run writes
its data file to <test folder>/coverage.dat (cmd tests through dv/unit/tq/fv_ut_dpi_run.sh and
dv/tests/fv_env_run.sh likewise), outside obj/, for make coverage. The runner deletes a test's
data file before the run and renames it to coverage_failed.dat when the test fails, so that only
passed runs count.

Disk use: once a test has passed, the runner deletes the generated C++ and objects of its build
(the obj/ and model/ folders in a cmd test's build folder; a shared sv build's obj/ once every
test of that build has run and passed); a failing test keeps them for debugging.

Known failures: names listed in dv/tests.known_fail (one per line, a reason may follow) still
run and are reported as KNOWN FAIL, without counting as failures; one that passes is reported.
The last line printed is 'N passed, N failed'. The exit status is non-zero on any failure and
when the list holds no test.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD_ROOT = os.environ.get("FV_BUILD_ROOT") or os.path.join(ROOT, "build", "tests")

VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique", "-j", "2",
    # The RTL carries no timescale directive; it takes the testbench's unit and precision.
    "--timescale", "1ns/1ps",
    # Testbench delays computed at run time (random phases and offsets) are legal; the warning
    # only concerns scheduling performance.
    "-Wno-ZERODLY",
    # Line and branch coverage of the RTL for make coverage (the configuration file turns it off
    # for the testbench).
    "--coverage-line", "dv/coverage/fv_cov.vlt",
]
VERILATOR_RUN = ["+verilator+rand+reset+2"]
COVERAGE_FILE = "coverage.dat"
COVERAGE_FAILED = "coverage_failed.dat"
WHOLE_DESIGN_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

FAIL_PATTERNS = re.compile(r"%Error|%Fatal|TEST FAILED|Assertion failed|[Aa]ssertion error")


class Test:
    """One line of the test list."""

    def __init__(self, lineno, fields):
        self.lineno = lineno
        self.name = fields[0]
        self.kind = fields[1]
        self.config = fields[2]
        self.top = fields[3]
        self.filelist = fields[4]
        self.seed = fields[5]
        self.args = fields[6:]
        self.dir = os.path.join(BUILD_ROOT, self.name)


def parse_list(path):
    """Return the tests of a list, or raise ValueError on a malformed line."""
    tests = []
    names = set()
    with open(path, encoding="utf-8") as handle:
        for lineno, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) < 6:
                raise ValueError(f"{path}:{lineno}: expected at least 6 fields")
            test = Test(lineno, fields)
            if test.kind not in ("sv", "cmd"):
                raise ValueError(f"{path}:{lineno}: unknown kind '{test.kind}'")
            if not re.fullmatch(r"[0-9]+", test.seed):
                raise ValueError(f"{path}:{lineno}: seed '{test.seed}' is not a number")
            if not re.fullmatch(r"[A-Za-z0-9_.-]+", test.name):
                raise ValueError(f"{path}:{lineno}: bad test name '{test.name}'")
            if test.name in names:
                raise ValueError(f"{path}:{lineno}: test '{test.name}' listed twice")
            if test.kind == "cmd" and not test.args:
                raise ValueError(f"{path}:{lineno}: cmd test without a command")
            names.add(test.name)
            tests.append(test)
    return tests


def parse_known_fail(path):
    """Return the set of test names whose failure is expected."""
    names = set()
    if not os.path.exists(path):
        return names
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def run_logged(cmd, log_path, timeout, env=None, shell=False):
    """Run cmd from the repository root into log_path; return (exit code or None, seconds)."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(("$ " + (cmd if shell else " ".join(cmd))) + "\n")
        log.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, env=env, shell=shell,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
    return code, time.monotonic() - start


def judge(test, log_path, code):
    """Apply the pass rule to a finished run; return None on a pass, else the reason."""
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()[1:]
    for line in lines:
        if FAIL_PATTERNS.search(line):
            return "failure message: " + line.strip()[:120]
    if code != 0:
        return f"exit status {code}"
    own = [l.strip() for l in lines if l.strip() and not l.startswith("- ")]
    if not own or own[-1] != f"TEST PASSED {test.name}":
        return f"last line is not 'TEST PASSED {test.name}'"
    return None


BUILD_LOCKS = {}
BUILD_RESULTS = {}
BUILD_GUARD = threading.Lock()
BUILD_USERS = {}  # shared sv build folder: tests of this run that have not finished
BUILD_KEEP = set()  # shared sv build folders with a failed test: kept


def count_users(tests):
    """Count the tests of this run that use each shared sv build."""
    for test in tests:
        if test.kind == "sv":
            BUILD_USERS[build_dir(test)] = BUILD_USERS.get(build_dir(test), 0) + 1


def release_build(test, passed):
    """After a test: delete the generated C++ and objects it no longer needs."""
    if test.kind != "sv":
        if passed:
            for sub in ("obj", "model"):
                shutil.rmtree(os.path.join(test.dir, sub), ignore_errors=True)
        return
    bdir = build_dir(test)
    with BUILD_GUARD:
        if not passed:
            BUILD_KEEP.add(bdir)
        BUILD_USERS[bdir] -= 1
        last = BUILD_USERS[bdir] == 0 and bdir not in BUILD_KEEP
    if last:
        shutil.rmtree(os.path.join(bdir, "obj"), ignore_errors=True)


def build_dir(test):
    """The shared build folder of the tests with this config, top module and file list."""
    key = f"{test.top}.{test.config}.{test.filelist.replace('/', '_')}"
    return os.path.join(BUILD_ROOT, "_build", key)


def build_shared(test, build_timeout):
    """Build once per (config, top, file list); later tests reuse the result."""
    key = (test.config, test.top, test.filelist)
    with BUILD_GUARD:
        lock = BUILD_LOCKS.setdefault(key, threading.Lock())
    with lock:
        if key not in BUILD_RESULTS:
            BUILD_RESULTS[key] = build_sv(test, build_timeout)
    return BUILD_RESULTS[key]


def build_sv(test, build_timeout):
    """Build an sv test; return None on success, else the reason."""
    bdir = build_dir(test)
    os.makedirs(bdir, exist_ok=True)
    cmd = list(VERILATOR_BUILD)
    if test.config != "none":
        cfg_list = os.path.join("rtl", f"fv_venc_{test.config}.f")
        if not os.path.exists(os.path.join(ROOT, cfg_list)):
            return f"no design file list {cfg_list}"
        cmd += ["-f", cfg_list, f"+define+FV_CFG_{test.config.upper()}"]
        # The whole encoder's generated C++ builds in minutes at -O0, where Verilator's default
        # optimization takes over twenty on two cores; the top-level tests are short runs.
        cmd += ["-MAKEFLAGS", WHOLE_DESIGN_OPT]
    if not os.path.exists(os.path.join(ROOT, test.filelist)):
        return f"no file list {test.filelist}"
    cmd += ["-f", test.filelist, "--top-module", test.top,
            "-Mdir", os.path.join(bdir, "obj"), "-o", "sim"]
    code, _ = run_logged(cmd, os.path.join(bdir, "build.log"), build_timeout)
    if code is None:
        return f"build timeout after {build_timeout} s"
    if code != 0:
        return "build failed"
    return None


def run_test(test, build_timeout, run_timeout):
    """Build and run one test; return (name, reason or None, seconds)."""
    start = time.monotonic()
    os.makedirs(test.dir, exist_ok=True)
    for stale in (COVERAGE_FILE, COVERAGE_FAILED):
        if os.path.exists(os.path.join(test.dir, stale)):
            os.remove(os.path.join(test.dir, stale))
    log_path = os.path.join(test.dir, "run.log")
    env = dict(os.environ, FV_SEED=test.seed, FV_CONFIG=test.config, FV_TEST_DIR=test.dir)
    if test.kind == "sv":
        reason = build_shared(test, build_timeout)
        if reason:
            return test, reason + f" (see {os.path.relpath(build_dir(test), ROOT)}/build.log)", \
                time.monotonic() - start
        cmd = [os.path.join(build_dir(test), "obj", "sim")] + VERILATOR_RUN + \
            [f"+verilator+seed+{test.seed}",
             "+verilator+coverage+file+" + os.path.join(test.dir, COVERAGE_FILE)] + test.args
        code, _ = run_logged(cmd, log_path, run_timeout, env=env)
    else:
        code, _ = run_logged(" ".join(test.args), log_path, run_timeout, env=env, shell=True)
    if code is None:
        reason = f"timeout after {run_timeout} s"
    else:
        reason = judge(test, log_path, code)
    if reason:
        reason += f" (see {os.path.relpath(log_path, ROOT)})"
        data = os.path.join(test.dir, COVERAGE_FILE)
        if os.path.exists(data):
            os.replace(data, os.path.join(test.dir, COVERAGE_FAILED))
    return test, reason, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n", 1)[0])
    parser.add_argument("list", nargs="?", default="dv/tests.list", help="test list")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="tests built at once")
    parser.add_argument("-k", "--known-fail", default="dv/tests.known_fail",
                        help="file naming the tests whose failure is expected")
    parser.add_argument("-t", "--test", action="append", default=[],
                        help="run only this test (repeatable)")
    parser.add_argument("--build-timeout", type=int, default=900, help="seconds per build")
    parser.add_argument("--run-timeout", type=int, default=600, help="seconds per run")
    opts = parser.parse_args()

    list_path = os.path.join(ROOT, opts.list)
    try:
        tests = parse_list(list_path)
    except (OSError, ValueError) as err:
        print(f"ERROR: {err}")
        print("0 passed, 1 failed")
        return 1
    if opts.test:
        unknown = set(opts.test) - {t.name for t in tests}
        if unknown:
            print(f"ERROR: not in {opts.list}: {' '.join(sorted(unknown))}")
            print("0 passed, 1 failed")
            return 1
        tests = [t for t in tests if t.name in opts.test]
    if not tests:
        print(f"ERROR: {opts.list} lists no test")
        print("0 passed, 0 failed")
        return 1
    known = parse_known_fail(os.path.join(ROOT, opts.known_fail))
    for name in sorted(known - {t.name for t in tests}):
        print(f"NOTE: {name} is in {opts.known_fail} but not in {opts.list}")

    count_users(tests)
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, opts.jobs)) as pool:
        futures = [pool.submit(run_test, t, opts.build_timeout, opts.run_timeout)
                   for t in tests]
        for future in concurrent.futures.as_completed(futures):
            test, reason, seconds = future.result()
            release_build(test, reason is None)
            expected = test.name in known
            if reason is None and expected:
                passed += 1
                print(f"PASS       {test.name} ({seconds:.0f} s): listed as a known failure "
                      f"in {opts.known_fail} but passed", flush=True)
            elif reason is None:
                passed += 1
                print(f"PASS       {test.name} ({seconds:.0f} s)", flush=True)
            elif expected:
                known_failed += 1
                print(f"KNOWN FAIL {test.name} ({seconds:.0f} s): {reason}", flush=True)
            else:
                failed += 1
                print(f"FAIL       {test.name} ({seconds:.0f} s): {reason}", flush=True)
    if known_failed:
        print(f"{known_failed} known failures (not counted), listed in {opts.known_fail}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
