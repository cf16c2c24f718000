#!/bin/bash
# SymbiYosys proofs at reduced sizes

set -u

build=${1:-./build/formal}
here=$(cd "$(dirname "$0")" && pwd)
jobs=${FORMAL_JOBS:-2}

# Check the tools
for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: FAIL ($tool not found)"
    exit 1
  fi
done
mkdir -p "$build"
build=$(cd "$build" && pwd)

failed=0
started=$(date +%s)
for proof in "$here"/*.sby; do
  name=$(basename "$proof" .sby)
  tasks=$(sby --dumptasks "$proof" 2> /dev/null)
  if [ -z "$tasks" ]; then
    echo "formal $name: FAIL (no tasks in $proof)"
    failed=1
    continue
  fi
  echo "formal $name: proving $(echo $tasks)"

  # Run every task of the file, two at a time
  (cd "$here" && sby -f -j "$jobs" --prefix "$build/$name" "$proof" > "$build/$name.log" 2>&1)

  # Accept only a finished proof of each task
  for task in $tasks; do
    folder=$build/${name}_$task
    status=$(head -n 1 "$folder/status" 2> /dev/null | cut -d' ' -f1)
    seconds=$(grep -o 'Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* ([0-9]*)' "$folder/logfile.txt" 2> /dev/null \
      | grep -o '([0-9]*)' | tr -d '()')
    depth=$(grep -E '^depth ' "$folder/config.sby" 2> /dev/null | cut -d' ' -f2)
    if [ "$status" = PASS ] && grep -q 'successful proof by k-induction' "$folder/logfile.txt"; then
      echo "formal ${name}_$task: PASS (k-induction at depth $depth, ${seconds}s)"
    else
      reason=$(grep -m 1 -E 'failed assertion|DONE' "$folder/logfile.txt" 2> /dev/null | sed 's/^SBY [0-9:]* //')
      echo "formal ${name}_$task: FAIL (${status:-no status}, ${reason:-see $build/$name.log})"
      failed=1
    fi
  done
done

echo "formal: $(($(date +%s) - started))s in all"
if [ "$failed" -ne 0 ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: PASS"
