# Sourced before the flow's CTS and global routing steps. Each RAM input
# needs hold buffers against the macro's 50 ps hold time, and in a small
# part with a wide RAM (rz_l1_fill, 512 data bits) they outnumber the
# resizer's default cap of a fifth of the cells, so the cap is raised to as
# many buffers as the part has cells.
if { [info procs rz_flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper rz_flow_repair_timing_helper
  proc repair_timing_helper { args } {
    rz_flow_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
