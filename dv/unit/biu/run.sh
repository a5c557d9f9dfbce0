#!/bin/bash
# BIU unit testbench: builds od_biu_tb (od_biu against an AXI slave memory model, a fetch
# requester, the load-store side and a debug requester) with Verilator (assertions on, random
# initial state) in four variants -- npu-control (4 reads, 4 writes outstanding), sensor-hub
# (2, 2), and two legal configurations with 1, 1 and 3, 3 -- and runs every named test each
# variant lists (+list).
# One line per run, then 'N passed, N failed'; exits nonzero on any failure, including a build
# that fails. Build output: $OD_UNIT_BUILD/biu (default build/unittb/biu).
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/biu
jobs=$(nproc 2>/dev/null || echo 2)
mkdir -p "$out"
cd "$root"
passed=0
failed=0
variants=${OD_BIU_VARIANTS:-"npu sensor min odd"}
defines_npu=""
defines_sensor="+define+OD_TB_SENSOR"
defines_min="+define+OD_TB_MIN"
defines_odd="+define+OD_TB_ODD"
for v in $variants; do
  vout=$out/$v
  mkdir -p "$vout"
  defs_var=defines_$v
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
       --x-assign unique --x-initial unique --build-jobs "$jobs" ${!defs_var} \
       -f rtl/pkg/pkg.f -f rtl/common/common.f rtl/debug/od_dbg_pkg.sv -f rtl/biu/biu.f \
       -Idv/unit/biu dv/unit/biu/od_biu_tb_types_pkg.sv dv/unit/biu/od_biu_if.sv \
       dv/unit/biu/od_biu_tb_pkg.sv dv/unit/biu/od_biu_tb.sv --top-module od_biu_tb \
       -Mdir "$vout/obj" -o Vod_biu_tb > "$vout/build.log" 2>&1; then
    tail -30 "$vout/build.log"
    echo "FAIL build $v (see $vout/build.log)"
    failed=$((failed + 1))
    continue
  fi
  bin=$vout/obj/Vod_biu_tb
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
      echo "PASS $v/$t $(grep -h '^PERF' "$log" | sed 's/^PERF [^ ]* //' | tr '\n' ' ')"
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
