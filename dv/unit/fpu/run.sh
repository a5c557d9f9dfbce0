#!/bin/bash
# FPU unit testbench: builds od_fpu_tb with Verilator (assertions on, random initial state),
# with the reference arithmetic od_fpu_ref.cc (host IEEE 754 binary32, DPI-C) compiled with
# -frounding-math, and runs every test it lists (+list). One line per test, then
# 'N passed, N failed'; exits nonzero on any failure, including a build that fails.
# Build output: $OD_UNIT_BUILD/fpu (default build/unittb/fpu). Paths are relative to the
# repository root.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/fpu
jobs=$(nproc 2>/dev/null || echo 2)
mkdir -p "$out"
cd "$root"
passed=0
failed=0
# Warnings stay fatal: Verilator reports an elaboration-time $error (parameter checks) as a
# warning, which must stop the build. The reference must see the rounding mode at run time:
# -frounding-math keeps the compiler from folding or moving FP operations across fesetround,
# and no fast-math option may enable flush-to-zero.
if ! verilator --binary --timing --assert --timescale 1ns/1ps \
     --x-assign unique --x-initial unique --build-jobs "$jobs" \
     -CFLAGS "-O2 -frounding-math -fno-fast-math" \
     -f rtl/pkg/pkg.f -f rtl/common/common.f -f rtl/fpu/fpu.f \
     -Idv/unit/fpu dv/unit/fpu/od_fpu_if.sv dv/unit/fpu/od_fpu_tb_pkg.sv \
     dv/unit/fpu/od_fpu_tb.sv dv/unit/fpu/od_fpu_ref.cc --top-module od_fpu_tb \
     -Mdir "$out/obj" -o Vod_fpu_tb > "$out/build.log" 2>&1; then
  tail -30 "$out/build.log"
  echo "FAIL build (see $out/build.log)"
  echo "0 passed, 1 failed"
  exit 1
fi
bin=$out/obj/Vod_fpu_tb
tests=$("$bin" +list 2>/dev/null | sed -n 's/^TEST //p')
if [ -z "$tests" ]; then
  echo "FAIL no tests listed"
  echo "0 passed, 1 failed"
  exit 1
fi
# The seeds are independent: run them in parallel, report in list order
n=0
pids=()
for t in $tests; do
  n=$((n + 1))
  # random initial state of every register, from a fixed per-test value
  ( "$bin" +test="$t" +verilator+rand+reset+2 +verilator+seed+$n > "$out/$t.log" 2>&1
    echo $? > "$out/$t.rc" ) &
  pids+=($!)
  if [ ${#pids[@]} -ge "$jobs" ]; then
    wait "${pids[0]}"
    pids=("${pids[@]:1}")
  fi
done
wait
n=0
for t in $tests; do
  n=$((n + 1))
  log=$out/$t.log
  rc=$(cat "$out/$t.rc" 2>/dev/null || echo 99)
  if [ "$rc" -eq 0 ] && grep -q "^RESULT: PASS" "$log"; then
    passed=$((passed + 1))
    echo "PASS $t"
  else
    failed=$((failed + 1))
    echo "FAIL $t (rc $rc, log $log)"
    grep -E "^FAIL|^     |%Error" "$log" | head -24
    echo "  rerun: $bin +test=$t +verilator+rand+reset+2 +verilator+seed+$n"
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
