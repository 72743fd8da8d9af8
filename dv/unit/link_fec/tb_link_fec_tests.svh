// =============================================================================
// tb_link_fec_tests.svh
// Tests of the FEC link layer testbench
// =============================================================================

  // ---------------------------------------------------------------------------
  // Reference code against the example of the specification
  // ---------------------------------------------------------------------------
  task automatic check_reference_code();
    bit [2047:0] zero;
    bit [2047:0] coded;
    bit [2047:0] fixed;
    bit [7:0]    status;
    bit [23:0]   positions;
    verdict_t    v;
    zero = '0;
    snz_tb_fec_encode(zero, coded);
    check(coded[2047:2016] == 32'hA663_59F1, "idle flit CRC 0xA66359F1");
    check(coded[PARITY_LSB+:PARITY_W] == 64'hBE75_999D_1816_C06C,
          "idle flit parity 6C C0 16 18 9D 99 75 BE");
    v = judge(coded);
    check(v.good && v.corrected == '0, "idle flit clean");
    v = judge(add_symbol(coded, 1, 19, 8'h5A));
    check(v.good && v.corrected == 4'b0010 && v.lane[1] == (SMALL ? 3 : 19),
          "byte 77 corrected on its lane");
    coded[0] ^= 1'b1;
    coded[32] ^= 1'b1;
    snz_tb_fec_decode(coded, fixed, status, positions);
    check(status[1:0] == 2'd2 && !judge(coded).good, "bit 0 of bytes 0 and 4 uncorrectable");
  endtask

  // ---------------------------------------------------------------------------
  // Clean traffic and latency
  // ---------------------------------------------------------------------------
  task automatic test_latency();
    start_test("latency on an idle link");
    traffic(0, 1, 0, 0);
    finish("one flit", 5000);
    check(acc_latency == 3 + RX_LATENCY,
          $sformatf("delivery %0d clocks after the decoder input, expected %0d", acc_latency,
                    3 + RX_LATENCY));
    check(wire_replays[0] == 0 && wire_naks[1] == 0, "nothing replayed or requested");
  endtask

  task automatic test_clean(string name, bit full, int unsigned pct, longint flits);
    start_test(name);
    full_flits = full;
    traffic(0, flits, pct, 12);
    traffic(1, flits, pct, 12);
    finish(name, flits * BEATS * 4 + 20000);
    for (int d = 0; d < 2; d++) begin
      check(wire_replays[d] == 0 && wire_naks[d] == 0 && ev_timer[d] == 0 && ev_replays[d] == 0,
            $sformatf("direction %0d nothing replayed, requested or timed out", d));
      check(ev_crc[d] == 0 && ev_corr[d] == 0 && ev_dup[d] == 0 && ev_nak_drop[d] == 0,
            $sformatf("side %0d nothing counted on a clean link", d));
    end
    report(name);
  endtask

  // Saturation keeps the window open: a data flit in nearly every flit cycle
  task automatic test_saturation();
    longint flits;
    real    rate;
    start_test("saturation");
    full_flits = 1'b1;
    flits      = SMALL ? 2000 : 6000;
    traffic(0, flits, 0, 0);
    traffic(1, flits, 0, 0);
    finish("saturation", 40000 * BEATS);
    rate = real'(wire_data[0]) / real'(wire_flits[0]);
    $display("INFO saturation: %0d data flits in %0d flit cycles", wire_data[0], wire_flits[0]);
    check(rate > 0.9, $sformatf("data flits in %0.3f of flit cycles", rate));
  endtask

  // ---------------------------------------------------------------------------
  // Random faults
  // ---------------------------------------------------------------------------
  task automatic test_random(string name, int unsigned ppm, bit data_only, int unsigned symbols,
                             int unsigned pct, longint flits);
    start_test(name);
    traffic(0, flits, pct, 16);
    traffic(1, flits / 2, pct + 20, 16);
    for (int d = 0; d < 2; d++) begin
      lose_ppm[d]       = ppm;
      lose_data_only[d] = data_only;
      symbol_ppm[d]     = symbols;
    end
    finish(name, flits * BEATS * 40 + 200000);
    check(ppm == 0 || made_bad_total[0] + made_bad_total[1] > 0, "bad flits were made");
    check(ev_nak_drop[0] == 0 && ev_nak_drop[1] == 0, "no run dropped at the replay queue");
    check(retrains == 0, $sformatf("no retrain (%0d)", retrains));
    if (ppm == 0) begin
      check(wire_replays[0] == 0 && wire_replays[1] == 0, "corrected flits replay nothing");
      check(ev_seq[0] == 0 && ev_seq[1] == 0, "corrected flits find no run");
    end
    report(name);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases of the selective replay model (S1 to S9)
  // ---------------------------------------------------------------------------
  // S1: losses of 10, 12 and 13 within one round trip
  task automatic test_s1();
    start_test("S1 three losses in one round trip");
    logging[0] = 1'b1;
    logging[1] = 1'b1;
    traffic(0, 300, 0, 0);
    traffic(1, 50, 50, 8);
    lose_data(0, 10, 0);
    lose_data(0, 12, 0);
    lose_data(0, 13, 0);
    finish("S1", 50000 * BEATS);
    check(wire_naks[1] == 2 && found_requested[1] == 2,
          $sformatf("two runs requested (%0d)", wire_naks[1]));
    foreach (wire_log[1][i]) begin
      if (wire_log[1][i].nak_valid) begin
        check((wire_log[1][i].nak_first == 10 && wire_log[1][i].nak_count == 1)
              || (wire_log[1][i].nak_first == 12 && wire_log[1][i].nak_count == 2),
              $sformatf("run (%0d, %0d)", wire_log[1][i].nak_first, wire_log[1][i].nak_count));
      end
    end
    check(replay_list(0) == " 10 12 13", $sformatf("replayed%s", replay_list(0)));
    check(ev_replays[0] == 2 && ev_replayed[0] == 3, $sformatf("REPLAYS %0d, FLITS_REPLAYED %0d",
          ev_replays[0], ev_replayed[0]));
    check(ev_replay_st[0] == 1 && ev_no_prog[0] == 0, $sformatf("one head replay (%0d, %0d)",
          ev_replay_st[0], ev_no_prog[0]));
    check(ev_seq[1] == 2 && ev_dup[1] == 0 && ev_timer[0] == 0, "two runs found, no duplicate");
    check(ev_nak_rcv[0] == 2 && ev_nak_sent[1] == 2, "SELECTIVE_NAKS_SENT and _RECEIVED 2");
  endtask

  // S2: the NAK run and the timer replay of the oldest flit meet
  task automatic test_s2();
    start_test("S2 NAK run meets the timer replay");
    logging[0]        = 1'b1;
    replay_timeout    = 16'd60;
    retrain_threshold = 0;
    traffic(0, 11, 0, 0);
    lose_data(0, 10, 0);
    finish("S2", 20000 * BEATS);
    check(wire_replays_of[0].exists(10) && wire_replays_of[0][10] >= 2,
          $sformatf("flit 10 sent by the timer and by the run (%s)", replay_list(0)));
    check(ev_dup[1] >= 1, $sformatf("later copy dropped as a duplicate (%0d)", ev_dup[1]));
    check(ev_timer[0] >= 1 && ev_replay_st[0] >= 2, "timer and head NAK both reported");
    check(first_expiry[0] >= 60 && first_expiry[0] <= 63,
          $sformatf("first expiry %0d clocks after acknowledge progress or a head replay (60)",
                    first_expiry[0]));
    report("S2");
  endtask

  // S3: the replay of 25 arrives while 11 to 24 drain
  task automatic test_s3();
    start_test("S3 replay during a drain");
    logging[0] = 1'b1;
    traffic(0, 400, 0, 0);
    traffic(1, 400, 0, 0);
    full_flits = 1'b1;
    lose_data(0, 10, 0);
    lose_data(0, 25, 0);
    finish("S3", 50000 * BEATS);
    check(replay_list(0) == " 10 25", $sformatf("replayed%s", replay_list(0)));
    check(ev_dup[1] == 0, "no duplicate");
  endtask

  // S4: NAK timer of 2 fills the NAK send queue and the replay queue
  task automatic test_queue_full(string name, longint first, longint count);
    start_test(name);
    nak_storm         = 1'b1;
    nak_timeout       = 16'd2;
    replay_timeout    = 16'hffff;
    retrain_threshold = 0;
    traffic(0, first + count + 200, 0, 0);
    for (longint k = first; k < first + count; k++) lose_data(0, k, 0);
    finish(name, 200000 * BEATS);
    check(ev_nak_drop[0] > 0, $sformatf("NAKS_DROPPED %0d", ev_nak_drop[0]));
    check(retrains == 0 && ev_timer[0] == 0, "no retrain, no timer replay");
    report(name);
  endtask

  // S5: losses 506 to 515 make one run across the wrap
  task automatic test_s5();
    start_test("S5 run across the wrap");
    logging[0] = 1'b1;
    traffic(0, 700, 0, 0);
    traffic(1, 100, 60, 8);
    for (longint k = 506; k < 516; k++) lose_data(0, k, 0);
    finish("S5", 50000 * BEATS);
    check(wire_naks[1] == 1 && found_requested[1] == 1, $sformatf("one run (%0d)", wire_naks[1]));
    foreach (wire_log[1][i]) begin
      if (wire_log[1][i].nak_valid) begin
        check(wire_log[1][i].nak_first == 506 && wire_log[1][i].nak_count == 10,
              $sformatf("run (%0d, %0d) is (506, 10)", wire_log[1][i].nak_first,
                        wire_log[1][i].nak_count));
      end
    end
    check(replay_list(0) == " 506 507 508 509 510 511 512 513 514 515",
          $sformatf("replayed%s", replay_list(0)));
  endtask

  // S6 and finding 14: acknowledges held back until a timer replay arrives a
  // whole window behind e, at the wrap
  task automatic test_s6();
    start_test("S6 timer replay a window behind");
    retrain_threshold = 8;
    traffic(0, 2 * SEQ_MOD + 200, 0, 0);
    traffic(1, 2 * SEQ_MOD + 200, 0, 0);
    full_flits = 1'b1;
    wait_flits(0, SEQ_MOD - DEPTH / 2);
    blackout[1]    = 1'b1;
    replay_timeout = 16'd100;
    clocks(DEPTH * BEATS + 250);
    blackout[1] = 1'b0;
    finish("S6", 100000 * BEATS);
    check(ev_timer[0] > 0, "replay timer expired");
    check(ev_dup[1] > 0, $sformatf("timer replays dropped as duplicates (%0d)", ev_dup[1]));
    check(max_behind[1] >= DEPTH - 8, $sformatf("a duplicate %0d behind e", max_behind[1]));
    check(SMALL || max_behind[1] > 128, "large build: more than 128 behind");
    check(ev_seq[1] == 0 && wire_naks[1] == 0, "no run for the duplicates");
    report("S6");
  endtask

  // S7: losses of 10 and 15 and the NAK run of 15
  task automatic test_s7();
    start_test("S7 lost NAK run, NAK timer");
    logging[0]     = 1'b1;
    logging[1]     = 1'b1;
    nak_timeout    = 16'd300;
    replay_timeout = 16'd4000;
    traffic(0, 40, 0, 0);
    lose_data(0, 10, 0);
    lose_data(0, 15, 0);
    lose_nak_first[1] = 15;
    finish("S7", 50000 * BEATS);
    check(lose_nak_first[1] == -1, "the run of 15 was lost");
    check(replay_list(0) == " 10 15", $sformatf("replayed%s", replay_list(0)));
    check(timer_runs[1] >= 1 && ev_timer[0] == 0, "15 requested again by the NAK timer");
    check(first_timer_run[1] >= 300 && first_timer_run[1] <= 300 + 16 + 4 * BEATS,
          $sformatf("timer run on the lanes %0d clocks after e reached 15 (300)",
                    first_timer_run[1]));
  endtask

  // S8: timers of a few clocks, so a run waits while the timer replay lands
  task automatic test_s8();
    start_test("S8 short timers");
    nak_storm         = 1'b1;
    nak_timeout       = 16'd6;
    replay_timeout    = 16'd12;
    retrain_threshold = 0;
    traffic(0, 60, 0, 0);
    lose_data(0, 10, 0);
    lose_data(0, 11, 0);
    lose_data(0, 12, 0);
    finish("S8", 50000 * BEATS);
    report("S8");
  endtask

  // S9: a loss shows up at the receiver during a retrain
  task automatic test_s9();
    start_test("S9 run found during a retrain");
    traffic(0, 3000, 0, 0);
    traffic(1, 3000, 0, 0);
    wait_flits(0, 300);
    lose_kind[0][FLIT_DATA] = 1;
    clocks(DELAY + 3);
    fork
      do_retrain(1);
      begin
        clocks(1);
        lose_kind[0][FLIT_DATA] = 1;
      end
    join
    finish("S9", 200000 * BEATS);
    check(ev_seq[1] >= 1, "runs found");
    report("S9");
  endtask

  // ---------------------------------------------------------------------------
  // Window edge and whole-window runs
  // ---------------------------------------------------------------------------
  task automatic test_whole_window();
    start_test("whole window lost");
    traffic(0, DEPTH, 0, 0);
    for (longint k = 0; k < DEPTH; k++) lose_data(0, k, 0);
    finish("whole window", 100000 * BEATS);
    check(max_nak_count[1] == DEPTH, $sformatf("run of RETRY_DEPTH (%0d)", max_nak_count[1]));
    check(wire_replays[0] == DEPTH, $sformatf("each flit replayed once (%0d)", wire_replays[0]));
  endtask

  task automatic test_window_edge();
    longint x;
    start_test("loss at the window edge across the wrap");
    logging[1] = 1'b1;
    x          = SEQ_MOD - 12;
    traffic(0, x + 3 * DEPTH, 0, 0);
    traffic(1, 200, 50, 8);
    lose_data(0, x, 0);
    lose_data(0, x + DEPTH - 1, 0);
    lose_nak_first[1] = int'(x % SEQ_MOD);
    finish("window edge", 200000 * BEATS);
    begin
      bit edge_run;
      edge_run = 1'b0;
      foreach (wire_log[1][i]) begin
        if (wire_log[1][i].nak_valid && wire_log[1][i].nak_first == (x + DEPTH - 1) % SEQ_MOD) begin
          edge_run = 1'b1;
        end
      end
      check(edge_run, "run of the flit at e + RETRY_DEPTH - 1");
    end
    report("window edge");
  endtask

  // ---------------------------------------------------------------------------
  // Lost NAK, replay, idle and head replays
  // ---------------------------------------------------------------------------
  task automatic test_lost_kinds();
    // Flits before the first good one may be alignment markers (section 13.5)
    start_test("bad flits before the first good flit");
    lose_kind[0][FLIT_ANY] = 3;
    lose_kind[1][FLIT_ANY] = 3;
    link_down(20);
    clocks(200 * BEATS);
    finish("before the first good flit", 10000);
    check(made_bad[0][FLIT_IDLE] == 3 && made_bad[1][FLIT_IDLE] == 3, "three idle flits bad each way");
    check(ev_crc[0] == 0 && ev_crc[1] == 0 && ev_unc[1] == 0 && ev_bad_after[1] == 0,
          "bad flits before the first good flit not counted");

    start_test("lost idle flits");
    clocks(200 * BEATS);
    lose_kind[0][FLIT_IDLE] = 5;
    clocks(400 * BEATS);
    finish("lost idle", 10000);
    check(made_bad[0][FLIT_IDLE] == 5, "five idle flits bad");
    check(ev_crc[1] == 5 && ev_seq[1] == 0 && wire_replays[0] == 0 && wire_naks[1] == 0,
          "counted, no run, no replay");

    start_test("lost replay");
    traffic(0, 200, 0, 0);
    lose_data(0, 50, 0);
    lose_data(0, 50, 1);
    finish("lost replay", 50000 * BEATS);
    check(retrains == 0, "no retrain");
    report("lost replay");

    start_test("lost NAK run");
    traffic(0, 200, 0, 0);
    lose_data(0, 50, 0);
    lose_nak_first[1] = 50;
    finish("lost NAK", 50000 * BEATS);
    check(lose_nak_first[1] == -1 && retrains == 0, "run lost, no retrain");
    report("lost NAK");
  endtask

  // Finding 19: the oldest flit lost until the head replays retrain the link
  task automatic test_lost_head();
    start_test("head replay lost until a retrain");
    retrain_threshold = 3;
    traffic(0, SEQ_MOD + 400, 0, 0);
    traffic(1, 300, 30, 8);
    wait_flits(0, 40);
    lose_always[0] = 60;
    finish("lost head", 400000 * BEATS);
    check(retrains == 1, $sformatf("one retrain (%0d)", retrains));
    report("lost head");
  endtask

  // Three losses per round trip, repeated
  task automatic test_losses_one_trip();
    start_test("three losses per round trip");
    retrain_threshold = 3;
    traffic(0, 2000, 0, 0);
    for (int k = 0; k < 5; k++) begin
      lose_data(0, 100 + 300 * k, 0);
      lose_data(0, 140 + 300 * k, 0);
      lose_data(0, 180 + 300 * k, 0);
    end
    finish("one trip", 200000 * BEATS);
    check(retrains == 0, "no retrain");
    check(wire_replays[0] == 15 && ev_replays[0] == 15 && found_requested[1] == 15,
          $sformatf("fifteen runs and replays (%0d, %0d)", wire_replays[0], ev_replays[0]));
  endtask

  // ---------------------------------------------------------------------------
  // Retrain and link down with held flits
  // ---------------------------------------------------------------------------
  // Section 8.7.5: 10 lost, 11 to 20 held, retrain before any replay of 10
  task automatic test_retrain_backlog();
    start_test("retrain with held flits");
    logging[0]     = 1'b1;
    replay_timeout = 16'hffff;
    traffic(0, 21, 0, 0);
    lose_data(0, 10, 0);
    lose_kind[1][FLIT_NAK] = 1000;
    wait_delivered(0, 10);
    begin
      longint waited;
      waited = 0;
      while ((ack_abs[0] != 9 || wire_next[0] != 21) && waited < WAIT_LIMIT) begin
        @(negedge clk);
        waited++;
      end
    end
    clocks(DELAY + 20);
    check(delivered[0] == 10 && ack_abs[0] == 9, "10 missing, 11 to 20 held");
    lose_kind[1][FLIT_NAK] = 0;
    do_retrain(1);
    clocks(8 * BEATS);
    gen_limit[0] = 21 + 2 * DEPTH + 40;
    finish("retrain backlog", 100000 * BEATS);
    check(wire_replays_of[0].size() == 11, $sformatf("replay of 10 to 20 (%s)", replay_list(0)));
    check(ev_dup[1] == 10, $sformatf("copies of 11 to 20 dropped (%0d)", ev_dup[1]));
    check(ev_replay_st[0] == 1 && ev_no_prog[0] == 0,
          $sformatf("replay after the retrain reported once, without no_progress (%0d, %0d)",
                    ev_replay_st[0], ev_no_prog[0]));
    report("retrain backlog");
  endtask

  task automatic test_retrain_pulses();
    start_test("retrains under losses");
    traffic(0, 8000, 10, 8);
    traffic(1, 8000, 10, 8);
    lose_ppm[0] = 5000;
    lose_ppm[1] = 5000;
    for (int k = 0; k < 4; k++) begin
      clocks(rand_range(1500, 3000) * BEATS);
      faults_quiet = 1'b1;
      clocks(30);
      do_retrain(k % 2);
      clocks(40);
      faults_quiet = 1'b0;
    end
    finish("retrain pulses", 400000 * BEATS);
    report("retrain pulses");
  endtask

  task automatic test_link_down();
    start_test("link down with held flits");
    traffic(0, 4000, 0, 0);
    traffic(1, 4000, 20, 8);
    wait_flits(0, 500);
    lose_data(0, 520, 0);
    lose_kind[1][FLIT_NAK] = 1000;
    clocks(DELAY + 100);
    link_down(40);
    lose_kind[1][FLIT_NAK] = 0;
    check(local_ack[0] == 9'd511 && local_ack[1] == 9'd511, "acknowledge 511 after link-up");
    finish("link down", 200000 * BEATS);
    check(lost[0] > 0, $sformatf("held flits lost with the link (%0d)", lost[0]));
    report("link down");
  endtask

  // ---------------------------------------------------------------------------
  // Symbol errors, lanes, bad-flit runs and fatal flits
  // ---------------------------------------------------------------------------
  task automatic test_symbol_sweep();
    kind_e kinds [4];
    kinds = '{FLIT_DATA, FLIT_IDLE, FLIT_ANY, FLIT_DATA};
    start_test("symbol sweep");
    traffic(0, 3000, 40, 6);
    traffic(1, 500, 40, 6);
    for (int c = 0; c < int'(CODEWORDS); c++) begin
      for (int j = 0; j < int'(SYMBOLS); j++) begin
        symbol_reqs[0].push_back('{kinds[j%4], -1, c, j, 8'(rand_range(1, 255))});
      end
    end
    for (int j = 0; j < int'(SYMBOLS); j++) begin
      symbol_reqs[1].push_back('{FLIT_ANY, -1, j % CODEWORDS, j, 8'(rand_range(1, 255))});
    end
    finish("symbol sweep", 400000 * BEATS);
    check(symbol_reqs[0].size() == 0 && symbols_placed[0] == CODEWORDS * SYMBOLS,
          $sformatf("every symbol placed (%0d)", symbols_placed[0]));
    check(wire_replays[0] == 0 && wire_replays[1] == 0 && ev_seq[1] == 0,
          "corrected, no replay and no run");
    check(ev_corr[1] == CODEWORDS * SYMBOLS && ev_corr[0] == SYMBOLS,
          $sformatf("CORRECTED_FLITS %0d/%0d", ev_corr[1], ev_corr[0]));
  endtask

  task automatic test_lane_flit();
    int lane;
    start_test("one lane inverted in one flit");
    lane = rand_range(0, cfg_data_lanes(SMALL) - 1);
    traffic(0, 400, 0, 0);
    wait_flits(0, 100);
    symbol_reqs[0].push_back('{FLIT_DATA, lane, 0, 0, 8'h00});
    finish("lane flit", 50000 * BEATS);
    if (SMALL) begin
      check(ev_crc[1] == 1 && wire_replays[0] == 1, "small: one bad flit, replayed");
    end else begin
      check(ev_crc[1] == 0 && ev_corr[1] == 1 && wire_replays[0] == 0
            && ev_symbols[1][lane] == CODEWORDS, $sformatf("large: corrected on lane %0d", lane));
    end
  endtask

  task automatic test_bad_run();
    start_test("bad-flit run");
    bad_threshold = 16'd3;
    traffic(0, 600, 0, 0);
    wait_flits(0, 100);
    lose_kind[0][FLIT_ANY] = 3;
    finish("bad run", 100000 * BEATS);
    check(exp_bad_runs[1] == 1 && ev_bad_runs[1] == 1, $sformatf("one bad-flit run (%0d)",
          ev_bad_runs[1]));
    check(retrains == 1, "one retrain");
  endtask

  task automatic test_fatal();
    start_test("slot count 14");
    expect_fatal = 1'b1;
    traffic(1, 100, 0, 0);
    clocks(200 * BEATS);
    fatal_next[0] = 1'b1;
    fatal_window  = 1'b1;
    clocks(DELAY + 40);
    check(ev_fatal[1] == 1, $sformatf("fatal event (%0d)", ev_fatal[1]));
    check(ev_fatal[0] == 0, "no fatal event on the other side");
    link_down(40);
    fatal_window = 1'b0;
    expect_fatal = 1'b0;
    ev_fatal[1]  = 0;
    traffic(0, 300, 20, 8);
    traffic(1, 300, 20, 8);
    finish("after the fatal flit", 100000 * BEATS);
  endtask

  // ---------------------------------------------------------------------------
  // Order of the run
  // ---------------------------------------------------------------------------
  string only;

  function automatic bit selected(string name);
    if (only == "") return 1'b1;
    for (int i = 0; i + only.len() <= name.len(); i++) begin
      if (name.substr(i, i + only.len() - 1) == only) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic run_tests();
    if (!$value$plusargs("TEST=%s", only)) only = "";
    if (selected("test_latency")) test_latency();
    if (selected("test_clean")) test_clean("clean with gaps", 1'b0, 30, SMALL ? 1500 : 4000);
    if (selected("test_saturation")) test_saturation();
    if (selected("test_s1")) test_s1();
    if (selected("test_s2")) test_s2();
    if (selected("test_s3")) test_s3();
    if (selected("test_s5")) test_s5();
    if (selected("test_s7")) test_s7();
    if (selected("test_s8")) test_s8();
    if (selected("test_queue_full")) test_queue_full("S4 and queue full, 20 lost", 10, 20);
    if (selected("test_whole_window")) test_whole_window();
    if (selected("test_window_edge")) test_window_edge();
    if (selected("test_s6")) test_s6();
    if (selected("test_lost_kinds")) test_lost_kinds();
    if (selected("test_losses_one_trip")) test_losses_one_trip();
    if (selected("test_lost_head")) test_lost_head();
    if (selected("test_retrain_backlog")) test_retrain_backlog();
    if (selected("test_s9")) test_s9();
    if (selected("test_link_down")) test_link_down();
    if (selected("test_symbol_sweep")) test_symbol_sweep();
    if (selected("test_lane_flit")) test_lane_flit();
    if (selected("test_bad_run")) test_bad_run();
    if (selected("test_fatal")) test_fatal();
    if (selected("test_random")) test_random("symbols only", 0, 1'b0, 20000, 20, SMALL ? 1500 : 4000);
    if (selected("test_random")) test_random("losses 1e-3", 1000, 1'b0, 2000, 20, SMALL ? 3000 : 10000);
    if (selected("test_random")) test_random("losses 1e-2 data only", 10000, 1'b1, 0, 10, SMALL ? 2000 : 6000);
    if (selected("test_random")) test_random("losses 5e-2", 50000, 1'b0, 10000, 30, SMALL ? 1500 : 4000);
    if (selected("test_retrain_pulses")) test_retrain_pulses();
  endtask
