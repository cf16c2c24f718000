#!/bin/sh
# Build and run the snoop unit testbench: run.sh <build folder> [seed], with TB_PLUSARGS passed to the run
set -e
build=${1:?usage: run.sh <build folder> [seed]}
seed=${2:-1}
here=$(cd "$(dirname "$0")" && pwd)
rtl=$(cd "$here/../../../rtl" && pwd)
mkdir -p "$build"
echo "building shn_snp unit testbench in $build"
verilator --binary --timing --assert -j ${JOBS:-2} -CFLAGS -O1 --output-split 8000 -Wno-fatal -Wno-lint -Wno-style \
  --top-module shn_snp_tb -Mdir "$build" -o shn_snp_tb \
  "$rtl/shn_pkg.sv" "$rtl"/if/*.sv \
  "$rtl/common/shn_fifo.sv" "$rtl/common/shn_first_set.sv" "$rtl/common/shn_rr_arb.sv" \
  "$rtl/common/shn_ram_1r1w.sv" \
  "$rtl/snp/shn_snp_lane.sv" "$rtl/snp/shn_snp_queue.sv" "$rtl/snp/shn_snp_collect.sv" \
  "$rtl/snp/shn_snp_victim.sv" "$rtl/snp/shn_snp.sv" \
  "$rtl/snp/shn_snp_checker.sv" "$rtl/common/shn_fifo_checker.sv" \
  "$rtl/common/shn_fifo_order_checker.sv" "$rtl/common/shn_rr_arb_checker.sv" \
  "$here/shn_snp_tb.sv" > "$build/build.log" 2>&1 || { grep -E "%Error" "$build/build.log" | head -30; exit 1; }
echo "running seed $seed"
"$build/shn_snp_tb" +seed="$seed" ${TB_PLUSARGS:-} | tee "$build/run_$seed.log"
grep -q "^PASS" "$build/run_$seed.log"
