#!/usr/bin/env bash
# Run one test of the list on a built testbench: run_tests.sh <list> <build dir> <config> <name>
set -u

list=$1
build=$2
config=$3
want=$4
limit=${TB_TIMEOUT:-1800}

while read -r name test seed configs status args; do
  [[ -z "${name:-}" || "$name" == \#* || "$name" != "$want" ]] && continue
  [[ ",$configs," == *",$config,"* ]] || continue
  mkdir -p "$build/$config/logs"
  log="$build/$config/logs/$name.log"
  plusargs=()
  [[ "$args" != "-" ]] && read -r -a plusargs <<< "$args"

  timeout "$limit" "$build/$config/Vrz_tb_top" "+test=$test" "+seed=$seed" \
    "+verilator+rand+reset+2" "+verilator+seed+$seed" "${plusargs[@]}" > "$log" 2>&1
  rc=$?

  if [[ "$rc" == 0 ]] && grep -q "^TEST PASSED" "$log"; then
    echo "PASS $name.$config"
    exit 0
  elif [[ "$status" == known ]]; then
    echo "KNOWN $name.$config ($log)"
    exit 0
  else
    echo "FAIL $name.$config ($log)"
    exit 1
  fi
done < "$list"

echo "FAIL $want.$config (not in $list for this configuration)"
exit 1
