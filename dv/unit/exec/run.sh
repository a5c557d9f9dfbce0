#!/usr/bin/env bash
# Builds the execute-unit test (od_alu, od_mul, od_div against the C++ model exec_ref) with
# Verilator, assertions on, and runs it on fixed seeds. Exits nonzero on any failure; the last
# line is "N passed, M failed". Usage: dv/unit/exec/run.sh [build dir]
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/exec/unit}
seeds="1 2"
mkdir -p "$out"
cd "$root"
if ! verilator --cc --exe --build -j 0 --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Irtl/pkg -O2 -CFLAGS "-O2 -std=c++17" \
    --top-module od_exec_tb --Mdir "$out/obj" -o exec_test \
    rtl/pkg/od_pkg.sv rtl/pkg/od_isa_pkg.sv rtl/common/od_lzc.sv rtl/common/od_csa_tree.sv \
    rtl/common/od_iter_ctrl.sv \
    rtl/exec/od_alu.sv rtl/exec/od_mul.sv rtl/exec/od_div.sv \
    dv/unit/exec/od_exec_tb.sv dv/unit/exec/exec_test.cc dv/unit/exec/exec_ref.cc \
    > "$out/build.log" 2>&1; then
  tail -30 "$out/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi
pass=0
fail=0
for s in $seeds; do
  log="$out/run_seed$s.log"
  "$out/obj/exec_test" "$s" > "$log" 2>&1
  rc=$?
  last=$(tail -1 "$log")
  grep -E '^(FAIL|%Error|\[)' "$log" | head -20
  if [[ $last =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    pass=$((pass + BASH_REMATCH[1]))
    fail=$((fail + BASH_REMATCH[2]))
    if [[ $rc -ne 0 && ${BASH_REMATCH[2]} -eq 0 ]]; then
      fail=$((fail + 1))
    fi
  else
    # the run stopped early (assertion or crash): count it as a failure
    tail -5 "$log"
    fail=$((fail + 1))
  fi
  echo "seed $s: $last (exit $rc)"
done
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
