#!/bin/bash
# Runs every SymbiYosys proof of dv/formal (each task of each */*.sby, OD_FORMAL_JOBS at a time,
# default 4) with work directories under build/formal (or $OD_FORMAL_BUILD) and prints one line
# per task with its time and a final 'N passed, N failed'. A task that does not prove (FAIL,
# ERROR, UNKNOWN, a time-out after OD_FORMAL_TIMEOUT seconds, default 600) counts as failed, and
# so does a missing sby or solver.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${OD_FORMAL_BUILD:-$root/build/formal}
jobs=${OD_FORMAL_JOBS:-4}
limit=${OD_FORMAL_TIMEOUT:-600}
export TMPDIR=/tmp
for tool in sby yosys yosys-abc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "$tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "$out"

# One line per task: folder, job (file stem), task
list=$(for sby in "$here"/*/*.sby; do
  dir=$(dirname "$sby")
  job=$(basename "$sby" .sby)
  sed -n '/^\[tasks\]/,/^\[/p' "$sby" | grep -vE '^\[|^$|^#' | awk -v d="$dir" -v j="$job" \
    '{print d, j, $1}'
done)
if [ -z "$list" ]; then
  echo "no proofs found in $here"
  echo "0 passed, 1 failed"
  exit 1
fi

run_task() {
  local dir=$1 job=$2 task=$3 out=$4 limit=$5
  local unit
  unit=$(basename "$dir")
  # Each task gets its own prefix folder: sby keeps one status database per prefix, and tasks
  # of one .sby file running at once must not share it
  local base="$out/$unit/${job}_$task"
  local work="$base.d/${job}_$task"
  local start=$SECONDS
  rm -rf "$base.d"
  mkdir -p "$base.d"
  (cd "$dir" && timeout "$limit" sby -f --prefix "$base.d/$job" "$job.sby" "$task") \
    > "$base.log" 2>&1
  local status
  status=$(grep -hoE 'DONE \([A-Z]+' "$work/logfile.txt" 2>/dev/null | tail -1)
  status=${status#DONE (}
  local t=$((SECONDS - start))
  if [ "$status" = "PASS" ]; then
    echo "PASS $unit/${job}_$task (${t} s)"
  else
    echo "FAIL $unit/${job}_$task (${status:-no result or time-out}, ${t} s; see $base.log)"
  fi
}
export -f run_task

for d in $(echo "$list" | awk '{print $1}' | sort -u); do
  mkdir -p "$out/$(basename "$d")"
done
start=$SECONDS
results=$(echo "$list" | xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1" "$2" "'"$out"'" \
  "'"$limit"'"')
# Known failures (dv/formal/known_failures.list: unit/task and the reason, one per line, each
# also in doc/known_issues.rst): a listed task that fails is reported as KNOWN and does not fail
# the run; it still runs every time, and a listed task that passes is reported so that its line
# is removed.
known_list="$here/known_failures.list"
is_known() {
  [ -f "$known_list" ] && grep -v '^#' "$known_list" | awk '{print $1}' | grep -qxF "$1"
}
results=$(echo "$results" | while read -r verdict name rest; do
  if [ "$verdict" = FAIL ] && is_known "$name"; then
    echo "KNOWN $name $rest (known failure: dv/formal/known_failures.list)"
  elif [ "$verdict" = PASS ] && is_known "$name"; then
    echo "PASS $name $rest (listed as a known failure: remove its line)"
  else
    echo "$verdict $name $rest"
  fi
done)
echo "$results" | sort -k2
passed=$(echo "$results" | grep -c '^PASS')
known=$(echo "$results" | grep -c '^KNOWN')
failed=$(echo "$results" | grep -vcE '^(PASS|KNOWN)')
echo "formal: $((SECONDS - start)) s wall time, $jobs tasks at a time"
echo "$passed passed, $failed failed, $known known failures"
[ "$failed" -eq 0 ]
