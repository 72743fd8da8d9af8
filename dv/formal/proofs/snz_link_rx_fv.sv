// =============================================================================
// snz_link_rx_fv.sv
// Receive acceptance proof harness
// =============================================================================

module snz_link_rx_fv
  import snz_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 4
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_link_up,
  input logic              i_link_active,
  input logic              i_retrain,
  input logic [15:0]       i_nak_timeout,
  input logic [15:0]       i_bad_threshold,
  input logic              i_flit_valid,
  input logic [FLIT_W-1:0] i_flit,
  input logic              i_local_nak_sent
);

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Reset in the first clock. Headers and CRCs are free, so flits arrive
  // with any number, count, good or bad CRC. Each payload carries its own
  // header number in the low byte of slot 0 and zeros elsewhere, so the
  // accepted payload can be told apart.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (flit_slots(i_flit) == (PAYLOAD_SLOTS * SLOT_W)'(flit_header(i_flit).seq));
  end

  // ---------------------------------------------------------------------------
  // Receiver under test
  // ---------------------------------------------------------------------------
  logic       acc_valid;
  payload_t   acc;
  logic [SEQ_W-1:0] local_ack;

  snz_link_rx #(
    .RETRY_DEPTH (RETRY_DEPTH)
  ) u_link_rx (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_link_up        (i_link_up),
    .i_link_active    (i_link_active),
    .i_retrain        (i_retrain),
    .i_nak_timeout    (i_nak_timeout),
    .i_bad_threshold  (i_bad_threshold),
    .i_flit_valid     (i_flit_valid),
    .i_flit           (i_flit),
    .o_acc_valid      (acc_valid),
    .o_acc            (acc),
    .o_local_ack      (local_ack),
    .o_local_nak      (),
    .i_local_nak_sent (i_local_nak_sent),
    .o_far_valid      (),
    .o_far            (),
    .o_event          (),
    .o_synced         (),
    .o_bad_run        ()
  );

  // The payload handed on is the one that carried the acknowledged number
  always_comb begin
    if (i_rst_n && i_link_up && acc_valid) begin
      assert (acc.slots[0][SEQ_W-1:0] == local_ack);
    end
  end

endmodule
