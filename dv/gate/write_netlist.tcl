# =============================================================================
# write_netlist.tcl
# Flat Verilog netlist from a synthesized database
# =============================================================================

read_db $::env(GATE_ODB)
write_verilog $::env(GATE_NETLIST)
