#!/bin/sh
# Fulmar-VENC reference model: check of the DPI-C layer (dv/model/fvm_dpi_pkg.sv,
# dv/model/src/fvm_dpi.cpp) under Verilator against the standalone encoder: IDR and P frames,
# then an IDR frame and B frames that name it in both lists.
#
#   dv/model/test/fvm_dpi_check.sh [BUILD_DIR]
#
# Fails when ffmpeg or verilator is missing. Prints "TEST PASSED fvm_dpi_check" last.
set -u
NAME=fvm_dpi_check
HERE=$(cd "$(dirname "$0")" && pwd)
MODEL=$(cd "$HERE/.." && pwd)
REPO=$(cd "$MODEL/../.." && pwd)
BUILD=${1:-$REPO/build}
mkdir -p "$BUILD" || exit 1
BUILD=$(cd "$BUILD" && pwd)
WORK=$BUILD/model/dpi_check
fail() {
  echo "$*"
  echo "TEST FAILED $NAME"
  exit 1
}
command -v ffmpeg >/dev/null 2>&1 || fail "ffmpeg is missing"
command -v verilator >/dev/null 2>&1 || fail "verilator is missing"
make -s -C "$MODEL" BUILD_DIR="$BUILD" lib || fail "model library build failed"
mkdir -p "$WORK" || fail "cannot create $WORK"
ENC=$BUILD/model/fvm_enc
${CXX:-g++} -std=c++17 -O2 -Wall -Wextra -Werror -I"$MODEL/include" "$MODEL/tools/fvm_enc.cpp" \
  "$BUILD/model/libfvm.a" -o "$ENC" || fail "fvm_enc build failed"
cd "$WORK" || fail "cannot enter $WORK"
ffmpeg -nostdin -hide_banner -v error -y -f lavfi -i mandelbrot=size=176x144:rate=30 \
  -frames:v 3 -pix_fmt yuv420p src.yuv || fail "ffmpeg could not generate the source"
"$ENC" -i src.yuv -o ref.264 --recon ref_rec.yuv --width 176 --height 144 --frames 3 \
  --crop 4,2,168,136 --qp-i 27 --qp-p 29 --cqpo 2 --slice group --idc 2 --alpha 1 \
  --beta -1 || fail "fvm_enc failed"
# The same frames as an IDR frame and two B frames that name it in both lists.
"$ENC" -i src.yuv -o ref_b.264 --recon ref_b_rec.yuv --width 176 --height 144 --frames 3 \
  --crop 4,2,168,136 --qp-i 27 --qp-p 29 --qp-b 30 --cqpo 2 --slice group --idc 2 --alpha 1 \
  --beta -1 --bsame 2 || fail "fvm_enc failed (B frames)"
verilator --binary -j 2 -Wall --top-module fvm_dpi_check -Mdir obj \
  "$MODEL/fvm_dpi_pkg.sv" "$HERE/fvm_dpi_check.sv" "$BUILD/model/libfvm.a" \
  -o fvm_dpi_check > build.log 2>&1 || { cat build.log; fail "verilator build failed"; }
for run in p b; do
  if [ $run = p ]; then
    ./obj/fvm_dpi_check +src=src.yuv +ref264=ref.264 +refrec=ref_rec.yuv +frames=3 > run.log 2>&1
  else
    ./obj/fvm_dpi_check +src=src.yuv +ref264=ref_b.264 +refrec=ref_b_rec.yuv +frames=3 \
      +bsame=2 > run.log 2>&1
  fi
  rc=$?
  cat run.log
  [ $rc -eq 0 ] || fail "simulation exit status $rc"
  grep -q "^TEST PASSED $NAME\$" run.log || fail "no pass line"
done
echo "TEST PASSED $NAME"
