// =============================================================================
// snz_link_rx_sva.sv
// Acceptance order checks, bound into snz_link_rx
// =============================================================================

module snz_link_rx_sva
  import snz_pkg::*;
(
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_link_up,
  input logic              o_acc_valid,
  input logic [SEQ_W-1:0]  o_local_ack,
  input logic [SEQ_W-1:0]  expected_r
);

  // ---------------------------------------------------------------------------
  // Data flits accepted since the link came up
  // ---------------------------------------------------------------------------
  // The n-th accepted flit must carry sequence number n - 1, modulo 256, and
  // the acknowledge names it from the clock it is handed on.
  typedef logic [SEQ_W-1:0] seq_t;

  seq_t accepted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      accepted_r <= '0;
    end else begin
      accepted_r <= accepted_r + seq_t'(o_acc_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (i_rst_n && i_link_up) begin
      assert (!o_acc_valid || (o_local_ack == accepted_r));
      assert (o_local_ack == seq_t'(accepted_r + seq_t'(o_acc_valid) - 1'b1));
      assert (expected_r == seq_t'(accepted_r + seq_t'(o_acc_valid)));
    end
  end
`else
  snz_fv_link_rx_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_acc_valid |-> o_local_ack == accepted_r);

  snz_fv_link_rx_ack_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_local_ack == seq_t'(accepted_r + seq_t'(o_acc_valid) - 1'b1));

  snz_fv_link_rx_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    expected_r == seq_t'(accepted_r + seq_t'(o_acc_valid)));
`endif

endmodule

bind snz_link_rx snz_link_rx_sva u_snz_link_rx_sva (.*);
