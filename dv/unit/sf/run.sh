#!/bin/sh
# Build and run the filter and pool unit testbenches: run.sh <build folder> [seed ...]
set -e
BUILD=${1:?build folder}
shift
SEEDS=${*:-1 2 3}
HERE=$(cd "$(dirname "$0")" && pwd)
RTL=$HERE/../../../rtl
mkdir -p "$BUILD"

# Small loop unrolling and -O1 keep the build under a minute
FLAGS="--binary --timing --assert -j 2 -fno-inline --unroll-count 4 ${UNIT_VERILATOR_FLAGS:-}"
MAKE_OPT="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COMMON="$RTL/shn_pkg.sv $RTL/sf/shn_sf_pkg.sv $RTL/if/shn_fmp_if.sv
  $RTL/common/shn_ram_1p.sv $RTL/common/shn_ram_1r1w.sv
  $RTL/common/shn_secded_enc.sv $RTL/common/shn_secded_dec.sv
  $RTL/fmp/shn_fmp.sv $RTL/fmp/shn_fmp_checker.sv $RTL/fmp/shn_fmp_free_checker.sv"
FILTER="$RTL/if/shn_look_if.sv $RTL/if/shn_busy_if.sv $RTL/if/shn_act_if.sv
  $RTL/if/shn_snpjob_if.sv $RTL/if/shn_vic_if.sv $RTL/if/shn_mrd_if.sv
  $RTL/sf/shn_plru16.sv $RTL/sf/shn_sf_row_dec.sv $RTL/sf/shn_sf_row_enc.sv
  $RTL/sf/shn_sf_bank.sv $RTL/sf/shn_sf_init.sv $RTL/sf/shn_sf_match.sv
  $RTL/sf/shn_sf_set_walk.sv $RTL/sf/shn_sf_walk.sv $RTL/sf/shn_sf_maint_pick.sv
  $RTL/sf/shn_sf_count.sv
  $RTL/sf/shn_sf_decide.sv $RTL/sf/shn_sf.sv $RTL/sf/shn_sf_checker.sv"

echo "tb_fmp, tb_sf: building in $BUILD"
verilator $FLAGS -MAKEFLAGS "$MAKE_OPT" --top-module tb_fmp --Mdir "$BUILD/fmp" -o tb_fmp \
  $COMMON "$HERE/tb_fmp.sv" > "$BUILD/fmp_build.log" 2>&1 &
FMP_BUILD=$!
verilator $FLAGS -MAKEFLAGS "$MAKE_OPT" --top-module tb_sf --Mdir "$BUILD/sf" -o tb_sf \
  $COMMON $FILTER "$HERE/tb_sf.sv" > "$BUILD/sf_build.log" 2>&1 \
  || { tail -40 "$BUILD/sf_build.log"; echo "FAIL: tb_sf build"; exit 1; }
wait $FMP_BUILD || { tail -40 "$BUILD/fmp_build.log"; echo "FAIL: tb_fmp build"; exit 1; }

echo "tb_fmp: running"
"$BUILD/fmp/tb_fmp" | tee "$BUILD/fmp_run.log"
failed=""
if ! tail -n 5 "$BUILD/fmp_run.log" | grep -q '^PASS$'; then
  failed="tb_fmp"
fi

# Run the filter on every seed, each of which must end with PASS
for seed in $SEEDS; do
  if [ -n "$failed" ] && [ "${UNIT_STOP_ON_FAIL:-0}" = 1 ]; then
    echo "tb_sf: seed $seed skipped, because the run stops at its first failure"
    continue
  fi
  echo "tb_sf: running seed $seed"
  "$BUILD/sf/tb_sf" +seed="$seed" | tee "$BUILD/sf_run_$seed.log"
  if tail -n 5 "$BUILD/sf_run_$seed.log" | grep -q '^PASS$'; then
    echo "tb_sf seed $seed: PASS"
  else
    echo "tb_sf seed $seed: FAIL (log $BUILD/sf_run_$seed.log)"
    failed="$failed tb_sf:$seed"
  fi
done

if [ -z "$failed" ]; then
  echo "unit sf: PASS, tb_fmp and tb_sf on seeds $SEEDS"
else
  echo "unit sf: FAIL:$failed"
  exit 1
fi
