// =============================================================================
// snz_link_tx_fv.sv
// Retry window proof harness
// =============================================================================

module snz_link_tx_fv
  import snz_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 4
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input logic                                i_link_up,
  input logic                                i_retrain,
  input logic [15:0]                         i_replay_timeout,
  input logic                                i_pay_valid,
  input payload_t                            i_pay,
  input logic [SEQ_W-1:0]                    i_local_ack,
  input logic                                i_local_nak,
  input logic [MAX_STREAMS-1:0][FREED_W-1:0] i_local_freed,
  input logic                                i_far_valid,
  input far_info_t                           i_far,
  input logic                                i_tick
);

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Reset in the first clock. Acknowledges, NAKs, retrains, ticks and the
  // replay timeout are otherwise free.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Link transmitter under test
  // ---------------------------------------------------------------------------
  snz_link_tx #(
    .RETRY_DEPTH (RETRY_DEPTH)
  ) u_link_tx (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_link_up        (i_link_up),
    .i_retrain        (i_retrain),
    .i_replay_timeout (i_replay_timeout),
    .i_pay_valid      (i_pay_valid),
    .i_pay            (i_pay),
    .o_pay_ready      (),
    .i_local_ack      (i_local_ack),
    .i_local_nak      (i_local_nak),
    .o_local_nak_sent (),
    .i_local_freed    (i_local_freed),
    .i_far_valid      (i_far_valid),
    .i_far            (i_far),
    .i_tick           (i_tick),
    .o_flit_valid     (),
    .o_flit           (),
    .o_event          ()
  );

endmodule
