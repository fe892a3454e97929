#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original with eqy.
# Usage: dv/mutants/equiv.sh ID TOP. TOP is the module compared, the one that
# holds the mutant's line or one above it. Prints equivalent, different or
# undecided, and exits 0 only for equivalent.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
limit=${EQUIV_TIMEOUT:-1200}
id=$1
top=$2
started=$(date +%s)

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "$id not in $table"
  exit 2
fi
IFS=$'\t' read -r _ unit file line old new _ <<< "$row"

# Mutant copy of the RTL only
work=$root/build/equiv/$id
rm -rf "$work"
mkdir -p "$work/gate"
cp -r rtl "$work/gate/"
current=$(sed -n "${line}p" "$work/gate/$file" | sed 's/^[[:space:]]*//')
if [ "$current" != "$old" ]; then
  echo "$id $file:$line: line gone"
  exit 3
fi
LINE=$line NEW=$new perl -i -pe 'if ($. == $ENV{LINE}) { /^(\s*)/; $_ = "$1$ENV{NEW}\n" }' "$work/gate/$file"

# Every common file and the unit's list. The L2 bank holds the detector.
sources() {
  local base=$1 list
  printf '%s ' "$base"/rtl/common/*.sv
  for list in "rtl/$unit/rz_$unit.f" $([ "$unit" = l2 ] && echo rtl/det/rz_det.f); do
    sed "s|^|$base/|" "$list" | tr '\n' ' '
  done
}

cat > "$work/$id.eqy" <<EQY
[gold]
read_slang $(sources "$root") --top $top
prep -top $top
memory_map
opt_clean

[gate]
read_slang $(sources "$work/gate") --top $top
prep -top $top
memory_map
opt_clean

[strategy sat]
use sat
depth 10
EQY

timeout "$limit" eqy -j "${EQUIV_JOBS:-2}" -f -d "$work/run" "$work/$id.eqy" > "$work/eqy.log" 2>&1
status=$?
if [ $status -eq 124 ]; then
  result="undecided (over $limit s)"
elif [ $status -eq 0 ] && grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
  result="equivalent"
elif grep -q 'Failed to prove equivalence' "$work/eqy.log"; then
  result="different"
else
  result="undecided (see $work/eqy.log)"
fi
echo "$id $unit $file:$line eqy on $top: $result in $(($(date +%s) - started)) s"
[ "$result" = equivalent ]
