# Worst slack per corner and unrouted nets of a finished layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/signoff.rpt
file delete $report
foreach corner $::env(CORNERS) {
  foreach path_delay {max min} {
    set ends [find_timing_paths -path_delay $path_delay -corner $corner -group_path_count 1]
    if { [llength $ends] == 0 } {
      error "no timed path at corner $corner"
    }
    set slack [lindex [lsort -real [lmap end $ends { $end slack }]] 0]
    set slack [sta::format_time $slack 1]
    set fileId [open $report a]
    puts $fileId "$corner $path_delay $slack"
    close $fileId
  }
}

# A net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] ne "SIGNAL" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
set fileId [open $report a]
puts $fileId "unrouted $unrouted"
close $fileId
