#!/bin/sh
# Build and run the ingress unit testbench: run.sh <build folder> [seed ...]
set -e
build=${1:?usage: run.sh <build folder> [seed ...]}
shift
seeds=${*:-1}
here=$(cd "$(dirname "$0")" && pwd)
rtl=$(cd "$here/../../../rtl" && pwd)
mkdir -p "$build"
echo "building shn_rx unit testbench in $build"
verilator --binary --timing --assert -j ${JOBS:-2} -CFLAGS -O1 -Wno-fatal -Wno-lint -Wno-style \
  --top-module shn_rx_tb -Mdir "$build" -o shn_rx_tb ${UNIT_VERILATOR_FLAGS:-} \
  "$rtl/shn_pkg.sv" "$rtl"/if/*.sv \
  "$rtl/common/shn_fifo.sv" "$rtl/common/shn_first_set.sv" "$rtl/common/shn_rr_arb.sv" \
  "$rtl/common/shn_ram_1r1w.sv" "$rtl/rx/shn_wrr_arb.sv" "$rtl/rx/shn_req_buf.sv" "$rtl/rx/shn_rx.sv" \
  "$rtl/common/shn_fifo_checker.sv" "$rtl/common/shn_fifo_order_checker.sv" \
  "$rtl/common/shn_rr_arb_checker.sv" "$rtl/rx/shn_req_buf_checker.sv" "$rtl/rx/shn_rx_checker.sv" \
  "$rtl/rx/shn_wrr_arb_checker.sv" \
  "$here/shn_rx_tb.sv" > "$build/build.log" 2>&1 || { grep -E "%Error" "$build/build.log" | head -30; exit 1; }
for seed in $seeds; do
  echo "running seed $seed"
  "$build/shn_rx_tb" +seed="$seed" | tee "$build/run_$seed.log"
  grep -q "^PASS" "$build/run_$seed.log"
done
