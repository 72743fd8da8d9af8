// =============================================================================
// snz_link_rx_fec_window_sva.sv
// Delivery order and held-set checks, bound into snz_link_rx_fec_window
// =============================================================================

module snz_link_rx_fec_window_sva
  import snz_fec_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 256,
  parameter int unsigned ADDR_W      = $clog2(RETRY_DEPTH)
) (
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_link_up,
  input logic                   i_slot,
  input logic                   i_valid,
  input logic                   i_data,
  input logic [FEC_SEQ_W-1:0]   i_seq,
  input logic                   o_deliver,
  input logic                   o_deliver_held,
  input logic                   o_duplicate,
  input logic                   o_write,
  input logic [ADDR_W-1:0]      o_write_addr,
  input logic                   o_read,
  input logic [ADDR_W-1:0]      o_read_addr,
  input logic [FEC_SEQ_W-1:0]   expected_r,
  input logic [FEC_SEQ_W-1:0]   before_r,
  input logic [FEC_SEQ_W-1:0]   after_r,
  input logic [FEC_SEQ_W-1:0]   shown_r,
  input logic [FEC_SEQ_W-1:0]   span_r,
  input logic [RETRY_DEPTH-1:0] held_r
);

  typedef logic [FEC_SEQ_W-1:0] seq_t;

  localparam seq_t WINDOW = seq_t'(RETRY_DEPTH);

  // ---------------------------------------------------------------------------
  // Deliveries since link-up and the numbers in the buffer
  // ---------------------------------------------------------------------------
  // The checker keeps its own copy of the number written into every entry of
  // the receive replay buffer, so a flit delivered from the buffer is known by
  // the number that went in, not by the address the window reads.
  seq_t                                delivered_r;
  seq_t                                delivered_nxt;
  logic [RETRY_DEPTH-1:0]              stored_r;
  logic [RETRY_DEPTH-1:0]              stored_nxt;
  seq_t [RETRY_DEPTH-1:0]              stored_seq_r;

  always_comb begin
    delivered_nxt = delivered_r + seq_t'(o_deliver);
    stored_nxt    = stored_r;
    if (o_read) begin
      stored_nxt[o_read_addr] = 1'b0;
    end
    if (o_write) begin
      stored_nxt[o_write_addr] = 1'b1;
    end
    if (!i_link_up) begin
      delivered_nxt = '0;
      stored_nxt    = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivered_r <= '0;
      stored_r    <= '0;
    end else begin
      delivered_r <= delivered_nxt;
      stored_r    <= stored_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_write) begin
      stored_seq_r[o_write_addr] <= i_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected outcome of the flit cycle
  // ---------------------------------------------------------------------------
  // Judged against the delivered count and the stored numbers at the start of
  // the clock. A number is held when its entry is stored with that number.
  logic [ADDR_W-1:0]                   expected_entry;
  logic [ADDR_W-1:0]                   seq_entry;
  seq_t                                distance;
  logic                                expected_held;
  logic                                seq_held;
  logic                                arriving;
  logic                                want_deliver_held;
  logic                                want_deliver_arriving;
  logic                                want_write;
  logic                                want_duplicate;
  seq_t                                delivered_seq;

  assign expected_entry = delivered_r[ADDR_W-1:0];
  assign seq_entry      = i_seq[ADDR_W-1:0];
  assign distance       = i_seq - delivered_r;
  assign expected_held  = stored_r[expected_entry] && (stored_seq_r[expected_entry] == delivered_r);
  assign seq_held       = stored_r[seq_entry] && (stored_seq_r[seq_entry] == i_seq);
  assign arriving       = i_valid && i_data;

  assign want_deliver_held     = i_slot && expected_held;
  assign want_deliver_arriving = arriving && (distance == '0) && !seq_held;
  assign want_write            = arriving && (distance != '0) && (distance < WINDOW) && !seq_held;
  assign want_duplicate        = arriving && (seq_held || (distance >= WINDOW));

  assign delivered_seq = o_deliver_held ? stored_seq_r[o_read_addr] : i_seq;

  // Per entry: a stored number outside e to e + RETRY_DEPTH - 1 or at or past
  // h, a stored number in the wrong entry, or a stored flag that differs from
  // the window's own held bit
  logic [RETRY_DEPTH-1:0]              outside_window;
  logic [RETRY_DEPTH-1:0]              outside_shown;
  logic [RETRY_DEPTH-1:0]              wrong_entry;

  always_comb begin
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      outside_window[i] = stored_r[i] && (seq_t'(stored_seq_r[i] - delivered_r) >= WINDOW);
      outside_shown[i]  = stored_r[i] && (seq_t'(stored_seq_r[i] - delivered_r) >= span_r);
      wrong_entry[i]    = stored_r[i] && (stored_seq_r[i][ADDR_W-1:0] != ADDR_W'(i));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The first group is the rule: exactly-once delivery in order, the buffer
  // rules and the window. The second holds the window's state to the
  // checker's model, which k-induction needs.
`ifdef FORMAL
  always_comb begin
    if (i_rst_n && i_link_up) begin
      assert (!o_deliver || (delivered_seq == delivered_r));
      assert (o_deliver_held == want_deliver_held);
      assert ((o_deliver && !o_deliver_held) == want_deliver_arriving);
      assert (o_read == o_deliver_held);
      assert (!o_read || stored_r[o_read_addr]);
      assert (o_write == want_write);
      assert (!o_write || !stored_r[o_write_addr]);
      assert (!(o_write && o_read && (o_write_addr == o_read_addr)));
      assert (o_duplicate == want_duplicate);
      assert (outside_window == '0);

      assert (expected_r == delivered_r);
      assert ((before_r == seq_t'(expected_r - 1'b1)) && (after_r == seq_t'(expected_r + 1'b1)));
      assert (held_r == stored_r);
      assert (wrong_entry == '0);
      assert ((span_r == seq_t'(shown_r - expected_r)) && (span_r <= WINDOW));
      assert (outside_shown == '0);
    end
  end
`else
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_fv_link_rx_fec_window_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_deliver |-> delivered_seq == delivered_r);

  snz_fv_link_rx_fec_window_held_next_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_deliver_held == want_deliver_held);

  snz_fv_link_rx_fec_window_arriving_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    (o_deliver && !o_deliver_held) == want_deliver_arriving);

  snz_fv_link_rx_fec_window_read_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    (o_read == o_deliver_held) && (!o_read || stored_r[o_read_addr]));

  snz_fv_link_rx_fec_window_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    (o_write == want_write) && (!o_write || !stored_r[o_write_addr]));

  snz_fv_link_rx_fec_window_collision_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    !(o_write && o_read && (o_write_addr == o_read_addr)));

  snz_fv_link_rx_fec_window_duplicate_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_duplicate == want_duplicate);

  snz_fv_link_rx_fec_window_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    outside_window == '0);

  snz_fv_link_rx_fec_window_state_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    (expected_r == delivered_r) && (before_r == seq_t'(expected_r - 1'b1))
    && (after_r == seq_t'(expected_r + 1'b1)) && (held_r == stored_r) && (wrong_entry == '0));

  snz_fv_link_rx_fec_window_shown_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    (span_r == seq_t'(shown_r - expected_r)) && (span_r <= WINDOW) && (outside_shown == '0));
  // verilog_format: on
`endif

endmodule

bind snz_link_rx_fec_window snz_link_rx_fec_window_sva #(
  .RETRY_DEPTH (RETRY_DEPTH),
  .ADDR_W      (ADDR_W)
) u_snz_link_rx_fec_window_sva (.*);
