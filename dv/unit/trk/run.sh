#!/bin/sh
# Build and run the tracker unit testbench: run.sh <build folder> [seed]
set -e
build=${1:?usage: run.sh <build folder> [seed]}
seed=${2:-1}
here=$(cd "$(dirname "$0")" && pwd)
rtl=$here/../../../rtl
small=$build/trackers_32
mkdir -p "$build" "$small"

# Build one testbench: build_tb <folder> [verilator option]
build_tb() {
  verilator --binary --timing --assert -j 2 -CFLAGS -O1 --output-split 8000 -Wno-fatal -Wno-lint -Wno-style \
    --top-module shn_trk_tb -Mdir "$1" -o shn_trk_tb $2 ${UNIT_VERILATOR_FLAGS:-} \
    "$rtl/shn_pkg.sv" "$rtl"/if/*.sv \
    "$rtl/common/shn_fifo.sv" "$rtl/common/shn_first_set.sv" "$rtl/common/shn_onehot_enc.sv" \
    "$rtl/common/shn_tree_sum.sv" "$rtl/common/shn_rr_arb.sv" "$rtl/common/shn_ram_1r1w.sv" \
    "$rtl/trk/shn_trk_entry.sv" "$rtl/trk/shn_trk_cam.sv" "$rtl/trk/shn_trk_admit.sv" "$rtl/trk/shn_trk_occ.sv" \
    "$rtl/trk/shn_trk_seq.sv" "$rtl/trk/shn_trk_out.sv" "$rtl/trk/shn_trk_stash.sv" "$rtl/trk/shn_trk.sv" \
    "$rtl/rty/shn_rty.sv" "$rtl/trk/shn_trk_checker.sv" "$rtl/rty/shn_rty_checker.sv" \
    "$rtl/common/shn_fifo_order_checker.sv" "$rtl/common/shn_rr_arb_checker.sv" \
    "$rtl/trk/shn_trk_cam_checker.sv" "$rtl/rty/shn_rty_queue_checker.sv" \
    "$here/shn_trk_tb.vlt" "$here/shn_trk_tb.sv" > "$1/build.log" 2>&1 || { cat "$1/build.log"; exit 1; }
}

# Build the 32-tracker testbench only after the first run has passed
# The script ends at the first failure (set -e), so a failing first run never needs it.
echo "building shn_trk unit testbench in $build"
build_tb "$build"

echo "running seed $seed"
"$build/shn_trk_tb" +seed="$seed" | tee "$build/run_$seed.log"
grep -q "^PASS" "$build/run_$seed.log"

echo "building the 32-tracker testbench in $small"
build_tb "$small" -GTRACKERS=32

echo "running seed $seed at 32 trackers, agents moved under saturating load"
"$small/shn_trk_tb" +seed="$seed" +moved_agents | tee "$small/run_$seed.log"
grep -q "^PASS" "$small/run_$seed.log"
