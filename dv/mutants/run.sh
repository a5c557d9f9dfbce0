#!/usr/bin/env bash
# Mutant check: applies each one-line fault of dv/mutants/mutants.tsv to a copy of the design and
# runs the row's test on it. make mutants (dv/mutants/mutants.mk) runs the rows and the
# baselines in parallel and then the summary.
#
#   run.sh row ID         one row: copy, apply the fault, build, run; writes OUT/ID.verdict
#   run.sh basebuild src  the unmutated copy of the repository (OUT/base/src)
#   run.sh basebuild CFG  the top-level bench of CFG built from it
#   run.sh base CFG TEST  the row's test on the unmutated copy; writes OUT/base/CFG-TEST.verdict
#   run.sh summary        one line per row, the baselines, 'N killed, N survived, N waived,
#                         N error'; exits nonzero unless every row is killed, proved equivalent
#                         or waived (at most two waivers) and every baseline passed
#   run.sh bases          the CFG TEST pairs of the table (for mutants.mk)
#   run.sh rowdeps        ID:CFG:top|unit|eqy of every row (for mutants.mk)
#
# Test column: a test of dv/tests/tests.list (run in the row's configuration through the suite's
# own rules), unit:NAME (dv/unit/NAME/run.sh; the row is killed when a run of the row's
# configuration fails), or eqy:FILE (dv/mutants/FILE, an equivalence proof of the faulty module
# against the original; the row is equivalent when the proof passes).
# Killed: the test fails by a check of the bench (scoreboard mismatch, assertion, watchdog,
# result limit, program check). A build error, a crash, a wall-clock time-out, a stale row (the
# old text not exactly once in the file) or a failing baseline are errors: the check cannot run.
# The top-level bench of a row is the normal one (dv/dv.mk) without --coverage-user and with
# the C++ compiled at -O0 (no check depends on either; the build is about 2.5 times cheaper);
# objects whose sources are the same as the unmutated bench's are reused (objcache.py).
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
tsv=$here/mutants.tsv
out=${OD_MUTANT_BUILD:-$root/build/mutants}
row_timeout=${OD_MUTANT_TIMEOUT:-3000}

# Rows of the table: ID FILE OLD NEW KIND CFG TEST REASON (tab separated, '#' comments)
rows() { grep -v '^#' "$tsv" | awk -F'\t' 'NF >= 7'; }
field() { printf '%s\n' "$1" | awk -F'\t' -v n="$2" '{print $n}'; }

# copy_src DIR: the files a build needs, from the repository (never build/ or .git); file
# dates are kept, so the unmutated copy rebuilds only what changed
copy_src() {
  local dst=$1
  mkdir -p "$dst"
  (cd "$dst" && rm -rf rtl dv sw syn lint Makefile)
  (cd "$root" && cp -a rtl dv sw syn lint Makefile "$dst/")
}

# Flags of the top-level bench: those of dv/dv.mk, coverage off, one build job, and Verilator
# generates only (--main --exe instead of --binary): build_top compiles. Warnings are not fatal
# here: a one-line fault may draw a lint warning (an overlapping case item, an unused signal)
# that the product must not have, and the row checks the fault's behaviour, not its lint.
vflags() {
  local f
  f=$(make -s -C "$1" --no-print-directory --eval='print-%: ; @echo $($*)' print-DV_VFLAGS)
  f="${f//--coverage-user/} -Wno-fatal"
  f=${f//--binary/--main --exe}
  printf '%s' "$f" | sed -e 's/--build-jobs [0-9]*/--build-jobs 1/'
}

# build_top SRC BLD CFG LOG [BASE_OBJ]: verilates the bench of CFG through dv/dv.mk, reuses the
# objects of BASE_OBJ that have the same sources, compiles the rest at -O0
build_top() {
  local src=$1 bld=$2 cfg=$3 log=$4 base=${5:-}
  make -s -C "$src" --no-print-directory DV_BUILD="$bld" DV_JOBS=1 DV_VFLAGS="$(vflags "$src")" \
    "$bld/sim_$cfg/simv" > "$log" 2>&1 || return 1
  if [ -n "$base" ] && [ -x "$base/simv" ]; then
    python3 "$here/objcache.py" "$base" "$bld/sim_$cfg" >> "$log" 2>&1 || return 1
  fi
  make -C "$bld/sim_$cfg" -f Vtb_top.mk simv OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
    >> "$log" 2>&1 && [ -x "$bld/sim_$cfg/simv" ]
}

# run_top SRC BLD CFG TEST LOG [BASE_OBJ]: builds the bench (unless BASE_OBJ is 'built') and
# runs one test of tests.list; prints PASS, KILL reason or ERROR reason
run_top() {
  local src=$1 bld=$2 cfg=$3 test=$4 log=$5 base=${6:-} flags res reason
  # the bench's own verdict line, or an assertion or $error/$fatal of the design or the bench
  local checks="^TEST $test $cfg FAILED|^%Error: [^ ]*\\.(sv|svh):[0-9]+:|^\\[[0-9]+\\] %Error"
  if ! grep -qE "^$test[[:space:]]" "$src/dv/tests/tests.list"; then
    echo "ERROR $test is not in dv/tests/tests.list"
    return
  fi
  flags=$(vflags "$src")
  if [ "$base" != built ] && ! build_top "$src" "$bld" "$cfg" "$log.build" "$base"; then
    echo "ERROR build failed ($log.build)"
    return
  fi
  rm -f "$bld/run/$cfg/$test.result"
  make -s -C "$src" --no-print-directory DV_BUILD="$bld" DV_JOBS=1 DV_VFLAGS="$flags" \
    "$bld/run/$cfg/$test.result" > "$log" 2>&1
  res=$(cat "$bld/run/$cfg/$test.result" 2> /dev/null)
  case $res in
    PASS*) echo "PASS" ;;
    FAIL*)
      reason=${res#*: }
      local tlog=$bld/run/$cfg/$test.log
      if [[ $reason == *"wall-clock timeout"* || $reason == *"cannot run"* ||
        $reason == *"no symbol file"* ]]; then
        echo "ERROR $reason"
      elif grep -qE "$checks" "$tlog" 2> /dev/null; then
        echo "KILL $(grep -m1 -E "$checks" "$tlog" | cut -c1-160)"
      else
        echo "ERROR no check reported the failure ($reason; $tlog)"
      fi
      ;;
    *) echo "ERROR no result (see $log)" ;;
  esac
}

# run_unit SRC NAME CFG LOG: runs a unit bench; PASS when it passes, KILL when a run of
# configuration CFG fails, else ERROR
run_unit() {
  local src=$1 name=$2 cfg=$3 log=$4 rc
  if [ ! -f "$src/dv/unit/$name/run.sh" ]; then
    echo "ERROR no unit bench $name"
    return
  fi
  # the benches compile with nproc jobs: two here (nproc follows OMP_NUM_THREADS), since make
  # runs several rows at once
  (cd "$src" && OD_UNIT_BUILD="$(dirname "$log")/unit" OMP_NUM_THREADS=2 OD_JOBS=2 \
    bash "dv/unit/$name/run.sh" > "$log" 2>&1)
  rc=$?
  if grep -qE "^FAIL build" "$log"; then
    echo "ERROR unit bench $name did not build ($log)"
  elif [ $rc -eq 0 ] && grep -qE "^[0-9]+ passed, 0 failed" "$log"; then
    echo "PASS"
  elif grep -E "^FAIL " "$log" | grep -E "(^FAIL |[ _/])$cfg([ /:]|$)" |
    grep -vqE "\(rc (1[3-9][0-9]|2[0-9][0-9])[,)]"; then
    echo "KILL $(grep -E "^FAIL " "$log" | grep -E "$cfg" | head -1)"
  else
    echo "ERROR unit bench $name failed without a failing $cfg run ($log)"
  fi
}

# run_eqy SRC FILE LOG: the equivalence proof; EQUIV when it passes
run_eqy() {
  local src=$1 file=$2 log=$3
  if (cd "$src" && TMPDIR=/tmp timeout 600 bash "dv/mutants/$file" > "$log" 2>&1); then
    echo "EQUIV proof passed ($file)"
  else
    echo "ERROR proof failed ($file, $log)"
  fi
}

do_row() {
  local id=$1 row file old new kind cfg test reason dir verdict n
  row=$(rows | awk -F'\t' -v id="$id" '$1 == id')
  if [ -z "$row" ]; then
    echo "ERROR $id: not in the table" | tee "$out/$id.verdict"
    return 1
  fi
  file=$(field "$row" 2)
  old=$(field "$row" 3)
  new=$(field "$row" 4)
  kind=$(field "$row" 5)
  cfg=$(field "$row" 6)
  test=$(field "$row" 7)
  reason=$(field "$row" 8)
  dir=$out/$id
  mkdir -p "$out"
  rm -rf "$dir"
  copy_src "$dir/src"
  n=$(grep -cxF -- "$old" "$dir/src/$file" || true)
  if [ "$n" != 1 ]; then
    verdict="ERROR stale row: the old text occurs $n times in $file"
  else
    OLD="$old" NEW="$new" python3 - "$dir/src/$file" << 'EOF'
import os, sys
p = sys.argv[1]
lines = open(p).read().split('\n')
lines = [os.environ['NEW'] if l == os.environ['OLD'] else l for l in lines]
open(p, 'w').write('\n'.join(lines))
EOF
    if cmp -s "$root/$file" "$dir/src/$file"; then
      verdict="ERROR the fault changes nothing"
    else
      case $test in
        unit:*) verdict=$(timeout "$row_timeout" bash -c "$(declare -f run_unit); run_unit \
          '$dir/src' '${test#unit:}' '$cfg' '$dir/test.log'") || verdict="ERROR time-out" ;;
        eqy:*) verdict=$(run_eqy "$dir/src" "${test#eqy:}" "$dir/test.log") ;;
        *) verdict=$(timeout "$row_timeout" bash -c "here='$here'; \
          $(declare -f vflags build_top run_top); run_top '$dir/src' '$dir/bld' '$cfg' \
          '$test' '$dir/test.log' '$out/base/bld/sim_$cfg'") || verdict="ERROR time-out" ;;
      esac
    fi
  fi
  case $verdict in
    KILL*) verdict="KILLED ${verdict#KILL }" ;;
    PASS*)
      if [ -n "$reason" ]; then
        verdict="WAIVED $reason"
      else
        verdict="SURVIVED the test passed"
      fi
      ;;
    EQUIV*) verdict="EQUIVALENT ${verdict#EQUIV }" ;;
  esac
  printf '%s %s %s %s %s %s\n' "$id" "$kind" "$cfg" "$test" "${verdict%% *}" \
    "${verdict#* }" | tee "$out/$id.verdict"
  # keep only the logs: the copy and the build are large
  [ -z "${OD_MUTANT_KEEP:-}" ] && rm -rf "$dir/src" "$dir/bld"
  return 0
}

do_basebuild() {
  local cfg=$1 dir=$out/base
  mkdir -p "$dir"
  if [ "$cfg" = src ]; then
    copy_src "$dir/src"
    echo "base: unmutated copy in $dir/src"
  elif build_top "$dir/src" "$dir/bld" "$cfg" "$dir/build_$cfg.log"; then
    echo "base: bench of $cfg built"
  else
    echo "base: bench of $cfg failed to build ($dir/build_$cfg.log)"
    return 1
  fi
}

do_base() {
  local cfg=$1 test=$2 dir=$out/base verdict
  mkdir -p "$dir"
  case $test in
    unit:*)
      mkdir -p "$dir/${test#unit:}"
      verdict=$(timeout "$row_timeout" bash -c "$(declare -f run_unit); run_unit '$dir/src' \
        '${test#unit:}' '$cfg' '$dir/${test#unit:}/test.log'") || verdict="ERROR time-out"
      ;;
    *)
      verdict=$(timeout "$row_timeout" bash -c "here='$here'; \
        $(declare -f vflags build_top run_top); run_top '$dir/src' '$dir/bld' '$cfg' '$test' \
        '$dir/$cfg-$test.log' built") || verdict="ERROR time-out"
      ;;
  esac
  echo "base $cfg $test: $verdict" | tee "$out/base/$cfg-${test//:/+}.verdict"
}

do_summary() {
  local killed=0 survived=0 waived=0 errors=0 equiv=0 bad=0 id v st
  while IFS=$'\t' read -r id _ _ _ _ _ _ _; do
    v=$(cat "$out/$id.verdict" 2> /dev/null || echo "$id - - - ERROR no verdict")
    echo "$v"
    st=$(echo "$v" | awk '{print $5}')
    case $st in
      KILLED) killed=$((killed + 1)) ;;
      SURVIVED) survived=$((survived + 1)) ;;
      WAIVED) waived=$((waived + 1)) ;;
      EQUIVALENT) equiv=$((equiv + 1)) ;;
      *) errors=$((errors + 1)) ;;
    esac
  done < <(rows)
  while read -r cfg test; do
    v=$(cat "$out/base/$cfg-${test//:/+}.verdict" 2> /dev/null ||
      echo "base $cfg $test: ERROR no verdict")
    echo "$v"
    case $v in
      *": PASS"*) ;;
      *) bad=$((bad + 1)) ;;
    esac
  done < <(do_bases)
  echo "$killed killed, $survived survived, $waived waived, $errors error"
  [ $equiv -gt 0 ] && echo "($equiv of the rows not killed are proved equivalent)"
  [ $bad -gt 0 ] && echo "$bad baseline runs did not pass: their rows cannot decide"
  [ $survived -eq 0 ] && [ $errors -eq 0 ] && [ $waived -le 2 ] && [ $bad -eq 0 ]
}

do_bases() {
  rows | awk -F'\t' '$7 !~ /^eqy:/ { print $6, $7 }' | sort -u
}

case ${1:-} in
  row) do_row "$2" ;;
  basebuild) do_basebuild "$2" ;;
  base) do_base "$2" "$3" ;;
  summary) do_summary ;;
  bases) do_bases ;;
  ids) rows | awk -F'\t' '{print $1}' ;;
  # ID:CFG:top|unit|eqy for the make rules
  rowdeps)
    rows | awk -F'\t' '{ k = "top"; if ($7 ~ /^unit:/) k = "unit"
      if ($7 ~ /^eqy:/) k = "eqy"; print $1 ":" $6 ":" k }'
    ;;
  *)
    echo "usage: $0 row ID | basebuild CFG | base CFG TEST | summary | bases | ids" >&2
    exit 2
    ;;
esac
