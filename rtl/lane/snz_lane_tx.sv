// =============================================================================
// snz_lane_tx.sv
// Flit striping, alignment pattern and transmit lane map
// =============================================================================

module snz_lane_tx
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

  input  lane_mode_e                           i_mode,
  input  logic [PHYS_LANES-1:0]                i_fail_map,

  output logic                                 o_tick,
  input  logic                                 i_flit_valid,
  input  logic [FLIT_W-1:0]                    i_flit,

  output logic [PHYS_LANES-1:0][LANE_W-1:0]    o_lane
);

  localparam int unsigned BEAT_W = DATA_LANES * LANE_W;
  localparam int unsigned BEAT_SEL_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // ---------------------------------------------------------------------------
  // Marker counter
  // ---------------------------------------------------------------------------
  logic [PHASE_W-1:0] phase_r;
  logic               tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Flit tick
  // ---------------------------------------------------------------------------
  // The small build ticks in the clock before beat 0 is due. A flit arriving
  // with the tick phase is then sent without waiting a whole flit period.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= 1'b0;
    end else if (BEATS == 1) begin
      tick_r <= 1'b1;
    end else begin
      tick_r <= (phase_r[BEAT_SEL_W-1:0] == BEAT_SEL_W'(BEATS - 2));
    end
  end

  assign o_tick = tick_r;

  // ---------------------------------------------------------------------------
  // Logical lane words
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] word_r;
  logic [BEAT_W-1:0] data_word;
  logic [BEAT_W-1:0] align_word;

  assign align_word = (phase_r == '0) ? {DATA_LANES{MARKER}} : '0;

  if (BEATS == 1) begin : g_one_beat
    assign data_word = i_flit_valid ? i_flit[BEAT_W-1:0] : '0;
  end else begin : g_gearbox
    // Beat 0 leaves from the holding register on phase 0 while the other
    // beats move into rest_r, so the next flit can land in hold_r.
    logic [FLIT_W-1:0]        hold_r;
    logic                     hold_valid_r;
    logic [FLIT_W-BEAT_W-1:0] rest_r;
    logic                     rest_valid_r;
    logic [BEAT_SEL_W-1:0]    beat;

    assign beat = phase_r[BEAT_SEL_W-1:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_valid_r <= 1'b0;
        rest_valid_r <= 1'b0;
      end else begin
        if (beat == '0) begin
          rest_valid_r <= hold_valid_r;
        end
        if (i_flit_valid) begin
          hold_valid_r <= 1'b1;
        end else if (beat == '0) begin
          hold_valid_r <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_flit_valid) begin
        hold_r <= i_flit;
      end
      if (beat == '0) begin
        rest_r <= hold_r[FLIT_W-1:BEAT_W];
      end
    end

    always_comb begin
      data_word = '0;
      if (beat == '0) begin
        if (hold_valid_r) begin
          data_word = hold_r[BEAT_W-1:0];
        end
      end else if (rest_valid_r) begin
        data_word = rest_r[(32'(beat)-1)*BEAT_W+:BEAT_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
    end else begin
      unique case (i_mode)
        LANE_DATA:  word_r <= data_word;
        LANE_ALIGN: word_r <= align_word;
        default:    word_r <= '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Shift-repair map
  // ---------------------------------------------------------------------------
  // The selects follow the fail map only while no flits are sent.
  logic [PHYS_LANES-1:0][SPARE_LANES:0] map_sel;
  logic [PHYS_LANES-1:0][SPARE_LANES:0] sel_r;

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
      sel_r <= '0;
    end else if (i_mode != LANE_DATA) begin
      sel_r <= map_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // PRBS generators
  // ---------------------------------------------------------------------------
  // Every physical lane runs its own generator, which restarts from the lane's
  // seed whenever the mode is not PRBS.
  logic [PHYS_LANES-1:0][LANE_W-1:0] prbs_r;
  logic                              prbs_on_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prbs_on_r <= 1'b0;
      for (int p = 0; p < PHYS_LANES; p++) begin
        prbs_r[p] <= prbs_seed(31'(p));
      end
    end else begin
      prbs_on_r <= (i_mode == LANE_PRBS);
      for (int p = 0; p < PHYS_LANES; p++) begin
        prbs_r[p] <= (i_mode == LANE_PRBS) ? prbs_next(prbs_r[p][LANE_W-1:1]) : prbs_seed(31'(p));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Physical lanes
  // ---------------------------------------------------------------------------
  logic [PHYS_LANES-1:0][LANE_W-1:0] lane_nxt;
  logic [PHYS_LANES-1:0][LANE_W-1:0] lane_r;

  always_comb begin
    for (int p = 0; p < PHYS_LANES; p++) begin
      lane_nxt[p] = '0;
      for (int s = 0; s <= SPARE_LANES; s++) begin
        if (p >= s && p - s < DATA_LANES) begin
          lane_nxt[p] = lane_nxt[p] | ({LANE_W{sel_r[p][s]}} & word_r[(p-s)*LANE_W+:LANE_W]);
        end
      end
      if (prbs_on_r) begin
        lane_nxt[p] = prbs_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r <= '0;
    end else begin
      lane_r <= lane_nxt;
    end
  end

  assign o_lane = lane_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // At most one source per physical lane
  for (genvar p = 0; p < PHYS_LANES; p++) begin : g_sva_sel
    // verilog_format: off (Verible splits the calls in long assertions apart)
    snz_tx_sel_onehot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(sel_r[p]));
  end

  // The map never moves under flits
  snz_tx_sel_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mode == LANE_DATA) && $past(i_rst_n && (i_mode == LANE_DATA)) |-> $stable(sel_r));

  // PRBS words are never zero, and every other mode leaves unused lanes at zero
  for (genvar p = 0; p < PHYS_LANES; p++) begin : g_sva_lane
    snz_tx_prbs_nonzero: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prbs_on_r |=> (lane_r[p] != '0));

    snz_tx_unused_zero: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !prbs_on_r && (sel_r[p] == '0) |=> (lane_r[p] == '0));
  end

  if (BEATS > 1) begin : g_sva_beats
    // Flits arrive one flit period apart at most once per period
    snz_tx_flit_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flit_valid |=> !i_flit_valid [* (BEATS - 1)]);
    // verilog_format: on
  end
`endif

endmodule
