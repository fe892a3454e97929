#!/usr/bin/env bash
# Apply one mutant from the table to a copy of the tree and run its test.
# Usage: dv/mutants/run.sh ID [TARGET]. Prints killed, survived, not built,
# timeout or line gone, and exits 0 only for killed.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
limit=${MUTANT_TIMEOUT:-1800}
id=$1

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
if [ -z "$row" ]; then
  echo "$id not in $table"
  exit 2
fi
IFS=$'\t' read -r _ unit file line old new operator test <<< "$row"
target=${2:-$test}

# Fresh copy of the product files, without builds or history
work=$root/build/mutants/$id
rm -rf "$work"
mkdir -p "$work"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work" -xf -

current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//')
if [ "$current" != "$old" ]; then
  echo "$id line gone"
  exit 3
fi
LINE=$line NEW=$new perl -i -pe 'if ($. == $ENV{LINE}) { /^(\s*)/; $_ = "$1$ENV{NEW}\n" }' "$work/$file"

# A build error is not a kill, so compiler and Verilator errors are told apart
# from failing tests by their messages.
timeout "$limit" make -C "$work" --no-print-directory "$target" > "$work/run.log" 2>&1
status=$?
if [ $status -eq 124 ]; then
  result="timeout"
elif cat "$work/run.log" $(find "$work/build" -name 'build*.log' 2>/dev/null) |
    grep -qE '%Error(-[A-Z0-9]+)?: .*:[0-9]+:[0-9]+:|Exiting due to|error:|build failed|No rule to make'; then
  result="not built"
elif [ $status -ne 0 ]; then
  result="killed"
else
  result="survived"
fi
echo "$id $unit $file:$line $operator $target: $result"
[ "$result" = killed ]
