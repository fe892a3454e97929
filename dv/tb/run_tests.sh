#!/usr/bin/env bash
# Runs a test list on built testbenches: run_tests.sh <list> <build dir> <config>...
set -u

list=$1
build=$2
shift 2
jobs=${TB_PARALLEL:-2}
limit=${TB_TIMEOUT:-1800}

pass=0
fail=0
known=0
run_dir=$(mktemp -d)
trap 'rm -rf "$run_dir"' EXIT

# Start every run, at most $jobs at a time
index=0
for config in "$@"; do
  while read -r name test seed configs status args; do
    [[ -z "${name:-}" || "$name" == \#* ]] && continue
    [[ ",$configs," == *",$config,"* ]] || continue
    mkdir -p "$build/$config/logs"
    log="$build/$config/logs/$name.log"
    plusargs=()
    [[ "$args" != "-" ]] && read -r -a plusargs <<< "$args"
    while (( $(jobs -rp | wc -l) >= jobs )); do wait -n; done
    (
      timeout "$limit" "$build/$config/Vrz_tb_top" "+test=$test" "+seed=$seed" \
        "+verilator+rand+reset+2" "+verilator+seed+$seed" "${plusargs[@]}" > "$log" 2>&1
      echo $? > "$run_dir/$index.rc"
    ) &
    echo "$name.$config $status $log" > "$run_dir/$index.id"
    index=$((index + 1))
  done < "$list"
done
wait

# Report in list order
for ((i = 0; i < index; i++)); do
  read -r label status log < "$run_dir/$i.id"
  rc=$(cat "$run_dir/$i.rc")
  if [[ "$rc" == 0 ]] && grep -q "^TEST PASSED" "$log"; then
    echo "PASS $label"
    pass=$((pass + 1))
  elif [[ "$status" == known ]]; then
    echo "KNOWN $label ($log)"
    known=$((known + 1))
  else
    echo "FAIL $label ($log)"
    fail=$((fail + 1))
  fi
done

echo "known issues: $known failed as expected"
echo "$pass passed, $fail failed"
(( fail == 0 ))
