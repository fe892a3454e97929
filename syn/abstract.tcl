# Timing and LEF abstracts of parts timed alone:
# tclsh abstract.tcl <budget.tcl> <period ps> <out.lib> <out.lef> {<part> <port list>}...
lassign $argv budget_file period lib_file lef_file
source $budget_file

# Port lists hold one port a line: name, direction and, for a bus, its range
proc read_ports {file} {
  set ports [list]
  set channel [open $file]
  while {[gets $channel line] >= 0} {
    if {[llength $line] >= 2} { lappend ports $line }
  }
  close $channel
  return $ports
}

set lib [open $lib_file w]
set lef [open $lef_file w]
puts $lib "library (rz_part_abstract) {
  delay_model : table_lookup;
  time_unit : \"1ps\";
  voltage_unit : \"1V\";
  current_unit : \"1mA\";
  capacitive_load_unit (1,ff);
  pulling_resistance_unit : \"1kohm\";
  leakage_power_unit : \"1pW\";
  nom_process : 1; nom_temperature : 100; nom_voltage : 0.63;
  input_threshold_pct_rise : 50; input_threshold_pct_fall : 50;
  output_threshold_pct_rise : 50; output_threshold_pct_fall : 50;
  slew_lower_threshold_pct_rise : 20; slew_upper_threshold_pct_rise : 80;
  slew_lower_threshold_pct_fall : 20; slew_upper_threshold_pct_fall : 80;"
puts $lef "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;"

foreach {part port_file} [lrange $argv 4 end] {
  set ports [read_ports $port_file]

  # An input must arrive by the part's share before the edge, and an output
  # comes the part's share after it, as the part's own run assumes.
  puts $lib "  cell ($part) \{\n    area : 0;\n    dont_touch : true;\n    dont_use : true;"
  set types [dict create]
  foreach port $ports {
    lassign $port name direction high low
    if {$high ne "" && ![dict exists $types $high,$low]} {
      set type ${part}_${high}_$low
      dict set types $high,$low $type
      set width [expr {abs($high - $low) + 1}]
      set downto [expr {$high >= $low ? "true" : "false"}]
      puts $lib "    type ($type) { base_type : array; data_type : bit; bit_width : $width;\
        bit_from : $high; bit_to : $low; downto : $downto; }"
    }
  }
  foreach port $ports {
    lassign $port name direction high low
    if {$name eq "clk_i"} {
      puts $lib "    pin (clk_i) { direction : input; capacitance : 1; clock : true; }"
      continue
    }
    lassign [rz_budget_class $part $name] own far
    if {$high eq ""} {
      puts $lib "    pin ($name) \{ direction : $direction; capacitance : 1;"
    } else {
      puts $lib "    bus ($name) \{ bus_type : [dict get $types $high,$low]; direction : $direction; capacitance : 1;"
    }
    if {$own ne "const"} {
      set share [format %.1f [expr {[rz_budget_share $own $far] * $period}]]
      if {$direction eq "input"} {
        puts $lib "      timing () { related_pin : clk_i; timing_type : setup_rising;\
          rise_constraint (scalar) { values (\"$share\"); } fall_constraint (scalar) { values (\"$share\"); } }"
        puts $lib "      timing () { related_pin : clk_i; timing_type : hold_rising;\
          rise_constraint (scalar) { values (\"0\"); } fall_constraint (scalar) { values (\"0\"); } }"
      } else {
        puts $lib "      timing () { related_pin : clk_i; timing_type : rising_edge;\
          cell_rise (scalar) { values (\"$share\"); } cell_fall (scalar) { values (\"$share\"); }\
          rise_transition (scalar) { values (\"20\"); } fall_transition (scalar) { values (\"20\"); } }"
      }
    }
    puts $lib "    \}"
  }
  puts $lib "  \}"

  # The pins sit in columns of a thousand on M4, as for the RAM black boxes
  set pins [list]
  foreach port $ports {
    lassign $port name direction high low
    set direction [string toupper $direction]
    if {$high eq ""} {
      lappend pins [list $name $direction]
    } else {
      set step [expr {$high >= $low ? -1 : 1}]
      for {set bit $high} {1} {incr bit $step} {
        lappend pins [list "$name\[$bit\]" $direction]
        if {$bit == $low} break
      }
    }
  }
  set columns [expr {([llength $pins] + 999) / 1000}]
  puts $lef "MACRO $part\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE [format %.3f [expr {$columns * 0.1 + 0.1}]] BY 50 ;"
  set row 0
  foreach pin $pins {
    lassign $pin label direction
    set x [expr {$row / 1000 * 0.1}]
    set y [expr {0.1 + $row % 1000 * 0.048}]
    puts $lef "  PIN $label\n    DIRECTION $direction ;\n    USE SIGNAL ;\n    PORT\n      LAYER M4 ;"
    puts $lef [format "        RECT %.3f %.3f %.3f %.3f ;" $x $y [expr {$x + 0.024}] [expr {$y + 0.024}]]
    puts $lef "    END\n  END $label"
    incr row
  }
  puts $lef "END $part"
}

puts $lib "}"
puts $lef "END LIBRARY"
close $lib
close $lef
