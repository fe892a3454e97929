# Placement and timing of one unit, sourced by synth.sh
foreach lef $lefs { read_lef $lef }
foreach lib $libs { read_liberty $lib }
foreach netlist $netlists { read_verilog $netlist }
link_design $unit

read_sdc $syn_dir/unit.sdc
source $syn_dir/budget.tcl
rz_budget_apply $unit clk
group_path -name input -from [all_inputs]
group_path -name output -to [all_outputs]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

proc rz_report {title} {
  puts "== $title"
  puts "instances [llength [get_cells *]]"
  report_design_area
  report_worst_slack -max -digits 1
  report_tns -digits 1
}

# Floorplan and global placement. The quadratic initial placement is
# skipped and Nesterov stops at 20% overflow on a coarse bin grid, because
# the initial placement alone took longer than all the rest on a 40,000-cell
# unit.
initialize_floorplan -utilization 50 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $platform/openRoad/make_tracks.tcl
source $platform/setRC.tcl
place_pins -hor_layers M4 -ver_layers M5 -min_distance 1 -min_distance_in_tracks
buffer_ports -inputs -outputs
global_placement -skip_initial_place -overflow 0.2 -bin_grid_count 64
estimate_parasitics -placement
rz_report "placed"

# Buffering and sizing
set_max_fanout 16 [current_design]
repair_design
repair_timing -setup -setup_margin 0 -repair_tns 100
estimate_parasitics -placement
rz_report "after repair"
report_checks -path_delay max -digits 1 -fields {fanout cap slew}
report_worst_slack -min -digits 1

# Worst path and the worst path through each port group
set worst [lindex [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack] 0]
puts "worst path [get_full_name [get_property $worst startpoint]] -> [get_full_name [get_property $worst endpoint]]"
foreach {name own far} [dict get $rz_budget_ports $unit] {
  if {$own eq "const"} continue
  set ports [get_ports "${name}*"]
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set paths [find_timing_paths -path_delay max -from $ports -group_path_count 1 -sort_by_slack]
  } else {
    set paths [find_timing_paths -path_delay max -to $ports -group_path_count 1 -sort_by_slack]
  }
  if {[llength $paths] == 0} {
    puts "port $name $own $far none"
  } else {
    set path [lindex $paths 0]
    puts [format "port %s %s %s %.1f %s -> %s" $name $own $far [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}
report_checks -path_delay max -format end -group_path_count 1000000 -slack_max 0 -digits 1
