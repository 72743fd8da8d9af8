// =============================================================================
// snz_link_tx_sva.sv
// Retry window checks, bound into snz_link_tx
// =============================================================================

module snz_link_tx_sva
  import snz_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 128
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_link_up,
  input logic              i_pay_valid,
  input logic              o_pay_ready,
  input logic              i_far_valid,
  input far_info_t         i_far,
  input logic              o_flit_valid,
  input logic [FLIT_W-1:0] o_flit,
  input logic [SEQ_W-1:0]  next_seq_r,
  input logic [SEQ_W-1:0]  last_seq_r,
  input logic [SEQ_W-1:0]  far_ack_r,
  input logic [SEQ_W-1:0]  outstanding_r,
  input logic              replaying_r,
  input logic [SEQ_W-1:0]  replay_seq_r
);

  // ---------------------------------------------------------------------------
  // Window from the ports
  // ---------------------------------------------------------------------------
  // next_r is the sequence number of the next new flit and oldest_r that of
  // the oldest flit not yet acknowledged. An acknowledge counts when it lies
  // between the last one and the last flit sent. filled_r counts the retry
  // rows written since the link came up.
  localparam int unsigned PIPE = 3;

  typedef logic [SEQ_W-1:0] seq_t;

  seq_t             next_r;
  seq_t             oldest_r;
  seq_t             filled_r;
  seq_t             oldest_now;
  seq_t             window_now;
  logic             take;
  logic             ack_ok;
  seq_t             out_seq;
  seq_t             out_behind;
  seq_t [PIPE-1:0]  next_pipe_r;
  seq_t [PIPE-1:0]  filled_pipe_r;
  logic [PIPE:0]    live_pipe_r;

  assign take       = o_pay_ready && i_pay_valid;
  assign ack_ok     = i_link_up && i_far_valid
                      && (seq_t'(next_r - 1'b1 - i_far.ack) <= seq_t'(next_r - oldest_r));
  assign oldest_now = ack_ok ? seq_t'(i_far.ack + 1'b1) : oldest_r;
  assign window_now = next_r - oldest_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      next_r   <= '0;
      oldest_r <= '0;
      filled_r <= '0;
    end else begin
      next_r   <= next_r + seq_t'(take);
      oldest_r <= oldest_now;
      if (take && (filled_r != seq_t'(RETRY_DEPTH))) begin
        filled_r <= filled_r + 1'b1;
      end
    end
  end

  // Window as it was when the flit now on the output was chosen
  always_ff @(posedge i_clk) begin
    next_pipe_r   <= {next_pipe_r[PIPE-2:0], next_r};
    filled_pipe_r <= {filled_pipe_r[PIPE-2:0], filled_r};
    if (!i_rst_n) begin
      live_pipe_r <= '0;
    end else begin
      live_pipe_r <= {live_pipe_r[PIPE-1:0], i_link_up};
    end
  end

  // Distance of the output flit behind the next new flit: zero for an idle
  // flit, at most the rows written for a data flit
  assign out_seq    = flit_header(o_flit).seq;
  assign out_behind = next_pipe_r[PIPE-1] - out_seq;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (i_rst_n && i_link_up) begin
      assert (seq_t'(next_r - oldest_r) <= seq_t'(RETRY_DEPTH));
      assert (!take || (window_now < seq_t'(RETRY_DEPTH)));
      assert (seq_t'(next_r - oldest_r) <= filled_r);
      assert (filled_r <= seq_t'(RETRY_DEPTH));
      assert (next_seq_r == next_r);
      assert (last_seq_r == seq_t'(next_r - 1'b1));
      assert (far_ack_r == seq_t'(oldest_r - 1'b1));
      assert (outstanding_r == seq_t'(next_r - oldest_r));
      assert (!replaying_r || (seq_t'(next_r - replay_seq_r) != '0));
      assert (!replaying_r || (seq_t'(next_r - replay_seq_r) <= filled_r));
    end
    if (i_rst_n && (&live_pipe_r) && o_flit_valid) begin
      assert (out_behind <= filled_pipe_r[PIPE-1]);
    end
  end
`else
  snz_fv_link_tx_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    seq_t'(next_r - oldest_r) <= seq_t'(RETRY_DEPTH));

  snz_fv_link_tx_take_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    take |-> window_now < seq_t'(RETRY_DEPTH));

  // The unit's own counters agree with the window seen at the ports
  snz_fv_link_tx_filled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    (seq_t'(next_r - oldest_r) <= filled_r) && (filled_r <= seq_t'(RETRY_DEPTH)));

  snz_fv_link_tx_counters_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    (next_seq_r == next_r) && (last_seq_r == seq_t'(next_r - 1'b1))
    && (far_ack_r == seq_t'(oldest_r - 1'b1)) && (outstanding_r == seq_t'(next_r - oldest_r)));

  snz_fv_link_tx_replay_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    replaying_r |-> (seq_t'(next_r - replay_seq_r) != '0)
                    && (seq_t'(next_r - replay_seq_r) <= filled_r));

  snz_fv_link_tx_out_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (&live_pipe_r) && o_flit_valid |-> out_behind <= filled_pipe_r[PIPE-1]);
`endif

endmodule

bind snz_link_tx snz_link_tx_sva #(.RETRY_DEPTH(RETRY_DEPTH)) u_snz_link_tx_sva (.*);
