// =============================================================================
// tb_lane.sv
// Lane unit testbench with skewed loopback PHY
// =============================================================================

module tb_lane;
  import snz_pkg::*;

  parameter bit SMALL = 1'b0;

  // ---------------------------------------------------------------------------
  // Build and test constants
  // ---------------------------------------------------------------------------
  localparam int unsigned DATA_LANES  = cfg_data_lanes(SMALL);
  localparam int unsigned SPARE_LANES = cfg_spare_lanes(SMALL);
  localparam int unsigned BEATS       = cfg_beats(SMALL);
  localparam int unsigned PHYS_LANES  = DATA_LANES + SPARE_LANES;
  localparam int unsigned BEAT_W      = DATA_LANES * LANE_W;

  localparam logic [31:0] ALIGN_MARKER   = 32'hB4E1_7C2D;
  localparam int          ALIGN_PERIOD   = 32;
  localparam int          BASE_CLOCKS    = 1;
  localparam int          SKEW_CLOCKS    = 8;
  localparam int          HISTORY        = 16;
  localparam int          RUNS           = 8;
  localparam int          FLITS_PER_RUN  = 150;
  localparam int          ALIGN_TIMEOUT  = 4000;
  localparam int          RX_LATENCY     = 3;
  localparam int          TX_LATENCY     = 2;

  // PRBS-31 as the specification states it
  localparam logic [30:0] PRBS_SEED      = 31'h5A5A_5A5A;
  localparam int          PRBS_CLOCKS    = 100;
  localparam int          PRBS_LOCK_BY   = 40;
  localparam int          ERROR_LIMIT    = 7;

  // Broken lane kinds of the PHY
  localparam int          LANE_GOOD      = 0;
  localparam int          LANE_RANDOM    = 1;
  localparam int          LANE_STUCK_0   = 2;
  localparam int          LANE_STUCK_1   = 3;

  typedef logic [FLIT_W-1:0] flit_t;
  typedef logic [PHYS_LANES-1:0][LANE_W-1:0] lanes_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n;
  lanes_t                tx_lane;
  lanes_t                rx_lane;
  lane_mode_e            tx_mode;
  lane_mode_e            rx_mode;
  logic [PHYS_LANES-1:0] fail_map;
  logic [PHYS_LANES-1:0] prbs_fail;
  logic                  rx_aligned;
  logic [PHYS_LANES-1:0][7:0] lane_errors;
  logic                  tick;
  logic                  tx_valid;
  flit_t                 tx_flit;
  logic                  rx_valid;
  flit_t                 rx_flit;

  always #1 clk = ~clk;

  snz_lane #(
    .DATA_LANES  (DATA_LANES),
    .SPARE_LANES (SPARE_LANES),
    .BEATS       (BEATS)
  ) dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .o_phy_tx_lane   (tx_lane),
    .i_phy_rx_lane   (rx_lane),
    .i_tx_mode       (tx_mode),
    .i_rx_mode       (rx_mode),
    .i_tx_fail_map   (fail_map),
    .i_rx_fail_map   (fail_map),
    .o_rx_prbs_fail  (prbs_fail),
    .o_rx_aligned    (rx_aligned),
    .o_lane_errors   (lane_errors),
    .o_tick          (tick),
    .i_tx_flit_valid (tx_valid),
    .i_tx_flit       (tx_flit),
    .o_rx_flit_valid (rx_valid),
    .o_rx_flit       (rx_flit)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lane map as the specification states it
  // ---------------------------------------------------------------------------
  // Logical lane i uses the i-th physical lane, in ascending order, whose bit
  // in the fail map is 0.
  class lane_map;
    int phys_of[DATA_LANES];
    bit used[PHYS_LANES];

    function void build(logic [PHYS_LANES-1:0] map);
      int next;
      next = 0;
      foreach (used[p]) used[p] = 1'b0;
      for (int p = 0; p < PHYS_LANES; p++) begin
        if (!map[p] && next < DATA_LANES) begin
          phys_of[next] = p;
          used[p]       = 1'b1;
          next++;
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Behavioral PHY
  // ---------------------------------------------------------------------------
  // Each lane is delayed by clocks * 32 + offset bits. Lanes marked broken
  // carry random words or are stuck at 0 or 1 instead. A received bit can be
  // flipped at a set clock.
  class phy_model;
    int          clocks[PHYS_LANES];
    int          offset[PHYS_LANES];
    int          broken[PHYS_LANES];
    int          flip_lane;
    longint      flip_clock[$];
    int          flip_bit[$];
    logic [31:0] hist[PHYS_LANES][HISTORY];
    int          head;

    function void setup(bit zero_offsets, bit full_skew, logic [PHYS_LANES-1:0] map);
      int late;
      late = $urandom_range(PHYS_LANES - 1);
      flip_lane = -1;
      flip_clock.delete();
      flip_bit.delete();
      for (int p = 0; p < PHYS_LANES; p++) begin
        clocks[p] = BASE_CLOCKS + $urandom_range(SKEW_CLOCKS);
        offset[p] = zero_offsets ? 0 : $urandom_range(31);
        broken[p] = map[p] ? $urandom_range(LANE_STUCK_1, LANE_RANDOM) : LANE_GOOD;
        if (full_skew) begin
          clocks[p] = BASE_CLOCKS + ((p == late) ? SKEW_CLOCKS : 0);
        end
      end
      if (full_skew) begin
        clocks[(late + 1) % PHYS_LANES] = BASE_CLOCKS;
      end
    endfunction

    // Clocks from a lane word on the wire until it is whole at the receiver
    function int arrival(int p);
      return clocks[p] + ((offset[p] != 0) ? 1 : 0);
    endfunction

    function int worst_arrival(lane_map map);
      int worst;
      worst = 0;
      for (int p = 0; p < PHYS_LANES; p++) begin
        if (map.used[p] && arrival(p) > worst) worst = arrival(p);
      end
      return worst;
    endfunction

    function lanes_t step(lanes_t tx, longint now);
      lanes_t      rx;
      logic [63:0] pair;
      head = (head + 1) % HISTORY;
      for (int p = 0; p < PHYS_LANES; p++) begin
        hist[p][head] = tx[p];
      end
      for (int p = 0; p < PHYS_LANES; p++) begin
        pair = {hist[p][(head - clocks[p] + HISTORY) % HISTORY],
                hist[p][(head - clocks[p] - 1 + HISTORY) % HISTORY]};
        rx[p] = (offset[p] == 0) ? pair[63:32] : 32'(pair >> (32 - offset[p]));
        case (broken[p])
          LANE_RANDOM:  rx[p] = $urandom();
          LANE_STUCK_0: rx[p] = '0;
          LANE_STUCK_1: rx[p] = '1;
          default: ;
        endcase
      end
      if (flip_clock.size() > 0 && flip_clock[0] == now) begin
        rx[flip_lane][flip_bit[0]] = ~rx[flip_lane][flip_bit[0]];
        void'(flip_clock.pop_front());
        void'(flip_bit.pop_front());
      end
      return rx;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Bit-serial PRBS-31 model
  // ---------------------------------------------------------------------------
  // Bit n of a lane is bit n-28 xor bit n-31. Before the first word the last
  // 31 bits are the seed of the lane, the earliest in seed bit 0.
  class prbs_model;
    bit hist[PHYS_LANES][31];

    function void restart();
      logic [30:0] seed;
      for (int p = 0; p < PHYS_LANES; p++) begin
        seed = PRBS_SEED ^ 31'(p);
        for (int j = 0; j < 31; j++) hist[p][j] = seed[j];
      end
    endfunction

    function logic [31:0] next_word(int p);
      logic [31:0] word;
      bit          b;
      for (int k = 0; k < 32; k++) begin
        b = hist[p][3] ^ hist[p][0];
        for (int j = 0; j < 30; j++) hist[p][j] = hist[p][j+1];
        hist[p][30] = b;
        word[k]     = b;
      end
      return word;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard entries
  // ---------------------------------------------------------------------------
  class sent_flit;
    flit_t   data;
    longint  drive_clock;
    longint  wire_clock;
  endclass

  lane_map   map  = new();
  phy_model  phy  = new();
  prbs_model prbs = new();
  lane_mode_e last_wire_mode = LANE_OFF;
  int        prbs_words = 0;
  sent_flit  drive_q[$];
  sent_flit  rx_q[$];
  longint    cyc = 0;
  bit        driving = 1'b0;
  int        mon_phase = -1;
  flit_t     mon_flit;
  int        tx_latency = -1;
  longint    last_rx_valid = -1;
  bit        rx_started = 1'b0;
  int        worst_arrival = 0;
  longint    first_marker_clock = -1;
  longint    aligned_clock = -1;

  function automatic flit_t random_flit();
    flit_t f;
    for (int w = 0; w < FLIT_W / 32; w++) begin
      f[32*w+:32] = $urandom();
    end
    return f;
  endfunction

  function automatic bit pattern_only(flit_t f);
    for (int w = 0; w < FLIT_W / 32; w++) begin
      if (f[32*w+:32] != '0 && f[32*w+:32] != ALIGN_MARKER) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit monitor, decoding the wire by the specification
  // ---------------------------------------------------------------------------
  // The wire shows a mode change TX_LATENCY clocks after the mode input
  // changes, and this monitor samples the mode one clock after the DUT does.
  lane_mode_e mode_hist[TX_LATENCY];

  task automatic monitor_tx(lanes_t tx);
    lane_mode_e        wire_mode;
    logic [BEAT_W-1:0] beat;
    bit                all_marker;
    bit                all_zero;
    sent_flit          s;
    logic [31:0]       expect_word;
    for (int k = TX_LATENCY - 1; k > 0; k--) begin
      mode_hist[k] = mode_hist[k-1];
    end
    mode_hist[0] = tx_mode;
    wire_mode    = mode_hist[TX_LATENCY-1];

    // PRBS on every physical lane, otherwise zeros on unused lanes
    if (wire_mode == LANE_PRBS) begin
      if (last_wire_mode != LANE_PRBS) prbs.restart();
      for (int p = 0; p < PHYS_LANES; p++) begin
        expect_word = prbs.next_word(p);
        check(tx[p] == expect_word,
              $sformatf("PRBS lane %0d word %h, expected %h at %0d", p, tx[p], expect_word, cyc));
      end
      prbs_words++;
    end else begin
      for (int p = 0; p < PHYS_LANES; p++) begin
        if (!map.used[p]) begin
          check(tx[p] == '0, $sformatf("unused lane %0d not zero at %0d", p, cyc));
        end
      end
    end
    last_wire_mode = wire_mode;
    for (int i = 0; i < DATA_LANES; i++) begin
      beat[32*i+:32] = tx[map.phys_of[i]];
    end
    all_marker = (beat == {DATA_LANES{ALIGN_MARKER}});
    all_zero   = (beat == '0);
    if (mon_phase >= 0) mon_phase = (mon_phase + 1) % ALIGN_PERIOD;

    if (wire_mode == LANE_ALIGN) begin
      if (all_marker) begin
        if (mon_phase >= 0) check(mon_phase == 0, $sformatf("marker at phase %0d", mon_phase));
        mon_phase = 0;
        if (first_marker_clock < 0) first_marker_clock = cyc;
      end else begin
        if (mon_phase == 0) check(1'b0, $sformatf("marker missing after 32 clocks at %0d", cyc));
        check(all_zero, $sformatf("alignment pattern not zero at %0d", cyc));
      end
    end

    if (wire_mode != LANE_DATA) begin
      mon_flit = '0;
    end else if (mon_phase >= 0) begin
      mon_flit[BEAT_W*(mon_phase%BEATS)+:BEAT_W] = beat;
      if ((mon_phase % BEATS) == BEATS - 1) begin
        if (drive_q.size() > 0 && mon_flit != '0) begin
          s = drive_q.pop_front();
          check(mon_flit == s.data, $sformatf("tx flit mismatch at %0d", cyc));
          s.wire_clock = cyc;
          if (tx_latency < 0) tx_latency = int'(cyc - s.drive_clock);
          check(int'(cyc - s.drive_clock) == tx_latency, $sformatf("tx latency %0d, first flit %0d", cyc - s.drive_clock, tx_latency));
          if (BEATS == 1) begin
            check(int'(cyc - s.drive_clock) == TX_LATENCY,
                  $sformatf("tx latency %0d", cyc - s.drive_clock));
          end
          rx_q.push_back(s);
        end else begin
          check(mon_flit == '0, $sformatf("unexpected tx flit at %0d", cyc));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Receive checker
  // ---------------------------------------------------------------------------
  task automatic check_rx();
    sent_flit s;
    if (rx_mode != LANE_DATA) begin
      rx_started = 1'b0;
    end
    if (!rx_valid) begin
      if (rx_started && cyc - last_rx_valid >= BEATS) begin
        check(1'b0, $sformatf("rx valid gap at %0d", cyc));
        rx_started = 1'b0;
      end
      return;
    end
    check(rx_mode == LANE_DATA, "rx valid outside data mode");
    if (last_rx_valid >= 0 && rx_started) begin
      check(cyc - last_rx_valid == BEATS, $sformatf("rx valid spacing %0d", cyc - last_rx_valid));
    end
    last_rx_valid = cyc;
    rx_started    = 1'b1;
    if (rx_q.size() == 0) begin
      check(pattern_only(rx_flit), $sformatf("rx flit with nothing sent at %0d", cyc));
      return;
    end
    s = rx_q[0];
    if (rx_flit != s.data && pattern_only(rx_flit) && cyc < s.wire_clock + worst_arrival + RX_LATENCY) begin
      return;
    end
    void'(rx_q.pop_front());
    check(rx_flit == s.data, $sformatf("rx flit mismatch at %0d", cyc));
    if (rx_flit != s.data) begin
      for (int w = 0; w < FLIT_W / 32; w++) begin
        if (rx_flit[32*w+:32] != s.data[32*w+:32]) begin
          $display("  word %0d got %h expected %h", w, rx_flit[32*w+:32], s.data[32*w+:32]);
        end
      end
    end
    check(cyc == s.wire_clock + worst_arrival + RX_LATENCY,
          $sformatf("rx latency %0d, expected %0d", cyc - s.wire_clock - worst_arrival,
                    RX_LATENCY));
  endtask

  // ---------------------------------------------------------------------------
  // Per-clock activity on the falling edge
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    sent_flit s;
    cyc++;
    if (rst_n) begin
      monitor_tx(tx_lane);
      check_rx();
      if (rx_aligned && aligned_clock < 0) aligned_clock = cyc;
    end
    rx_lane <= phy.step(tx_lane, cyc);
    if (driving && tick && tx_mode == LANE_DATA) begin
      s             = new();
      s.data        = random_flit();
      s.drive_clock = cyc;
      drive_q.push_back(s);
      tx_valid <= 1'b1;
      tx_flit  <= s.data;
    end else begin
      tx_valid <= 1'b0;
      tx_flit  <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------
  task automatic wait_clocks(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic run(int index);
    logic [PHYS_LANES-1:0] new_map;
    logic [PHYS_LANES-1:0] expect_fail;
    int                    expect_errors[PHYS_LANES];
    int                    failing;
    int                    flips;
    int                    sent;
    int                    waited;
    longint                start;

    // Fresh broken lanes and delays with the link idle
    tx_mode <= LANE_OFF;
    rx_mode <= LANE_OFF;
    driving  = 1'b0;
    if (index % 3 == 0) begin
      rst_n <= 1'b0;
      wait_clocks(4);
      rst_n <= 1'b1;
    end
    new_map = '0;
    failing = (index == 0) ? 0 : $urandom_range(SPARE_LANES);
    for (int k = 0; k < failing; k++) begin
      new_map[$urandom_range(PHYS_LANES - 1)] = 1'b1;
    end
    failing = $countones(new_map);
    fail_map <= '0;
    map.build('0);
    phy.setup(index == 1, index == 2 || index == 5, new_map);
    mon_phase     = -1;
    rx_started    = 1'b0;
    last_rx_valid = -1;
    wait_clocks(HISTORY);

    // Bit errors on one good lane in odd runs. An isolated error at word bit
    // k breaks the check of bits k, k+28 and k+31, which lie in one word for
    // k = 0 and in two words otherwise.
    expect_fail = new_map;
    foreach (expect_errors[p]) expect_errors[p] = 0;
    start = cyc;
    if (index % 2 == 1) begin
      do phy.flip_lane = $urandom_range(PHYS_LANES - 1); while (new_map[phy.flip_lane]);
      flips = $urandom_range((failing < SPARE_LANES) ? 6 : 3, 1);
      for (int e = 0; e < flips; e++) begin
        phy.flip_clock.push_back(start + PRBS_LOCK_BY + 4 * e);
        phy.flip_bit.push_back((e == 0) ? 0 : $urandom_range(31));
        expect_errors[phy.flip_lane] += (phy.flip_bit[e] == 0) ? 1 : 2;
      end
      if (expect_errors[phy.flip_lane] > ERROR_LIMIT) expect_fail[phy.flip_lane] = 1'b1;
    end

    // PRBS step
    prbs_words = 0;
    tx_mode <= LANE_PRBS;
    rx_mode <= LANE_PRBS;
    wait_clocks(PRBS_CLOCKS + $urandom_range(20));
    rx_mode <= LANE_OFF;
    wait_clocks(4);
    check(prbs_words >= PRBS_CLOCKS, $sformatf("run %0d: %0d PRBS words checked", index, prbs_words));
    check(phy.flip_clock.size() == 0, $sformatf("run %0d: bit errors left over", index));
    check(prbs_fail == expect_fail,
          $sformatf("run %0d: fail map %b, expected %b", index, prbs_fail, expect_fail));
    for (int p = 0; p < PHYS_LANES; p++) begin
      check(lane_errors[p] == 8'(expect_errors[p]),
            $sformatf("run %0d: lane %0d counted %0d errors, expected %0d", index, p,
                      lane_errors[p], expect_errors[p]));
    end
    tx_mode <= LANE_OFF;
    wait_clocks(HISTORY);

    // Repair with the map found by PRBS
    new_map = prbs_fail;
    fail_map <= new_map;
    map.build(new_map);
    worst_arrival = phy.worst_arrival(map);

    // Alignment
    first_marker_clock = -1;
    aligned_clock      = -1;
    tx_mode <= LANE_ALIGN;
    rx_mode <= LANE_ALIGN;
    waited = 0;
    while (!rx_aligned && waited < ALIGN_TIMEOUT) begin
      wait_clocks(1);
      waited++;
    end
    check(rx_aligned, $sformatf("run %0d not aligned after %0d clocks", index, waited));
    if (!rx_aligned) begin
      $display("  locked %b used %b deskew %0d", dut.u_rx.locked, dut.u_rx.used_r, dut.u_rx.deskew_r);
    end

    // The first marker is the candidate, the second confirms the lock, the
    // third period is measured and the deskewed markers of the fourth set
    // o_rx_aligned, as every word, RX_LATENCY clocks after the last lane.
    wait_clocks(1);
    check(aligned_clock == first_marker_clock + 3 * ALIGN_PERIOD + worst_arrival + RX_LATENCY,
          $sformatf("run %0d: aligned %0d clocks after the first marker, expected %0d", index,
                    aligned_clock - first_marker_clock, 3 * ALIGN_PERIOD + worst_arrival + RX_LATENCY));
    wait_clocks($urandom_range(40));

    // Data
    tx_mode <= LANE_DATA;
    rx_mode <= LANE_DATA;
    driving  = 1'b1;
    sent     = 0;
    while (sent < FLITS_PER_RUN) begin
      wait_clocks(1);
      if (tx_valid) sent++;
    end
    driving = 1'b0;
    wait_clocks(SKEW_CLOCKS + 64);
    check(drive_q.size() == 0, $sformatf("run %0d: %0d flits never on the wire", index, drive_q.size()));
    check(rx_q.size() == 0, $sformatf("run %0d: %0d flits never received", index, rx_q.size()));
    drive_q.delete();
    rx_q.delete();
    for (int p = 0; p < PHYS_LANES; p++) begin
      check(lane_errors[p] == 8'(expect_errors[p]),
            $sformatf("run %0d: lane %0d error count not held", index, p));
    end
    $display("run %0d: failing lanes %b, worst arrival %0d clocks, aligned after %0d clocks",
             index, new_map, worst_arrival, waited);
    if (phy.flip_lane >= 0) begin
      $display("run %0d: lane %0d took %0d word errors", index, phy.flip_lane,
               expect_errors[phy.flip_lane]);
    end
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    rst_n    = 1'b0;
    tx_mode  = LANE_OFF;
    rx_mode  = LANE_OFF;
    fail_map = '0;
    tx_valid = 1'b0;
    tx_flit  = '0;
    rx_lane  = '0;
    foreach (mode_hist[k]) mode_hist[k] = LANE_OFF;
    for (int r = 0; r < RUNS; r++) begin
      run(r);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "lane testbench failed");
    end
    $finish;
  end

endmodule
