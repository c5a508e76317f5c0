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
kind top: a top-level test on the shared whole-encoder model of its configuration: config is
          multicam or sensor, the file list (dv/tests/fv_venc_enc_<config>.f) names the design,
          the reference model's DPI-C package and the testbench, and the plusargs choose the
          test (+fv_test=<x>). The runner builds the reference model library once
          (build/tests/_model), then each (top module, file list) once, under a lock, before any
          of its tests (build/tests/_build/<top>.<file list>.<variant>/), at -O1 (TOP_OPT) with
          covergroups (--coverage-user) and without line points (variant noline; FV_TOP_LINE=1
          adds them, variant line). The run gets +test_name=<name> and +work=<test folder>
          besides the seed and the plusargs, as dv/tests/fv_env_run.sh gives them.
kind cmd: the rest of the line after the seed is a shell command, run from the repository root
          with FV_SEED, FV_CONFIG, FV_TEST_DIR, FV_BUILD_JOBS (Verilator and make threads of its
          builds) and FV_MODEL_BUILD (the shared reference model library's build folder) in its
          environment; top module and file list are '-'.

FV_BUILD_ROOT, when set, replaces build/tests as the build folder (separate builds can then run
side by side from one tree). Every Verilator build compiles through ccache when it is installed
(build/ccache; use_ccache below). FV_COVERAGE_LINE=0 leaves the line and branch points out of every
build (make mutants); FV_OPT (default -O0) sets the C++ optimization of the unit-test builds
(UNIT_OPT).

Jobs and cores: by default the runner runs as many tests at once as it has cores (the CPUs it
may run on, so that taskset is obeyed), bounded by the available memory divided by the larger of
the peak resident sizes of one whole-encoder build and one whole-encoder run (WHOLE_BUILD_MB,
WHOLE_RUN_MB, measured with /usr/bin/time -v); -j sets the count. A test holds one core while it
runs; a whole-encoder build holds as many as its Verilator -j (--build-jobs, default two, at
most the cores), so that tests times build threads never exceed the cores. Shared builds start
first, the tests of a shared build as soon as it is made, then the other tests, the longest of
the last run in this build folder first (build/tests/_durations.txt), else those that build RTL
with the reference model first.

Every test runs from the repository root with FV_TEST_DIR set to its build folder. A test passes
when it exits 0, prints no '%Error', '%Fatal', 'TEST FAILED' or assertion message, and the last
line of its output (apart from Verilator's own '- ' report lines) is 'TEST PASSED <name>'.
A build failure, a timeout or a missing file is a failure.

Coverage: every Verilator build of a unit or sv test is instrumented with --coverage-line (line
and branch points; dv/coverage/fv_cov.vlt keeps the testbench and Verilator's own library out),
the top builds with --coverage-user, and each run writes its data file to
<test folder>/coverage.dat (cmd tests through dv/unit/tq/fv_ut_dpi_run.sh and
dv/tests/fv_env_run.sh likewise), outside obj/, for make coverage. The runner deletes a test's
data file before the run and renames it to coverage_failed.dat when the test fails, so that only
passed runs count.

Disk use: once a test has passed, the runner deletes the generated C++ and objects of its build
(the obj/ and model/ folders in a cmd test's build folder; a shared build's obj/ once every test
of that build has run and passed); a failing test keeps them for debugging.

Known failures: names listed in dv/tests.known_fail (one per line, a reason may follow) still
run and are reported as KNOWN FAIL, without counting as failures; one that passes is reported.
The last line printed is 'N passed, N failed'. The exit status is non-zero on any failure and
when the list holds no test.
"""

import argparse
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD_ROOT = os.environ.get("FV_BUILD_ROOT") or os.path.join(ROOT, "build", "tests")
MODEL_BUILD = os.environ.get("FV_MODEL_BUILD") or os.path.join(BUILD_ROOT, "_model")
LINE_COVERAGE = os.environ.get("FV_COVERAGE_LINE", "1") != "0"
TOP_LINE = os.environ.get("FV_TOP_LINE", "0") == "1"
# C++ optimization of the unit tests' generated code (OPT_FAST, OPT_SLOW; Verilator's runtime
# keeps its default and is compiled once through ccache): their builds take most of their time
# (fv_ime_multicam 480 s of build and 38 s of run, fv_mc_multicam 184 s and 3 s, at -Os).
UNIT_OPT = os.environ.get("FV_OPT") or "-O0"

# Peak resident sizes (MB, of the largest process, as /usr/bin/time -v reports them) of one
# whole-encoder build (Verilator, then the C++ compile at TOP_OPT of tb_fv_venc_top with
# FV_TB_ENC, multi-camera: 1,209 MB; 1,094 MB at -O0) and one whole-encoder run (every encoding
# test: 67 to 68 MB); the job count is bounded by the available memory over the larger. A
# whole-encoder build holds one job's share per build thread: the reset smoke tests' builds
# with line points (2,218 MB peak) hold two.
WHOLE_BUILD_MB = 1210
WHOLE_RUN_MB = 70

VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    # The RTL carries no timescale directive; it takes the testbench's unit and precision.
    "--timescale", "1ns/1ps",
    # Testbench delays computed at run time (random phases and offsets) are legal; the warning
    # only concerns scheduling performance.
    "-Wno-ZERODLY",
]
# Line and branch coverage of the RTL for make coverage (the configuration file turns it off
# for the testbench).
LINE_FLAGS = ["--coverage-line", "dv/coverage/fv_cov.vlt"]
VERILATOR_RUN = ["+verilator+rand+reset+2"]
COVERAGE_FILE = "coverage.dat"
COVERAGE_FAILED = "coverage_failed.dat"
# The whole encoder's generated C++ builds in minutes at -O0, where Verilator's default
# optimization takes over twenty on two cores: the reset smoke tests (sv, short runs) build so.
WHOLE_DESIGN_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
# The shared top-level models: -O1 for the code that runs every cycle and Verilator's runtime,
# -O0 for the once-run construction code. Against -O0 everywhere it doubles the build's compile
# time (372 s against 176 s of CPU, multi-camera) and runs the simulation 4.8 times faster
# (fv_venc_enc_ipp_multicam: 4.7 s against 22.3 s of CPU).
TOP_OPT = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
TOP_CONFIGS = ("multicam", "sensor")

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
            if test.kind not in ("sv", "cmd", "top"):
                raise ValueError(f"{path}:{lineno}: unknown kind '{test.kind}'")
            if not re.fullmatch(r"[0-9]+", test.seed):
                raise ValueError(f"{path}:{lineno}: seed '{test.seed}' is not a number")
            if not re.fullmatch(r"[A-Za-z0-9_.-]+", test.name):
                raise ValueError(f"{path}:{lineno}: bad test name '{test.name}'")
            if test.name in names:
                raise ValueError(f"{path}:{lineno}: test '{test.name}' listed twice")
            if test.kind == "cmd" and not test.args:
                raise ValueError(f"{path}:{lineno}: cmd test without a command")
            if test.kind == "top" and test.config not in TOP_CONFIGS:
                raise ValueError(f"{path}:{lineno}: top test config '{test.config}' is not one "
                                 f"of {', '.join(TOP_CONFIGS)}")
            if test.kind == "top" and test.config not in os.path.basename(test.filelist):
                raise ValueError(f"{path}:{lineno}: file list {test.filelist} is not one of "
                                 f"config {test.config}")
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


PEAK_MB = {}  # log path: peak resident size in MB of the largest process of the command


def run_logged(cmd, log_path, timeout, env=None, shell=False):
    """Run cmd from the repository root into log_path; return (exit code or None, seconds).
    The peak resident size of its largest process (as /usr/bin/time -v reports it, from
    wait4) goes to PEAK_MB[log_path]."""
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write(("$ " + (cmd if shell else " ".join(cmd))) + "\n")
        log.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, env=env, shell=shell,
                                start_new_session=True)
        code = None
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                proc.returncode = code = os.waitstatus_to_exitcode(status)
                PEAK_MB[log_path] = usage.ru_maxrss // 1024
                break
            if time.monotonic() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                break
            time.sleep(0.2)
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


def shared_key(test):
    """The key of the shared build of an sv or top test, None for a cmd test."""
    if test.kind == "sv":
        return ("sv", test.config, test.top, test.filelist)
    if test.kind == "top":
        return ("top", test.top, test.filelist, "line" if TOP_LINE else "noline")
    return None


def build_dir(test):
    """The shared build folder of the tests with this key."""
    if test.kind == "top":
        name = f"{test.top}.{test.filelist.replace('/', '_')}.{shared_key(test)[3]}"
    else:
        name = f"{test.top}.{test.config}.{test.filelist.replace('/', '_')}"
    return os.path.join(BUILD_ROOT, "_build", name)


def whole_design(test):
    """Tests whose build is the whole encoder (a config other than none)."""
    return test.kind == "top" or (test.kind == "sv" and test.config != "none")


class Builds:
    """Shared builds: each made once per run under its lock; a folder's obj/ is deleted once
    every test of the run that uses it has passed."""

    def __init__(self, tests, opts):
        self.opts = opts
        self.guard = threading.Lock()
        self.locks = {}
        self.results = {}
        self.users = {}
        self.keep = set()
        for test in tests:
            key = shared_key(test)
            if key:
                self.users[key] = self.users.get(key, 0) + 1

    def get(self, test, maker):
        """Make the build of test's key once; return None on success, else the reason."""
        key = shared_key(test)
        with self.guard:
            lock = self.locks.setdefault(key, threading.Lock())
        with lock:
            if key not in self.results:
                self.results[key] = maker(test, self.opts)
        return self.results[key]

    def release(self, test, passed):
        """After a test: delete the generated C++ and objects it no longer needs."""
        key = shared_key(test)
        if key is None:
            if passed:
                for sub in ("obj", "model"):
                    shutil.rmtree(os.path.join(test.dir, sub), ignore_errors=True)
            return
        with self.guard:
            if not passed:
                self.keep.add(key)
            self.users[key] -= 1
            last = self.users[key] == 0 and key not in self.keep
        if last:
            shutil.rmtree(os.path.join(build_dir(test), "obj"), ignore_errors=True)


MODEL_LOCK = threading.Lock()
MODEL_RESULT = []


def build_model(opts):
    """Build the reference model library once (flock: other runners may share the folder)."""
    with MODEL_LOCK:
        if MODEL_RESULT:
            return MODEL_RESULT[0]
        os.makedirs(MODEL_BUILD, exist_ok=True)
        cmd = (f"flock {MODEL_BUILD}/.lock make -s --no-print-directory -C dv/model lib "
               f"BUILD_DIR={MODEL_BUILD} -j{opts.build_jobs}")
        code, _ = run_logged(cmd, os.path.join(MODEL_BUILD, "build.log"), opts.build_timeout,
                             shell=True)
        reason = None
        if code is None:
            reason = "reference model build timeout"
        elif code != 0:
            reason = f"reference model build failed (see {MODEL_BUILD}/build.log)"
        MODEL_RESULT.append(reason)
        return reason


def build_sv(test, opts):
    """Build an sv test; return None on success, else the reason."""
    bdir = build_dir(test)
    os.makedirs(bdir, exist_ok=True)
    cmd = list(VERILATOR_BUILD) + (LINE_FLAGS if LINE_COVERAGE else [])
    if test.config != "none":
        cfg_list = os.path.join("rtl", f"fv_venc_{test.config}.f")
        if not os.path.exists(os.path.join(ROOT, cfg_list)):
            return f"no design file list {cfg_list}"
        cmd += ["-j", str(opts.build_jobs), "-f", cfg_list,
                f"+define+FV_CFG_{test.config.upper()}", "-MAKEFLAGS", WHOLE_DESIGN_OPT]
    else:
        cmd += ["-j", "1", "-MAKEFLAGS", f"OPT_FAST={UNIT_OPT} OPT_SLOW={UNIT_OPT}"]
    if not os.path.exists(os.path.join(ROOT, test.filelist)):
        return f"no file list {test.filelist}"
    cmd += ["-f", test.filelist, "--top-module", test.top,
            "-Mdir", os.path.join(bdir, "obj"), "-o", "sim"]
    code, _ = run_logged(cmd, os.path.join(bdir, "build.log"), opts.build_timeout)
    if code is None:
        return f"build timeout after {opts.build_timeout} s"
    if code != 0:
        return "build failed"
    return None


def build_top(test, opts):
    """Build the shared whole-encoder model of a top test; return None or the reason."""
    reason = build_model(opts)
    if reason:
        return reason
    bdir = build_dir(test)
    os.makedirs(bdir, exist_ok=True)
    if not os.path.exists(os.path.join(ROOT, test.filelist)):
        return f"no file list {test.filelist}"
    cmd = list(VERILATOR_BUILD) + ["-j", str(opts.build_jobs), "--coverage-user"]
    if TOP_LINE and LINE_COVERAGE:
        cmd += LINE_FLAGS
    cmd += ["-MAKEFLAGS", TOP_OPT, "-CFLAGS", "-std=c++17",
            "-CFLAGS", "-I" + os.path.join(ROOT, "dv", "model", "include"),
            "-f", test.filelist, os.path.join(MODEL_BUILD, "model", "libfvm.a"),
            "--top-module", test.top, "-Mdir", os.path.join(bdir, "obj"), "-o", "sim"]
    code, _ = run_logged(cmd, os.path.join(bdir, "build.log"), opts.build_timeout)
    if code is None:
        return f"build timeout after {opts.build_timeout} s"
    if code != 0:
        return "build failed"
    return None


def run_test(test, builds, opts):
    """Build (if not yet built) and run one test; return (test, reason or None, seconds)."""
    start = time.monotonic()
    os.makedirs(test.dir, exist_ok=True)
    for stale in (COVERAGE_FILE, COVERAGE_FAILED):
        if os.path.exists(os.path.join(test.dir, stale)):
            os.remove(os.path.join(test.dir, stale))
    log_path = os.path.join(test.dir, "run.log")
    env = dict(os.environ, FV_SEED=test.seed, FV_CONFIG=test.config, FV_TEST_DIR=test.dir,
               FV_BUILD_JOBS="1", FV_MODEL_BUILD=MODEL_BUILD, FV_OPT=UNIT_OPT)
    if test.kind in ("sv", "top"):
        reason = builds.get(test, build_top if test.kind == "top" else build_sv)
        if reason:
            return test, reason + f" (see {os.path.relpath(build_dir(test), ROOT)}/build.log)", \
                time.monotonic() - start
        cmd = [os.path.join(build_dir(test), "obj", "sim")] + VERILATOR_RUN + \
            [f"+verilator+seed+{test.seed}",
             "+verilator+coverage+file+" + os.path.join(test.dir, COVERAGE_FILE)]
        if test.kind == "top":
            cmd += [f"+test_name={test.name}", f"+work={test.dir}"]
        cmd += test.args
        code, _ = run_logged(cmd, log_path, opts.run_timeout, env=env)
    else:
        reason = build_model(opts)
        if reason:
            return test, reason, time.monotonic() - start
        code, _ = run_logged(" ".join(test.args), log_path, opts.run_timeout, env=env,
                             shell=True)
    if code is None:
        reason = f"timeout after {opts.run_timeout} s"
    else:
        reason = judge(test, log_path, code)
    if reason:
        reason += f" (see {os.path.relpath(log_path, ROOT)})"
        data = os.path.join(test.dir, COVERAGE_FILE)
        if os.path.exists(data):
            os.replace(data, os.path.join(test.dir, COVERAGE_FAILED))
    return test, reason, time.monotonic() - start


# The earlier forms of a top-level test's line, which --convert rewrites to kind top.
OLD_ENC = re.compile(r"(\S+) cmd none - - ([0-9]+) FV_ENV_OPT=-O0 FV_ENV_LINE=0 sh "
                     r"dv/tests/fv_env_run\.sh (\S+) tb_fv_venc_top "
                     r"dv/tests/fv_venc_enc_(multicam|sensor)\.f ([0-9]+)((?: \S+)*)")
OLD_SV = re.compile(r"(\S+) sv (multicam|sensor) tb_fv_venc_top dv/tests/fv_venc_top_test\.f "
                    r"([0-9]+)((?: \S+)*)")


def convert(path):
    """Rewrite the lines of the earlier top-level forms of a list in place; return the count."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    count = 0
    for index, line in enumerate(lines):
        text = " ".join(line.split())
        enc = OLD_ENC.fullmatch(text)
        old = OLD_SV.fullmatch(text)
        if enc and enc.group(1) == enc.group(3) and enc.group(2) == enc.group(5):
            name, seed, cfg, args = enc.group(1), enc.group(2), enc.group(4), enc.group(6)
        elif old:
            name, cfg, seed, args = old.groups()
        else:
            continue
        lines[index] = (f"{name} top {cfg} tb_fv_venc_top dv/tests/fv_venc_enc_{cfg}.f "
                        f"{seed}{args}")
        count += 1
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return count


class Scheduler:
    """Worker threads that take the first ready task (by priority, then list order) whose
    cores are free; a task waits for the tasks it depends on."""

    def __init__(self, workers, cores):
        self.workers = workers
        self.cores = cores
        self.free = cores
        self.cond = threading.Condition()
        self.pending = []
        self.done = set()

    def add(self, ident, prio, cores, func, deps=()):
        self.pending.append((prio, len(self.pending), ident, min(cores, self.cores), func,
                             tuple(deps)))

    def _next(self):
        ready = [t for t in self.pending if all(d in self.done for d in t[5])]
        ready.sort()
        for task in ready:
            if task[3] <= self.free:
                return task
        return None

    def _worker(self):
        while True:
            with self.cond:
                while True:
                    if not self.pending:
                        return
                    task = self._next()
                    if task:
                        break
                    self.cond.wait()
                self.pending.remove(task)
                self.free -= task[3]
            try:
                task[4]()
            finally:
                with self.cond:
                    self.free += task[3]
                    self.done.add(task[2])
                    self.cond.notify_all()

    def start(self):
        threads = [threading.Thread(target=self._worker, daemon=True)
                   for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        return threads


def use_ccache():
    """Let every Verilator build of the run (here and in the cmd tests' scripts) compile through
    ccache when it is installed (Verilator's OBJCACHE): the Verilator runtime objects and the
    unchanged model files of earlier builds are then compiled once. The cache is build/ccache
    (CCACHE_DIR overrides it); paths under the repository root are hashed relative to it, so
    that copies of the tree share entries. FV_CCACHE=0 turns it off."""
    if os.environ.get("FV_CCACHE", "1") == "0" or not shutil.which("ccache"):
        return "off"
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", ROOT)
    return os.environ["CCACHE_DIR"]


BUILDS_RTL = re.compile(r"fv_ut_dpi_run\.sh|fv_env_run\.sh")


def order_key(test, last):
    """Start order of a test once its build is made: whole-encoder tests first, then the
    longest first by the durations of the last run in this build folder; without them, the
    tests that build RTL with the reference model (the longer unit tests) before the rest, each
    group in list order."""
    if whole_design(test):
        group = 1
    else:
        group = 2 if BUILDS_RTL.search(" ".join(test.args)) else 3
    return (group, -last.get(test.name, 0.0))


def read_durations(path):
    """Seconds per test of the last run (build/tests/_durations.txt), or nothing."""
    last = {}
    try:
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 2:
                    last[fields[0]] = float(fields[1])
    except (OSError, ValueError):
        return {}
    return last


def write_durations(path, last):
    with open(path, "w", encoding="utf-8") as handle:
        for name in sorted(last):
            handle.write(f"{name} {last[name]:.0f}\n")


def machine():
    """(cores this process may run on, available memory in MB or None)."""
    try:
        cores = len(os.sched_getaffinity(0))
    except AttributeError:
        cores = os.cpu_count() or 1
    avail = None
    try:
        with open("/proc/meminfo", encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("MemAvailable:"):
                    avail = int(line.split()[1]) // 1024
    except OSError:
        pass
    return max(1, cores), avail


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n", 1)[0])
    parser.add_argument("list", nargs="?", default="dv/tests.list", help="test list")
    parser.add_argument("-j", "--jobs", type=int, default=0,
                        help="tests run at once (default: the cores, bounded by memory)")
    parser.add_argument("--cores", type=int, default=0,
                        help="cores to use (default: the CPUs this process may run on)")
    parser.add_argument("--build-jobs", type=int, default=2,
                        help="Verilator -j of a whole-encoder build (at most the cores)")
    parser.add_argument("-k", "--known-fail", default="dv/tests.known_fail",
                        help="file naming the tests whose failure is expected")
    parser.add_argument("-t", "--test", action="append", default=[],
                        help="run only this test (repeatable)")
    parser.add_argument("--build-timeout", type=int, default=900, help="seconds per build")
    parser.add_argument("--run-timeout", type=int, default=600, help="seconds per run")
    parser.add_argument("--convert", action="store_true",
                        help="rewrite the list's top-level lines of the earlier forms to kind "
                        "top, then exit")
    opts = parser.parse_args()

    list_path = os.path.join(ROOT, opts.list)
    if opts.convert:
        print(f"{convert(list_path)} lines of {opts.list} rewritten to kind top")
        return 0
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

    cores, avail = machine()
    if opts.cores > 0:
        cores = opts.cores
    need = max(WHOLE_BUILD_MB, WHOLE_RUN_MB)
    jobs = opts.jobs
    if jobs <= 0:
        jobs = cores if avail is None else max(1, min(cores, avail // need))
    # Cores in use at once: a test holds one, a whole-encoder build one per build thread; with
    # fewer jobs than cores (memory) the jobs bound them too, so that a build thread's memory is
    # one job's share.
    machine_cores = cores
    cores = min(cores, jobs)
    opts.build_jobs = max(1, min(opts.build_jobs, cores))
    print(f"run_tests: {len(tests)} tests, {jobs} at once on {machine_cores} cores "
          f"({'unknown' if avail is None else avail} MB available, {need} MB per whole-encoder "
          f"job); whole-encoder builds at -j {opts.build_jobs}; at most {cores} threads",
          flush=True)

    cache = use_ccache()
    print(f"run_tests: compiler cache {cache}", flush=True)
    builds = Builds(tests, opts)
    results = queue.Queue()
    durations = os.path.join(BUILD_ROOT, "_durations.txt")
    last = read_durations(durations)
    sched = Scheduler(jobs, cores)
    os.makedirs(BUILD_ROOT, exist_ok=True)
    # Shared whole-encoder builds first (each one task, holding its build threads' cores);
    # their tests follow as soon as they are made, then the rest (order_key); the shared builds
    # of the unit sv tests come before those tests.
    first_of = {}
    for test in tests:
        key = shared_key(test)
        if key and key not in first_of:
            first_of[key] = test

            def make(test=test):
                start = time.monotonic()
                reason = builds.get(test, build_top if test.kind == "top" else build_sv)
                peak = PEAK_MB.get(os.path.join(build_dir(test), "build.log"), 0)
                print(f"{'BUILT' if reason is None else 'NOT BUILT'}  "
                      f"{os.path.relpath(build_dir(test), ROOT)} "
                      f"({time.monotonic() - start:.0f} s, {peak} MB)", flush=True)

            whole = whole_design(test)
            sched.add(("build",) + key, (0, 0.0) if whole else (3, -1e9),
                      opts.build_jobs if whole else 1, make)
    for test in tests:
        deps = [("build",) + shared_key(test)] if shared_key(test) else []

        def job(test=test):
            try:
                results.put(run_test(test, builds, opts))
            except Exception as err:  # a runner fault fails the test, never hangs the run
                results.put((test, f"runner error: {err!r}", 0.0))

        sched.add(("test", test.name), order_key(test, last), 1, job, deps)
    sched.start()

    passed = failed = known_failed = 0
    for _ in tests:
        test, reason, seconds = results.get()
        last[test.name] = seconds
        builds.release(test, reason is None)
        seconds = f"{seconds:.0f} s, {PEAK_MB.get(os.path.join(test.dir, 'run.log'), 0)} MB"
        expected = test.name in known
        if reason is None and expected:
            passed += 1
            print(f"PASS       {test.name} ({seconds}): listed as a known failure "
                  f"in {opts.known_fail} but passed", flush=True)
        elif reason is None:
            passed += 1
            print(f"PASS       {test.name} ({seconds})", flush=True)
        elif expected:
            known_failed += 1
            print(f"KNOWN FAIL {test.name} ({seconds}): {reason}", flush=True)
        else:
            failed += 1
            print(f"FAIL       {test.name} ({seconds}): {reason}", flush=True)
    write_durations(durations, last)
    if known_failed:
        print(f"{known_failed} known failures (not counted), listed in {opts.known_fail}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
