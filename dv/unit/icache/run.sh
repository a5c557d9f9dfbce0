#!/bin/bash
# Instruction-cache unit testbench: builds od_ic_tb with Verilator (assertions on, random
# initial state) once per shipped configuration (npu-control, sensor-hub) and runs every named
# seed the binaries list (+list) in both. One line per test, then 'N passed, N failed'; exits
# nonzero on any failure, including a build that fails. Build output: $OD_UNIT_BUILD/icache
# (default build/unittb/icache). Paths are relative to the repository root.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/icache
jobs=${OD_UNIT_JOBS:-2}
tb=dv/unit/icache
mkdir -p "$out"
cd "$root"
passed=0
failed=0
only=${1:-}
# Warnings stay fatal: Verilator reports an elaboration-time $error (parameter checks) as a
# warning, which must stop the build.
build() {
  local cfg=$1
  local def=$2
  verilator --binary --timing --assert --timescale 1ns/1ps \
    --x-assign unique --x-initial unique --build-jobs "$jobs" $def \
    -f rtl/pkg/pkg.f -f rtl/common/common.f rtl/irq/od_irq_pkg.sv -f rtl/icache/icache.f \
    -I$tb $tb/od_ic_tb_types_pkg.sv $tb/od_ic_if.sv $tb/od_ic_tb_pkg.sv $tb/od_ic_tb.sv \
    --top-module od_ic_tb -Mdir "$out/obj_$cfg" -o Vod_ic_tb > "$out/build_$cfg.log" 2>&1
}
for cfg in ${OD_IC_CFGS:-npu sensor}; do
  def=""
  [ "$cfg" = sensor ] && def="+define+OD_IC_SENSOR"
  if ! build "$cfg" "$def"; then
    tail -30 "$out/build_$cfg.log"
    echo "FAIL build $cfg (see $out/build_$cfg.log)"
    failed=$((failed + 1))
    continue
  fi
  bin=$out/obj_$cfg/Vod_ic_tb
  tests=$("$bin" +list 2>/dev/null | sed -n 's/^TEST //p')
  if [ -z "$tests" ]; then
    echo "FAIL $cfg: no tests listed"
    failed=$((failed + 1))
    continue
  fi
  n=0
  for t in $tests; do
    n=$((n + 1))
    [ -n "$only" ] && [ "$only" != "$t" ] && continue
    log=$out/${cfg}_$t.log
    # random initial state of every register, from a fixed per-seed value
    timeout 600 "$bin" +test="$t" +verilator+rand+reset+2 +verilator+seed+$n > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "^RESULT: PASS" "$log"; then
      passed=$((passed + 1))
      echo "PASS $cfg/$t $(grep '^FIGURE' "$log" | sed 's/^FIGURE //' | tr '\n' ';')"
    else
      failed=$((failed + 1))
      echo "FAIL $cfg/$t (rc $rc, log $log)"
      grep -E "^FAIL|%Error|Assertion" "$log" | head -12
      echo "  rerun: $bin +test=$t +verilator+rand+reset+2 +verilator+seed+$n"
    fi
  done
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
