#!/usr/bin/env bash
# Run the mutants of the table, each applied to a copy of the tree, against the test that should catch it
# usage: run.sh BUILD_DIR [UNIT ...]   (no unit: the units listed in ci_units.txt)
# Set MUTANT_IDS to a list of row ids (m38 m39) to run only those rows of the units
# Set MUTANT_ROWS to unit or top to run only the rows whose test is a unit test or a top-level test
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

# Select the rows of the units
rows=$build/rows.tsv
: >"$rows"
grep -v -e "^#" -e "^id" "$table" | while IFS=$'\t' read -r id unit class file line old new test; do
  if [ -n "${MUTANT_IDS:-}" ] && ! grep -qw -- "$id" <<<"$MUTANT_IDS"; then
    continue
  fi
  for wanted in "${units[@]}"; do
    if [ "$unit" = "$wanted" ]; then
      printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test" >>"$rows"
    fi
  done
done

# Split the rows that rebuild the top-level testbench from the unit rows
top_rows=$build/rows_top.tsv
unit_rows=$build/rows_unit.tsv
case "${MUTANT_ROWS:-all}" in
  all | top) awk -F'\t' '$6 ~ /^top:/' "$rows" >"$top_rows" ;;
  unit) : >"$top_rows" ;;
  *)
    echo "mutants: FAIL: MUTANT_ROWS must be all, unit or top, not '$MUTANT_ROWS'"
    exit 1
    ;;
esac
case "${MUTANT_ROWS:-all}" in
  all | unit) awk -F'\t' '$6 !~ /^top:/' "$rows" >"$unit_rows" ;;
  top) : >"$unit_rows" ;;
esac
cat "$top_rows" "$unit_rows" >"$rows"
count=$(wc -l <"$rows")
top_jobs=${MUTANT_TOP_JOBS:-2}
build_jobs=$((jobs / top_jobs))
[ "$build_jobs" -ge 1 ] || build_jobs=1
echo "mutants: $count ${MUTANT_ROWS:-all} rows of ${units[*]}${MUTANT_IDS:+ (only $MUTANT_IDS)} with $jobs jobs (deliberate test bugs, applied to copies)"

# Run the rows in parallel
# A top-level build peaks near 18 GB in Verilator, so at most top_jobs of them run at once, beside
# the unit rows, and they verilate one at a time.
results=$build/results.txt
: >"$results"
run_rows() {
  local list=$1 parallel=$2
  local lines
  lines=$(wc -l <"$list")
  [ "$lines" -gt 0 ] || return 0
  seq 1 "$lines" | xargs -P "$parallel" -I{} bash "$root/dv/mutants/run_one.sh" "$root" "$build" "$list" {} |
    tee -a "$results"
}
(
  export JOBS=$build_jobs
  export TB_VERILATE_LOCK=${TB_VERILATE_LOCK:-$build/verilate.lock}
  run_rows "$top_rows" "$top_jobs"
) &
top_pid=$!
run_rows "$unit_rows" "$jobs"
wait "$top_pid"

# Judge: every row killed, waived in waivers.txt (at most two) or proved equivalent in equivalent.txt
waived=$(grep -v '^\s*#' "$root/dv/mutants/waivers.txt" "$root/dv/mutants/equivalent.txt" | cut -d: -f2- | awk 'NF {print $1}')
bad=0
while read -r id verdict rest; do
  if [ "$verdict" != "KILLED" ]; then
    if grep -qx "$id" <<<"$waived"; then
      echo "mutants: $id $verdict is waived or proved equivalent"
    else
      bad=$((bad + 1))
    fi
  fi
done <"$results"
total=$(wc -l <"$results")
killed=$(grep -c ' KILLED ' "$results")
echo "mutants: $killed of $total killed, $bad unresolved"
[ "$count" -gt 0 ] && [ "$total" -eq "$count" ] && [ "$bad" -eq 0 ]
