#!/usr/bin/env bash
# Hierarchical ASAP7 netlist of one build for simulation: dv/gls/synth.sh <NumCu> <NumBanks> <DetEntries> <output dir>
set -euo pipefail
cus=$1
banks=$2
entries=$3
out=$4
root=$(cd "$(dirname "$0")/../.." && pwd)
source "$root/syn/flow.sh"
mkdir -p "$out"
cd "$root"
: > "$out/usage.txt"
rz_libs
read_rtl="read_slang -f $root/rtl/rz_scc.f $root/dv/gls/rz_gls_build.sv --top rz_gls_build \
  -G NumCu=$cus -G NumBanks=$banks -G DetEntries=$entries --best-effort-hierarchy; hierarchy -top rz_gls_build"

# The parts of the L1 and the bank as in syn/synth.sh, and the other units
# whole, because one Yosys run of the whole build does not fit in 12 GB
parts="${rz_unit_parts[rz_l1]} ${rz_unit_parts[rz_l2_bank]} rz_xbar rz_mem_port rz_ctrl"
big_parts=${rz_unit_big_parts[rz_l2_bank]}
parallel=${GLS_JOBS:-2}
small_cap=${GLS_SMALL_GB:-4}
big_cap=${GLS_BIG_GB:-12}
big_lock=${GLS_BIG_LOCK:-}

# Parts left as RTL in the netlist, each with the module that stands in for
# it and the parameters of its instances
rtl_parts=${GLS_RTL_PARTS:-}
declare -A rtl_instance=([rz_l1_wcb]="rz_gls_wcb #(.NumBanks($banks))" [rz_l2_data]="rz_l2_data")

rz_find_parts $parts $big_parts
for part in $parts $big_parts; do
  echo "$part ${part_count[$part]}"
done > "$out/parts.txt"
rz_find_rams
ram_types=$(rz_ram_types rz_gls_ram_)

# Each large RAM becomes a black box named rz_gls_ram_<n>, and its model is
# the RTL wrapper with the same depth and width, which behaves like the
# platform's fakeram.
index=0
: > "$out/rams.sv"
while read -r module size width; do
  name=rz_gls_ram_$index
  index=$((index + 1))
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

# A part whose netlist is already in the output folder is not mapped again.
# The data array runs alone under the lock for big runs.
rz_skip_part() {
  [ "$1" = glue ] && { [ -s "$out/glue.v" ]; return; }
  [[ " $rtl_parts $big_parts " == *" $1 "* || -s $out/part_$1.v ]]
}
rz_synth_parallel rz_gls_build "$small_cap" "$out/glue.v" "" "$parallel" $parts \
  || { echo "synthesis failed (see $out/usage.txt)"; exit 1; }
big_left=""
for part in $big_parts; do
  [[ " $rtl_parts " == *" $part "* || -s $out/part_$part.v ]] || big_left="$big_left $part"
done
if [ -n "$big_left" ]; then
  rz_lock "$big_lock"
  for part in $big_left; do
    rz_synth_part "$part" "$big_cap" || { echo "synthesis of $part failed"; exit 1; }
  done
  rz_unlock
fi

# The glue's instances of a part kept as RTL point at its stand-in
echo "$rtl_parts" > "$out/rtl_parts.txt"
netlist_parts=""
glue_edit=""
for part in $parts $big_parts; do
  [[ " $rtl_parts " == *" $part "* ]] || netlist_parts="$netlist_parts $part"
done
for part in $rtl_parts; do
  glue_edit="$glue_edit; s/^\( *\)$part /\1${rtl_instance[$part]} /"
done
for part in $netlist_parts; do cat "$out/part_$part.v"; done > "$out/netlist.v"
sed -e "${glue_edit#; }" "$out/glue.v" >> "$out/netlist.v"
echo "$(rz_cell_total $netlist_parts) cells" > "$out/cells.txt"
echo "synthesis done after $SECONDS s"
