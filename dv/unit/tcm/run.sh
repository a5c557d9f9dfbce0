#!/bin/bash
# TCM arbitration testbench: builds od_tcm_tb (od_tcm_arb with two od_tcm_bank) with Verilator
# (assertions on, random initial state) in three variants -- X DTCM and ITCM (with the fetch
# port) of npu-control, Y DTCM of sensor-hub -- and runs every named seed each variant lists
# (+list), with the property checker of the arbiter's proof (dv/formal/tcm) bound into
# od_tcm_arb as concurrent assertions. One line per run, then 'N passed, N failed'; exits
# nonzero on any failure, including a build that fails. Build output: $OD_UNIT_BUILD/tcm
# (default build/unittb/tcm).
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/tcm
jobs=$(nproc 2>/dev/null || echo 2)
mkdir -p "$out"
cd "$root"
passed=0
failed=0
variants="xdtcm_npu itcm_npu ydtcm_sensor"
defines_xdtcm_npu=""
defines_itcm_npu="+define+OD_TB_ITCM"
defines_ydtcm_sensor="+define+OD_TB_YDTCM +define+OD_TB_SENSOR"
for v in $variants; do
  vout=$out/$v
  mkdir -p "$vout"
  defs_var=defines_$v
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
       --x-assign unique --x-initial unique --build-jobs "$jobs" ${!defs_var} \
       -f rtl/pkg/pkg.f -f rtl/common/common.f rtl/irq/od_irq_pkg.sv -f rtl/tcm/tcm.f \
       -Idv/unit/tcm dv/tb/od_tb_ecc_pkg.sv dv/unit/tcm/od_tcm_tb_types_pkg.sv \
       dv/unit/tcm/od_tcm_if.sv dv/unit/tcm/od_tcm_tb_pkg.sv dv/unit/tcm/od_tcm_tb.sv \
       dv/formal/tcm/od_tcm_arb_props.sv dv/formal/tcm/od_tcm_arb_bind.sv --top-module od_tcm_tb \
       -Mdir "$vout/obj" -o Vod_tcm_tb > "$vout/build.log" 2>&1; then
    tail -30 "$vout/build.log"
    echo "FAIL build $v (see $vout/build.log)"
    failed=$((failed + 1))
    continue
  fi
  bin=$vout/obj/Vod_tcm_tb
  tests=$("$bin" +list 2>/dev/null | sed -n 's/^TEST //p')
  if [ -z "$tests" ]; then
    echo "FAIL $v: no seeds listed"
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
      echo "PASS $v/$t"
    else
      failed=$((failed + 1))
      echo "FAIL $v/$t (rc $rc, log $log)"
      grep -E "^FAIL|^     [a-z]|%Error" "$log" | head -12
      echo "  rerun: $bin +test=$t +verilator+rand+reset+2 +verilator+seed+$n"
    fi
  done
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
