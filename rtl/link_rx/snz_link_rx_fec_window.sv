// =============================================================================
// snz_link_rx_fec_window.sv
// Receive window, held set and NAK runs of FEC mode
// =============================================================================

module snz_link_rx_fec_window
  import snz_fec_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 256,
  parameter int unsigned ADDR_W      = $clog2(RETRY_DEPTH)
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Link state and configuration
  input  logic                        i_link_up,
  input  logic                        i_link_active,
  input  logic                        i_retrain,
  input  logic [15:0]                 i_nak_timeout,

  // Flit cycle in which a held flit may be delivered
  input  logic                        i_slot,

  // Good flit with a legal slot count, from the sequence stage
  input  logic                        i_valid,
  input  logic                        i_data,
  input  logic [FEC_SEQ_W-1:0]        i_seq,

  // Outcome of the arriving flit
  output logic                        o_deliver,
  output logic                        o_deliver_held,
  output logic                        o_duplicate,
  output logic                        o_run_found,

  // Receive replay buffer
  output logic                        o_write,
  output logic [ADDR_W-1:0]           o_write_addr,
  output logic                        o_read,
  output logic [ADDR_W-1:0]           o_read_addr,

  // NAK send queue head
  output logic                        o_nak_valid,
  output nak_run_t                    o_nak,
  input  logic                        i_nak_take
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned QUEUE_W = $clog2(NAK_RUNS + 1);
  localparam int unsigned ENTRY_W = $clog2(NAK_RUNS);
  // verilog_format: on

  localparam logic [FEC_SEQ_W-1:0] SEQ_FIRST = '0;
  localparam logic [FEC_SEQ_W-1:0] WINDOW = FEC_SEQ_W'(RETRY_DEPTH);
  localparam logic [QUEUE_W-1:0] QUEUE_FULL = QUEUE_W'(NAK_RUNS);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // Window state
  logic [FEC_SEQ_W-1:0]               expected_r;
  logic [FEC_SEQ_W-1:0]               expected_nxt;
  logic [FEC_SEQ_W-1:0]               before_r;
  logic [FEC_SEQ_W-1:0]               before_nxt;
  logic [FEC_SEQ_W-1:0]               after_r;
  logic [FEC_SEQ_W-1:0]               after_nxt;
  logic [FEC_SEQ_W-1:0]               span_r;
  logic [FEC_SEQ_W-1:0]               span_nxt;
  logic [FEC_SEQ_W-1:0]               shown_r;
  logic [FEC_SEQ_W-1:0]               shown_nxt;
  logic [RETRY_DEPTH-1:0]             held_r;
  logic [RETRY_DEPTH-1:0]             held_nxt;

  // Arriving flit
  logic [ADDR_W-1:0]                  expected_entry;
  logic [ADDR_W-1:0]                  seq_entry;
  logic                               expected_held;
  logic                               seq_held;
  logic [FEC_SEQ_W-1:0]               seq_distance;
  logic                               seq_expected;
  logic                               seq_ahead;
  logic                               deliver_arriving;
  logic                               advance;

  // Newly shown numbers
  logic [FEC_SEQ_W-1:0]               distance_plus;
  logic [FEC_SEQ_W-1:0]               distance_minus;
  logic [FEC_SEQ_W-1:0]               next_shown;
  logic [FEC_SEQ_W-1:0]               next_distance;
  logic [FEC_SEQ_W-1:0]               next_span;
  logic                               newly_shown;
  nak_run_t                           found_run;
  logic                               found;
  logic                               found_valid_r;
  nak_run_t                           found_run_r;

  // NAK timer
  logic                               expected_missing;
  logic                               timer_armed;
  logic                               timer_fire;
  logic                               search_cancel;
  logic [TIMER_W-1:0]                 timer_r;
  logic [TIMER_W-1:0]                 timer_nxt;
  logic                               timer_run_valid;
  nak_run_t                           timer_run;

  // NAK send queue
  logic                               queue_stop;
  logic                               queue_pop;
  logic                               push_timer;
  logic                               push_found;
  nak_run_t [NAK_RUNS-1:0]            queue_r;
  nak_run_t [NAK_RUNS-1:0]            queue_nxt;
  logic [QUEUE_W-1:0]                 queue_count_r;
  logic [QUEUE_W-1:0]                 queue_count_nxt;
  logic                               nak_valid_r;

  // ---------------------------------------------------------------------------
  // Arriving flit
  // ---------------------------------------------------------------------------
  // The flit is judged against e and the held set at the start of the clock.
  // A held e is delivered from the buffer in every case, so a copy of e that
  // arrives at the same time is a duplicate.
  assign expected_entry = expected_r[ADDR_W-1:0];
  assign seq_entry      = i_seq[ADDR_W-1:0];
  assign expected_held  = held_r[expected_entry];
  assign seq_held       = held_r[seq_entry];

  // Distances to e - 1, e and e + 1 are formed side by side, so every
  // distance below takes one subtraction from the flit's number.
  assign seq_distance   = i_seq - expected_r;
  assign distance_plus  = i_seq - before_r;
  assign distance_minus = i_seq - after_r;
  assign seq_expected   = seq_distance == '0;
  assign seq_ahead      = !seq_expected && (seq_distance < WINDOW);

  assign deliver_arriving = i_valid && i_data && seq_expected && !expected_held;
  assign o_deliver_held   = i_link_up && i_slot && expected_held;
  assign o_deliver        = deliver_arriving || o_deliver_held;
  assign o_write          = i_valid && i_data && seq_ahead && !seq_held;
  assign o_duplicate      = i_valid && i_data && (seq_held || (!seq_expected && !seq_ahead));
  assign advance          = o_deliver;

  // A written number is ahead of e, so it never meets the read of e
  assign o_write_addr = seq_entry;
  assign o_read       = o_deliver_held;
  assign o_read_addr  = expected_entry;

  // ---------------------------------------------------------------------------
  // Newly shown numbers
  // ---------------------------------------------------------------------------
  // Numbers from h up to the sender's next number are new. All of them but a
  // data flit's own number are missing and form one run.
  assign next_shown    = i_data ? i_seq + 1'b1 : i_seq;
  assign next_distance = i_data ? distance_plus : seq_distance;
  assign next_span     = i_data ? seq_distance : distance_minus;
  assign newly_shown   = i_valid && (next_distance != '0) && (next_distance <= WINDOW)
                      && (next_distance > span_r);

  // A data flit's own number is N - 1, so the run is h to s - 1 for data
  // flits and h to N - 1 for idle flits, both s - h long.
  assign found_run.first = shown_r;
  assign found_run.count = i_seq - shown_r;
  assign found           = newly_shown && (found_run.count != '0);
  assign o_run_found     = found;

  // ---------------------------------------------------------------------------
  // Window state
  // ---------------------------------------------------------------------------
  // h - e is kept beside h, and the decrement of each choice is formed before
  // the choice.
  always_comb begin
    expected_nxt = expected_r;
    before_nxt   = before_r;
    after_nxt    = after_r;
    shown_nxt    = shown_r;
    span_nxt     = span_r;
    held_nxt     = held_r;

    if (advance) begin
      expected_nxt = after_r;
      before_nxt   = expected_r;
      after_nxt    = after_r + 1'b1;
    end

    if (newly_shown) begin
      shown_nxt = next_shown;
      span_nxt  = advance ? next_span : next_distance;
    end else if (advance) begin
      span_nxt = span_r - 1'b1;
    end

    if (o_write) begin
      held_nxt[seq_entry] = 1'b1;
    end

    if (o_deliver_held) begin
      held_nxt[expected_entry] = 1'b0;
    end

    if (!i_link_up) begin
      expected_nxt = SEQ_FIRST;
      before_nxt   = SEQ_FIRST - 1'b1;
      after_nxt    = SEQ_FIRST + 1'b1;
      shown_nxt    = SEQ_FIRST;
      span_nxt     = '0;
      held_nxt     = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r <= SEQ_FIRST;
      before_r   <= SEQ_FIRST - 1'b1;
      after_r    <= SEQ_FIRST + 1'b1;
      shown_r    <= SEQ_FIRST;
      span_r     <= '0;
      held_r     <= '0;
    end else begin
      expected_r <= expected_nxt;
      before_r   <= before_nxt;
      after_r    <= after_nxt;
      shown_r    <= shown_nxt;
      span_r     <= span_nxt;
      held_r     <= held_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // NAK timer
  // ---------------------------------------------------------------------------
  assign expected_missing = (span_r != '0) && !expected_held;
  assign timer_armed      = expected_missing && i_link_up && i_link_active && !i_retrain;
  assign timer_fire       = timer_armed && (timer_r >= i_nak_timeout);

  always_comb begin
    timer_nxt = '0;
    if (timer_armed && !timer_fire && !advance && (timer_r != '1)) begin
      timer_nxt = timer_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
    end else begin
      timer_r <= timer_nxt;
    end
  end

  // The run is formed from the state of the clock in which the timer fires,
  // and it is dropped when e moves before it is queued.
  assign search_cancel = advance || i_retrain || !i_link_up;

  snz_link_rx_fec_search #(
    .DEPTH  (RETRY_DEPTH),
    .ADDR_W (ADDR_W)
  ) u_search (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_start  (timer_fire),
    .i_cancel (search_cancel),
    .i_held   (held_r),
    .i_first  (expected_r),
    .i_span   (span_r),
    .o_valid  (timer_run_valid),
    .o_run    (timer_run)
  );

  // ---------------------------------------------------------------------------
  // NAK send queue
  // ---------------------------------------------------------------------------
  // Found runs reach the queue one clock after their flit, behind a timer run
  // queued in the same clock. Nothing is queued during a retrain, because the
  // replay that follows it sends every unacknowledged flit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_valid_r <= 1'b0;
    end else begin
      found_valid_r <= found && i_link_up && !i_retrain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (found) begin
      found_run_r <= found_run;
    end
  end

  assign queue_stop = i_retrain || !i_link_up;
  assign queue_pop  = i_nak_take && (queue_count_r != '0);
  assign push_timer = timer_run_valid && !queue_stop;
  assign push_found = found_valid_r && !queue_stop;

  always_comb begin
    queue_nxt       = queue_r;
    queue_count_nxt = queue_count_r;

    if (queue_pop) begin
      for (int i = 0; i < NAK_RUNS - 1; i++) begin
        queue_nxt[i] = queue_r[i+1];
      end
      queue_nxt[NAK_RUNS-1] = '0;
      queue_count_nxt       = queue_count_r - 1'b1;
    end

    if (push_timer && (queue_count_nxt != QUEUE_FULL)) begin
      queue_nxt[ENTRY_W'(queue_count_nxt)] = timer_run;
      queue_count_nxt                     = queue_count_nxt + 1'b1;
    end

    if (push_found && (queue_count_nxt != QUEUE_FULL)) begin
      queue_nxt[ENTRY_W'(queue_count_nxt)] = found_run_r;
      queue_count_nxt                     = queue_count_nxt + 1'b1;
    end

    if (queue_stop) begin
      queue_nxt       = '0;
      queue_count_nxt = '0;
    end
  end

  // The queue head's valid leaves from its own flop, because the transmitter
  // turns it into the pop of the same clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r       <= '0;
      queue_count_r <= '0;
      nak_valid_r   <= 1'b0;
    end else begin
      queue_r       <= queue_nxt;
      queue_count_r <= queue_count_nxt;
      nak_valid_r   <= queue_count_nxt != '0;
    end
  end

  assign o_nak_valid = nak_valid_r;
  assign o_nak       = queue_r[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [RETRY_DEPTH-1:0] held_outside;

  // Every held entry stands for a number from e to h - 1
  always_comb begin
    for (int i = 0; i < RETRY_DEPTH; i++) begin
      held_outside[i] = held_r[i]
                     && ((ADDR_W + 1)'(ADDR_W'(ADDR_W'(i) - expected_entry)) >= span_r[ADDR_W:0]);
    end
  end

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_link_rx_fec_held_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_outside == '0);

  snz_link_rx_fec_shown_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    span_r <= WINDOW);

  snz_link_rx_fec_span_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (span_r == shown_r - expected_r) && (before_r == expected_r - 1'b1)
    && (after_r == expected_r + 1'b1));

  snz_link_rx_fec_held_shown_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (held_r != '0) |-> (span_r != '0));

  snz_link_rx_fec_found_run_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    newly_shown |-> (found_run.count == next_shown - shown_r - FEC_SEQ_W'(i_data)));

  snz_link_rx_fec_advance_step_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n && i_link_up) |-> expected_r == $past(expected_r) + FEC_SEQ_W'($past(advance)));

  snz_link_rx_fec_flit_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_slot);

  snz_link_rx_fec_one_delivery_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(deliver_arriving && o_deliver_held));

  snz_link_rx_fec_write_missing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_write |-> !held_r[o_write_addr] && (seq_distance != '0) && (seq_distance < WINDOW));

  snz_link_rx_fec_read_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read |-> held_r[o_read_addr]);

  snz_link_rx_fec_no_collision_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_write && o_read |-> (o_write_addr != o_read_addr));

  snz_link_rx_fec_outcome_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_data |-> $onehot({deliver_arriving, o_write, o_duplicate}));

  snz_link_rx_fec_held_copy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_data && seq_expected && expected_held |-> o_deliver_held && o_duplicate);

  snz_link_rx_fec_found_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    found |-> (32'(found_run.count) <= RETRY_DEPTH));

  snz_link_rx_fec_queue_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(queue_count_r) <= NAK_RUNS);

  snz_link_rx_fec_nak_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nak_valid == (queue_count_r != '0));

  snz_link_rx_fec_queue_runs_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nak_valid |-> (o_nak.count != '0) && (32'(o_nak.count) <= RETRY_DEPTH));

  snz_link_rx_fec_nak_take_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_nak_take |-> o_nak_valid);

  snz_link_rx_fec_queue_retrain_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n && (i_retrain || !i_link_up)) |-> !o_nak_valid);

  snz_link_rx_fec_timer_missing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (timer_r != '0) |-> $past(timer_armed));

  snz_link_rx_fec_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_deliver, o_deliver_held, o_duplicate, o_run_found, o_write, o_read,
                 o_read_addr, o_nak_valid, o_nak}));
  // verilog_format: on
`endif

endmodule
