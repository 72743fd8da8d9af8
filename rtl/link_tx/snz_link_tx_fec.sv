// =============================================================================
// snz_link_tx_fec.sv
// Transmit link layer with selective replay
// =============================================================================

module snz_link_tx_fec
  import snz_pkg::*;
  import snz_fec_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 256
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
  input  logic [FEC_SEQ_W-1:0]                 i_local_ack,
  input  logic                                 i_nak_valid,
  input  nak_run_t                             i_nak,
  output logic                                 o_nak_take,
  input  logic [MAX_STREAMS-1:0][FREED_W-1:0]  i_local_freed,

  // Far receive side state from good flits
  input  logic                                 i_far_valid,
  input  fec_far_info_t                        i_far,

  // Flits towards the encoder
  input  logic                                 i_tick,
  output logic                                 o_cover_valid,
  output logic [CRC_COVER_W-1:0]               o_cover,
  output logic                                 o_flit_valid,
  output logic [FLIT_W-1:0]                    o_flit,

  // Status
  output tx_event_t                            o_event,
  output fec_tx_event_t                        o_fec_event
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned RETRY_ADDR_W = $clog2(RETRY_DEPTH);
  localparam int unsigned SEQ_SPAN     = 1 << FEC_SEQ_W;
  localparam int unsigned TIMER_W      = 16;
  localparam int unsigned EXT_BYTES    = EXT_W / 8;
  localparam int unsigned PAR_LSB      = EXT_LSB + EXT_W;
  // verilog_format: on

  localparam logic [FEC_SEQ_W-1:0] SEQ_FIRST = '0;
  localparam logic [FEC_SEQ_W-1:0] SEQ_LAST = '1;
  localparam logic [FEC_SEQ_W-1:0] WINDOW_FULL = FEC_SEQ_W'(RETRY_DEPTH);

  // Covered flit bits of the slot count, slot map and payload slots 0 to 12.
  // The extension shares flit slot 14 with the payload slot that FEC mode
  // leaves unused, and stays in idle flits.
  function automatic logic [CRC_COVER_W-1:0] payload_cover();
    flit_hdr_t                            hdr;
    logic [PAYLOAD_SLOTS-1:0][SLOT_W-1:0] slots;
    hdr             = '0;
    hdr.slot_count  = '1;
    hdr.slot_map    = '1;
    slots           = '1;
    slots[EXT_SLOT] = '0;
    return flit_crc_cover(flit_build(hdr, slots, '0));
  endfunction

  localparam logic [CRC_COVER_W-1:0] PAYLOAD_COVER = payload_cover();

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // Sequence and window state
  logic [FEC_SEQ_W-1:0]      next_seq_r;
  logic [FEC_SEQ_W-1:0]      next_seq_nxt;
  logic [FEC_SEQ_W-1:0]      last_seq_r;
  logic [FEC_SEQ_W-1:0]      last_seq_nxt;
  logic [FEC_SEQ_W-1:0]      far_ack_r;
  logic [FEC_SEQ_W-1:0]      far_ack_nxt;
  logic [FEC_SEQ_W-1:0]      oldest_r;
  logic [FEC_SEQ_W-1:0]      oldest_nxt;
  logic [FEC_SEQ_W-1:0]      outstanding_r;
  logic [FEC_SEQ_W-1:0]      outstanding_nxt;

  // Far acknowledge
  logic                      window_wraps_r;
  logic                      window_wraps_nxt;
  logic                      ack_past_acked;
  logic                      ack_from_acked;
  logic                      ack_to_last;
  logic                      ack_in_window;
  logic                      ack_frees;
  logic [FEC_SEQ_W-1:0]      far_outstanding;
  logic                      far_ack_taken;
  logic                      far_ack_advance;
  logic [FEC_SEQ_W-1:0]      outstanding_now;
  logic                      far_run;

  // Link state
  logic                      active;
  logic                      retrain_r;
  logic                      retrain_exit;
  logic                      retrain_replay;

  // Replay queue
  logic                      run_live;
  logic [FEC_SEQ_W-1:0]      run_seq;
  logic                      run_last;
  logic                      run_sent;
  logic                      run_busy_nxt;
  logic                      run_queued;
  logic                      run_queued_head;
  logic                      run_dropped;

  // Replay timer
  logic [TIMER_W-1:0]        timer_r;
  logic [TIMER_W-1:0]        timer_nxt;
  logic [TIMER_W-1:0]        timer_count;
  logic                      timer_armed;
  logic                      timer_clear;
  logic                      timer_due_r;
  logic                      timer_due_nxt;
  logic                      timer_near;
  logic                      timer_expiry;
  logic                      timer_pending_r;
  logic                      timer_pending_nxt;
  logic                      head_replay;
  logic                      progress_r;
  logic                      progress_nxt;

  // Replay reads
  logic                      send;
  logic                      send_replay;
  logic                      timer_sent;
  logic                      read_timer;
  logic                      read_run;
  logic                      retry_read;
  logic [FEC_SEQ_W-1:0]      read_seq;
  logic                      loaded_r;
  logic                      loaded_nxt;
  logic [FEC_SEQ_W-1:0]      loaded_seq_r;
  logic [FEC_SEQ_W-1:0]      loaded_after_r;
  logic                      loaded_timer_r;
  logic                      loaded_last_r;

  // Flit selection
  logic                      clear_r;
  logic                      clear_nxt;
  logic                      ready_r;
  logic                      ready_nxt;
  logic                      take;
  flit_hdr_t                 hdr_nxt;
  flit_ext_t                 ext_nxt;
  logic [FEC_SEQ_W-1:0]      seq_nxt;
  logic [PAYLOAD_SLOTS-1:0][SLOT_W-1:0] slots_nxt;
  logic [FLIT_W-1:0]         flit_nxt;

  // Header stage
  logic                      hdr_valid_r;
  logic                      hdr_data;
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
  logic [RETRY_ADDR_W-1:0]   retry_addr;
  payload_t                  retry_rdata;

  // Events
  tx_event_t                 event_nxt;
  tx_event_t                 event_r;
  fec_tx_event_t             fec_event_nxt;
  fec_tx_event_t             fec_event_r;

  // ---------------------------------------------------------------------------
  // Far acknowledge and retry window
  // ---------------------------------------------------------------------------
  // An acknowledge counts only if it lies between the last one and the last
  // number sent. It frees its entries in the clock it arrives. The compares
  // against the registered bounds keep a subtract off o_pay_ready.
  assign ack_past_acked = i_far.ack > far_ack_r;
  assign ack_from_acked = i_far.ack >= far_ack_r;
  assign ack_to_last    = i_far.ack <= last_seq_r;

  assign ack_in_window = window_wraps_r ? (ack_from_acked || ack_to_last)
                                        : (ack_from_acked && ack_to_last);
  assign ack_frees     = window_wraps_r ? (ack_past_acked || ack_to_last)
                                        : (ack_past_acked && ack_to_last);

  assign far_outstanding = last_seq_r - i_far.ack;
  assign far_ack_taken   = i_link_up && i_far_valid && ack_in_window;
  assign far_ack_advance = i_link_up && i_far_valid && ack_frees;
  assign outstanding_now = far_ack_taken ? far_outstanding : outstanding_r;
  assign far_run         = i_link_up && i_far_valid && i_far.nak_valid;

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------
  assign active         = i_link_up && !i_retrain;
  assign retrain_exit   = retrain_r && active;
  assign retrain_replay = retrain_exit && (outstanding_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retrain_r <= 1'b0;
    end else begin
      retrain_r <= i_retrain && i_link_up;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence state
  // ---------------------------------------------------------------------------
  always_comb begin
    next_seq_nxt    = next_seq_r;
    last_seq_nxt    = last_seq_r;
    far_ack_nxt     = far_ack_r;
    oldest_nxt      = oldest_r;
    outstanding_nxt = outstanding_now;

    if (far_ack_taken) begin
      far_ack_nxt = i_far.ack;
      oldest_nxt  = i_far.ack + 1'b1;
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
      oldest_nxt      = SEQ_FIRST;
      outstanding_nxt = '0;
    end
  end

  assign window_wraps_nxt = last_seq_nxt < far_ack_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r     <= SEQ_FIRST;
      last_seq_r     <= SEQ_LAST;
      far_ack_r      <= SEQ_LAST;
      oldest_r       <= SEQ_FIRST;
      outstanding_r  <= '0;
      window_wraps_r <= 1'b0;
    end else begin
      next_seq_r     <= next_seq_nxt;
      last_seq_r     <= last_seq_nxt;
      far_ack_r      <= far_ack_nxt;
      oldest_r       <= oldest_nxt;
      outstanding_r  <= outstanding_nxt;
      window_wraps_r <= window_wraps_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay queue
  // ---------------------------------------------------------------------------
  snz_link_tx_fec_replay #(
    .RETRY_DEPTH(RETRY_DEPTH)
  ) u_replay (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_link_up         (i_link_up),
    .i_retrain         (i_retrain),
    .i_run_valid       (far_run),
    .i_run             (i_far.nak),
    .i_oldest          (oldest_r),
    .i_next_seq        (next_seq_r),
    .i_outstanding     (outstanding_r),
    .i_oldest_nxt      (oldest_nxt),
    .i_outstanding_nxt (outstanding_nxt),
    .o_live            (run_live),
    .o_seq             (run_seq),
    .o_last            (run_last),
    .i_sent            (run_sent),
    .i_sent_after      (loaded_after_r),
    .i_sent_last       (loaded_last_r),
    .o_busy_nxt        (run_busy_nxt),
    .o_queued          (run_queued),
    .o_queued_head     (run_queued_head),
    .o_dropped         (run_dropped)
  );

  // ---------------------------------------------------------------------------
  // Replay timer
  // ---------------------------------------------------------------------------
  // The expiry compare is registered, so a new i_replay_timeout applies one
  // clock later. The replay after a retrain clears the timer in its first
  // clock back, which also keeps an expiry out of that clock.
  assign timer_armed  = active && (outstanding_r != '0);
  assign timer_near   = timer_armed && timer_due_r && !retrain_exit;
  assign timer_expiry = timer_near && !far_ack_advance;
  assign head_replay  = timer_expiry || run_queued_head || retrain_replay;
  assign timer_clear  = !timer_armed || far_ack_advance || head_replay;

  assign timer_count = (timer_r != '1) ? (timer_r + 1'b1) : timer_r;
  assign timer_nxt   = timer_clear ? '0 : timer_count;

  // The compare is made on the count alone, so a head replay found late in
  // the clock only selects the result
  assign timer_due_nxt = timer_clear ? (i_replay_timeout == '0) : (timer_count >= i_replay_timeout);

  // One timer replay stays due until its flit is sent, and is dropped when
  // nothing is outstanding by then
  assign timer_pending_nxt = active
                          && ((timer_pending_r && !timer_sent && (outstanding_r != '0))
                              || timer_expiry);

  always_comb begin
    progress_nxt = progress_r || far_ack_advance;
    if (head_replay) begin
      progress_nxt = 1'b0;
    end
    if (!active) begin
      progress_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r         <= '0;
      timer_due_r     <= 1'b0;
      timer_pending_r <= 1'b0;
      progress_r      <= 1'b1;
    end else begin
      timer_r         <= timer_nxt;
      timer_due_r     <= timer_due_nxt;
      timer_pending_r <= timer_pending_nxt;
      progress_r      <= progress_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay reads
  // ---------------------------------------------------------------------------
  // While a replay is due the row of the next replay flit is read in every
  // clock, so the row sent at a tick is the one chosen in the clock before
  // it, with the window of that clock. The row sent in a tick clock is left
  // out of that clock's choice. No new data flit is taken while a replay is
  // due, so the port is free for the reads.
  //
  // The timer row is read on the registered expiry compare. When an
  // acknowledge in the same clock stops the expiry, the row is read but not
  // loaded.
  assign send        = i_tick && active;
  assign send_replay = send && loaded_r;
  assign timer_sent  = send_replay && loaded_timer_r;
  assign run_sent    = send_replay && !loaded_timer_r;

  assign read_timer = active && (outstanding_r != '0)
                   && ((timer_pending_r && !timer_sent) || timer_near);
  assign read_run   = active && !read_timer && run_live;
  assign retry_read = read_timer || read_run;
  assign read_seq   = read_timer ? oldest_r : run_seq;
  assign loaded_nxt = read_run || (read_timer && ((timer_pending_r && !timer_sent) || timer_expiry));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= 1'b0;
    end else begin
      loaded_r <= loaded_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retry_read) begin
      loaded_seq_r   <= read_seq;
      loaded_after_r <= read_seq + 1'b1;
      loaded_timer_r <= read_timer;
      loaded_last_r  <= run_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Flit selection
  // ---------------------------------------------------------------------------
  // The ready is registered from the next state: no replay loaded, due or
  // queued, no timer expiry near, and window room. An acknowledge that frees
  // entries leaves room, so in the clock itself only its compares remain.
  assign clear_nxt = !loaded_nxt && !timer_pending_nxt && !run_busy_nxt
                  && !((outstanding_nxt != '0) && timer_due_nxt);
  assign ready_nxt = clear_nxt && (outstanding_nxt < WINDOW_FULL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b1;
      ready_r <= 1'b1;
    end else begin
      clear_r <= clear_nxt;
      ready_r <= ready_nxt;
    end
  end

  assign o_pay_ready = send && (ready_r || (far_ack_advance && clear_r));
  assign take        = o_pay_ready && i_pay_valid;
  assign o_nak_take  = send && i_nak_valid;

  // The offered payload is loaded whether or not it is taken, and an idle
  // flit has it cleared as the header stage loads
  assign seq_nxt = send_replay ? loaded_seq_r : next_seq_r;

  always_comb begin
    ext_nxt           = '0;
    ext_nxt.seq_msb   = seq_nxt[FEC_SEQ_W-1];
    ext_nxt.ack_msb   = i_local_ack[FEC_SEQ_W-1];
    ext_nxt.nak_valid = i_nak_valid;
    if (i_nak_valid) begin
      ext_nxt.nak = i_nak;
    end

    hdr_nxt            = '0;
    hdr_nxt.seq        = seq_nxt[SEQ_W-1:0];
    hdr_nxt.ack        = i_local_ack[SEQ_W-1:0];
    hdr_nxt.freed      = i_local_freed;
    hdr_nxt.slot_count = i_pay.slot_count;
    hdr_nxt.slot_map   = i_pay.slot_map;
    slots_nxt          = i_pay.slots;
    if (send_replay) begin
      hdr_nxt.slot_count = retry_rdata.slot_count;
      hdr_nxt.slot_map   = retry_rdata.slot_map;
      slots_nxt          = retry_rdata.slots;
    end

    // Slot 13 carries the extension and zero parity, its map entry zero
    hdr_nxt.slot_map[EXT_SLOT] = '0;
    slots_nxt[EXT_SLOT]        = SLOT_W'(ext_nxt);

    flit_nxt = flit_build(hdr_nxt, slots_nxt, '0);
  end

  // ---------------------------------------------------------------------------
  // Header stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= 1'b0;
    end else begin
      hdr_valid_r <= send;
    end
  end

  // Idle flit payload cleared on the load, so that o_cover leaves from the
  // register. The take reaches the payload bits late in the clock.
  assign hdr_data = send_replay || take;

  always_ff @(posedge i_clk) begin
    if (send) begin
      hdr_flit_r <= flit_crc_cover(flit_nxt) & ~(hdr_data ? '0 : PAYLOAD_COVER);
    end
  end

  assign hdr_cover = hdr_flit_r;

  assign o_cover_valid = hdr_valid_r;
  assign o_cover       = hdr_cover;

  // ---------------------------------------------------------------------------
  // Retry buffer
  // ---------------------------------------------------------------------------
  // A new flit is written in the clock it is taken. A replay row is read in a
  // clock without a take, and the read data holds it until its tick.
  assign retry_ce   = take || retry_read;
  assign retry_we   = take;
  assign retry_addr = take ? next_seq_r[RETRY_ADDR_W-1:0] : read_seq[RETRY_ADDR_W-1:0];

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
  // A flit that has entered the CRC stages always leaves them, because the
  // encoder needs its flit exactly three clocks after the covered bits. The
  // lanes stay in data mode long enough after a retrain starts to send it,
  // and the replay after the retrain sends it again.
  snz_crc32 u_crc (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (hdr_valid_r),
    .i_data  (hdr_cover),
    .o_valid (crc_valid),
    .o_crc   (crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe2_valid_r <= 1'b0;
      pipe3_valid_r <= 1'b0;
      pipe4_valid_r <= 1'b0;
    end else begin
      pipe2_valid_r <= hdr_valid_r;
      pipe3_valid_r <= pipe2_valid_r;
      pipe4_valid_r <= pipe3_valid_r;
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
  // A timer expiry and a head run in one clock are one head replay, counted
  // twice in REPLAYS
  always_comb begin
    event_nxt              = '0;
    event_nxt.data_flit    = take;
    event_nxt.replay_start = head_replay;
    event_nxt.timer_expiry = timer_expiry;
    event_nxt.no_progress  = head_replay && !retrain_replay && !progress_r && !far_ack_advance;

    fec_event_nxt               = '0;
    fec_event_nxt.replays       = 2'(timer_expiry) + 2'(run_queued) + 2'(retrain_replay);
    fec_event_nxt.nak_received  = far_run;
    fec_event_nxt.nak_dropped   = run_dropped;
    fec_event_nxt.nak_sent      = o_nak_take;
    fec_event_nxt.flit_replayed = send_replay;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r     <= '0;
      fec_event_r <= '0;
    end else begin
      event_r     <= event_nxt;
      fec_event_r <= fec_event_nxt;
    end
  end

  assign o_event     = event_r;
  assign o_fec_event = fec_event_r;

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
  // Header and extension view of the output
  flit_hdr_t                 out_hdr;
  flit_ext_t                 out_ext;
  logic [FEC_SEQ_W-1:0]      out_seq;
  logic [3:0]                new_pipe_r;
  logic [3:0]                replay_pipe_r;
  logic [3:0][FEC_SEQ_W-1:0] seq_pipe_r;
  logic                      out_new;
  logic                      out_replay;
  logic                      out_seen_r;
  logic [FEC_SEQ_W-1:0]      out_last_r;
  logic [FEC_SEQ_W-1:0]      out_distance;
  logic [FEC_SEQ_W-1:0]      read_distance;

  // Number and first content of every retry buffer row
  logic [FEC_SEQ_W-1:0]      shadow_seq [RETRY_DEPTH];
  payload_t                  shadow_pay [RETRY_DEPTH];
  logic                      read_load_r;
  logic [FEC_SEQ_W-1:0]      read_seq_r;

  assign out_hdr       = flit_header(o_flit);
  assign out_ext       = o_flit[EXT_LSB+:EXT_W];
  assign out_seq       = {out_ext.seq_msb, out_hdr.seq};
  assign out_new       = new_pipe_r[3];
  assign out_replay    = replay_pipe_r[3];
  assign out_distance  = out_seq - oldest_r;
  assign read_distance = read_seq - oldest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_pipe_r    <= '0;
      replay_pipe_r <= '0;
    end else begin
      new_pipe_r    <= {new_pipe_r[2:0], take};
      replay_pipe_r <= {replay_pipe_r[2:0], send_replay};
    end
    seq_pipe_r <= {seq_pipe_r[2:0], seq_nxt};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      out_seen_r <= 1'b0;
      out_last_r <= '0;
    end else if (o_flit_valid && out_new) begin
      out_seen_r <= 1'b1;
      out_last_r <= out_seq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      shadow_seq[next_seq_r[RETRY_ADDR_W-1:0]] <= next_seq_r;
      shadow_pay[next_seq_r[RETRY_ADDR_W-1:0]] <= i_pay;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_load_r <= 1'b0;
    end else begin
      read_load_r <= retry_read && loaded_nxt;
    end
    if (retry_read) begin
      read_seq_r <= read_seq;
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

  // Window and queue
  snz_link_tx_fec_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= WINDOW_FULL);

  snz_link_tx_fec_window_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (outstanding_r == last_seq_r - far_ack_r) && (oldest_r == far_ack_r + 1'b1)
    && (next_seq_r == last_seq_r + 1'b1));

  snz_link_tx_fec_wraps_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_wraps_r == (last_seq_r < far_ack_r));

  snz_link_tx_fec_ack_taken_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    far_ack_taken == (i_link_up && i_far_valid && (far_outstanding <= outstanding_r)));

  snz_link_tx_fec_ack_advance_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    far_ack_advance == (far_ack_taken && (far_outstanding != outstanding_r)));

  snz_link_tx_fec_out_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_flit_valid && out_new |-> 32'(out_distance) < RETRY_DEPTH);

  snz_link_tx_fec_out_seq_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_flit_valid && out_new && out_seen_r |-> out_seq == out_last_r + 1'b1);

  snz_link_tx_fec_first_seq_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    out_of_reset[3] && o_flit_valid && out_new && !out_seen_r && $past(i_link_up, 4)
      |-> out_seq == SEQ_FIRST);

  // Retry buffer: one access per clock, and a replay row read only for a sent,
  // unacknowledged number, with the content it was first sent with
  snz_link_tx_fec_one_port_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(take && retry_read));

  snz_link_tx_fec_read_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retry_read && loaded_nxt |-> read_distance < outstanding_r);

  snz_link_tx_fec_read_row_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retry_read && loaded_nxt |-> shadow_seq[read_seq[RETRY_ADDR_W-1:0]] == read_seq);

  snz_link_tx_fec_loaded_row_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loaded_r |-> read_load_r);

  snz_link_tx_fec_loaded_seq_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loaded_r |-> read_seq_r == loaded_seq_r);

  snz_link_tx_fec_replay_content_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_replay |-> retry_rdata == shadow_pay[loaded_seq_r[RETRY_ADDR_W-1:0]]
                 && shadow_seq[loaded_seq_r[RETRY_ADDR_W-1:0]] == loaded_seq_r);

  snz_link_tx_fec_loaded_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loaded_r |-> !take);

  // Flit selection
  snz_link_tx_fec_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pay_ready |-> send && !loaded_r && !timer_pending_r && !run_live
                 && (outstanding_now < WINDOW_FULL));

  snz_link_tx_fec_pay_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_pay_valid && !o_pay_ready |=> i_pay_valid && $stable(i_pay));

  snz_link_tx_fec_pay_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (i_pay.slot_count != '0) && (i_pay.slot_count <= SLOT_CNT_W'(FEC_PAYLOAD_SLOTS))
          && (i_pay.slots[EXT_SLOT] == '0) && (i_pay.slot_map[EXT_SLOT] == '0));

  snz_link_tx_fec_timer_quiet_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !active || (outstanding_r == '0) |-> !timer_expiry && (timer_nxt == '0));

  snz_link_tx_fec_timer_due_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> timer_due_r == (timer_r >= $past(i_replay_timeout)));

  snz_link_tx_fec_retrain_quiet_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retrain |-> !o_pay_ready && !o_nak_take && !retry_read && !run_queued
               && !timer_pending_nxt && !loaded_nxt);

  snz_link_tx_fec_no_progress_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event.no_progress |-> o_event.replay_start);

  // Output flits
  snz_link_tx_fec_flit_per_tick_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[3] |-> o_flit_valid == $past(send, 4));

  snz_link_tx_fec_cover_lead_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[2] |-> o_flit_valid == $past(o_cover_valid, 3));

  snz_link_tx_fec_cover_same_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[2] && o_flit_valid |-> o_flit[CRC_COVER_W-1:0] == $past(o_cover, 3));

  snz_link_tx_fec_crc_lockstep_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flit_valid |-> crc_valid);

  snz_link_tx_fec_header_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[3] && o_flit_valid
    |-> {out_ext.ack_msb, out_hdr.ack} == $past(i_local_ack, 4)
        && out_hdr.freed == $past(i_local_freed, 4)
        && out_hdr.nak == 1'b0 && out_hdr.reserved == '0
        && out_hdr.slot_map[EXT_SLOT] == '0
        && out_seq == seq_pipe_r[3]);

  snz_link_tx_fec_extension_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[3] && o_flit_valid
    |-> out_ext.nak_valid == $past(i_nak_valid, 4)
        && out_ext.nak == ($past(i_nak_valid, 4) ? $past(i_nak, 4) : '0)
        && out_ext.reserved == '0
        && o_flit[PAR_LSB+:EXT_BYTES*8] == '0);

  snz_link_tx_fec_nak_take_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nak_take == (i_nak_valid && send));

  snz_link_tx_fec_idle_payload_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flit_valid && !out_new && !out_replay
      |-> (o_flit[CRC_COVER_W-1:0] & PAYLOAD_COVER) == '0);

  snz_link_tx_fec_replay_not_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_flit_valid && out_replay |-> out_hdr.slot_count != '0);

  snz_link_tx_fec_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_flit_valid, o_cover_valid, o_pay_ready, o_nak_take, o_event, o_fec_event})
    && (!o_flit_valid || !$isunknown(o_flit)) && (!o_cover_valid || !$isunknown(o_cover)));

  initial begin
    snz_link_tx_fec_depth_a :
    assert (RETRY_DEPTH >= 2 && RETRY_DEPTH <= SEQ_SPAN / 2
            && (1 << RETRY_ADDR_W) == RETRY_DEPTH);
  end
  // verilog_format: on
`endif

endmodule
