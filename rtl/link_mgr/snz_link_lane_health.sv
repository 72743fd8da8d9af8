// =============================================================================
// snz_link_lane_health.sv
// Lane correction scores and lane correction runs
// =============================================================================

module snz_link_lane_health
  import snz_fec_pkg::CODEWORDS;
  import snz_fec_pkg::SYMBOL_W;
  import snz_fec_pkg::SCORE_W;
  import snz_fec_pkg::SCORE_RISE;
  import snz_fec_pkg::fec_rx_event_t;
#(
  parameter int unsigned LANES = 64
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_active,
  input  logic [SCORE_W-1:0]    i_threshold,
  input  fec_rx_event_t         i_event,
  output logic                  o_run
);

  // verilog_format: off (Verible does not align localparam values)
  localparam logic [SCORE_W-1:0] RISE      = SCORE_W'(SCORE_RISE);
  localparam logic [SCORE_W-1:0] SCORE_MAX = '1;
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Event capture and threshold
  // ---------------------------------------------------------------------------
  // The threshold is also kept less the rise, so that each score is compared
  // from its own flop while it is updated.
  logic                                counted_r;
  logic [CODEWORDS-1:0]                symbol_valid_r;
  logic [CODEWORDS-1:0][SYMBOL_W-1:0]  symbol_lane_r;
  logic [SCORE_W-1:0]                  threshold_r;
  logic [SCORE_W-1:0]                  threshold_rise_r;
  logic                                enabled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counted_r        <= 1'b0;
      symbol_valid_r   <= '0;
      symbol_lane_r    <= '0;
      threshold_r      <= '0;
      threshold_rise_r <= '0;
      enabled_r        <= 1'b0;
    end else begin
      counted_r        <= i_event.counted;
      symbol_valid_r   <= i_event.counted ? i_event.symbol_valid : '0;
      symbol_lane_r    <= i_event.symbol_lane;
      threshold_r      <= i_threshold;
      threshold_rise_r <= (i_threshold > RISE) ? i_threshold - RISE : '0;
      enabled_r        <= (i_threshold != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Corrected lanes of the flit
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] lane_hit;

  always_comb begin
    lane_hit = '0;
    for (int c = 0; c < CODEWORDS; c++) begin
      for (int l = 0; l < LANES; l++) begin
        if (symbol_valid_r[c] && (symbol_lane_r[c] == SYMBOL_W'(l))) begin
          lane_hit[l] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scores
  // ---------------------------------------------------------------------------
  // at_threshold_r marks the lanes that the last counted flit left at the
  // threshold or above, and run_end the lanes whose score returns to zero.
  logic [LANES-1:0][SCORE_W-1:0] score_r;
  logic [LANES-1:0][SCORE_W-1:0] score_nxt;
  logic [LANES-1:0]              at_threshold_r;
  logic [LANES-1:0]              at_threshold_nxt;
  logic [LANES-1:0]              run_end;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      score_nxt[l]        = score_r[l];
      at_threshold_nxt[l] = 1'b0;
      run_end[l]          = !i_active;
      if (!i_active) begin
        score_nxt[l] = '0;
      end else if (counted_r && lane_hit[l]) begin
        score_nxt[l]        = (score_r[l] > SCORE_MAX - RISE) ? SCORE_MAX : score_r[l] + RISE;
        at_threshold_nxt[l] = enabled_r && (score_r[l] >= threshold_rise_r);
      end else if (counted_r) begin
        score_nxt[l]        = (score_r[l] != '0) ? score_r[l] - 1'b1 : '0;
        at_threshold_nxt[l] = enabled_r && (score_r[l] > threshold_r);
        run_end[l]          = (score_r[l] <= SCORE_W'(1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      score_r        <= '0;
      at_threshold_r <= '0;
    end else begin
      score_r        <= score_nxt;
      at_threshold_r <= at_threshold_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  // The report is registered a clock after the scores, to keep the threshold
  // compare and the OR over every lane in separate clocks. A run that ends in
  // the clock of the report is cleared, because its flit came later.
  logic [LANES-1:0] reported_r;
  logic [LANES-1:0] reach;
  logic             run_r;

  assign reach = at_threshold_r & ~reported_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reported_r <= '0;
      run_r      <= 1'b0;
    end else begin
      reported_r <= (reported_r | reach) & ~run_end;
      run_r      <= (reach != '0);
    end
  end

  assign o_run = run_r;

  // Flit outcomes are counted by the registers only
  logic unused_outcome;

  assign unused_outcome = ^{i_event.corrected_flit, i_event.uncorrectable_flit,
                            i_event.bad_after_correction};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off (Verible splits the calls in long assertions apart)
  snz_health_zero_outside_active_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n && !i_active)
    |-> (score_r == '0) && (reported_r == '0) && (at_threshold_r == '0));

  snz_health_run_cause_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && o_run |-> $past(reach != '0));

  for (genvar c = 0; c < CODEWORDS; c++) begin : g_codeword_a
    snz_health_lane_in_build_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      symbol_valid_r[c] |-> (32'(symbol_lane_r[c]) < LANES));
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_a
    // Rise by 8 up to the top, fall by 1 down to zero
    snz_health_rise_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n && i_active && counted_r && lane_hit[l]) |->
        (32'(score_r[l]) == ((32'($past(score_r[l])) + SCORE_RISE > 32'(SCORE_MAX))
                             ? 32'(SCORE_MAX) : 32'($past(score_r[l])) + SCORE_RISE)));

    snz_health_fall_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n && i_active && counted_r && !lane_hit[l]) |->
        (score_r[l] == (($past(score_r[l]) == '0) ? '0 : $past(score_r[l]) - 1'b1)));

    snz_health_hold_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n && i_active && !counted_r) |-> (score_r[l] == $past(score_r[l])));

    // The compare made before the update matches the updated score
    snz_health_at_threshold_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n && i_active && counted_r) |->
        (at_threshold_r[l] == ($past(enabled_r) && (score_r[l] >= $past(threshold_r)))));

    // Between two reports of a lane its score returns to zero
    logic rearmed_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rearmed_r <= 1'b1;
      end else if (score_r[l] == '0) begin
        rearmed_r <= 1'b1;
      end else if (reach[l]) begin
        rearmed_r <= 1'b0;
      end
    end

    snz_health_once_per_run_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reach[l] |-> rearmed_r);

    snz_health_run_ends_at_zero_a: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n && reported_r[l] && i_active) && !reported_r[l] |-> (score_r[l] == '0));
  end
  // verilog_format: on
`endif

endmodule
