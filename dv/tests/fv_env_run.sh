#!/bin/sh
# Builds and runs an environment self-test (dv/tests/fv_env_*): the reference model library
# (make -C dv/model lib), then the Verilator build with the runner's flags, the model's include
# folder and library, --coverage-user and --coverage-line with dv/coverage/fv_cov.vlt
# (covergroups, and line and branch points of the RTL; shared by the tests of one top module and
# file list, under a lock), then the run from random initial state with the seed and the test's
# build folder as +work; the run's coverage data file is $FV_TEST_DIR/coverage.dat, which make
# coverage merges. With --cover FILE the coverage data file of the run is read with
# verilator_coverage, every covergroup bin is listed with its count, and each bin that FILE
# names (one <covergroup>.<coverpoint>.<bin> per line, '#' comments) must have been hit.
# Run from the repository root (as dv/run_tests.py runs cmd tests):
#   fv_env_run.sh <test name> <top module> <file list> <seed> [--cover FILE] [plusargs...]
# FV_TEST_DIR (set by the runner) is the test's build folder; the shared build is in
# FV_ENV_BUILD (default: _fv_env beside it). FV_MODEL_BUILD (set by the runner) is the folder of
# the model library, built there under a lock on it (default: the shared build folder).
# FV_BUILD_JOBS (default 2) is the threads of the builds. FV_ENV_LINE=0 or FV_COVERAGE_LINE=0
# leaves out the line and branch points. FV_ENV_OPT, when set (e.g. -O0), is the C++
# optimization of the Verilator build.
# The top-level tests (tb_fv_venc_top) are the runner's kind top: dv/run_tests.py builds their
# shared model itself; make perf (dv/tests_perf.list) runs its whole-encoder tests through this
# script, with FV_ENV_LINE=0 and FV_ENV_OPT=-O1. Prints "TEST PASSED <name>" last on success.
set -u
name=$1
top=$2
flist=$3
seed=$4
shift 4
req=""
if [ "${1:-}" = "--cover" ]; then
  req=$2
  shift 2
fi
root=$(pwd)
out=${FV_TEST_DIR:-$root/build/tests/$name}
mkdir -p "$out" || exit 1
out=$(cd "$out" && pwd)
shared=${FV_ENV_BUILD:-$(dirname "$out")/_fv_env}
mkdir -p "$shared" || exit 1
fail() {
  echo "$*"
  echo "TEST FAILED $name"
  exit 1
}
for tool in ffmpeg verilator verilator_coverage flock python3; do
  command -v $tool > /dev/null 2>&1 || fail "$tool is missing"
done
key=$(echo "${top}_$flist" | tr '/.' '__')
# Builds with and without line points are kept apart.
noline=0
[ "${FV_ENV_LINE:-1}" = 0 ] && noline=1
[ "${FV_COVERAGE_LINE:-1}" = 0 ] && noline=1
[ $noline = 1 ] && key=${key}_noline
obj=$shared/$key
mdl=${FV_MODEL_BUILD:-$shared}
jobs=${FV_BUILD_JOBS:-2}
mkdir -p "$mdl" || exit 1
(
  flock 9
  flock "$mdl/.lock" make -s --no-print-directory -C dv/model lib BUILD_DIR="$mdl" -j"$jobs" \
    || exit 1
  optf=""
  linecov="--coverage-line dv/coverage/fv_cov.vlt"
  if [ $noline = 1 ]; then
    linecov=""
  fi
  if [ -n "${FV_ENV_OPT:-}" ]; then
    optf="OPT_FAST=$FV_ENV_OPT OPT_SLOW=$FV_ENV_OPT OPT_GLOBAL=$FV_ENV_OPT"
  fi
  verilator --binary --timing --assert --x-assign unique --x-initial unique -j "$jobs" \
    --timescale 1ns/1ps -Wno-ZERODLY --coverage-user ${linecov} \
    ${optf:+-MAKEFLAGS "$optf"} \
    -CFLAGS -std=c++17 -CFLAGS "-I$root/dv/model/include" \
    -f "$flist" "$mdl/model/libfvm.a" --top-module "$top" -Mdir "$obj" -o sim \
    > "$obj.build.log" 2>&1 || { tail -n 40 "$obj.build.log"; exit 1; }
) 9> "$shared/lock" || fail "build failed (log $obj.build.log)"
rm -f "$out/coverage.dat"
"$obj/sim" +verilator+rand+reset+2 "+verilator+seed+$seed" \
  "+verilator+coverage+file+$out/coverage.dat" \
  +test_name="$name" +work="$out" "$@" > "$out/sim.log" 2>&1
rc=$?
cat "$out/sim.log"
[ $rc -eq 0 ] || fail "simulation exit status $rc"
[ "$(grep -v '^- ' "$out/sim.log" | grep -v '^$' | tail -n 1)" = "TEST PASSED $name" ] \
  || fail "the simulation did not pass"
[ -n "$req" ] || exit 0
[ -s "$out/coverage.dat" ] || fail "no coverage data file"
verilator_coverage --write "$out/coverage_bins.dat" "$out/coverage.dat" \
  || fail "verilator_coverage cannot read the coverage data"
verilator_coverage --annotate "$out/coverage_annotate" "$out/coverage_bins.dat" \
  | grep -i covergroup
python3 - "$out/coverage_bins.dat" "$req" <<'PY' || fail "required cover points missed"
import re
import sys
hits = {}
with open(sys.argv[1], encoding="utf-8", errors="replace") as f:
    for line in f:
        m = re.match(r"C '(.*)' (\d+)\s*$", line)
        if not m:
            continue
        fields = dict(kv.split("\x02", 1) for kv in m.group(1).split("\x01") if "\x02" in kv)
        if fields.get("t") != "covergroup":
            continue
        h = re.sub(r"^__vlAnonCG_", "", fields.get("h", ""))
        hits[h] = hits.get(h, 0) + int(m.group(2))
for h in sorted(hits):
    print(f"cover {h} {hits[h]}")
missed = []
with open(sys.argv[2], encoding="utf-8") as f:
    for line in f:
        b = line.split("#", 1)[0].strip()
        if b and hits.get(b, 0) == 0:
            missed.append(b)
print(f"{sum(1 for v in hits.values() if v)} of {len(hits)} bins hit")
for b in missed:
    print(f"required bin not hit: {b}")
sys.exit(1 if missed or not hits else 0)
PY
echo "TEST PASSED $name"
