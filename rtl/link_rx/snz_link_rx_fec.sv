// =============================================================================
// snz_link_rx_fec.sv
// Receive link layer with selective replay
// =============================================================================

module snz_link_rx_fec
  import snz_pkg::*;
  import snz_fec_pkg::*;
  import snz_link_rx_fec_pkg::*;
#(
  parameter int unsigned RETRY_DEPTH = 256
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  // Link state and configuration
  input  logic                                 i_link_up,
  input  logic                                 i_link_active,
  input  logic                                 i_retrain,
  input  logic [15:0]                          i_nak_timeout,
  input  logic [15:0]                          i_bad_threshold,

  // Corrected flits from the decoder
  input  logic                                 i_flit_valid,
  input  logic [FLIT_W-1:0]                    i_flit,
  input  logic [CODEWORDS-1:0]                 i_corrected,
  input  logic [CODEWORDS-1:0]                 i_uncorrectable,
  input  logic [CODEWORDS-1:0][SYMBOL_W-1:0]   i_lane,

  // Delivered data flits towards the unpacker
  output logic                                 o_acc_valid,
  output payload_t                             o_acc,

  // Local receive state for the transmit header
  output logic [FEC_SEQ_W-1:0]                 o_local_ack,
  output logic                                 o_nak_valid,
  output nak_run_t                             o_nak,
  input  logic                                 i_nak_take,

  // Far receive side state from good flits
  output logic                                 o_far_valid,
  output fec_far_info_t                        o_far,

  // Status
  output rx_event_t                            o_event,
  output fec_rx_event_t                        o_fec_event,
  output logic                                 o_synced,
  output logic                                 o_bad_run
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned RUN_W  = 16;
  localparam int unsigned ADDR_W = $clog2(RETRY_DEPTH);
  localparam int unsigned HELD_W = $bits(held_entry_t);
  // verilog_format: on

  localparam logic [FEC_SEQ_W-1:0] ACK_NONE = '1;

  // The small build's window is what tells its four-clock flit cycle apart
  localparam bit IS_SMALL = RETRY_DEPTH == cfg_fec_retry_depth(1'b1);
  localparam int unsigned FLIT_CLOCKS = cfg_beats(IS_SMALL);
  localparam int unsigned PHASE_W = (FLIT_CLOCKS > 1) ? $clog2(FLIT_CLOCKS) : 1;
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(FLIT_CLOCKS - 1);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  // CRC stages
  logic                                in_valid;
  logic                                pipe1_valid_r;
  logic                                pipe2_valid_r;
  logic [FLIT_W-1:0]                   pipe1_flit_r;
  logic [FLIT_W-1:0]                   pipe2_flit_r;
  logic [FLIT_W-1:0]                   pipe3_flit_r;
  logic [CODEWORDS-1:0]                pipe1_corrected_r;
  logic [CODEWORDS-1:0]                pipe2_corrected_r;
  logic [CODEWORDS-1:0]                pipe3_corrected_r;
  logic [CODEWORDS-1:0]                pipe1_uncorrectable_r;
  logic [CODEWORDS-1:0]                pipe2_uncorrectable_r;
  logic [CODEWORDS-1:0]                pipe3_uncorrectable_r;
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]  pipe1_lane_r;
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]  pipe2_lane_r;
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]  pipe3_lane_r;
  logic                                crc_valid;
  logic [CRC_W-1:0]                    crc;

  // Sequence stage
  // The NAK bit, the reserved bits and slot map entry 13 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  flit_hdr_t                           rx_hdr;
  flit_ext_t                           rx_ext;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                check;
  logic                                crc_good;
  logic                                uncorrectable;
  logic                                good;
  logic                                bad;
  logic                                counted;
  logic                                is_data;
  logic                                count_ok;
  logic                                window_valid;
  logic [FEC_SEQ_W-1:0]                rx_seq;
  logic                                crc_error;
  logic                                fatal;
  logic [FEC_PAYLOAD_SLOTS-1:0][SLOT_W-1:0] rx_slots;
  payload_t                            rx_payload;
  fec_far_info_t                       rx_far;
  logic                                synced_r;
  logic                                synced_nxt;

  // Window
  logic                                slot;
  logic [PHASE_W-1:0]                  phase_r;
  logic [PHASE_W-1:0]                  phase_nxt;
  logic                                deliver;
  logic                                deliver_held;
  logic                                duplicate;
  logic                                run_found;
  logic                                buffer_write;
  logic [ADDR_W-1:0]                   buffer_write_addr;
  logic                                buffer_read;
  logic [ADDR_W-1:0]                   buffer_read_addr;
  held_entry_t                         buffer_rdata;

  // Delivery stage
  logic                                deliver_r;
  logic                                deliver_held_r;
  payload_t                            arriving_r;
  logic                                acc_valid_nxt;
  payload_t                            acc_nxt;
  logic                                acc_valid_r;
  payload_t                            acc_r;
  logic [FEC_SEQ_W-1:0]                ack_r;
  logic [FEC_SEQ_W-1:0]                ack_nxt;

  // Bad-flit run
  logic                                run_watch;
  logic                                run_reach;
  logic                                bad_run;
  logic [RUN_W-1:0]                    bad_count_r;
  logic [RUN_W-1:0]                    bad_count_nxt;
  logic                                run_reported_r;
  logic                                run_reported_nxt;

  // Outputs
  logic                                far_valid_r;
  fec_far_info_t                       far_r;
  rx_event_t                           event_nxt;
  rx_event_t                           event_r;
  fec_rx_event_t                       fec_event_nxt;
  fec_rx_event_t                       fec_event_r;
  logic                                bad_run_r;

  // ---------------------------------------------------------------------------
  // CRC stages
  // ---------------------------------------------------------------------------
  // The codeword outcomes travel beside the CRC stages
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
      pipe1_flit_r          <= i_flit;
      pipe1_corrected_r     <= i_corrected;
      pipe1_uncorrectable_r <= i_uncorrectable;
      pipe1_lane_r          <= i_lane;
    end
    if (pipe1_valid_r) begin
      pipe2_flit_r          <= pipe1_flit_r;
      pipe2_corrected_r     <= pipe1_corrected_r;
      pipe2_uncorrectable_r <= pipe1_uncorrectable_r;
      pipe2_lane_r          <= pipe1_lane_r;
    end
    if (pipe2_valid_r) begin
      pipe3_flit_r          <= pipe2_flit_r;
      pipe3_corrected_r     <= pipe2_corrected_r;
      pipe3_uncorrectable_r <= pipe2_uncorrectable_r;
      pipe3_lane_r          <= pipe2_lane_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence stage
  // ---------------------------------------------------------------------------
  // Flits still in the CRC stages when the link drops are discarded here. A
  // flit is bad with an uncorrectable codeword or a CRC that fails after
  // correction.
  assign rx_hdr = flit_header(pipe3_flit_r);
  assign rx_ext = pipe3_flit_r[EXT_LSB+:EXT_W];
  assign rx_seq = {rx_ext.seq_msb, rx_hdr.seq};

  assign check         = crc_valid && i_link_up;
  assign crc_good      = crc == flit_crc(pipe3_flit_r);
  assign uncorrectable = |pipe3_uncorrectable_r;
  assign good          = check && crc_good && !uncorrectable;
  assign bad           = check && !good;

  assign is_data      = rx_hdr.slot_count != '0;
  assign count_ok     = rx_hdr.slot_count <= SLOT_CNT_W'(FEC_PAYLOAD_SLOTS);
  assign fatal        = good && !count_ok;
  assign window_valid = good && count_ok;

  // Bad flits before the first good one are alignment debris, not errors
  assign counted   = check && (synced_r || good);
  assign crc_error = bad && synced_r;

  assign rx_slots = pipe3_flit_r[SLOT_W+:FEC_PAYLOAD_SLOTS*SLOT_W];

  always_comb begin
    rx_payload                                 = '0;
    rx_payload.slot_count                      = rx_hdr.slot_count;
    rx_payload.slot_map[FEC_PAYLOAD_SLOTS-1:0] = rx_hdr.slot_map[FEC_PAYLOAD_SLOTS-1:0];
    rx_payload.slots[FEC_PAYLOAD_SLOTS-1:0]    = rx_slots;
  end

  always_comb begin
    rx_far           = '0;
    rx_far.ack       = {rx_ext.ack_msb, rx_hdr.ack};
    rx_far.nak_valid = rx_ext.nak_valid;
    rx_far.freed     = rx_hdr.freed;
    if (rx_ext.nak_valid) begin
      rx_far.nak = rx_ext.nak;
    end
  end

  // The lanes realign during retrain, so the first-good-flit rule starts
  // again when the link returns to ACTIVE.
  always_comb begin
    synced_nxt = synced_r || good;
    if (i_retrain || !i_link_up) begin
      synced_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r <= 1'b0;
    end else begin
      synced_r <= synced_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // Held flits drain at one per flit cycle. The flit cycle follows the
  // arriving flits and runs on alone while none arrive, as during a retrain.
  assign slot      = crc_valid || (phase_r == PHASE_LAST);
  assign phase_nxt = slot ? '0 : phase_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_nxt;
    end
  end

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
    .i_slot         (slot),
    .i_valid        (window_valid),
    .i_data         (is_data),
    .i_seq          (rx_seq),
    .o_deliver      (deliver),
    .o_deliver_held (deliver_held),
    .o_duplicate    (duplicate),
    .o_run_found    (run_found),
    .o_write        (buffer_write),
    .o_write_addr   (buffer_write_addr),
    .o_read         (buffer_read),
    .o_read_addr    (buffer_read_addr),
    .o_nak_valid    (o_nak_valid),
    .o_nak          (o_nak),
    .i_nak_take     (i_nak_take)
  );

  snz_ram_2p #(
    .DEPTH  (RETRY_DEPTH),
    .WIDTH  (HELD_W),
    .ADDR_W (ADDR_W)
  ) u_buffer (
    .i_clk   (i_clk),
    .i_we    (buffer_write),
    .i_waddr (buffer_write_addr),
    .i_wdata (held_pack(rx_payload)),
    .i_re    (buffer_read),
    .i_raddr (buffer_read_addr),
    .o_rdata (buffer_rdata)
  );

  // ---------------------------------------------------------------------------
  // Delivery stage
  // ---------------------------------------------------------------------------
  // The held flit of e was read in the window stage, so its data meets the
  // arriving flit here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deliver_r      <= 1'b0;
      deliver_held_r <= 1'b0;
    end else begin
      deliver_r      <= deliver && i_link_up;
      deliver_held_r <= deliver_held && i_link_up;
    end
  end

  always_ff @(posedge i_clk) begin
    if (crc_valid) begin
      arriving_r <= rx_payload;
    end
  end

  assign acc_valid_nxt = deliver_r && i_link_up;
  assign acc_nxt       = deliver_held_r ? held_unpack(buffer_rdata) : arriving_r;

  always_comb begin
    ack_nxt = ack_r;
    if (acc_valid_nxt) begin
      ack_nxt = ack_r + 1'b1;
    end
    if (!i_link_up) begin
      ack_nxt = ACK_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
      ack_r       <= ACK_NONE;
    end else begin
      acc_valid_r <= acc_valid_nxt;
      ack_r       <= ack_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (deliver_r) begin
      acc_r <= acc_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Bad-flit run
  // ---------------------------------------------------------------------------
  // Counts the bad flits that raise crc_error, as in CRC mode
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
    event_nxt.seq_error = run_found;
    event_nxt.duplicate = duplicate;
    event_nxt.fatal     = fatal;
  end

  always_comb begin
    fec_event_nxt                      = '0;
    fec_event_nxt.counted              = counted;
    fec_event_nxt.corrected_flit       = counted && good && (|pipe3_corrected_r);
    fec_event_nxt.uncorrectable_flit   = counted && uncorrectable;
    fec_event_nxt.bad_after_correction = counted && !uncorrectable && !crc_good;
    for (int c = 0; c < CODEWORDS; c++) begin
      if (counted && pipe3_corrected_r[c]) begin
        fec_event_nxt.symbol_valid[c] = 1'b1;
        fec_event_nxt.symbol_lane[c]  = pipe3_lane_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      far_valid_r <= 1'b0;
      event_r     <= '0;
      fec_event_r <= '0;
      bad_run_r   <= 1'b0;
    end else begin
      far_valid_r <= good;
      event_r     <= event_nxt;
      fec_event_r <= fec_event_nxt;
      bad_run_r   <= bad_run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (crc_valid) begin
      far_r <= rx_far;
    end
  end

  assign o_acc_valid = acc_valid_r;
  assign o_acc       = acc_r;
  assign o_local_ack = ack_r;
  assign o_far_valid = far_valid_r;
  assign o_far       = far_r;
  assign o_event     = event_r;
  assign o_fec_event = fec_event_r;
  assign o_synced    = synced_r;
  assign o_bad_run   = bad_run_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Clocks out of reset, for checks that look back
  logic [4:0] out_of_reset;

  snz_out_of_reset #(
    .DEPTH(5)
  ) u_out_of_reset (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .o_out_of_reset (out_of_reset)
  );

  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_link_rx_fec_acc_in_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] && o_acc_valid |-> o_local_ack == $past(o_local_ack) + 1'b1);

  snz_link_rx_fec_ack_steady_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] && !o_acc_valid && $past(i_link_up) |-> $stable(o_local_ack));

  snz_link_rx_fec_ack_link_down_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] && !$past(i_link_up) |-> (o_local_ack == ACK_NONE) && !o_acc_valid);

  snz_link_rx_fec_acc_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc_valid |-> (o_acc.slot_count != '0)
                 && (o_acc.slot_count <= SLOT_CNT_W'(FEC_PAYLOAD_SLOTS)));

  snz_link_rx_fec_acc_slot13_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc_valid |-> (o_acc.slots[PAYLOAD_SLOTS-1] == '0)
                 && (o_acc.slot_map[PAYLOAD_SLOTS-1] == '0));

  snz_link_rx_fec_acc_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[4] && o_acc_valid && !$past(deliver_held_r)
      |-> $past(i_flit_valid && i_link_up, 5));

  snz_link_rx_fec_far_latency_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[3] && o_far_valid |-> $past(i_flit_valid && i_link_up, 4));

  snz_link_rx_fec_one_outcome_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({window_valid, bad, fatal}));

  snz_link_rx_fec_error_counted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    crc_error |-> counted);

  snz_link_rx_fec_crc_lockstep_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_of_reset[0] |-> crc_valid == $past(pipe2_valid_r));

  snz_link_rx_fec_run_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    crc_error && run_watch && (bad_count_r != '1) |=> (bad_count_r == $past(bad_count_r) + 1'b1));

  snz_link_rx_fec_run_good_clear_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    good |=> (bad_count_r == '0) && !run_reported_r);

  snz_link_rx_fec_run_active_only_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !run_watch |=> (bad_count_r == '0) && !run_reported_r && !o_bad_run);

  snz_link_rx_fec_run_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_reported_r |-> !bad_run);

  snz_link_rx_fec_run_due_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    crc_error && run_watch && !run_reported_r && (i_bad_threshold != '0)
    && (32'(bad_count_r) + 1 >= 32'(i_bad_threshold)) |=> o_bad_run);

  snz_link_rx_fec_run_synced_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bad_count_r != '0) |-> synced_r);

  snz_link_rx_fec_events_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event.crc_error == (o_fec_event.uncorrectable_flit || o_fec_event.bad_after_correction));

  snz_link_rx_fec_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown({o_acc_valid, o_far_valid, o_local_ack, o_nak_valid, o_nak, o_event,
                 o_fec_event, o_synced, o_bad_run}));
  // verilog_format: on
`endif

endmodule
