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
# At most eight jobs unless set, because each job's unit build holds about 400 MB of disk
cores=$(nproc)
jobs=${MUTANT_JOBS:-$((cores < 8 ? cores : 8))}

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

# Start the longest unit rows first
# A waived or equivalent row runs its whole unit test. The other rows stop at their first failure,
# and their unit tests are ranked by the time that one such row takes.
waived=$(grep -v '^\s*#' "$root/dv/mutants/waivers.txt" "$root/dv/mutants/equivalent.txt" | cut -d: -f2- | awk 'NF {print $1}')
ranked_tests="ioamo trk sf rx snp csr mem common"
awk -F'\t' -v full="$(tr '\n' ' ' <<<"$waived")" -v ranked="$ranked_tests" '
  BEGIN {
    count = split(full, ids, " ")
    for (i = 1; i <= count; i++) whole[ids[i]] = 1
    count = split(ranked, tests, " ")
    for (i = 1; i <= count; i++) rank["unit:" tests[i]] = i
  }
  { print (($1 in whole) ? 0 : (($6 in rank) ? rank[$6] : count + 1)) "\t" $0 }' "$unit_rows" |
  sort -s -n -k1,1 | cut -f2- >"$unit_rows.sorted"
mv "$unit_rows.sorted" "$unit_rows"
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

# Run the unit rows in job slots that keep to one unit test
# Verilator writes the source paths into its output, so a slot that stays with one unit test gets the
# most from the compiler cache. A free slot takes the next row of its own unit test, else the first
# row of a unit test that no slot has started, else the first row left.
run_unit_rows() {
  local list=$1 parallel=$2
  local queue=$build/queue.tsv started=$build/started.txt
  if ! command -v flock >/dev/null; then
    echo "mutants: FAIL: flock is not on PATH"
    return 1
  fi
  awk -F'\t' '{print NR "\t" $6}' "$list" >"$queue"
  : >"$started"
  local slot workers=()
  for slot in $(seq 0 $((parallel - 1))); do
    (
      own=
      exec {lock}>"$queue.lock"
      while :; do
        flock "$lock"
        row=$(awk -F'\t' -v own="$own" '$2 == own {print; exit}' "$queue")
        [ -n "$row" ] || row=$(awk -F'\t' 'NR == FNR {seen[$1]; next} !($2 in seen) {print; exit}' "$started" "$queue")
        [ -n "$row" ] || row=$(head -n 1 "$queue")
        if [ -n "$row" ]; then
          grep -vxF -- "$row" "$queue" >"$queue.new"
          mv "$queue.new" "$queue"
          own=${row#*$'\t'}
          echo "$own" >>"$started"
        fi
        flock -u "$lock"
        [ -n "$row" ] || break
        MUTANT_SLOT=$slot bash "$root/dv/mutants/run_one.sh" "$root" "$build" "$list" "${row%%$'\t'*}" |
          tee -a "$results"
      done
    ) &
    workers+=($!)
  done
  wait "${workers[@]}"
}
(
  export JOBS=$build_jobs
  export TB_VERILATE_LOCK=${TB_VERILATE_LOCK:-$build/verilate.lock}
  run_rows "$top_rows" "$top_jobs"
) &
top_pid=$!
run_unit_rows "$unit_rows" "$jobs"
wait "$top_pid"

# Judge: every row killed, waived in waivers.txt (at most two) or proved equivalent in equivalent.txt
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
