#!/usr/bin/env bash
# Synthesize one unit on ASAP7 and time it placed at 400 MHz: syn/synth.sh <unit> <output dir>
set -euo pipefail
unit=$1
out=$2
root=$(cd "$(dirname "$0")/.." && pwd)
rz_limit=${SYN_TIMEOUT:-3000}
source "$root/syn/flow.sh"
parts=${SYN_PARTS-${rz_unit_parts[$unit]:-}}
big_parts=${SYN_BIG_PARTS-${rz_unit_big_parts[$unit]:-}}
parallel=${SYN_JOBS:-2}
yosys_cap=${SYN_YOSYS_GB:-4}
openroad_cap=${SYN_OPENROAD_GB:-4}
big_lock=${SYN_BIG_LOCK:-}

# Parts timed in runs of their own, with the unit's glue timed around their
# budgets. The whole crossbar is over a million cells, more than one
# OpenROAD run here can buffer and place.
declare -A unit_timed_parts=(
  [rz_xbar]="rz_xbar_rsp_cu rz_xbar_req_bank"
)
timed_parts=${SYN_TIMED_PARTS-${unit_timed_parts[$unit]:-}}

mkdir -p "$out"
cd "$root"
: > "$out/usage.txt"
rz_libs
read_rtl="read_slang -f $root/rtl/rz_scc.f --top $unit --best-effort-hierarchy; hierarchy -top $unit"
rz_find_parts $parts $big_parts
rz_find_rams
ram_types=$(rz_ram_types rz_macro_)

# Each large RAM becomes a black box cell with the timing of the platform
# fakeram macros (clock to output 218 ps, setup and hold 50 ps).
index=0
{
  echo "library (rz_ram_blackbox) {"
  echo "  delay_model : table_lookup;"
  echo "  time_unit : \"1ps\";"
  echo "  voltage_unit : \"1V\";"
  echo "  current_unit : \"1mA\";"
  echo "  capacitive_load_unit (1,ff);"
  echo "  pulling_resistance_unit : \"1kohm\";"
  echo "  leakage_power_unit : \"1pW\";"
  echo "  nom_process : 1; nom_temperature : 100; nom_voltage : 0.63;"
  echo "  input_threshold_pct_rise : 50; input_threshold_pct_fall : 50;"
  echo "  output_threshold_pct_rise : 50; output_threshold_pct_fall : 50;"
  echo "  slew_lower_threshold_pct_rise : 20; slew_upper_threshold_pct_rise : 80;"
  echo "  slew_lower_threshold_pct_fall : 20; slew_upper_threshold_pct_fall : 80;"
  while read -r module size width; do
    cell=rz_macro_$index
    index=$((index + 1))
    abits=1
    while (( (1 << abits) < size )); do abits=$((abits + 1)); done
    case $module in
      rz_ram_sp*) inputs="req_i we_i"; buses="addr_i:$abits wdata_i:$width" ;;
      *) inputs="we_i re_i"; buses="waddr_i:$abits raddr_i:$abits wdata_i:$width" ;;
    esac
    echo "  cell ($cell) {"
    echo "    area : 0;"
    echo "    dont_touch : true;"
    echo "    dont_use : true;"
    echo "    type (${cell}_data) { base_type : array; data_type : bit; bit_width : $width; bit_from : $((width - 1)); bit_to : 0; downto : true; }"
    echo "    type (${cell}_addr) { base_type : array; data_type : bit; bit_width : $abits; bit_from : $((abits - 1)); bit_to : 0; downto : true; }"
    echo "    pin (clk_i) { direction : input; capacitance : 5; clock : true; }"
    for pin in $inputs $buses; do
      name=${pin%%:*}
      if [[ $pin == *:* ]]; then
        kind=data; [[ $name == *addr* ]] && kind=addr
        echo "    bus ($name) { bus_type : ${cell}_$kind; direction : input; capacitance : 5;"
      else
        echo "    pin ($name) { direction : input; capacitance : 5;"
      fi
      echo "      timing () { related_pin : clk_i; timing_type : setup_rising; rise_constraint (scalar) { values (\"50\"); } fall_constraint (scalar) { values (\"50\"); } }"
      echo "      timing () { related_pin : clk_i; timing_type : hold_rising; rise_constraint (scalar) { values (\"50\"); } fall_constraint (scalar) { values (\"50\"); } }"
      echo "    }"
    done
    echo "    bus (rdata_o) { bus_type : ${cell}_data; direction : output;"
    echo "      timing () { related_pin : clk_i; timing_type : rising_edge;"
    echo "        cell_rise (scalar) { values (\"218\"); } cell_fall (scalar) { values (\"218\"); }"
    echo "        rise_transition (scalar) { values (\"20\"); } fall_transition (scalar) { values (\"20\"); } }"
    echo "    }"
    echo "  }"
  done < "$out/macros.txt"
  echo "}"
} > "$out/macros.lib"

# OpenROAD needs an abstract for every black box. The pins sit in columns of
# a thousand on M4, because nothing is placed or routed here.
index=0
{
  echo "VERSION 5.8 ;"
  echo "BUSBITCHARS \"[]\" ;"
  echo "DIVIDERCHAR \"/\" ;"
  while read -r module size width; do
    cell=rz_macro_$index
    index=$((index + 1))
    abits=1
    while (( (1 << abits) < size )); do abits=$((abits + 1)); done
    case $module in
      rz_ram_sp*) pins="clk_i:1:INPUT req_i:1:INPUT we_i:1:INPUT addr_i:$abits:INPUT wdata_i:$width:INPUT" ;;
      *) pins="clk_i:1:INPUT we_i:1:INPUT re_i:1:INPUT waddr_i:$abits:INPUT raddr_i:$abits:INPUT wdata_i:$width:INPUT" ;;
    esac
    pins="$pins rdata_o:$width:OUTPUT"
    echo "MACRO $cell"
    echo "  CLASS BLOCK ;"
    echo "  ORIGIN 0 0 ;"
    echo "  SIZE 1 BY 50 ;"
    row=0
    for pin in $pins; do
      IFS=: read -r name bits direction <<< "$pin"
      for ((bit = 0; bit < bits; bit++)); do
        label=$name
        [[ $name == clk_i || $name == req_i || $name == we_i || $name == re_i ]] || label="$name[$bit]"
        x=$((row / 1000 * 100))
        y=$((100 + row % 1000 * 48))
        echo "  PIN $label"
        echo "    DIRECTION $direction ;"
        echo "    USE SIGNAL ;"
        echo "    PORT"
        echo "      LAYER M4 ;"
        printf '        RECT %d.%03d %d.%03d %d.%03d %d.%03d ;\n' $((x / 1000)) $((x % 1000)) $((y / 1000)) $((y % 1000)) \
          $(((x + 24) / 1000)) $(((x + 24) % 1000)) $(((y + 24) / 1000)) $(((y + 24) % 1000))
        echo "    END"
        echo "  END $label"
        row=$((row + 1))
      done
    done
    echo "END $cell"
  done < "$out/macros.txt"
  echo "END LIBRARY"
} > "$out/macros.lef"

# Every part and the glue are mapped in runs of their own, a few at a time
# and each under 4 GB, because ABC does not finish on the flattened bank and
# one Yosys run of the whole bank does not fit in memory. A big part gets the
# memory of OpenROAD and runs under the lock, which is then held to the end
# of timing.
rz_skip_part() { [[ " $big_parts " == *" $1 "* ]]; }
rz_synth_parallel "$unit" "$yosys_cap" "$out/netlist.v" "splitnets -ports; opt_clean -purge;" "$parallel" \
  $parts $big_parts || { echo "synthesis of $unit failed"; exit 1; }
rz_lock "$big_lock"
for part in $big_parts; do
  rz_synth_part "$part" "$openroad_cap" || { echo "synthesis of $unit failed"; exit 1; }
done
echo "synthesis $SECONDS" >> "$out/usage.txt"
for part in $parts $big_parts; do
  echo "$part ${part_count[$part]} $(rz_stat_cells "$out/stat_$part.txt")"
done > "$out/parts.txt"
echo "$(rz_cell_total $parts $big_parts) cells" > "$out/cells.txt"
echo "synthesis done after $SECONDS s"

# A part timed alone is a black box in the glue's run, with the timing of its
# port budget at every pin
lefs="$rz_platform/lef/asap7_tech_1x_201209.lef $rz_platform/lef/asap7sc7p5t_28_R_1x_220121a.lef $out/macros.lef"
abstract_args=""
for part in $timed_parts; do
  awk -v part="$part" '
    /^module / { name = $2; sub(/\(.*/, "", name) }
    name == part && /^ *(input|output) / {
      sub(/;$/, "")
      if ($2 ~ /^\[/) { split(substr($2, 2, length($2) - 2), range, ":"); print $NF, $1, range[1], range[2] }
      else print $NF, $1
    }
    /^endmodule/ { name = "" }' "$out/part_$part.v" > "$out/ports_$part.txt"
  abstract_args="$abstract_args $part $out/ports_$part.txt"
done
if [ -n "$timed_parts" ]; then
  tclsh "$root/syn/abstract.tcl" "$root/syn/budget.tcl" 2500 "$out/abstracts.lib" "$out/abstracts.lef" $abstract_args
fi

# Placement and timing of the unit, or of its glue, and then of each part
# timed alone, the smaller first
timing_failed=0
: > "$out/runs.txt"
for run in "$unit" $timed_parts; do
  if [ "$run" = "$unit" ]; then
    report=$out/timing.rpt
    run_libs="$libs $out/macros.lib${timed_parts:+ $out/abstracts.lib}"
    run_lefs="$lefs${timed_parts:+ $out/abstracts.lef}"
    netlists=""
    for part in $parts $big_parts; do
      [[ " $timed_parts " == *" $part "* ]] || netlists="$netlists $out/part_$part.v"
    done
    netlists="$netlists $out/netlist.v"
    abstracts=$timed_parts
  else
    report=$out/timing_$run.rpt
    run_libs="$libs $out/macros.lib"
    run_lefs=$lefs
    netlists=$out/part_$run.v
    abstracts=""
  fi
  echo "$run" >> "$out/runs.txt"
  cat > "$out/timing_run_$run.tcl" <<TCL
set unit $run
set libs [list $run_libs]
set lefs [list $run_lefs]
set netlists [list $netlists]
set abstracts [list $abstracts]
set platform $rz_platform
set syn_dir $root/syn
source $root/syn/timing.tcl
TCL
  if ! rz_run "timing_$run" "$openroad_cap" openroad -no_init -no_splash -threads 3 -exit "$out/timing_run_$run.tcl" \
      > "$report" 2>&1; then
    echo "timing of $run did not finish"
    timing_failed=1
  fi
  echo "timing of $run done after $SECONDS s"
done
exit $timing_failed
