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
task_limit=${FORMAL_TASK_TIMEOUT:-900}

# List every task of every file
list=$build/tasks.txt
: > "$list"
for proof in "$here"/*.sby; do
  name=$(basename "$proof" .sby)
  tasks=$(sby --dumptasks "$proof" 2> /dev/null)
  if [ -z "$tasks" ]; then
    echo "formal $name: FAIL (no tasks in $proof)"
    failed=1
    continue
  fi
  echo "formal $name: proving $(echo $tasks)"
  for task in $tasks; do
    echo "$name $task" >> "$list"
  done
done

# Run each task in its own sby call and folder under a time limit, so that no task waits on another
export here build task_limit
xargs -P "$jobs" -L 1 sh -c 'mkdir -p "$build/$0-$1" && cd "$here" && timeout "$task_limit" \
  sby -f --prefix "$build/$0-$1/$0" "$0.sby" "$1" > "$build/$0_$1.log" 2>&1; echo $? > "$build/$0_$1.exit"' < "$list"

# Accept only a finished proof of each task
while read -r name task; do
  folder=$build/$name-$task/${name}_$task
  code=$(cat "$build/${name}_$task.exit" 2> /dev/null)
  status=$(head -n 1 "$folder/status" 2> /dev/null | cut -d' ' -f1)
  seconds=$(grep -o 'Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* ([0-9]*)' "$folder/logfile.txt" 2> /dev/null \
    | grep -o '([0-9]*)' | tr -d '()')
  depth=$(grep -E '^depth ' "$folder/config.sby" 2> /dev/null | cut -d' ' -f2)
  if [ "$code" = 124 ]; then
    echo "formal ${name}_$task: FAIL (no result after the ${task_limit}s limit)"
    failed=1
  elif [ "$code" = 0 ] && [ "$status" = PASS ] && grep -q 'successful proof by k-induction' "$folder/logfile.txt"; then
    echo "formal ${name}_$task: PASS (k-induction at depth $depth, ${seconds}s)"
  else
    reason=$(grep -m 1 -E 'failed assertion|DONE' "$folder/logfile.txt" 2> /dev/null | sed 's/^SBY [0-9:]* //')
    echo "formal ${name}_$task: FAIL (${status:-no status}, exit ${code:-none}, ${reason:-see $build/${name}_$task.log})"
    failed=1
  fi
done < "$list"

echo "formal: $(($(date +%s) - started))s in all"
if [ "$failed" -ne 0 ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: PASS"
