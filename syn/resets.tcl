# =============================================================================
# resets.tcl
# Reset paths left out of timing before placement
# =============================================================================

set core_reset [get_nets -quiet rst_n_r]
if {[llength $core_reset] > 0} {
  set_false_path -through $core_reset
} else {
  set port [get_ports -quiet i_rst_n]
  if {[llength $port] > 0} {
    set_false_path -from $port
  }
}

set port [get_ports -quiet i_presetn]
if {[llength $port] > 0} {
  set_false_path -from $port
}
