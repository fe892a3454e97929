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

# Parts timed alone, each a black box whose pins carry its port budget
set abstract_cells [list]
foreach master $abstracts {
  set abstract_cells [concat $abstract_cells [get_cells -hierarchical -filter "ref_name == $master" *]]
}

# A part pin wired straight to a port of the unit, with no cell of the glue
# between them, takes that port's class and its whole budget in the part's
# own run. The wire between them is the wire between two units, for which the
# rule keeps a tenth of the cycle, so the glue's run leaves it out instead of
# checking it against a budget of nothing.
if {[llength $abstracts] > 0} {
  set abstract_pins [dict create]
  foreach cell $abstract_cells {
    set name [get_full_name $cell]
    foreach pin [get_pins -of_objects $cell] {
      dict set abstract_pins "$name/[get_property $pin lib_pin_name]" $pin
    }
  }
  set wire_ports 0
  set wire_inputs [list]
  set wire_outputs [list]
  foreach bterm [[ord::get_db_block] getBTerms] {
    set net [$bterm getNet]
    if {$net eq "NULL"} continue
    set pins [list]
    foreach iterm [$net getITerms] {
      set key "[string map {\\ {}} [[$iterm getInst] getName]]/[[$iterm getMTerm] getName]"
      if {[dict exists $abstract_pins $key]} {
        lappend pins [dict get $abstract_pins $key]
      }
    }
    if {[llength $pins] == 0} continue
    incr wire_ports
    set port [get_ports [$bterm getName]]
    set input [expr {[$bterm getIoType] eq "INPUT"}]

    # Most such nets reach part pins alone and share one exception
    if {[llength $pins] == [llength [$net getITerms]]} {
      if {$input} { lappend wire_inputs $port } else { lappend wire_outputs $port }
    } elseif {$input} {
      set_false_path -from $port -to $pins
    } else {
      set_false_path -from $pins -to $port
    }
  }
  if {[llength $wire_inputs] > 0} { set_false_path -from $wire_inputs }
  if {[llength $wire_outputs] > 0} { set_false_path -to $wire_outputs }
  puts "ports wired to part pins $wire_ports"
}

proc rz_report {title} {
  puts "== $title"
  puts "instances [llength [get_cells *]]"
  report_design_area

  # The black boxes' abstract area is not real
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  set area 0
  set blocks 0
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {[$master getType] eq "BLOCK"} {
      incr blocks
    } else {
      set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    }
  }
  puts [format "cell area %.0f black boxes %d" $area $blocks]
  report_worst_slack -max -digits 1
  report_tns -digits 1
  puts "failing [sta::endpoint_violation_count max]"
}

# Floorplan and global placement. The quadratic initial placement is
# skipped and Nesterov stops at 20% overflow on a coarse bin grid, because
# the initial placement alone ran for over five minutes on the memory port.
# A unit with many ports for its cells, such as the crossbar's glue, gets a
# die whose edges hold every pin at one per track of M4 and M5.
set cell_area 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cell_side [expr {sqrt($cell_area / 0.5) / $dbu + 4}]
set pin_side [expr {[llength [[ord::get_db_block] getBTerms]] * 0.048 / 4 * 1.25 + 4}]
if {$pin_side > $cell_side} {
  set side [format %.3f $pin_side]
  initialize_floorplan -die_area [list 0 0 $side $side] -core_area [list 2 2 [expr {$side - 2}] [expr {$side - 2}]] \
    -site asap7sc7p5t
} else {
  initialize_floorplan -utilization 50 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
}
source $platform/openRoad/make_tracks.tcl
source $platform/setRC.tcl
place_pins -hor_layers M4 -ver_layers M5 -min_distance 1 -min_distance_in_tracks
buffer_ports -inputs -outputs
global_placement -skip_initial_place -overflow 0.2 -bin_grid_count 64
estimate_parasitics -placement
rz_report "placed"

# Cells on a path, which tells a flop side (a port buffer and at most a
# hold mux) from a logic side
proc rz_path_cells {path} {
  set cells [dict create]
  foreach point [get_property $path points] {
    set name [get_full_name [get_property $point pin]]
    set slash [string last / $name]
    if {$slash > 0} {
      dict set cells [string range $name 0 [expr {$slash - 1}]] 1
    }
  }
  return [dict size $cells]
}

# Worst path and the worst path through each port group
proc rz_paths {prefix} {
  global unit rz_budget_ports
  # The crossbar's glue is only wires to its parts, so it may have no path
  set worst [lindex [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack] 0]
  if {$worst eq ""} {
    puts "${prefix}worst path none"
  } else {
    puts "${prefix}worst path [get_full_name [get_property $worst startpoint]] -> [get_full_name [get_property $worst endpoint]]"
  }
  foreach {name own far} [dict get $rz_budget_ports $unit] {
    if {$own eq "const"} continue
    set ports [get_ports "${name}*"]
    if {[get_property [lindex $ports 0] direction] eq "input"} {
      set paths [find_timing_paths -path_delay max -from $ports -group_path_count 1 -sort_by_slack]
    } else {
      set paths [find_timing_paths -path_delay max -to $ports -group_path_count 1 -sort_by_slack]
    }
    if {[llength $paths] == 0} {
      puts "${prefix}port $name $own $far none"
    } else {
      set path [lindex $paths 0]
      puts [format "%sport %s %s %s %.1f %s -> %s, %d cells" $prefix $name $own $far [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]] \
        [rz_path_cells $path]]
    }
  }

  # Pins of the parts timed alone, grouped as in their budgets
  global abstracts abstract_cells
  foreach master $abstracts {
    set groups [dict create]
    foreach cell $abstract_cells {
      if {[get_property $cell ref_name] ne $master} continue
      foreach pin [get_pins -of_objects $cell] {
        set lib_pin [get_property $pin lib_pin_name]
        if {$lib_pin eq "clk_i"} continue
        dict lappend groups [lindex [rz_budget_entry $master $lib_pin] 0] $pin
      }
    }
    dict for {name pins} $groups {
      lassign [rz_budget_class $master $name] own far
      if {[get_property [lindex $pins 0] direction] eq "input"} {
        set paths [find_timing_paths -path_delay max -to $pins -group_path_count 1 -sort_by_slack]
      } else {
        set paths [find_timing_paths -path_delay max -from $pins -group_path_count 1 -sort_by_slack]
      }
      if {[llength $paths] == 0} {
        puts "${prefix}pin $master/$name $own $far none"
      } else {
        set path [lindex $paths 0]
        puts [format "%spin %s/%s %s %s %.1f %s -> %s, %d cells" $prefix $master $name $own $far \
          [get_property $path slack] [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]] [rz_path_cells $path]]
      }
    }
  }
}

# Buffering and sizing. The state after repair_design is reported too,
# because repair_timing can take long on the larger units.
set_max_fanout 16 [current_design]
repair_design
rz_report "sized"
rz_paths "sized "

# Only the worst paths are repaired, not every failing endpoint, to keep the
# bank and the crossbar inside the time limit
repair_timing -setup -setup_margin 0 -repair_tns 0
estimate_parasitics -placement
rz_report "after repair"
report_checks -path_delay max -digits 1 -fields {fanout cap slew}
report_worst_slack -min -digits 1

rz_paths ""
puts "== failing endpoints"
report_checks -path_delay max -format end -group_path_count 1000000 -slack_max 0 -digits 1
