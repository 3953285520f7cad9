#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the table
#   draw.sh UNIT KIND TEST SEED FILE...
# KIND is control (a line of an if, case, state, valid or ready term) or data.
set -euo pipefail
unit=$1 kind=$2 test=$3 seed=$4
shift 4
table=$(dirname "$0")/mutants.tsv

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

# Draw one line with a seeded shuf
pick=$(shuf -n 1 --random-source=<(yes "$seed") <<< "$candidates")
file=${pick%%:*}
rest=${pick#*:}
line=${rest%%:*}
old=${rest#*:}

# Apply the first operator that occurs on the line
for op in "${ops[@]}"; do
  from=${op%%@*} to=${op#*@}
  if [[ "$old" == *"$from"* ]]; then
    new=${old/"$from"/"$to"}
    id=$(( $(grep -c -v '^#' "$table" || true) + 1 ))
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$file" "$line" "$test" "$old" "$new" >> "$table"
    echo "draw: M$id $file:$line"
    exit 0
  fi
done
echo "draw: no operator applies to $file:$line"
exit 1
