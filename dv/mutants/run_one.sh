#!/usr/bin/env bash
# Apply row N of the selected rows to a copy of the tree and run its test
# usage: run_one.sh ROOT BUILD ROWS N
set -u
root=$1
build=$2
IFS=$'\t' read -r id file line old new test < <(sed -n "${4}p" "$3")
work=$build/$id
rm -rf "$work"
mkdir -p "$work"
# The csr unit test also reads the specification and the register header.
cp -r "$root/rtl" "$root/dv" "$root/doc" "$root/include" "$work/"

# Apply the fault
if ! python3 "$root/dv/mutants/apply.py" "$work/$file" "$line" "$old" "$new"; then
  echo "$id GONE ($file: the old line is no longer there)"
  exit 0
fi

# Run the test that should catch it
log=$work/test.log
case "$test" in
  unit:*)
    MAKEFLAGS="OPT_FAST=-O0 OPT_GLOBAL=-O0" timeout 900 bash "$work/dv/unit/${test#unit:}/run.sh" \
      "$work/build" >"$log" 2>&1
    ;;
  top:*)
    TEST_PLUSARGS=+stop_on_error TEST_TIMEOUT=${MUTANT_TEST_TIMEOUT:-900} timeout "${MUTANT_TOP_WALL:-2400}" \
      bash "$work/dv/run_tests.sh" "$work/build" "${test#top:}" >"$log" 2>&1
    ;;
  *)
    echo "$id ERROR unknown test '$test'"
    exit 0
    ;;
esac
status=$?

# Judge: a build error or a wall-clock time-out is not a kill
if grep -qE 'Exiting due to|make: \*\*\*|FAIL build' "$log"; then
  echo "$id NOBUILD"
elif [ "${test%%:*}" = top ] && grep -qE '^FAIL |Assertion failed' "$work"/build/*_[0-9]*.log; then
  echo "$id KILLED by $test"
elif [ $status -eq 124 ] || grep -q 'timed out after' "$log"; then
  echo "$id TIMEOUT (wall clock, not a kill)"
elif [ $status -ne 0 ] && grep -qE '(^|[^A-Za-z])FAIL|Assertion failed|watchdog' "$log"; then
  echo "$id KILLED by $test"
else
  echo "$id SURVIVED $test"
fi
# Keep only the logs: a unit build takes about 400 MB, and the rows of a run would fill the disk
find "$work/build" -type f ! -name '*.log' -delete 2>/dev/null
find "$work/build" -depth -mindepth 1 -type d -empty -delete 2>/dev/null
