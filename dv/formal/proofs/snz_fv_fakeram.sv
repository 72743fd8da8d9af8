// =============================================================================
// snz_fv_fakeram.sv
// Macro stand-in with unconstrained read data
// =============================================================================

// Proofs that use this model do not depend on the stored rows, so the read
// data is left undriven and the proof flow makes it a free input.
module fakeram7_64x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [5:0]   addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);
endmodule
