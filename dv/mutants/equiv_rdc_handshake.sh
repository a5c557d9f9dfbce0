#!/usr/bin/env bash
# Equivalence proof of a one-line fault of od_rdc_handshake against the original, for the rows of
# mutants.tsv whose test is eqy:equiv_rdc_handshake.sh (run.sh row runs it in the faulty copy).
# Gate: rtl/common/od_rdc_handshake.sv as it is in this tree. Gold: the same file with the fault
# of each such row undone (its new text, where it occurs exactly once, replaced by its old text;
# in an unmutated tree gold and gate are the same). Both are renamed and compared by the miter
# equiv_rdc_handshake_top.sv in the environment that the design gives the cell (combined reset
# from od_rst_both, the responder's view of the requester reset through od_sync, power-on with
# both resets asserted): SymbiYosys, prove mode, abc pdr (unbounded), RTL synchronizer. The
# proof is sequential: it holds when the state of the two versions may differ (a reset value)
# while no output ever does.
# Exit status 0 when the proof passes; the SymbiYosys log is printed.
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
cell=rtl/common/od_rdc_handshake.sv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
cp "$root/$cell" "$work/gate_src.sv"
cp "$root/$cell" "$work/gold_src.sv"
grep -v '^#' "$here/mutants.tsv" |
  awk -F'\t' -v f="$cell" '$2 == f && $7 == "eqy:equiv_rdc_handshake.sh"' |
  while IFS=$'\t' read -r id _ old new _; do
    n=$(grep -cxF -- "$new" "$work/gold_src.sv" || true)
    if [ "$n" = 1 ]; then
      echo "gold: fault of $id undone"
      OLD="$old" NEW="$new" python3 - "$work/gold_src.sv" << 'EOF'
import os, sys
p = sys.argv[1]
lines = open(p).read().split('\n')
lines = [os.environ['OLD'] if l == os.environ['NEW'] else l for l in lines]
open(p, 'w').write('\n'.join(lines))
EOF
    fi
  done
sed -e 's/^module od_rdc_handshake #/module od_rdc_handshake_gold #/' "$work/gold_src.sv" \
  > "$work/gold.sv"
sed -e 's/^module od_rdc_handshake #/module od_rdc_handshake_gate #/' "$work/gate_src.sv" \
  > "$work/gate.sv"
cp "$root/rtl/common/od_sync.sv" "$root/rtl/common/od_rst_both.sv" \
  "$root/dv/formal/common/od_rdc_handshake_env.sv" "$here/equiv_rdc_handshake_top.sv" "$work/"
cat > "$work/equiv.sby" << 'EOF'
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS od_sync.sv od_rst_both.sv od_rdc_handshake_env.sv gold.sv gate.sv equiv_rdc_handshake_top.sv --top equiv_rdc_handshake_top
prep -top equiv_rdc_handshake_top

[files]
od_sync.sv
od_rst_both.sv
od_rdc_handshake_env.sv
gold.sv
gate.sv
equiv_rdc_handshake_top.sv
EOF
cd "$work"
status=0
TMPDIR=/tmp sby -f equiv.sby > sby.log 2>&1 || status=$?
cat sby.log
if [ $status -eq 0 ] && grep -q "DONE (PASS" sby.log; then
  echo "equivalent: the outputs of gold and gate never differ"
  exit 0
fi
echo "not proved equivalent (sby exit $status)"
exit 1
