// =============================================================================
// snz_out_of_reset.sv
// Clocks since reset, for assertions that look back
// =============================================================================

module snz_out_of_reset #(
  parameter int unsigned DEPTH = 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  output logic [DEPTH-1:0] o_out_of_reset
);

  // Bit k - 1 is set once i_rst_n has been high for k clocks. A check that
  // reads k clocks back waits for it, because a reset of any length clears
  // what that check compares with.
  logic [DEPTH-1:0] out_of_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_of_reset_r <= '0;
    end else begin
      out_of_reset_r <= DEPTH'({out_of_reset_r, 1'b1});
    end
  end

  assign o_out_of_reset = out_of_reset_r;

endmodule
