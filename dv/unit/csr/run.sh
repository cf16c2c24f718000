#!/usr/bin/env bash
# Register block APB test
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:?usage: run.sh BUILD_FOLDER}"
mkdir -p "$build"

# Compare the register header and the tests' register map with the specification
echo "csr: checking the register header and the tests' register map against doc/interface.rst"
if ! python3 "$here/check_regs.py" "$root/doc/interface.rst" "$root/include/shn_regs.h" "$build/regs" \
  "$here/shn_csr_tb.sv" "$root"/dv/tests/*.svh; then
  echo "csr: FAIL: register header or the tests' register map"
  exit 1
fi

# Build the test with the bound checker, in a folder with extra Verilator options
build_tb() {
  verilator --binary --timing --assert -j 2 \
    --top-module shn_csr_tb -Mdir "$1" $2 ${UNIT_VERILATOR_FLAGS:-} \
    "$here/shn_csr_tb.vlt" \
    "$root/rtl/shn_pkg.sv" \
    "$root/rtl/csr/shn_csr.sv" \
    "$root/rtl/csr/shn_csr_checker.sv" \
    "$root/rtl/common/shn_err_pick.sv" \
    "$root/rtl/csr/shn_err_collect.sv" \
    "$here/shn_csr_tb.sv" >"$1.build.log" 2>&1
}

# Run a built test and require the PASS line
run_tb() {
  status=0
  "$1/Vshn_csr_tb" $2 2>&1 | tee "$1.run.log" || status=$?
  [ "$status" -eq 0 ] && grep -q "^csr: PASS$" "$1.run.log"
}

echo "csr: building in $build"
if ! build_tb "$build/obj" ""; then
  cat "$build/obj.build.log"
  echo "csr: FAIL: build"
  exit 1
fi
echo "csr: running"
if ! run_tb "$build/obj" ""; then
  echo "csr: FAIL: see $build/obj.run.log"
  exit 1
fi

# Size limits at the smallest trackers and the gate-test pool
echo "csr: building with 32 trackers and 4 pool vectors in $build/small"
if ! build_tb "$build/small" "-GTRACKERS=32 -GPOOL_VECTORS=4"; then
  cat "$build/small.build.log"
  echo "csr: FAIL: build with 32 trackers"
  exit 1
fi
echo "csr: running the size limits with 32 trackers and 4 pool vectors"
if ! run_tb "$build/small" "+sizes_only"; then
  echo "csr: FAIL: see $build/small.run.log"
  exit 1
fi
