#!/bin/sh
# Builds and runs a unit test that links the reference model library over DPI-C: the model
# library first (make -C dv/model lib), then the Verilator build with the runner's flags plus
# the model's include folder and library, then the run with a random initial state and the
# seed. The build carries line and branch coverage of the RTL (--coverage-line with
# dv/coverage/fv_cov.vlt), and the run writes its data file to the build folder, outside obj/
# (coverage.dat, for make coverage). Run from the repository root (as dv/run_tests.py runs cmd
# tests).
#   fv_ut_dpi_run.sh <test name> <top module> <file list> <seed> [plusargs...]
# FV_TEST_DIR (set by the runner) is the build folder; FV_MODEL_BUILD (default: the build
# folder, so that tests run in parallel never share a library build) the BUILD_DIR of the
# model library.
set -e
name=$1
top=$2
flist=$3
seed=$4
shift 4
root=$(pwd)
out=${FV_TEST_DIR:-$root/build/tests/$name}
mdl=${FV_MODEL_BUILD:-$out}
case $mdl in
  /*) ;;
  *) mdl=$root/$mdl ;;
esac
mkdir -p "$out"
make -s --no-print-directory -C dv/model lib BUILD_DIR="$mdl" -j2
verilator --binary --timing --assert --x-assign unique --x-initial unique -j 2 \
  --timescale 1ns/1ps -Wno-ZERODLY --coverage-line dv/coverage/fv_cov.vlt \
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
