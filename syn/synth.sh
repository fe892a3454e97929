#!/usr/bin/env bash
# Synthesize one unit on ASAP7 and time it placed at 400 MHz: syn/synth.sh <unit> <output dir> [part...]
set -euo pipefail
unit=$1
out=$2
shift 2
parts="$*"
parallel=${SYN_JOBS:-2}
yosys_cap=${SYN_YOSYS_GB:-4}
limit=${SYN_TIMEOUT:-3000}
openroad_cap=${SYN_OPENROAD_GB:-4}
big_lock=${SYN_BIG_LOCK:-}
big_parts=${SYN_BIG_PARTS:-}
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

# Tool runs are timed, with their peak memory, one line a run in usage.txt.
# The time limit counts tool time, not the wait for the lock.
: > "$out/usage.txt"
run() {
  local step=$1
  shift
  (( SECONDS < limit )) || { echo "$step: out of time"; return 1; }
  /usr/bin/time -f "$step %e %M" -a -o "$out/usage.txt" "$@"
}

# slang names every instance's module after its path, so identical instances
# get modules of their own. The parts below are synthesized once, from their
# first instance, and every instance is linked to that netlist.
read_rtl="read_slang -f $root/rtl/rz_scc.f --top $unit --best-effort-hierarchy; hierarchy -top $unit"
run modules yosys -q -p "$read_rtl; tee -q -o $out/modules.txt ls" > /dev/null
declare -A part_first
part_map=""
for part in $parts; do
  modules=$(awk -v prefix="$part" 'index($1, prefix "$") == 1 { print $1 }' "$out/modules.txt" | sort -V)
  [ -n "$modules" ] || { echo "no instance of $part in $unit"; exit 1; }
  first=$(head -n 1 <<< "$modules")
  part_first[$part]=$first
  part_map="$part_map rename $first $part; blackbox $part;"
  for module in $modules; do
    part_map="$part_map chtype -map $module $part;"
  done
done

# Large RAMs
run rams yosys -q -l "$out/rams.log" -p "$read_rtl; proc; memory_collect; tee -q -o $out/rams.txt dump rz_ram_*/t:\$mem_v2" > /dev/null
awk '/^module / { module = substr($2, 2) }
     /parameter .WIDTH / { width = $3 }
     /parameter .SIZE / { size = $3; if (size * width > 4096) print module, size, width }' \
  "$out/rams.txt" > "$out/macros.txt"

# Each large RAM becomes a black box cell with the timing of the platform
# fakeram macros (clock to output 218 ps, setup and hold 50 ps).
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


# Every part and the rest of the unit, the glue, are mapped in runs of their
# own, two at a time and each under 4 GB, because ABC does not finish on the
# flattened bank and one Yosys run of the whole bank does not fit in memory.
# A big part gets the memory of OpenROAD and runs alone on the machine. The
# remaining small memories are mapped to flops straight away, because the
# write-retire buffer's array has 265 write ports and Yosys's memory
# optimisation stalls on it.
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
printf '%s\n' strash dc2 'map {D}' topo > "$out/abc.script"
abc_libs=""
for lib in $libs; do abc_libs="$abc_libs -liberty $lib"; done
map="proc; memory_collect; memory_map; opt_clean"
finish="$bb_types autoname t:\$_*DFF*; \
  dfflibmap -liberty $seq_lib $dont_use; \
  abc -script $out/abc.script -D 2500 $abc_libs $dont_use; \
  opt_clean -purge; \
  hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L; \
  setundef -zero"

synth_part() {
  local part=$1
  local cap=$2
  run "synth_$part" timeout $((limit - SECONDS)) /work/tools/memcap "$cap" yosys -q -l "$out/synth_$part.log" -p "$read_rtl; ${bb_modules:+blackbox $bb_modules;} \
    hierarchy -top ${part_first[$part]}; rename ${part_first[$part]} $part; \
    $map; synth -top $part -noabc; $finish; opt_clean -purge; \
    tee -q -o $out/stat_$part.txt stat -top $part $abc_libs; \
    write_verilog -noattr -noexpr -nohex -nodec $out/part_$part.v" > /dev/null
}

synth_glue() {
  run synth_glue timeout $((limit - SECONDS)) /work/tools/memcap "$yosys_cap" yosys -q -l "$out/synth.log" -p "$read_rtl; ${bb_modules:+blackbox $bb_modules;} \
    $part_map hierarchy -top $unit; \
    $map; synth -top $unit -flatten -noabc; $finish; splitnets -ports; opt_clean -purge; \
    tee -q -o $out/stat.txt stat -top $unit $abc_libs; \
    write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v" > /dev/null
}

failed=0
for part in $parts glue; do
  [[ " $big_parts " == *" $part "* ]] && continue
  while (( $(jobs -rp | wc -l) >= parallel )); do
    wait -n || failed=1
  done
  if [ "$part" = glue ]; then synth_glue & else synth_part "$part" "$yosys_cap" & fi
done
while (( $(jobs -rp | wc -l) > 0 )); do
  wait -n || failed=1
done
(( failed == 0 )) || { echo "synthesis of $unit failed"; exit 1; }

# The lock is held from the big parts to the end of timing
if [ -n "$big_lock" ]; then
  exec 9> "$big_lock"
  waited=$SECONDS
  flock 9
  echo "lock_wait $((SECONDS - waited))" >> "$out/usage.txt"
fi
for part in $big_parts; do
  synth_part "$part" "$openroad_cap" || { echo "synthesis of $unit failed"; exit 1; }
done
echo "synthesis $SECONDS" >> "$out/usage.txt"
echo "synthesis done after $SECONDS s"

# Placement and timing
netlists=""
for part in $parts; do netlists="$netlists $out/part_$part.v"; done
netlists="$netlists $out/netlist.v"
lefs="$platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef $out/macros.lef"
cat > "$out/timing_run.tcl" <<TCL
set unit $unit
set libs [list $libs $out/macros.lib]
set lefs [list $lefs]
set netlists [list $netlists]
set platform $platform
set syn_dir $root/syn
source $root/syn/timing.tcl
TCL
run timing timeout $((limit - SECONDS)) /work/tools/memcap "$openroad_cap" \
  openroad -no_init -no_splash -threads 3 -exit "$out/timing_run.tcl" > "$out/timing.rpt" 2>&1
echo "timing done after $SECONDS s"
