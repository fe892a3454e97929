#!/usr/bin/env bash
# Synthesize one unit on ASAP7, buffer and size it, and time it at 400 MHz: syn/synth.sh <unit> <output dir>
set -euo pipefail
unit=$1
out=$2
root=$(cd "$(dirname "$0")/.." && pwd)
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
nldm=$platform/lib/NLDM
# ABC hangs when TERM is unset or dumb, or when TMPDIR is a long path
export TMPDIR=/tmp
export TERM=xterm
mkdir -p "$out"
cd "$root"

# Slow corner, RVT
libs=""
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$nldm/asap7sc7p5t_$name.lib
  if [ -f "$src.gz" ]; then
    gunzip -c "$src.gz" > "$out/$name.lib"
  else
    cp "$src" "$out/$name.lib"
  fi
  libs="$libs $out/$name.lib"
done
seq_lib=$out/SEQ_RVT_SS_nldm_220123.lib

# A unit named design.instance is one instance of the design, synthesized
# with the parameters it has there and renamed design_instance.
design=${unit%%.*}
top=$unit
select_top="hierarchy -top $design"
if [[ $unit == *.* ]]; then
  top=${unit//./_}
  yosys -q -p "read_slang -f $root/rtl/rz_scc.f --top $design --best-effort-hierarchy; \
    hierarchy -top $design; tee -q -o $out/modules.txt ls" > /dev/null
  part=$(awk -v suffix="\$$unit" '{ n = length($1); k = length(suffix); if (n > k && substr($1, n - k + 1) == suffix) print $1 }' "$out/modules.txt")
  [ -n "$part" ] || { echo "no module for $unit"; exit 1; }
  select_top="hierarchy -top $design; hierarchy -top $part; rename $part $top"
fi

# Large RAMs
yosys -q -l "$out/rams.log" -p "read_slang -f $root/rtl/rz_scc.f --top $design --best-effort-hierarchy; \
  $select_top; proc; memory_collect; tee -q -o $out/rams.txt dump rz_ram_*/t:\$mem_v2" > /dev/null
awk '/^module / { module = substr($2, 2) }
     /parameter .WIDTH / { width = $3 }
     /parameter .SIZE / { size = $3; if (size * width > 4096) print module, size, width }' \
  "$out/rams.txt" > "$out/macros.txt"

# Each large RAM becomes a black box cell with the timing of the platform
# fakeram macros (clock to output 218 ps, setup and hold 50 ps). The L2 data
# RAM gets a byte write mask pin with the same timing, although the ASAP7
# fakeram has none.
bb_modules=""
bb_types=""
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
    bb_modules="$bb_modules $module"
    bb_types="$bb_types chtype -map $module $cell;"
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
        kind=data; [[ $name == *addr* ]] && kind=addr; [[ $name == byte_en_i ]] && kind=mask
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

# Synthesis keeps the hierarchy and maps every module with ABC on its own,
# because ABC does not finish on the flattened bank. The remaining small
# memories are mapped to flops straight away, because the write-retire
# buffer's array has 265 write ports and Yosys's memory optimisation stalls
# on it.
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
printf '%s\n' strash dc2 'map {D}' topo > "$out/abc.script"
abc_libs=""
for lib in $libs; do abc_libs="$abc_libs -liberty $lib"; done
yosys -q -l "$out/synth.log" -p "read_slang -f $root/rtl/rz_scc.f --top $design --best-effort-hierarchy; \
  $select_top; ${bb_modules:+blackbox $bb_modules;} \
  proc; memory_collect; memory_map; opt_clean; \
  synth -top $top -noabc; $bb_types autoname t:\$_*DFF*; \
  dfflibmap -liberty $seq_lib $dont_use; \
  abc -script $out/abc.script -D 2500 $abc_libs $dont_use; \
  opt_clean -purge; \
  hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L; \
  setundef -zero; splitnets -ports; opt_clean -purge; \
  tee -q -o $out/stat.txt stat -top $top $abc_libs; \
  write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v" > /dev/null
echo "synthesis done after $SECONDS s"

# Buffering, sizing and timing at 2.5 ns. Nothing is placed, so wires carry no
# parasitics and every figure counts pin loads only. Ports get no external
# delay, so only paths inside the unit and through its ports within one cycle
# are checked.
lefs="$platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef $out/macros.lef"
cat > "$out/repair.tcl" <<TCL
foreach lef [list $lefs] { read_lef \$lef }
foreach lib [list $libs $out/macros.lib] { read_liberty \$lib }
read_verilog $out/netlist.v
link_design $top
create_clock -name clk -period 2500 [get_ports clk_i]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports clk_i]]
set_output_delay 0 -clock clk [all_outputs]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
initialize_floorplan -utilization 30 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
# The layer values only bound the buffer spacing, and no parasitics are estimated
source $platform/setRC.tcl

puts "== before repair"
puts "instances [llength [get_cells *]]"
report_worst_slack -max -digits 1
report_tns -digits 1
report_design_area

# Buffer the ports so that a high-fanout input is repaired like any other net.
# The buffer trees need locations, so the cells get the global placer's
# initial placement, which is quick.
buffer_ports -inputs -outputs
source $platform/openRoad/make_tracks.tcl
place_pins -hor_layers M4 -ver_layers M5 -min_distance 1 -min_distance_in_tracks
global_placement -skip_nesterov_place
set_max_fanout 16 [current_design]
repair_design
repair_timing -setup -setup_margin 0 -repair_tns 100

puts "== after repair"
puts "instances [llength [get_cells *]]"
report_design_area
report_checks -path_delay max -digits 1 -fields {fanout cap slew}
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -format end -group_path_count 100000 -slack_max 0 -digits 1
TCL
openroad -no_init -no_splash -exit "$out/repair.tcl" > "$out/timing.rpt" 2>&1
echo "timing done after $SECONDS s"
