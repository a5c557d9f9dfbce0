#!/bin/bash
# Runs every SymbiYosys proof of the common cells (od_fifo.sby, od_arb.sby) with work directories
# under build/common/formal and prints one line per task and a final 'N passed, N failed'.
# A task that does not prove (FAIL, ERROR, UNKNOWN, or sby missing) counts as failed.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_FORMAL_BUILD:-$root/build/common/formal}
mkdir -p "$out"
export TMPDIR=/tmp
passed=0
failed=0
if ! command -v sby >/dev/null 2>&1; then
  echo "sby not found"
  echo "0 passed, 1 failed"
  exit 1
fi
cd "$here"
for job in od_fifo od_arb; do
  sby -f --prefix "$out/$job" "$job.sby" > "$out/$job.log" 2>&1
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$job.sby" | grep -vE '^\[|^$|^#' | awk '{print $1}')
  for t in $tasks; do
    status=$(grep -hoE 'DONE \([A-Z]+' "$out/${job}_$t/logfile.txt" 2>/dev/null | tail -1)
    status=${status#DONE (}
    if [ "$status" = "PASS" ]; then
      passed=$((passed + 1))
      echo "PASS ${job}_$t"
    else
      failed=$((failed + 1))
      echo "FAIL ${job}_$t (${status:-no result}; see $out/${job}_$t/logfile.txt)"
    fi
  done
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
