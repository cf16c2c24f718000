#!/usr/bin/env bash
# Top-level test runner
set -u

build="${1:?usage: run_tests.sh BUILD_DIR [TEST ...]}"
shift
here="$(cd "$(dirname "$0")" && pwd)"
root="$(dirname "$here")"
known="$here/known_issues.txt"
# A wide wall-clock limit, because each test's cycle watchdog is the real bound
timeout_seconds="${TEST_TIMEOUT:-1200}"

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
  "rand_sharing_stash 13 +txns=10000 +stash_percent=50 +filter_backdoor"
  "rand_stash_cancel 205 +txns=4000 +pool_sets=4 +pool_lines=6 +stash_ways=4 +stash_percent=100 +stash_errors=30 +filter_backdoor"
  "rand_stash_cancel 207 +txns=4000 +pool_sets=4 +pool_lines=6 +stash_ways=4 +stash_percent=100 +stash_errors=30 +filter_backdoor"
  "rand_stash_cancel_narrow 204 +txns=4000 +pool_sets=2 +pool_lines=5 +stash_ways=2 +stash_percent=100 +stash_errors=30 +filter_backdoor"
  "reset_mid_traffic 21"
  "perf_hit_rate 31"
  "perf_mem_rate 32 +axi_pace_pct=0"
  "perf_hit_rate_one_bank 34"
  "perf_mem_rate_oversub 35 +reads_per_agent=7"
  "perf_mem_rate_oversub 36 +reads_per_agent=16"
  "perf_mem_rate_oversub 22 +reads_per_agent=8 +resend_first +fab_lat=0 +rate_warm_cycles=3000 +rate_window_cycles=6000"
  "perf_mem_rate_oversub 4 +reads_per_agent=9 +resend_first +fab_lat=0 +rate_warm_cycles=3000 +rate_window_cycles=6000"
  "perf_mem_rate_oversub 16 +reads_per_agent=12 +resend_first +fab_lat=0 +rate_warm_cycles=3000 +rate_window_cycles=6000"
  "perf_mem_rate_steps 2 +fab_same_cycle"
  "perf_mem_rate_steps 4 +fab_same_cycle +rate_steps_deep"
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
  "dir_admit_wait_class 99"
  "dir_stream_slow_snoop 58"
  "dir_stream_cross_slice 59"
  "dir_tag_dbe_dirty 60"
  "dir_tag_dbe_busy 61"
  "dir_flush_full_set 62"
  "dir_busy_way_starve 63"
  "dir_resv_oldest 162"
  "dir_amo_chain_latency 64"
  "uc_isolation 65 +keep_reserve"
  "uc_isolation_stash 140 +keep_reserve +filter_backdoor"
  "uc_cas_counter 66"
  "cc_wb_cross_inv 67"
  "cc_backinv_race 68"
  "cc_upgrade_lost 69"
  "cc_pool_exhaust 70"
  "cc_pool_exhaust 103"
  "cc_partial_dirty 71"
  "perf_stream_share 72 +fair_cycles=40000"
  "dir_sf_sbe 72"
  "dir_sf_dbe_state 73"
  "dir_fmp_sbe 74"
  "dir_fmp_dbe 75"
  "dir_dbuf_dbe 76"
  "dir_flush_range_traffic 77"
  "dir_scrub_errors 78"
  "dir_poison_clear 79"
  "reg_reset_access 80"
  "err_log_protocol 81"
  "err_credit_return 82"
  "maint_flush_range 91"
  "maint_scrub_clear 92"
  "evict_buffer_sweep 93"
  "evict_buffer_sweep_written_back 94"
  "err_req_no_credit 95"
  "dir_victim_kept_entry 96"
  "dir_write_beat_stall 97"
  "dir_dat_in_stall 98 +axi_pace_pct=0 +stage_hold_w=150 +stage_slow_credit=150"
  "err_snoop_beat_extra 110"
  "victim_answer_order 111"
  "err_victim_write 112"
  "err_log_fields 113"
  "cfg_way_mask_window 114"
  "cfg_way_mask_window 115"
  "cfg_trk_min_window 116"
  "cfg_trk_min_window 117"
  "cfg_pool_limit_window 118"
  "cfg_pool_limit_window 119"
  "victim_clean_data_first 124"
  "err_owner_ack 125"
  "snp_credit_kept 125"
  "victim_buffer_full 126"
  "retry_aged_head 127 +storm_txns=8"
  "set_reserve_second 128"
  "cc_pool_empty 129"
  "qos_weights 130"
  "err_retry_count_full 131"
  "retry_aging_zero 139"
  "qos_grant_wait 140"
  "qos_head_start 141"
  "maint_wait_full 132"
  "err_owner_ack_slot 129"
  "review_trk_held_min_lowered 130"
  "review_trk_held_first_tracker 131 +axi_pace_pct=0 +axi_stall_pct=0"
  "review_order_after_retry 132 +fab_lat=0"
  "review_trk_moved_agent_first 133"
  "bank_queue_full 134"
  "park_release_invalid 135"
  "early_wake_copy_port 136"
  "dbuf_read_behind_merge 137"
  "pool_vector_bypass 138"
  "stash_review_s1 141"
  "stash_review_s2 142"
  "stash_review_s3 143"
  "stash_review_s4 144"
  "stash_review_s5 145"
  "stash_outcomes 146"
  "stash_dirty_partial 147"
  "stash_target_wb 148"
  "stash_victim 149"
  "stash_pool_empty 150"
  "stash_stream_mix 151"
  "stash_install_dbe 152"
  "stash_many 153"
  "stash_reset 154"
  "perf_stash_latency 155 +fab_lat=0"
  "stash_review_s6 156"
  "stash_review_s7 157"
  "stash_review_s8 158"
  "stash_wrong_answer 159"
  "stash_pool_empty_full 159 +filter_backdoor"
  "stash_snp_credit_wait 160"
  "stash_drop_early_wake 161"
  "err_poison_mask 162"
  "stash_order_ack 163 +fab_lat=0 +crd_lat=0 +axi_pace_pct=0 +axi_stall_pct=0"
  "stash_target_evict 164"
  "stash_reset_phases 165"
  "rand_stash_take_mix 206 +txns=8000 +stash_percent=100 +stash_take=100,0,35,100,0,65,100,0,50,100,0,20,100,0,80,50 +filter_backdoor"
  "dbuf_unwritten_words 170"
  "err_credit_return_out 171"
  "cfg_part_move_load 11 +part_moves=200 +move_gap_low=20 +move_gap_high=80 +move_threads=24"
  "cfg_part_move_load 8 +part_moves=200 +move_gap_low=20 +move_gap_high=80 +move_threads=24"
  "stash_beat_err 172"
  "stash_fill_err 173"
  "io_reorder_answers 172"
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

# A list file replaces the tests above, one "name seed [plusargs]" a line
if [ -n "${TEST_LIST:-}" ]; then
  if [ ! -f "$TEST_LIST" ]; then
    echo "FAIL: test list $TEST_LIST not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
  mapfile -t tests < <(grep -v -e '^\s*#' -e '^\s*$' "$TEST_LIST")
fi

passed=0
failed=0
expected=0

# Fail every test when a tool of the build is missing
require_tool() {
  command -v "$1" >/dev/null && return
  echo "FAIL build: $2"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
}

# Check the tools
require_tool verilator "verilator not found"

# Build once
# Modules stay classes of their own (-fno-inline), which cuts the C++ by a fifth, and sources are named
# relative to the tree. A copy of the tree with one changed module (a mutant) then generates the same
# C++ for every other module, and a compiler cache shared between builds reuses those objects.
# Verilator's gate optimization is off (-fno-gate), because on the test tasks, which it inlines into
# one process, it took 778 of the 853 s of verilation, and the tests run no slower without it.
# Code that runs once at start-up is compiled without optimization (OPT_SLOW=-O0).
mkdir -p "$build"
build="$(cd "$build" && pwd)"
echo "Building testbench in $build"
checkers=()
if [ -n "${CHECKERS_FILELIST:-}" ]; then
  checkers=(-f "$CHECKERS_FILELIST")
elif [ -f "$root/rtl/shn_checkers.f" ]; then
  checkers=(-f rtl/shn_checkers.f)
fi
objcache=()
if [ -n "${TB_CCACHE_DIR:-}" ]; then
  require_tool ccache "TB_CCACHE_DIR is set but ccache is not on PATH"
  mkdir -p "$TB_CCACHE_DIR"
  export CCACHE_DIR="$TB_CCACHE_DIR"
  unset CCACHE_DISABLE
  objcache=("OBJCACHE=ccache")
fi

# Verilate under a lock when one is given
# Verilator's scheduling step peaks near 18 GB on this testbench, so builds that run side by side
# (the top-level mutants) take turns there and compile their C++ together.
lock=()
if [ -n "${TB_VERILATE_LOCK:-}" ]; then
  require_tool flock "TB_VERILATE_LOCK is set but flock is not on PATH"
  lock=(flock "$TB_VERILATE_LOCK")
fi
# Count RTL lines and cover points when COVERAGE=1, one data file a test
coverage=()
[ "${COVERAGE:-0}" = 1 ] && coverage=(--coverage-line --coverage-user dv/coverage.vlt)
cd "$root" || exit 1
build_start=$(date +%s)
if [ "${REUSE_BUILD:-0}" = 1 ] && [ -x "$build/obj/shn_tb" ]; then
  echo "Reusing $build/obj/shn_tb"
elif ! { "${lock[@]}" verilator --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --unroll-count 1 \
    -fno-inline -fno-gate --output-split 20000 --output-split-cfuncs 2000 --output-groups 24 \
    -f "${TOP_FILELIST:-rtl/shn_top.f}" "${checkers[@]}" "${coverage[@]}" \
    dv/tb/shn_sb_pkg.sv \
    dv/tb/shn_fabric.sv \
    dv/tb/shn_tb_pkg.sv \
    dv/tb/shn_ca_pkg.sv \
    dv/tb/shn_ca_agent.sv \
    dv/tb/shn_io_agent.sv \
    dv/tb/shn_tb_checker.sv \
    dv/tb/shn_axi_mem.sv \
    dv/tb/shn_apb_master.sv \
    dv/tb/shn_ref_model.sv \
    dv/tb/shn_filter_monitor.sv \
    dv/tb/shn_tb.sv \
    -Idv/tests -Irtl +define+SHN_FILTER_BACKDOOR \
    --top-module shn_tb -Mdir "$build/obj" -o shn_tb >"$build/build.log" 2>&1 &&
    make -C "$build/obj" -f Vshn_tb.mk -j "${JOBS:-$(nproc)}" OPT_FAST=-O1 OPT_SLOW=-O0 "${objcache[@]}" \
    shn_tb >>"$build/build.log" 2>&1; }; then
  tail -20 "$build/build.log"
  echo "FAIL build: see $build/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
else
  echo "Built in $(($(date +%s) - build_start)) s with ${JOBS:-$(nproc)} jobs"
fi

# Run the tests side by side, at most one per core
jobs=${JOBS:-$(nproc)}
for entry in "${tests[@]}"; do
  read -r name seed extra <<<"$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  echo "RUN $name seed $seed"
  rm -f "$build/${name}_${seed}.dat"
  (timeout "$timeout_seconds" "$build/obj/shn_tb" "+test=$name" "+seed=$seed" \
      "+verilator+coverage+file+$build/${name}_${seed}.dat" \
      "+verilator+seed+$seed" "+verilator+rand+reset+2" ${extra:-} ${TEST_PLUSARGS:-} \
      >"$build/${name}_${seed}.log" 2>&1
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
  # A line that names NAME@SEED lists that seed alone, and one that names NAME lists every seed.
  if [ -f "$known" ] && grep -qE "^($name|$name@$seed)( |$)" "$known"; then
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
