#!/bin/bash
# PMP unit testbench: builds od_pmp_tb with Verilator (assertions on, random initial state) in
# both shipped configurations and runs every test it lists (+list) in each, on the seed named
# after the test. One line per test, then 'N passed, N failed'; exits nonzero on any failure,
# including a build that fails or a test that did not produce its required events.
# Build output: $OD_UNIT_BUILD/pmp (default build/unittb/pmp).
# Usage: dv/unit/pmp/run.sh [test-name-filter]
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/pmp
filter=${1:-}
jobs=$(nproc 2>/dev/null || echo 2)
mkdir -p "$out"
cd "$root"
passed=0
failed=0
pids=()
for cfg in npu sensor; do
  defs=""
  [ "$cfg" = sensor ] && defs="+define+OD_CFG_SENSOR"
  # shellcheck disable=SC2086
  verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
    --x-assign unique --x-initial unique --build-jobs "$jobs" $defs \
    -f rtl/pkg/pkg.f rtl/irq/od_irq_pkg.sv -f rtl/trap/trap.f \
    -Idv/unit/pmp dv/unit/pmp/od_pmp_if.sv dv/unit/pmp/od_pmp_tb_pkg.sv \
    dv/unit/pmp/od_pmp_tb.sv --top-module od_pmp_tb \
    -Mdir "$out/obj_$cfg" -o Vod_pmp_tb > "$out/build_$cfg.log" 2>&1 &
  pids+=($!)
done
built=()
i=0
for cfg in npu sensor; do
  if wait "${pids[$i]}"; then
    built+=("$cfg")
  else
    tail -30 "$out/build_$cfg.log"
    echo "FAIL build $cfg (see $out/build_$cfg.log)"
    failed=$((failed + 1))
  fi
  i=$((i + 1))
done
for cfg in "${built[@]}"; do
  bin=$out/obj_$cfg/Vod_pmp_tb
  tests=$("$bin" +list 2>/dev/null | sed -n 's/^TEST //p')
  if [ -z "$tests" ]; then
    echo "FAIL $cfg: no tests listed"
    failed=$((failed + 1))
    continue
  fi
  n=0
  for t in $tests; do
    n=$((n + 1))
    if [ -n "$filter" ] && [[ "$t" != *"$filter"* ]]; then
      continue
    fi
    log=$out/${cfg}_$t.log
    # Random initial state of every register, from a fixed per-test seed
    "$bin" +test="$t" +seed="$t" +verilator+rand+reset+2 +verilator+seed+$n > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "^PASS cfg" "$log"; then
      passed=$((passed + 1))
      echo "PASS $cfg $t: $(grep -E '^cfg .* checks' "$log" | sed 's/^cfg [a-z]* test [a-z_]*: //')"
    else
      failed=$((failed + 1))
      echo "FAIL $cfg $t (rc $rc, log $log)"
      grep -E "^MISMATCH|^MISSING|^FAIL|%Error|Assertion" "$log" | head -12
      echo "  rerun: $bin +test=$t +seed=$t +verilator+rand+reset+2 +verilator+seed+$n"
    fi
  done
done
if [ $((passed + failed)) -eq 0 ]; then
  echo "no test matches '$filter'"
  failed=1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
