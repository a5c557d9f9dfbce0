#!/usr/bin/env bash
# Counts the ASAP7 RAM macro instances of one configuration's macro build and checks them
# against syn/<cfg>/macros.mk: the macro types must equal OD_MACROS and the counts must equal
# OD_MACRO_COUNT (type:count pairs). Elaboration: Yosys with read_slang, SYNTHESIS and
# OD_ASAP7_MACROS defined, the macros read as blackboxes from the platform Liberty views; the
# flattened netlist must pass check -assert (no undriven or multiply driven net, which also
# covers the macro pin connections).
# Prints one 'macro <cfg> <type> <count>' line per type and a verdict; exits non-zero on a
# mismatch or when the elaboration cannot run.
# Usage: dv/macros/count_macros.sh <npu|sensor> <build dir>
set -euo pipefail
cfg=$1
out=$2
mkdir -p "$out"
export TMPDIR=/tmp
log="$out/macro_count_$cfg.log"
mk="syn/$cfg/macros.mk"
lib_dir="${FLOW_HOME:-}/platforms/asap7/lib/NLDM"
if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$lib_dir" ]; then
  echo "macro count $cfg: FAILED (no ASAP7 platform views: FLOW_HOME unset or $lib_dir missing)"
  exit 1
fi
reads=""
for lib in "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib; do
  reads="$reads read_liberty -lib $lib;"
done
if ! yosys -q -l "$log" -p "$reads
  read_slang -DSYNTHESIS -DOD_ASAP7_MACROS -f rtl/od_dsp.f lint/od_lint_$cfg.sv --top od_lint_$cfg
  hierarchy -check -top od_lint_$cfg
  proc
  flatten
  opt_clean
  check -assert
  stat" > /dev/null 2>&1; then
  echo "macro count $cfg: FAILED (elaboration or check, log: $log)"
  exit 1
fi
found=$(awk '$2 ~ /^fake(ram7|regfile)_/ { print $2 ":" $1 }' "$log" | sort -u)
for f in $found; do
  echo "macro $cfg ${f%%:*} ${f##*:}"
done
types=$(for f in $found; do echo "${f%%:*}"; done | sort | tr '\n' ' ')
want_types=$(sed -n 's/^OD_MACROS *= *//p' "$mk" | tr ' ' '\n' | sed '/^$/d' | sort | tr '\n' ' ')
want_counts=$(sed -n 's/^OD_MACRO_COUNT *= *//p' "$mk" | tr ' ' '\n' | sed '/^$/d' | sort |
  tr '\n' ' ')
have_counts=$(echo "$found" | sed '/^$/d' | sort | tr '\n' ' ')
if [ -z "$found" ]; then
  echo "macro count $cfg: FAILED (no macro instance in $log)"
  exit 1
fi
if [ "$types" != "$want_types" ] || [ "$have_counts" != "$want_counts" ]; then
  echo "macro count $cfg: FAILED: elaboration has '$have_counts', $mk lists '$want_counts'" \
       "(OD_MACROS '$want_types')"
  exit 1
fi
echo "macro count $cfg: $mk agrees with the elaboration"
