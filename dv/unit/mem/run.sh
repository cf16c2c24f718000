#!/bin/sh
# Build and run the memory master unit testbench: run.sh <build folder> [seed]
set -e
build=${1:?usage: run.sh <build folder> [seed]}
seed=${2:-1}
here=$(cd "$(dirname "$0")" && pwd)
rtl=$(cd "$here/../../../rtl" && pwd)
mkdir -p "$build"
echo "building shn_mem unit testbench in $build"
verilator --binary --timing --assert -j ${JOBS:-2} -Wno-fatal -Wno-lint -Wno-style \
  --top-module shn_mem_tb -Mdir "$build" -o shn_mem_tb ${UNIT_VERILATOR_FLAGS:-} \
  "$rtl/shn_pkg.sv" "$rtl"/if/*.sv \
  "$rtl/common/shn_fifo.sv" "$rtl/common/shn_ram_1r1w.sv" \
  "$rtl/mem/shn_mem_rd.sv" "$rtl/mem/shn_mem_wr.sv" "$rtl/mem/shn_wbb.sv" "$rtl/mem/shn_mem.sv" \
  "$rtl/common/shn_fifo_checker.sv" "$rtl/common/shn_fifo_order_checker.sv" "$rtl/mem/shn_mem_checker.sv" \
  "$here/shn_mem_tb.sv" > "$build/build.log" 2>&1 || { grep -E "%Error" "$build/build.log" | head -30; exit 1; }
echo "running seed $seed"
"$build/shn_mem_tb" +seed="$seed" | tee "$build/run_$seed.log"
grep -q "^PASS" "$build/run_$seed.log"
