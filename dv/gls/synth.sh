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

# Synthesis as in syn/synth.sh: the hierarchy is kept and ABC maps each
# module on its own, and small memories become flops at once.
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
printf '%s\n' strash dc2 'map {D}' topo > "$out/abc.script"
abc_libs=""
for lib in $libs; do abc_libs="$abc_libs -liberty $lib"; done
yosys -q -l "$out/synth.log" -p "$read_top; ${bb_modules:+blackbox $bb_modules;} \
  proc; memory_collect; memory_map; opt_clean; \
  synth -top rz_gls_build -noabc; $renames \
  dfflibmap -liberty $seq_lib $dont_use; \
  abc -script $out/abc.script -D 2500 $abc_libs $dont_use; \
  opt_clean -purge; \
  hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L; \
  setundef -zero; opt_clean -purge; \
  tee -q -o $out/stat.txt stat -top rz_gls_build $abc_libs; \
  write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v" > /dev/null
echo "synthesis done after $SECONDS s"
