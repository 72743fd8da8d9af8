// =============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package states the whole flit geometry, and not every constant is read
lint_off -rule UNUSEDPARAM -file "*rtl/common/snz_pkg.sv"

// The FEC package serves the encoder and the decoder, and a lint run of one leaves the other's constants unread
lint_off -rule UNUSEDPARAM -file "*rtl/fec/snz_fec_pkg.sv"

// The flit accessors take a whole flit and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/snz_pkg.sv" -match "*function variable*flit*"

// The configuration structure also carries fields that only the link manager reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/snz_d2d_top.sv" -match "*'cfg'*"

// The small build has two streams, so the packer reads no pool or freed count of streams 2 and 3
lint_off -rule UNUSEDSIGNAL -file "*rtl/packer/snz_packer.sv" -match "*'i_far_pool'[43:22]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/packer/snz_packer.sv" -match "*'i_far_freed'[43:22]*"

// A module's reset history is as deep as its longest look-back, and its checks read only the depths they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/*.sv" -match "*'out_of_reset'*"
