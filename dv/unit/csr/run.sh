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

# Build the test with the bound checker
echo "csr: building in $build"
if ! verilator --binary --timing --assert -j 2 \
  --top-module shn_csr_tb -Mdir "$build/obj" \
  "$here/shn_csr_tb.vlt" \
  "$root/rtl/shn_pkg.sv" \
  "$root/rtl/csr/shn_csr.sv" \
  "$root/rtl/csr/shn_csr_checker.sv" \
  "$root/rtl/common/shn_err_pick.sv" \
  "$root/rtl/csr/shn_err_collect.sv" \
  "$here/shn_csr_tb.sv" >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "csr: FAIL: build"
  exit 1
fi

# Run it and require the PASS line
echo "csr: running"
status=0
"$build/obj/Vshn_csr_tb" 2>&1 | tee "$build/run.log" || status=$?
if [ "$status" -ne 0 ] || ! grep -q "^csr: PASS$" "$build/run.log"; then
  echo "csr: FAIL: see $build/run.log"
  exit 1
fi
