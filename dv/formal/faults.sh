#!/usr/bin/env bash
# Planted faults, one per property set, each in a copy of the tree
# Usage: dv/formal/faults.sh [set...]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
timeout_s=${FORMAL_TIMEOUT:-480}

# Set, file, text, replacement
faults=(
  "xbar|rtl/xbar/rz_xbar_req_bank.sv|assign commit_normal   = done_retry_i ? '0 : done_normal;|assign commit_normal   = done_normal;"
  "mshr|rtl/l2/rz_l2_mshr.sv|lookup_match[i] = valid_q[i] && (line_q[i] == lookup_line_i);|lookup_match[i] = valid_q[i] && filled_q[i] && (line_q[i] == lookup_line_i);"
  "tags|rtl/l2/rz_l2_tags.sv|assign tag_row_o[way] = tag_rdata[lookup_sub_q][way*TagBits+:TagBits];|assign tag_row_o[way] = tag_rdata[lookup_sub][way*TagBits+:TagBits];"
  "det|rtl/det/rz_scope_detector.sv|m_clear_q   <= d_done ? x_mask & ~fresh_q : '0;|m_clear_q   <= d_done ? x_mask : '0;"
  "mem|rtl/mem/rz_mem_wbq.sv|count_q <= count_q + CountW'(accept) - CountW'(w_last_fire);|count_q <= count_q + CountW'(accept) - CountW'(read_fire);"
  "walk|rtl/l2/rz_l2_walk.sv|(state_q == WalkPark)) ? (left_q|(state_q == WalkPark)) ? ((left_q & ~(L2Ways'(load_visit) << pick_way))"
)

status=0
for entry in "${faults[@]}"; do
  IFS='|' read -r set file text replacement <<< "$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $set "* ]]; then continue; fi
  work=$(mktemp -d /tmp/rz_formal_fault.XXXXXX)
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work" -xf -

  # The planted line must change, or the check proves nothing
  python3 -c 'import sys; p, a, b = sys.argv[1:]; s = open(p).read(); open(p, "w").write(s.replace(a, b, 1))' \
    "$work/$file" "$text" "$replacement"
  if cmp -s "$root/$file" "$work/$file"; then
    echo "FAIL fault $set: line not found in $file"
    status=1
    rm -rf "$work"
    continue
  fi

  # The same make rule as the product run, with its task, depth and limits
  start=$(date +%s)
  make -s -C "$work" "$work/build/formal/$set.result" FORMAL_TIMEOUT="$timeout_s" > /dev/null 2>&1
  result=$(cut -d' ' -f1 "$work/build/formal/$set/status" 2>/dev/null)
  step=$(grep -o 'failed assertion.* step [0-9]*' "$work/build/formal/$set.log" | head -1 | grep -o '[0-9]*$')
  if [ "$result" = FAIL ]; then
    echo "PASS fault $set: $file, proof failed at step ${step:-?} in $(($(date +%s) - start)) s"
    rm -rf "$work"
  else
    echo "FAIL fault $set: $file, proof gave ${result:-no result} (see $work/build/formal/$set.log)"
    status=1
  fi
done
exit $status
