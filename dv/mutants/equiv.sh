#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the original, by Yosys or eqy.
# Usage: dv/mutants/equiv.sh ID TOP [NET...]. TOP is the module compared, the
# one that holds the mutant's line or one above it. The NETs are internal
# signals that the mutant changes on purpose. They are left unmatched, so only
# the ports and the remaining state must agree. Prints equivalent, different
# or undecided, and exits 0 only for equivalent. A run out of time is
# undecided.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
limit=${EQUIV_TIMEOUT:-1200}
id=$1
top=$2
shift 2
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

printf '%s\n' "$@" > "$work/unmatched.txt"

# RAM wrappers named in EQUIV_BLACKBOX are kept as cells whose port
# directions come from their own RTL. equiv_struct merges a gold and a gate
# instance only once their inputs are matched, and those inputs must still be
# proven, so a mutant that changes what reaches a RAM is never hidden.
# Without the port directions equiv_make would set the RAM outputs to undef,
# which proves anything.
boxed=""
boxlib=""
merge=""
[ -n "${EQUIV_BLACKBOX:-}" ] && merge="
equiv_struct"
# equiv_induct has no model for a black box, so with EQUIV_BLACKBOX every
# match must already be proven by equiv_simple. EQUIV_SEQ shortens its look
# back, because at 5 steps it proved only about 20 bits a second on rz_l1.
simple="
equiv_simple -seq ${EQUIV_SEQ:-5}"
for module in ${EQUIV_BLACKBOX:-}; do
  boxed="$boxed --blackboxed-module $module"
  boxlib="$boxlib
read_slang $(grep -l "^module $module\b" rtl/*/*.sv) --top $module
blackbox $module
select -assert-any =$module/o:*"
done

# Both netlists are flattened and compared by Yosys's equivalence passes, the
# same ones eqy runs on each of its partitions. With EQUIV_TOOL=eqy the
# comparison goes through eqy instead, which took over 20 minutes just to
# partition the crossbar's response mux on a loaded machine.
if [ "${EQUIV_TOOL:-yosys}" = eqy ]; then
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
  timeout "$limit" eqy -j "${EQUIV_JOBS:-2}" -f -d "$work/run" "$work/$id.eqy" > "$work/equiv.log" 2>&1
  status=$?
  proved='Successfully proved designs equivalent'
  refuted='Failed to prove equivalence'
else
  # Large RAMs stay whole and are matched as cells when EQUIV_MEMORY=keep
  map=memory_map
  [ "${EQUIV_MEMORY:-map}" = keep ] && map="memory -nomap"
  cat > "$work/$id.ys" <<YS
read_slang $(sources "$root") --top $top$boxed
prep -flatten -top $top
$map
rename $top gold
design -stash gold
read_slang $(sources "$work/gate") --top $top$boxed
prep -flatten -top $top
$map
rename $top gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate$boxlib
equiv_make -blacklist $work/unmatched.txt gold gate equiv
hierarchy -top equiv
async2sync$merge$simple
equiv_induct -seq 5
equiv_status -assert
YS
  timeout "$limit" yosys -q -l "$work/equiv.log" "$work/$id.ys" > /dev/null 2>&1
  status=$?
  proved='Equivalence successfully proven'
  # Only the final check refutes, equiv_simple prints its own count first
  refuted='Found [0-9]+ unproven [$]equiv cells in .equiv_status -assert.'
fi

if [ $status -eq 124 ]; then
  result="undecided (over $limit s)"
elif [ $status -eq 0 ] && grep -q "$proved" "$work/equiv.log"; then
  result="equivalent"
elif grep -qE "$refuted" "$work/equiv.log"; then
  result="different"
else
  result="undecided (see $work/equiv.log)"
fi
echo "$id $unit $file:$line ${EQUIV_TOOL:-yosys} on $top: $result in $(($(date +%s) - started)) s"
[ "$result" = equivalent ]
