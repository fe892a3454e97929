#!/usr/bin/env bash
# Table of the synthesis results: report.sh <synthesis dir> <unit>...
set -u
dir=$1
shift
status=0

printf '%-12s %8s %7s %12s %10s  %s\n' unit cells macros "area um2" "slack ps" "worst path"
for unit in "$@"; do
  out=$dir/$unit
  if [ ! -f "$out/done" ] || [ ! -f "$out/timing.rpt" ] || ! grep -q '^worst slack max' "$out/timing.rpt"; then
    printf '%-12s %s\n' "$unit" "not finished"
    status=1
    continue
  fi
  cells=$(awk '$NF == "cells" { print $1; exit }' "$out/stat.txt")
  area=$(awk '/Chip area for module/ { print $NF; exit }' "$out/stat.txt")
  macros=$(grep -c . "$out/macros.txt")
  slack=$(awk '/^worst slack max/ { print $4 }' "$out/timing.rpt")

  # The path with the smallest slack among the reported groups
  path=$(awk '
    /^Startpoint:/ { start = $2 }
    /^Endpoint:/ { end = $2 }
    /slack \((MET|VIOLATED)\)/ { if (worst == "" || $1 < worst) { worst = $1; text = start " -> " end } }
    END { print text }' "$out/timing.rpt")
  printf '%-12s %8s %7s %12.1f %10s  %s\n' "$unit" "$cells" "$macros" "$area" "$slack" "$path"
done
exit $status
