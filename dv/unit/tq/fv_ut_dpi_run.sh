#!/bin/sh
# Builds and runs a unit test that links the reference model library over DPI-C: the model
# library first (make -C dv/model lib, under a lock on its folder), then the Verilator build
# with the runner's flags plus the model's include folder and library, then the run with a
# random initial state and the seed. The build carries line and branch coverage of the RTL
# (--coverage-line with dv/coverage/fv_cov.vlt; FV_COVERAGE_LINE=0 leaves it out), and the run
# writes its data file to the build folder, outside obj/ (coverage.dat, for make coverage). Run
# from the repository root (as dv/run_tests.py runs cmd tests).
#   fv_ut_dpi_run.sh <test name> <top module> <file list> <seed> [plusargs...]
# FV_TEST_DIR (set by the runner) is the build folder; FV_MODEL_BUILD (set by the runner to its
# shared library folder; default: the build folder) the BUILD_DIR of the model library;
# FV_BUILD_JOBS (default 2) the threads of the builds; FV_OPT (the runner sets -O0), when set,
# the C++ optimization of the generated code.
set -e
name=$1
top=$2
flist=$3
seed=$4
shift 4
root=$(pwd)
out=${FV_TEST_DIR:-$root/build/tests/$name}
mdl=${FV_MODEL_BUILD:-$out}
jobs=${FV_BUILD_JOBS:-2}
case $mdl in
  /*) ;;
  *) mdl=$root/$mdl ;;
esac
mkdir -p "$out" "$mdl"
flock "$mdl/.lock" make -s --no-print-directory -C dv/model lib BUILD_DIR="$mdl" -j"$jobs"
linecov="--coverage-line dv/coverage/fv_cov.vlt"
[ "${FV_COVERAGE_LINE:-1}" = 0 ] && linecov=""
optf=""
[ -n "${FV_OPT:-}" ] && optf="OPT_FAST=$FV_OPT OPT_SLOW=$FV_OPT"
verilator --binary --timing --assert --x-assign unique --x-initial unique -j "$jobs" \
  --timescale 1ns/1ps -Wno-ZERODLY ${linecov} ${optf:+-MAKEFLAGS "$optf"} \
  -CFLAGS -std=c++17 -CFLAGS "-I$root/dv/model/include" \
  -f "$flist" "$mdl/model/libfvm.a" --top-module "$top" -Mdir "$out/obj" -o sim \
  > "$out/build.log" 2>&1 || {
  tail -n 40 "$out/build.log"
  echo "TEST FAILED $name: build"
  exit 1
}
rm -f "$out/coverage.dat"
"$out/obj/sim" +verilator+rand+reset+2 "+verilator+seed+$seed" \
  "+verilator+coverage+file+$out/coverage.dat" +test_name="$name" "$@"
