#!/bin/bash
# Murphi model runs

set -u

build=${1:-./build/model}
shift
selected=" $* "
here=$(cd "$(dirname "$0")" && pwd)
limit=300
threads=2

# Check the tools
for tool in rumur gcc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done
mkdir -p "$build"

# Name, model, constant settings, expected result (pass, or the error text)
runs=(
  "msg_races|shn_msg.m|REQUESTS_IN_FLIGHT=2 LINES_PER_AGENT=1|pass"
  "msg_retry|shn_msg.m|TRACKER_COUNT=1 LINES_PER_AGENT=1 SILENT_STORE=false SEND_UPGRADE=false|pass"
  "msg_pool|shn_msg.m|REQUESTS_IN_FLIGHT=1|pass"
  "msg_victims|shn_msg.m|REQUESTS_IN_FLIGHT=1 LINES_PER_AGENT=1 VICTIMS=true|pass"
  "msg_errors|shn_msg.m|REQUESTS_IN_FLIGHT=1 LINES_PER_AGENT=1 ERRORS=true|pass"
  "msg_one_line|shn_msg.m|LINE_COUNT=1|pass"
  "msg_errors_one_line|shn_msg.m|LINE_COUNT=1 REQUESTS_IN_FLIGHT=2 ERRORS=true EVICT_BUFFER_CLEAN=true|pass"
  "msg_upgrade_forwarded|shn_msg.m|LINE_COUNT=1 POOL_VECTORS=0 UPGRADE_DATA_FROM_HOME=false|data without a request"
  "msg_evict_buffer_dirty|shn_msg.m|LINE_COUNT=1 REQUESTS_IN_FLIGHT=2 ERRORS=true EVICT_BUFFER_CLEAN=false|every copy holds the latest value"
  "stash_target|shn_stash.m|WRITES_IN_FLIGHT=1 TRACKER_COUNT=3 SEND_PLAIN=false SILENT_STORE=false SEND_EVICT=false ERRORS=false|pass"
  "stash_stream|shn_stash.m|TRACKER_COUNT=3 CA_REQUESTS=1 SEND_PLAIN=false SEND_RD_UNIQUE=false SEND_WRITE_BACK=false SILENT_STORE=false SEND_EVICT=false|pass"
  "stash_errors|shn_stash.m|WRITES_IN_FLIGHT=1 TRACKER_COUNT=2 CA_REQUESTS=1|pass"
  "stash_wake_behind_taken|shn_stash.m|WRITES_IN_FLIGHT=1 TRACKER_COUNT=3 SEND_PLAIN=false SILENT_STORE=false SEND_EVICT=false ERRORS=false STASH_HOLDS_WAKE=false|request served on the line of a taken stash"
  "stash_offer_before_order_ack|shn_stash.m|WRITES_IN_FLIGHT=1 TRACKER_COUNT=3 SEND_PLAIN=false SILENT_STORE=false SEND_EVICT=false ERRORS=false OFFER_AFTER_ORDER_ACK=false|stash offered while a CA holds the old line"
  "stash_install_waits|shn_stash.m|TRACKER_COUNT=3 CA_REQUESTS=1 SEND_PLAIN=false SEND_RD_UNIQUE=false SEND_WRITE_BACK=false SILENT_STORE=false SEND_EVICT=false ERRORS=false INSTALL_CANCELS_ON_BUSY=false|deadlock"
  "stash_wake_before_answers|shn_stash.m|WRITES_IN_FLIGHT=1 TRACKER_COUNT=3 SILENT_STORE=false SEND_EVICT=false ERRORS=false FINAL_AFTER_ANSWERS=false|single writer or multiple readers"
  "stash_offer_in_transient|shn_stash.m|TRACKER_COUNT=3 CA_REQUESTS=1 SEND_PLAIN=false SEND_RD_UNIQUE=false SEND_WRITE_BACK=false SILENT_STORE=false SEND_EVICT=false TRANSIENT_DECLINES=false|stash offer reaches a CA in the stash transient state"
  "pipe|shn_pipe.m||pass"
  "pipe_no_victim_replay|shn_pipe.m|VICTIM_LINE_REPLAY=false|victim of a line with a lookup in HP1 to HP3"
  "pipe_search_in_hp3|shn_pipe.m|SEARCH_AT_HP2=false|HP4 decides from a stale row"
  "pipe_no_written_row|shn_pipe.m|KEEP_WRITTEN_ROW=false|HP4 decides from a stale row"
  "pipe_two_ways|shn_pipe.m|WAY_COUNT=2 LINE_COUNT=4|pass"
)

failed=0
for run in "${runs[@]}"; do
  IFS='|' read -r name model settings expect <<< "$run"

  # Run only the named runs when any are given
  if [ -n "${selected// /}" ] && [[ "$selected" != *" $name "* ]]; then
    continue
  fi
  echo "model $name: building"

  # Apply the run's constants to a copy
  cp "$here/$model" "$build/$name.m"
  for setting in $settings; do
    if ! grep -q "^  ${setting%%=*}: " "$build/$name.m"; then
      echo "model $name: FAIL (no constant ${setting%%=*} in $model)"
      failed=1
      continue 2
    fi
    sed -i "s/^  ${setting%%=*}: .*;/  ${setting%%=*}: ${setting#*=};/" "$build/$name.m"
  done

  if ! rumur --threads "$threads" --output "$build/$name.c" "$build/$name.m" > "$build/$name.rumur.log" 2>&1 \
     || ! gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.gcc.log" 2>&1; then
    echo "model $name: FAIL (build error, see $build/$name.*.log)"
    failed=1
    continue
  fi

  echo "model $name: checking (limit ${limit}s)"
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  status=$?
  states=$(grep -E '^[[:space:]]+[0-9]+ states, ' "$build/$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  if [ -z "$states" ]; then
    states=$(grep -o '[0-9]* states explored in [0-9]*s' "$build/$name.log" | tail -1)
  fi
  error=$(grep -A2 'error trace for the error' "$build/$name.log" | tail -1 | sed 's/^[[:space:]]*//')
  missed=$(grep -o 'cover "[^"]*" not hit' "$build/$name.log" | head -1)

  # Classify the outcome
  if [ "$status" -eq 124 ]; then
    verdict="FAIL (did not complete in ${limit}s)"
    failed=1
  elif grep -q 'No error found' "$build/$name.log"; then
    if [ "$expect" = pass ]; then
      verdict="PASS"
    else
      verdict="FAIL (expected counterexample not found: $expect)"
      failed=1
    fi
  elif grep -q 'error(s) found' "$build/$name.log"; then
    if [ -n "$missed" ] && [ -z "$error" ]; then
      verdict="FAIL (feature not reached: $missed)"
      failed=1
    elif [ "$expect" != pass ] && [[ "$error" == *"$expect"* ]]; then
      verdict="PASS (expected counterexample: $error)"
    else
      verdict="FAIL (counterexample: $error)"
      failed=1
    fi
  else
    verdict="FAIL (no verdict in the log, exit $status)"
    failed=1
  fi
  echo "model $name: $verdict, $states"
done

if [ "$failed" -ne 0 ]; then
  echo "model: FAIL"
  exit 1
fi
echo "model: PASS"
