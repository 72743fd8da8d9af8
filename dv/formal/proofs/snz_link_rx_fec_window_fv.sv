// =============================================================================
// snz_link_rx_fec_window_fv.sv
// FEC receive window proof harness
// =============================================================================

module snz_link_rx_fec_window_fv
  import snz_fec_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 32,
  parameter int unsigned ADDR_W      = $clog2(RETRY_DEPTH),
  parameter bit          WRAP_GOALS  = 1'b0
) (
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_link_up,
  input logic                 i_link_active,
  input logic                 i_retrain,
  input logic [15:0]          i_nak_timeout,
  input logic                 i_slot,
  input logic                 i_valid,
  input logic                 i_data,
  input logic [FEC_SEQ_W-1:0] i_seq,
  input logic                 i_nak_take,
  input logic                 i_lost,
  input logic [FEC_SEQ_W-1:0] i_oldest
);

  typedef logic [FEC_SEQ_W-1:0] seq_t;

  localparam seq_t WINDOW = seq_t'(RETRY_DEPTH);

  // ---------------------------------------------------------------------------
  // Receive window under test
  // ---------------------------------------------------------------------------
  logic     deliver_held;
  logic     duplicate;
  logic     write;
  logic     nak_valid;

  snz_link_rx_fec_window #(
    .RETRY_DEPTH (RETRY_DEPTH),
    .ADDR_W      (ADDR_W)
  ) u_window (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_link_up      (i_link_up),
    .i_link_active  (i_link_active),
    .i_retrain      (i_retrain),
    .i_nak_timeout  (i_nak_timeout),
    .i_slot         (i_slot),
    .i_valid        (i_valid),
    .i_data         (i_data),
    .i_seq          (i_seq),
    .o_deliver      (),
    .o_deliver_held (deliver_held),
    .o_duplicate    (duplicate),
    .o_run_found    (),
    .o_write        (write),
    .o_write_addr   (),
    .o_read         (),
    .o_read_addr    (),
    .o_nak_valid    (nak_valid),
    .o_nak          (),
    .i_nak_take     (i_nak_take)
  );

  // ---------------------------------------------------------------------------
  // Abstract sender
  // ---------------------------------------------------------------------------
  // The sender stands at the clock in which the arriving flit was sent, which
  // an in-order link allows, with its next number n and its oldest
  // unacknowledged number u. The acknowledge moves u on to at most e, the
  // receiver's expected number, which is read from the window because e is
  // what the acknowledge of every flit sent back carries. A new data flit
  // lost on the link still moves n on (i_lost), and other lost flits are
  // simply not offered.
  seq_t     expected;
  seq_t     next_r;
  seq_t     next_nxt;
  seq_t     oldest_r;
  seq_t     oldest_nxt;
  logic     room;
  logic     send_new;
  logic     send_replay;

  assign expected    = u_window.expected_r;
  assign room        = seq_t'(next_r - oldest_r) < WINDOW;
  assign send_new    = i_valid && i_data && (i_seq == next_r);
  assign send_replay = i_valid && i_data && (seq_t'(i_seq - oldest_r) < seq_t'(next_r - oldest_r));

  always_comb begin
    next_nxt   = next_r + seq_t'(send_new || i_lost);
    oldest_nxt = i_oldest;
    if (!i_link_up) begin
      next_nxt   = '0;
      oldest_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r   <= '0;
      oldest_r <= '0;
    end else begin
      next_r   <= next_nxt;
      oldest_r <= oldest_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  // Reset in the first clock. Good flits arrive only while the link is up and
  // in a flit cycle. A data flit is new, with n and room in the window, or a
  // replay of a number from u to n - 1. An idle flit carries n. A lost new
  // flit needs the same room and takes the flit cycle. Retrains,
  // link loss, the NAK timeout and the flit cycles are otherwise free, and a
  // NAK run is taken only when one is offered.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_valid) begin
      assume (i_link_up && i_slot);
    end
    if (i_valid && i_data) begin
      assume ((send_new && room) || send_replay);
    end
    if (i_lost) begin
      assume (!i_valid && room);
    end
    if (i_valid && !i_data) begin
      assume (i_seq == next_r);
    end
    assume (seq_t'(i_oldest - oldest_r) <= seq_t'(expected - oldest_r));
    assume (!i_nak_take || nak_valid);
  end

  // ---------------------------------------------------------------------------
  // Sender invariants
  // ---------------------------------------------------------------------------
  // Needed by k-induction: at most RETRY_DEPTH unacknowledged, e from u to n,
  // and the highest number shown, with every held number below it, at most n.
  always_comb begin
    if (i_rst_n && i_link_up) begin
      assert (seq_t'(next_r - oldest_r) <= WINDOW);
      assert (seq_t'(expected - oldest_r) <= seq_t'(next_r - oldest_r));
      assert (u_window.span_r <= seq_t'(next_r - expected));
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  // Run in cover mode by the reach proof, so that the assertions above are
  // known to be met by gaps, held flits and a full window, not only by
  // in-order traffic. Prove mode ignores them.
  seq_t     held_delivered_r;
  seq_t     held_delivered_nxt;

  always_comb begin
    held_delivered_nxt = held_delivered_r + seq_t'(deliver_held);
    if (!i_link_up) begin
      held_delivered_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_delivered_r <= '0;
    end else begin
      held_delivered_r <= held_delivered_nxt;
    end
  end

  // The number wrap needs more than 512 clocks, so its goals are run apart
  // from the others (WRAP_GOALS). Until e first reaches WRAP_FREE the sender
  // is held to in-order traffic on a link that stays up, which leaves the
  // solver only the last clocks to search. This narrows the traces and cannot
  // make a goal reachable that is not.
  localparam seq_t WRAP_FREE = seq_t'(500);

  if (WRAP_GOALS) begin : g_number_wrap
    logic free_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        free_r <= 1'b0;
      end else if (expected == WRAP_FREE) begin
        free_r <= 1'b1;
      end
    end

    always_comb begin
      if (!init_r && !free_r && (expected != WRAP_FREE)) begin
        assume (i_rst_n && i_link_up && i_valid && i_data && (i_seq == next_r) && !i_lost);
      end
      if (i_rst_n && i_link_up) begin
        cover (write && (i_seq < expected));
        cover (deliver_held && (expected == '0));
      end
    end
  end else begin : g_reach
    always_comb begin
      if (i_rst_n && i_link_up) begin
        cover (write && deliver_held);
        cover (duplicate && deliver_held && (i_seq == expected));
        cover (held_delivered_r == seq_t'(3));
        cover (write && (seq_t'(i_seq - expected) == seq_t'(WINDOW - 1'b1)));
        cover (duplicate && (seq_t'(expected - i_seq) == WINDOW));
        cover ((seq_t'(next_r - oldest_r) == WINDOW) && (seq_t'(expected - oldest_r) == seq_t'(5)));
        cover (write && (i_seq[ADDR_W-1:0] < expected[ADDR_W-1:0]));
      end
    end
  end

endmodule
