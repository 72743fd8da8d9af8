# =============================================================================
# sta.tcl
# Slow-corner timing and size report after synthesis
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# The whole large build is timed from its linked Verilog netlist
set design_file 1_synth.odb
if {[info exists ::env(SNZ_NETLIST)]} {
  set design_file $::env(SNZ_NETLIST)
}
load_design $design_file 1_synth.sdc

set out_dir   $::env(SNZ_REPORT_DIR)
set corner    WC
set path_rows 5

# Resets have no buffer tree before placement, so their paths are left out
# here and timed after clock tree synthesis in the layout flow. A unit takes
# the core reset at its i_rst_n port from the register rst_n_r of the top
# level, whose input from the pin is timed here.
source [file join [file dirname [info script]] resets.tcl]

# -----------------------------------------------------------------------------
# Cell and macro counts
# -----------------------------------------------------------------------------
set cells  0
set flops  0
set macros 0
set area   0.0
set dbu    [[ord::get_db_tech] getDbUnitsPerMicron]
set macro_masters [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    dict incr macro_masters [$master getName]
  } else {
    incr cells
    if {[regexp {^(DFF|SDF|ASYNC_DFF)} [$master getName]]} {
      incr flops
    }
  }
}

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
# Read every path end before any other timing command, which frees them.
set rows {}
set ends [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
            -group_path_count $path_rows -endpoint_path_count 1 -unique_paths_to_endpoint]
foreach end [lrange $ends 0 [expr {$path_rows - 1}]] {
  lappend rows [list [format %.1f [get_property $end slack]] \
                     [get_full_name [get_property $end startpoint]] \
                     [get_full_name [get_property $end endpoint]]]
}
if {[llength $rows] == 0} {
  error "no constrained path at corner $corner"
}

# Worst path of one kind, free of the others: register to register, input to
# register, register to output and input to output
proc snz_worst {corner from to} {
  set ends [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
              -from $from -to $to -group_path_count 1 -endpoint_path_count 1]
  foreach end [lrange $ends 0 0] {
    return "[format %.1f [get_property $end slack]] ps from\
      [get_full_name [get_property $end startpoint]] to [get_full_name [get_property $end endpoint]]"
  }
  return none
}

# Each of these queries searches the whole netlist again, which takes hours
# on the linked large build, so that run leaves them out.
set kinds 1
if {[info exists ::env(SNZ_STA_KINDS)]} {
  set kinds $::env(SNZ_STA_KINDS)
}
if {$kinds} {
  set reg_wns  [snz_worst $corner [all_registers -clock_pins] [all_registers -data_pins]]
  set in_wns   [snz_worst $corner [all_inputs -no_clocks] [all_registers -data_pins]]
  set out_wns  [snz_worst $corner [all_registers -clock_pins] [all_outputs]]
  set thru_wns [snz_worst $corner [all_inputs -no_clocks] [all_outputs]]
} else {
  set reg_wns  "not timed"
  set in_wns   "not timed"
  set out_wns  "not timed"
  set thru_wns "not timed"
}

set wns        [lindex $rows 0 0]
set tns        [sta::format_time [sta::total_negative_slack_cmd max] 1]
set violations [sta::endpoint_violation_count max]

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set summary [open $out_dir/summary.txt w]
puts $summary "design       $::env(DESIGN_NAME)"
puts $summary "corner       $corner"
puts $summary "clk_period   [format %.0f [get_property [get_clocks clk] period]] ps"
puts $summary "worst_slack  $wns ps"
puts $summary "total_neg    $tns ps"
puts $summary "reg_to_reg   $reg_wns"
puts $summary "in_to_reg    $in_wns"
puts $summary "reg_to_out   $out_wns"
puts $summary "in_to_out    $thru_wns"
puts $summary "failing_ends $violations"
puts $summary "cells        $cells"
puts $summary "flops        $flops"
puts $summary "area         [format %.1f $area] um2"
puts $summary "macros       $macros"
dict for {name count} $macro_masters {
  puts $summary "macro        $name $count"
}
set rank 0
foreach row $rows {
  incr rank
  lassign $row slack start stop
  puts $summary "path$rank        $slack ps from $start to $stop"
}
close $summary

# -----------------------------------------------------------------------------
# Full reports
# -----------------------------------------------------------------------------
set report_file $out_dir/timing.rpt
report_checks -path_delay max -corner $corner -group_path_count $path_rows \
  -endpoint_path_count 1 -unique_paths_to_endpoint -fields {fanout cap slew} \
  -digits 1 > $report_file
if {$kinds} {
  report_checks -path_delay max -corner $corner -from [all_registers -clock_pins] \
    -to [all_registers -data_pins] -group_path_count $path_rows -endpoint_path_count 1 \
    -unique_paths_to_endpoint -fields {fanout cap slew} -digits 1 >> $report_file
}
sta::redirect_file_append_begin $report_file
report_design_area
report_cell_usage
sta::redirect_file_end
