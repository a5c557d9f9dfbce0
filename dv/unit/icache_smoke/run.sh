#!/bin/bash
# Designer's smoke bench of od_icache (od_icache_smoke_tb.sv): builds it with Verilator
# (assertions on, random initial state) in npu-control and sensor-hub and runs the random test
# and the hit-rate measurement in each. Not the unit testbench of the test plan.
# Prints one line per run and 'N passed, N failed'; exits nonzero on a failure or a failed build.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/icache_smoke
cd "$root"
passed=0
failed=0
for v in npu sensor; do
  defs=""
  [ "$v" = sensor ] && defs="+define+OD_TB_SENSOR"
  mkdir -p "$out/$v"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
       --x-assign unique --x-initial unique --build-jobs 2 $defs \
       -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/irq/irq.f -f rtl/icache/icache.f \
       dv/unit/icache_smoke/od_icache_smoke_tb.sv --top-module od_icache_smoke_tb \
       -Mdir "$out/$v/obj" -o Vtb > "$out/$v/build.log" 2>&1; then
    tail -20 "$out/$v/build.log"
    echo "FAIL build $v"
    failed=$((failed + 1))
    continue
  fi
  for t in random perf; do
    for seed in 1 2 3; do
      [ "$t" = perf ] && [ $seed -gt 1 ] && continue
      log=$out/$v/$t.$seed.log
      "$out/$v/obj/Vtb" +test=$t +verilator+rand+reset+2 +verilator+seed+$seed > "$log" 2>&1
      if grep -q "^RESULT: PASS" "$log"; then
        passed=$((passed + 1))
        echo "PASS $v/$t/$seed $(grep -h '^PERF\|^STAT answers' "$log" | tr '\n' ' ')"
      else
        failed=$((failed + 1))
        echo "FAIL $v/$t/$seed (log $log)"
        grep -E "^FAIL|%Error|Assertion|RESULT" "$log" | head -8
      fi
    done
  done
done
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
