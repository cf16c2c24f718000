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

# Copy the tree into the job's own slot folder for a unit test
# Verilator writes the source paths into its output, so every row of a slot builds from the same
# paths and the compiler cache can serve the files that the fault leaves unchanged.
tree=$work
if [ "${test%%:*}" = unit ] && [ -n "${MUTANT_SLOT:-}" ]; then
  tree=$build/slot$MUTANT_SLOT
  rm -rf "$tree"
  mkdir -p "$tree"
fi
# The csr unit test also reads the specification and the register header.
cp -r "$root/rtl" "$root/dv" "$root/doc" "$root/include" "$tree/"

# Apply the fault
if ! python3 "$root/dv/mutants/apply.py" "$tree/$file" "$line" "$old" "$new"; then
  echo "$id GONE ($file: the old line is no longer there)"
  exit 0
fi

# Run the test that should catch it
log=$work/test.log
case "$test" in
  unit:*)
    # Stop the unit test at its first failure, and share a compiler cache between the rows
    # Every output file is compiled on its own (--output-groups 0), so that a fault recompiles only
    # the files it changes. Verilator's DFG pass renumbers its temporaries in the class headers after
    # any change, and every file includes those headers, so it is turned off here (-fno-dfg).
    makeflags="OPT_FAST=-O0 OPT_GLOBAL=-O0"
    if command -v ccache >/dev/null; then
      makeflags="$makeflags OBJCACHE=ccache"
    fi
    (
      unset CCACHE_DISABLE
      export CCACHE_DIR=$build/ccache CCACHE_BASEDIR=$build CCACHE_MAXSIZE=${MUTANT_CCACHE_SIZE:-3G}
      UNIT_STOP_ON_FAIL=1 UNIT_VERILATOR_FLAGS="--output-groups 0 -fno-dfg" MAKEFLAGS=$makeflags \
        timeout 900 bash "$tree/dv/unit/${test#unit:}/run.sh" "$tree/build" >"$log" 2>&1
    )
    ;;
  top:*)
    TEST_PLUSARGS=+stop_on_error TEST_TIMEOUT=${MUTANT_TEST_TIMEOUT:-900} timeout "${MUTANT_TOP_WALL:-2400}" \
      bash "$tree/dv/run_tests.sh" "$tree/build" "${test#top:}" >"$log" 2>&1
    ;;
  *)
    echo "$id ERROR unknown test '$test'"
    exit 0
    ;;
esac
status=$?

# Judge: a build error or a wall-clock time-out is not a kill
if grep -qE 'Exiting due to|make: \*\*\*|FAIL build|FAIL:? [A-Za-z_]+:? build' "$log"; then
  echo "$id NOBUILD"
elif [ "${test%%:*}" = top ] && grep -qE '^FAIL |Assertion failed' "$tree"/build/*_[0-9]*.log; then
  echo "$id KILLED by $test"
elif [ $status -eq 124 ] || grep -q 'timed out after' "$log"; then
  echo "$id TIMEOUT (wall clock, not a kill)"
elif [ $status -ne 0 ] && grep -qE '(^|[^A-Za-z])FAIL|Assertion failed|watchdog' "$log"; then
  echo "$id KILLED by $test"
else
  echo "$id SURVIVED $test"
fi
# Keep only the logs: a unit build takes about 400 MB, and the rows of a run would fill the disk
if [ "$tree" != "$work" ]; then
  (cd "$tree" && find build -name '*.log' -exec cp --parents {} "$work/" \;) 2>/dev/null
  rm -rf "$tree"
fi
find "$work/build" -type f ! -name '*.log' -delete 2>/dev/null
find "$work/build" -depth -mindepth 1 -type d -empty -delete 2>/dev/null
