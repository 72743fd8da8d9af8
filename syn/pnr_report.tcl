# =============================================================================
# pnr_report.tcl
# Timing per corner and routing state after finishing
# =============================================================================

# Sourced by the flow after its final report, with the final parasitics
# loaded. Writes one line per item to pnr_signoff.rpt in the reports folder.

set report_name $::env(REPORTS_DIR)/pnr_signoff.rpt
set report [open $report_name w]

# -----------------------------------------------------------------------------
# Setup and hold slack per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [sta::worst_slack -corner $corner $min_max]
    set tns [sta::total_negative_slack -corner $corner $min_max]
    puts $report [format "timing %s %s wns %.2f tns %.2f" $corner $check $wns $tns]
  }
}

# Endpoints failing at any corner, with the worst path of each check
set_cmd_units -time ps
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $::env(REPORTS_DIR)/pnr_setup.rpt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $::env(REPORTS_DIR)/pnr_hold.rpt

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# A port counts as unconstrained at one delay when a path runs through it
# and no constrained path of that delay does.
set port_count 0
set open_max   0
set open_min   0
set no_path    0
set clock_ports [get_ports -quiet {i_clk i_pclk}]
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  if {[lsearch -exact $clock_ports $port] >= 0} {
    continue
  }
  incr port_count
  if {[get_property $port direction] eq "input"} {
    set side -from
  } else {
    set side -to
  }
  set any [llength [find_timing_paths $side $port -path_delay min_max -unconstrained \
                      -group_path_count 1 -endpoint_path_count 1]]
  if {$any == 0} {
    incr no_path
    continue
  }
  foreach {delay counter} {max open_max min open_min} {
    set paths [find_timing_paths $side $port -path_delay $delay \
                 -group_path_count 1 -endpoint_path_count 1]
    set timed 0
    foreach path $paths {
      set slack [get_property $path slack]
      if {[string is double -strict $slack] && abs($slack) < 1e20} {
        set timed 1
      }
    }
    if {!$timed} {
      incr $counter
    }
  }
}
puts $report "ports checked $port_count"
puts $report "ports unconstrained max $open_max"
puts $report "ports unconstrained min $open_min"
puts $report "ports without path $no_path"

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with more than one pin and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets unrouted $unrouted"

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set die   [$block getDieArea]
set die_w [expr {double([$die dx]) / $dbu}]
set die_h [expr {double([$die dy]) / $dbu}]
set core  [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set cell_area 0.0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $report [format "die %.2f %.2f" $die_w $die_h]
puts $report [format "utilization %.1f" [expr {100.0 * $cell_area / $core_area}]]
puts $report "instances $cells"
close $report
