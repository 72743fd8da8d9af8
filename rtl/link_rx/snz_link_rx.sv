// =============================================================================
// snz_link_rx.sv
// Receive link layer with CRC and sequence check
// =============================================================================

module snz_link_rx
  import snz_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 128
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Link state and configuration
  input  logic                                 i_link_up,
  input  logic                                 i_link_active,
  input  logic                                 i_retrain,
  input  logic [15:0]                          i_nak_timeout,
  input  logic [15:0]                          i_bad_threshold,

  // Flits from the lane unit
  input  logic                                 i_flit_valid,
  input  logic [FLIT_W-1:0]                    i_flit,

  // Accepted data flits towards the unpacker
  output logic                                 o_acc_valid,
  output payload_t                             o_acc,

  // Local receive state for the transmit header
  output logic [SEQ_W-1:0]                     o_local_ack,
  output logic                                 o_local_nak,
  input  logic                                 i_local_nak_sent,

  // Far receive side state from CRC-good flits
  output logic                                 o_far_valid,
  output far_info_t                            o_far,

  // Status
  output rx_event_t                            o_event,
  output logic                                 o_synced,
  output logic                                 o_bad_run
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned RUN_W   = 16;
  // verilog_format: on

  localparam logic [SEQ_W-1:0] SEQ_FIRST = '0;
  localparam logic [SEQ_W-1:0] SEQ_LAST = '1;
  localparam logic [SEQ_W-1:0] SEQ_AHEAD_MAX = SEQ_W'(RETRY_DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // CRC stages
  logic                      in_valid;
  logic                      pipe1_valid_r;
  logic                      pipe2_valid_r;
  logic [FLIT_W-1:0]         pipe1_flit_r;
  logic [FLIT_W-1:0]         pipe2_flit_r;
  logic [FLIT_W-1:0]         pipe3_flit_r;
  logic                      crc_valid;
  logic [CRC_W-1:0]          crc;

  // Sequence stage
  // Reserved header bits are ignored on receipt
  /* verilator lint_off UNUSEDSIGNAL */
  flit_hdr_t                 rx_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      check;
  logic                      crc_good;
  logic                      good;
  logic                      is_data;
  logic                      count_ok;
  logic [SEQ_W-1:0]          seq_distance;
  logic                      seq_expected;
  logic                      seq_ahead_data;
  logic                      accept;
  logic                      idle_expected;
  logic                      duplicate;
  logic                      ahead;
  logic                      crc_bad;
  logic                      crc_error;
  logic                      fatal;
  payload_t                  rx_payload;
  far_info_t                 rx_far;

  // Receive state
  logic                      synced_r;
  logic                      synced_nxt;
  logic [SEQ_W-1:0]          expected_r;
  logic [SEQ_W-1:0]          expected_nxt;
  logic [SEQ_W-1:0]          ack_r;
  logic [SEQ_W-1:0]          ack_nxt;

  // Discard state and NAK
  logic                      discard_r;
  logic                      discard_nxt;
  logic                      discard_enter;
  logic                      discard_end;
  logic                      nak_r;
  logic                      nak_nxt;
  logic [TIMER_W-1:0]        nak_timer_r;
  logic [TIMER_W-1:0]        nak_timer_nxt;
  logic                      nak_timer_armed;
  logic                      nak_timer_fire;

  // Bad-flit run
  logic                      run_watch;
  logic                      run_reach;
  logic                      bad_run;
  logic [RUN_W-1:0]          bad_count_r;
  logic [RUN_W-1:0]          bad_count_nxt;
  logic                      run_reported_r;
  logic                      run_reported_nxt;

  // Outputs
  logic                      acc_valid_r;
  payload_t                  acc_r;
  logic                      far_valid_r;
  far_info_t                 far_r;
  rx_event_t                 event_nxt;
  rx_event_t                 event_r;
  logic                      bad_run_r;

  // ---------------------------------------------------------------------------
  // CRC stages
  // ---------------------------------------------------------------------------
  assign in_valid = i_flit_valid && i_link_up;

  snz_crc32 u_crc (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (in_valid),
    .i_data  (flit_crc_cover(i_flit)),
    .o_valid (crc_valid),
    .o_crc   (crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe1_valid_r <= 1'b0;
      pipe2_valid_r <= 1'b0;
    end else begin
      pipe1_valid_r <= in_valid;
      pipe2_valid_r <= pipe1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid) begin
      pipe1_flit_r <= i_flit;
    end
    if (pipe1_valid_r) begin
      pipe2_flit_r <= pipe1_flit_r;
    end
    if (pipe2_valid_r) begin
      pipe3_flit_r <= pipe2_flit_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence stage
  // ---------------------------------------------------------------------------
  // Flits still in the CRC stages when the link drops are discarded here.
  assign rx_hdr   = flit_header(pipe3_flit_r);
  assign check    = crc_valid && i_link_up;
  assign crc_good = crc == flit_crc(pipe3_flit_r);
  assign good     = check && crc_good;

  // A data flit is ahead when it is 1 to RETRY_DEPTH - 1 past the expected
  // number and a duplicate otherwise. An idle flit carries the next new
  // number, which can be a full RETRY_DEPTH ahead, so it is never a duplicate.
  assign is_data        = rx_hdr.slot_count != '0;
  assign count_ok       = rx_hdr.slot_count <= SLOT_CNT_W'(PAYLOAD_SLOTS);
  assign seq_distance   = rx_hdr.seq - expected_r;
  assign seq_expected   = seq_distance == '0;
  assign seq_ahead_data = !seq_expected && (seq_distance <= SEQ_AHEAD_MAX);

  // A slot count past the payload slots cannot come from a working far side
  assign fatal         = good && !count_ok;
  assign accept        = good && count_ok && is_data && seq_expected;
  assign idle_expected = good && count_ok && !is_data && seq_expected;
  assign duplicate     = good && count_ok && is_data && !seq_expected && !seq_ahead_data;
  assign ahead         = good && count_ok && !seq_expected && (!is_data || seq_ahead_data);

  // Bad flits before the first good one are alignment debris, not errors
  assign crc_bad   = check && !crc_good;
  assign crc_error = crc_bad && synced_r;

  assign rx_payload.slot_count = rx_hdr.slot_count;
  assign rx_payload.slot_map   = rx_hdr.slot_map;
  assign rx_payload.slots      = flit_slots(pipe3_flit_r);

  assign rx_far.ack   = rx_hdr.ack;
  assign rx_far.nak   = rx_hdr.nak;
  assign rx_far.freed = rx_hdr.freed;

  // ---------------------------------------------------------------------------
  // Receive state
  // ---------------------------------------------------------------------------
  // The lanes realign during retrain, so the first-good-flit rule starts
  // again when the link returns to ACTIVE.
  always_comb begin
    synced_nxt   = synced_r || good;
    expected_nxt = expected_r;
    ack_nxt      = ack_r;

    if (accept) begin
      expected_nxt = expected_r + 1'b1;
      ack_nxt      = rx_hdr.seq;
    end

    if (i_retrain) begin
      synced_nxt = 1'b0;
    end

    if (!i_link_up) begin
      synced_nxt   = 1'b0;
      expected_nxt = SEQ_FIRST;
      ack_nxt      = SEQ_LAST;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r   <= 1'b0;
      expected_r <= SEQ_FIRST;
      ack_r      <= SEQ_LAST;
    end else begin
      synced_r   <= synced_nxt;
      expected_r <= expected_nxt;
      ack_r      <= ack_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Discard state and NAK
  // ---------------------------------------------------------------------------
  // One NAK per episode. The expected data flit or an idle flit with the
  // expected number ends the episode and withdraws a NAK not yet sent.
  assign discard_enter = (crc_error || ahead) && !discard_r;
  assign discard_end   = accept || idle_expected;

  assign nak_timer_armed = discard_r && !nak_r && i_link_up && !i_retrain;
  assign nak_timer_fire  = nak_timer_armed && !discard_end && (nak_timer_r >= i_nak_timeout);

  // The sent flag is registered in link_tx and arrives in the clock after the
  // header that carried the NAK. A NAK requested in that clock wins over it.
  always_comb begin
    discard_nxt = discard_r;
    nak_nxt     = nak_r;

    if (i_local_nak_sent) begin
      nak_nxt = 1'b0;
    end

    if (discard_enter || nak_timer_fire) begin
      discard_nxt = 1'b1;
      nak_nxt     = 1'b1;
    end

    if (discard_end) begin
      discard_nxt = 1'b0;
      nak_nxt     = 1'b0;
    end

    if (i_retrain || !i_link_up) begin
      discard_nxt = 1'b0;
      nak_nxt     = 1'b0;
    end
  end

  always_comb begin
    nak_timer_nxt = '0;
    if (nak_timer_armed && !nak_timer_fire && !discard_end && (nak_timer_r != '1)) begin
      nak_timer_nxt = nak_timer_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r   <= 1'b0;
      nak_r       <= 1'b0;
      nak_timer_r <= '0;
    end else begin
      discard_r   <= discard_nxt;
      nak_r       <= nak_nxt;
      nak_timer_r <= nak_timer_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Bad-flit run
  // ---------------------------------------------------------------------------
  // Counts the bad flits that raise crc_error, so nothing counts before the
  // first good flit after link-up or retrain. The count lives only in ACTIVE,
  // which keeps a retrain from starting the next one.
  assign run_watch = i_link_active && !i_retrain;
  assign run_reach = ({1'b0, bad_count_r} + 1'b1) >= {1'b0, i_bad_threshold};
  assign bad_run   = crc_error && run_watch && !run_reported_r && run_reach
                  && (i_bad_threshold != '0);

  always_comb begin
    bad_count_nxt    = bad_count_r;
    run_reported_nxt = run_reported_r || bad_run;

    if (crc_error && (bad_count_r != '1)) begin
      bad_count_nxt = bad_count_r + 1'b1;
    end

    if (good || !run_watch) begin
      bad_count_nxt    = '0;
      run_reported_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_count_r    <= '0;
      run_reported_r <= 1'b0;
    end else begin
      bad_count_r    <= bad_count_nxt;
      run_reported_r <= run_reported_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    event_nxt           = '0;
    event_nxt.crc_error = crc_error;
    event_nxt.seq_error = ahead && !discard_r;
    event_nxt.duplicate = duplicate;
    event_nxt.nak_sent  = i_local_nak_sent;
    event_nxt.fatal     = fatal;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
      far_valid_r <= 1'b0;
      event_r     <= '0;
      bad_run_r   <= 1'b0;
    end else begin
      acc_valid_r <= accept;
      far_valid_r <= good;
      event_r     <= event_nxt;
      bad_run_r   <= bad_run;
    end
  end

  // Payload and far fields load on every checked flit, which keeps the
  // accept decision off their enables. They are read only with their valids.
  always_ff @(posedge i_clk) begin
    if (crc_valid) begin
      acc_r <= rx_payload;
      far_r <= rx_far;
    end
  end

  assign o_acc_valid = acc_valid_r;
  assign o_acc       = acc_r;
  assign o_far_valid = far_valid_r;
  assign o_far       = far_r;
  assign o_local_ack = ack_r;
  assign o_local_nak = nak_r;
  assign o_event     = event_r;
  assign o_synced    = synced_r;
  assign o_bad_run   = bad_run_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Clocks out of reset, for checks that look back
  logic [3:0] out_of_reset;

  snz_out_of_reset #(
    .DEPTH(4)
  ) u_out_of_reset (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_out_of_reset (out_of_reset)
  );

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_link_rx_acc_in_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] && o_acc_valid |-> o_local_ack == $past(o_local_ack) + 1'b1);

  snz_link_rx_ack_steady_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] && !o_acc_valid && $past(i_link_up) |-> $stable(o_local_ack));

  snz_link_rx_acc_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc_valid |-> (o_acc.slot_count != '0)
                 && (o_acc.slot_count <= SLOT_CNT_W'(PAYLOAD_SLOTS)));

  snz_link_rx_acc_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[3] && o_acc_valid |-> $past(i_flit_valid && i_link_up, 4));

  snz_link_rx_far_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[3] && o_far_valid |-> $past(i_flit_valid && i_link_up, 4));

  snz_link_rx_acc_far_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc_valid |-> o_far_valid);

  snz_link_rx_one_outcome_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({accept, idle_expected, duplicate, ahead, crc_bad, fatal}));

  snz_link_rx_classified_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    good && count_ok |-> $onehot({accept, idle_expected, duplicate, ahead}));

  snz_link_rx_idle_not_duplicate_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    duplicate |-> is_data);

  snz_link_rx_ahead_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead && is_data |-> (seq_distance != '0) && (32'(seq_distance) < RETRY_DEPTH));

  snz_link_rx_nak_in_discard_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_local_nak |-> discard_r);

  snz_link_rx_nak_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_local_nak && !i_local_nak_sent && !discard_end && !i_retrain && i_link_up |=> o_local_nak);

  snz_link_rx_nak_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_local_nak_sent && o_local_nak |=> !o_local_nak);

  snz_link_rx_nak_not_renewed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_local_nak |-> !discard_enter && !nak_timer_fire);

  snz_link_rx_nak_first_error_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    discard_enter && i_link_up && !i_retrain |=> o_local_nak);

  snz_link_rx_discard_end_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    discard_end |=> !discard_r && !o_local_nak);

  snz_link_rx_retrain_clear_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retrain && i_link_up |=> !discard_r && !o_local_nak && (nak_timer_r == '0)
                  && (expected_r == $past(expected_r) + $past(accept)));

  snz_link_rx_no_nak_unsynced_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    crc_bad && !synced_r |-> !discard_enter);

  snz_link_rx_crc_lockstep_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] |-> crc_valid == $past(pipe2_valid_r));

  snz_link_rx_run_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    crc_error && run_watch && (bad_count_r != '1) |=> (bad_count_r == $past(bad_count_r) + 1'b1));

  snz_link_rx_run_good_clear_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    good |=> (bad_count_r == '0) && !run_reported_r);

  snz_link_rx_run_active_only_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !run_watch |=> (bad_count_r == '0) && !run_reported_r && !o_bad_run);

  snz_link_rx_run_retrain_clear_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retrain |=> (bad_count_r == '0));

  snz_link_rx_run_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !crc_error && !good && run_watch |=> $stable(bad_count_r) && $stable(run_reported_r));

  snz_link_rx_run_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_reported_r |-> !bad_run);

  snz_link_rx_run_reach_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] && o_bad_run
    |-> (32'($past(bad_count_r)) + 1 >= 32'($past(i_bad_threshold)))
        && ($past(i_bad_threshold) != '0) && $past(crc_error));

  snz_link_rx_run_due_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    crc_error && run_watch && !run_reported_r && (i_bad_threshold != '0)
    && (32'(bad_count_r) + 1 >= 32'(i_bad_threshold)) |=> o_bad_run);

  snz_link_rx_run_synced_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bad_count_r != '0) |-> synced_r);

  snz_link_rx_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_acc_valid, o_far_valid, o_local_ack, o_local_nak, o_event, o_synced, o_bad_run}));
  // verilog_format: on
`endif

endmodule
