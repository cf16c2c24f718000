#!/usr/bin/env bash
# Run the unit tests and the top-level tests side by side, then print one summary line
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${1:?usage: run_all.sh BUILD_DIR}
mkdir -p "$build"
build=$(cd "$build" && pwd)
units=(common csr sf trk ioamo mem snp rx)

# Start the unit tests
# Their builds are not optimized, because each test runs for seconds. A unit script that names its
# own optimization level keeps it.
for unit in "${units[@]}"; do
  echo "RUN unit $unit"
  (MAKEFLAGS="OPT_FAST=-O0 OPT_GLOBAL=-O0" bash "$here/unit/$unit/run.sh" "$build/unit_$unit" \
    >"$build/unit_$unit.log" 2>&1
    echo $? >"$build/unit_$unit.status") &
done

# Run the top-level tests meanwhile
bash "$here/run_tests.sh" "$build/top" | tee "$build/top.log"
wait

# Count unit results
passed=0
failed=0
for unit in "${units[@]}"; do
  if [ "$(cat "$build/unit_$unit.status" 2>/dev/null)" = "0" ]; then
    echo "PASS unit $unit"
    passed=$((passed + 1))
  else
    tail -n 20 "$build/unit_$unit.log"
    echo "FAIL unit $unit (log $build/unit_$unit.log)"
    failed=$((failed + 1))
  fi
done

# Add the top-level counts
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/top.log" | tail -n 1)
if [ -z "$summary" ]; then
  echo "FAIL top-level tests: no summary line"
  failed=$((failed + 1))
else
  passed=$((passed + ${summary%% passed*}))
  rest=${summary#*, }
  failed=$((failed + ${rest%% failed*}))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
