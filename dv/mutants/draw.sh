#!/usr/bin/env bash
# Draws the lines of the mutant check, once and reproducibly. candidates.py lists every
# candidate statement line of rtl/*/*.sv with its unit and kind (control or data); shuf orders
# them with a fixed random stream (AES-256-CTR over zeros, keyed by the committed seed.txt), and
# the lines are taken in that order, skipping a line whose kind already has 15 or whose unit
# already has 4, until 15 control and 15 data lines are taken.
# Output, one line per drawn line: ID<TAB>FILE:LINE<TAB>UNIT<TAB>KIND<TAB>TEXT (the rows of
# mutants.tsv are written from it by hand: the fault of each line is chosen by a person).
# Usage: dv/mutants/draw.sh [rtl folder]   (run from anywhere; the default is the repository's)
# A unit that joins after the draw gets its lines from the same draw restricted to its folder:
# OD_DRAW_UNIT=NAME keeps only the candidates of rtl/NAME before the shuffle, OD_DRAW_PER_KIND
# sets the lines per kind and OD_DRAW_FIRST the first ID (for rtl/trace: trace, 1 and 31).
# A file that joins a folder of the draw after it gets its lines the same way restricted to
# itself: OD_DRAW_FILES="PATH ..." (paths as candidates.py prints them, rtl/UNIT/FILE.sv) keeps
# only the candidates of those files before the shuffle (same seed, same stream).
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
rtl=${1:-rtl}
per_kind=${OD_DRAW_PER_KIND:-15}
per_unit=4
unit_only=${OD_DRAW_UNIT:-}
files_only=${OD_DRAW_FILES:-}
first=${OD_DRAW_FIRST:-1}
stream() {
  openssl enc -aes-256-ctr -pass file:"$here/seed.txt" -nosalt -pbkdf2 -iter 1 \
    < /dev/zero 2> /dev/null
}
cd "$root"
cands=$(mktemp)
trap 'rm -f "$cands"' EXIT
python3 "$here/candidates.py" "$rtl" |
  awk -F'\t' -v u="$unit_only" -v fl="$files_only" '
    BEGIN { nf = split(fl, fa, " "); for (i = 1; i <= nf; i++) keep[fa[i]] = 1 }
    { path = $1; sub(/:[0-9]+$/, "", path) }
    (u == "" || $2 == u) && (nf == 0 || path in keep)' > "$cands"
echo "# $(wc -l < "$cands") candidate lines, rtl at $(git rev-parse --short HEAD 2> /dev/null ||
  echo unknown)" >&2
shuf --random-source=<(stream) "$cands" |
  awk -F'\t' -v pk="$per_kind" -v pu="$per_unit" -v n="$((first - 1))" '
    { unit = $2; kind = $3 }
    kc[kind] >= pk || uc[unit] >= pu { next }
    { kc[kind]++; uc[unit]++; n++; printf "m%02d\t%s\n", n, $0 }
    kc["control"] >= pk && kc["data"] >= pk { exit }'
