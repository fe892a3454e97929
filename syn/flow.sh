# Yosys set-up and per-part synthesis, sourced by syn/synth.sh and dv/gls/synth.sh

# Parts of each unit. A part is synthesized once, from its first instance.
# The L1's write-combining buffer takes longest, so it starts first.
declare -A rz_unit_parts=(
  [rz_l1]="rz_l1_wcb rz_l1_array rz_l1_miss rz_l1_issue rz_l1_front rz_l1_respond \
rz_l1_sequencer rz_l1_fill rz_l1_drain"
  [rz_l2_bank]="rz_l2_tag_stage rz_l2_decide rz_l2_row_stage rz_l2_exec_stage rz_l2_mshr \
rz_scope_detector rz_l2_walk rz_l2_tags rz_l2_rsp_queue rz_l2_wb_queue rz_l2_walk_turn \
rz_l2_req_input rz_l2_rsp_port"
  [rz_xbar]="rz_xbar_req_bank rz_xbar_rsp_cu"
)

# The data array's write-retire buffer takes over 4 GB in Yosys, so it runs
# alone on the machine under the lock for big runs.
declare -A rz_unit_big_parts=(
  [rz_l2_bank]="rz_l2_data"
)

# ABC hangs when TERM is unset or dumb, or when TMPDIR is a long path
export TMPDIR=/tmp
export TERM=xterm

rz_platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
rz_dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"
rz_limit=${rz_limit:-1000000}

# Slow corner, RVT
rz_libs() {
  local name src
  libs=""
  for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
      SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
    src=$rz_platform/lib/NLDM/asap7sc7p5t_$name.lib
    if [ -f "$src.gz" ]; then
      gunzip -c "$src.gz" > "$out/$name.lib"
    else
      cp "$src" "$out/$name.lib"
    fi
    libs="$libs $out/$name.lib"
  done
  seq_lib=$out/SEQ_RVT_SS_nldm_220123.lib
  abc_libs=""
  for name in $libs; do abc_libs="$abc_libs -liberty $name"; done
  printf '%s\n' strash dc2 'map {D}' topo > "$out/abc.script"
}

# One tool run under a memory cap in GB and the time left, with its wall time
# and peak memory as one line of usage.txt
rz_run() {
  local step=$1
  local cap=$2
  shift 2
  (( SECONDS < rz_limit )) || { echo "$step: out of time"; return 1; }
  /usr/bin/time -f "$step %e %M" -a -o "$out/usage.txt" \
    timeout $((rz_limit - SECONDS)) "$root/syn/memcap.sh" "$cap" "$@"
}

# Waits for the lock for big runs, if one is named, and moves the time limit
# by the wait
rz_lock() {
  local file=$1
  local start=$SECONDS
  [ -n "$file" ] || return 0
  exec 9> "$file"
  flock 9
  rz_limit=$((rz_limit + SECONDS - start))
  echo "lock_wait $((SECONDS - start))" >> "$out/usage.txt"
}

rz_unlock() {
  exec 9>&-
}

# slang names every instance's module after its path, so identical instances
# get modules of their own. Every instance of a part is linked to the netlist
# of its first instance. Needs read_rtl, the Yosys command that reads the
# design.
rz_find_parts() {
  local part modules first
  declare -gA part_first=()
  declare -gA part_count=()
  part_map=""
  rz_run modules 4 yosys -q -p "$read_rtl; tee -q -o $out/modules.txt ls" > /dev/null
  for part in "$@"; do
    modules=$(awk -v prefix="$part" 'index($1, prefix "$") == 1 { print $1 }' "$out/modules.txt" | sort -V)
    [ -n "$modules" ] || { echo "no instance of $part"; return 1; }
    first=$(head -n 1 <<< "$modules")
    part_first[$part]=$first
    part_count[$part]=$(wc -l <<< "$modules")
    part_map="$part_map rename $first $part; blackbox $part;"
    for module in $modules; do
      part_map="$part_map chtype -map $module $part;"
    done
  done
}

# RAM wrappers over 4,096 bits, one line each: module, depth, width
rz_find_rams() {
  rz_run rams 4 yosys -q -l "$out/rams.log" -p "$read_rtl; proc; memory_collect; \
    tee -q -o $out/rams.txt dump rz_ram_*/t:\$mem_v2" > /dev/null
  awk '/^module / { module = substr($2, 2) }
       /parameter .WIDTH / { width = $3 }
       /parameter .SIZE / { size = $3; if (size * width > 4096) print module, size, width }' \
    "$out/rams.txt" > "$out/macros.txt"
  bb_modules=$(awk '{ print $1 }' "$out/macros.txt" | tr '\n' ' ')
}

# The large RAMs are mapped to the cells named <prefix><n>
rz_ram_types() {
  local prefix=$1
  awk -v prefix="$prefix" '{ printf "chtype -map %s %s%d; ", $1, prefix, NR - 1 }' "$out/macros.txt"
}

# Small memories are mapped to flops straight away, because the write-retire
# buffer's array has 265 write ports and Yosys's memory optimisation stalls
# on it. Needs ram_types.
rz_map="proc; memory_collect; memory_map; opt_clean"
rz_finish() {
  echo "$ram_types autoname t:\$_*DFF*; \
    dfflibmap -liberty $seq_lib $rz_dont_use; \
    abc -script $out/abc.script -D 2500 $abc_libs $rz_dont_use; \
    opt_clean -purge; \
    hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L; \
    setundef -zero; opt_clean -purge"
}

rz_synth_part() {
  local part=$1
  local cap=$2
  rz_run "synth_$part" "$cap" yosys -q -l "$out/synth_$part.log" -p "$read_rtl; \
    ${bb_modules:+blackbox $bb_modules;} \
    hierarchy -top ${part_first[$part]}; rename ${part_first[$part]} $part; \
    $rz_map; synth -top $part -noabc; $(rz_finish); \
    tee -q -o $out/stat_$part.txt stat -top $part $abc_libs; \
    write_verilog -noattr -noexpr -nohex -nodec $out/part_$part.v" > /dev/null
}

# The rest of the top, its glue, is flattened around the parts. Extra Yosys
# commands go before the netlist is written.
rz_synth_glue() {
  local top=$1
  local cap=$2
  local netlist=$3
  local extra=${4:-}
  rz_run synth_glue "$cap" yosys -q -l "$out/synth.log" -p "$read_rtl; \
    ${bb_modules:+blackbox $bb_modules;} $part_map hierarchy -top $top; \
    $rz_map; synth -top $top -flatten -noabc; $(rz_finish); $extra \
    tee -q -o $out/stat.txt stat -top $top $abc_libs; \
    write_verilog -noattr -noexpr -nohex -nodec $netlist" > /dev/null
}

# Parts and glue, a few at a time. A function named rz_skip_part can leave
# a part or the glue out. Returns non-zero when a run failed.
rz_synth_parallel() {
  local top=$1
  local cap=$2
  local netlist=$3
  local extra=$4
  local width=$5
  shift 5
  local part failed=0
  for part in "$@" glue; do
    if declare -F rz_skip_part > /dev/null && rz_skip_part "$part"; then
      continue
    fi
    while (( $(jobs -rp | wc -l) >= width )); do
      wait -n || failed=1
    done
    if [ "$part" = glue ]; then
      rz_synth_glue "$top" "$cap" "$netlist" "$extra" &
    else
      rz_synth_part "$part" "$cap" &
    fi
  done
  while (( $(jobs -rp | wc -l) > 0 )); do
    wait -n || failed=1
  done
  return $failed
}

# Cells of a Yosys stat report, with the submodules of a part kept in the
# hierarchy counted
rz_stat_cells() {
  awk '/^=== design hierarchy ===/ { hierarchy = 1; next }
       hierarchy && /^ +[0-9]+ / { total = $1; exit }
       !first && /cells$/ { first = $1 }
       END { print (total != "" ? total : first) }' "$1"
}

# Cells of the whole top, each part counted once per instance
rz_cell_total() {
  local part total
  total=$(rz_stat_cells "$out/stat.txt")
  for part in "$@"; do
    total=$((total + part_count[$part] * $(rz_stat_cells "$out/stat_$part.txt")))
  done
  echo "$total"
}
