#!/usr/bin/env bash
# Table of the synthesis results: report.sh <synthesis dir> <unit>...
set -u
dir=$1
shift
status=0

printf '%-22s %9s %6s %10s %11s %10s %12s %9s  %s\n' unit cells macros "area um2" "unbuffered" "slack ps" "tns ps" failing "worst path"
for unit in "$@"; do
  out=$dir/$unit
  rpt=$out/timing.rpt
  if [ ! -f "$out/done" ] || [ ! -f "$rpt" ] || ! grep -q '^== after repair' "$rpt" \
      || [ "$(grep -c '^worst slack max' "$rpt")" -ne 2 ] || [ "$(grep -c '^tns max' "$rpt")" -ne 2 ]; then
    printf '%-22s %s\n' "$unit" "not finished"
    status=1
    continue
  fi
  macros=$(grep -c . "$out/macros.txt")
  # OpenROAD counts the black boxes' abstract area, which is not real
  macro_area=$(awk '/^  SIZE / { sum += $2 * $4 } END { print sum + 0 }' "$out/macros.lef")

  # Figures after buffering and sizing, and the slack before it
  before=$(awk '/^worst slack max/ { print $4; exit }' "$rpt")
  read -r cells area slack tns <<< "$(awk '
    /^== after repair/ { after = 1 }
    after && /^instances/ { cells = $2 }
    after && /^Design area/ { area = $3 }
    after && /^worst slack max/ { slack = $4 }
    after && /^tns max/ { tns = $3 }
    END { print cells, area, slack, tns }' "$rpt")"
  area=$((area - macro_area))

  # Failing endpoints are listed one a line after the end-point header
  failing=$(awk '
    /^== after repair/ { after = 1 }
    after && /^Endpoint +Required/ { list = 1; next }
    list && /\(VIOLATED\)/ { count++ }
    END { print count + 0 }' "$rpt")

  # The register-to-register or port path with the smallest slack
  path=$(awk '
    /^== after repair/ { after = 1 }
    after && /^Startpoint:/ { start = $2 }
    after && /^Endpoint:/ { end = $2 }
    after && /^Path Group:/ { group = $3 }
    after && group == "clk" && /slack \((MET|VIOLATED)\)/ { print start " -> " end; exit }' "$rpt")
  printf '%-22s %9s %6s %10s %11s %10s %12s %9s  %s\n' "$unit" "$cells" "$macros" "$area" "$before" "$slack" "$tns" "$failing" "$path"
  if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
    status=1
  fi
done
exit $status
