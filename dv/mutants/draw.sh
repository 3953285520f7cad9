#!/usr/bin/env bash
# Draw mutant lines and append them to the table
#   draw.sh [-n COUNT] UNIT KIND TEST SEED FILE...
#   draw.sh -w WEIGHTS SEED
# KIND is control (a line of an if, case, state, valid or ready term) or data. TEST is the
# comma-separated list of tests that must catch the rows. A weights file holds one line per unit
# and kind: UNIT KIND COUNT TEST FILE..., and each line draws its COUNT rows with its own seed.
set -euo pipefail
here=$(dirname "$0")
table=$here/mutants.tsv

# Run every line of a weights file
if [ "${1:-}" = -w ]; then
  weights=$2 seed=$3
  grep -v -E '^\s*(#|$)' "$weights" | while read -r unit kind count test files; do
    # shellcheck disable=SC2086
    "$0" -n "$count" "$unit" "$kind" "$test" "$seed-$unit-$kind" $files
  done
  exit 0
fi

count=1
if [ "${1:-}" = -n ]; then
  count=$2
  shift 2
fi
unit=$1 kind=$2 test=$3 seed=$4
shift 4

# Fixed operator list, tried in this order on the drawn line
ops=('==@!=' '!=@==' '&&@||' '||@&&' ' + @ - ' ' - @ + ' "1'b1@1'b0" "1'b0@1'b1" ' >= @ > ' ' < @ <= ' ' & @ | ' '~@')

# List candidate lines: logic only, outside checker blocks, no comments, declarations or assertions
candidates=$(for f in "$@"; do
  awk '/`ifndef SYNTHESIS/ {skip = 1} !skip {printf "%d:%s\n", NR, $0} /`endif/ {skip = 0}' "$f" |
    grep -E '(==|!=|&&|\|\||[^<] [+-] |1.b[01]| >= | < | & |~)' |
    grep -v -E '^\s*[0-9]+:\s*(//|assert|a_|c_|localparam|parameter|typedef|input|output|logic)' |
    grep -v -E 'assert property|\$fatal|\$error' |
    sed "s|^|$f:|"
done)
if [ "$kind" = control ]; then
  candidates=$(grep -E '(if \(|case|state|valid|ready|_nxt = .*(==|!=|&&|\|\|))' <<< "$candidates" || true)
fi
[ -n "$candidates" ] || { echo "draw: no candidate line for $unit"; exit 1; }

# Shuffle the lines with a seeded shuf and take the first COUNT that an operator applies to
# and that no earlier row holds
drawn=0
while IFS= read -r pick; do
  [ "$drawn" -lt "$count" ] || break
  file=${pick%%:*}
  rest=${pick#*:}
  line=${rest%%:*}
  old=${rest#*:}
  if awk -F '\t' -v f="$file" -v l="$line" '!/^#/ && $4 == f && $5 == l {found = 1} END {exit !found}' "$table"; then
    echo "draw: $file:$line is already a row, skipped"
    continue
  fi

  # Apply the first operator that occurs on the line
  for op in "${ops[@]}"; do
    from=${op%%@*} to=${op#*@}
    if [[ "$old" == *"$from"* ]]; then
      new=${old/"$from"/"$to"}
      id=$(( $(grep -c -v '^#' "$table" || true) + 1 ))
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" "$test" "$old" "$new" >> "$table"
      echo "draw: M$id $file:$line"
      drawn=$((drawn + 1))
      break
    fi
  done
done < <(shuf --random-source=<(yes "$seed") <<< "$candidates")
[ "$drawn" -eq "$count" ] || { echo "draw: only $drawn of $count rows for $unit $kind"; exit 1; }
