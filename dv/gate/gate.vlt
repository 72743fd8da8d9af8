// =============================================================================
// gate.vlt
// Tool settings for the netlist testbench build
// =============================================================================

`verilator_config

// Both adapters share one separately built netlist model
hier_block -module "snz_d2d_top_netlist"
