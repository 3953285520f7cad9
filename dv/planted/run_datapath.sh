#!/bin/bash
# Planted assertion bugs: copy the tree, apply one row's sed expression, build and run the row's
# unit test and expect its assertion to fail. Give row ids to run only those rows.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${PLANTED_DIR:-$root/build/planted_datapath}
table=$root/dv/planted/datapath.tsv
run_seconds=${PLANTED_SECONDS:-1200}
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
failed=0
total=0

while IFS=$'\t' read -r id test assertion file expression; do
  if [[ -z "$id" || "$id" == \#* ]]; then
    continue
  fi
  if [[ $# -gt 0 && " $* " != *" $id "* ]]; then
    continue
  fi
  total=$((total + 1))
  copy=$build/$id
  log=$copy/planted.log

  # Copy the tracked and new files of the tree
  rm -rf "$copy" && mkdir -p "$copy"
  (cd "$root" && git ls-files -co --exclude-standard -z | tar -cf - --null -T -) | tar -xf - -C "$copy"

  # Apply the bug to the copy only
  sed -i -e "$expression" "$copy/$file"
  if cmp -s "$root/$file" "$copy/$file"; then
    echo "planted: $id FAIL, the expression changes nothing in $file"
    failed=$((failed + 1))
    continue
  fi

  echo "planted: $id building $test"
  if ! make -C "$copy" --no-print-directory VJOBS=2 "build-$test" > "$log" 2>&1; then
    echo "planted: $id FAIL, the copy does not build (see $log)"
    failed=$((failed + 1))
    continue
  fi

  echo "planted: $id running $test"
  timeout "$run_seconds" make -C "$copy" --no-print-directory "run-$test" >> "$log" 2>&1
  if grep -q "Assertion failed in .*\.$assertion\b" "$log"; then
    echo "planted: $id caught by $assertion"
  else
    echo "planted: $id FAIL, $assertion did not fail (see $log)"
    failed=$((failed + 1))
  fi
done < "$table"

if [[ $total -eq 0 ]]; then
  echo "planted: no row selected"
  exit 1
fi
echo "planted: $((total - failed)) of $total caught"
[[ $failed -eq 0 ]]
