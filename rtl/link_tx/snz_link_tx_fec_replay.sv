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

  // Head run: the number to read, and the run number sent in this clock
  output logic                                 o_live,
  output logic [FEC_SEQ_W-1:0]                 o_seq,
  output logic                                 o_last,
  input  logic                                 i_sent,
  input  logic [FEC_SEQ_W-1:0]                 i_sent_after,
  input  logic                                 i_sent_last,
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

  // Next number of a run against the window, and whether it is the last
  typedef struct packed {
    logic                 live;
    logic [FEC_SEQ_W-1:0] seq;
    logic                 last;
  } span_next_t;

  // Acknowledges move u up to n while runs wait, and no new data flit is sent
  // meanwhile, so the numbers left of a run are from max(first, u) to stop.
  // The run is live while stop - u lies from 1 to k. Its next number is first
  // while first - u is below k, and u once first is acknowledged.
  function automatic span_next_t span_next(span_t span, logic [FEC_SEQ_W-1:0] oldest,
                                           logic [FEC_SEQ_W-1:0] outstanding);
    span_next_t           result;
    logic [FEC_SEQ_W-1:0] ahead;
    logic [FEC_SEQ_W-1:0] left;
    logic [FEC_SEQ_W-1:0] length;
    logic                 from_first;
    ahead       = span.first - oldest;
    left        = span.stop - oldest;
    length      = span.stop - span.first;
    from_first  = ahead < outstanding;
    result.live = (left != '0) && (left <= outstanding);
    result.seq  = from_first ? span.first : oldest;
    result.last = from_first ? (length == SEQ_ONE) : (left == SEQ_ONE);
    return result;
  endfunction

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

  // Head run and the run behind it
  logic                              head_valid_r;
  logic                              head_valid_nxt;
  span_t                             head_r;
  span_t                             head_nxt;
  logic                              head_left_valid;
  span_t                             head_moved;
  span_next_t                        head_stay_next;
  span_next_t                        head_moved_next;
  span_next_t                        head_next;
  logic                              head_live;
  logic                              second_valid;
  span_next_t                        second_next;
  logic                              second_live;
  logic                              use_second;

  // Shift queue behind the head run
  span_t [QUEUE_RUNS-1:0]            queue_r;
  span_t [QUEUE_RUNS-1:0]            queue_nxt;
  logic [QUEUE_CNT_W-1:0]            queue_count_r;
  logic [QUEUE_CNT_W-1:0]            queue_count_nxt;
  logic [QUEUE_CNT_W-1:0]            queue_kept;
  logic [1:0]                        runs_out;
  logic [1:0]                        queue_out;
  logic                              head_refill;
  logic                              head_load_clip;
  logic                              queue_push;

  assign active = i_link_up && !i_retrain;

  // ---------------------------------------------------------------------------
  // Received run
  // ---------------------------------------------------------------------------
  // The run is clipped in the clock after it arrives, against the registered
  // window, which by then holds the acknowledge of the run's own flit. A flit
  // taken in the arrival clock cannot be in the run, so the result is the
  // clipping of the arrival clock. Runs that arrive in retrain are ignored.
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
  // A read only loads the row. The run moves on when its number is sent, and
  // the number sent in this clock is left out of this clock's read, so that
  // a row read before a later tick can be read again with the window of the
  // clock before that tick.
  //
  // The window is the registered one, so an acknowledge in the clock of the
  // read itself is not seen. The run behind the head is checked beside it,
  // and serves the read when the head is wholly acknowledged, so that a
  // freed run leaves without costing a flit cycle.
  //
  // Both forms of the head are checked, so the tick only selects the result.
  assign head_left_valid  = head_valid_r && !(i_sent && i_sent_last);
  assign head_moved.first = i_sent_after;
  assign head_moved.stop  = head_r.stop;
  assign head_stay_next   = span_next(head_r, i_oldest, i_outstanding);
  assign head_moved_next  = span_next(head_moved, i_oldest, i_outstanding);
  assign head_next        = i_sent ? head_moved_next : head_stay_next;

  assign head_live    = head_left_valid && head_next.live;
  assign second_valid = queue_count_r != '0;
  assign second_next  = span_next(queue_r[0], i_oldest, i_outstanding);
  assign second_live  = second_valid && second_next.live;
  assign use_second   = head_valid_r && !head_live && second_live;

  assign o_live = head_live || use_second;
  assign o_seq  = head_live ? head_next.seq : second_next.seq;
  assign o_last = head_live ? head_next.last : second_next.last;

  // ---------------------------------------------------------------------------
  // Queue update
  // ---------------------------------------------------------------------------
  // Runs leaving in this clock: the head when it is freed or its last number
  // is sent, and the run behind it too when that one is freed as well.
  always_comb begin
    runs_out = 2'd0;
    if (head_valid_r && !head_live) begin
      runs_out = (second_valid && !second_live) ? 2'd2 : 2'd1;
    end
  end

  // The head is refilled from the queue, or from the clipped run when the
  // queue empties. The clipped run otherwise enters the queue behind the
  // runs that stay.
  assign queue_out      = (32'(runs_out) > 32'(queue_count_r)) ? 2'(queue_count_r) : runs_out;
  assign head_refill    = (runs_out != 2'd0) && (32'(queue_count_r) >= 32'(runs_out));
  assign queue_kept     = queue_count_r - QUEUE_CNT_W'(queue_out);
  assign head_load_clip = o_queued && (!head_valid_r || ((runs_out != 2'd0) && !head_refill));
  assign queue_push     = o_queued && !head_load_clip;

  always_comb begin
    head_valid_nxt  = head_valid_r;
    head_nxt        = head_r;
    queue_nxt       = queue_r;
    queue_count_nxt = queue_kept;

    // Head run
    if (runs_out != 2'd0) begin
      head_valid_nxt = head_refill;
      head_nxt       = queue_r[runs_out-1'b1];
    end else if (i_sent) begin
      head_nxt.first = i_sent_after;
    end
    if (head_load_clip) begin
      head_valid_nxt = 1'b1;
      head_nxt       = clip;
    end

    // Shift queue
    for (int i = 0; i < QUEUE_RUNS; i++) begin
      if (queue_out == 2'd1 && i + 1 < QUEUE_RUNS) begin
        queue_nxt[i] = queue_r[i+1];
      end
      if (queue_out == 2'd2 && i + 2 < QUEUE_RUNS) begin
        queue_nxt[i] = queue_r[i+2];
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
  logic [FEC_SEQ_W-1:0] head_length;

  assign clip_length = clip.stop - clip.first;
  assign clip_ahead  = clip.first - i_oldest;
  assign head_length = head_r.stop - head_r.first;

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

  snz_link_tx_fec_replay_sent_head_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sent |-> head_valid_r && active
            && (FEC_SEQ_W'(i_sent_after - head_r.first) <= FEC_SEQ_W'(head_r.stop - head_r.first))
            && (i_sent_last == (i_sent_after == head_r.stop)));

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
