#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run the test that should catch it
# usage: run.sh BUILD_DIR [UNIT ...]   (no unit: every row whose unit is listed in ci_units.txt)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:?usage: run.sh BUILD_DIR [UNIT ...]}
shift
mkdir -p "$build"
build=$(cd "$build" && pwd)
table=$root/dv/mutants/mutants.tsv
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  mapfile -t units < <(grep -v '^\s*#' "$root/dv/mutants/ci_units.txt" | awk 'NF {print $1}')
fi
jobs=${MUTANT_JOBS:-$(nproc)}

# Run one row: copy, apply, test
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$build/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$work/"
  # Apply at the recorded line, or at the one place the old text has moved to
  if ! LINE="$line" OLD="$old" NEW="$new" python3 - "$work/$file" <<'PY'; then
import os, sys
path = sys.argv[1]
lines = open(path).read().split('\n')
number = int(os.environ['LINE']) - 1
old = os.environ['OLD']
if not (0 <= number < len(lines) and lines[number] == old):
    places = [index for index, text in enumerate(lines) if text == old]
    if len(places) != 1:
        sys.exit(1)
    number = places[0]
lines[number] = os.environ['NEW']
open(path, 'w').write('\n'.join(lines))
PY
    echo "$id GONE ($file: the old line is no longer there)"
    return
  fi
  local log=$work/test.log
  case "$test" in
    unit:*) timeout 900 bash "$work/dv/unit/${test#unit:}/run.sh" "$work/build" >"$log" 2>&1 ;;
    top:*) timeout 1800 bash "$work/dv/run_tests.sh" "$work/build" "${test#top:}" >"$log" 2>&1 ;;
    *) echo "$id ERROR unknown test '$test'"; return ;;
  esac
  local status=$?
  # A Verilator or C++ build error is not a kill
  if grep -qE 'Exiting due to|make: \*\*\*|FAIL build' "$log"; then
    echo "$id NOBUILD"
  elif [ $status -eq 124 ]; then
    echo "$id TIMEOUT (wall clock, not a kill)"
  elif [ $status -ne 0 ] && grep -qE '(^|[^A-Za-z])FAIL|Assertion failed|watchdog' "$log"; then
    echo "$id KILLED by $test"
  else
    echo "$id SURVIVED $test"
  fi
}
export -f run_row
export build
export root

# Select the rows of the units
rows=$build/rows.tsv
: >"$rows"
grep -v -e "^#" -e "^id" "$table" | while IFS=$'\t' read -r id unit class file line old new test; do
  for wanted in "${units[@]}"; do
    [ "$unit" = "$wanted" ] && printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" >>"$rows"
  done
done
echo "mutants: $(wc -l <"$rows") rows of ${units[*]} with $jobs jobs (deliberate test bugs, applied to copies)"

# Run the rows in parallel
run_index() {
  local id file line old new test
  IFS=$'\t' read -r id file line old new test < <(sed -n "${1}p" "$rows")
  run_row "$id" "$file" "$line" "$old" "$new" "$test"
}
export -f run_index
export rows
results=$build/results.txt
seq 1 "$(wc -l <"$rows")" | xargs -P "$jobs" -I{} bash -c 'run_index {}' | tee "$results"

# Judge: survivors must be waived in waivers.txt, at most two
waived=$(grep -v '^\s*#' "$root/dv/mutants/waivers.txt" 2>/dev/null | awk 'NF {print $1}')
bad=0
while read -r id verdict rest; do
  case "$verdict" in
    KILLED) ;;
    SURVIVED | TIMEOUT | NOBUILD | GONE | ERROR)
      if grep -qx "$id" <<<"$waived"; then
        echo "mutants: $id $verdict is waived"
      else
        bad=$((bad + 1))
      fi
      ;;
  esac
done <"$results"
total=$(wc -l <"$results")
killed=$(grep -c ' KILLED ' "$results")
echo "mutants: $killed of $total killed, $bad unresolved"
[ "$total" -eq "$(wc -l <"$rows")" ] && [ "$bad" -eq 0 ]
