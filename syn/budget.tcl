# Port budgets between the units of rz_scc

# Every port that crosses from one unit to another gets a share of the cycle
# on each side, and a tenth of the cycle is kept for each wire between two
# units. A side is "flop" when its port goes straight to or from a flop or a
# RAM, and "logic" when gates sit between the port and the flops. A logic
# side facing a flop gets most of the cycle, and two flop sides split what
# is left evenly. Two logic sides never meet, so a port classed that way is
# an error. A "const" port is tied at the top level.
set rz_budget_own_share [dict create \
    logic,flop  0.65 \
    flop,logic  0.25 \
    flop,flop   0.45]

# The far side can change no sooner than one flop's clock to output at the
# fast corner (32 ps for DFFHQNx1), and a far flop's hold time is left to
# the clock uncertainty.
set rz_budget_min_input 30
set rz_budget_min_output 0

# Port classes as port, own side, far side
set rz_budget_ports [dict create]

# Outside the block, the CUs, the AXI slaves and the APB master are taken to
# register their side.
dict set rz_budget_ports rz_l1 {
  rst_ni                 flop  flop
  cu_req_valid_i         logic flop
  cu_req_ready_o         flop  flop
  cu_req_i               logic flop
  cu_rsp_valid_o         logic flop
  cu_rsp_o               logic flop
  xreq_valid_o           flop  logic
  xreq_o                 flop  flop
  xreq_banks_o           flop  logic
  xreq_lane_o            flop  logic
  xreq_credit_normal_i   flop  flop
  xreq_credit_reserved_i flop  flop
  xrsp_valid_i           flop  flop
  xrsp_i                 flop  flop
  cfg_wcb_high_water_i   flop  flop
  cfg_wcb_age_limit_i    flop  flop
  flush_req_i            logic flop
  flush_done_o           flop  logic
  inval_req_i            logic flop
}

dict set rz_budget_ports rz_xbar {
  rst_ni                     flop  flop
  cu_req_valid_i             logic flop
  cu_req_i                   flop  flop
  cu_req_banks_i             logic flop
  cu_req_lane_i              logic flop
  cu_req_credit_normal_o     flop  flop
  cu_req_credit_reserved_o   flop  flop
  bank_req_valid_o           flop  logic
  bank_req_ready_i           logic flop
  bank_req_o                 flop  logic
  bank_req_lane_o            flop  logic
  bank_done_valid_i          logic flop
  bank_done_cu_i             logic flop
  bank_done_lane_i           logic flop
  bank_done_retry_i          logic flop
  bank_rsp_valid_i           logic flop
  bank_rsp_i                 flop  flop
  bank_rsp_cu_i              logic flop
  bank_rsp_lane_i            logic flop
  bank_rsp_credit_normal_o   flop  flop
  bank_rsp_credit_reserved_o flop  flop
  cu_rsp_valid_o             flop  flop
  cu_rsp_o                   flop  flop
}

# Parts of the crossbar that are timed alone. A part port wired straight to
# a port of the crossbar takes that port's class.
dict set rz_budget_ports rz_xbar_req_bank {
  rst_ni            flop  flop
  push_valid_i      logic flop
  push_select_i     logic flop
  push_lane_i       logic flop
  push_flit_i       flop  flop
  req_valid_o       flop  logic
  req_ready_i       logic flop
  req_o             flop  logic
  req_lane_o        flop  logic
  done_valid_i      logic flop
  done_cu_i         logic flop
  done_lane_i       logic flop
  done_retry_i      logic flop
  credit_normal_o   flop  flop
  credit_reserved_o flop  flop
}

dict set rz_budget_ports rz_xbar_rsp_cu {
  rst_ni            flop  flop
  cu_index_i        const const
  push_valid_i      logic flop
  push_cu_i         logic flop
  push_lane_i       logic flop
  push_flit_i       flop  flop
  rsp_valid_o       flop  flop
  rsp_o             flop  flop
  credit_normal_o   flop  flop
  credit_reserved_o flop  flop
}

dict set rz_budget_ports rz_l2_bank {
  rst_ni                 flop  flop
  bank_index_i           const const
  xreq_valid_i           logic flop
  xreq_ready_o           flop  logic
  xreq_i                 logic flop
  xreq_lane_i            logic flop
  xreq_done_valid_o      flop  logic
  xreq_done_cu_o         flop  logic
  xreq_done_lane_o       flop  logic
  xreq_done_retry_o      flop  logic
  xrsp_valid_o           flop  logic
  xrsp_o                 flop  flop
  xrsp_cu_o              flop  logic
  xrsp_lane_o            flop  logic
  xrsp_credit_normal_i   flop  flop
  xrsp_credit_reserved_i flop  flop
  mem_rd_valid_o         flop  logic
  mem_rd_ready_i         logic flop
  mem_rd_o               flop  logic
  mem_fill_valid_i       logic flop
  mem_fill_i             logic flop
  mem_wb_valid_o         flop  logic
  mem_wb_ready_i         logic flop
  mem_wb_o               flop  logic
  mem_drain_req_o        flop  logic
  mem_drain_done_i       logic flop
  err_valid_o            logic flop
  err_addr_o             logic flop
  err_cu_o               logic flop
  maint_req_i            logic flop
  maint_invalidate_i     logic flop
  maint_done_o           flop  logic
  event_promotion_o      flop  flop
  event_drain_cmd_o      flop  flop
  event_evict_pending_o  flop  flop
}

dict set rz_budget_ports rz_mem_port {
  rst_ni         flop  flop
  rd_valid_i     logic flop
  rd_ready_o     flop  logic
  rd_i           logic flop
  fill_valid_o   flop  logic
  fill_o         flop  logic
  wb_valid_i     logic flop
  wb_ready_o     flop  logic
  wb_i           logic flop
  drain_req_i    logic flop
  drain_done_o   flop  logic
  axi_req_o      logic flop
  axi_rsp_i      logic flop
  rd_err_valid_o flop  flop
  rd_err_addr_o  flop  flop
  wr_err_valid_o flop  flop
  wr_err_addr_o  flop  flop
}

dict set rz_budget_ports rz_ctrl {
  rst_ni                  flop  flop
  apb_req_i               logic flop
  apb_rsp_o               flop  flop
  irq_o                   logic flop
  cfg_wcb_high_water_o    flop  flop
  cfg_wcb_age_limit_o     flop  flop
  port_rd_err_valid_i     flop  flop
  port_rd_err_addr_i      flop  flop
  port_wr_err_valid_i     flop  flop
  port_wr_err_addr_i      flop  flop
  bank_err_valid_i        flop  logic
  bank_err_addr_i         flop  logic
  bank_err_cu_i           flop  logic
  l1_flush_req_o          flop  logic
  l1_flush_done_i         logic flop
  l1_inval_req_o          flop  logic
  bank_maint_req_o        flop  logic
  bank_maint_invalidate_o flop  logic
  bank_maint_done_i       logic flop
  event_promotion_i       flop  flop
  event_drain_cmd_i       flop  flop
  event_evict_pending_i   flop  flop
}

# Both resets leave flops and reach clear pins in the units. The block's
# rst_ni is asynchronous, so its class only sets the delay to the
# synchronizer's own clear pins.
dict set rz_budget_ports rz_reset_sync {
  rst_ni      flop flop
  rst_no      flop flop
  ctrl_rst_no flop flop
}

# Table entry of a port of the unit: its prefix, own and far class
proc rz_budget_entry {unit name} {
  global rz_budget_ports
  set found ""
  foreach {prefix own far} [dict get $rz_budget_ports $unit] {
    if {[string match "${prefix}*" $name]} {
      if {$found ne ""} {
        error "$unit port $name matches $prefix and [lindex $found 0]"
      }
      set found [list $prefix $own $far]
    }
  }
  if {$found eq ""} {
    error "$unit port $name has no budget"
  }
  return $found
}

proc rz_budget_class {unit name} {
  return [lrange [rz_budget_entry $unit $name] 1 2]
}

proc rz_budget_share {own far} {
  global rz_budget_own_share
  if {![dict exists $rz_budget_own_share $own,$far]} {
    error "no share for a $own side facing $far"
  }
  return [dict get $rz_budget_own_share $own,$far]
}

# Sets the input and output delays of every port of the unit but the clock.
# A port missing from the table, or matched twice, is an error.
proc rz_budget_apply {unit clock} {
  global rz_budget_own_share rz_budget_min_input rz_budget_min_output rz_budget_ports
  if {![dict exists $rz_budget_ports $unit]} {
    error "no port budget for $unit"
  }
  set period [get_property [get_clocks $clock] period]
  set clock_ports [list]
  foreach source [get_property [get_clocks $clock] sources] {
    lappend clock_ports [get_full_name $source]
  }
  set done [dict create]

  foreach {name own far} [dict get $rz_budget_ports $unit] {
    set ports [get_ports -quiet "${name}*"]
    if {[llength $ports] == 0} {
      error "$unit has no port $name"
    }
    foreach port $ports {
      set port_name [get_full_name $port]
      if {[dict exists $done $port_name]} {
        error "$unit port $port_name matches $name and [dict get $done $port_name]"
      }
      dict set done $port_name $name
    }

    # Tied to the bank index at the top, so nothing is launched from it
    if {$own eq "const"} {
      set_false_path -from $ports
      continue
    }

    set external [expr {(1.0 - [rz_budget_share $own $far]) * $period}]
    set inputs [list]
    set outputs [list]
    foreach port $ports {
      if {[get_property $port direction] eq "input"} {
        lappend inputs $port
      } else {
        lappend outputs $port
      }
    }
    if {[llength $inputs] > 0} {
      set_input_delay -max $external -clock $clock $inputs
      set_input_delay -min $rz_budget_min_input -clock $clock $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay -max $external -clock $clock $outputs
      set_output_delay -min $rz_budget_min_output -clock $clock $outputs
    }
  }

  foreach port [get_ports *] {
    set port_name [get_full_name $port]
    if {![dict exists $done $port_name] && [lsearch -exact $clock_ports $port_name] < 0} {
      error "$unit port $port_name has no budget"
    }
  }
}
