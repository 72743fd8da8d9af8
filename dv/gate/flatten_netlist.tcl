# =============================================================================
# flatten_netlist.tcl
# Flat Verilog netlist from the per-module netlist files
# =============================================================================

set platform $::env(FLOW_HOME)/platforms/asap7

# Libraries
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $::env(GATE_MACROS) {
  read_lef $platform/lef/$macro.lef
}

# Modules, linked flat under the netlist top
foreach file [glob $::env(GATE_MODULES)/*.v] {
  read_verilog $file
}
link_design $::env(GATE_TOP)
write_verilog $::env(GATE_NETLIST)
