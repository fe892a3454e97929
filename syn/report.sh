#!/usr/bin/env bash
# Table of the synthesis results: report.sh <synthesis dir> <unit>...
set -u
dir=$1
shift
status=0

printf '%-12s %9s %6s %10s %10s %10s %12s %8s %7s %7s  %s\n' unit cells macros "area um2" "placed ps" "slack ps" \
  "tns ps" failing "peak GB" minutes "worst path"
for unit in "$@"; do
  out=$dir/$unit
  rpt=$out/timing.rpt
  usage=$out/usage.txt
  if [ ! -f "$out/done" ] || [ ! -f "$rpt" ] || [ ! -f "$usage" ] || ! grep -q '^== after repair' "$rpt" \
      || ! grep -q '^timing ' "$usage" || ! grep -q '^synthesis ' "$usage" \
      || [ "$(grep -c '^worst slack max' "$rpt")" -ne 2 ] || [ "$(grep -c '^tns max' "$rpt")" -ne 2 ] \
      || ! grep -q '^worst path ' "$rpt"; then
    printf '%-12s %s\n' "$unit" "not finished"
    status=1
    continue
  fi
  macros=$(grep -c . "$out/macros.txt")
  # OpenROAD counts the black boxes' abstract area, which is not real
  macro_area=$(awk '/^  SIZE / { sum += $2 * $4 } END { print sum + 0 }' "$out/macros.lef")

  # Figures after placement, and after buffering and sizing
  placed=$(awk '/^worst slack max/ { print $4; exit }' "$rpt")
  read -r cells area slack tns <<< "$(awk '
    /^== after repair/ { after = 1 }
    after && /^instances/ { cells = $2 }
    after && /^Design area/ { area = $3 }
    after && /^worst slack max/ { slack = $4 }
    after && /^tns max/ { tns = $3 }
    END { print cells, area, slack, tns }' "$rpt")"
  area=$(awk -v a="$area" -v m="$macro_area" 'BEGIN { printf "%d", a - m }')

  # Failing endpoints are listed one a line after each end-point header
  failing=$(awk '
    /^== after repair/ { after = 1 }
    after && /^Endpoint +Required/ { list = 1; next }
    list && /\(VIOLATED\)/ { count++ }
    END { print count + 0 }' "$rpt")
  path=$(awk '/^worst path / { sub(/^worst path /, ""); print; exit }' "$rpt")

  # Synthesis runs in parallel, so its time is the wall clock up to the
  # netlists less the wait for the lock, and the peak is the largest run.
  read -r peak minutes <<< "$(awk '
    $1 == "synthesis" { wall += $2; next }
    $1 == "lock_wait" { wall -= $2; next }
    $1 == "timing" { wall += $2 }
    $3 > peak { peak = $3 }
    END { printf "%.1f %.0f", peak / 1048576, wall / 60 }' "$usage")"
  for figure in "$cells" "$area" "$slack" "$tns" "$path"; do
    if [ -z "$figure" ]; then
      printf '%-12s %s\n' "$unit" "report lacks a figure"
      status=1
      continue 2
    fi
  done
  printf '%-12s %9s %6s %10s %10s %10s %12s %8s %7s %7s  %s\n' "$unit" "$cells" "$macros" "$area" "$placed" \
    "$slack" "$tns" "$failing" "$peak" "$minutes" "$path"
  if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    status=1
  fi
done
exit $status
