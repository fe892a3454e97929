# Yosys step after elaboration: each RAM wrapper over 4,096 bits becomes the
# macro that syn/pnr/rams.py wrote for its size. The wrappers are told apart
# by instance here, because the flow's SYNTH_BLACKBOXES names a source module
# and so would take every size of a wrapper, small ones included.
set file [open $::env(PNR_RAM_DIR)/rams.txt]
set lines [split [string trim [read $file]] "\n"]
close $file

foreach line $lines {
  if { $line eq "" } {
    continue
  }
  lassign [split $line " "] module cell
  puts "RAM $module as $cell"
  chtype -map $module $cell
}
