#!/bin/bash
# Debug-unit testbench: builds od_dbg_tb with Verilator (timing, assertions on, random initial
# state) in both shipped configurations and runs every test it lists (+list) in each, on a
# fixed seed per test. One line per test, then 'N passed, N failed'; exits nonzero on any
# failure, including a build that fails. Build output: $OD_UNIT_BUILD/debug (default
# build/unittb/debug).
# Usage: dv/unit/debug/run.sh [test-name-filter]
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/debug
filter=${1:-}
jobs=$(nproc 2>/dev/null || echo 2)
mkdir -p "$out"
cd "$root"
if ! command -v verilator >/dev/null 2>&1; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi
passed=0
failed=0
pids=()
for cfg in npu sensor; do
  defs=""
  [ "$cfg" = sensor ] && defs="+define+OD_CFG_SENSOR"
  # shellcheck disable=SC2086
  verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
    --x-assign unique --x-initial unique --build-jobs "$jobs" $defs \
    -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/debug/debug.f \
    -Idv/unit/debug dv/unit/debug/od_dbg_tb_cfg_pkg.sv dv/unit/debug/od_dbg_apb_if.sv \
    dv/unit/debug/od_dbg_core_if.sv dv/unit/debug/od_dbg_tb_pkg.sv \
    dv/unit/debug/od_dbg_core_model.sv dv/unit/debug/od_dbg_mem_model.sv \
    dv/unit/debug/od_dbg_tb.sv --top-module od_dbg_tb \
    -Mdir "$out/obj_$cfg" -o Vod_dbg_tb > "$out/build_$cfg.log" 2>&1 &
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
  bin=$out/obj_$cfg/Vod_dbg_tb
  tests=$("$bin" +list 2>/dev/null | sed -n 's/^TEST //p')
  if [ -z "$tests" ]; then
    echo "FAIL $cfg: no tests listed"
    failed=$((failed + 1))
    continue
  fi
  # a fixed seed per test and configuration
  n=0
  [ "$cfg" = sensor ] && n=100
  for t in $tests; do
    n=$((n + 1))
    if [ -n "$filter" ] && [[ "$t" != *"$filter"* ]]; then
      continue
    fi
    log=$out/${cfg}_$t.log
    # Random initial state of every register
    "$bin" +test="$t" +verilator+rand+reset+2 +verilator+seed+$((n + 40)) > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
      passed=$((passed + 1))
      echo "PASS $cfg $t: $(grep -E '^  checks' "$log" | sed 's/^ *//')"
      grep -E "latency" "$log" | sed 's/^ */  /'
    else
      failed=$((failed + 1))
      echo "FAIL $cfg $t (rc $rc, log $log)"
      grep -E "FAIL|%Error|TEST FAILED" "$log" | head -12
      echo "  rerun: $bin +test=$t +verilator+rand+reset+2 +verilator+seed+$((n + 40))"
    fi
  done
done
if [ $((passed + failed)) -eq 0 ]; then
  echo "no test matches '$filter'"
  failed=1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
