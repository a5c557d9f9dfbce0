#!/bin/bash
# AXI-slave unit testbench: builds od_axis_tb (od_axi_slave with three od_tcm_arb and six
# od_tcm_bank) with Verilator (assertions on, random initial state) in three variants --
# npu-control, sensor-hub, and a small legal configuration (TCMs below 4 KB, three outstanding
# bursts) -- and runs every named test each variant lists (+list). One line per run, then
# 'N passed, N failed'; exits nonzero on any failure, including a build that fails.
# Build output: $OD_UNIT_BUILD/axi_slave (default build/unittb/axi_slave).
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/axi_slave
jobs=$(nproc 2>/dev/null || echo 2)
mkdir -p "$out"
cd "$root"
passed=0
failed=0
variants=${OD_AXIS_VARIANTS:-"npu sensor small"}
defines_npu=""
defines_sensor="+define+OD_TB_SENSOR"
defines_small="+define+OD_TB_SMALL"
for v in $variants; do
  vout=$out/$v
  mkdir -p "$vout"
  defs_var=defines_$v
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
       --x-assign unique --x-initial unique --build-jobs "$jobs" ${!defs_var} \
       -f rtl/pkg/pkg.f -f rtl/common/common.f rtl/irq/od_irq_pkg.sv -f rtl/tcm/tcm.f \
       -Idv/unit/axi_slave dv/tb/od_tb_ecc_pkg.sv dv/unit/axi_slave/od_axis_tb_types_pkg.sv \
       dv/unit/axi_slave/od_axis_if.sv dv/unit/axi_slave/od_axis_tb_pkg.sv \
       dv/unit/axi_slave/od_axis_tb.sv --top-module od_axis_tb \
       -Mdir "$vout/obj" -o Vod_axis_tb > "$vout/build.log" 2>&1; then
    tail -30 "$vout/build.log"
    echo "FAIL build $v (see $vout/build.log)"
    failed=$((failed + 1))
    continue
  fi
  bin=$vout/obj/Vod_axis_tb
  tests=$("$bin" +list 2>/dev/null | sed -n 's/^TEST //p')
  if [ -z "$tests" ]; then
    echo "FAIL $v: no tests listed"
    failed=$((failed + 1))
    continue
  fi
  n=0
  for t in $tests; do
    n=$((n + 1))
    log=$vout/$t.log
    # Random initial state of every register, from a fixed per-run seed
    "$bin" +test="$t" +verilator+rand+reset+2 +verilator+seed+$n > "$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "^RESULT: PASS" "$log"; then
      passed=$((passed + 1))
      echo "PASS $v/$t $(grep -h 'PERF' "$log" | sed 's/^ *PERF [^ ]* //' | tr '\n' ' ')"
    else
      failed=$((failed + 1))
      echo "FAIL $v/$t (rc $rc, log $log)"
      grep -E "^FAIL|%Error|Assertion" "$log" | head -12
      echo "  rerun: $bin +test=$t +verilator+rand+reset+2 +verilator+seed+$n"
    fi
  done
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
