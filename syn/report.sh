#!/usr/bin/env bash
# Tables of the synthesis results: report.sh <synthesis dir> <unit>...
set -u
dir=$1
shift
status=0

# Figures of one section of a timing report: cells, area, black boxes,
# worst slack, total negative slack, failing endpoints
section() {
  awk -v title="$2" '
    /^== / { inside = ($0 == "== " title) }
    inside && /^instances/ { cells = $2 }
    inside && /^cell area/ { area = $3; boxes = $6 }
    inside && /^worst slack max/ { slack = $4 }
    inside && /^tns max/ { tns = $3 }
    inside && /^failing/ { failing = $2 }
    END { if (slack != "") print cells, area, boxes, slack, tns, failing }' "$1"
}

echo "Timing runs"
printf '%-18s %-18s %9s %6s %9s %10s %10s %12s %8s %10s %12s %8s %7s %7s  %s\n' unit run cells boxes "area um2" \
  "placed ps" "sized ps" "sized tns" "sized" "slack ps" "tns ps" failing "peak GB" minutes "worst path"
for unit in "$@"; do
  out=$dir/$unit
  if [ ! -s "$out/runs.txt" ]; then
    printf '%-18s %s\n' "$unit" "not finished (no timing run started)"
    status=1
    continue
  fi
  while read -r run; do
    if [ "$run" = "$unit" ]; then rpt=$out/timing.rpt; else rpt=$out/timing_$run.rpt; fi
    placed=$(section "$rpt" placed)
    sized=$(section "$rpt" sized)
    final=$(section "$rpt" "after repair")
    read -r peak minutes <<< "$(awk -v step="timing_$run" '
      $1 == step { printf "%.1f %.0f", $3 / 1048576, $2 / 60 }' "$out/usage.txt")"
    if [ -z "$sized" ]; then
      printf '%-18s %-18s %s\n' "$unit" "$run" "not finished (no figures after repair_design)"
      status=1
      continue
    fi
    read -r cells area boxes sized_slack sized_tns sized_failing <<< "$sized"
    if [ -n "$final" ] && grep -q '^== failing endpoints' "$rpt"; then
      read -r cells area boxes slack tns failing <<< "$final"
      path=$(awk '/^worst path / { sub(/^worst path /, ""); print; exit }' "$rpt")
      state=final
    else
      slack="-"; tns="-"; failing="-"
      path="$(awk '/^sized worst path / { sub(/^sized worst path /, ""); print; exit }' "$rpt") (repair_timing not finished)"
      state=sized
      status=1
    fi
    printf '%-18s %-18s %9s %6s %9s %10s %10s %12s %8s %10s %12s %8s %7s %7s  %s\n' "$unit" "$run" "$cells" "$boxes" \
      "$area" "$(cut -d' ' -f4 <<< "$placed")" "$sized_slack" "$sized_tns" "$sized_failing" "$slack" "$tns" \
      "$failing" "${peak:--}" "${minutes:--}" "$path"
    if [ "$state" = final ] && awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
      status=1
    fi

    # Port and part pin groups over their budget
    if [ "$state" = final ]; then
      awk '/^(port|pin) / && $5 != "none" && $5 < 0 { printf "    %s\n", $0 }' "$rpt"
    else
      awk '/^sized (port|pin) / && $6 != "none" && $6 < 0 { sub(/^sized /, ""); printf "    %s\n", $0 }' "$rpt"
    fi
  done < "$out/runs.txt"
done

echo
echo "Cells after Yosys"
printf '%-18s %-22s %9s %9s %10s\n' unit part instances cells total
for unit in "$@"; do
  out=$dir/$unit
  [ -s "$out/cells.txt" ] || { printf '%-18s %s\n' "$unit" "synthesis not finished"; continue; }
  glue=$(awk '/^=== design hierarchy ===/ { hierarchy = 1; next }
    hierarchy && /^ +[0-9]+ / { total = $1; exit }
    !first && /cells$/ { first = $1 }
    END { print (total != "" ? total : first) }' "$out/stat.txt")
  printf '%-18s %-22s %9s %9s %10s\n' "$unit" glue 1 "$glue" "$glue"
  while read -r part count cells; do
    printf '%-18s %-22s %9s %9s %10s\n' "$unit" "$part" "$count" "$cells" $((count * cells))
  done < "$out/parts.txt"
  printf '%-18s %-22s %9s %9s %10s\n' "$unit" all "" "" "$(awk '{ print $1 }' "$out/cells.txt")"
  awk -v unit="$unit" '
    $1 == "synthesis" { wall += $2 }
    $1 == "lock_wait" { wall -= $2 }
    $1 ~ /^(synth_|modules|rams)/ && $3 > peak { peak = $3 }
    END { printf "%-18s synthesis %.0f minutes, largest Yosys run %.1f GB\n", unit, wall / 60, peak / 1048576 }' "$out/usage.txt"
done
exit $status
