// =============================================================================
// snz_lane_rx.sv
// Receive alignment, deskew, inverse map and gearbox
// =============================================================================

module snz_lane_rx
  import snz_pkg::*;
  import snz_lane_pkg::*;
#(
  parameter int unsigned DATA_LANES  = 64,
  parameter int unsigned SPARE_LANES = 4,
  parameter int unsigned BEATS       = 1,
  parameter int unsigned PHYS_LANES  = DATA_LANES + SPARE_LANES
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,

  input  logic [PHYS_LANES-1:0][LANE_W-1:0]    i_lane,
  input  lane_mode_e                           i_mode,
  input  logic [PHYS_LANES-1:0]                i_fail_map,

  output logic                                 o_aligned,
  output logic                                 o_flit_valid,
  output logic [FLIT_W-1:0]                    o_flit
);

  // verilog_format: off (Verible does not align localparam values)
  localparam int unsigned BEAT_W     = DATA_LANES * LANE_W;
  localparam int unsigned BEAT_SEL_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Receive lane map
  // ---------------------------------------------------------------------------
  logic [PHYS_LANES-1:0][SPARE_LANES:0] map_sel;
  logic [DATA_LANES-1:0][SPARE_LANES:0] sel_r;
  logic [PHYS_LANES-1:0]                used_r;

  snz_lane_shift #(
    .DATA_LANES  (DATA_LANES),
    .SPARE_LANES (SPARE_LANES),
    .PHYS_LANES  (PHYS_LANES)
  ) u_shift (
    .i_fail_map (i_fail_map),
    .o_phys_sel (map_sel)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r  <= '0;
      used_r <= '0;
    end else if (i_mode != LANE_DATA) begin
      for (int i = 0; i < DATA_LANES; i++) begin
        for (int s = 0; s <= SPARE_LANES; s++) begin
          sel_r[i][s] <= map_sel[i+s][s];
        end
      end
      for (int p = 0; p < PHYS_LANES; p++) begin
        used_r[p] <= |map_sel[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-lane alignment
  // ---------------------------------------------------------------------------
  deskew_state_e                     deskew_r;
  logic [FIFO_PTR_W-1:0]             wr_ptr_r;
  logic                              search;
  logic                              hold;
  logic                              check;
  logic                              measure;
  logic                              capture;
  logic [PHYS_LANES-1:0]             locked;
  logic [PHYS_LANES-1:0]             marker;
  logic [PHYS_LANES-1:0]             arrived;
  logic [PHYS_LANES-1:0]             overflow;
  logic [PHYS_LANES-1:0][LANE_W-1:0] word;
  logic [PHYS_LANES-1:0]             word_marker;

  assign search  = (i_mode == LANE_ALIGN);
  assign hold    = (i_mode == LANE_ALIGN) || (i_mode == LANE_DATA);
  assign check   = search && (deskew_r != DESKEW_DONE);
  assign measure = (deskew_r == DESKEW_MEASURE);

  for (genvar p = 0; p < PHYS_LANES; p++) begin : g_lane
    snz_lane_align u_align (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_word        (i_lane[p]),
      .i_search      (search),
      .i_hold        (hold),
      .i_check       (check),
      .i_measure     (measure),
      .i_capture     (capture),
      .i_wr_ptr      (wr_ptr_r),
      .o_locked      (locked[p]),
      .o_marker      (marker[p]),
      .o_arrived     (arrived[p]),
      .o_overflow    (overflow[p]),
      .o_word        (word[p]),
      .o_word_marker (word_marker[p])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
    end else if (wr_ptr_r == FIFO_PTR_W'(FIFO_DEPTH - 1)) begin
      wr_ptr_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane summaries
  // ---------------------------------------------------------------------------
  logic all_locked;
  logic any_marker;
  logic all_arrived;
  logic any_overflow;
  logic all_word_marker;
  logic any_word_marker;

  assign all_locked      = &(locked | ~used_r);
  assign any_marker      = |(marker & used_r);
  assign all_arrived     = &(arrived | ~used_r);
  assign any_overflow    = |(overflow & used_r);
  assign all_word_marker = &(word_marker | ~used_r);
  assign any_word_marker = |(word_marker & used_r);

  // ---------------------------------------------------------------------------
  // Deskew control
  // ---------------------------------------------------------------------------
  // Measurement starts only after a quiet gap in the markers, so it always
  // begins ahead of the first marker of a period.
  localparam int unsigned QUIET_W = $clog2(QUIET_CLOCKS + 1);

  logic [QUIET_W-1:0] quiet_r;
  logic               quiet;
  logic               capture_r;

  assign quiet   = (quiet_r == QUIET_W'(QUIET_CLOCKS));
  assign capture = measure && all_locked && !any_overflow && all_arrived;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= '0;
    end else if (any_marker) begin
      quiet_r <= '0;
    end else if (!quiet) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  // Settle check skips two clocks of old delays after a capture
  logic loaded_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r <= 1'b0;
      loaded_r  <= 1'b0;
    end else begin
      capture_r <= capture;
      loaded_r  <= capture_r;
    end
  end

  deskew_state_e deskew_nxt;
  logic          aligned_r;

  always_comb begin
    deskew_nxt = deskew_r;
    if (!hold) begin
      deskew_nxt = DESKEW_WAIT;
    end else begin
      unique case (deskew_r)
        DESKEW_WAIT: begin
          if (search && all_locked && quiet) begin
            deskew_nxt = DESKEW_MEASURE;
          end
        end
        DESKEW_MEASURE: begin
          if (!all_locked || any_overflow) begin
            deskew_nxt = DESKEW_WAIT;
          end else if (all_arrived) begin
            deskew_nxt = DESKEW_SETTLE;
          end
        end
        DESKEW_SETTLE: begin
          if (!all_locked) begin
            deskew_nxt = DESKEW_WAIT;
          end else if (!capture_r && !loaded_r && any_word_marker) begin
            deskew_nxt = all_word_marker ? DESKEW_DONE : DESKEW_WAIT;
          end
        end
        DESKEW_DONE: begin
        end
        default: begin
          deskew_nxt = DESKEW_WAIT;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deskew_r  <= DESKEW_WAIT;
      aligned_r <= 1'b0;
    end else begin
      deskew_r  <= deskew_nxt;
      aligned_r <= (deskew_nxt == DESKEW_DONE);
    end
  end

  assign o_aligned = aligned_r;

  // ---------------------------------------------------------------------------
  // Beat phase
  // ---------------------------------------------------------------------------
  // Counts the phase of the deskewed words. Markers reset it only in the
  // alignment pattern, because flit data may look like a marker.
  logic [BEAT_SEL_W-1:0] beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (search && all_word_marker && any_word_marker) begin
      beat_r <= BEAT_SEL_W'(1);
    end else begin
      beat_r <= beat_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Inverse map and gearbox
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] beat_word;
  logic              flit_valid_r;
  logic [FLIT_W-1:0] flit_r;
  logic              data_mode;

  always_comb begin
    for (int i = 0; i < DATA_LANES; i++) begin
      beat_word[i*LANE_W+:LANE_W] = '0;
      for (int s = 0; s <= SPARE_LANES; s++) begin
        beat_word[i*LANE_W+:LANE_W] = beat_word[i*LANE_W+:LANE_W]
                                    | ({LANE_W{sel_r[i][s]}} & word[i+s]);
      end
    end
  end

  assign data_mode = (i_mode == LANE_DATA) && o_aligned;

  if (BEATS == 1) begin : g_one_beat
    always_ff @(posedge i_clk) begin
      flit_r <= beat_word;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flit_valid_r <= 1'b0;
      end else begin
        flit_valid_r <= data_mode;
      end
    end
  end else begin : g_gearbox
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < BEATS; k++) begin
        if (beat_r == BEAT_SEL_W'(k)) begin
          flit_r[k*BEAT_W+:BEAT_W] <= beat_word;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flit_valid_r <= 1'b0;
      end else begin
        flit_valid_r <= data_mode && (beat_r == BEAT_SEL_W'(BEATS - 1));
      end
    end
  end

  assign o_flit_valid = flit_valid_r;
  assign o_flit       = flit_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_rx_capture_in_measure: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture |-> measure && all_locked);

  snz_rx_aligned_locked: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aligned && (i_mode == LANE_ALIGN) |-> all_locked);

  snz_rx_valid_in_data: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && o_flit_valid |-> $past(i_mode == LANE_DATA));

  if (BEATS > 1) begin : g_sva_beats
    snz_rx_valid_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flit_valid |=> !o_flit_valid [* (BEATS - 1)]);
  end

  for (genvar i = 0; i < DATA_LANES; i++) begin : g_sva_sel
    snz_rx_sel_onehot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(sel_r[i]));
    // verilog_format: on
  end
`endif

endmodule
