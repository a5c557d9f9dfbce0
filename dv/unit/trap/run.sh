#!/bin/bash
# Trap unit designer's bench: builds od_trap_tb (od_trap, od_shadow_stack, od_csr, and a second
# od_shadow_stack under random operations against a queue model) with Verilator
# (assertions on, random initial state) in both shipped configurations and runs the directed
# sequences once each. One line per configuration, then 'N passed, N failed'; exits nonzero on
# any failure, including a build that fails. Build output: $OD_UNIT_BUILD/trap (default
# build/unittb/trap).
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/unittb}/trap
mkdir -p "$out"
cd "$root"
passed=0
failed=0
for cfg in npu sensor; do
  defs=""
  [[ $cfg == sensor ]] && defs="+define+OD_CFG_SENSOR"
  obj=$out/obj_$cfg
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
       --x-assign unique --x-initial unique --build-jobs 2 $defs \
       -f rtl/pkg/pkg.f rtl/irq/od_irq_pkg.sv rtl/trap/od_trap_pkg.sv \
       rtl/trap/od_shadow_stack.sv rtl/trap/od_trap_seq.sv rtl/trap/od_trap_regs.sv \
       rtl/trap/od_trap.sv rtl/trap/od_csr.sv \
       dv/unit/trap/od_trap_tb.sv \
       --top-module od_trap_tb -Mdir "$obj" -o Vod_trap_tb > "$out/build_$cfg.log" 2>&1; then
    tail -30 "$out/build_$cfg.log"
    echo "FAIL $cfg build (see $out/build_$cfg.log)"
    failed=$((failed + 1))
    continue
  fi
  log=$out/run_$cfg.log
  "$obj/Vod_trap_tb" +verilator+rand+reset+2 > "$log" 2>&1
  rc=$?
  if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log"; then
    passed=$((passed + 1))
    echo "PASS $cfg: $(grep -E '^od_trap_tb: [0-9]+ checks' "$log")"
  else
    failed=$((failed + 1))
    echo "FAIL $cfg (exit $rc, log: $log)"
    grep -E 'MISMATCH|Assertion|%Error|FAILED' "$log" | head -20
  fi
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
