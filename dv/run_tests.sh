#!/usr/bin/env bash
# Top-level test runner
set -u

build="${1:?usage: run_tests.sh BUILD_DIR [TEST ...]}"
shift
here="$(cd "$(dirname "$0")" && pwd)"
root="$(dirname "$here")"
known="$here/known_issues.txt"
timeout_seconds="${TEST_TIMEOUT:-300}"

# Tests and their fixed seeds
tests=(
  "dir_read 1"
  "dir_upgrade 2"
  "dir_writeback 3"
  "dir_evict 4"
  "dir_fwd 5"
  "dir_wb_race 6"
  "retry_storm 7"
  "rand_sharing 11 +txns=30000"
  "rand_sharing 12 +txns=30000"
  "reset_mid_traffic 21"
  "perf_hit_rate 31"
  "perf_mem_rate 32"
  "perf_fwd_latency 33"
  "io_read_write 41"
  "io_atomic_cas 42"
  "dir_busy_way_fill 51"
  "dir_replay_spec_read 52"
  "dir_pool_exhaust_upgrade 53"
  "rand_cfg_rewrite 54"
  "perf_fullmap_hits 55"
  "perf_retry_fairness 56"
  "dir_admit_first_tracker 57"
  "dir_stream_slow_snoop 58"
  "dir_stream_cross_slice 59"
  "dir_tag_dbe_dirty 60"
  "dir_tag_dbe_busy 61"
  "dir_flush_full_set 62"
  "dir_busy_way_starve 63"
  "dir_amo_chain_latency 64"
  "uc_isolation 65"
  "uc_cas_counter 66"
  "cc_wb_cross_inv 67"
  "cc_backinv_race 68"
  "cc_upgrade_lost 69"
  "cc_pool_exhaust 70"
  "cc_partial_dirty 71"
  "maint_flush_range 91"
  "maint_scrub_clear 92"
)
if [ $# -gt 0 ]; then
  selected=()
  for entry in "${tests[@]}"; do
    for name in "$@"; do
      [ "${entry%% *}" = "$name" ] && selected+=("$entry")
    done
  done
  tests=("${selected[@]}")
fi

passed=0
failed=0
expected=0

# Check the tools
if ! command -v verilator >/dev/null; then
  echo "FAIL build: verilator not found"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# Build once
mkdir -p "$build"
build="$(cd "$build" && pwd)"
echo "Building testbench in $build"
checkers=()
if [ -n "${CHECKERS_FILELIST:-}" ]; then
  checkers=(-f "$CHECKERS_FILELIST")
elif [ -f "$root/rtl/shn_checkers.f" ]; then
  checkers=(-f "$root/rtl/shn_checkers.f")
fi
cd "$root" || exit 1
if [ "${REUSE_BUILD:-0}" = 1 ] && [ -x "$build/obj/shn_tb" ]; then
  echo "Reusing $build/obj/shn_tb"
elif ! verilator --binary --timing --assert -j "${JOBS:-$(nproc)}" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -MAKEFLAGS "OPT_FAST=-O1" --unroll-count 1 \
    --output-split 20000 --output-split-cfuncs 2000 --output-groups 8 \
    -f "${TOP_FILELIST:-$root/rtl/shn_top.f}" "${checkers[@]}" \
    "$root/dv/tb/shn_sb_pkg.sv" \
    "$root/dv/tb/shn_fabric.sv" \
    "$root/dv/tb/shn_ca_agent.sv" \
    "$root/dv/tb/shn_io_agent.sv" \
    "$root/dv/tb/shn_tb_checker.sv" \
    "$root/dv/tb/shn_axi_mem.sv" \
    "$root/dv/tb/shn_apb_master.sv" \
    "$root/dv/tb/shn_ref_model.sv" \
    "$root/dv/tb/shn_filter_monitor.sv" \
    "$root/dv/tb/shn_tb.sv" \
    -I"$root/dv/tests" -I"$root/rtl" \
    --top-module shn_tb -Mdir "$build/obj" -o shn_tb >"$build/build.log" 2>&1; then
  tail -20 "$build/build.log"
  echo "FAIL build: see $build/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# Run the tests side by side, at most one per core
jobs=${JOBS:-$(nproc)}
for entry in "${tests[@]}"; do
  read -r name seed extra <<<"$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "RUN $name seed $seed"
  (timeout "$timeout_seconds" "$build/obj/shn_tb" "+test=$name" "+seed=$seed" \
      "+verilator+seed+$seed" "+verilator+rand+reset+2" ${extra:-} >"$build/${name}_${seed}.log" 2>&1
    echo $? >"$build/${name}_${seed}.status") &
done
wait

# Judge each test in list order
for entry in "${tests[@]}"; do
  read -r name seed extra <<<"$entry"
  log="$build/${name}_${seed}.log"
  status=$(cat "$build/${name}_${seed}.status" 2>/dev/null || echo 1)
  echo "TEST $name seed $seed"
  grep -E '^(FIGURE|INFO target)' "$log"
  if [ $status -eq 0 ] && grep -q "^PASS $name\$" "$log"; then
    verdict="pass"
  else
    verdict="fail"
    [ $status -eq 124 ] && echo "  timed out after $timeout_seconds s"
    grep -m 1 -E "^FAIL " "$log" | sed 's/^/  /'
  fi

  # A listed known issue is expected to fail
  if [ -f "$known" ] && grep -qE "^$name( |$)" "$known"; then
    if [ "$verdict" = "pass" ]; then
      echo "PASS $name (listed as a known issue, now passing)"
      passed=$((passed + 1))
    else
      echo "XFAIL $name (known issue, not counted as passed)"
      expected=$((expected + 1))
    fi
  elif [ "$verdict" = "pass" ]; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (log $log)"
    failed=$((failed + 1))
  fi
done

echo "$expected known issues failed as listed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
