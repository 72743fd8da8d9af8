# =============================================================================
# ports.tcl
# Worst slow-corner path through named unit ports
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set out_dir $::env(SNZ_REPORT_DIR)
set corner  WC

# Same reset exception as syn/sta.tcl
source [file join [file dirname [info script]] resets.tcl]

# Port or bus of that name. OpenSTA throws on a bus pattern that matches
# nothing, which counts as no port.
proc snz_ports {name} {
  set ports [get_ports -quiet $name]
  if {[llength $ports] == 0 && [catch {get_ports -quiet "${name}\[*\]"} ports]} {
    set ports {}
  }
  return $ports
}

# -----------------------------------------------------------------------------
# One row per port: worst path to an output, or from an input
# -----------------------------------------------------------------------------
# A name that matches no port, or a port with no constrained path, stops the
# run, so that a missing row cannot pass for a met budget.
set rows {}
foreach name $::env(SNZ_PORTS) {
  set ports [snz_ports $name]
  if {[llength $ports] == 0} {
    error "no port $name on $::env(DESIGN_NAME)"
  }
  if {[string match o_* $name]} {
    set ends [find_timing_paths -path_delay max -corner $corner -to $ports \
                -group_path_count 1 -endpoint_path_count 1]
  } else {
    set ends [find_timing_paths -path_delay max -corner $corner -from $ports \
                -group_path_count 1 -endpoint_path_count 1]
  }
  if {[llength $ends] == 0} {
    error "no constrained path through $name"
  }
  set end [lindex $ends 0]
  lappend rows [format "port         %-16s %s ps from %s to %s" $name \
                  [format %.1f [get_property $end slack]] \
                  [get_full_name [get_property $end startpoint]] \
                  [get_full_name [get_property $end endpoint]]]
}

set summary [open $out_dir/ports.txt w]
foreach row $rows {
  puts $summary $row
}
close $summary

# -----------------------------------------------------------------------------
# Full paths
# -----------------------------------------------------------------------------
set report_file $out_dir/ports.rpt
file delete -force $report_file
foreach name $::env(SNZ_PORTS) {
  set ports [snz_ports $name]
  if {[string match o_* $name]} {
    report_checks -path_delay max -corner $corner -to $ports \
      -fields {fanout cap slew} -digits 1 >> $report_file
  } else {
    report_checks -path_delay max -corner $corner -from $ports \
      -fields {fanout cap slew} -digits 1 >> $report_file
  }
}
