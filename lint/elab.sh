#!/usr/bin/env bash
# Elaborates one shipped configuration with Yosys (read_slang front end) and fails on an
# unintended latch, a combinational loop, or an undriven or multiply driven net.
# The only intended latch is the one inside the clock-gate cell od_clk_gate, marked with the
# attribute od_intended_latch (read_slang flattens the hierarchy, so it is found by attribute).
# Usage: lint/elab.sh <npu|sensor> <build dir>
set -euo pipefail
cfg=$1
out=$2
mkdir -p "$out"
export TMPDIR=/tmp
# Yosys crashed once (segmentation fault in opt_clean after flatten, npu-control, on a loaded
# machine) and passed when run again; a stack overflow in its recursive passes over the flat
# design is the likely cause (not confirmed), so the stack limit is raised. A crash still fails.
ulimit -s unlimited 2>/dev/null || ulimit -s 262144 2>/dev/null || true
log="$out/elab_$cfg.log"
yosys -q -l "$log" -p "
  read_slang -DSYNTHESIS -f rtl/od_dsp.f lint/od_lint_$cfg.sv --top od_lint_$cfg
  hierarchy -check -top od_lint_$cfg
  proc
  flatten
  opt_clean
  check -assert
  scc -select
  select -assert-none %
  select -clear
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u a:od_intended_latch %ci1 %d
  stat
" || { echo "elab $cfg: FAILED (log: $log)"; grep -iE 'error|warning|latch|loop|driver' "$log" | head -40; exit 1; }
if grep -qiE 'found logic loop|multiple conflicting drivers|is used but has no driver' "$log"; then
  echo "elab $cfg: FAILED (check findings in $log)"; exit 1
fi
echo "elab $cfg: clean (log: $log)"
