#!/usr/bin/env bash
# Builds the address-generation unit test (od_agu against the sequential model in tb_od_agu) with
# Verilator, assertions on, for both shipped configurations, and runs it on fixed seeds. Exits
# nonzero on any failure; the last line is "N passed, M failed".
# Usage: dv/unit/agu/run.sh [build dir]
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/agu/unit}
seeds="1 2 3"
mkdir -p "$out"
cd "$root"
pass=0
fail=0
for cfg in npu sensor; do
  defs=""
  [[ $cfg == sensor ]] && defs="+define+OD_CFG_SENSOR"
  obj="$out/obj_$cfg"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
      -j 0 $defs --top-module tb_od_agu --Mdir "$obj" -o sim \
      rtl/pkg/od_pkg.sv rtl/pkg/od_isa_pkg.sv rtl/fpu/od_fpu_pkg.sv rtl/decode/od_dec_pkg.sv \
      rtl/lsu/od_agu_upd.sv rtl/lsu/od_agu.sv \
      dv/unit/agu/tb_od_agu.sv > "$out/build_$cfg.log" 2>&1; then
    tail -30 "$out/build_$cfg.log"
    echo "agu $cfg: build failed"
    fail=$((fail + 1))
    continue
  fi
  for s in $seeds; do
    log="$out/run_${cfg}_seed$s.log"
    "$obj/sim" +seed=$s +verilator+seed+$s +verilator+rand+reset+2 > "$log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log"; then
      pass=$((pass + 1))
      echo "PASS agu $cfg seed $s: $(grep '^tb_od_agu:' "$log" | tail -1)"
    else
      fail=$((fail + 1))
      echo "FAIL agu $cfg seed $s (exit $rc, log: $log)"
      grep -E 'MISMATCH|Assertion|%Error' "$log" | head -10
    fi
  done
done
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
