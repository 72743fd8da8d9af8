# =============================================================================
# constraint.sdc
# Clocks and port delays of the adapter and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# The flow reads the synthesis clock period from the first line that sets it.
set clk_period  1667
set pclk_period 10000

create_clock -name clk -period $clk_period [get_ports i_clk]

set pclk_port [get_ports -quiet i_pclk]
if {[llength $pclk_port] > 0} {
  create_clock -name pclk -period $pclk_period $pclk_port
}

# -----------------------------------------------------------------------------
# Design and port groups
# -----------------------------------------------------------------------------
set snz_design snz_d2d_top
if {[info exists ::env(DESIGN_NAME)]} {
  set snz_design $::env(DESIGN_NAME)
}
set snz_top [expr {$snz_design eq "snz_d2d_top"}]

# APB port and its reset belong to i_pclk, every other port to i_clk
set pclk_patterns {i_presetn i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*
                   o_prdata* o_pready o_pslverr}

# Unit ports that are pins of the adapter keep the chip budget in a unit run
set chip_patterns {i_cxs* o_cxs* i_phy_* o_phy_* i_sb_rx_* o_sb_tx_* o_irq}

proc snz_match {port patterns} {
  set name [get_full_name $port]
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

set clk_inputs   {}
set clk_outputs  {}
set pclk_inputs  {}
set pclk_outputs {}
set unit_inputs  {}
set unit_outputs {}
foreach port [all_inputs -no_clocks] {
  if {[snz_match $port $pclk_patterns]} {
    lappend pclk_inputs $port
  } elseif {$snz_top || [snz_match $port $chip_patterns]} {
    lappend clk_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
foreach port [all_outputs] {
  if {[snz_match $port $pclk_patterns]} {
    lappend pclk_outputs $port
  } elseif {$snz_top || [snz_match $port $chip_patterns]} {
    lappend clk_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# -----------------------------------------------------------------------------
# Clock reference of the port delays
# -----------------------------------------------------------------------------
# A unit run measures every port delay from the clock at one register of the
# unit instead of the clock pin. After clock tree synthesis the neighbouring
# units see about the same insertion delay, so it must not be charged to one
# side of the port. Before the tree is built the delays are unchanged.
proc snz_reference {clock} {
  set pins {}
  foreach pin [all_registers -clock $clock -clock_pins] {
    lappend pins [get_full_name $pin]
  }
  if {[llength $pins] == 0} {
    return {}
  }
  return [list -reference_pin [get_pins [lindex [lsort $pins] 0]]]
}

set clk_ref  {}
set pclk_ref {}
if {!$snz_top} {
  set clk_ref [snz_reference clk]
  if {[llength $pclk_port] > 0} {
    set pclk_ref [snz_reference pclk]
  }
}

# -----------------------------------------------------------------------------
# Chip boundary delays
# -----------------------------------------------------------------------------
# Share of the period taken outside the adapter
set io_max_share 0.30
set in_min       50
set out_min      -30

set clk_io_max [expr {$clk_period * $io_max_share}]
if {[llength $clk_inputs] > 0} {
  set_input_delay  -max $clk_io_max -clock clk {*}$clk_ref $clk_inputs
  set_input_delay  -min $in_min     -clock clk {*}$clk_ref $clk_inputs
}
if {[llength $clk_outputs] > 0} {
  set_output_delay -max $clk_io_max -clock clk {*}$clk_ref $clk_outputs
  set_output_delay -min $out_min    -clock clk {*}$clk_ref $clk_outputs
}

# -----------------------------------------------------------------------------
# Unit boundary delays
# -----------------------------------------------------------------------------
# Every signal between units leaves its unit from a register. An input is
# therefore valid one clock-to-output time after the edge, and an output may
# take no more than that time, so that any logic behind an output fails.
set unit_launch 250
set unit_in_max  $unit_launch
set unit_out_max [expr {$clk_period - $unit_launch}]

if {[llength $unit_inputs] > 0} {
  set_input_delay  -max $unit_in_max  -clock clk {*}$clk_ref $unit_inputs
  set_input_delay  -min $in_min       -clock clk {*}$clk_ref $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -max $unit_out_max -clock clk {*}$clk_ref $unit_outputs
  set_output_delay -min $out_min      -clock clk {*}$clk_ref $unit_outputs
}

# -----------------------------------------------------------------------------
# Unit boundary exceptions
# -----------------------------------------------------------------------------
# Each row is a combinational path between two units: the module, its port,
# the direction seen from that module, and the time after the clock edge by
# which the signal must be valid. Both ends use the same time.
#
# Stream pop from the egress into the unpacker head. The pop is the ready of
# the registered head window, which the unpacker reloads at the popped
# position in the same clock. A registered pop would leave the window stale
# for one clock and cost one clock of lane-to-egress latency.
#
# Payload ready from link_tx into the packer's output and skid registers.
# An acknowledge frees its retry entry in the clock it arrives and that entry
# can be written in the same clock, which the 128-clock round trip needs, and
# a NAK blocks the take of its own clock so that the one-port buffer can read.
# The transmit link layer of FEC mode keeps the same payload ready.
#
# NAK take from the FEC transmit link layer into the receive link layer. The
# head run leaves the NAK send queue in the clock its header takes it, so the
# flit of the next clock carries the next run.
set unit_exceptions {
  snz_cxs_egress   o_str_pop         out  750
  snz_unpacker     i_str_pop         in   750
  snz_link_tx      o_pay_ready       out  667
  snz_link_tx_fec  o_pay_ready       out  667
  snz_packer       i_pay_ready       in   667
  snz_link_tx_fec  o_nak_take        out  500
  snz_link_rx_fec  i_nak_take        in   500
}

proc snz_ports_named {ports name} {
  set found {}
  foreach port $ports {
    regsub {\[.*$} [get_full_name $port] {} base
    if {$base eq $name} {
      lappend found $port
    }
  }
  return $found
}

if {!$snz_top} {
  foreach {module name direction valid} $unit_exceptions {
    if {$module ne $snz_design} {
      continue
    }
    if {$direction eq "in"} {
      set ports [snz_ports_named $unit_inputs $name]
      if {[llength $ports] == 0} {
        error "no input $name on $module"
      }
      set_input_delay -max $valid -clock clk {*}$clk_ref $ports
    } else {
      set ports [snz_ports_named $unit_outputs $name]
      if {[llength $ports] == 0} {
        error "no output $name on $module"
      }
      set_output_delay -max [expr {$clk_period - $valid}] -clock clk {*}$clk_ref $ports
    }
  }
}

# -----------------------------------------------------------------------------
# APB clock domain
# -----------------------------------------------------------------------------
if {[llength $pclk_port] > 0} {
  set pclk_io_max [expr {$pclk_period * $io_max_share}]
  if {[llength $pclk_inputs] > 0} {
    set_input_delay  -max $pclk_io_max -clock pclk {*}$pclk_ref $pclk_inputs
    set_input_delay  -min $in_min      -clock pclk {*}$pclk_ref $pclk_inputs
  }
  if {[llength $pclk_outputs] > 0} {
    set_output_delay -max $pclk_io_max -clock pclk {*}$pclk_ref $pclk_outputs
    set_output_delay -min $out_min     -clock pclk {*}$pclk_ref $pclk_outputs
  }

  # The clocks have no phase relation, so every crossing passes through
  # snz_sync_bit or carries a word held stable while a synchronized request or
  # acknowledge is up. The register bridge samples its held command and
  # response once that handshake is seen, about one i_clk period after the
  # request, so every path between the clocks is bounded to one i_clk period
  # of data path. Hold has no meaning between the two clocks.
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $clk_period
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
}
