#!/usr/bin/env bash
# Run the unit tests and the top-level tests, then print one summary line
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${1:?usage: run_all.sh BUILD_DIR}
mkdir -p "$build"
build=$(cd "$build" && pwd)
passed=0
failed=0

# Run the unit tests
for unit in common csr sf trk ioamo; do
  echo "RUN unit $unit"
  if bash "$here/unit/$unit/run.sh" "$build/unit_$unit" >"$build/unit_$unit.log" 2>&1; then
    echo "PASS unit $unit"
    passed=$((passed + 1))
  else
    tail -n 20 "$build/unit_$unit.log"
    echo "FAIL unit $unit (log $build/unit_$unit.log)"
    failed=$((failed + 1))
  fi
done

# Run the top-level tests and take their counts
bash "$here/run_tests.sh" "$build/top" | tee "$build/top.log"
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
