#!/bin/sh
# Build and run the snoop unit testbench: run.sh <build folder> [seed], with TB_PLUSARGS passed to the run
set -e
build=${1:?usage: run.sh <build folder> [seed]}
seed=${2:-1}
here=$(cd "$(dirname "$0")" && pwd)
rtl=$(cd "$here/../../../rtl" && pwd)
mkdir -p "$build"
status=0

# Build the testbench in a folder with extra Verilator options
# A size refusal is a USERERROR warning in Verilator, so it is made an error here.
build_tb() {
  mkdir -p "$1"
  verilator --binary --timing --assert -j ${JOBS:-2} -CFLAGS -O1 --output-split 8000 -Wno-fatal -Wno-lint -Wno-style \
    -Werror-USERERROR --top-module shn_snp_tb -Mdir "$1" -o shn_snp_tb $2 ${UNIT_VERILATOR_FLAGS:-} \
    "$rtl/shn_pkg.sv" "$rtl"/if/*.sv \
    "$rtl/common/shn_fifo.sv" "$rtl/common/shn_first_set.sv" "$rtl/common/shn_rr_arb.sv" \
    "$rtl/common/shn_ram_1r1w.sv" \
    "$rtl/snp/shn_snp_lane.sv" "$rtl/snp/shn_snp_queue.sv" "$rtl/snp/shn_snp_collect.sv" \
    "$rtl/snp/shn_snp_victim.sv" "$rtl/snp/shn_snp.sv" \
    "$rtl/snp/shn_snp_checker.sv" "$rtl/common/shn_fifo_checker.sv" \
    "$rtl/common/shn_fifo_order_checker.sv" "$rtl/common/shn_rr_arb_checker.sv" \
    "$here/shn_snp_tb.sv" > "$1/build.log" 2>&1
}

# Run a built testbench and require its PASS line
run_tb() {
  "$1/shn_snp_tb" +seed="$seed" $2 ${TB_PLUSARGS:-} | tee "$1/run_$seed.log"
  grep -q "^PASS" "$1/run_$seed.log"
}

# Stop at the first failure when asked
stop_after_failure() {
  if [ "$status" -ne 0 ] && [ "${UNIT_STOP_ON_FAIL:-0}" = 1 ]; then
    echo "shn_snp unit test stopped at its first failure"
    exit 1
  fi
}

# Full test at the testbench's own sizes
echo "building shn_snp unit testbench in $build"
build_tb "$build" "" || { grep -E "%Error" "$build/build.log" | head -30; exit 1; }
echo "running seed $seed"
run_tb "$build" "" || status=1
stop_after_failure

# Victim cases at the smallest victim buffer
echo "building shn_snp unit testbench with 4 victim entries in $build/victims4"
if build_tb "$build/victims4" "-GVICTIMS=4"; then
  echo "running the victim cases with 4 victim entries, seed $seed"
  run_tb "$build/victims4" "+victims_only" || status=1
else
  grep -E "%Error" "$build/victims4/build.log" | head -30
  echo "FAIL shn_snp unit test: the build with 4 victim entries failed"
  status=1
fi
stop_after_failure

# Refuse 2 victim entries, for the reason given in shn_snp_victim
refusal="VICTIMS is below the number of partitions"
echo "building shn_snp unit testbench with 2 victim entries in $build/victims2, which must be refused"
if build_tb "$build/victims2" "-GVICTIMS=2"; then
  echo "running the victim cases with 2 victim entries, seed $seed"
  run_tb "$build/victims2" "+victims_only" || true
  echo "FAIL shn_snp unit test: the build with 2 victim entries was not refused"
  status=1
elif grep -q "$refusal" "$build/victims2/build.log"; then
  echo "the build with 2 victim entries was refused: $(grep -m1 "$refusal" "$build/victims2/build.log")"
else
  grep -E "%Error" "$build/victims2/build.log" | head -30
  echo "FAIL shn_snp unit test: the build with 2 victim entries failed, but not with \"$refusal\""
  status=1
fi

exit $status
