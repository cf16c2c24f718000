#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the table
# usage: draw.sh UNIT CONTROL_COUNT DATA_COUNT SEED TEST
# Set DRAW_LINES to a file of FILE:LINE entries to draw only from those lines
set -euo pipefail
cd "$(dirname "$0")/../.."
unit=$1
control_count=$2
data_count=$3
seed=$4
test_name=$5
table=dv/mutants/mutants.tsv
if [ -n "${DRAW_LINES:-}" ] && [ ! -r "$DRAW_LINES" ]; then
  echo "draw: cannot read DRAW_LINES file $DRAW_LINES" >&2
  exit 1
fi

# Operators in fixed order, old and new text separated by '#'
control_ops=(' == # != ' ' != # == ' ' && # || ' ' || # && ' ' < # <= ' ' > # >= ' ' >= # > ' "1'b1#1'b0" "1'b0#1'b1" '(!#(')
data_ops=(' + # - ' ' - # + ' ' ^ # | ' ' & # | ' ' | # & ' '<< 1#<< 2' "'1;#'0;")

# Find the first operator of a list that a line holds
fault_of() {
  local text=$1
  local -n list=$2
  for op in "${list[@]}"; do
    if [[ "$text" == *"${op%%#*}"* ]]; then
      printf '%s\n' "$op"
      return
    fi
  done
}

# List statement lines of the unit's design files that hold an operator of the list
candidates() {
  for file in rtl/"$unit"/*.sv; do
    case "$file" in *_checker.sv | *_pkg.sv) continue ;; esac
    grep -n '' "$file" | while IFS= read -r entry; do
      number=${entry%%:*}
      text=${entry#*:}
      trimmed=${text#"${text%%[![:space:]]*}"}
      case "$trimmed" in
        //* | localparam* | parameter* | input* | output* | logic* | typedef* | module* | import* | .* | assert* | cover* | for*) continue ;;
      esac
      # Skip widths in replications, whose faults do not build
      if [[ "$text" == *"<="*"<="* || "$text" == *"{{("* ]]; then
        continue
      fi
      if [ -n "$(fault_of "$text" "$1")" ]; then
        echo "$file:$number"
      fi
    done
  done
}

# Keep the candidates named in DRAW_LINES, when it is set
restrict() {
  if [ -n "${DRAW_LINES:-}" ]; then
    grep -F -x -f <(grep -v '^#' "$DRAW_LINES") || true
  else
    cat
  fi
}

[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' >"$table"

# Append one class of rows
draw() {
  local class=$1 count=$2 list=$3
  local next
  if [ "$count" -eq 0 ]; then
    return 0
  fi
  next=$(($(grep -o -E '\bm[0-9]+' "$table" | tr -d m | sort -n | tail -n 1) + 1))
  candidates "$list" | restrict | shuf -n "$count" --random-source=<(yes "$seed-$class") | sort -t: -k1,1 -k2,2n |
    while IFS=: read -r file number; do
      text=$(sed -n "${number}p" "$file")
      op=$(fault_of "$text" "$list")
      mutated=${text/"${op%%#*}"/"${op#*#}"}
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "m$next" "$unit" "$class" "$file" "$number" "$text" "$mutated" "$test_name"
      next=$((next + 1))
    done >>"$table"
}

echo "draw: $unit control=$control_count data=$data_count seed=$seed${DRAW_LINES:+ lines=$DRAW_LINES}"
draw control "$control_count" control_ops
draw data "$data_count" data_ops
