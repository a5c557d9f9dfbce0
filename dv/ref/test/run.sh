#!/usr/bin/env bash
# Builds and runs the reference-model unit tests: the C++ test program (every case counts)
# and the DPI-C/SystemVerilog check under Verilator (one case). Build output goes to
# $OD_REF_BUILD (default: build/ref in the repository). The last line is "N passed, M failed";
# the exit status is nonzero when anything failed or could not run.
set -u

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
repo="$(cd "${here}/../../.." && pwd)"
build="${OD_REF_BUILD:-${repo}/build/ref}"
mkdir -p "${build}"

passed=0
failed=0

# C++ unit tests
cxx="${CXX:-g++}"
if "${cxx}" -std=c++17 -O2 -Wall -Werror -o "${build}/od_ref_test" \
    "${repo}"/dv/ref/*.cc "${here}"/*.cc; then
  "${build}/od_ref_test" | tee "${build}/od_ref_test.log"
  status=${PIPESTATUS[0]}
  summary="$(tail -n 1 "${build}/od_ref_test.log")"
  if [[ "${summary}" =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
    if [[ ${status} -ne 0 && ${BASH_REMATCH[2]} -eq 0 ]]; then
      failed=$((failed + 1))
    fi
  else
    echo "od_ref_test: no summary line (exit ${status})"
    failed=$((failed + 1))
  fi
else
  echo "od_ref_test: build failed"
  failed=$((failed + 1))
fi

# DPI-C layer and SystemVerilog class under Verilator
if command -v verilator > /dev/null 2>&1; then
  if verilator --binary -j 0 -Wall --top-module od_ref_dpi_tb --Mdir "${build}/obj_dpi" \
      -I"${repo}/dv/ref" -CFLAGS "-std=c++17 -O2" "${here}/od_ref_dpi_tb.vlt" \
      "${repo}/rtl/pkg/od_pkg.sv" "${repo}/dv/ref/od_ref_pkg.sv" "${here}/od_ref_dpi_tb.sv" \
      "${repo}"/dv/ref/*.cc > "${build}/obj_dpi.log" 2>&1 \
      && "${build}/obj_dpi/Vod_ref_dpi_tb"; then
    passed=$((passed + 1))
  else
    echo "od_ref_dpi_tb: failed (build log: ${build}/obj_dpi.log)"
    failed=$((failed + 1))
  fi
else
  echo "od_ref_dpi_tb: verilator not found"
  failed=$((failed + 1))
fi

echo "${passed} passed, ${failed} failed"
[[ ${failed} -eq 0 ]]
