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
started=$(date +%s)

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
if [ -z "$row" ]; then
  echo "$id not in $table"
  exit 2
fi
IFS=$'\t' read -r _ unit file line old new operator test _ <<< "$row"
target=${2:-$test}

# Fresh copy of the product files, without builds or history
work=$root/build/mutants/$id
rm -rf "$work"
mkdir -p "$work"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work" -xf -

# A line that moved since the draw is found again by its text, as long as
# that text is unique in the file.
current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//')
if [ "$current" != "$old" ]; then
  matches=$(OLD=$old awk '{ text = $0; sub(/^[ \t]+/, "", text) } text == ENVIRON["OLD"] { print FNR }' "$work/$file")
  if [ "$(printf '%s\n' "$matches" | grep -c .)" -ne 1 ]; then
    echo "$id $unit $file:$line $operator $target: line gone"
    exit 3
  fi
  line=$matches
fi
LINE=$line NEW=$new perl -i -pe 'if ($. == $ENV{LINE}) { /^(\s*)/; $_ = "$1$ENV{NEW}\n" }' "$work/$file"

# A kill is a test that ran and failed, shown by a FAIL line that is not
# about a build log. Anything else that stops make is a harness or build error.
# The test field may carry make variables after the target name.
# The build uses the base tree's object cache, so it compiles only the C++
# that the fault changed. It must use the base build's options for that, so
# MUTANT_OPT (a VERILATOR_OPT of its own) costs a full compile.
# The L1 testbench has its own wall-clock limit per test, which would print a
# FAIL line, so it is turned off here and only the limit above applies.
# The bank testbench's compile takes a few GB, so at most MUTANT_L2_SLOTS
# bank rows build at once to stay inside the machine's memory. A slot is held
# until this script exits.
if [ "$unit" = l2 ]; then
  slots=${MUTANT_L2_SLOTS:-3}
  held=0
  while [ $held = 0 ]; do
    for ((slot = 0; slot < slots; slot++)); do
      exec {lock}> "$root/build/mutants/l2.slot$slot"
      if flock -n "$lock"; then
        held=1
        break
      fi
      exec {lock}>&-
    done
    [ $held = 1 ] || sleep 2
  done
fi

options=(L1_TIMEOUT=0 OBJ_CACHE="$root/build/objcache")
[ -n "${MUTANT_OPT:-}" ] && options+=(VERILATOR_OPT="$MUTANT_OPT")
# shellcheck disable=SC2086
timeout "$limit" make -C "$work" --no-print-directory $target "${options[@]}" > "$work/run.log" 2>&1
status=$?
if [ $status -eq 124 ]; then
  result="timeout"
elif grep -E '^FAIL ' "$work/run.log" | grep -qvE 'build\.log|build failed|target missing'; then
  result="killed"
elif [ $status -ne 0 ]; then
  result="not built"
else
  result="survived"
fi
echo "$id $unit $file:$line $operator $target: $result in $(($(date +%s) - started)) s"
[ "$result" = killed ]
