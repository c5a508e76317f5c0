#!/bin/sh
# Fulmar-VENC reference model: ffmpeg check of the standalone encoder.
#
#   dv/model/test/fvm_enc_check.sh [BUILD_DIR]
#
# Builds the model library and dv/model/tools/fvm_enc in BUILD_DIR (default: the repository's
# build/ folder), runs the encoder self-checks (dv/model/test/fvm_enc_selftest.cpp), makes
# source frames with ffmpeg's lavfi generators, encodes them with a set of parameter sets
# (IDR + P frames, B frames, B frames with one picture in both lists, slice heights, deblocking
# idc 0/1/2 and offsets, cropped sizes, both configurations, fractional search on and off,
# fixed QP, CBR, VBR, I_PCM fallback), decodes every stream with ffmpeg and compares the
# decoded frames with the model's reconstruction byte for byte. Exits non-zero on any mismatch,
# on any ffmpeg error and when ffmpeg is missing. Prints "TEST PASSED fvm_enc_ffmpeg" last on
# success.
set -u
NAME=fvm_enc_ffmpeg
HERE=$(cd "$(dirname "$0")" && pwd)
MODEL=$(cd "$HERE/.." && pwd)
REPO=$(cd "$MODEL/../.." && pwd)
BUILD=${1:-$REPO/build}
mkdir -p "$BUILD" || exit 1
BUILD=$(cd "$BUILD" && pwd)
WORK=$BUILD/model/enc_check
fail() {
  echo "$*"
  echo "TEST FAILED $NAME"
  exit 1
}

command -v ffmpeg >/dev/null 2>&1 || fail "ffmpeg is missing"
make -s -C "$MODEL" BUILD_DIR="$BUILD" lib || fail "model library build failed"
mkdir -p "$WORK" || fail "cannot create $WORK"
ENC=$BUILD/model/fvm_enc
${CXX:-g++} -std=c++17 -O2 -Wall -Wextra -Werror -I"$MODEL/include" "$MODEL/tools/fvm_enc.cpp" \
  "$BUILD/model/libfvm.a" -o "$ENC" || fail "fvm_enc build failed"
${CXX:-g++} -std=c++17 -O2 -Wall -Wextra -Werror -I"$MODEL/include" \
  "$MODEL/test/fvm_enc_selftest.cpp" "$BUILD/model/libfvm.a" -o "$BUILD/model/fvm_enc_selftest" \
  || fail "fvm_enc_selftest build failed"
"$BUILD/model/fvm_enc_selftest" || fail "fvm_enc_selftest failed"
cd "$WORK" || fail "cannot enter $WORK"

gen() {  # gen NAME LAVFI-SOURCE SIZE FRAMES [PIXFMT]
  ffmpeg -nostdin -hide_banner -v error -y -f lavfi -i "$2=size=$3:rate=30" -frames:v "$4" \
    -pix_fmt "${5:-yuv420p}" "$1" || fail "ffmpeg could not generate $1"
}
gen tsrc.yuv testsrc2 176x144 4
gen mand.yuv mandelbrot 176x144 4
gen bars.yuv smptebars 176x144 3
gen tsrc168.yuv testsrc2 168x136 3
gen tsrcnv.yuv testsrc2 176x144 3 nv12
ffmpeg -nostdin -hide_banner -v error -y -f lavfi \
  -i "testsrc2=size=176x144:rate=30,noise=alls=80:allf=t" -frames:v 3 -pix_fmt yuv420p \
  noise.yuv || fail "ffmpeg could not generate noise.yuv"
ffmpeg -nostdin -hide_banner -v error -y -f lavfi \
  -i "testsrc2=size=352x288:rate=30,scroll=h=0.01:v=0.005" -frames:v 5 -pix_fmt yuv420p \
  pan.yuv || fail "ffmpeg could not generate pan.yuv"

# Fast vertical and horizontal motion: belt offsets d16 other than 0, clamped centers.
ffmpeg -nostdin -hide_banner -v error -y -f lavfi \
  -i "mandelbrot=size=352x288:rate=30,scroll=h=0.05:v=0.08" -frames:v 4 -pix_fmt yuv420p \
  fast.yuv || fail "ffmpeg could not generate fast.yuv"
ffmpeg -nostdin -hide_banner -v error -y -f lavfi \
  -i "testsrc2=size=352x288:rate=30,scroll=h=0.02:v=0.04" -frames:v 4 -pix_fmt yuv420p \
  med.yuv || fail "ffmpeg could not generate med.yuv"

N=0
FAILS=0
case_run() {  # case_run SRC W H ARGS...
  src=$1
  w=$2
  h=$3
  shift 3
  N=$((N + 1))
  rm -f out.264 rec.yuv dec.yuv
  if ! "$ENC" -i "$src" -o out.264 --width "$w" --height "$h" --recon rec.yuv "$@" \
      > enc.log 2>&1; then
    echo "case $N FAILED (encoder): $src $*"
    cat enc.log
    FAILS=$((FAILS + 1))
    return
  fi
  if ! ffmpeg -nostdin -hide_banner -v error -err_detect +bitstream+buffer+explode -y \
      -i out.264 -f rawvideo -pix_fmt yuv420p dec.yuv > dec.log 2>&1 || [ -s dec.log ]; then
    echo "case $N FAILED (ffmpeg): $src $*"
    cat dec.log
    FAILS=$((FAILS + 1))
    return
  fi
  if cmp -s dec.yuv rec.yuv; then
    echo "case $N ok: $src $* ($(wc -c < out.264) bytes)"
  else
    echo "case $N FAILED (mismatch): $src $*"
    cmp dec.yuv rec.yuv | head -1
    FAILS=$((FAILS + 1))
  fi
}

# Multi-camera configuration.
case_run tsrc.yuv 176 144 --qp 28
case_run tsrc.yuv 176 144 --qp 24 --slice row
case_run tsrc.yuv 176 144 --qp 32 --slice group --idc 2
case_run tsrc.yuv 176 144 --qp 30 --slice group --idc 1
case_run tsrc.yuv 176 144 --qp 26 --slice row --idc 2 --alpha 3 --beta -3
case_run tsrc.yuv 176 144 --qp 28 --fme 0 --slice group
case_run mand.yuv 176 144 --qp 20 --cqpo 3
case_run mand.yuv 176 144 --qp 40 --cqpo -6 --alpha -2 --beta 4 --slice row
case_run bars.yuv 176 144 --qp 22 --slice group
case_run tsrc.yuv 176 144 --qp 28 --crop 0,0,168,136 --slice group
case_run tsrc.yuv 176 144 --qp 28 --crop 6,4,150,120 --idc 2 --slice row
case_run tsrc168.yuv 168 136 --qp 27
case_run tsrcnv.yuv 176 144 --fmt nv12 --qp 29 --slice group
case_run noise.yuv 176 144 --qp 14 --slice group
case_run noise.yuv 176 144 --qp 14 --slice frame --idc 1
case_run mand.yuv 176 144 --rc cbr --bitrate 150000 --dqp-row 4 --slice frame
case_run mand.yuv 176 144 --rc vbr --bitrate 100000 --qp-i 30 --slice group
case_run pan.yuv 352 288 --qp 30 --slice frame
case_run pan.yuv 352 288 --qp 30 --slice group --fme 0 --gop 3
# B frames (the SPS's max_num_ref_frames 2 keeps the past and the future reference).
case_run tsrc.yuv 176 144 --qp 28 --bframes 1 --qp-b 30
case_run pan.yuv 352 288 --qp 30 --bframes 1 --slice group
case_run mand.yuv 176 144 --qp 26 --bframes 2 --idc 2 --slice row --fme 0
case_run fast.yuv 352 288 --qp 30 --slice group
case_run fast.yuv 352 288 --qp 30 --slice frame --bframes 1
# B frames after an IDR frame that name it in both lists (bS compares pictures, not lists).
case_run pan.yuv 352 288 --qp 30 --bsame 3 --slice group
case_run fast.yuv 352 288 --qp 32 --bsame 3 --slice frame --fme 0
# Sensor-node configuration (rows coded in turn).
case_run med.yuv 352 288 --config sensor --qp 30 --slice frame
case_run med.yuv 352 288 --config sensor --qp 30 --slice row --bframes 1
case_run tsrc.yuv 176 144 --config sensor --qp 28
case_run tsrc.yuv 176 144 --config sensor --qp 28 --slice group --idc 2
case_run tsrc.yuv 176 144 --config sensor --qp 30 --crop 0,0,168,136 --slice row
case_run mand.yuv 176 144 --config sensor --rc cbr --bitrate 150000 --slice group
case_run noise.yuv 176 144 --config sensor --qp 14 --slice group
case_run pan.yuv 352 288 --config sensor --qp 30 --slice group --idc 1
case_run pan.yuv 352 288 --config sensor --qp 30 --bframes 1 --fme 0
case_run tsrc.yuv 176 144 --config sensor --qp 28 --bframes 1 --slice group
case_run med.yuv 352 288 --config sensor --qp 30 --bsame 3 --slice row

echo "$N cases, $FAILS failed"
[ "$FAILS" -eq 0 ] || fail "$FAILS of $N cases failed"
echo "TEST PASSED $NAME"
