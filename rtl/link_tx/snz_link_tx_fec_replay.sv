// =============================================================================
// snz_link_tx_fec_replay.sv
// Replay queue of received NAK runs
// =============================================================================

module snz_link_tx_fec_replay
  import snz_fec_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 256
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Link state
  input  logic                                 i_link_up,
  input  logic                                 i_retrain,

  // Run from a good far flit with NAK valid
  input  logic                                 i_run_valid,
  input  nak_run_t                             i_run,

  // Retry window, registered and next
  input  logic [FEC_SEQ_W-1:0]                 i_oldest,
  input  logic [FEC_SEQ_W-1:0]                 i_next_seq,
  input  logic [FEC_SEQ_W-1:0]                 i_outstanding,
  input  logic [FEC_SEQ_W-1:0]                 i_oldest_nxt,
  input  logic [FEC_SEQ_W-1:0]                 i_outstanding_nxt,

  // Head run
  input  logic                                 i_take,
  output logic                                 o_live,
  output logic [FEC_SEQ_W-1:0]                 o_seq,
  output logic                                 o_busy_nxt,

  // Events
  output logic                                 o_queued,
  output logic                                 o_queued_head,
  output logic                                 o_dropped
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // The head run has its own register, so the shift queue holds one run less
  localparam int unsigned QUEUE_RUNS = REPLAY_RUNS - 1;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_RUNS + 1);

  localparam logic [FEC_SEQ_W-1:0] SEQ_ONE = FEC_SEQ_W'(1);

  // A run is kept as its first number and the number after its last
  typedef struct packed {
    logic [FEC_SEQ_W-1:0] first;
    logic [FEC_SEQ_W-1:0] stop;
  } span_t;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // Received run
  logic                              in_valid_r;
  logic                              in_valid_nxt;
  logic [FEC_SEQ_W-1:0]              in_first_r;
  logic [FEC_SEQ_W-1:0]              in_count_r;
  logic [FEC_SEQ_W-1:0]              in_stop_r;

  // Clipping
  logic                              active;
  logic [FEC_SEQ_W-1:0]              in_ahead;
  logic [FEC_SEQ_W-1:0]              in_behind;
  logic [FEC_SEQ_W-1:0]              in_to_next;
  logic [FEC_SEQ_W-1:0]              in_past_oldest;
  logic                              in_sent;
  logic                              in_covers_oldest;
  logic                              in_stop_kept;
  logic                              clip_valid;
  span_t                             clip;
  logic                              full;

  // Head run
  logic                              head_valid_r;
  logic                              head_valid_nxt;
  span_t                             head_r;
  span_t                             head_nxt;
  logic [FEC_SEQ_W-1:0]              head_ahead;
  logic [FEC_SEQ_W-1:0]              head_left;
  logic [FEC_SEQ_W-1:0]              head_length;
  logic                              head_from_first;
  logic                              head_last;
  logic                              head_done;

  // Shift queue behind the head run
  span_t [QUEUE_RUNS-1:0]            queue_r;
  span_t [QUEUE_RUNS-1:0]            queue_nxt;
  logic [QUEUE_CNT_W-1:0]            queue_count_r;
  logic [QUEUE_CNT_W-1:0]            queue_count_nxt;
  logic [QUEUE_CNT_W-1:0]            queue_kept;
  logic                              queue_pop;
  logic                              head_load_clip;
  logic                              queue_push;

  assign active = i_link_up && !i_retrain;

  // ---------------------------------------------------------------------------
  // Received run
  // ---------------------------------------------------------------------------
  // The run is clipped in the clock after it arrives, against the window as
  // it stands after that arrival clock. The acknowledge of its own flit is
  // then applied, and no number sent later can be in it, so the clipping of
  // the arrival clock is kept. Runs that arrive in retrain are ignored.
  assign in_valid_nxt = i_run_valid && active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= in_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_nxt) begin
      in_first_r <= i_run.first;
      in_count_r <= i_run.count;
      in_stop_r  <= i_run.first + i_run.count;
    end
  end

  // ---------------------------------------------------------------------------
  // Clipping to the sent, unacknowledged numbers
  // ---------------------------------------------------------------------------
  // With u the oldest unacknowledged number, n the next and k = n - u, a run
  // from f of m numbers keeps f to min(f + m, n) when f - u < k, and else u to
  // min(f + m, n) when u - f < m. The minimum is taken on the distances to n
  // and to u, so no count is subtracted.
  assign in_ahead         = in_first_r - i_oldest;
  assign in_behind        = i_oldest - in_first_r;
  assign in_to_next       = i_next_seq - in_first_r;
  assign in_past_oldest   = in_stop_r - i_oldest;
  assign in_sent          = in_ahead < i_outstanding;
  assign in_covers_oldest = (in_behind < in_count_r) && (i_outstanding != '0);
  assign in_stop_kept     = in_sent ? (in_count_r <= in_to_next) : (in_past_oldest <= i_outstanding);

  assign clip_valid = in_valid_r && active
                   && (in_sent ? (in_count_r != '0) : in_covers_oldest);
  assign clip.first = in_sent ? in_first_r : i_oldest;
  assign clip.stop  = in_stop_kept ? in_stop_r : i_next_seq;

  // The head run counts as one of the REPLAY_RUNS
  assign full = head_valid_r && (queue_count_r == QUEUE_CNT_W'(QUEUE_RUNS));

  assign o_queued      = clip_valid && !full;
  assign o_queued_head = o_queued && (clip.first == i_oldest);
  assign o_dropped     = clip_valid && full;

  // ---------------------------------------------------------------------------
  // Head run against the window
  // ---------------------------------------------------------------------------
  // Acknowledges move u up to n while runs wait, and no new data flit is sent
  // meanwhile, so the numbers left of a run are from max(first, u) to stop.
  // The run is live while stop - u lies from 1 to k. Its next number is first
  // while first - u is below k, and u once first is acknowledged.
  assign head_ahead      = head_r.first - i_oldest;
  assign head_left       = head_r.stop - i_oldest;
  assign head_length     = head_r.stop - head_r.first;
  assign head_from_first = head_ahead < i_outstanding;

  assign o_live    = head_valid_r && (head_left != '0) && (head_left <= i_outstanding);
  assign o_seq     = head_from_first ? head_r.first : i_oldest;
  assign head_last = head_from_first ? (head_length == SEQ_ONE) : (head_left == SEQ_ONE);
  assign head_done = head_valid_r && (!o_live || (i_take && head_last));

  // ---------------------------------------------------------------------------
  // Queue update
  // ---------------------------------------------------------------------------
  // The head run is refilled from the queue, or from the clipped run when the
  // queue is empty. The clipped run otherwise enters the queue behind the
  // runs that stay.
  assign queue_pop      = head_done && (queue_count_r != '0);
  assign head_load_clip = o_queued && (!head_valid_r || (head_done && (queue_count_r == '0)));
  assign queue_push     = o_queued && !head_load_clip;
  assign queue_kept     = queue_pop ? (queue_count_r - 1'b1) : queue_count_r;

  always_comb begin
    head_valid_nxt  = head_valid_r;
    head_nxt        = head_r;
    queue_nxt       = queue_r;
    queue_count_nxt = queue_kept;

    // Head run
    if (i_take && !head_last) begin
      head_nxt.first = o_seq + 1'b1;
    end
    if (head_done) begin
      head_valid_nxt = queue_pop;
      head_nxt       = queue_r[0];
    end
    if (head_load_clip) begin
      head_valid_nxt = 1'b1;
      head_nxt       = clip;
    end

    // Shift queue
    if (queue_pop) begin
      for (int i = 0; i < QUEUE_RUNS - 1; i++) begin
        queue_nxt[i] = queue_r[i+1];
      end
    end
    if (queue_push) begin
      queue_nxt[queue_kept] = clip;
      queue_count_nxt       = queue_kept + 1'b1;
    end

    // The replay after a retrain is one run of every unacknowledged number
    if (i_retrain) begin
      head_valid_nxt  = i_outstanding_nxt != '0;
      head_nxt.first  = i_oldest_nxt;
      head_nxt.stop   = i_next_seq;
      queue_count_nxt = '0;
    end

    if (!i_link_up) begin
      head_valid_nxt  = 1'b0;
      queue_count_nxt = '0;
    end
  end

  assign o_busy_nxt = head_valid_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r  <= 1'b0;
      queue_count_r <= '0;
    end else begin
      head_valid_r  <= head_valid_nxt;
      queue_count_r <= queue_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r  <= head_nxt;
    queue_r <= queue_nxt;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  logic [FEC_SEQ_W-1:0] clip_length;
  logic [FEC_SEQ_W-1:0] clip_ahead;

  assign clip_length = clip.stop - clip.first;
  assign clip_ahead  = clip.first - i_oldest;

  snz_link_tx_fec_replay_queue_max_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(head_valid_r) + 32'(queue_count_r)) <= REPLAY_RUNS);

  snz_link_tx_fec_replay_queue_behind_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_count_r != '0 |-> head_valid_r);

  snz_link_tx_fec_replay_clip_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clip_valid |-> (clip_length != '0) && (clip_ahead < i_outstanding)
                && (32'(clip_ahead) + 32'(clip_length) <= 32'(i_outstanding)));

  snz_link_tx_fec_replay_clip_inside_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clip_valid |-> (FEC_SEQ_W'(clip.first - in_first_r) < in_count_r)
                && (32'(FEC_SEQ_W'(clip.first - in_first_r)) + 32'(clip_length)
                    <= 32'(in_count_r)));

  snz_link_tx_fec_replay_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_live |-> (FEC_SEQ_W'(o_seq - i_oldest) < i_outstanding));

  snz_link_tx_fec_replay_take_live_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> o_live && active);

  snz_link_tx_fec_replay_head_length_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up || i_retrain)
    head_valid_r |-> (head_length != '0) && (32'(head_length) <= RETRY_DEPTH));

  snz_link_tx_fec_replay_one_outcome_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_queued && o_dropped));

  snz_link_tx_fec_replay_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_live, o_busy_nxt, o_queued, o_queued_head, o_dropped})
    && (!o_live || !$isunknown(o_seq)));
  // verilog_format: on
`endif

endmodule
