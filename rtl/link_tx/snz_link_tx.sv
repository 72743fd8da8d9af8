// =============================================================================
// snz_link_tx.sv
// Transmit link layer with retry buffer and CRC
// =============================================================================

module snz_link_tx
  import snz_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 128
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Link state and configuration
  input  logic                                 i_link_up,
  input  logic                                 i_retrain,
  input  logic [15:0]                          i_replay_timeout,

  // Payload from the packer
  input  logic                                 i_pay_valid,
  input  payload_t                             i_pay,
  output logic                                 o_pay_ready,

  // Local receive side state for the header
  input  logic [SEQ_W-1:0]                     i_local_ack,
  input  logic                                 i_local_nak,
  output logic                                 o_local_nak_sent,
  input  logic [MAX_STREAMS-1:0][FREED_W-1:0]  i_local_freed,

  // Far receive side state from CRC-good flits
  input  logic                                 i_far_valid,
  input  far_info_t                            i_far,

  // Flits towards the lane unit
  input  logic                                 i_tick,
  output logic                                 o_flit_valid,
  output logic [FLIT_W-1:0]                    o_flit,

  // Status
  output tx_event_t                            o_event
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned RETRY_ADDR_W = $clog2(RETRY_DEPTH);
  localparam int unsigned SEQ_SPAN = 1 << SEQ_W;

  localparam int unsigned TIMER_W = 16;

  localparam logic [SEQ_W-1:0] SEQ_FIRST = '0;
  localparam logic [SEQ_W-1:0] SEQ_LAST = '1;

  // Covered flit bits of the slot count, slot map and slots
  function automatic logic [CRC_COVER_W-1:0] payload_cover();
    flit_hdr_t hdr;
    hdr            = '0;
    hdr.slot_count = '1;
    hdr.slot_map   = '1;
    return flit_crc_cover(flit_build(hdr, '1, '0));
  endfunction

  localparam logic [CRC_COVER_W-1:0] PAYLOAD_COVER = payload_cover();

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // Sequence and window state
  logic [SEQ_W-1:0]          next_seq_r;
  logic [SEQ_W-1:0]          next_seq_nxt;
  logic [SEQ_W-1:0]          last_seq_r;
  logic [SEQ_W-1:0]          last_seq_nxt;
  logic [SEQ_W-1:0]          far_ack_r;
  logic [SEQ_W-1:0]          far_ack_nxt;
  logic [SEQ_W-1:0]          outstanding_r;
  logic [SEQ_W-1:0]          outstanding_nxt;

  // Far acknowledge
  logic                      window_wraps_r;
  logic                      window_wraps_nxt;
  logic                      ack_past_acked;
  logic                      ack_from_acked;
  logic                      ack_before_last;
  logic                      ack_to_last;
  logic                      ack_in_window;
  logic                      ack_frees;
  logic                      ack_leaves_outstanding;
  logic [SEQ_W-1:0]          far_outstanding;
  logic                      far_ack_taken;
  logic                      far_ack_advance;
  logic [SEQ_W-1:0]          outstanding_now;
  logic [SEQ_W-1:0]          oldest_now;

  // Replay control
  logic                      replaying_r;
  logic                      replaying_nxt;
  logic [SEQ_W-1:0]          replay_seq_r;
  logic [SEQ_W-1:0]          replay_seq_nxt;
  logic [SEQ_W-1:0]          replay_seq_inc;
  logic                      progress_r;
  logic                      progress_nxt;
  logic                      retrain_r;
  logic                      retrain_exit;
  logic                      retrain_replay;
  logic                      far_nak;
  logic                      nak_replay;
  logic                      replay_start;

  // Replay timer
  logic [TIMER_W-1:0]        timer_r;
  logic [TIMER_W-1:0]        timer_nxt;
  logic                      timer_armed;
  logic                      timer_due_r;
  logic                      timer_due_nxt;
  logic                      timer_fire;

  // Flit selection
  logic                      send;
  logic                      send_replay;
  logic                      ready_no_ack_r;
  logic                      ready_no_ack_nxt;
  logic                      take;
  logic                      hdr_nak;
  logic                      nak_sent_r;
  flit_hdr_t                 hdr_nxt;
  logic [PAYLOAD_SLOTS-1:0][SLOT_W-1:0] slots_nxt;
  logic [FLIT_W-1:0]         flit_nxt;

  // Header stage
  logic                      hdr_valid_r;
  logic                      hdr_data_r;
  logic [CRC_COVER_W-1:0]    hdr_flit_r;
  logic [CRC_COVER_W-1:0]    hdr_cover;

  // CRC stages
  logic                      crc_valid;
  logic [CRC_W-1:0]          crc;
  logic                      pipe2_valid_r;
  logic                      pipe3_valid_r;
  logic                      pipe4_valid_r;
  logic [CRC_COVER_W-1:0]    pipe2_flit_r;
  logic [CRC_COVER_W-1:0]    pipe3_flit_r;
  logic [CRC_COVER_W-1:0]    pipe4_flit_r;

  // Retry buffer
  logic                      retry_ce;
  logic                      retry_we;
  logic                      retry_read;
  logic [RETRY_ADDR_W-1:0]   retry_addr;
  payload_t                  retry_rdata;

  tx_event_t                 event_nxt;
  tx_event_t                 event_r;

  // ---------------------------------------------------------------------------
  // Far acknowledge and retry window
  // ---------------------------------------------------------------------------
  // An acknowledge counts only if it lies between the last one and the last
  // sequence number sent. It frees its entries in the clock it arrives, so the
  // same clock can reuse them.
  //
  // o_pay_ready has a tight output budget, so the acknowledge is placed in the
  // window by compares against the registered bounds alone, with no subtract.
  assign ack_past_acked  = i_far.ack > far_ack_r;
  assign ack_from_acked  = i_far.ack >= far_ack_r;
  assign ack_before_last = i_far.ack < last_seq_r;
  assign ack_to_last     = i_far.ack <= last_seq_r;

  // Acknowledge within [far_ack_r, last_seq_r], (far_ack_r, last_seq_r] and
  // [far_ack_r, last_seq_r), modulo 256
  assign ack_in_window = window_wraps_r ? (ack_from_acked || ack_to_last)
                                        : (ack_from_acked && ack_to_last);
  assign ack_frees     = window_wraps_r ? (ack_past_acked || ack_to_last)
                                        : (ack_past_acked && ack_to_last);
  assign ack_leaves_outstanding = window_wraps_r ? (ack_from_acked || ack_before_last)
                                                 : (ack_from_acked && ack_before_last);

  assign far_outstanding = last_seq_r - i_far.ack;
  assign far_ack_taken   = i_link_up && i_far_valid && ack_in_window;
  assign far_ack_advance = i_link_up && i_far_valid && ack_frees;
  assign outstanding_now = far_ack_taken ? far_outstanding : outstanding_r;
  assign oldest_now      = (far_ack_taken ? i_far.ack : far_ack_r) + 1'b1;

  // ---------------------------------------------------------------------------
  // Replay start
  // ---------------------------------------------------------------------------
  // The acknowledge of a flit is applied before its NAK, so a NAK replays from
  // its own acknowledge + 1. A NAK that leaves nothing outstanding is ignored.
  assign far_nak      = i_link_up && i_far_valid && i_far.nak;
  assign nak_replay   = far_nak && ack_leaves_outstanding && !i_retrain;

  assign timer_armed  = i_link_up && !i_retrain && (outstanding_r != '0);
  assign timer_fire   = timer_armed && !far_ack_advance && timer_due_r;

  assign replay_start = nak_replay || timer_fire;

  // The replay armed during retrain counts from the first clock back in ACTIVE
  assign retrain_exit   = retrain_r && !i_retrain && i_link_up;
  assign retrain_replay = retrain_exit && replaying_r;

  // ---------------------------------------------------------------------------
  // Flit selection
  // ---------------------------------------------------------------------------
  // No new flit is taken in a clock that starts a replay, because that clock
  // must read the first replay row from the one-port buffer. The tick of that
  // clock still sends the flit chosen before the NAK or expiry.
  //
  // Without an acknowledge the ready is known a clock ahead and registered,
  // which covers the window count, the replay state and the replay timer.
  // An acknowledge that frees entries always leaves room and stops the timer,
  // so in the clock itself only one window compare and the NAK remain. Every
  // NAK blocks the take, also one that starts no replay, which keeps its
  // window compare off o_pay_ready and costs one flit cycle per such NAK.
  assign send        = i_tick && i_link_up && !i_retrain;
  assign send_replay = send && replaying_r;
  assign o_pay_ready = send && !far_nak && (ready_no_ack_r || (far_ack_advance && !replaying_r));
  assign take        = o_pay_ready && i_pay_valid;

  // The offered payload is loaded whether or not it is taken. An idle flit
  // has its payload cleared in the header stage, so the take does not drive
  // the whole flit width in the clock of o_pay_ready.
  always_comb begin
    hdr_nxt            = '0;
    hdr_nxt.seq        = next_seq_r;
    hdr_nxt.ack        = i_local_ack;
    hdr_nxt.nak        = hdr_nak;
    hdr_nxt.freed      = i_local_freed;
    hdr_nxt.slot_count = i_pay.slot_count;
    hdr_nxt.slot_map   = i_pay.slot_map;
    slots_nxt          = i_pay.slots;
    if (replaying_r) begin
      hdr_nxt.seq        = replay_seq_r;
      hdr_nxt.slot_count = retry_rdata.slot_count;
      hdr_nxt.slot_map   = retry_rdata.slot_map;
      slots_nxt          = retry_rdata.slots;
    end
    flit_nxt = flit_build(hdr_nxt, slots_nxt, '0);
  end

  // ---------------------------------------------------------------------------
  // NAK sent
  // ---------------------------------------------------------------------------
  // The sent flag leaves from a register, so link_rx still shows the NAK in
  // the clock after the header that carried it. That clock's header leaves
  // the NAK out. link_rx cannot request a new NAK while one is pending, so the
  // NAK that is left out is always the one already sent.
  assign hdr_nak = i_local_nak && !nak_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nak_sent_r <= 1'b0;
    end else begin
      nak_sent_r <= send && hdr_nak;
    end
  end

  assign o_local_nak_sent = nak_sent_r;

  // ---------------------------------------------------------------------------
  // Sequence state
  // ---------------------------------------------------------------------------
  always_comb begin
    next_seq_nxt    = next_seq_r;
    last_seq_nxt    = last_seq_r;
    far_ack_nxt     = far_ack_r;
    outstanding_nxt = outstanding_now;

    if (far_ack_taken) begin
      far_ack_nxt = i_far.ack;
    end

    if (take) begin
      next_seq_nxt    = next_seq_r + 1'b1;
      last_seq_nxt    = next_seq_r;
      outstanding_nxt = outstanding_now + 1'b1;
    end

    if (!i_link_up) begin
      next_seq_nxt    = SEQ_FIRST;
      last_seq_nxt    = SEQ_LAST;
      far_ack_nxt     = SEQ_LAST;
      outstanding_nxt = '0;
    end
  end

  assign window_wraps_nxt = last_seq_nxt < far_ack_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r     <= SEQ_FIRST;
      last_seq_r     <= SEQ_LAST;
      far_ack_r      <= SEQ_LAST;
      outstanding_r  <= '0;
      window_wraps_r <= 1'b0;
    end else begin
      next_seq_r     <= next_seq_nxt;
      last_seq_r     <= last_seq_nxt;
      far_ack_r      <= far_ack_nxt;
      outstanding_r  <= outstanding_nxt;
      window_wraps_r <= window_wraps_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay state
  // ---------------------------------------------------------------------------
  // Acknowledges never move the replay pointer. During retrain the replay is
  // re-armed every clock from the oldest unacknowledged flit.
  assign replay_seq_inc = replay_seq_r + 1'b1;

  always_comb begin
    replaying_nxt  = replaying_r;
    replay_seq_nxt = replay_seq_r;
    progress_nxt   = progress_r || far_ack_advance;

    if (send_replay) begin
      replay_seq_nxt = replay_seq_inc;
      if (replay_seq_inc == next_seq_r) begin
        replaying_nxt = 1'b0;
      end
    end

    if (replay_start) begin
      replaying_nxt  = 1'b1;
      replay_seq_nxt = oldest_now;
    end

    if (replay_start || retrain_replay) begin
      progress_nxt = 1'b0;
    end

    if (i_retrain) begin
      replaying_nxt  = outstanding_now != '0;
      replay_seq_nxt = oldest_now;
      progress_nxt   = 1'b1;
    end

    if (!i_link_up) begin
      replaying_nxt  = 1'b0;
      replay_seq_nxt = SEQ_FIRST;
      progress_nxt   = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replaying_r  <= 1'b0;
      replay_seq_r <= SEQ_FIRST;
      progress_r   <= 1'b1;
      retrain_r    <= 1'b0;
    end else begin
      replaying_r  <= replaying_nxt;
      replay_seq_r <= replay_seq_nxt;
      progress_r   <= progress_nxt;
      retrain_r    <= i_retrain && i_link_up;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay timer
  // ---------------------------------------------------------------------------
  // The expiry compare is made on the next count and registered, which keeps
  // it off the path to o_pay_ready. A new i_replay_timeout applies one clock
  // later.
  always_comb begin
    timer_nxt = timer_r;
    if (!timer_armed || far_ack_advance || replay_start) begin
      timer_nxt = '0;
    end else if (timer_r != '1) begin
      timer_nxt = timer_r + 1'b1;
    end
  end

  assign timer_due_nxt = timer_nxt >= i_replay_timeout;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r     <= '0;
      timer_due_r <= 1'b0;
    end else begin
      timer_r     <= timer_nxt;
      timer_due_r <= timer_due_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Ready without an acknowledge
  // ---------------------------------------------------------------------------
  assign ready_no_ack_nxt = !replaying_nxt
                         && ((SEQ_W + 1)'(outstanding_nxt) < (SEQ_W + 1)'(RETRY_DEPTH))
                         && !((outstanding_nxt != '0) && timer_due_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_no_ack_r <= 1'b1;
    end else begin
      ready_no_ack_r <= ready_no_ack_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Header stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= 1'b0;
      hdr_data_r  <= 1'b0;
    end else begin
      hdr_valid_r <= send;
      hdr_data_r  <= send_replay || take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      hdr_flit_r <= flit_crc_cover(flit_nxt);
    end
  end

  // Idle flit payload cleared
  assign hdr_cover = hdr_data_r ? hdr_flit_r : (hdr_flit_r & ~PAYLOAD_COVER);

  // ---------------------------------------------------------------------------
  // Retry buffer
  // ---------------------------------------------------------------------------
  // A new flit is written in the clock it is taken, because the acknowledge
  // round trip is counted from that clock. While a replay is armed the row of
  // the next replay flit is read every clock, so the read data always holds
  // the row at replay_seq_r. No flit is taken while a replay is armed.
  assign retry_read = replaying_nxt;
  assign retry_ce   = take || retry_read;
  assign retry_we   = take;
  assign retry_addr = take ? next_seq_r[RETRY_ADDR_W-1:0] : replay_seq_nxt[RETRY_ADDR_W-1:0];

  snz_ram_1p #(
    .DEPTH (RETRY_DEPTH),
    .WIDTH (PAYLOAD_W)
  ) u_retry_buffer (
    .i_clk   (i_clk),
    .i_ce    (retry_ce),
    .i_we    (retry_we),
    .i_addr  (retry_addr),
    .i_wdata (i_pay),
    .o_rdata (retry_rdata)
  );

  // ---------------------------------------------------------------------------
  // CRC stages
  // ---------------------------------------------------------------------------
  snz_crc32 u_crc (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (hdr_valid_r),
    .i_data  (hdr_cover),
    .o_valid (crc_valid),
    .o_crc   (crc)
  );

  // Retrain drops the flits in the pipeline. The replay after retrain sends
  // them again from the retry buffer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe2_valid_r <= 1'b0;
      pipe3_valid_r <= 1'b0;
      pipe4_valid_r <= 1'b0;
    end else begin
      pipe2_valid_r <= hdr_valid_r && !i_retrain;
      pipe3_valid_r <= pipe2_valid_r && !i_retrain;
      pipe4_valid_r <= pipe3_valid_r && !i_retrain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_valid_r) begin
      pipe2_flit_r <= hdr_cover;
    end
    if (pipe2_valid_r) begin
      pipe3_flit_r <= pipe2_flit_r;
    end
    if (pipe3_valid_r) begin
      pipe4_flit_r <= pipe3_flit_r;
    end
  end

  assign o_flit_valid = pipe4_valid_r;
  assign o_flit       = {crc, pipe4_flit_r};

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    event_nxt              = '0;
    event_nxt.data_flit    = take;
    event_nxt.replay_start = replay_start || retrain_replay;
    event_nxt.timer_expiry = timer_fire;
    event_nxt.nak_received = far_nak;
    event_nxt.no_progress  = replay_start && !progress_r && !far_ack_advance;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
    end else begin
      event_r <= event_nxt;
    end
  end

  assign o_event = event_r;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  // Far freed counts go to the packer
  logic unused_freed;
  assign unused_freed = ^i_far.freed;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  // Header view of the output, the slot map is not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  flit_hdr_t                 out_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      out_new;
  logic                      out_replay;
  logic [3:0]                new_pipe_r;
  logic [3:0]                replay_pipe_r;
  logic                      out_seen_r;
  logic                      out_gap_r;
  logic [SEQ_W-1:0]          out_seq_r;
  logic [SEQ_W-1:0]          out_distance;
  logic                      read_done_r;
  logic [RETRY_ADDR_W-1:0]   read_addr_r;
  logic [SEQ_W-1:0]          replay_left;

  assign out_hdr      = flit_header(o_flit);
  assign out_new      = new_pipe_r[3];
  assign out_replay   = replay_pipe_r[3];
  assign out_distance = out_hdr.seq - far_ack_r - 1'b1;
  assign replay_left  = next_seq_r - replay_seq_r;

  // New flits dropped by retrain leave a gap in the output sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      out_seen_r <= 1'b0;
      out_gap_r  <= 1'b0;
      out_seq_r  <= '0;
    end else if (i_retrain) begin
      out_gap_r <= 1'b1;
    end else if (o_flit_valid && out_new) begin
      out_seen_r <= 1'b1;
      out_gap_r  <= 1'b0;
      out_seq_r  <= out_hdr.seq;
    end
  end

  // Kind of each flit in the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_pipe_r    <= '0;
      replay_pipe_r <= '0;
    end else begin
      new_pipe_r    <= {new_pipe_r[2:0], take};
      replay_pipe_r <= {replay_pipe_r[2:0], send_replay};
    end
  end

  // Last read of the retry buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_done_r <= 1'b0;
      read_addr_r <= '0;
    end else begin
      read_done_r <= retry_ce && !retry_we;
      read_addr_r <= retry_addr;
    end
  end

  // Clocks out of reset, for checks that look back
  logic [3:0] out_of_reset;

  snz_out_of_reset #(
    .DEPTH (4)
  ) u_out_of_reset (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_out_of_reset (out_of_reset)
  );

  // Window
  snz_link_tx_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= SEQ_W'(RETRY_DEPTH));

  snz_link_tx_window_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r == last_seq_r - far_ack_r);

  snz_link_tx_out_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_flit_valid && out_new
      |-> (SEQ_W + 1)'(out_distance) < (SEQ_W + 1)'(RETRY_DEPTH));

  // New data flits
  snz_link_tx_out_seq_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_flit_valid && out_new && out_seen_r && !out_gap_r |-> out_hdr.seq == out_seq_r + 1'b1);

  snz_link_tx_first_seq_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    out_of_reset[3] && o_flit_valid && out_new && !out_seen_r && $past(i_link_up, 4)
      |-> out_hdr.seq == SEQ_FIRST);

  // Flit timing
  snz_link_tx_flit_per_tick_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[3]
      |-> o_flit_valid == ($past(send, 4) && !$past(i_retrain, 3) && !$past(i_retrain, 2)
                           && !$past(i_retrain, 1)));

  snz_link_tx_flit_from_tick_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[3] && o_flit_valid |-> $past(i_tick && i_link_up && !i_retrain, 4));

  snz_link_tx_crc_lockstep_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flit_valid |-> crc_valid);

  snz_link_tx_retrain_drop_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retrain |=> !o_flit_valid);

  snz_link_tx_header_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[3] && o_flit_valid
    |-> out_hdr.ack == $past(i_local_ack, 4)
        && out_hdr.nak == $past(i_local_nak && !o_local_nak_sent, 4)
        && out_hdr.freed == $past(i_local_freed, 4)
        && out_hdr.reserved == '0);

  // Packer handshake
  snz_link_tx_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pay_ready |-> i_tick && i_link_up && !i_retrain);

  snz_link_tx_pay_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_pay_valid && !o_pay_ready |=> i_pay_valid && $stable(i_pay));

  snz_link_tx_pay_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pay_valid && o_pay_ready
      |-> (i_pay.slot_count != '0) && (i_pay.slot_count <= SLOT_CNT_W'(PAYLOAD_SLOTS)));

  // NAK sent
  snz_link_tx_nak_sent_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] && o_local_nak_sent |-> $past(send && i_local_nak));

  snz_link_tx_nak_sent_due_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send && i_local_nak && !o_local_nak_sent |=> o_local_nak_sent);

  snz_link_tx_nak_masked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_local_nak_sent |-> !hdr_nxt.nak);

  snz_link_tx_nak_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_local_nak_sent |=> !o_local_nak_sent);

  // Compare form of the acknowledge against the count form
  snz_link_tx_ack_taken_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    far_ack_taken == (i_link_up && i_far_valid && (far_outstanding <= outstanding_r)));

  snz_link_tx_ack_advance_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    far_ack_advance == (far_ack_taken && (far_outstanding != outstanding_r)));

  snz_link_tx_nak_replay_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nak_replay == (far_nak && far_ack_taken && (far_outstanding != '0) && !i_retrain));

  snz_link_tx_wraps_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_wraps_r == (last_seq_r < far_ack_r));

  snz_link_tx_ready_no_ack_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_no_ack_r == (!replaying_r && ((SEQ_W + 1)'(outstanding_r) < (SEQ_W + 1)'(RETRY_DEPTH))
                       && !((outstanding_r != '0) && timer_due_r)));

  snz_link_tx_ready_form_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pay_ready == (send && !replaying_r && !replay_start && !far_nak
                    && ((SEQ_W + 1)'(outstanding_now) < (SEQ_W + 1)'(RETRY_DEPTH))));

  snz_link_tx_timer_due_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> timer_due_r == (timer_r >= $past(i_replay_timeout)));

  // Retry buffer port
  snz_link_tx_one_port_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> !replaying_nxt);

  snz_link_tx_replay_row_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replaying_r |-> read_done_r && (read_addr_r == replay_seq_r[RETRY_ADDR_W-1:0]));

  // Replay
  snz_link_tx_replay_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    replaying_r |-> (replay_left != '0) && (replay_left <= SEQ_W'(RETRY_DEPTH)));

  snz_link_tx_no_take_in_replay_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replaying_r || replay_start |-> !o_pay_ready);

  snz_link_tx_idle_payload_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_flit_valid && !out_new && !out_replay
      |-> (flit_crc_cover(o_flit) & PAYLOAD_COVER) == '0);

  snz_link_tx_replay_not_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_flit_valid && out_replay |-> out_hdr.slot_count != '0);

  snz_link_tx_replay_pointer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    replaying_r && !send_replay && !replay_start && !i_retrain
      |=> replay_seq_r == $past(replay_seq_r));

  snz_link_tx_start_outstanding_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_start |-> outstanding_now != '0);

  snz_link_tx_empty_nak_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    far_nak && far_ack_taken && (far_outstanding == '0) && !timer_fire |-> !replay_start);

  snz_link_tx_no_progress_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event.no_progress |-> o_event.replay_start);

  snz_link_tx_timer_quiet_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retrain || (outstanding_r == '0) |-> !timer_fire && (timer_nxt == '0));

  snz_link_tx_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_flit_valid, o_pay_ready, o_local_nak_sent, o_event}));

  initial begin
    snz_link_tx_depth_a :
    assert (RETRY_DEPTH >= 2 && RETRY_DEPTH <= SEQ_SPAN / 2
            && (1 << RETRY_ADDR_W) == RETRY_DEPTH);
  end
  // verilog_format: on
`endif

endmodule
