#!/bin/bash
# Align unit testbench: builds od_align_tb with Verilator (assertions on, random initial state)
# and runs every test it lists (+list): the exhaustive RVC expansion check and the named random
# seeds. One line per test, then 'N passed, N failed'; exits nonzero on any failure, including
# a build that fails. Build output: $OD_UNIT_BUILD/align (default build/unittb/align).
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/align
jobs=$(nproc 2>/dev/null || echo 2)
mkdir -p "$out"
cd "$root"
passed=0
failed=0
if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
     --x-assign unique --x-initial unique --build-jobs "$jobs" \
     -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/align/align.f \
     -Idv/unit/align dv/unit/align/od_align_if.sv dv/unit/align/od_align_tb_pkg.sv \
     dv/unit/align/od_align_tb.sv --top-module od_align_tb \
     -Mdir "$out/obj" -o Vod_align_tb > "$out/build.log" 2>&1; then
  tail -30 "$out/build.log"
  echo "FAIL build (see $out/build.log)"
  echo "0 passed, 1 failed"
  exit 1
fi
bin=$out/obj/Vod_align_tb
tests=$("$bin" +list 2>/dev/null | sed -n 's/^TEST //p')
if [ -z "$tests" ]; then
  echo "FAIL no tests listed"
  echo "0 passed, 1 failed"
  exit 1
fi
n=0
for t in $tests; do
  n=$((n + 1))
  log=$out/$t.log
  # Random initial state of every register, from a fixed per-test seed
  "$bin" +test="$t" +verilator+rand+reset+2 +verilator+seed+$n > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^RESULT: PASS" "$log"; then
    passed=$((passed + 1))
    echo "PASS $t"
  else
    failed=$((failed + 1))
    echo "FAIL $t (rc $rc, log $log)"
    grep -E "^FAIL|^     [a-z]|%Error" "$log" | head -12
    echo "  rerun: $bin +test=$t +verilator+rand+reset+2 +verilator+seed+$n"
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
