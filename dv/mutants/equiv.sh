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

# Modules named in EQUIV_BLACKBOX are kept as cells whose port directions
# come from their own RTL. These are RAM wrappers, or whole submodules that
# the mutant leaves alone. equiv_make pairs the gold and gate instance of each
# box by name and adds an $equiv cell on every input, so those inputs must
# still be proven and a mutant that changes what reaches a box is never
# hidden. Without the port directions equiv_make would set the box outputs to
# undef, which proves anything. The module that holds the mutant's line can
# never be boxed, and slang cannot box a module with a type parameter.
boxed=""
boxlib=""
merge=""
[ -n "${EQUIV_BLACKBOX:-}" ] && merge="
equiv_struct"
# equiv_induct has no model for a black box, so with EQUIV_BLACKBOX every
# match must already be proven by equiv_simple. EQUIV_SEQ shortens its look
# back, because at 5 steps it proved only about 20 bits a second on rz_l1.
# EQUIV_PROVE=induct skips equiv_simple and proves every match at once with
# equiv_induct over EQUIV_SEQ steps. A box or RAM cell that equiv_make paired
# then has one output shared by gold and gate, which the solver leaves free.
# That only allows more behaviour than the RAM has, so a proof still holds.
# EQUIV_SHORT=1 stops each cone of equiv_simple where it meets the other
# side's cone. That keeps the problems small on a whole bank, but a net the
# proof needs past such a point must then be left unmatched.
unknown=""
[ "${EQUIV_MEMORY:-map}" = cells ] && unknown=" -ignore-unknown-cells"
short=""
[ "${EQUIV_SHORT:-0}" = 1 ] && short=" -short"
simple="
equiv_simple$unknown$short -seq ${EQUIV_SEQ:-5}"
induct="equiv_induct$unknown -seq 5"
if [ "${EQUIV_PROVE:-simple}" = induct ]; then
  merge=""
  simple=""
  induct="equiv_induct -ignore-unknown-cells -seq ${EQUIV_SEQ:-1}"
fi
# Modules instantiated below a module, one per file as the house style has it
below() {
  local name child
  for name in $(grep -ohE '\brz_[a-z0-9_]+\b' "$(grep -l "^module $1\b" rtl/*/*.sv)" | sort -u); do
    child=$(grep -l "^module $name\b" rtl/*/*.sv 2>/dev/null | head -1)
    [ -n "$child" ] && [ "$name" != "$1" ] && echo "$name" && below "$name"
  done
}
mutated=$(basename "$file" .sv)
for module in ${EQUIV_BLACKBOX:-} ${EQUIV_HIERBOX:-}; do
  if [ "$module" = "$mutated" ] || below "$module" | grep -qx "$mutated"; then
    echo "$id: $module holds the mutant and cannot be boxed"
    exit 2
  fi
done

# EQUIV_HIERBOX boxes modules after elaboration instead. read_slang keeps the
# hierarchy, so every instance is a module of its own with its own port
# widths, and type parameters are no obstacle. The boxes are copied next to
# gold and gate for equiv_make.
hier=""
hierbox=""
hiercopy=""
if [ -n "${EQUIV_HIERBOX:-}" ]; then
  hier=" --keep-hierarchy"
  merge="
equiv_struct"
  hierbox="
hierarchy -top $top"
  for module in $EQUIV_HIERBOX; do
    hierbox="$hierbox
select -assert-any $module\$*
blackbox $module\$*"
  done
  hiercopy="
design -copy-from boxes =A:blackbox"
fi

for module in ${EQUIV_BLACKBOX:-}; do
  if [ "$module" = "$mutated" ] || below "$module" | grep -qx "$mutated"; then
    echo "$id: $module holds the mutant and cannot be boxed"
    exit 2
  fi
  boxed="$boxed --blackboxed-module $module"
  boxlib="$boxlib
read_slang $(sources "$root") --top $module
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
  # Large RAMs stay whole and are matched as cells when EQUIV_MEMORY=keep.
  # EQUIV_MEMORY=cells leaves the memory cells as read_slang made them,
  # without the memory passes that ran out of time on the L2 data array.
  map=memory_map
  [ "${EQUIV_MEMORY:-map}" = keep ] && map="memory -nomap"
  [ "${EQUIV_MEMORY:-map}" = cells ] && map="opt_clean"
  cat > "$work/$id.ys" <<YS
read_slang $(sources "$root") --top $top$boxed$hier$hierbox
prep -flatten -top $top
$map
rename $top gold
design -stash gold
read_slang $(sources "$work/gate") --top $top$boxed$hier$hierbox
prep -flatten -top $top
$map
rename $top gate
design -stash gate${hier:+
read_slang $(sources "$root") --top $top$hier$hierbox
design -stash boxes}
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate$boxlib$hiercopy
equiv_make -blacklist $work/unmatched.txt gold gate equiv
hierarchy -top equiv
async2sync$merge$simple
$induct
equiv_status -assert
YS
  timeout "$limit" yosys -q -l "$work/equiv.log" "$work/$id.ys" > /dev/null 2>&1
  status=$?
  proved='Equivalence successfully proven'
  # Only the final check refutes, equiv_simple prints its own count first
  refuted='Found [0-9]+ unproven [$]equiv cells in .equiv_status -assert.'
fi

# slang makes one box for every instance of a module, and hierarchy then cuts
# or pads the ports of instances with other widths, which drops RAM bits from
# the comparison.
if [ $status -eq 124 ]; then
  result="undecided (over $limit s)"
elif grep -q 'Resizing cell port' "$work/equiv.log"; then
  result="undecided (box ports resized, see $work/equiv.log)"
elif [ $status -eq 0 ] && grep -q "$proved" "$work/equiv.log"; then
  result="equivalent"
elif grep -qE "$refuted" "$work/equiv.log"; then
  result="different"
else
  result="undecided (see $work/equiv.log)"
fi
echo "$id $unit $file:$line ${EQUIV_TOOL:-yosys} on $top: $result in $(($(date +%s) - started)) s"
[ "$result" = equivalent ]
