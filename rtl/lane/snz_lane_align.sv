// =============================================================================
// snz_lane_align.sv
// Word alignment and deskew FIFO of one lane
// =============================================================================

module snz_lane_align
  import snz_pkg::*;
  import snz_lane_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  input  logic [LANE_W-1:0]      i_word,

  // Control shared by every lane
  input  logic                   i_search,
  input  logic                   i_hold,
  input  logic                   i_check,
  input  logic                   i_measure,
  input  logic                   i_capture,
  input  logic [FIFO_PTR_W-1:0]  i_wr_ptr,

  // Status towards the deskew control
  output logic                   o_locked,
  output logic                   o_marker,
  output logic                   o_arrived,
  output logic                   o_overflow,

  // Deskewed word
  output logic [LANE_W-1:0]      o_word,
  output logic                   o_word_marker
);

  // ---------------------------------------------------------------------------
  // Two-word window, earliest bit lowest
  // ---------------------------------------------------------------------------
  logic [LANE_W-1:0]   prev_r;
  logic [WINDOW_W-1:0] window;

  always_ff @(posedge i_clk) begin
    prev_r <= i_word;
  end

  assign window = {i_word, prev_r};

  // ---------------------------------------------------------------------------
  // Marker candidate
  // ---------------------------------------------------------------------------
  // The marker is surrounded by zero words and has bits 0 and 31 set, so in
  // the alignment pattern its window is the one whose lowest set bit lies at
  // 1 to 32 and whose highest set bit is exactly 31 above it. The range
  // starts at 1 because a word that fills the newer half is taken in the
  // clock it completes. A candidate is only a guess, and the lock confirms it
  // one period later.
  // Lowest set bit of a byte, zero when none
  function automatic logic [2:0] first_of_byte(logic [7:0] bits);
    logic [2:0] index;
    index = '0;
    for (int i = 7; i >= 0; i--) begin
      if (bits[i]) begin
        index = 3'(i);
      end
    end
    return index;
  endfunction

  // Index of the lowest set bit, 64 when none
  function automatic logic [6:0] first_set(logic [WINDOW_W-1:0] bits);
    logic [7:0] byte_any;
    logic [2:0] byte_index;
    for (int b = 0; b < 8; b++) begin
      byte_any[b] = |bits[8*b+:8];
    end
    byte_index = first_of_byte(byte_any);
    if (byte_any == '0) begin
      return 7'd64;
    end
    return {1'b0, byte_index, first_of_byte(bits[8*byte_index+:8])};
  endfunction

  logic [WINDOW_W-1:0] window_rev;
  logic [6:0]          low_index;
  logic [6:0]          high_index;
  logic                candidate;

  always_comb begin
    for (int i = 0; i < WINDOW_W; i++) begin
      window_rev[i] = window[WINDOW_W-1-i];
    end
  end

  assign low_index  = first_set(window);
  assign high_index = first_set(window_rev);

  // The highest set bit is 63 - high_index, so its distance from the lowest
  // is 31 exactly when low_index + high_index is 32.
  assign candidate = (low_index != '0) && (low_index <= 7'd32) && (low_index + high_index == 7'd32);

  // ---------------------------------------------------------------------------
  // Aligned word
  // ---------------------------------------------------------------------------
  logic [OFFSET_W-1:0] offset_r;
  logic [LANE_W-1:0]   aligned;
  logic                aligned_marker;
  logic [LANE_W-1:0]   aligned_r;
  logic                aligned_marker_r;

  // offset_r holds the bit position of the word minus one
  assign aligned        = LANE_W'(window[WINDOW_W-1:1] >> offset_r);
  assign aligned_marker = (aligned == MARKER);

  always_ff @(posedge i_clk) begin
    aligned_r <= aligned;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aligned_marker_r <= 1'b0;
    end else begin
      aligned_marker_r <= aligned_marker;
    end
  end

  // ---------------------------------------------------------------------------
  // Word lock
  // ---------------------------------------------------------------------------
  // phase_r counts windows since the last marker window. A candidate sets it
  // to one, so the confirming marker must appear when it wraps to zero.
  lock_state_e        lock_r;
  logic [PHASE_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r   <= LOCK_SEARCH;
      offset_r <= '0;
      phase_r  <= '0;
    end else if (!i_hold) begin
      lock_r  <= LOCK_SEARCH;
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
      unique case (lock_r)
        LOCK_SEARCH: begin
          if (i_search && candidate) begin
            lock_r   <= LOCK_CONFIRM;
            offset_r <= OFFSET_W'(low_index - 1'b1);
            phase_r  <= PHASE_W'(1);
          end
        end
        LOCK_CONFIRM: begin
          if (phase_r == '0) begin
            lock_r <= aligned_marker ? LOCK_LOCKED : LOCK_SEARCH;
          end else if (aligned_marker) begin
            lock_r <= LOCK_SEARCH;
          end
        end
        LOCK_LOCKED: begin
          if (i_check && (phase_r == '0) && !aligned_marker) begin
            lock_r <= LOCK_SEARCH;
          end
        end
        default: begin
          lock_r <= LOCK_SEARCH;
        end
      endcase
    end
  end

  assign o_locked = (lock_r == LOCK_LOCKED);
  assign o_marker = aligned_marker_r;

  // ---------------------------------------------------------------------------
  // Skew measurement
  // ---------------------------------------------------------------------------
  // skew_r counts clocks since this lane's marker. When the last lane's marker
  // arrives, that count is the delay this lane needs.
  logic               seen_r;
  logic [DELAY_W-1:0] skew_r;
  logic               load_r;
  logic [DELAY_W-1:0] delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
      skew_r <= '0;
    end else begin
      if (!i_measure) begin
        seen_r <= 1'b0;
        skew_r <= '0;
      end else if (aligned_marker_r && !seen_r) begin
        seen_r <= 1'b1;
        skew_r <= DELAY_W'(1);
      end else if (seen_r && (skew_r != '1)) begin
        skew_r <= skew_r + 1'b1;
      end
    end
  end

  assign o_arrived  = seen_r || aligned_marker_r;
  assign o_overflow = seen_r && (skew_r > DELAY_W'(DESKEW_CLOCKS));

  // ---------------------------------------------------------------------------
  // Delay load
  // ---------------------------------------------------------------------------
  // The capture decision is registered here before it loads the delay,
  // because as one net it would fan out to the delay registers of every lane.
  // By the load the skew has counted one more clock, which is taken off.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r  <= 1'b0;
      delay_r <= '0;
    end else begin
      load_r <= i_capture;
      if (load_r) begin
        delay_r <= seen_r ? skew_r - 1'b1 : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Deskew FIFO
  // ---------------------------------------------------------------------------
  // Every lane writes one entry per clock at the shared pointer and reads
  // delay_r entries behind it, modulo the depth. A delay of zero bypasses the
  // FIFO, which keeps the last lane at the minimum latency.
  logic [LANE_W:0]           fifo_r [FIFO_DEPTH];
  logic [FIFO_PTR_W:0]       rd_diff;
  logic [FIFO_PTR_W-1:0]     rd_ptr;
  logic [LANE_W:0]           fifo_out;
  logic [LANE_W-1:0]         word_r;
  logic                      word_marker_r;

  always_ff @(posedge i_clk) begin
    fifo_r[i_wr_ptr] <= {aligned_marker_r, aligned_r};
  end

  assign rd_diff  = {1'b0, i_wr_ptr} - (FIFO_PTR_W + 1)'(delay_r);
  assign rd_ptr   = rd_diff[FIFO_PTR_W] ? FIFO_PTR_W'(rd_diff + (FIFO_PTR_W + 1)'(FIFO_DEPTH))
                                        : rd_diff[FIFO_PTR_W-1:0];
  assign fifo_out = (delay_r == '0) ? {aligned_marker_r, aligned_r} : fifo_r[rd_ptr];

  always_ff @(posedge i_clk) begin
    word_r <= fifo_out[LANE_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_marker_r <= 1'b0;
    end else begin
      word_marker_r <= fifo_out[LANE_W];
    end
  end

  assign o_word        = word_r;
  assign o_word_marker = word_marker_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_align_delay_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    delay_r <= DELAY_W'(DESKEW_CLOCKS));

  snz_align_lock_from_confirm: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && (lock_r == LOCK_LOCKED) && ($past(lock_r) != LOCK_LOCKED)
    |-> $past(lock_r) == LOCK_CONFIRM);
  // verilog_format: on
`endif

endmodule
