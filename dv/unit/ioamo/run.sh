#!/bin/sh
# Build and run the I/O write and atomic unit testbench: run.sh <build folder> [seed]
set -e
build=${1:?usage: run.sh <build folder> [seed]}
seed=${2:-1}
here=$(cd "$(dirname "$0")" && pwd)
rtl=$(cd "$here/../../../rtl" && pwd)
mkdir -p "$build"
echo "building shn_ioamo unit testbench in $build"
verilator --binary --timing --assert -j ${JOBS:-2} -CFLAGS -O1 --output-split 8000 -Wno-fatal -Wno-lint -Wno-style \
  --top-module shn_ioamo_tb -Mdir "$build" -o shn_ioamo_tb ${UNIT_VERILATOR_FLAGS:-} \
  "$rtl/shn_pkg.sv" "$rtl"/if/*.sv \
  "$rtl/common/shn_fifo.sv" "$rtl/common/shn_first_set.sv" "$rtl/common/shn_onehot_enc.sv" \
  "$rtl/common/shn_tree_sum.sv" "$rtl/common/shn_rr_arb.sv" "$rtl/common/shn_ram_1r1w.sv" \
  "$rtl/common/shn_secded_enc.sv" "$rtl/common/shn_secded_dec.sv" \
  "$rtl/trk/shn_trk_entry.sv" "$rtl/trk/shn_trk_cam.sv" "$rtl/trk/shn_trk_admit.sv" "$rtl/trk/shn_trk_occ.sv" \
  "$rtl/trk/shn_trk_seq.sv" "$rtl/trk/shn_trk_out.sv" "$rtl/trk/shn_trk_stash.sv" "$rtl/trk/shn_trk.sv" \
  "$rtl/dbuf/shn_dbuf.sv" "$rtl/snp/shn_snp_collect.sv" "$rtl/io/shn_io.sv" "$rtl/amo/shn_amo_alu.sv" "$rtl/amo/shn_amo.sv" \
  "$rtl/trk/shn_trk_checker.sv" "$rtl/dbuf/shn_dbuf_checker.sv" \
  "$rtl/io/shn_io_checker.sv" "$rtl/amo/shn_amo_checker.sv" \
  "$rtl/common/shn_fifo_order_checker.sv" "$rtl/common/shn_rr_arb_checker.sv" "$rtl/trk/shn_trk_cam_checker.sv" \
  "$here/../trk/shn_trk_tb.vlt" "$here/shn_ioamo_tb.sv" > "$build/build.log" 2>&1 || { grep -E "%Error" "$build/build.log" | head -30; exit 1; }
echo "running seed $seed"
"$build/shn_ioamo_tb" +seed="$seed" | tee "$build/run_$seed.log"
grep -q "^PASS" "$build/run_$seed.log"
