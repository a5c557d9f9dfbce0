#!/bin/bash
# Builds and runs the unit tests of the common cells with Verilator (assertions on, random initial
# state, fixed seeds). Build output goes to build/common/unit (or $OD_UNIT_BUILD). Prints one line
# per test and a final 'N passed, N failed'; exits non-zero when any test fails or cannot be built.
# Usage: dv/unit/common/run.sh [name-filter]
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${OD_UNIT_BUILD:-$root/build/common/unit}
filter=${1:-}
jobs=${OD_JOBS:-$(nproc)}
rtl=$root/rtl/common
fv=$root/dv/formal/common
mkdir -p "$out"

if ! command -v verilator >/dev/null 2>&1; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi

# Source lists of the cells under test
fifo="$rtl/od_fifo.sv $fv/od_fifo_props.sv"
fixed="$rtl/od_lzc.sv $rtl/od_arb_fixed.sv $fv/od_arb_props.sv"
rr="$rtl/od_lzc.sv $rtl/od_arb_fixed.sv $rtl/od_arb_rr.sv $fv/od_arb_props.sv"
cdc="$rtl/od_sync.sv $rtl/od_cdc_handshake.sv"
# Macro builds: the wrapper instantiates the ASAP7 macros, simulated by the models of dv/macros
mac="+define+OD_ASAP7_MACROS $(sed "s,^,$root/," "$root/dv/macros/macros.f" | tr '\n' ' ')"
ram1="$rtl/od_ram_pkg.sv $rtl/od_ram_1p.sv"
ram2="$rtl/od_ram_pkg.sv $rtl/od_ram_1r1w.sv"

# name | top | sources | Verilator options (parameters, defines) | seed
tests=$(cat <<EOF
fifo_d1_reg|tb_od_fifo|$fifo|-GDepth=1 -GFallThrough=0|11
fifo_d1_ft|tb_od_fifo|$fifo|-GDepth=1 -GFallThrough=1|12
fifo_d3_ft|tb_od_fifo|$fifo|-GDepth=3 -GFallThrough=1|14
fifo_d4_reg|tb_od_fifo|$fifo|-GDepth=4 -GFallThrough=0|15
fifo_d5_ft|tb_od_fifo|$fifo|-GDepth=5 -GFallThrough=1|16
arb_rr_n1|tb_od_arb_rr|$rr|-GN=1|21
arb_rr_n3|tb_od_arb_rr|$rr|-GN=3|22
arb_rr_n8|tb_od_arb_rr|$rr|-GN=8|24
arb_fixed_n1|tb_od_arb_fixed|$fixed|-GN=1|31
arb_fixed_n8|tb_od_arb_fixed|$fixed|-GN=8|33
arb_fixed_n33|tb_od_arb_fixed|$fixed|-GN=33|34
lzc_w1_lead|tb_od_lzc|$rtl/od_lzc.sv|-GWidth=1 -GTrailing=0|41
lzc_w5_trail|tb_od_lzc|$rtl/od_lzc.sv|-GWidth=5 -GTrailing=1|42
lzc_w33_lead|tb_od_lzc|$rtl/od_lzc.sv|-GWidth=33 -GTrailing=0|45
lzc_w64_lead|tb_od_lzc|$rtl/od_lzc.sv|-GWidth=64 -GTrailing=0|46
cdc_slow_to_fast|tb_od_cdc_handshake|$cdc|-GSrcPeriod=10.0 -GDstPeriod=2.5|51
cdc_fast_to_slow|tb_od_cdc_handshake|$cdc|-GSrcPeriod=2.5 -GDstPeriod=10.0|52
cdc_near_equal|tb_od_cdc_handshake|$cdc|-GSrcPeriod=3.3 -GDstPeriod=3.7|53
ram_1p_300x20|tb_od_ram_1p|$ram1|-GDepth=300 -GWidth=20|61
ram_1p_macro_4096x64|tb_od_ram_1p|$ram1|$mac -GDepth=4096 -GWidth=64|62
ram_1p_macro_3000x39|tb_od_ram_1p|$ram1|$mac -GDepth=3000 -GWidth=39|63
ram_1p_macro_flop_100x7|tb_od_ram_1p|$ram1|$mac -GDepth=100 -GWidth=7|65
ram_1r1w_32x64_m8|tb_od_ram_1r1w|$ram2|-GDepth=32 -GWidth=64 -GMaskW=8|71
ram_1r1w_macro_256x64_m8|tb_od_ram_1r1w|$ram2|$mac -GDepth=256 -GWidth=64 -GMaskW=8|72
ram_1r1w_macro_100x46_m2|tb_od_ram_1r1w|$ram2|$mac -GDepth=100 -GWidth=46 -GMaskW=2|73
ram_1r1w_macro_512x32_m32|tb_od_ram_1r1w|$ram2|$mac -GDepth=512 -GWidth=32 -GMaskW=32|74
ram_1r1w_macro_flop_64x32_m4|tb_od_ram_1r1w|$ram2|$mac -GDepth=64 -GWidth=32 -GMaskW=4|75
clk_gate|tb_od_clk_gate|$rtl/od_clk_gate.sv||81
rst_sync_s3|tb_od_rst_sync|$rtl/od_rst_sync.sv|-GStages=3|92
sync_s2|tb_od_sync|$rtl/od_sync.sv|-GStages=2|93
EOF
)

# Build and run one test; writes PASS or FAIL with a reason to $out/<name>/result.
run_one() {
  local name=$1 top=$2 srcs=$3 opts=$4 seed=$5
  local dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wall --timescale 1ns/1ps -j 2 \
       --x-assign unique --x-initial unique $opts $srcs "$here/$top.sv" \
       --top-module "$top" -Mdir "$dir/obj" -o sim > "$dir/build.log" 2>&1; then
    echo "FAIL $name (build, see $dir/build.log)" > "$dir/result"
    return
  fi
  if ! "$dir/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$dir/run.log" 2>&1; then
    echo "FAIL $name (simulation, see $dir/run.log)" > "$dir/result"
    return
  fi
  if grep -q '^TEST PASSED' "$dir/run.log"; then
    echo "PASS $name: $(grep -E '^tb_od_' "$dir/run.log" | head -1)" > "$dir/result"
  else
    echo "FAIL $name (no pass line, see $dir/run.log)" > "$dir/result"
  fi
}

names=()
while IFS='|' read -r name top srcs opts seed; do
  [ -z "$name" ] && continue
  if [ -n "$filter" ] && [[ "$name" != *"$filter"* ]]; then
    continue
  fi
  names+=("$name")
  run_one "$name" "$top" "$srcs" "$opts" "$seed" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
done <<< "$tests"
wait

passed=0
failed=0
for name in "${names[@]}"; do
  line=$(cat "$out/$name/result" 2>/dev/null || echo "FAIL $name (no result)")
  echo "$line"
  if [[ "$line" == PASS* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
if [ "${#names[@]}" -eq 0 ]; then
  echo "no test matches '$filter'"
  failed=1
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
