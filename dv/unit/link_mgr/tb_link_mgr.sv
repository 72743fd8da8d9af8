// =============================================================================
// tb_link_mgr.sv
// FEC mode testbench of four link managers
// =============================================================================

module tb_link_mgr;
  import snz_pkg::*;
  import snz_link_pkg::*;
  import snz_fec_pkg::*;

  parameter bit SMALL = 1'b0;

  // ---------------------------------------------------------------------------
  // Build and bench constants
  // ---------------------------------------------------------------------------
  // Sides 0 and 1 form a FEC link, side 2 (FEC) faces side 3 (CRC mode)
  localparam int unsigned SIDES       = 4;
  localparam int unsigned NUM_PORTS   = cfg_num_ports(SMALL);
  localparam int unsigned DATA_LANES  = cfg_data_lanes(SMALL);
  localparam int unsigned SPARE_LANES = cfg_spare_lanes(SMALL);
  localparam int unsigned PHYS_LANES  = DATA_LANES + SPARE_LANES;
  localparam int unsigned POOL_SLOTS  = cfg_pool_slots(SMALL);
  localparam bit          FEC_OF[SIDES] = '{1'b1, 1'b1, 1'b1, 1'b0};
  localparam logic [23:0] BUILD_LOW   = SMALL ? 24'h011023 : 24'h044042;
  localparam int unsigned SCORE_TOP   = 65535;
  localparam int unsigned WAIT_LIMIT  = 20000;

  // ---------------------------------------------------------------------------
  // Clocks and reset
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   pclk = 1'b0;
  logic   rst_n;
  longint cycle = 0;

  always #1 clk = ~clk;
  always #3 pclk = ~pclk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Link managers
  // ---------------------------------------------------------------------------
  logic                                 psel        [SIDES];
  logic                                 penable     [SIDES];
  logic                                 pwrite      [SIDES];
  logic [11:0]                          paddr       [SIDES];
  logic [31:0]                          pwdata      [SIDES];
  logic [3:0]                           pstrb       [SIDES];
  logic [31:0]                          prdata      [SIDES];
  logic                                 pready      [SIDES];
  logic                                 pslverr     [SIDES];
  logic                                 irq         [SIDES];
  logic                                 sb_valid    [SIDES];
  logic [SB_W-1:0]                      sb_data     [SIDES];
  lane_mode_e                           tx_mode     [SIDES];
  lane_mode_e                           rx_mode     [SIDES];
  logic                                 rx_aligned  [SIDES];
  link_state_e                          state       [SIDES];
  fec_tx_event_t                        fec_tx      [SIDES];
  fec_rx_event_t                        fec_rx      [SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    localparam int unsigned FAR = s ^ 1;

    logic [PHYS_LANES-1:0]                tx_fail_map;
    logic [PHYS_LANES-1:0]                rx_fail_map;
    logic                                 link_up;
    logic                                 link_active;
    logic                                 retrain;
    logic                                 tx_retrain;
    logic                                 credit_init;
    logic [MAX_STREAMS-1:0][FREED_W-1:0]  far_pool;
    cfg_t                                 cfg;
    logic [15:0]                          bad_threshold;

    snz_link_mgr #(
      .NUM_PORTS   (NUM_PORTS),
      .PHYS_LANES  (PHYS_LANES),
      .SPARE_LANES (SPARE_LANES),
      .POOL_SLOTS  (POOL_SLOTS),
      .SMALL       (SMALL),
      .FEC         (FEC_OF[s])
    ) u_mgr (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_pclk            (pclk),
      .i_presetn         (rst_n),
      .i_psel            (psel[s]),
      .i_penable         (penable[s]),
      .i_pwrite          (pwrite[s]),
      .i_paddr           (paddr[s]),
      .i_pwdata          (pwdata[s]),
      .i_pstrb           (pstrb[s]),
      .i_pprot           (3'd0),
      .o_prdata          (prdata[s]),
      .o_pready          (pready[s]),
      .o_pslverr         (pslverr[s]),
      .o_irq             (irq[s]),
      .i_phy_ready       (1'b1),
      .o_sb_tx_valid     (sb_valid[s]),
      .o_sb_tx_data      (sb_data[s]),
      .i_sb_rx_valid     (sb_valid[FAR]),
      .i_sb_rx_data      (sb_data[FAR]),
      .o_tx_mode         (tx_mode[s]),
      .o_rx_mode         (rx_mode[s]),
      .o_tx_fail_map     (tx_fail_map),
      .o_rx_fail_map     (rx_fail_map),
      .i_rx_prbs_fail    ('0),
      .i_rx_aligned      (rx_aligned[s]),
      .i_lane_errors     ('0),
      .o_link_up         (link_up),
      .o_link_active     (link_active),
      .o_retrain         (retrain),
      .o_tx_retrain      (tx_retrain),
      .o_credit_init     (credit_init),
      .o_far_pool        (far_pool),
      .o_cfg             (cfg),
      .i_ing_state       ('0),
      .i_ing_quarantined ('0),
      .i_ing_event       ('0),
      .i_egr_state       ('0),
      .i_egr_quarantined ('0),
      .i_egr_event       ('0),
      .i_tx_event        ('0),
      .i_rx_event        ('0),
      .i_rx_synced       (1'b1),
      .i_rx_bad_run      (1'b0),
      .i_unp_fatal       (1'b0),
      .o_bad_threshold   (bad_threshold),
      .i_fec_tx_event    (fec_tx[s]),
      .i_fec_rx_event    (fec_rx[s])
    );

    // The lane receiver aligns as soon as it is asked to
    always_ff @(posedge clk) begin
      rx_aligned[s] <= rst_n && ((rx_mode[s] == LANE_ALIGN) || (rx_mode[s] == LANE_DATA));
    end

    assign state[s] = link_state_e'(u_mgr.u_regs.i_state);
  end

  // Scores of side 0, compared with the model
  logic [DATA_LANES-1:0][SCORE_W-1:0] dut_score;

  assign dut_score = g_side[0].u_mgr.g_lane_health.u_lane_health.score_r;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int    passed;
  int    failed;
  string test_name;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sideband monitor
  // ---------------------------------------------------------------------------
  // Byte 1 of every message is the flags byte, and bit 3 carries the mode
  int sb_index    [SIDES];
  int sb_messages [SIDES];
  int sb_bad_mode [SIDES];

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n || !sb_valid[s]) begin
        sb_index[s] <= 0;
      end else begin
        if (sb_index[s] == 1) begin
          sb_messages[s] <= sb_messages[s] + 1;
          if (sb_data[s][3] != FEC_OF[s]) begin
            sb_bad_mode[s] <= sb_bad_mode[s] + 1;
          end
        end
        sb_index[s] <= sb_index[s] + 1;
      end
    end
  end

  // Sides 2 and 3 never get past the handshake
  int mismatch_far_states;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 2; s < SIDES; s++) begin
        if ((state[s] != LINK_DISABLED) && (state[s] != LINK_HANDSHAKE)
            && (state[s] != LINK_DOWN)) begin
          mismatch_far_states <= mismatch_far_states + 1;
        end
      end
      if (state[3] == LINK_DOWN) begin
        mismatch_far_states <= mismatch_far_states + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State timer monitor
  // ---------------------------------------------------------------------------
  // Every stay in PRBS is measured against the own PRBS time and every stay
  // in LINK_DOWN against the link-down hold of section 5.6. A stay ends
  // with a registered compare, so a hold may run up to DOWN_SLACK clocks
  // past its value. Both sides of a link can end a stay in the same clock,
  // so the totals are counted with blocking updates.
  localparam int unsigned PRBS_CLOCKS_RESET = 256;
  localparam int unsigned PRBS_FLOOR        = 64;
  localparam int unsigned PRBS_OWN          = (PRBS_CLOCKS_RESET > PRBS_FLOOR) ? PRBS_CLOCKS_RESET
                                                                               : PRBS_FLOOR;
  localparam int unsigned DOWN_HOLD         = 64;
  localparam int unsigned DOWN_SLACK        = 2;

  link_state_e state_last  [SIDES];
  int          stay        [SIDES];
  int          prbs_stays;
  int          prbs_short;
  int          prbs_least;
  int          down_stays;
  int          down_wrong;
  int          down_least;
  int          down_most;

  always @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (!rst_n) begin
        state_last[s] <= state[s];
        stay[s]       <= 0;
      end else if (state[s] == state_last[s]) begin
        stay[s] <= stay[s] + 1;
      end else begin
        if (state_last[s] == LINK_PRBS) begin
          prbs_stays++;
          prbs_least = (stay[s] < prbs_least) ? stay[s] : prbs_least;
          if (stay[s] < PRBS_OWN) begin
            prbs_short++;
            $display("INFO side %0d left PRBS after %0d clocks (cycle %0d)", s, stay[s], cycle);
          end
        end
        if (state_last[s] == LINK_DOWN) begin
          down_stays++;
          down_least = (stay[s] < down_least) ? stay[s] : down_least;
          down_most  = (stay[s] > down_most) ? stay[s] : down_most;
          if ((stay[s] < DOWN_HOLD) || (stay[s] > DOWN_HOLD + DOWN_SLACK)) begin
            down_wrong++;
            $display("INFO side %0d left LINK_DOWN after %0d clocks (cycle %0d)", s, stay[s],
                     cycle);
          end
        end
        state_last[s] <= state[s];
        stay[s]       <= 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // Driven and sampled on the falling edge. PSEL stays up for the clock after
  // PREADY, so the bridge sees the access phase while it answers.
  task automatic apb(int side, bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                     output logic [31:0] rdata, output bit error);
    @(negedge pclk);
    psel[side]    = 1'b1;
    penable[side] = 1'b0;
    pwrite[side]  = write;
    paddr[side]   = addr;
    pwdata[side]  = wdata;
    pstrb[side]   = write ? strb : 4'h0;
    @(negedge pclk);
    penable[side] = 1'b1;
    do begin
      @(negedge pclk);
    end while (!pready[side]);
    rdata = prdata[side];
    error = pslverr[side];
    @(negedge pclk);
    psel[side]    = 1'b0;
    penable[side] = 1'b0;
    pwrite[side]  = 1'b0;
  endtask

  task automatic reg_read(int side, logic [11:0] addr, output logic [31:0] rdata);
    bit error;
    apb(side, 1'b0, addr, '0, 4'h0, rdata, error);
    check(!error, $sformatf("side %0d read of 0x%03h completes without PSLVERR", side, addr));
  endtask

  task automatic reg_write(int side, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
    logic [31:0] rdata;
    bit          error;
    apb(side, 1'b1, addr, wdata, strb, rdata, error);
    check(!error, $sformatf("side %0d write of 0x%03h completes without PSLVERR", side, addr));
  endtask

  task automatic expect_reg(int side, logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    reg_read(side, addr, value);
    check(value == expected, $sformatf("side %0d %s: 0x%08h, expected 0x%08h", side, what, value,
                                       expected));
  endtask

  task automatic expect_error(int side, bit write, logic [11:0] addr);
    logic [31:0] rdata;
    bit          error;
    apb(side, write, addr, 32'hFFFF_FFFF, 4'hF, rdata, error);
    check(error && (rdata == '0), $sformatf("side %0d %s of 0x%03h completes with PSLVERR", side,
                                            write ? "write" : "read", addr));
  endtask

  // A local retrain request waits until the far side has been seen in ACTIVE,
  // so after a retrain the bench waits for the sideband of the link to fall
  // quiet before it drives flits again
  task automatic wait_link_quiet();
    int quiet  = 0;
    int waited = 0;
    while ((quiet < 40) && (waited < WAIT_LIMIT)) begin
      @(negedge clk);
      quiet = (sb_valid[0] || sb_valid[1]) ? 0 : quiet + 1;
      waited++;
    end
    check(quiet >= 40, "sideband of the FEC link falls quiet in ACTIVE");
  endtask

  task automatic wait_state(int side, link_state_e wanted, string what);
    int waited = 0;
    while ((state[side] != wanted) && (waited < WAIT_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    check(state[side] == wanted, $sformatf("side %0d reached %s (%s)", side, wanted.name(), what));
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of side 0: lane scores of section 13.7 and the counters
  // ---------------------------------------------------------------------------
  int unsigned      model_score    [DATA_LANES];
  bit               model_reported [DATA_LANES];
  int unsigned      model_threshold;
  int unsigned      model_runs;
  int unsigned      model_retrains;
  longint unsigned  model_symbols  [DATA_LANES];
  longint unsigned  model_counts   [FEC_COUNTS];
  longint unsigned  model_replays;

  function automatic void model_clear_scores();
    for (int l = 0; l < DATA_LANES; l++) begin
      model_score[l]    = 0;
      model_reported[l] = 1'b0;
    end
  endfunction

  // One counted flit in ACTIVE, returns 1 when it reports a run
  function automatic bit model_flit(bit hit[DATA_LANES]);
    bit report = 1'b0;
    for (int l = 0; l < DATA_LANES; l++) begin
      if (hit[l]) begin
        model_score[l] = (model_score[l] + SCORE_RISE > SCORE_TOP) ? SCORE_TOP
                                                                    : model_score[l] + SCORE_RISE;
      end else if (model_score[l] != 0) begin
        model_score[l]--;
      end
      if (model_score[l] == 0) begin
        model_reported[l] = 1'b0;
      end else if ((model_threshold != 0) && (model_score[l] >= model_threshold)
                   && !model_reported[l]) begin
        model_reported[l] = 1'b1;
        report            = 1'b1;
      end
    end
    model_runs += report;
    return report;
  endfunction

  // ---------------------------------------------------------------------------
  // Event driver of side 0
  // ---------------------------------------------------------------------------
  // Drives one clock of events, counts them in the model and applies the
  // flit to the scores when scoring is set. Returns 1 when the model
  // expects a lane correction run from it.
  task automatic drive_events(bit counted, bit lanes_valid[CODEWORDS], int lanes[CODEWORDS],
                              bit scoring, output bit report);
    fec_rx_event_t rx;
    fec_tx_event_t tx;
    bit            hit [DATA_LANES];
    int            outcome;

    rx = '0;
    tx = '0;
    foreach (hit[l]) hit[l] = 1'b0;
    rx.counted = counted;
    if (counted) begin
      for (int c = 0; c < CODEWORDS; c++) begin
        if (lanes_valid[c]) begin
          rx.symbol_valid[c] = 1'b1;
          rx.symbol_lane[c]  = SYMBOL_W'(lanes[c]);
          hit[lanes[c]]      = 1'b1;
          model_symbols[lanes[c]]++;
        end
      end
      outcome = $urandom_range(0, 3);
      rx.corrected_flit       = (outcome == 1);
      rx.uncorrectable_flit   = (outcome == 2);
      rx.bad_after_correction = (outcome == 3);
    end
    tx.replays       = 2'($urandom_range(0, 2));
    tx.nak_received  = $urandom_range(0, 3) == 0;
    tx.nak_dropped   = $urandom_range(0, 5) == 0;
    tx.nak_sent      = $urandom_range(0, 2) == 0;
    tx.flit_replayed = $urandom_range(0, 1) == 0;

    model_counts[CNT_CORRECTED_FLITS]         += rx.corrected_flit;
    model_counts[CNT_UNCORRECTABLE_FLITS]     += rx.uncorrectable_flit;
    model_counts[CNT_BAD_AFTER_CORRECTION]    += rx.bad_after_correction;
    model_counts[CNT_SELECTIVE_NAKS_SENT]     += tx.nak_sent;
    model_counts[CNT_SELECTIVE_NAKS_RECEIVED] += tx.nak_received;
    model_counts[CNT_NAKS_DROPPED]            += tx.nak_dropped;
    model_counts[CNT_FLITS_REPLAYED]          += tx.flit_replayed;
    model_replays                             += tx.replays;

    report = 1'b0;
    if (counted && scoring) begin
      report = model_flit(hit);
    end

    fec_rx[0] = rx;
    fec_tx[0] = tx;
    @(negedge clk);
    fec_rx[0] = '0;
    fec_tx[0] = '0;
  endtask

  // Random flit: each codeword corrected with chance one in spread, on a
  // random lane, and the favoured lane hit with chance favour percent
  task automatic random_flit(int spread, int favour_lane, int favour, bit scoring,
                             output bit report);
    bit lanes_valid [CODEWORDS];
    int lanes       [CODEWORDS];
    for (int c = 0; c < CODEWORDS; c++) begin
      lanes_valid[c] = ($urandom_range(1, spread) == 1);
      lanes[c]       = $urandom_range(0, DATA_LANES - 1);
    end
    if ((favour_lane >= 0) && ($urandom_range(1, 100) <= favour)) begin
      lanes_valid[0] = 1'b1;
      lanes[0]       = favour_lane;
    end
    drive_events(1'b1, lanes_valid, lanes, scoring, report);
  endtask

  task automatic compare_scores(string what);
    int wrong = 0;
    repeat (4) @(negedge clk);
    for (int l = 0; l < DATA_LANES; l++) begin
      if (32'(dut_score[l]) != model_score[l]) begin
        if (wrong < 4) begin
          $display("INFO lane %0d score %0d, model %0d", l, dut_score[l], model_score[l]);
        end
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("%s: every lane score matches the model (%0d differ)", what,
                                wrong));
  endtask

  // The state machine takes a report two clocks after its flit is scored, so
  // the two flit cycles that follow are still scored, and a run that they
  // report is counted without a retrain of its own. The link then retrains
  // and returns to ACTIVE, with every score cleared on the way.
  task automatic expect_retrain(int spread, string what);
    bit report;
    int waited = 0;
    repeat (2) random_flit(spread, -1, 0, 1'b1, report);
    while ((state[0] != LINK_RETRAIN) && (waited < 20)) begin
      @(negedge clk);
      waited++;
    end
    check(state[0] == LINK_RETRAIN, $sformatf("%s: retrain within 20 clocks of the flit (%0d)",
                                              what, waited));
    model_retrains++;
    model_clear_scores();
    wait_state(0, LINK_ACTIVE, what);
    wait_link_quiet();
  endtask

  // Flits until the model reports, then the retrain
  task automatic run_until_report(int spread, int favour_lane, int favour, int limit, string what);
    bit report = 1'b0;
    int flits = 0;
    while (!report && (flits < limit)) begin
      random_flit(spread, favour_lane, favour, 1'b1, report);
      flits++;
    end
    check(report, $sformatf("%s: model reports within %0d flits (%0d)", what, limit, flits));
    if (report) begin
      expect_retrain(spread, what);
    end
  endtask

  // Flits with no report expected, then no retrain may follow
  task automatic run_quiet(int spread, int favour_lane, int favour, int flits, string what);
    bit report;
    int gap;
    for (int f = 0; f < flits; f++) begin
      random_flit(spread, favour_lane, favour, 1'b1, report);
      if (report) begin
        expect_retrain(spread, {what, ", early report"});
      end
      gap = $urandom_range(0, 3);
      repeat (gap) drive_none();
    end
    repeat (8) @(negedge clk);
    check(state[0] == LINK_ACTIVE, $sformatf("%s: still ACTIVE", what));
  endtask

  task automatic drive_none();
    bit lanes_valid [CODEWORDS];
    int lanes       [CODEWORDS];
    bit report;
    foreach (lanes_valid[c]) lanes_valid[c] = 1'b0;
    foreach (lanes[c]) lanes[c] = 0;
    drive_events(1'b0, lanes_valid, lanes, 1'b1, report);
  endtask

  task automatic set_threshold(int unsigned value);
    reg_write(0, REG_LANE_THRESH, 32'(value), 4'hF);
    model_threshold = value;
    repeat (4) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    logic [31:0] value;
    test_name = "reset values";
    for (int s = 0; s < SIDES; s++) begin
      reg_read(s, REG_BUILD, value);
      check(value[1] == FEC_OF[s], $sformatf("side %0d BUILD bit 1 is %0d", s, FEC_OF[s]));
      check(value[31:24] == 8'h10, $sformatf("side %0d BUILD release 1.0", s));
      if (FEC_OF[s]) begin
        check(value[23:0] == BUILD_LOW, $sformatf("side %0d BUILD bits 23:0 0x%06h", s,
                                                  value[23:0]));
      end else begin
        check(value[23:0] == (BUILD_LOW & ~24'h2), $sformatf("side %0d BUILD bits 23:0 0x%06h", s,
                                                             value[23:0]));
      end
    end
    expect_reg(0, REG_LANE_THRESH, 32'd256, "LANE_CORRECTION_THRESHOLD reset");
    for (int c = 0; c < FEC_COUNTS; c++) begin
      expect_reg(0, REG_FEC_COUNT + 12'(4 * c), '0, $sformatf("FEC counter %0d reset", c));
    end
    for (int l = 0; l < 64; l++) begin
      expect_reg(0, REG_CORRECTED_SYMBOLS + 12'(4 * l), '0, $sformatf("CORRECTED_SYMBOLS[%0d]", l));
    end

    // Interrupt bits 7 and 28 exist in FEC builds only
    reg_write(0, REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF);
    reg_read(0, REG_IRQ_ENABLE, value);
    check(value[7] && value[28], "IRQ_ENABLE bits 7 and 28 in a FEC build");
    reg_write(3, REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF);
    reg_read(3, REG_IRQ_ENABLE, value);
    check(!value[7] && !value[28], "IRQ_ENABLE bits 7 and 28 absent in a CRC-mode build");
    reg_write(0, REG_IRQ_ENABLE, '0, 4'hF);
    reg_write(3, REG_IRQ_ENABLE, '0, 4'hF);

    // The new addresses do not exist in a CRC-mode build
    test_name = "CRC-mode addresses";
    expect_error(3, 1'b0, REG_LANE_THRESH);
    expect_error(3, 1'b1, REG_LANE_THRESH);
    for (int c = 0; c < FEC_COUNTS; c++) begin
      expect_error(3, 1'b0, REG_FEC_COUNT + 12'(4 * c));
    end
    expect_error(3, 1'b1, REG_FEC_COUNT);
    expect_error(3, 1'b0, REG_CORRECTED_SYMBOLS);
    expect_error(3, 1'b0, REG_CORRECTED_SYMBOLS + 12'h0FC);
    expect_error(3, 1'b1, REG_CORRECTED_SYMBOLS + 12'h010);

    // Neighbours of the new addresses stay unlisted in FEC builds
    test_name = "FEC-mode address edges";
    expect_error(0, 1'b0, REG_FEC_COUNT + 12'(4 * FEC_COUNTS));
    expect_error(0, 1'b0, REG_LANE_THRESH + 12'h004);
    expect_error(0, 1'b0, REG_CORRECTED_SYMBOLS + 12'h002);
  endtask

  task automatic test_threshold_register();
    test_name = "threshold register";
    reg_write(0, REG_LANE_THRESH, 32'hFFFF_ABCD, 4'b0001);
    expect_reg(0, REG_LANE_THRESH, 32'h0000_01CD, "low byte written");
    reg_write(0, REG_LANE_THRESH, 32'hFFFF_7E00, 4'b1110);
    expect_reg(0, REG_LANE_THRESH, 32'h0000_7ECD, "upper bytes written, bits 31:16 read 0");
    set_threshold(256);
    expect_reg(0, REG_LANE_THRESH, 32'd256, "restored");
  endtask

  task automatic test_mode_mismatch();
    logic [31:0] mismatches;
    logic [31:0] downs;
    test_name = "mode mismatch";
    wait_state(0, LINK_ACTIVE, "FEC against FEC");
    wait_state(1, LINK_ACTIVE, "FEC against FEC");
    wait_link_quiet();

    // Side 3 keeps offering its HELLO, so side 2 goes down again and again
    repeat (2000) @(negedge clk);
    reg_write(3, REG_LINK_CTRL, 32'd0, 4'hF);
    repeat (200) @(negedge clk);
    reg_read(2, REG_LINK_COUNT + 12'(4 * CNT_LINK_DOWNS), downs);
    reg_read(2, REG_FEC_COUNT + 12'(4 * CNT_MODE_MISMATCHES), mismatches);
    check(mismatches >= 2, $sformatf("MODE_MISMATCHES rising (%0d)", mismatches));
    check(downs == mismatches, $sformatf("LINK_DOWNS (%0d) equal to MODE_MISMATCHES", downs));
    expect_reg(3, REG_LINK_COUNT + 12'(4 * CNT_LINK_DOWNS), '0, "CRC-mode side counts no link down");
    check(mismatch_far_states == 0, "neither side of the mixed link leaves the handshake");
    reg_read(2, REG_IRQ_STATUS, downs);
    check(downs[IRQ_MODE_MISMATCH], "mode_mismatch interrupt raised");
    reg_read(0, REG_IRQ_STATUS, downs);
    check(!downs[IRQ_MODE_MISMATCH], "no mode_mismatch interrupt on the FEC link");
    expect_reg(0, REG_FEC_COUNT + 12'(4 * CNT_MODE_MISMATCHES), '0, "FEC link MODE_MISMATCHES");
    for (int s = 0; s < SIDES; s++) begin
      check(sb_messages[s] > 0 && sb_bad_mode[s] == 0,
            $sformatf("side %0d sent flag bit 3 as %0d in all %0d messages", s, FEC_OF[s],
                      sb_messages[s]));
    end

    // Side 2 rests in HANDSHAKE once the far side is quiet
    check(state[2] == LINK_HANDSHAKE, "FEC side waits in HANDSHAKE");
    check(state[3] == LINK_DISABLED, "CRC-mode side disabled");
  endtask

  task automatic test_scores();
    logic [31:0] value;
    int          dead;
    int          other;
    bit          report;
    bit          lanes_valid [CODEWORDS];
    int          lanes       [CODEWORDS];

    test_name = "scores light";
    model_threshold = 256;
    run_quiet(8, -1, 0, 3000, "scattered corrections");
    compare_scores("scattered corrections");

    test_name = "scores one lane in 9";
    dead = $urandom_range(0, DATA_LANES - 1);
    run_quiet(64, dead, 11, 4000, "one lane corrected in about 1 flit in 9");
    compare_scores("one lane in 9");

    test_name = "dead lane";
    dead = $urandom_range(0, DATA_LANES - 1);
    run_until_report(32, dead, 100, 40, "lane corrected in every flit");
    dead = $urandom_range(0, DATA_LANES - 1);
    run_until_report(16, dead, 60, 2000, "lane corrected in 60% of flits");
    compare_scores("after the retrain");

    // Two lanes reach the threshold with the same flit
    test_name = "two lanes in one flit";
    dead  = $urandom_range(0, DATA_LANES - 1);
    other = (dead + 1 + $urandom_range(0, DATA_LANES - 2)) % DATA_LANES;
    foreach (lanes_valid[c]) lanes_valid[c] = 1'b0;
    lanes_valid[0] = 1'b1;
    lanes_valid[2] = 1'b1;
    lanes[0]       = dead;
    lanes[2]       = other;
    report         = 1'b0;
    for (int f = 0; (f < 40) && !report; f++) begin
      lanes[1] = 0;
      lanes[3] = 0;
      drive_events(1'b1, lanes_valid, lanes, 1'b1, report);
    end
    check(report && model_reported[dead] && model_reported[other],
          "both lanes reach the threshold in one flit");
    expect_retrain(64, "two lanes");

    // Low thresholds, where a run can end right after its report
    test_name = "low thresholds";
    for (int t = 1; t <= 12; t++) begin
      set_threshold(t);
      for (int f = 0; f < 40; f++) begin
        random_flit(20, -1, 0, 1'b1, report);
        if (report) begin
          expect_retrain(4, $sformatf("threshold %0d", t));
        end
        if ($urandom_range(0, 1) == 0) begin
          drive_none();
        end
      end
      compare_scores($sformatf("threshold %0d", t));
    end

    // A threshold moved onto a score that then falls reports nothing, and one
    // moved below it reports with the next counted flit
    test_name = "threshold boundary";
    set_threshold(256);
    do begin
      dead = $urandom_range(0, DATA_LANES - 1);
    end while ((model_score[dead] != 0) || model_reported[dead]);
    foreach (lanes_valid[c]) lanes_valid[c] = 1'b0;
    lanes[0] = dead;
    lanes[1] = 0;
    lanes[2] = 0;
    lanes[3] = 0;
    lanes_valid[0] = 1'b1;
    for (int f = 0; f < 13; f++) begin
      drive_events(1'b1, lanes_valid, lanes, 1'b1, report);
    end
    lanes_valid[0] = 1'b0;
    set_threshold(model_score[dead]);
    drive_events(1'b1, lanes_valid, lanes, 1'b1, report);
    check(!report, "model: a score falling from the threshold reports nothing");
    repeat (20) @(negedge clk);
    check(state[0] == LINK_ACTIVE, "no retrain from a score falling from the threshold");
    compare_scores("score falling from the threshold");
    set_threshold(model_score[dead] - 1);
    drive_events(1'b1, lanes_valid, lanes, 1'b1, report);
    check(report, "model: a score left at a lowered threshold reports");
    expect_retrain(64, "threshold lowered onto a score");

    // Flits outside ACTIVE leave the scores at zero
    test_name = "outside ACTIVE";
    set_threshold(256);
    reg_write(0, REG_LINK_CTRL, 32'h3, 4'h1);
    wait_state(0, LINK_RETRAIN, "register retrain");
    model_retrains++;
    model_clear_scores();
    for (int f = 0; f < 30; f++) begin
      random_flit(1, 0, 100, 1'b0, report);
    end
    compare_scores("flits in RETRAIN");
    wait_state(0, LINK_ACTIVE, "register retrain");
    wait_link_quiet();

    // Threshold 0 turns the rule off, and a score saturates at 65535
    test_name = "saturation";
    set_threshold(0);
    dead = $urandom_range(0, DATA_LANES - 1);
    run_quiet(64, dead, 100, 8300, "lane corrected in every flit, rule off");
    compare_scores("saturated");
    check(model_score[dead] == SCORE_TOP, "model score saturated");
    set_threshold(SCORE_TOP);
    run_until_report(64, dead, 100, 2, "threshold 65535 on a saturated score");
    set_threshold(256);

    test_name = "runs counted";
    $display("INFO %0d lane correction runs and %0d retrains in the model", model_runs,
             model_retrains);
    reg_read(0, REG_FEC_COUNT + 12'(4 * CNT_LANE_CORRECTION_RUNS), value);
    check(value == model_runs, $sformatf("LANE_CORRECTION_RUNS %0d, model %0d", value, model_runs));
    reg_read(0, REG_LINK_COUNT + 12'(4 * CNT_RETRAINS), value);
    check(value == model_retrains, $sformatf("RETRAINS %0d, model %0d", value, model_retrains));
    expect_reg(0, REG_LINK_COUNT + 12'(4 * CNT_BAD_FLIT_RUNS), '0, "BAD_FLIT_RUNS unchanged");
    reg_read(0, REG_IRQ_STATUS, value);
    check(value[IRQ_LANE_CORRECTION], "lane_correction_run interrupt raised");
    check(!value[IRQ_BAD_FLIT_RUN], "bad_flit_run interrupt not raised");
    reg_write(0, REG_IRQ_STATUS, 32'(1) << IRQ_LANE_CORRECTION, 4'hF);
    reg_read(0, REG_IRQ_STATUS, value);
    check(!value[IRQ_LANE_CORRECTION], "lane_correction_run interrupt cleared");
  endtask

  task automatic test_counters();
    logic [31:0] value;
    test_name = "counters";
    for (int c = 0; c < FEC_COUNTS; c++) begin
      if ((c == CNT_MODE_MISMATCHES) || (c == CNT_LANE_CORRECTION_RUNS)) begin
        continue;
      end
      reg_read(0, REG_FEC_COUNT + 12'(4 * c), value);
      check(value == model_counts[c], $sformatf("FEC counter %0d: %0d, model %0d", c, value,
                                                model_counts[c]));
    end
    reg_read(0, REG_LINK_COUNT + 12'(4 * CNT_REPLAYS), value);
    check(value == model_replays, $sformatf("REPLAYS %0d, model %0d", value, model_replays));
    for (int l = 0; l < 64; l++) begin
      reg_read(0, REG_CORRECTED_SYMBOLS + 12'(4 * l), value);
      if (l < DATA_LANES) begin
        check(value == model_symbols[l], $sformatf("CORRECTED_SYMBOLS[%0d] %0d, model %0d", l,
                                                   value, model_symbols[l]));
      end else begin
        check(value == '0, $sformatf("CORRECTED_SYMBOLS[%0d] of a lane the build lacks", l));
      end
    end
    expect_reg(0, REG_LINK_COUNT + 12'(4 * CNT_NAKS_SENT), '0, "NAKS_SENT stays 0");
    expect_reg(0, REG_LINK_COUNT + 12'(4 * CNT_NAKS_RECEIVED), '0, "NAKS_RECEIVED stays 0");

    // Any write clears
    test_name = "counter clear";
    reg_write(0, REG_CORRECTED_SYMBOLS + 12'(4 * (DATA_LANES - 1)), '0, 4'h0);
    expect_reg(0, REG_CORRECTED_SYMBOLS + 12'(4 * (DATA_LANES - 1)), '0, "cleared by a write");
    reg_write(0, REG_FEC_COUNT + 12'(4 * CNT_FLITS_REPLAYED), 32'h1234, 4'h3);
    expect_reg(0, REG_FEC_COUNT + 12'(4 * CNT_FLITS_REPLAYED), '0, "cleared by a write");
    reg_write(0, REG_LINK_COUNT + 12'(4 * CNT_REPLAYS), '0, 4'hF);
    expect_reg(0, REG_LINK_COUNT + 12'(4 * CNT_REPLAYS), '0, "REPLAYS cleared by a write");
    if (DATA_LANES > 1) begin
      reg_read(0, REG_CORRECTED_SYMBOLS, value);
      check(value == model_symbols[0], "a clear of one lane leaves lane 0");
    end
  endtask

  // Clears while events arrive every clock. The assertions of the register
  // block check the clock of each clear, and the bench checks that the value
  // read lies between the events counted after the write ended and those
  // after it began.
  task automatic test_clear_under_traffic();
    longint unsigned before_symbols;
    longint unsigned before_replayed;
    longint unsigned before_replays;
    longint unsigned after_symbols;
    longint unsigned after_replayed;
    longint unsigned after_replays;
    logic [31:0]     value;
    bit              streaming;
    int              lane;

    test_name = "clear under traffic";
    set_threshold(0);
    lane      = $urandom_range(0, DATA_LANES - 1);
    streaming = 1'b1;
    fork
      begin
        bit report;
        while (streaming) begin
          random_flit(2, lane, 50, 1'b0, report);
        end
      end
      begin
        repeat (20) @(negedge clk);
        for (int round = 0; round < 4; round++) begin
          before_symbols  = model_symbols[lane];
          before_replayed = model_counts[CNT_FLITS_REPLAYED];
          before_replays  = model_replays;
          reg_write(0, REG_CORRECTED_SYMBOLS + 12'(4 * lane), '0, 4'hF);
          after_symbols = model_symbols[lane];
          reg_write(0, REG_FEC_COUNT + 12'(4 * CNT_FLITS_REPLAYED), '0, 4'hF);
          after_replayed = model_counts[CNT_FLITS_REPLAYED];
          reg_write(0, REG_LINK_COUNT + 12'(4 * CNT_REPLAYS), '0, 4'hF);
          after_replays = model_replays;
          repeat ($urandom_range(0, 30)) @(negedge clk);
        end
        streaming = 1'b0;
      end
    join
    repeat (8) @(negedge clk);
    reg_read(0, REG_CORRECTED_SYMBOLS + 12'(4 * lane), value);
    check((value <= model_symbols[lane] - before_symbols)
          && (value >= model_symbols[lane] - after_symbols),
          $sformatf("CORRECTED_SYMBOLS[%0d] %0d within %0d to %0d after the clear", lane, value,
                    model_symbols[lane] - after_symbols, model_symbols[lane] - before_symbols));
    reg_read(0, REG_FEC_COUNT + 12'(4 * CNT_FLITS_REPLAYED), value);
    check((value <= model_counts[CNT_FLITS_REPLAYED] - before_replayed)
          && (value >= model_counts[CNT_FLITS_REPLAYED] - after_replayed),
          $sformatf("FLITS_REPLAYED %0d within the events after the clear", value));
    reg_read(0, REG_LINK_COUNT + 12'(4 * CNT_REPLAYS), value);
    check((value <= model_replays - before_replays) && (value >= model_replays - after_replays),
          $sformatf("REPLAYS %0d within the events after the clear", value));
    set_threshold(256);
  endtask

  // Every stay measured so far: sides 0 and 1 trained once, and side 2 went
  // down on each mismatch
  task automatic test_state_timers();
    test_name = "state timers";
    $display("INFO %0d PRBS stays, shortest %0d clocks, %0d LINK_DOWN stays, %0d to %0d clocks",
             prbs_stays, prbs_least, down_stays, down_least, down_most);
    check(prbs_stays >= 2, $sformatf("PRBS left by both sides of the FEC link (%0d stays)",
                                     prbs_stays));
    check(prbs_short == 0, $sformatf("every PRBS stay at least %0d clocks (%0d shorter)", PRBS_OWN,
                                     prbs_short));
    check(down_stays >= 2, $sformatf("LINK_DOWN left after mode mismatches (%0d stays)",
                                     down_stays));
    check(down_wrong == 0, $sformatf("every LINK_DOWN stay %0d to %0d clocks (%0d outside)",
                                     DOWN_HOLD, DOWN_HOLD + DOWN_SLACK, down_wrong));
  endtask

  // ---------------------------------------------------------------------------
  // Counter maxima
  // ---------------------------------------------------------------------------
  // The counters cannot count to 0xFFFFFFFF in a simulation, so they are
  // preloaded below it by a force of one clock, with no event in flight. The
  // register assertions on the count step would fail on that jump, so they
  // are off for the force and the clock after it. The model starts from the
  // preloaded values, and the events then run every counter into saturation.
  localparam longint unsigned COUNT_TOP = 64'hFFFF_FFFF;

  function automatic longint unsigned saturated(longint unsigned value);
    return (value > COUNT_TOP) ? COUNT_TOP : value;
  endfunction

  task automatic test_counter_maxima();
    logic [FEC_COUNTS-1:0][31:0]          counts;
    logic [DATA_LANES-1:0][31:0]          symbols;
    logic [LINK_COUNTS-1:0][31:0]         links;
    logic [31:0]                          value;
    bit                                   lanes_valid [CODEWORDS];
    int                                   lanes       [CODEWORDS];
    bit                                   report;
    int                                   lane;

    test_name = "counter maxima";
    set_threshold(0);
    repeat (4) @(negedge clk);
    counts  = g_side[0].u_mgr.u_regs.g_fec.u_fec_regs.count_r;
    symbols = g_side[0].u_mgr.u_regs.g_fec.u_fec_regs.symbol_count_r;
    links   = g_side[0].u_mgr.u_regs.link_count_r;
    for (int c = 0; c < FEC_COUNTS; c++) begin
      if ((c == CNT_MODE_MISMATCHES) || (c == CNT_LANE_CORRECTION_RUNS)) begin
        continue;
      end
      counts[c]       = 32'(COUNT_TOP - 64'($urandom_range(0, 3)));
      model_counts[c] = counts[c];
    end
    for (int l = 0; l < DATA_LANES; l++) begin
      symbols[l]       = 32'(COUNT_TOP - 64'($urandom_range(0, 6)));
      model_symbols[l] = symbols[l];
    end
    links[CNT_REPLAYS] = 32'(COUNT_TOP - 64'($urandom_range(0, 4)));
    model_replays      = links[CNT_REPLAYS];

    $assertoff;
    force g_side[0].u_mgr.u_regs.g_fec.u_fec_regs.count_r = counts;
    force g_side[0].u_mgr.u_regs.g_fec.u_fec_regs.symbol_count_r = symbols;
    force g_side[0].u_mgr.u_regs.link_count_r = links;
    @(negedge clk);
    release g_side[0].u_mgr.u_regs.g_fec.u_fec_regs.count_r;
    release g_side[0].u_mgr.u_regs.g_fec.u_fec_regs.symbol_count_r;
    release g_side[0].u_mgr.u_regs.link_count_r;
    @(negedge clk);
    $asserton;

    // Four corrected symbols on one lane in one flit, then random events
    lane = $urandom_range(0, DATA_LANES - 1);
    for (int c = 0; c < CODEWORDS; c++) begin
      lanes_valid[c] = 1'b1;
      lanes[c]       = lane;
    end
    drive_events(1'b1, lanes_valid, lanes, 1'b0, report);
    repeat (40) random_flit(2, lane, 50, 1'b0, report);
    repeat (8) @(negedge clk);

    for (int c = 0; c < FEC_COUNTS; c++) begin
      if ((c == CNT_MODE_MISMATCHES) || (c == CNT_LANE_CORRECTION_RUNS)) begin
        continue;
      end
      reg_read(0, REG_FEC_COUNT + 12'(4 * c), value);
      check(value == saturated(model_counts[c]),
            $sformatf("FEC counter %0d: %08x, model %0d", c, value,
                      model_counts[c]));
    end
    reg_read(0, REG_LINK_COUNT + 12'(4 * CNT_REPLAYS), value);
    check(value == saturated(model_replays),
          $sformatf("REPLAYS %08x, model %0d", value, model_replays));
    for (int l = 0; l < DATA_LANES; l++) begin
      reg_read(0, REG_CORRECTED_SYMBOLS + 12'(4 * l), value);
      check(value == saturated(model_symbols[l]),
            $sformatf("CORRECTED_SYMBOLS[%0d] %08x, model %0d", l, value, model_symbols[l]));
    end
    reg_read(0, REG_CORRECTED_SYMBOLS + 12'(4 * lane), value);
    check(value == 32'hFFFF_FFFF, $sformatf("CORRECTED_SYMBOLS[%0d] saturated", lane));
    set_threshold(256);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    mismatch_far_states = 0;
    prbs_stays          = 0;
    prbs_short          = 0;
    prbs_least          = 32'h7FFF_FFFF;
    down_stays          = 0;
    down_wrong          = 0;
    down_least          = 32'h7FFF_FFFF;
    down_most           = 0;
    for (int s = 0; s < SIDES; s++) begin
      psel[s]        = 1'b0;
      penable[s]     = 1'b0;
      pwrite[s]      = 1'b0;
      paddr[s]       = '0;
      pwdata[s]      = '0;
      pstrb[s]       = '0;
      fec_tx[s]      = '0;
      fec_rx[s]      = '0;
      sb_messages[s] = 0;
      sb_bad_mode[s] = 0;
    end
    foreach (model_symbols[l]) model_symbols[l] = 0;
    foreach (model_counts[c]) model_counts[c] = 0;
    model_replays   = 0;
    model_runs      = 0;
    model_retrains  = 0;
    model_threshold = 256;
    model_clear_scores();
    rst_n = 1'b0;
    repeat (8) @(negedge pclk);
    rst_n = 1'b1;

    test_reset_values();
    test_threshold_register();
    test_mode_mismatch();
    test_scores();
    test_counters();
    test_clear_under_traffic();
    test_state_timers();
    test_counter_maxima();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_link_mgr failed");
    $finish;
  end

endmodule
