#!/bin/bash
# Hardware-loop unit testbench: builds od_hwloop_tb with Verilator (assertions on, random initial
# state) and runs it on named seeds: plain runs, runs in which the modelled fetch misses armed
# loop ends or takes back edges at unarmed ends (the commit-side refetch must repair both), and
# a run with resets under traffic. One line per seed, then 'N passed, N failed'; exits nonzero
# on any failure, including a build that fails. Build output: $OD_UNIT_BUILD/hwloop (default
# build/unittb/hwloop).
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/hwloop
jobs=$(nproc 2>/dev/null || echo 2)
mkdir -p "$out"
cd "$root"
passed=0
failed=0
if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
     --x-assign unique --x-initial unique --build-jobs "$jobs" \
     -f rtl/pkg/pkg.f -f rtl/hwloop/hwloop.f \
     -Idv/unit/hwloop dv/unit/hwloop/od_hwloop_tb_pkg.sv dv/unit/hwloop/od_hwloop_tb.sv \
     --top-module od_hwloop_tb -Mdir "$out/obj" -o Vod_hwloop_tb > "$out/build.log" 2>&1; then
  tail -30 "$out/build.log"
  echo "FAIL build (see $out/build.log)"
  echo "0 passed, 1 failed"
  exit 1
fi
bin=$out/obj/Vod_hwloop_tb
# name | plusargs
tests="plain_a|+cycles=40000
plain_b|+cycles=40000
plain_c|+cycles=40000
miss_edges|+cycles=40000 +miss=20
bogus_edges|+cycles=40000 +bogus=30
miss_bogus|+cycles=40000 +miss=10 +bogus=10
reset_traffic|+cycles=40000 +reset=5"
n=0
while IFS='|' read -r t args; do
  n=$((n + 1))
  log=$out/$t.log
  # shellcheck disable=SC2086
  "$bin" +seed="$t" $args +verilator+rand+reset+2 +verilator+seed+$n > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS seed" "$log"; then
    passed=$((passed + 1))
    echo "PASS $t: $(grep -A3 '^seed ' "$log" | tr -s ' \n' ' ')"
  else
    failed=$((failed + 1))
    echo "FAIL $t (rc $rc, log $log)"
    grep -E "MISMATCH|^seed|%Error|Assertion" "$log" | head -12
    echo "  rerun: $bin +seed=$t $args +verilator+rand+reset+2 +verilator+seed+$n"
  fi
done <<< "$tests"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
