#!/bin/sh
# Run the common cell unit tests; the build folder is the first argument
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-build/unit_common}
mkdir -p "$build"
status=0

for test in secded fifo rr_arb; do
  if [ $status -ne 0 ] && [ "${UNIT_STOP_ON_FAIL:-0}" = 1 ]; then
    echo "unit/common: ${test}_tb skipped, because the run stops at its first failure"
    continue
  fi
  echo "unit/common: building ${test}_tb"
  case $test in
    secded) files="$root/rtl/common/shn_secded_enc.sv $root/rtl/common/shn_secded_dec.sv
                   $root/dv/unit/common/secded_width_test.sv $root/dv/unit/common/secded_tb.sv" ;;
    fifo) files="$root/rtl/common/shn_fifo.sv $root/rtl/common/shn_fifo_checker.sv
                 $root/rtl/common/shn_fifo_order_checker.sv
                 $root/dv/unit/common/fifo_depth_test.sv $root/dv/unit/common/fifo_tb.sv" ;;
    rr_arb) files="$root/rtl/common/shn_first_set.sv $root/rtl/common/shn_rr_arb.sv $root/rtl/common/shn_rr_arb_checker.sv
                   $root/dv/unit/common/rr_arb_tb.sv" ;;
  esac
  verilator --binary --timing --assert -j 2 --top-module ${test}_tb -Mdir "$build/$test" ${UNIT_VERILATOR_FLAGS:-} $files > "$build/$test.build.log" 2>&1 \
    || { echo "FAIL ${test}_tb: build, see $build/$test.build.log"; status=1; continue; }
  echo "unit/common: running ${test}_tb"
  "$build/$test/V${test}_tb" > "$build/$test.log" 2>&1 || true
  cat "$build/$test.log"
  grep -q "^PASS ${test}_tb" "$build/$test.log" || { echo "FAIL ${test}_tb"; status=1; }
done

exit $status
