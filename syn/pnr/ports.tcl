# Port delays of one run against clk. Before the clock tree is built they
# are taken from the clock port. After CTS, syn/pnr/repair.tcl sets them
# again from the clock pin of a flop of the tree (-reference_pin), so that a
# far flop sees its clock edge when ours do, as the budget assumes, in every
# corner. Against the clock port itself, every input would come early by the
# whole tree and need hold buffers to match.
proc rz_port_delays { reference } {
  global rz_budget_ports rz_port_reference
  set period [get_property [get_clocks clk] period]
  set clock_ports [get_ports -quiet clk_i]
  set data_inputs [delete_from_list [all_inputs] $clock_ports]
  set rz_port_reference $reference

  # Units of the top level take the budget that synthesis uses. The parts
  # have no entry there, so a neighbour takes 30 percent of the cycle on
  # either side of each port, an input changes no sooner than 100 ps after
  # the edge and an output must hold 50 ps past it.
  # After the power grid is built, VDD and VSS are ports of the design too,
  # and rz_budget_apply must not see them
  rename set_input_delay rz_sdc_set_input_delay
  rename set_output_delay rz_sdc_set_output_delay
  rename get_ports rz_sdc_get_ports
  proc set_input_delay { args } { rz_sdc_set_input_delay {*}[rz_port_reference $args] }
  proc set_output_delay { args } { rz_sdc_set_output_delay {*}[rz_port_reference $args] }
  proc get_ports { args } {
    set ports [list]
    foreach port [rz_sdc_get_ports {*}$args] {
      set term [[ord::get_db_block] findBTerm [get_full_name $port]]
      if { $term eq "NULL" || [$term getSigType] ni {POWER GROUND} } {
        lappend ports $port
      }
    }
    return $ports
  }
  if { [dict exists $rz_budget_ports $::env(PNR_BUDGET_UNIT)] } {
    rz_budget_apply $::env(PNR_BUDGET_UNIT) clk
  } else {
    set_input_delay -max [expr {0.3 * $period}] -clock clk $data_inputs
    set_input_delay -min 100 -clock clk $data_inputs
    set_output_delay -max [expr {0.3 * $period}] -clock clk [all_outputs]
    set_output_delay -min -50 -clock clk [all_outputs]
  }
  rename set_input_delay ""
  rename set_output_delay ""
  rename get_ports ""
  rename rz_sdc_set_input_delay set_input_delay
  rename rz_sdc_set_output_delay set_output_delay
  rename rz_sdc_get_ports get_ports
}

# rz_budget_apply sets its delays with the plain commands, so they are
# routed through this while it runs
proc rz_port_reference { arguments } {
  global rz_port_reference
  if { $rz_port_reference eq "" } {
    return $arguments
  }
  return [list -reference_pin $rz_port_reference {*}$arguments]
}
