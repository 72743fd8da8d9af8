// =============================================================================
// snz_tb_fec2_tests.svh
// FEC mode backlog, reset, register and target tests
// =============================================================================

typedef class snz_tb_tests;
typedef class snz_tb_reg_tests;

class snz_tb_fec2_tests;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam bit [11:0]   BUILD             = 12'h004;
  localparam bit [11:0]   LINK_CTRL         = 12'h010;
  localparam bit [11:0]   LINK_STATUS       = 12'h014;
  localparam bit [11:0]   REPLAY_TIMEOUT    = 12'h030;
  localparam bit [11:0]   NAK_TIMEOUT       = 12'h034;
  localparam bit [11:0]   RETRAIN_THRESHOLD = 12'h038;
  localparam bit [11:0]   LANE_THRESHOLD    = 12'h048;
  localparam bit [11:0]   IRQ_STATUS        = 12'h050;
  localparam bit [11:0]   IRQ_ENABLE        = 12'h054;
  localparam bit [11:0]   COUNTERS          = 12'h100;
  localparam bit [11:0]   CORRECTED_SYMBOLS = 12'h500;
  localparam bit [31:0]   IRQ_MODE_MISMATCH = 32'h0000_0080;
  localparam bit [31:0]   IRQ_LANE_RUN      = 32'h1000_0000;
  localparam bit [31:0]   IRQ_LINK_UP       = 32'h0000_0001;
  localparam bit [31:0]   IRQ_LINK_DOWN     = 32'h0000_0002;
  localparam bit [31:0]   LANE_DEFAULT      = 32'd256;
  localparam bit [3:0]    STATE_HANDSHAKE   = 4'd1;
  localparam bit [31:0]   LONG_TIMEOUT      = 32'd65535;

  // Link counters 0x100 to 0x148, in address order
  localparam int unsigned COUNTS            = 19;
  localparam int unsigned CRC_ERRORS        = 0;
  localparam int unsigned SEQ_ERRORS        = 1;
  localparam int unsigned DUPLICATES        = 2;
  localparam int unsigned NAKS_SENT         = 3;
  localparam int unsigned NAKS_RECEIVED     = 4;
  localparam int unsigned REPLAYS           = 5;
  localparam int unsigned REPLAY_TIMEOUTS   = 6;
  localparam int unsigned RETRAINS          = 7;
  localparam int unsigned LINK_DOWNS        = 8;
  localparam int unsigned BAD_FLIT_RUNS     = 9;
  localparam int unsigned CORRECTED_FLITS   = 10;
  localparam int unsigned UNCORRECTABLE     = 11;
  localparam int unsigned BAD_AFTER         = 12;
  localparam int unsigned SNAKS_SENT        = 13;
  localparam int unsigned SNAKS_RECEIVED    = 14;
  localparam int unsigned NAKS_DROPPED      = 15;
  localparam int unsigned FLITS_REPLAYED    = 16;
  localparam int unsigned MODE_MISMATCHES   = 17;
  localparam int unsigned LANE_RUNS         = 18;

  // First lost number of the backlog tests, as in the specification's example
  localparam int unsigned LOST              = 100;

  static function string die_name(int unsigned d);
    return d == 0 ? "A" : "B";
  endfunction

  static function string counter_name(int unsigned i);
    string names [COUNTS] = '{"CRC_ERRORS", "SEQ_ERRORS", "DUPLICATES", "NAKS_SENT", "NAKS_RECEIVED", "REPLAYS",
                              "REPLAY_TIMEOUTS", "RETRAINS", "LINK_DOWNS", "BAD_FLIT_RUNS", "CORRECTED_FLITS",
                              "UNCORRECTABLE_FLITS", "BAD_AFTER_CORRECTION", "SELECTIVE_NAKS_SENT",
                              "SELECTIVE_NAKS_RECEIVED", "NAKS_DROPPED", "FLITS_REPLAYED", "MODE_MISMATCHES",
                              "LANE_CORRECTION_RUNS"};
    return names[i];
  endfunction

  static function bit [11:0] counter_addr(int unsigned i);
    return 12'(COUNTERS + 4 * i);
  endfunction

  static function string build_name(snz_tb_env env);
    return env.cfg.is_small ? "small" : "large";
  endfunction

  // BUILD bits 23:0 of the FEC builds as the register section of FEC mode
  // gives them, and the release 1.0 fields above
  static function bit [31:0] fec_build_value(snz_tb_env env);
    return env.cfg.is_small ? 32'h1001_1023 : 32'h1004_4042;
  endfunction

  // Logical lane of symbol j of any codeword
  static function int unsigned symbol_lane(snz_tb_env env, int unsigned symbol);
    return env.cfg.is_small ? symbol % 16 : symbol;
  endfunction

  // ---------------------------------------------------------------------------
  // Counter snapshots
  // ---------------------------------------------------------------------------
  static task snapshot(snz_tb_env env, int unsigned d, output longint value [COUNTS]);
    bit [31:0] word;
    for (int i = 0; i < COUNTS; i++) begin
      env.read_reg(d, counter_addr(i), word);
      value[i] = word;
    end
  endtask

  static task show(snz_tb_env env, string label, longint base [2][COUNTS], longint now [2][COUNTS]);
    for (int d = 0; d < 2; d++) begin
      string text;
      text = "";
      for (int i = 0; i < COUNTS; i++) begin
        if (now[d][i] != base[d][i]) text = {text, $sformatf(" %s +%0d", counter_name(i), now[d][i] - base[d][i])};
      end
      $display("MEASURE %s die %s:%s", label, die_name(d), text.len() == 0 ? " no counter changed" : text);
    end
  endtask

  static function void expect_delta(longint base [2][COUNTS], longint now [2][COUNTS], int unsigned d,
                                    int unsigned i, longint expected, string label);
    snz_tb_log::check(now[d][i] - base[d][i] == expected,
                      $sformatf("%s: die %s %s rose by %0d, expected %0d", label, die_name(d), counter_name(i),
                                now[d][i] - base[d][i], expected));
  endfunction

  static function void expect_rise(longint base [2][COUNTS], longint now [2][COUNTS], int unsigned d,
                                   int unsigned i, longint least, string label);
    snz_tb_log::check(now[d][i] - base[d][i] >= least,
                      $sformatf("%s: die %s %s rose by %0d, expected at least %0d", label, die_name(d),
                                counter_name(i), now[d][i] - base[d][i], least));
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic and waits
  // ---------------------------------------------------------------------------
  // Saturated 64-byte packets from die d only
  static function void one_way(snz_tb_env env, int unsigned d);
    env.traffic(64, 64, 1, 0, 0);
    for (int p = 0; p < env.cfg.ports; p++) env.drv[d][p].pkt_limit = 64'd1_000_000_000;
    env.model.last_progress = snz_tb_cycle;
  endfunction

  // Waits until the lane monitor of die d has seen count new data flits
  static task wait_data(snz_tb_env env, int unsigned d, longint count, longint timeout, string label);
    longint start_cycle;
    start_cycle = snz_tb_cycle;
    while (env.lmon[d].data_new < count && snz_tb_cycle - start_cycle < timeout) env.clocks(4);
    snz_tb_log::check(env.lmon[d].data_new >= count,
                      $sformatf("%s: %s carried %0d new data flits in %0d clocks, expected %0d", label,
                                env.lmon[d].name, env.lmon[d].data_new, timeout, count));
  endtask

  // Waits until no new data flit has crossed for quiet clocks, the window full
  static task wait_window_full(snz_tb_env env, int unsigned d, longint quiet, longint timeout, string label);
    longint start_cycle;
    longint last_count;
    longint last_change;
    start_cycle = snz_tb_cycle;
    last_count  = env.lmon[d].data_new;
    last_change = snz_tb_cycle;
    while (snz_tb_cycle - last_change < quiet && snz_tb_cycle - start_cycle < timeout) begin
      env.clocks(4);
      if (env.lmon[d].data_new != last_count) begin
        last_count  = env.lmon[d].data_new;
        last_change = snz_tb_cycle;
      end
    end
    snz_tb_log::check(snz_tb_cycle - last_change >= quiet,
                      $sformatf("%s: %s still carried new data flits after %0d clocks", label, env.lmon[d].name,
                                timeout));
  endtask

  // Waits until both directions have left the data mode breaks times and
  // carry flits again
  static task wait_breaks(snz_tb_env env, longint breaks, longint timeout, string label);
    longint start_cycle;
    bit     done;
    start_cycle = snz_tb_cycle;
    done        = 1'b0;
    while (!done && snz_tb_cycle - start_cycle < timeout) begin
      env.clocks(16);
      done = env.lmon[0].data_breaks >= breaks && env.lmon[1].data_breaks >= breaks && env.lmon[0].in_data
             && env.lmon[1].in_data;
    end
    snz_tb_log::check(done, $sformatf("%s: %0d retrain(s) not done within %0d clocks (breaks %0d and %0d)", label,
                                      breaks, timeout, env.lmon[0].data_breaks, env.lmon[1].data_breaks));
  endtask

  static function void expect_breaks(snz_tb_env env, longint breaks, string label);
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].data_breaks == breaks,
                        $sformatf("%s: %s left the data mode %0d time(s), expected %0d", label, env.lmon[d].name,
                                  env.lmon[d].data_breaks, breaks));
    end
  endfunction

  // The data flit that is the index-th new one of the session (its number is
  // index mod 512) is sent, then replayed before its number comes round
  // again, and a NAK run for it is on the lanes of die B since clock since
  static task expect_replayed(snz_tb_env env, longint index, longint since, longint timeout, string label);
    longint      start_cycle;
    int unsigned seq;
    bit          asked;
    seq         = index % 512;
    start_cycle = snz_tb_cycle;
    while (env.lmon[0].data_new <= index && snz_tb_cycle - start_cycle < timeout) env.clocks(1);
    while (env.lmon[0].fec_sent_count[seq] < 2 && env.lmon[0].data_new < index + 400
           && snz_tb_cycle - start_cycle < timeout) begin
      env.clocks(1);
    end
    snz_tb_log::check(env.lmon[0].data_new > index && env.lmon[0].fec_sent_count[seq] >= 2,
                      $sformatf("%s: flit %0d (number %0d) sent %0d time(s) in its lap, expected a replay", label,
                                index, seq, env.lmon[0].fec_sent_count[seq]));
    asked = 1'b0;
    foreach (env.lmon[1].nak_run_first[i]) begin
      if (env.lmon[1].nak_run_time[i] >= since
          && 9'(seq - env.lmon[1].nak_run_first[i]) < env.lmon[1].nak_run_count[i]) begin
        asked = 1'b1;
      end
    end
    snz_tb_log::check(asked, $sformatf("%s: no NAK run for number %0d after clock %0d", label, seq, since));
  endtask

  // ---------------------------------------------------------------------------
  // Head replay lost until the no-progress count retrains (finding 19)
  // ---------------------------------------------------------------------------
  // The far NAK timer is held off, so after the found run the head of A->B is
  // replayed by the replay timer alone. Flit 100 is lost at its first send,
  // in the found run and in the first two timer replays, which makes the
  // reset retrain_threshold of 4 with the third expiry. Flit 101 is in the
  // replay after the retrain, and 613 is lost one lap later. Registers are
  // read only at the start and the end, because a snapshot lasts longer
  // than a lap of the small build.
  static task fec_lost_head_replay(snz_tb_env env);
    longint      base [2][COUNTS];
    longint      now [2][COUNTS];
    longint      lap_time;
    int unsigned threshold;
    string       label;
    label     = "fec_lost_head_replay";
    threshold = 4;
    env.bring_up();
    env.write_reg(1, NAK_TIMEOUT, LONG_TIMEOUT);
    for (int d = 0; d < 2; d++) snapshot(env, d, base[d]);
    for (int k = 0; k < int'(threshold); k++) env.lmon[0].lose_data(LOST, k);
    one_way(env, 0);

    wait_breaks(env, 1, 100000, label);
    lap_time = snz_tb_cycle;
    env.lmon[0].lose_data(LOST + 1, 0);
    snz_tb_log::check(env.lmon[0].fec_bad_data == threshold,
                      $sformatf("%s: %0d data flits made bad before the retrain, expected the %0d sends of flit %0d",
                                label, env.lmon[0].fec_bad_data, threshold, LOST));
    env.model.last_progress = snz_tb_cycle;
    expect_replayed(env, LOST + 1 + 512, lap_time, 200000, {label, ", lap loss"});
    wait_data(env, 0, LOST + 1 + 512 + 200, 200000, label);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) snapshot(env, d, now[d]);
    show(env, label, base, now);
    for (int d = 0; d < 2; d++) expect_delta(base, now, d, RETRAINS, 1, label);
    expect_delta(base, now, 0, REPLAY_TIMEOUTS, threshold - 1, label);
    expect_delta(base, now, 1, SEQ_ERRORS, 2, label);
    snz_tb_log::check(env.lmon[0].fec_bad_data == threshold + 1,
                      $sformatf("%s: %0d data flits made bad, expected %0d", label, env.lmon[0].fec_bad_data,
                                threshold + 1));
    expect_breaks(env, 1, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Backlog drain with replays, duplicates and a second loss (finding 17)
  // ---------------------------------------------------------------------------
  // Both directions saturated. Die B's NAK timer is set well below the round
  // trip, so it asks for the lost head again before its replay arrives and
  // the extra copies reach B as duplicates while the held flits drain. The
  // no-progress retrain is off because those runs are head replays.
  static task fec_backlog_replay(snz_tb_env env);
    longint base [2][COUNTS];
    longint now [2][COUNTS];
    longint replays0;
    longint start_cycle;
    longint second;
    longint second_time;
    string  label;
    label = "fec_backlog_replay";
    env.bring_up();
    env.write_reg(0, RETRAIN_THRESHOLD, 32'd0);
    env.write_reg(1, RETRAIN_THRESHOLD, 32'd0);
    env.write_reg(1, NAK_TIMEOUT, 32'd40);
    for (int d = 0; d < 2; d++) snapshot(env, d, base[d]);
    env.lmon[0].lose_data(LOST, 0);
    env.traffic(64, 64, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);

    // Second loss once the replay of the first is on the wire
    wait_data(env, 0, LOST + 1, 50000, label);
    replays0    = env.lmon[0].replays;
    start_cycle = snz_tb_cycle;
    while (env.lmon[0].replays == replays0 && snz_tb_cycle - start_cycle < 20000) env.clocks(1);
    snz_tb_log::check(env.lmon[0].replays != replays0, {label, ": no replay of the lost flit"});
    second      = env.lmon[0].data_new + 4;
    second_time = snz_tb_cycle;
    env.lmon[0].lose_data(second % 512, 0);
    snz_tb_log::info($sformatf("%s: replay of %0d seen, flit %0d to be lost in the drain", label, LOST, second));
    expect_replayed(env, second, second_time, 20000, {label, ", loss in the drain"});
    env.clocks(env.cfg.is_small ? 20000 : 8000);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) snapshot(env, d, now[d]);
    show(env, label, base, now);
    $display("MEASURE %s: %s %0d data flits made bad, %0d replay flits", label, env.lmon[0].name,
             env.lmon[0].fec_bad_data, env.lmon[0].replays);
    snz_tb_log::check(env.lmon[0].fec_bad_data == 2,
                      $sformatf("%s: %0d data flits made bad, expected 2", label, env.lmon[0].fec_bad_data));
    expect_delta(base, now, 1, SEQ_ERRORS, 2, label);
    expect_rise(base, now, 1, DUPLICATES, 1, label);
    expect_rise(base, now, 0, FLITS_REPLAYED, 3, label);
    for (int d = 0; d < 2; d++) expect_delta(base, now, d, RETRAINS, 0, label);
    expect_breaks(env, 0, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Register retrain with a full backlog held (finding 19)
  // ---------------------------------------------------------------------------
  // Flit 100 is lost at its first send and in its found-run replay, and both
  // timers are held off, so die B holds every later flit of the window when
  // the retrain is written.
  static task fec_retrain_backlog(snz_tb_env env);
    longint base [2][COUNTS];
    longint now [2][COUNTS];
    longint held;
    longint replays0;
    longint sent;
    longint lap_time;
    string  label;
    label = "fec_retrain_backlog";
    env.bring_up();
    env.write_reg(0, REPLAY_TIMEOUT, LONG_TIMEOUT);
    env.write_reg(1, NAK_TIMEOUT, LONG_TIMEOUT);
    for (int d = 0; d < 2; d++) snapshot(env, d, base[d]);
    env.lmon[0].lose_data(LOST, 0);
    env.lmon[0].lose_data(LOST, 1);
    one_way(env, 0);
    wait_data(env, 0, LOST + 1, 50000, label);
    wait_window_full(env, 0, 1000, 50000, label);
    sent = env.lmon[0].data_new;
    held = sent - LOST - 1;
    $display("MEASURE %s: %0d flits sent, %0d held behind flit %0d", label, sent, held, LOST);
    snz_tb_log::check(sent == LOST + env.cfg.retry_depth,
                      $sformatf("%s: %0d flits sent before the window closed, expected %0d", label, sent,
                                LOST + env.cfg.retry_depth));

    // The replay after the retrain, then flit 613 one lap above 101 of it
    replays0 = env.lmon[0].replays;
    env.write_reg(0, LINK_CTRL, 32'h0000_0003);
    wait_breaks(env, 1, 100000, label);
    lap_time = snz_tb_cycle;
    env.lmon[0].lose_data(LOST + 1, 0);
    env.model.last_progress = snz_tb_cycle;
    wait_data(env, 0, sent + 16, 50000, label);
    $display("MEASURE %s: %0d flits replayed after the retrain", label, env.lmon[0].replays - replays0);
    snz_tb_log::check(env.lmon[0].replays - replays0 == sent - LOST,
                      $sformatf("%s: %0d flits replayed after the retrain, expected the %0d unacknowledged", label,
                                env.lmon[0].replays - replays0, sent - LOST));
    expect_replayed(env, LOST + 1 + 512, lap_time, 200000, {label, ", lap loss"});
    wait_data(env, 0, LOST + 1 + 512 + 200, 200000, label);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) snapshot(env, d, now[d]);
    show(env, label, base, now);
    snz_tb_log::check(env.lmon[0].fec_bad_data == 3,
                      $sformatf("%s: %0d data flits made bad, expected 3", label, env.lmon[0].fec_bad_data));
    expect_delta(base, now, 1, DUPLICATES, held, label);
    expect_delta(base, now, 1, SEQ_ERRORS, 2, label);
    expect_delta(base, now, 0, REPLAYS, 3, label);
    expect_delta(base, now, 0, FLITS_REPLAYED, sent - LOST + 2, label);
    for (int d = 0; d < 2; d++) expect_delta(base, now, d, RETRAINS, 1, label);
    expect_breaks(env, 1, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Link down with a backlog held
  // ---------------------------------------------------------------------------
  // As fec_retrain_backlog, then every lane stuck both ways and a retrain
  // written, so the PRBS step finds more failing lanes than spares. The new
  // session runs through the numbers that were held, which a stale held
  // entry would turn into duplicates.
  static task fec_link_down_backlog(snz_tb_env env);
    longint base [2][COUNTS];
    longint now [2][COUNTS];
    longint session0;
    longint dropped [2][4];
    longint closed [2][4];
    longint zero [4];
    bit     down;
    bit     up;
    string  label;
    label = "fec_link_down_backlog";
    for (int p = 0; p < 4; p++) zero[p] = 0;
    env.link_down_ok = 1'b1;
    env.bring_up();
    env.write_reg(0, REPLAY_TIMEOUT, LONG_TIMEOUT);
    env.write_reg(1, NAK_TIMEOUT, LONG_TIMEOUT);
    for (int d = 0; d < 2; d++) snapshot(env, d, base[d]);
    env.lmon[0].lose_data(LOST, 0);
    env.lmon[0].lose_data(LOST, 1);
    one_way(env, 0);
    wait_data(env, 0, LOST + 1, 50000, label);
    wait_window_full(env, 0, 1000, 50000, label);
    $display("MEASURE %s: %0d flits sent, %0d held behind flit %0d at the link down", label, env.lmon[0].data_new,
             env.lmon[0].data_new - LOST - 1, LOST);

    for (int d = 0; d < 2; d++) env.pif[d].stuck = '1;
    env.write_reg(0, LINK_CTRL, 32'h0000_0003);
    snz_tb_tests::wait_down(env, 100000, down);
    snz_tb_log::check(down, {label, ": link not down within 100000 clocks"});
    env.clocks(300);
    for (int d = 0; d < 2; d++) env.pif[d].stuck = '0;
    env.wait_relink(300000, up);

    // The new session through every number that was held. Registers are
    // read at the end only, because a snapshot lasts longer than a lap of
    // the small build.
    session0 = env.lmon[0].data_new;
    wait_data(env, 0, session0 + LOST + env.cfg.retry_depth + 100, 200000, label);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) snapshot(env, d, now[d]);
    show(env, label, base, now);
    for (int d = 0; d < 2; d++) begin
      expect_rise(base, now, d, LINK_DOWNS, 1, label);
      expect_delta(base, now, d, DUPLICATES, 0, label);
    end
    expect_delta(base, now, 1, SEQ_ERRORS, 1, label);
    for (int d = 0; d < 2; d++) env.read_port_counters(d, dropped[d], closed[d]);
    for (int d = 0; d < 2; d++) snz_tb_tests::check_loss_counters(env, d, dropped[d], closed[d], zero, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Replay queue overfilled by the NAK timer (finding 21)
  // ---------------------------------------------------------------------------
  static task fec_queue_full(snz_tb_env env);
    longint base [2][COUNTS];
    longint now [2][COUNTS];
    string  label;
    label = "fec_queue_full";
    env.bring_up();
    env.write_reg(1, NAK_TIMEOUT, 32'd2);
    env.write_reg(0, REPLAY_TIMEOUT, LONG_TIMEOUT);
    for (int d = 0; d < 2; d++) env.write_reg(d, RETRAIN_THRESHOLD, 32'd0);
    for (int d = 0; d < 2; d++) snapshot(env, d, base[d]);
    for (int k = 0; k < 20; k++) env.lmon[0].lose_data(LOST + k, 0);
    one_way(env, 0);
    wait_data(env, 0, LOST + 20 + 2 * env.cfg.retry_depth, 100000, label);
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) snapshot(env, d, now[d]);
    show(env, label, base, now);
    $display("MEASURE %s: %0d data flits made bad, %0d replay flits, NAKS_DROPPED %0d", label,
             env.lmon[0].fec_bad_data, env.lmon[0].replays, now[0][NAKS_DROPPED] - base[0][NAKS_DROPPED]);
    snz_tb_log::check(env.lmon[0].fec_bad_data == 20,
                      $sformatf("%s: %0d data flits made bad, expected 20", label, env.lmon[0].fec_bad_data));
    expect_rise(base, now, 0, NAKS_DROPPED, 1, label);
    for (int d = 0; d < 2; d++) expect_delta(base, now, d, RETRAINS, 0, label);
    expect_breaks(env, 0, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // FEC build against a FEC = 0 build (finding 18)
  // ---------------------------------------------------------------------------
  // Die A is the FEC build. Neither side may send PRBS or flits.
  static task fec_mode_mismatch(snz_tb_env env);
    bit [31:0] value;
    bit [31:0] first [2];
    bit [31:0] second [2];
    bit [31:0] downs_b;
    bit [31:0] status;
    string     label;
    label = "fec_mode_mismatch";
    snz_tb_log::check(env.cfg.fec && !env.cfg.fec_far, {label, ": needs a FEC die A and a FEC = 0 die B"});
    env.reset();
    env.clocks(3000);
    env.read_reg(0, counter_addr(MODE_MISMATCHES), first[0]);
    env.read_reg(0, counter_addr(LINK_DOWNS), first[1]);
    env.clocks(3000);
    env.read_reg(0, counter_addr(MODE_MISMATCHES), second[0]);
    env.read_reg(0, counter_addr(LINK_DOWNS), second[1]);
    $display("MEASURE %s: die A MODE_MISMATCHES %0d then %0d, LINK_DOWNS %0d then %0d, 3000 clocks apart", label,
             first[0], second[0], first[1], second[1]);
    snz_tb_log::check(first[0] != 0 && second[0] > first[0],
                      $sformatf("%s: die A MODE_MISMATCHES %0d then %0d, expected rising", label, first[0], second[0]));
    snz_tb_log::check(first[1] != 0 && second[1] > first[1],
                      $sformatf("%s: die A LINK_DOWNS %0d then %0d, expected rising", label, first[1], second[1]));
    snz_tb_log::check(second[1] + 1 >= second[0] && second[0] + 1 >= second[1],
                      $sformatf("%s: die A MODE_MISMATCHES %0d and LINK_DOWNS %0d differ by more than one", label,
                                second[0], second[1]));
    env.read_reg(0, IRQ_STATUS, status);
    snz_tb_log::check((status & IRQ_MODE_MISMATCH) != 0 && (status & IRQ_LINK_UP) == 0,
                      $sformatf("%s: die A IRQ_STATUS %08x, expected mode_mismatch and no link_up", label, status));

    // The FEC = 0 side waits in HANDSHAKE and reports nothing
    env.read_reg(1, LINK_STATUS, value);
    snz_tb_log::check(value[3:0] == STATE_HANDSHAKE,
                      $sformatf("%s: die B LINK_STATUS %08x, expected HANDSHAKE", label, value));
    env.read_reg(1, counter_addr(LINK_DOWNS), downs_b);
    snz_tb_log::check(downs_b == 0, $sformatf("%s: die B LINK_DOWNS %0d, expected 0", label, downs_b));
    env.read_reg(1, IRQ_STATUS, status);
    snz_tb_log::check(status == 0, $sformatf("%s: die B IRQ_STATUS %08x, expected 0", label, status));
    for (int d = 0; d < 2; d++) begin
      snz_tb_log::check(env.lmon[d].prbs_runs == 0 && env.lmon[d].flits == 0 && !env.lmon[d].locked,
                        $sformatf("%s: %s carried %0d PRBS run(s) and %0d flit(s), aligned %0d", label,
                                  env.lmon[d].name, env.lmon[d].prbs_runs, env.lmon[d].flits, env.lmon[d].locked));
    end
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Core reset of the die holding a backlog
  // ---------------------------------------------------------------------------
  // New data flits of each direction when its lane monitor started the new
  // session
  static longint restart_data [2];
  static bit     restart_seen [2];

  static task watch_restart(snz_tb_env env, int unsigned d, longint timeout);
    longint start_cycle;
    start_cycle = snz_tb_cycle;
    while (env.lmon[d].restart_pending && snz_tb_cycle - start_cycle < timeout) env.clocks(1);
    restart_data[d] = env.lmon[d].data_new;
    restart_seen[d] = !env.lmon[d].restart_pending;
  endtask

  static task fec_core_reset(snz_tb_env env);
    longint    prbs0 [2];
    longint    base [2][COUNTS];
    longint    now [2][COUNTS];
    bit [31:0] rdata;
    bit        slverr;
    bit        done;
    bit        up;
    string     label;
    label = "fec_core_reset";
    env.bring_up();
    env.write_reg(0, REPLAY_TIMEOUT, LONG_TIMEOUT);
    env.write_reg(1, NAK_TIMEOUT, LONG_TIMEOUT);
    for (int d = 0; d < 2; d++) snapshot(env, d, base[d]);
    env.lmon[0].lose_data(LOST, 0);
    env.lmon[0].lose_data(LOST, 1);
    env.traffic(4, 512, 2, 10, 8);
    env.add_packets(64'd1_000_000_000);
    wait_data(env, 0, LOST + 1 + env.cfg.retry_depth / 2, 50000, label);
    $display("MEASURE %s: %0d flits held behind flit %0d at the core reset", label,
             env.lmon[0].fec_next - LOST - 1, LOST);
    for (int d = 0; d < 2; d++) prbs0[d] = env.lmon[d].prbs_runs;

    @(posedge env.dif[1].clk);
    env.dif[1].rst_n <= 1'b0;
    env.loss_begin("core reset of die B");
    for (int d = 0; d < 2; d++) restart_seen[d] = 1'b0;
    fork
      watch_restart(env, 0, 100000);
      watch_restart(env, 1, 100000);
    join_none
    env.clocks(200);
    @(posedge env.dif[1].clk);
    env.dif[1].rst_n <= 1'b1;

    // APB access in the first PCLK cycle after the core reset ends
    env.apb[1].access(1'b0, BUILD, '0, rdata, slverr, done);
    snz_tb_log::check(done && (slverr || rdata == fec_build_value(env)),
                      $sformatf("%s: die B BUILD read in the first PCLK cycle after core reset gives %08x without PSLVERR",
                                label, rdata));

    // Full training both ways, then numbers from 0 in the new session
    env.wait_relink(300000, up);
    env.clocks(4000);
    for (int d = 0; d < 2; d++) begin
      longint since;
      snz_tb_log::check(env.lmon[d].prbs_runs > prbs0[d],
                        $sformatf("%s: %s carried no PRBS after the core reset", label, env.lmon[d].name));
      since = env.lmon[d].data_new - restart_data[d];
      $display("MEASURE %s: %s %0d new data flits in the new session, next number %0d", label, env.lmon[d].name,
               since, env.lmon[d].fec_next);
      snz_tb_log::check(restart_seen[d] && since != 0 && env.lmon[d].fec_next == since % 512,
                        $sformatf("%s: %s new session not numbered from 0 (%0d flits, next number %0d)", label,
                                  env.lmon[d].name, since, env.lmon[d].fec_next));
    end
    env.stop_traffic();
    env.drain(300000);
    for (int d = 0; d < 2; d++) snapshot(env, d, now[d]);
    show(env, label, base, now);
    expect_rise(base, now, 0, LINK_DOWNS, 1, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Registers of FEC mode, and their absence in FEC = 0 builds
  // ---------------------------------------------------------------------------
  static function bit [31:0] fec_irq_bits(snz_tb_env env);
    return snz_tb_reg_tests::irq_bits(env) | IRQ_MODE_MISMATCH | IRQ_LANE_RUN;
  endfunction

  static task absent_registers(snz_tb_env env, string label);
    bit [31:0] value;
    for (int d = 0; d < 2; d++) begin
      snz_tb_reg_tests::expect_error(env, d, 1'b0, LANE_THRESHOLD, '0, label);
      snz_tb_reg_tests::expect_error(env, d, 1'b1, LANE_THRESHOLD, 32'd100, label);
      for (int i = CORRECTED_FLITS; i < COUNTS; i++) begin
        snz_tb_reg_tests::expect_error(env, d, 1'b0, counter_addr(i), '0, label);
        snz_tb_reg_tests::expect_error(env, d, 1'b1, counter_addr(i), 32'hFFFF_FFFF, label);
      end
      for (int l = 0; l < 64; l++) begin
        snz_tb_reg_tests::expect_error(env, d, 1'b0, 12'(CORRECTED_SYMBOLS + 4 * l), '0, label);
        snz_tb_reg_tests::expect_error(env, d, 1'b1, 12'(CORRECTED_SYMBOLS + 4 * l), '0, label);
      end
      snz_tb_reg_tests::expect_reg(env, d, BUILD, snz_tb_reg_tests::build_value(env), label);
      snz_tb_reg_tests::write_ok(env, d, IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, label);
      snz_tb_reg_tests::expect_reg(env, d, IRQ_ENABLE, snz_tb_reg_tests::irq_bits(env), label);
      snz_tb_reg_tests::write_ok(env, d, IRQ_ENABLE, 32'h0, 4'hF, label);
      env.read_reg(d, IRQ_STATUS, value);
      snz_tb_log::check((value & (IRQ_MODE_MISMATCH | IRQ_LANE_RUN)) == 0,
                        $sformatf("%s: die %s IRQ_STATUS %08x has a FEC cause", label, die_name(d), value));
    end
  endtask

  // Reset values and access types with the link held down
  static task reset_values(snz_tb_env env, string label);
    bit [31:0] value;
    bit [31:0] expected;
    bit [31:0] wdata;
    bit [3:0]  strb;
    for (int d = 0; d < 2; d++) begin
      snz_tb_reg_tests::expect_reg(env, d, BUILD, fec_build_value(env), label);
      snz_tb_reg_tests::expect_reg(env, d, LANE_THRESHOLD, LANE_DEFAULT, label);
      for (int i = CORRECTED_FLITS; i < COUNTS; i++) snz_tb_reg_tests::expect_reg(env, d, counter_addr(i), 0, label);
      for (int l = 0; l < 64; l++) snz_tb_reg_tests::expect_reg(env, d, 12'(CORRECTED_SYMBOLS + 4 * l), 0, label);

      // RW with byte strobes, 16 bits wide
      expected = LANE_DEFAULT;
      for (int k = 0; k < 6; k++) begin
        wdata = env.rng.next();
        strb  = 4'(env.rng.next());
        snz_tb_reg_tests::write_ok(env, d, LANE_THRESHOLD, wdata, strb, label);
        expected = snz_tb_reg_tests::strobe_merge(expected, wdata, strb, 32'h0000_FFFF);
        snz_tb_reg_tests::expect_reg(env, d, LANE_THRESHOLD, expected, $sformatf("%s, PSTRB %h", label, strb));
      end
      snz_tb_reg_tests::write_ok(env, d, LANE_THRESHOLD, LANE_DEFAULT, 4'hF, label);

      // Counters take any write without PSLVERR
      for (int i = CORRECTED_FLITS; i < COUNTS; i++) begin
        snz_tb_reg_tests::write_ok(env, d, counter_addr(i), env.rng.next(), 4'(env.rng.next()), label);
        snz_tb_reg_tests::expect_reg(env, d, counter_addr(i), 0, {label, ", after a write"});
      end
      snz_tb_reg_tests::write_ok(env, d, 12'(CORRECTED_SYMBOLS + 4 * 63), 32'h1234_5678, 4'hF, label);

      // Interrupt bits 7 and 28 exist, neighbours past the map do not
      snz_tb_reg_tests::write_ok(env, d, IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, label);
      snz_tb_reg_tests::expect_reg(env, d, IRQ_ENABLE, fec_irq_bits(env), label);
      snz_tb_reg_tests::write_ok(env, d, IRQ_ENABLE, 32'h0, 4'hF, label);
      env.read_reg(d, IRQ_STATUS, value);
      snz_tb_log::check((value & (IRQ_MODE_MISMATCH | IRQ_LANE_RUN)) == 0,
                        $sformatf("%s: die %s IRQ_STATUS %08x has a FEC cause at reset", label, die_name(d), value));
      snz_tb_reg_tests::expect_error(env, d, 1'b0, 12'h04C, '0, label);
      snz_tb_reg_tests::expect_error(env, d, 1'b0, 12'h14C, '0, label);
      snz_tb_reg_tests::expect_error(env, d, 1'b0, 12'h600, '0, label);
      snz_tb_reg_tests::expect_error(env, d, 1'b1, BUILD, '0, label);
    end
  endtask

  static task read_symbols(snz_tb_env env, int unsigned d, output longint value [64]);
    bit [31:0] word;
    for (int l = 0; l < 64; l++) begin
      env.read_reg(d, 12'(CORRECTED_SYMBOLS + 4 * l), word);
      value[l] = word;
    end
  endtask

  // Corrections per logical lane that the lane monitor placed, then its bad
  // flits found uncorrectable and bad after correction
  static function void monitor_counts(snz_tb_env env, int unsigned d, output longint value [66]);
    for (int l = 0; l < 64; l++) value[l] = env.lmon[d].fec_corrected_lane[l];
    value[64] = env.lmon[d].fec_bad_uncorrectable;
    value[65] = env.lmon[d].fec_bad_after_correction;
  endfunction

  static task fec_registers(snz_tb_env env);
    longint      base [2][COUNTS];
    longint      now [2][COUNTS];
    longint      symbols0 [64];
    longint      symbols1 [64];
    longint      expected [64];
    longint      counts0 [66];
    longint      counts1 [66];
    longint      placed;
    longint      start_cycle;
    bit [31:0]   value;
    bit [31:0]   status;
    int unsigned codeword;
    int unsigned symbol;
    string       label;
    label = "fec_registers";
    env.reset(1'b0);
    if (!env.cfg.fec) begin
      absent_registers(env, {label, " in a FEC = 0 build"});
      for (int d = 0; d < 2; d++) env.dif[d].phy_ready = 1'b1;
      env.wait_link(300000);
      absent_registers(env, {label, " in a FEC = 0 build, link up"});
      env.final_checks();
      return;
    end
    reset_values(env, label);
    for (int d = 0; d < 2; d++) env.dif[d].phy_ready = 1'b1;
    env.wait_link(300000);
    for (int d = 0; d < 2; d++) begin
      env.write_reg(d, REPLAY_TIMEOUT, 32'd4096);
      env.write_reg(d, NAK_TIMEOUT, 32'd4096);
    end

    // Clean link: nothing counted
    for (int d = 0; d < 2; d++) snapshot(env, d, base[d]);
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < COUNTS; i++) begin
        snz_tb_log::check(base[d][i] == 0, $sformatf("%s: die %s %s reads %0d on a clean link", label, die_name(d),
                                                     counter_name(i), base[d][i]));
      end
    end

    // Single-symbol errors in idle flits A->B, on lanes of section 13.4.4
    read_symbols(env, 1, symbols0);
    foreach (expected[l]) expected[l] = symbols0[l];
    for (int k = 0; k < 3; k++) begin
      codeword = env.rng.range(0, 3);
      symbol   = env.rng.range(0, 63);
      placed   = env.lmon[0].fec_corrected_inj;
      env.lmon[0].symbol_error(codeword, symbol, 8'(env.rng.range(1, 255)), FLIT_IDLE);
      start_cycle = snz_tb_cycle;
      while (env.lmon[0].fec_corrected_inj == placed && snz_tb_cycle - start_cycle < 5000) env.clocks(1);
      expected[symbol_lane(env, symbol)]++;
      snz_tb_log::info($sformatf("%s: symbol %0d of codeword %0d corrupted, logical lane %0d", label, symbol,
                                 codeword, symbol_lane(env, symbol)));
    end
    env.clocks(500);
    read_symbols(env, 1, symbols1);
    for (int l = 0; l < 64; l++) begin
      snz_tb_log::check(symbols1[l] == expected[l],
                        $sformatf("%s: die B CORRECTED_SYMBOLS[%0d] reads %0d, expected %0d", label, l, symbols1[l],
                                  expected[l]));
    end
    for (int d = 0; d < 2; d++) snapshot(env, d, now[d]);
    expect_delta(base, now, 1, CORRECTED_FLITS, 3, {label, ", symbol errors"});
    expect_delta(base, now, 1, CRC_ERRORS, 0, {label, ", symbol errors"});

    // One lost data flit: one run, one replay. Then a bad idle flit, which
    // shows no missing number. The outcome at the far decoder, and any
    // symbol it corrects wrongly, come from the testbench's RS code.
    for (int d = 0; d < 2; d++) snapshot(env, d, base[d]);
    read_symbols(env, 1, symbols0);
    monitor_counts(env, 0, counts0);
    env.lmon[0].lose_next(FLIT_DATA, 1);
    env.traffic(64, 64, 1, 0, 0);
    env.drv[0][0].pkt_limit += 8;
    env.model.last_progress = snz_tb_cycle;
    env.drain(100000);
    env.lmon[0].two_symbols(env.rng.range(0, 3), 10, 50, FLIT_IDLE);
    env.clocks(2000);
    for (int d = 0; d < 2; d++) snapshot(env, d, now[d]);
    read_symbols(env, 1, symbols1);
    monitor_counts(env, 0, counts1);
    show(env, {label, ", one lost data flit and one bad idle flit"}, base, now);
    snz_tb_log::check(env.lmon[0].fec_bad_data == 1 && env.lmon[0].fec_bad_idle == 1,
                      $sformatf("%s: %0d data and %0d idle flits made bad, expected 1 and 1", label,
                                env.lmon[0].fec_bad_data, env.lmon[0].fec_bad_idle));
    expect_delta(base, now, 1, CRC_ERRORS, 2, label);
    expect_delta(base, now, 1, UNCORRECTABLE, counts1[64] - counts0[64], label);
    expect_delta(base, now, 1, BAD_AFTER, counts1[65] - counts0[65], label);
    expect_delta(base, now, 1, CORRECTED_FLITS, 0, label);
    for (int l = 0; l < 64; l++) begin
      snz_tb_log::check(symbols1[l] - symbols0[l] == counts1[l] - counts0[l],
                        $sformatf("%s: die B CORRECTED_SYMBOLS[%0d] rose by %0d, the RS code gives %0d", label, l,
                                  symbols1[l] - symbols0[l], counts1[l] - counts0[l]));
    end
    expect_delta(base, now, 1, SEQ_ERRORS, 1, label);
    expect_delta(base, now, 1, SNAKS_SENT, 1, label);
    expect_delta(base, now, 0, SNAKS_RECEIVED, 1, label);
    expect_delta(base, now, 0, REPLAYS, 1, label);
    expect_delta(base, now, 0, FLITS_REPLAYED, 1, label);
    for (int d = 0; d < 2; d++) begin
      expect_delta(base, now, d, NAKS_SENT, 0, label);
      expect_delta(base, now, d, NAKS_RECEIVED, 0, label);
      expect_delta(base, now, d, DUPLICATES, 0, label);
      expect_delta(base, now, d, NAKS_DROPPED, 0, label);
      expect_delta(base, now, d, MODE_MISMATCHES, 0, label);
      expect_delta(base, now, d, REPLAY_TIMEOUTS, 0, label);
    end

    // Any write clears a counter
    for (int i = CORRECTED_FLITS; i < COUNTS; i++) begin
      if (now[1][i] == 0 && now[0][i] == 0) continue;
      for (int d = 0; d < 2; d++) begin
        snz_tb_reg_tests::write_ok(env, d, counter_addr(i), env.rng.next(), 4'(env.rng.next()), label);
        snz_tb_reg_tests::expect_reg(env, d, counter_addr(i), 0, {label, ", cleared"});
      end
    end
    for (int l = 0; l < 64; l++) begin
      if (symbols1[l] == 0) continue;
      snz_tb_reg_tests::write_ok(env, 1, 12'(CORRECTED_SYMBOLS + 4 * l), 32'h0, 4'h0, label);
      snz_tb_reg_tests::expect_reg(env, 1, 12'(CORRECTED_SYMBOLS + 4 * l), 0, {label, ", cleared"});
    end

    // A lane correction run at a threshold of 8: one corrected flit
    for (int d = 0; d < 2; d++) snapshot(env, d, base[d]);
    env.write_reg(1, LANE_THRESHOLD, 32'd8);
    env.lmon[0].symbol_error(0, 5, 8'h5A, FLIT_IDLE);
    wait_breaks(env, 1, 100000, {label, ", lane correction run"});
    env.write_reg(1, LANE_THRESHOLD, LANE_DEFAULT);
    for (int d = 0; d < 2; d++) snapshot(env, d, now[d]);
    show(env, {label, ", lane correction run"}, base, now);
    expect_delta(base, now, 1, LANE_RUNS, 1, label);
    expect_delta(base, now, 1, BAD_FLIT_RUNS, 0, label);
    expect_delta(base, now, 0, LANE_RUNS, 0, label);
    for (int d = 0; d < 2; d++) expect_delta(base, now, d, RETRAINS, 1, label);
    env.read_reg(1, IRQ_STATUS, status);
    snz_tb_log::check((status & IRQ_LANE_RUN) != 0,
                      $sformatf("%s: die B IRQ_STATUS %08x without lane_correction_run", label, status));
    snz_tb_reg_tests::write_ok(env, 1, IRQ_ENABLE, IRQ_LANE_RUN, 4'hF, label);
    snz_tb_reg_tests::irq_level(env, 1, 1'b1, {label, ", lane_correction_run enabled"});
    snz_tb_reg_tests::write_ok(env, 1, IRQ_STATUS, IRQ_LANE_RUN, 4'hF, label);
    env.read_reg(1, IRQ_STATUS, value);
    snz_tb_log::check((value & IRQ_LANE_RUN) == 0, $sformatf("%s: die B IRQ_STATUS %08x after W1C of bit 28", label,
                                                           value));
    snz_tb_reg_tests::irq_level(env, 1, 1'b0, {label, ", lane_correction_run cleared"});
    snz_tb_reg_tests::write_ok(env, 1, IRQ_ENABLE, 32'h0, 4'hF, label);
    expect_breaks(env, 1, label);
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Targets F1 to F4
  // ---------------------------------------------------------------------------
  static function void target_line(string name, real figure, real limit, string unit);
    $display("TARGET %s %0.2f%s %0.2f%s %s", name, figure, unit, limit, unit, figure >= limit ? "PASS" : "FAIL");
    snz_tb_log::check(figure >= limit, $sformatf("target %s: %0.4f below %0.4f", name, figure, limit));
  endfunction

  // Packet bytes at the far egress per raw lane byte over a window
  static task measure_goodput(snz_tb_env env, longint window, string label, output real goodput [2]);
    longint egress0 [2];
    longint idles0 [2];
    longint windows0 [2];
    longint bytes0 [2];
    for (int d = 0; d < 2; d++) begin
      egress0[d] = 0;
      for (int p = 0; p < env.cfg.ports; p++) egress0[d] += env.emon[1-d][p].bytes;
      idles0[d]   = env.lmon[d].idles;
      windows0[d] = env.lmon[d].windows;
      bytes0[d]   = env.lmon[d].bytes_new;
    end
    env.clocks(window);
    for (int d = 0; d < 2; d++) begin
      longint egress;
      longint cycles;
      egress = 0;
      for (int p = 0; p < env.cfg.ports; p++) egress += env.emon[1-d][p].bytes;
      cycles     = env.lmon[d].windows - windows0[d];
      goodput[d] = real'(egress - egress0[d]) / real'(window * env.cfg.data_lanes * 4);
      $display("MEASURE %s %s %s: %0d clocks, %0d flit cycles, %0d idle flits, payload slots %0.4f full, goodput %0.4f of raw lane bandwidth",
               label, build_name(env), env.lmon[d].name, window, cycles, env.lmon[d].idles - idles0[d],
               real'(env.lmon[d].bytes_new - bytes0[d]) / real'(cycles * 13 * 16), goodput[d]);
    end
  endtask

  static function string dir_name(int unsigned d);
    return d == 0 ? "A->B" : "B->A";
  endfunction

  static task fec_f1(snz_tb_env env);
    real goodput [2];
    env.bring_up();
    env.traffic(64, 64, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(3000);
    measure_goodput(env, env.cfg.is_small ? 8000 : 4000, "fec_f1", goodput);
    for (int d = 0; d < 2; d++) begin
      target_line($sformatf("F1_goodput_%s_%s", build_name(env), dir_name(d)), 100.0 * goodput[d], 80.5, "%");
    end
    snz_tb_tests::report_loop(env);
    env.stop_traffic();
    env.drain(200000);
    env.final_checks();
  endtask

  // Error-free window, then the same window with the errors on
  static task error_pair(snz_tb_env env, string label, bit bit_errors, output real clean [2]);
    longint window;
    window = env.cfg.is_small ? 60000 : 30000;
    env.bring_up();
    env.traffic(64, 64, 1, 0, 0);
    env.add_packets(64'd1_000_000_000);
    env.clocks(3000);
    measure_goodput(env, window, {label, " error-free"}, clean);
    if (bit_errors) begin
      env.phy_ber(1.0e-5);
    end else begin
      for (int d = 0; d < 2; d++) env.lmon[d].lose_rate(1000, 1'b0);
    end
    env.clocks(3000);
  endtask

  static task fec_f2(snz_tb_env env);
    real    clean [2];
    real    errors [2];
    longint injected0 [2];
    longint corrected0 [2];
    bit [31:0] value;
    error_pair(env, "fec_f2", 1'b1, clean);
    for (int d = 0; d < 2; d++) begin
      injected0[d] = env.pif[d].errors_injected;
      env.read_reg(1 - d, counter_addr(CORRECTED_FLITS), value);
      corrected0[d] = value;
    end
    measure_goodput(env, env.cfg.is_small ? 60000 : 30000, "fec_f2 bit errors 1e-5", errors);
    for (int d = 0; d < 2; d++) begin
      env.read_reg(1 - d, counter_addr(CORRECTED_FLITS), value);
      $display("MEASURE fec_f2 %s %s: %0d bit errors injected, die %s CORRECTED_FLITS +%0d", build_name(env),
               env.lmon[d].name, env.pif[d].errors_injected - injected0[d], die_name(1 - d), value - corrected0[d]);
      snz_tb_log::check(env.pif[d].errors_injected != injected0[d],
                        $sformatf("fec_f2 %s: no bit error injected", env.lmon[d].name));
      target_line($sformatf("F2_goodput_ratio_%s_%s", build_name(env), dir_name(d)),
                  clean[d] > 0.0 ? 100.0 * errors[d] / clean[d] : 0.0, 95.0, "%");
    end
    env.stop_traffic();
    env.drain(300000);
    env.phy_ber(0.0);
    env.clocks(2000);
    env.final_checks();
  endtask

  static task fec_f3(snz_tb_env env);
    real    clean [2];
    real    errors [2];
    longint bad0 [2];
    longint replays0 [2];
    error_pair(env, "fec_f3", 1'b0, clean);
    for (int d = 0; d < 2; d++) begin
      bad0[d]     = env.lmon[d].fec_bad_data;
      replays0[d] = env.lmon[d].replays;
    end
    measure_goodput(env, env.cfg.is_small ? 60000 : 30000, "fec_f3 flit errors 1e-3", errors);
    for (int d = 0; d < 2; d++) begin
      longint bad;
      longint replayed;
      bad      = env.lmon[d].fec_bad_data - bad0[d];
      replayed = env.lmon[d].replays - replays0[d];
      $display("MEASURE fec_f3 %s %s: %0d bad data flits, %0d bad idle flits in all, %0d data flits replayed",
               build_name(env), env.lmon[d].name, bad, env.lmon[d].fec_bad_idle, replayed);
      snz_tb_log::check(bad != 0, $sformatf("fec_f3 %s: no data flit made bad", env.lmon[d].name));
      target_line($sformatf("F3_goodput_ratio_%s_%s", build_name(env), dir_name(d)),
                  clean[d] > 0.0 ? 100.0 * errors[d] / clean[d] : 0.0, 80.0, "%");
      // Lower is better: the line compares the margin below the limit
      $display("TARGET F3_replayed_per_bad_%s_%s %0.3f %0.3f %s", build_name(env), dir_name(d),
               bad != 0 ? real'(replayed) / real'(bad) : 0.0, 1.5,
               bad != 0 && real'(replayed) <= 1.5 * real'(bad) ? "PASS" : "FAIL");
      snz_tb_log::check(bad != 0 && real'(replayed) <= 1.5 * real'(bad),
                        $sformatf("target F3 %s: %0d data flits replayed for %0d bad data flits, above 1.5",
                                  env.lmon[d].name, replayed, bad));
    end
    for (int d = 0; d < 2; d++) env.lmon[d].lose_rate(0, 1'b0);
    env.stop_traffic();
    env.drain(300000);
    env.clocks(2000);
    env.final_checks();
  endtask

  static task fec_f4(snz_tb_env env);
    if (env.cfg.is_small) begin
      snz_tb_log::fail("fec_f4 is defined for the large build");
      return;
    end
    env.bring_up();
    env.backpressure(15, 100);
    snz_tb_tests::one_packet_each(env, 64, 1);
    env.clocks(500);
    env.model.measure = 1'b1;
    snz_tb_tests::one_packet_each(env, 64, 4);
    snz_tb_tests::one_packet_each(env, 16, 2);

    // Groups of several CXS flits, reported only
    snz_tb_tests::one_packet_each(env, 256, 2);
    env.model.measure = 1'b0;
    $display("MEASURE fec_f4 %s", env.model.lat_in_single.show());
    $display("MEASURE fec_f4 %s", env.model.lat_out_single.show());
    $display("MEASURE fec_f4 %s", env.model.lat_in_multi.show());
    $display("MEASURE fec_f4 %s", env.model.lat_out_multi.show());
    snz_tb_log::check(env.model.lat_in_single.count != 0 && env.model.lat_out_single.count != 0,
                      "fec_f4: no latency samples");
    $display("TARGET F4_ingress_to_lane_large %0d %0d %s", env.model.lat_in_single.high, 12,
             env.model.lat_in_single.high <= 12 ? "PASS" : "FAIL");
    $display("TARGET F4_lane_to_egress_large %0d %0d %s", env.model.lat_out_single.high, 15,
             env.model.lat_out_single.high <= 15 ? "PASS" : "FAIL");
    snz_tb_log::check(env.model.lat_in_single.high <= 12,
                      $sformatf("target F4: ingress to lane output %0d clocks, above 12", env.model.lat_in_single.high));
    snz_tb_log::check(env.model.lat_out_single.high <= 15,
                      $sformatf("target F4: lane input to egress %0d clocks, above 15", env.model.lat_out_single.high));
    env.final_checks();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  static task run(snz_tb_env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "fec_lost_head_replay":  fec_lost_head_replay(env);
      "fec_backlog_replay":    fec_backlog_replay(env);
      "fec_retrain_backlog":   fec_retrain_backlog(env);
      "fec_link_down_backlog": fec_link_down_backlog(env);
      "fec_queue_full":        fec_queue_full(env);
      "fec_mode_mismatch":     fec_mode_mismatch(env);
      "fec_core_reset":        fec_core_reset(env);
      "fec_registers":         fec_registers(env);
      "fec_f1":                fec_f1(env);
      "fec_f2":                fec_f2(env);
      "fec_f3":                fec_f3(env);
      "fec_f4":                fec_f4(env);
      default:                 found = 1'b0;
    endcase
  endtask
endclass
