#!/bin/bash
# MAC unit testbench: builds od_mac_tb with Verilator (assertions on, random initial state) and
# runs every named seed it lists (+list). One line per seed, then 'N passed, N failed'; exits
# nonzero on any failure, including a build that fails. Build output: $OD_UNIT_BUILD/mac
# (default build/unittb/mac). Paths are relative to the repository root.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/mac
jobs=$(nproc 2>/dev/null || echo 2)
mkdir -p "$out"
cd "$root"
passed=0
failed=0
# Warnings stay fatal: Verilator reports an elaboration-time $error (parameter checks) as a
# warning, which must stop the build.
if ! verilator --binary --timing --assert --timescale 1ns/1ps \
     --x-assign unique --x-initial unique --build-jobs "$jobs" \
     -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/mac/mac.f \
     -Idv/unit/mac dv/unit/mac/od_mac_if.sv dv/unit/mac/od_mac_tb_pkg.sv \
     dv/unit/mac/od_mac_tb.sv --top-module od_mac_tb \
     -Mdir "$out/obj" -o Vod_mac_tb > "$out/build.log" 2>&1; then
  tail -30 "$out/build.log"
  echo "FAIL build (see $out/build.log)"
  echo "0 passed, 1 failed"
  exit 1
fi
bin=$out/obj/Vod_mac_tb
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
  # random initial state of every register, from a fixed per-seed value
  "$bin" +test="$t" +verilator+rand+reset+2 +verilator+seed+$n > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^RESULT: PASS" "$log"; then
    passed=$((passed + 1))
    echo "PASS $t"
  else
    failed=$((failed + 1))
    echo "FAIL $t (rc $rc, log $log)"
    grep -E "^FAIL|^     [a-zA-Z]|%Error" "$log" | grep -v "^     event " | head -20
    echo "  rerun: $bin +test=$t +verilator+rand+reset+2 +verilator+seed+$n"
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
