#!/usr/bin/env bash
# Hierarchical ASAP7 netlist of one build for simulation: dv/gls/synth.sh <NumCu> <NumBanks> <DetEntries> <output dir>
set -euo pipefail
cus=$1
banks=$2
entries=$3
out=$4
root=$(cd "$(dirname "$0")/../.." && pwd)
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
read_top="read_slang -f $root/rtl/rz_scc.f $root/dv/gls/rz_gls_build.sv --top rz_gls_build \
  -G NumCu=$cus -G NumBanks=$banks -G DetEntries=$entries --best-effort-hierarchy; hierarchy -top rz_gls_build"

# Large RAMs
yosys -q -l "$out/rams.log" -p "$read_top; proc; memory_collect; tee -q -o $out/rams.txt dump rz_ram_*/t:\$mem_v2" > /dev/null
awk '/^module / { module = substr($2, 2) }
     /parameter .WIDTH / { width = $3 }
     /parameter .SIZE / { size = $3; if (size * width > 4096) print module, size, width }' \
  "$out/rams.txt" > "$out/macros.txt"

# Each large RAM becomes a black box named rz_gls_ram_<n>, and its model is
# the RTL wrapper with the same depth and width, which behaves like the
# platform's fakeram.
renames=""
bb_modules=""
index=0
: > "$out/rams.sv"
while read -r module size width; do
  name=rz_gls_ram_$index
  index=$((index + 1))
  bb_modules="$bb_modules $module"
  renames="$renames rename $module $name;"
  case $module in
    rz_ram_sp*)
      cat >> "$out/rams.sv" <<SV
module $name #(
    parameter int unsigned Depth = $size,
    parameter int unsigned Width = $width,
    localparam int unsigned AddrW = (Depth > 1) ? \$clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);
  rz_ram_sp #(.Depth(Depth), .Width(Width)) u_ram (.*);
endmodule

SV
      ;;
    *)
      cat >> "$out/rams.sv" <<SV
module $name #(
    parameter int unsigned Depth = $size,
    parameter int unsigned Width = $width,
    localparam int unsigned AddrW = (Depth > 1) ? \$clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);
  rz_ram_1r1w #(.Depth(Depth), .Width(Width)) u_ram (.*);
endmodule

SV
      ;;
  esac
done < "$out/macros.txt"

# The netlist is built as in syn/synth.sh. One Yosys run of the whole build
# does not fit in 12 GB, so every part below is mapped in a run of its own,
# from its first instance, and every instance is linked to that netlist. The
# rest, the glue, is flattened around the parts. The L2 data array's
# write-retire buffer takes over 4 GB, so that part runs alone under the
# lock for big runs. Small memories are mapped to flops straight away.
parts="rz_l1_array rz_l1_miss rz_l1_issue rz_l1_wcb rz_l1_front rz_l1_respond rz_l1_sequencer \
  rz_l1_fill rz_l1_drain rz_l2_tag_stage rz_l2_decide rz_l2_row_stage rz_l2_exec_stage \
  rz_l2_mshr rz_scope_detector rz_l2_walk rz_l2_tags rz_l2_rsp_queue rz_l2_wb_queue \
  rz_l2_walk_turn rz_xbar rz_mem_port rz_ctrl"
big_parts="rz_l2_data"
# Parts left as RTL in the netlist, each with the module that stands in for
# it and the parameters of its instances
rtl_parts=${GLS_RTL_PARTS:-}
declare -A rtl_instance=([rz_l1_wcb]="rz_gls_wcb #(.NumBanks($banks))" [rz_l2_data]="rz_l2_data")
parallel=${GLS_JOBS:-2}
small_cap=${GLS_SMALL_GB:-4}
big_cap=${GLS_BIG_GB:-12}
big_lock=${GLS_BIG_LOCK:-}

yosys -q -p "$read_top; tee -q -o $out/modules.txt ls" > /dev/null
declare -A part_first
part_map=""
: > "$out/parts.txt"
for part in $parts $big_parts; do
  modules=$(awk -v prefix="$part" 'index($1, prefix "$") == 1 { print $1 }' "$out/modules.txt" | sort -V)
  [ -n "$modules" ] || { echo "no instance of $part"; exit 1; }
  first=$(head -n 1 <<< "$modules")
  part_first[$part]=$first
  echo "$part $(wc -l <<< "$modules")" >> "$out/parts.txt"
  part_map="$part_map rename $first $part; blackbox $part;"
  for module in $modules; do
    part_map="$part_map chtype -map $module $part;"
  done
done

ram_types=""
index=0
while read -r module size width; do
  ram_types="$ram_types chtype -map $module rz_gls_ram_$index;"
  index=$((index + 1))
done < "$out/macros.txt"

dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
printf '%s\n' strash dc2 'map {D}' topo > "$out/abc.script"
abc_libs=""
for lib in $libs; do abc_libs="$abc_libs -liberty $lib"; done
read_top="$read_top; ${bb_modules:+blackbox $bb_modules;}"
map="proc; memory_collect; memory_map; opt_clean"
finish="$ram_types dfflibmap -liberty $seq_lib $dont_use; \
  abc -script $out/abc.script -D 2500 $abc_libs $dont_use; \
  opt_clean -purge; \
  hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L; \
  setundef -zero; opt_clean -purge"

# A part whose netlist is already in the output folder is not mapped again
synth_part() {
  local part=$1
  local cap=$2
  [[ " $rtl_parts " == *" $part "* || -s $out/part_$part.v ]] && return 0
  /usr/bin/time -f "$part %e s %M kB" -a -o "$out/usage.txt" /work/tools/memcap "$cap" \
    yosys -q -l "$out/synth_$part.log" -p "$read_top; \
    hierarchy -top ${part_first[$part]}; rename ${part_first[$part]} $part; \
    $map; synth -top $part -noabc; $finish; \
    tee -q -o $out/stat_$part.txt stat -top $part $abc_libs; \
    write_verilog -noattr -noexpr -nohex -nodec $out/part_$part.v" > /dev/null
}

synth_glue() {
  [ -s "$out/glue.v" ] && return 0
  /usr/bin/time -f "glue %e s %M kB" -a -o "$out/usage.txt" /work/tools/memcap "$small_cap" \
    yosys -q -l "$out/synth.log" -p "$read_top; $part_map hierarchy -top rz_gls_build; \
    $map; synth -top rz_gls_build -flatten -noabc; $finish; \
    tee -q -o $out/stat_glue.txt stat -top rz_gls_build $abc_libs; \
    write_verilog -noattr -noexpr -nohex -nodec $out/glue.v" > /dev/null
}

: > "$out/usage.txt"
failed=0
for part in $parts glue; do
  while (( $(jobs -rp | wc -l) >= parallel )); do
    wait -n || failed=1
  done
  if [ "$part" = glue ]; then synth_glue & else synth_part "$part" "$small_cap" & fi
done
while (( $(jobs -rp | wc -l) > 0 )); do
  wait -n || failed=1
done
(( failed == 0 )) || { echo "synthesis failed (see $out/usage.txt)"; exit 1; }

big_left=""
for part in $big_parts; do
  [[ " $rtl_parts " == *" $part "* ]] || big_left="$big_left $part"
done
if [ -n "$big_lock" ] && [ -n "$big_left" ]; then
  exec 9> "$big_lock"
  flock 9
fi
for part in $big_left; do
  synth_part "$part" "$big_cap" || { echo "synthesis of $part failed"; exit 1; }
done
if [ -n "$big_lock" ] && [ -n "$big_left" ]; then
  exec 9>&-
fi

echo "$rtl_parts" > "$out/rtl_parts.txt"
netlist_parts=""
for part in $parts $big_parts; do
  [[ " $rtl_parts " == *" $part "* ]] || netlist_parts="$netlist_parts $out/part_$part.v"
done
glue_edit=""
for part in $rtl_parts; do
  glue_edit="$glue_edit; s/^\( *\)$part /\1${rtl_instance[$part]} /"
done
cat $netlist_parts > "$out/netlist.v"
sed -e "${glue_edit#; }" "$out/glue.v" >> "$out/netlist.v"
# Cells of the build, each part counted once per instance
total=$(awk '/cells$/ { print $1; exit }' "$out/stat_glue.txt")
while read -r part count; do
  [[ " $rtl_parts " == *" $part "* ]] && continue
  cells=$(awk '/cells$/ { print $1; exit }' "$out/stat_$part.txt")
  total=$((total + count * cells))
done < "$out/parts.txt"
echo "$total cells" > "$out/cells.txt"
echo "synthesis done after $SECONDS s"
